// Proof of the decoder output order: items leave as the order queue names them
module cw_dec_out_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        push,
    input logic [ 1:0] push_kind,
    input logic [10:0] push_len,
    input logic [ 7:0] push_number,
    input logic        alloc,
    input logic        done,
    input logic [ 1:0] done_pick,
    input logic        out_ready
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_dec_params.vh"

  localparam P = 2;
  localparam Z = 384;
  localparam PLACE_W = 5;

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // Each order entry carries its serial number in the onu field and its kind
  // in the status field. A rest token also carries its word count less one in
  // the offset field and has its last flag set, so that its last word can be
  // told from the others at the output.
  logic [7:0] push_id;
  logic [CW_TAG_W-1:0] push_tag;
  logic [CW_RES_CORR_W-1:0] push_count;

  always_comb begin
    push_tag = {CW_TAG_W{1'b0}};
    push_tag[CW_TAG_ONU_LO+:CW_ONU_W] = push_id;
    push_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] = push_kind;
    push_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W] = (push_kind == DEC_KIND_CODEWORD) ? push_len : 11'd0;
    push_tag[CW_TAG_OFFSET_LO+:8] = (push_kind == DEC_KIND_CODEWORD) ? 8'd0 : push_number;
    push_tag[CW_TAG_LAST] = (push_kind == DEC_KIND_EMPTY);
    push_count = {7'd0, (push_kind == DEC_KIND_CODEWORD) ? 8'd0 : push_number};
  end

  // engine side: entries of codewords that arrived, results in any order
  logic       order_full;
  logic [1:0] alloc_entry;
  logic       out_room;
  logic [7:0] codewords_waiting;
  logic [1:0] alloc_next;
  logic [1:0] free_next;
  logic [3:0] alloc_serial;
  logic [3:0] entry_used;
  logic [3:0] entry_done;
  logic [3:0] entry_serial[0:3];

  always_comb begin
    if (push) assume (!order_full && push_kind != 2'd3);
    if (push && push_kind == DEC_KIND_CODEWORD) assume (push_len != 11'd0 && push_len <= 11'd64);
    if (push && push_kind == DEC_KIND_EMPTY) assume (push_number <= 8'd3);
    if (alloc) assume (out_room && codewords_waiting != 8'd0);
    if (done) assume (entry_used[done_pick] && !entry_done[done_pick]);
  end

  // output side
  logic                     out_valid;
  logic                     out_sop;
  logic                     out_eop;
  logic [CW_BYTE_CNT_W-1:0] out_bytes;
  logic [     CW_TAG_W-1:0] out_tag;
  logic [     CW_RES_W-1:0] out_result;

  cw_dec_out #(
      .DEC_P(P)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_push     (push),
      .order_kind     (push_kind),
      .order_tag      (push_tag),
      .order_number   (push_count),
      .order_full     (order_full),
      .order_count    (),
      .out_alloc      (alloc),
      .out_alloc_entry(alloc_entry),
      .out_room       (out_room),
      .out_used       (),
      .dw_en          ({P{1'b0}}),
      .dw_entry       (2'd0),
      .dw_place       ({(P * PLACE_W) {1'b0}}),
      .dw_data        ({(P * Z) {1'b0}}),
      .cw_en          ({P{1'b0}}),
      .cw_entry       (2'd0),
      .cw_place       ({PLACE_W{1'b0}}),
      .cw_data        ({(P * Z) {1'b0}}),
      .cw_short       (1'b0),
      .done_valid     (done),
      .done_entry     (done_pick),
      .done_iter      (entry_serial[done_pick]),
      .done_ok        (1'b0),
      .done_forced    (1'b0),
      .dec_out_valid  (out_valid),
      .dec_out_ready  (out_ready),
      .dec_out_data   (),
      .dec_out_bytes  (out_bytes),
      .dec_out_sop    (out_sop),
      .dec_out_eop    (out_eop),
      .dec_out_tag    (out_tag),
      .dec_out_result (out_result)
  );

  // the item leaving now
  wire        word_taken = out_valid && out_ready;
  wire [ 7:0] word_id = out_tag[CW_TAG_ONU_LO+:CW_ONU_W];
  wire [ 1:0] word_kind = out_tag[CW_TAG_STATUS_LO+:CW_STATUS_W];
  wire [10:0] word_len = out_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
  wire [ 7:0] word_number = out_tag[CW_TAG_OFFSET_LO+:8];
  wire [ 6:0] codeword_words = ({1'b0, word_len[10:5]}) + {6'd0, word_len[4:0] != 5'd0};
  wire [ 5:0] last_bytes = (word_len[4:0] == 5'd0) ? 6'd32 : {1'b0, word_len[4:0]};

  logic [7:0] out_id;
  logic [6:0] out_words;
  logic [3:0] codeword_serial;

  wire codeword_last = word_kind == DEC_KIND_CODEWORD && {1'b0, out_words} + 8'd1 == {1'b0, codeword_words};
  wire rest_last = word_kind == DEC_KIND_EMPTY && {1'b0, out_words} == word_number;
  wire item_last = codeword_last || rest_last || word_kind == DEC_KIND_DROPPED;

  // ghost state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_id <= 8'd0;
      codewords_waiting <= 8'd0;
      alloc_next <= 2'd0;
      free_next <= 2'd0;
      alloc_serial <= 4'd0;
      entry_used <= 4'd0;
      entry_done <= 4'd0;
      for (int e = 0; e < 4; e++) entry_serial[e] <= 4'd0;
      out_id <= 8'd0;
      out_words <= 7'd0;
      codeword_serial <= 4'd0;
    end else begin
      if (push) push_id <= push_id + 8'd1;
      codewords_waiting <= codewords_waiting + {7'd0, push && push_kind == DEC_KIND_CODEWORD} -
          {7'd0, alloc};
      if (alloc) begin
        entry_used[alloc_next] <= 1'b1;
        entry_serial[alloc_next] <= alloc_serial;
        alloc_next <= alloc_next + 2'd1;
        alloc_serial <= alloc_serial + 4'd1;
      end
      if (done) entry_done[done_pick] <= 1'b1;
      if (word_taken) begin
        out_words <= item_last ? 7'd0 : out_words + 7'd1;
        if (item_last) out_id <= out_id + 8'd1;
        if (codeword_last) begin
          codeword_serial <= codeword_serial + 4'd1;
          entry_used[free_next] <= 1'b0;
          entry_done[free_next] <= 1'b0;
          free_next <= free_next + 2'd1;
        end
      end
    end
  end

  // every word belongs to the oldest order entry that has not finished, so
  // items leave in push order and never interleave
  follows_order :
  assert property (@(posedge clk) !rst_n || start || !word_taken || word_id == out_id);

  // a word never comes from an entry that was not pushed
  pushed_first :
  assert property (@(posedge clk) !rst_n || start || !out_valid || word_id != push_id);

  // a codeword item is its own entry's words, first and last marked
  codeword_framed :
  assert property (@(posedge clk) !rst_n || start || !out_valid || word_kind != DEC_KIND_CODEWORD ||
      (out_sop == (out_words == 7'd0) && out_eop == codeword_last &&
      (!codeword_last || out_bytes == last_bytes)));

  // the k-th codeword item carries the result of the k-th loaded entry
  codeword_entry :
  assert property (@(posedge clk) !rst_n || start || !out_valid || word_kind != DEC_KIND_CODEWORD ||
      out_result[CW_RES_ITER_LO+:CW_RES_ITER_W] == codeword_serial);

  // A token leaves as one-word items, a rest token as its count of them.
  // The corrected-bit field is left out, because it would bring the
  // decision RAMs and their bit counts into the proof.
  token_words :
  assert property (@(posedge clk) !rst_n || start || !out_valid || word_kind == DEC_KIND_CODEWORD ||
      (out_sop && out_eop && (word_kind != DEC_KIND_DROPPED || out_result[CW_RES_DROPPED])));

  rest_marked :
  assert property (@(posedge clk) !rst_n || start || !out_valid || word_kind != DEC_KIND_EMPTY ||
      out_tag[CW_TAG_LAST] == rest_last);

  // the engine's entry pointer agrees with the one we keep
  entry_in_step :
  assert property (@(posedge clk) !rst_n || start || alloc_entry == alloc_next);

  // the bounded check must reach a rest token of four words and a second
  // codeword item
  rest_of_four :
  cover property (@(posedge clk) rst_n && word_taken && rest_last && word_number == 8'd3);

  second_codeword :
  cover property (@(posedge clk) rst_n && word_taken && codeword_last && codeword_serial == 4'd1);

endmodule
