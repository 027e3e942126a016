// Output buffer and emitter. Every engine codeword owns one of four entries
// from the moment it is loaded, which holds its hard decisions and channel
// hard decisions for all 45 columns, by lane in the engine's bank order. A
// column that no layer has written yet reads as its channel decisions. The
// emitter follows the arrival order queue: for a forced codeword it first
// checks the syndrome of the entry, then it counts corrected bits and sends
// the information bytes, byte 0 first. Empty tokens and dropped items leave as
// words with no bytes, a rest token as one word per codeword.
module cw_dec_out #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    order_push,
    order_kind,
    order_tag,
    order_number,
    order_tokens,
    order_full,
    order_count,
    out_alloc,
    out_alloc_entry,
    out_room,
    out_used,
    dw_en,
    dw_entry,
    dw_place,
    dw_data,
    cw_en,
    cw_entry,
    cw_place,
    cw_data,
    cw_short,
    done_valid,
    done_entry,
    done_iter,
    done_ok,
    done_forced,
    dec_out_valid,
    dec_out_ready,
    dec_out_data,
    dec_out_bytes,
    dec_out_sop,
    dec_out_eop,
    dec_out_tag,
    dec_out_result
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"

  localparam Z = LDPC_Z;
  localparam ORDER_W = CW_RES_ITER_W + CW_RES_CORR_W + DEC_KIND_W + CW_TAG_W;
  localparam OUT_W = CW_WORD_W + CW_BYTE_CNT_W + 2 + CW_TAG_W + CW_RES_W;
  localparam PART_BITS = 48;
  localparam PARTS = Z / PART_BITS;
  localparam [1:0] EMIT_IDLE = 2'd0;
  localparam [1:0] EMIT_COUNT = 2'd1;
  localparam [1:0] EMIT_SEND = 2'd2;
  localparam [1:0] EMIT_CHECK = 2'd3;
  localparam integer COLUMN_BYTES_INT = LDPC_Z / 8;
  localparam [CW_INFO_LEN_W:0] COLUMN_BYTES = COLUMN_BYTES_INT[CW_INFO_LEN_W:0];
  `include "cw_dec_select.vh"
  localparam PLACE_N = 1 << PLACE_W;
  localparam LANE_W = (DEC_P > 1) ? $clog2(DEC_P) : 1;
  localparam ENTRY_AW = DEC_OUT_PTR_W + PLACE_W;
  localparam integer FULL_INFO_INT = CW_INFO_BYTES;
  localparam [CW_INFO_LEN_W-1:0] FULL_INFO_LEN = FULL_INFO_INT[CW_INFO_LEN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire order_push;
  input wire [DEC_KIND_W-1:0] order_kind;
  input wire [CW_TAG_W-1:0] order_tag;
  input wire [CW_RES_CORR_W-1:0] order_number;
  input wire [CW_RES_ITER_W-1:0] order_tokens;
  output wire order_full;
  output wire [5:0] order_count;
  input wire out_alloc;
  output reg [DEC_OUT_PTR_W-1:0] out_alloc_entry;
  output wire out_room;
  output reg [2:0] out_used;
  input wire [DEC_P-1:0] dw_en;
  input wire [DEC_OUT_PTR_W-1:0] dw_entry;
  input wire [DEC_P*PLACE_W-1:0] dw_place;
  input wire [DEC_P*Z-1:0] dw_data;
  input wire [DEC_P-1:0] cw_en;
  input wire [DEC_OUT_PTR_W-1:0] cw_entry;
  input wire [PLACE_W-1:0] cw_place;
  input wire [DEC_P*Z-1:0] cw_data;
  input wire cw_short;
  input wire done_valid;
  input wire [DEC_OUT_PTR_W-1:0] done_entry;
  input wire [DEC_ITER_W-1:0] done_iter;
  input wire done_ok;
  input wire done_forced;
  output wire dec_out_valid;
  input wire dec_out_ready;
  output wire [CW_WORD_W-1:0] dec_out_data;
  output wire [CW_BYTE_CNT_W-1:0] dec_out_bytes;
  output wire dec_out_sop;
  output wire dec_out_eop;
  output wire [CW_TAG_W-1:0] dec_out_tag;
  output wire [CW_RES_W-1:0] dec_out_result;

  // the low five bits of the rounded length only select the byte in a word
  /* verilator lint_off UNUSEDSIGNAL */
  function [5:0] head_len_words;
    input [CW_INFO_LEN_W-1:0] length;
    reg [CW_INFO_LEN_W:0] rounded;
    begin
      rounded = {1'b0, length} + 12'd31;
      head_len_words = rounded[CW_INFO_LEN_W-1:5];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // arrival order
  wire order_valid;
  wire order_ready;
  wire order_in_ready;
  wire [ORDER_W-1:0] order_head;
  // the output fifo is never written without room
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DEC_KIND_W-1:0] head_kind = order_head[CW_TAG_W+:DEC_KIND_W];
  wire [CW_TAG_W-1:0] head_tag = order_head[CW_TAG_W-1:0];
  wire [CW_RES_CORR_W-1:0] head_number = order_head[CW_TAG_W+DEC_KIND_W+:CW_RES_CORR_W];
  wire [CW_RES_ITER_W-1:0] head_tokens = order_head[ORDER_W-1-:CW_RES_ITER_W];

  assign order_full = !order_in_ready;

  cw_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(DEC_ORDER_DEPTH)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (order_push),
      .fifo_in_ready (order_in_ready),
      .fifo_in_data  ({order_tokens, order_number, order_kind, order_tag}),
      .fifo_out_valid(order_valid),
      .fifo_out_ready(order_ready),
      .fifo_out_data (order_head),
      .fifo_count    (order_count)
  );

  // entries
  reg [DEC_OUT_PTR_W-1:0] emit_entry;
  reg [DEC_OUT_SLOTS-1:0] ent_done;
  reg [DEC_ITER_W-1:0] ent_iter[0:DEC_OUT_SLOTS-1];
  reg [DEC_OUT_SLOTS-1:0] ent_ok;
  reg [DEC_OUT_SLOTS-1:0] ent_forced;
  reg [DEC_OUT_SLOTS-1:0] ent_short;

  // emitter
  reg [1:0] emit_state;
  reg [5:0] emit_col;
  reg [CW_INFO_LEN_W:0] emit_col_end;
  reg [5:0] emit_word;
  reg [5:0] emit_words;
  reg [4:0] emit_pair;
  reg [1:0] emit_third;
  reg [CW_TAG_W-1:0] emit_tag;
  reg [CW_RES_CORR_W-1:0] emit_corrected;
  reg count_v1;
  reg count_v2;
  reg [PARTS*6-1:0] count_parts_v2;
  reg send_v1;
  reg [DEC_OUT_PTR_W-1:0] emit_entry_v1;
  reg count_all_read;
  reg [1:0] send_third_v1;
  reg send_first_v1;
  reg send_last_v1;
  wire send_issue;
  wire count_read;
  wire token_issue;
  reg [7:0] token_word;
  wire [DEC_P*Z-1:0] dec_rdata;
  wire [DEC_P*Z-1:0] chan_rdata;
  wire col_read;
  reg [5:0] read_col;
  reg [LANE_W-1:0] read_lane_v1;
  reg read_written_v1;
  // the first 128 bits of a held column have left with its own word
  /* verilator lint_off UNUSEDSIGNAL */
  reg [Z-1:0] hold_col;
  /* verilator lint_on UNUSEDSIGNAL */

  // output skid fifo
  wire out_fifo_in_valid;
  reg [OUT_W-1:0] out_fifo_in_data;
  wire [OUT_W-1:0] out_fifo_out_data;
  wire [2:0] out_fifo_count;

  wire out_space = ({1'b0, out_fifo_count} + {3'd0, send_v1}) < 4'd3;
  wire [CW_INFO_LEN_W-1:0] emit_len = emit_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
  wire [5:0] head_words = head_len_words(head_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W]);


  // a forced codeword that is not short has its syndrome checked first
  wire emit_begin = (emit_state == EMIT_IDLE) && order_valid && (head_kind == DEC_KIND_CODEWORD)
      && ent_done[emit_entry] && !send_v1;
  wire check_start = emit_begin && ent_forced[emit_entry] && !ent_short[emit_entry];
  wire check_read;
  wire [DEC_P*PLACE_W-1:0] check_place;
  wire check_done;
  wire check_ok;

  assign send_issue = (emit_state == EMIT_SEND) && out_space;
  assign count_read = (emit_state == EMIT_COUNT) && !count_all_read;
  assign token_issue = (emit_state == EMIT_IDLE) && order_valid && (head_kind != DEC_KIND_CODEWORD)
      && out_space && !send_v1;
  wire token_last = (head_kind != DEC_KIND_EMPTY) || (token_word == head_number[7:0]);
  assign order_ready = (token_issue && token_last) || (send_issue && (emit_word == emit_words - 1'b1));

  // words sent of a rest token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_word <= 8'd0;
    end else if (token_issue) begin
      token_word <= token_last ? 8'd0 : token_word + 8'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin : p_emit
    integer e;
    if (!rst_n) begin
      emit_state <= EMIT_IDLE;
      emit_col <= 6'd0;
      emit_col_end <= COLUMN_BYTES;
      count_all_read <= 1'b0;
      emit_word <= 6'd0;
      emit_words <= 6'd0;
      emit_pair <= 5'd0;
      emit_third <= 2'd0;
      emit_tag <= {CW_TAG_W{1'b0}};
      emit_entry <= {DEC_OUT_PTR_W{1'b0}};
      out_alloc_entry <= {DEC_OUT_PTR_W{1'b0}};
      out_used <= 3'd0;
      ent_done <= {DEC_OUT_SLOTS{1'b0}};
      ent_ok <= {DEC_OUT_SLOTS{1'b0}};
      ent_forced <= {DEC_OUT_SLOTS{1'b0}};
      ent_short <= {DEC_OUT_SLOTS{1'b0}};
      for (e = 0; e < DEC_OUT_SLOTS; e = e + 1) begin
        ent_iter[e] <= {DEC_ITER_W{1'b0}};
      end
    end else begin
      if (out_alloc) begin
        out_alloc_entry <= out_alloc_entry + 1'b1;
      end
      if (|cw_en) begin
        ent_short[cw_entry] <= cw_short;
      end
      if (done_valid) begin
        ent_done[done_entry] <= 1'b1;
        ent_iter[done_entry] <= done_iter;
        ent_ok[done_entry] <= done_ok;
        ent_forced[done_entry] <= done_forced;
      end
      out_used <= out_used + (out_alloc ? 3'd1 : 3'd0)
          - ((send_issue && (emit_word == emit_words - 1'b1)) ? 3'd1 : 3'd0);

      case (emit_state)
        EMIT_IDLE: begin
          if (emit_begin) begin
            emit_state <= check_start ? EMIT_CHECK : EMIT_COUNT;
            emit_col <= 6'd0;
            emit_col_end <= COLUMN_BYTES;
            count_all_read <= 1'b0;
            emit_tag <= head_tag;
            emit_words <= head_words;
          end
        end
        EMIT_COUNT: begin
          if (count_read) begin
            // only columns that hold information bytes
            if ({1'b0, emit_len} <= emit_col_end) begin
              count_all_read <= 1'b1;
            end else begin
              emit_col <= emit_col + 6'd1;
              emit_col_end <= emit_col_end + COLUMN_BYTES;
            end
          end else if (!count_v1 && !count_v2) begin
            emit_state <= EMIT_SEND;
            emit_word  <= 6'd0;
            emit_pair  <= 5'd0;
            emit_third <= 2'd0;
          end
        end
        EMIT_CHECK: begin
          if (check_done) begin
            emit_state <= EMIT_COUNT;
          end
        end
        EMIT_SEND: begin
          if (send_issue) begin
            emit_word <= emit_word + 6'd1;
            if (emit_third == 2'd2) begin
              emit_third <= 2'd0;
              emit_pair  <= emit_pair + 5'd1;
            end else begin
              emit_third <= emit_third + 2'd1;
            end
            if (emit_word == emit_words - 1'b1) begin
              emit_state <= EMIT_IDLE;
              ent_done[emit_entry] <= 1'b0;
              emit_entry <= emit_entry + 1'b1;
            end
          end
        end
        default: emit_state <= EMIT_IDLE;
      endcase

      // the syndrome check decides ok of a forced codeword
      if (check_done) begin
        ent_ok[emit_entry] <= check_ok;
      end
    end
  end

  // corrected bits, two pipeline stages after the column read

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_v1 <= 1'b0;
      count_v2 <= 1'b0;
    end else begin
      count_v1 <= count_read;
      count_v2 <= count_v1;
    end
  end

  // Written flags, one per entry and bank place. A column that no layer has
  // written since the load still holds no decisions.
  reg [DEC_OUT_SLOTS*DEC_P*PLACE_N-1:0] written;

  always @(posedge clk or negedge rst_n) begin : p_written
    integer lane;
    integer e;
    integer k;
    if (!rst_n) begin
      written <= {(DEC_OUT_SLOTS * DEC_P * PLACE_N) {1'b0}};
    end else begin
      for (e = 0; e < DEC_OUT_SLOTS; e = e + 1) begin
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          for (k = 0; k < PLACE_N; k = k + 1) begin
            if (out_alloc && (out_alloc_entry == e[DEC_OUT_PTR_W-1:0])) begin
              written[(e*DEC_P+lane)*PLACE_N+k] <= 1'b0;
            end else if (dw_en[lane] && (dw_entry == e[DEC_OUT_PTR_W-1:0])
                && (dw_place[lane*PLACE_W+:PLACE_W] == k[PLACE_W-1:0])) begin
              written[(e*DEC_P+lane)*PLACE_N+k] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // one column read per cycle: counting, or the first two words of three
  assign col_read = count_read || (send_issue && (emit_third != 2'd2));

  always @(*) begin
    if (count_read) begin
      read_col = emit_col;
    end else begin
      read_col = {emit_pair, emit_third[0]};
    end
  end

  // the tables are as wide as the widest parallelism needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] read_bank = COL_BANK[read_col*3+:3];
  wire [4:0] read_place = COL_PLACE[read_col*5+:5];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_W-1:0] read_lane = read_bank[LANE_W-1:0];
  wire [DEC_OUT_PTR_W+LANE_W+PLACE_W-1:0] read_flag = {
    emit_entry, read_lane, read_place[PLACE_W-1:0]
  };

  always @(posedge clk) begin
    if (col_read) begin
      read_lane_v1    <= read_lane;
      read_written_v1 <= written[read_flag];
    end
  end

  // column read last cycle, decisions or channel values
  reg [Z-1:0] dec_col_v1;
  reg [Z-1:0] chan_col_v1;

  always @(*) begin : p_col_v1
    integer lane;
    dec_col_v1  = {Z{1'b0}};
    chan_col_v1 = {Z{1'b0}};
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      if (read_lane_v1 == lane[LANE_W-1:0]) begin
        dec_col_v1  = dec_rdata[lane*Z+:Z];
        chan_col_v1 = chan_rdata[lane*Z+:Z];
      end
    end
  end

  wire [Z-1:0] count_diff = read_written_v1 ? (dec_col_v1 ^ chan_col_v1) : {Z{1'b0}};
  wire [Z-1:0] data_col_v1 = read_written_v1 ? dec_col_v1 : chan_col_v1;

  always @(posedge clk) begin : p_count
    integer part;
    integer b;
    reg [5:0] sum;
    reg [CW_RES_CORR_W-1:0] total;
    if (count_v1) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        sum = 6'd0;
        for (b = 0; b < PART_BITS; b = b + 1) begin
          sum = sum + {5'd0, count_diff[part*PART_BITS+b]};
        end
        count_parts_v2[part*6+:6] <= sum;
      end
    end
    if (emit_state == EMIT_IDLE) begin
      emit_corrected <= {CW_RES_CORR_W{1'b0}};
    end else if (count_v2) begin
      total = emit_corrected;
      for (part = 0; part < PARTS; part = part + 1) begin
        total = total + {{(CW_RES_CORR_W - 6) {1'b0}}, count_parts_v2[part*6+:6]};
      end
      emit_corrected <= total;
    end
  end

  // decisions and channel decisions, one RAM each per lane; the syndrome
  // check reads every lane at a place of its own
  wire ram_read = col_read || check_read;
  reg [DEC_P-1:0] check_written_v1;
  wire [DEC_P*Z-1:0] check_data;

  genvar gl;
  generate
    for (gl = 0; gl < DEC_P; gl = gl + 1) begin : g_lane
      wire [PLACE_W-1:0] lane_place = check_read ? check_place[gl*PLACE_W+:PLACE_W]
          : read_place[PLACE_W-1:0];

      always @(posedge clk) begin
        if (check_read) begin
          check_written_v1[gl] <= written[{emit_entry, gl[LANE_W-1:0], lane_place}];
        end
      end

      assign check_data[gl*Z+:Z] = check_written_v1[gl] ? dec_rdata[gl*Z+:Z] : chan_rdata[gl*Z+:Z];

      cw_dec_ram #(
          .WIDTH  (Z),
          .DEPTH  (1 << ENTRY_AW),
          .SLICE_W(128)
      ) u_decision (
          .clk      (clk),
          .ram_read (ram_read),
          .ram_raddr({emit_entry, lane_place}),
          .ram_rdata(dec_rdata[gl*Z+:Z]),
          .ram_write(dw_en[gl]),
          .ram_waddr({dw_entry, dw_place[gl*PLACE_W+:PLACE_W]}),
          .ram_wdata(dw_data[gl*Z+:Z])
      );

      cw_dec_ram #(
          .WIDTH  (Z),
          .DEPTH  (1 << ENTRY_AW),
          .SLICE_W(128)
      ) u_channel (
          .clk      (clk),
          .ram_read (ram_read),
          .ram_raddr({emit_entry, lane_place}),
          .ram_rdata(chan_rdata[gl*Z+:Z]),
          .ram_write(cw_en[gl]),
          .ram_waddr({cw_entry, cw_place}),
          .ram_wdata(cw_data[gl*Z+:Z])
      );
    end
  endgenerate

  cw_dec_check #(
      .DEC_P(DEC_P)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_start(check_start),
      .check_read (check_read),
      .check_place(check_place),
      .check_data (check_data),
      .check_done (check_done),
      .check_ok   (check_ok)
  );

  // word assembly, code bit 8j is the top bit of byte j
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_v1 <= 1'b0;
    end else begin
      send_v1 <= send_issue;
    end
  end

  always @(posedge clk) begin
    if (send_issue) begin
      send_third_v1 <= emit_third;
      send_first_v1 <= (emit_word == 6'd0);
      send_last_v1  <= (emit_word == emit_words - 1'b1);
    end
  end

  always @(*) begin : p_word
    integer b;
    integer t;
    reg [CW_WORD_W-1:0] bits;
    reg [CW_WORD_W-1:0] data;
    reg [CW_BYTE_CNT_W-1:0] bytes;
    reg [CW_RES_W-1:0] result;
    reg [CW_TAG_W-1:0] tag;
    // the second column of a pair is read for word 1, word 2 is its rest
    case (send_third_v1)
      2'd0: bits = data_col_v1[255:0];
      2'd1: bits = {data_col_v1[127:0], hold_col[383:256]};
      default: bits = hold_col[383:128];
    endcase
    for (b = 0; b < CW_WORD_BYTES; b = b + 1) begin
      for (t = 0; t < 8; t = t + 1) begin
        data[b*8+7-t] = bits[b*8+t];
      end
    end
    if (send_last_v1 && (emit_len[4:0] != 5'd0)) begin
      bytes = {1'b0, emit_len[4:0]};
    end else begin
      bytes = 6'd32;
    end
    result = {CW_RES_W{1'b0}};
    result[CW_RES_ITER_LO+:CW_RES_ITER_W] = ent_iter[emit_entry_v1];
    result[CW_RES_CORR_LO+:CW_RES_CORR_W] = emit_corrected;
    // a short codeword may decode, but it has too few checks to be trusted
    result[CW_RES_OK] = ent_ok[emit_entry_v1] && !ent_short[emit_entry_v1];
    result[CW_RES_FORCED] = ent_forced[emit_entry_v1];
    if (send_v1) begin
      out_fifo_in_data = {data, bytes, send_first_v1, send_last_v1, emit_tag, result};
    end else begin
      result = {CW_RES_W{1'b0}};
      tag = head_tag;
      if (head_kind == DEC_KIND_DROPPED) begin
        result[CW_RES_DROPPED] = 1'b1;
        result[CW_RES_CORR_LO+:CW_RES_CORR_W] = head_number;
        result[CW_RES_ITER_LO+:CW_RES_ITER_W] = head_tokens;
      end else if (!token_last) begin
        tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W] = FULL_INFO_LEN;
        tag[CW_TAG_LAST] = 1'b0;
      end
      out_fifo_in_data = {{CW_WORD_W{1'b0}}, {CW_BYTE_CNT_W{1'b0}}, 1'b1, 1'b1, tag, result};
    end
  end

  always @(posedge clk) begin
    if (send_v1 && (send_third_v1 != 2'd2)) begin
      hold_col <= data_col_v1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_entry_v1 <= {DEC_OUT_PTR_W{1'b0}};
    end else if (send_issue) begin
      emit_entry_v1 <= emit_entry;
    end
  end

  assign out_fifo_in_valid = send_v1 || token_issue;

  cw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_fifo_in_valid),
      .fifo_in_ready (out_fifo_in_ready),
      .fifo_in_data  (out_fifo_in_data),
      .fifo_out_valid(dec_out_valid),
      .fifo_out_ready(dec_out_ready),
      .fifo_out_data (out_fifo_out_data),
      .fifo_count    (out_fifo_count)
  );

  assign {dec_out_data, dec_out_bytes, dec_out_sop, dec_out_eop, dec_out_tag, dec_out_result} =
      out_fifo_out_data;
  assign out_room = (out_used != DEC_OUT_SLOTS[2:0]);

endmodule
