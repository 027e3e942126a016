// Output buffer and emitter. Every engine codeword owns one of four entries
// from the moment it is loaded, which holds its hard decisions and channel
// hard decisions for the 38 information columns. The emitter follows the
// arrival order queue: it first counts corrected bits over the entry, then
// sends the information bytes, byte 0 first. Empty tokens and dropped
// codewords leave as single words with no bytes.
module cw_dec_out (
    clk,
    rst_n,
    order_push,
    order_kind,
    order_tag,
    order_merged,
    order_full,
    order_count,
    out_alloc,
    out_alloc_entry,
    out_room,
    out_used,
    dw_en,
    dw_entry,
    dw_data,
    cw_en,
    cw_entry,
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

  localparam Z = LDPC_Z;
  localparam ICOLS = LDPC_INFO_COLS;
  localparam ORDER_W = CW_RES_CORR_W + DEC_KIND_W + CW_TAG_W;
  localparam OUT_W = CW_WORD_W + CW_BYTE_CNT_W + 2 + CW_TAG_W + CW_RES_W;
  localparam PART_BITS = 48;
  localparam PARTS = Z / PART_BITS;
  localparam [1:0] EMIT_IDLE = 2'd0;
  localparam [1:0] EMIT_COUNT = 2'd1;
  localparam [1:0] EMIT_SEND = 2'd2;
  localparam integer COLUMN_BYTES_INT = LDPC_Z / 8;
  localparam [CW_INFO_LEN_W:0] COLUMN_BYTES = COLUMN_BYTES_INT[CW_INFO_LEN_W:0];

  input wire clk;
  input wire rst_n;
  input wire order_push;
  input wire [DEC_KIND_W-1:0] order_kind;
  input wire [CW_TAG_W-1:0] order_tag;
  input wire [CW_RES_CORR_W-1:0] order_merged;
  output wire order_full;
  output wire [5:0] order_count;
  input wire out_alloc;
  output reg [DEC_OUT_PTR_W-1:0] out_alloc_entry;
  output wire out_room;
  output reg [2:0] out_used;
  input wire [ICOLS-1:0] dw_en;
  input wire [ICOLS*DEC_OUT_PTR_W-1:0] dw_entry;
  input wire [ICOLS*Z-1:0] dw_data;
  input wire cw_en;
  input wire [DEC_OUT_PTR_W-1:0] cw_entry;
  input wire [ICOLS*Z-1:0] cw_data;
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
  wire [CW_RES_CORR_W-1:0] head_merged = order_head[CW_TAG_W+DEC_KIND_W+:CW_RES_CORR_W];

  assign order_full = !order_in_ready;

  cw_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(DEC_ORDER_DEPTH)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (order_push),
      .fifo_in_ready (order_in_ready),
      .fifo_in_data  ({order_merged, order_kind, order_tag}),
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
  reg [5:0] count_col_v1;
  reg count_v2;
  reg [PARTS*6-1:0] count_parts_v2;
  reg send_v1;
  reg [DEC_OUT_PTR_W-1:0] emit_entry_v1;
  reg count_all_read;
  reg [4:0] send_pair_v1;
  reg [1:0] send_third_v1;
  reg send_first_v1;
  reg send_last_v1;
  wire send_issue;
  wire count_read;
  wire token_issue;
  wire [ICOLS*Z-1:0] dec_rdata;
  wire [ICOLS*Z-1:0] chan_rdata;
  reg [ICOLS-1:0] col_read;

  // output skid fifo
  wire out_fifo_in_valid;
  reg [OUT_W-1:0] out_fifo_in_data;
  wire [OUT_W-1:0] out_fifo_out_data;
  wire [2:0] out_fifo_count;

  wire out_space = ({1'b0, out_fifo_count} + {3'd0, send_v1}) < 4'd3;
  wire [CW_INFO_LEN_W-1:0] emit_len = emit_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
  wire [5:0] head_words = head_len_words(head_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W]);


  assign send_issue = (emit_state == EMIT_SEND) && out_space;
  assign count_read = (emit_state == EMIT_COUNT) && !count_all_read;
  assign token_issue = (emit_state == EMIT_IDLE) && order_valid && (head_kind != DEC_KIND_CODEWORD)
      && out_space && !send_v1;
  assign order_ready = token_issue || (send_issue && (emit_word == emit_words - 1'b1));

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
      if (cw_en) begin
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
          if (order_valid && (head_kind == DEC_KIND_CODEWORD) && ent_done[emit_entry] && !send_v1) begin
            emit_state <= EMIT_COUNT;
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
    end
  end

  // corrected bits, two pipeline stages after the column read

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_v1 <= 1'b0;
      count_v2 <= 1'b0;
      count_col_v1 <= 6'd0;
    end else begin
      count_v1 <= count_read;
      count_col_v1 <= emit_col;
      count_v2 <= count_v1;
    end
  end

  // column under count, selected by compare so no index passes column 37
  reg [Z-1:0] count_diff;

  always @(*) begin : p_count_col
    integer col;
    count_diff = {Z{1'b0}};
    for (col = 0; col < ICOLS; col = col + 1) begin
      if (count_col_v1 == col[5:0]) begin
        count_diff = dec_rdata[col*Z+:Z] ^ chan_rdata[col*Z+:Z];
      end
    end
  end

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

  // column reads
  always @(*) begin : p_reads
    integer col;
    for (col = 0; col < ICOLS; col = col + 1) begin
      col_read[col] = (count_read && (emit_col == col[5:0]))
          || (send_issue && ((col[5:0] == {emit_pair, 1'b0}) || (col[5:0] == {emit_pair, 1'b1})));
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < ICOLS; gc = gc + 1) begin : g_col
      cw_ram_1r1w #(
          .WIDTH(Z),
          .DEPTH(DEC_OUT_SLOTS)
      ) u_decision (
          .clk      (clk),
          .ram_read (col_read[gc]),
          .ram_raddr(emit_entry),
          .ram_rdata(dec_rdata[gc*Z+:Z]),
          .ram_write(dw_en[gc]),
          .ram_waddr(dw_entry[gc*DEC_OUT_PTR_W+:DEC_OUT_PTR_W]),
          .ram_wdata(dw_data[gc*Z+:Z])
      );

      cw_ram_1r1w #(
          .WIDTH(Z),
          .DEPTH(DEC_OUT_SLOTS)
      ) u_channel (
          .clk      (clk),
          .ram_read (col_read[gc]),
          .ram_raddr(emit_entry),
          .ram_rdata(chan_rdata[gc*Z+:Z]),
          .ram_write(cw_en),
          .ram_waddr(cw_entry),
          .ram_wdata(cw_data[gc*Z+:Z])
      );
    end
  endgenerate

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
      send_pair_v1  <= emit_pair;
      send_third_v1 <= emit_third;
      send_first_v1 <= (emit_word == 6'd0);
      send_last_v1  <= (emit_word == emit_words - 1'b1);
    end
  end

  always @(*) begin : p_word
    integer b;
    integer t;
    reg [Z-1:0] col_a;
    reg [Z-1:0] col_b;
    reg [CW_WORD_W-1:0] bits;
    reg [CW_WORD_W-1:0] data;
    reg [CW_BYTE_CNT_W-1:0] bytes;
    reg [CW_RES_W-1:0] result;
    col_a = {Z{1'b0}};
    col_b = {Z{1'b0}};
    for (b = 0; b < ICOLS / 2; b = b + 1) begin
      if (send_pair_v1 == b[4:0]) begin
        col_a = dec_rdata[2*b*Z+:Z];
        col_b = dec_rdata[(2*b+1)*Z+:Z];
      end
    end
    case (send_third_v1)
      2'd0: bits = col_a[255:0];
      2'd1: bits = {col_b[127:0], col_a[383:256]};
      default: bits = col_b[383:128];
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
      result[CW_RES_DROPPED] = (head_kind == DEC_KIND_DROPPED);
      result[CW_RES_CORR_LO+:CW_RES_CORR_W] = head_merged;
      out_fifo_in_data = {{CW_WORD_W{1'b0}}, {CW_BYTE_CNT_W{1'b0}}, 1'b1, 1'b1, head_tag, result};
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
