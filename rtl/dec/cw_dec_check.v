// Syndrome check of a forced codeword's output entry. The entry's hard
// decisions are read row by row in the engine's read order, DEC_P columns per
// cycle, each rotated into check order and folded into the row's 384 parities.
// The codeword is ok when all seven rows come out zero, which takes 7L cycles
// of reads and two more to fold and decide.
module cw_dec_check #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    check_start,
    check_read,
    check_place,
    check_data,
    check_done,
    check_ok
);

  `include "cw_params.vh"
  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"

  localparam Z = LDPC_Z;
  localparam GROUPS = LDPC_ROW_WEIGHT / DEC_P;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam LANE_W = (DEC_P > 1) ? $clog2(DEC_P) : 1;
  localparam integer GROUP_LAST_INT = GROUPS - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_INT[GROUP_W-1:0];
  `include "cw_dec_select.vh"
  `include "cw_dec_sched.vh"

  input wire clk;
  input wire rst_n;
  input wire check_start;
  output wire check_read;
  output reg [DEC_P*PLACE_W-1:0] check_place;
  input wire [DEC_P*Z-1:0] check_data;
  output reg check_done;
  output reg check_ok;

  // check i of a circulant reads bit (i + shift) mod 384 of its column
  function [Z-1:0] rotate_down;
    input [Z-1:0] value;
    input [8:0] shift;
    integer level;
    reg [Z-1:0] t;
    begin
      t = value;
      for (level = 0; level < 9; level = level + 1) begin
        if (shift[level]) begin
          t = (t >> (1 << level)) | (t << (Z - (1 << level)));
        end
      end
      rotate_down = t;
    end
  endfunction

  // read sequence
  reg               reading;
  reg [        2:0] read_row;
  reg [GROUP_W-1:0] read_group;

  assign check_read = reading;

  always @(*) begin : p_place
    integer lane;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      check_place[lane*PLACE_W+:PLACE_W] = sched_place(read_row, {read_group, lane[LANE_W-1:0]});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      read_row   <= 3'd0;
      read_group <= {GROUP_W{1'b0}};
    end else if (check_start) begin
      reading    <= 1'b1;
      read_row   <= 3'd0;
      read_group <= {GROUP_W{1'b0}};
    end else if (reading) begin
      read_group <= read_group + 1'b1;
      if (read_group == GROUP_LAST) begin
        read_row <= read_row + 3'd1;
        if (read_row == DEC_LAST_ROW) begin
          reading <= 1'b0;
        end
      end
    end
  end

  // data of the group read last cycle, rotated and folded over the lanes
  reg               data_valid;
  reg [        2:0] data_row;
  reg [GROUP_W-1:0] data_group;
  reg [      Z-1:0] fold;

  always @(*) begin : p_fold
    integer lane;
    fold = {Z{1'b0}};
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      fold = fold ^
          rotate_down(check_data[lane*Z+:Z], sched_shift(data_row, {data_group, lane[LANE_W-1:0]}));
    end
  end

  // row parities
  reg          fold_valid;
  reg          fold_first;
  reg          fold_row_end;
  reg          fold_last;
  reg  [Z-1:0] fold_q;
  reg  [Z-1:0] row_parity;
  reg          unsat;

  wire [Z-1:0] row_next = fold_first ? fold_q : (row_parity ^ fold_q);
  wire         row_unsat = fold_row_end && (|row_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid   <= 1'b0;
      data_row     <= 3'd0;
      data_group   <= {GROUP_W{1'b0}};
      fold_valid   <= 1'b0;
      fold_first   <= 1'b0;
      fold_row_end <= 1'b0;
      fold_last    <= 1'b0;
      unsat        <= 1'b0;
      check_done   <= 1'b0;
      check_ok     <= 1'b0;
    end else begin
      data_valid   <= reading;
      data_row     <= read_row;
      data_group   <= read_group;
      fold_valid   <= data_valid;
      fold_first   <= data_valid && (data_group == {GROUP_W{1'b0}});
      fold_row_end <= data_valid && (data_group == GROUP_LAST);
      fold_last    <= data_valid && (data_group == GROUP_LAST) && (data_row == DEC_LAST_ROW);
      check_done   <= fold_valid && fold_last;
      if (check_start) begin
        unsat <= 1'b0;
      end else if (fold_valid) begin
        unsat <= unsat || row_unsat;
      end
      if (fold_valid && fold_last) begin
        check_ok <= !(unsat || row_unsat);
      end
    end
  end

  always @(posedge clk) begin
    if (data_valid) begin
      fold_q <= fold;
    end
    if (fold_valid) begin
      row_parity <= row_next;
    end
  end

endmodule
