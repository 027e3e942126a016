// Free ONU ID search and serial number look-up. Every ONU ID that is not free
// keeps a 12-bit fold of its serial number in flops, and all of them are
// compared with the waiting response at once. The lowest ID whose fold
// matches and that the sequencer has not yet checked against the whole
// serial number in the table is the candidate. Both searches are two stages
// of 16-wide priority encoders, so their answers trail a change by a few
// cycles, which rng_look_ready counts.
module cw_rng_look #(
    parameter ONU_COUNT = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [ONU_COUNT-1:0] rng_free,
    input  wire [ONU_COUNT-1:0] rng_held,
    input  wire                 rng_res_valid,
    input  wire [         63:0] rng_res_serial,
    input  wire                 rng_res_done,
    input  wire                 rng_table_write,
    input  wire                 rng_fold_write,
    // IDs use their low ONU_ADDR_W bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          7:0] rng_fold_onu,
    input  wire                 rng_check_write,
    input  wire [          7:0] rng_check_onu,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  rng_free_valid,
    output reg  [          7:0] rng_free_id,
    output wire                 rng_cand_valid,
    output wire [          7:0] rng_cand_id,
    output wire                 rng_look_ready
);

  `include "cw_rng.vh"

  localparam ONU_ADDR_W = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;
  localparam GROUP_SIZE = 16;
  localparam GROUPS = ONU_COUNT / GROUP_SIZE;

  // serial number folds, one per ID
  reg  [ONU_COUNT*RNG_FOLD_W-1:0] rng_fold;
  reg  [           ONU_COUNT-1:0] rng_checked;
  reg  [           ONU_COUNT-1:0] rng_match;
  wire [          RNG_FOLD_W-1:0] rng_res_fold;
  reg  [                     1:0] rng_settle;
  wire [           ONU_COUNT-1:0] rng_givable;

  // two-stage searches
  reg  [              GROUPS-1:0] rng_free_any;
  reg  [            GROUPS*4-1:0] rng_free_first;
  reg  [              GROUPS-1:0] rng_match_any;
  reg  [            GROUPS*4-1:0] rng_match_first;
  reg                             rng_free_found;
  reg  [                     7:0] rng_free_pick;
  reg                             rng_match_found;
  reg  [                     7:0] rng_match_pick;

  function [RNG_FOLD_W-1:0] fold;
    input [63:0] serial;
    begin
      fold = serial[11:0] ^ serial[23:12] ^ serial[35:24] ^ serial[47:36] ^ serial[59:48] ^
          {8'd0, serial[63:60]};
    end
  endfunction

  assign rng_res_fold = fold(rng_res_serial);

  // a free ID whose deactivate is still out is not given out
  assign rng_givable  = rng_free & ~rng_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_fold <= {(ONU_COUNT * RNG_FOLD_W) {1'b0}};
    end else if (rng_fold_write) begin
      rng_fold[rng_fold_onu[ONU_ADDR_W-1:0]*RNG_FOLD_W+:RNG_FOLD_W] <= rng_res_fold;
    end
  end

  // IDs already compared with the waiting response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_checked <= {ONU_COUNT{1'b0}};
    end else if (rng_res_done) begin
      rng_checked <= {ONU_COUNT{1'b0}};
    end else if (rng_check_write) begin
      rng_checked[rng_check_onu[ONU_ADDR_W-1:0]] <= 1'b1;
    end
  end

  // parallel compare
  always @(posedge clk or negedge rst_n) begin : compare
    integer id;
    if (!rst_n) begin
      rng_match <= {ONU_COUNT{1'b0}};
    end else begin
      for (id = 0; id < ONU_COUNT; id = id + 1) begin
        rng_match[id] <= !rng_free[id] && !rng_checked[id] &&
            (rng_fold[id*RNG_FOLD_W+:RNG_FOLD_W] == rng_res_fold);
      end
    end
  end

  // group stage
  always @(posedge clk or negedge rst_n) begin : groups
    integer grp;
    integer bit_index;
    if (!rst_n) begin
      rng_free_any <= {GROUPS{1'b0}};
      rng_free_first <= {(GROUPS * 4) {1'b0}};
      rng_match_any <= {GROUPS{1'b0}};
      rng_match_first <= {(GROUPS * 4) {1'b0}};
      rng_free_valid <= 1'b0;
      rng_free_id <= 8'd0;
    end else begin
      for (grp = 0; grp < GROUPS; grp = grp + 1) begin
        rng_free_any[grp] <= |rng_givable[grp*GROUP_SIZE+:GROUP_SIZE];
        rng_match_any[grp] <= |rng_match[grp*GROUP_SIZE+:GROUP_SIZE];
        rng_free_first[grp*4+:4] <= 4'd0;
        rng_match_first[grp*4+:4] <= 4'd0;
        for (bit_index = GROUP_SIZE - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (rng_givable[grp*GROUP_SIZE+bit_index]) begin
            rng_free_first[grp*4+:4] <= bit_index[3:0];
          end
          if (rng_match[grp*GROUP_SIZE+bit_index]) begin
            rng_match_first[grp*4+:4] <= bit_index[3:0];
          end
        end
      end
      rng_free_valid <= rng_free_found;
      rng_free_id <= rng_free_pick;
    end
  end

  // first group
  always @* begin : pick
    integer grp;
    rng_free_found  = 1'b0;
    rng_free_pick   = 8'd0;
    rng_match_found = 1'b0;
    rng_match_pick  = 8'd0;
    for (grp = GROUPS - 1; grp >= 0; grp = grp - 1) begin
      if (rng_free_any[grp]) begin
        rng_free_found = 1'b1;
        rng_free_pick  = grp[7:0] * 8'd16 + {4'd0, rng_free_first[grp*4+:4]};
      end
      if (rng_match_any[grp]) begin
        rng_match_found = 1'b1;
        rng_match_pick  = grp[7:0] * 8'd16 + {4'd0, rng_match_first[grp*4+:4]};
      end
    end
  end

  assign rng_cand_valid = rng_match_found;
  assign rng_cand_id = rng_match_pick;

  // The candidate is good once the compare and group stages have seen the
  // current response, table states and checked set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_settle <= 2'd0;
    end else if (!rng_res_valid || rng_res_done || rng_table_write || rng_check_write ||
                 rng_fold_write) begin
      rng_settle <= 2'd0;
    end else if (rng_settle != 2'd3) begin
      rng_settle <= rng_settle + 1'b1;
    end
  end

  assign rng_look_ready = (rng_settle == 2'd3);

endmodule
