// Proof of the decoder output order: items leave as the order queue names them
module cw_dec_out_formal #(
    parameter STEERED = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        push,
    input logic [ 1:0] push_kind,
    input logic [10:0] push_len,
    input logic [ 7:0] push_number,
    input logic [ 3:0] push_tokens,
    input logic        alloc,
    input logic        done,
    input logic [ 1:0] done_pick,
    input logic        done_forced,
    input logic        out_ready
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_dec_params.vh"

  localparam P = 2;
  localparam Z = 384;
  localparam PLACE_W = 5;
  localparam ORDER_W = CW_RES_ITER_W + CW_RES_CORR_W + DEC_KIND_W + CW_TAG_W;
  localparam OUT_W = CW_WORD_W + CW_BYTE_CNT_W + 2 + CW_TAG_W + CW_RES_W;
  localparam [1:0] EMIT_IDLE = 2'd0;
  localparam [1:0] EMIT_COUNT = 2'd1;
  localparam [1:0] EMIT_SEND = 2'd2;
  localparam [1:0] EMIT_CHECK = 2'd3;
  // 32 circulants a row, read P a cycle
  localparam [3:0] CHECK_GROUP_LAST = 4'(32 / P - 1);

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
  logic [3:0] alloc_serial;
  logic [3:0] entry_waiting;
  logic [3:0] entry_serial      [0:3];

  always_comb begin
    if (push) assume (!order_full && push_kind != 2'd3);
    if (push && push_kind == DEC_KIND_CODEWORD) assume (push_len != 11'd0 && push_len <= 11'd64);
    if (push && push_kind == DEC_KIND_EMPTY) assume (push_number <= 8'd3);
    if (alloc) assume (out_room && codewords_waiting != 8'd0);
    if (done) assume (entry_waiting[done_pick]);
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
      .order_tokens   (push_tokens),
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
      .done_forced    (done_forced),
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
  wire word_taken = out_valid && out_ready;
  wire [7:0] word_id = out_tag[CW_TAG_ONU_LO+:CW_ONU_W];
  wire [1:0] word_kind = out_tag[CW_TAG_STATUS_LO+:CW_STATUS_W];
  wire [10:0] word_len = out_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
  wire [7:0] word_number = out_tag[CW_TAG_OFFSET_LO+:8];
  wire [6:0] codeword_words = ({1'b0, word_len[10:5]}) + {6'd0, word_len[4:0] != 5'd0};
  wire [5:0] last_bytes = (word_len[4:0] == 5'd0) ? 6'd32 : {1'b0, word_len[4:0]};

  logic [7:0] out_id;
  logic [6:0] out_words;
  logic [3:0] codeword_serial;
  logic [3:0] issue_serial;

  wire codeword_last = word_kind == DEC_KIND_CODEWORD && {1'b0, out_words} + 8'd1 == {1'b0, codeword_words};
  wire rest_last = word_kind == DEC_KIND_EMPTY && {1'b0, out_words} == word_number;
  wire item_last = codeword_last || rest_last || word_kind == DEC_KIND_DROPPED;

  // the emitter has sent the last word of its codeword and frees the entry
  wire entry_release = u_dut.order_ready && u_dut.emit_state == EMIT_SEND;

  // ghost state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_id <= 8'd0;
      codewords_waiting <= 8'd0;
      alloc_next <= 2'd0;
      alloc_serial <= 4'd0;
      issue_serial <= 4'd0;
      entry_waiting <= 4'd0;
      for (int e = 0; e < 4; e++) entry_serial[e] <= 4'd0;
      out_id <= 8'd0;
      out_words <= 7'd0;
      codeword_serial <= 4'd0;
    end else begin
      if (push) push_id <= push_id + 8'd1;
      codewords_waiting <= codewords_waiting + {7'd0, push && push_kind == DEC_KIND_CODEWORD} -
          {7'd0, alloc};
      if (done) entry_waiting[done_pick] <= 1'b0;
      if (alloc) begin
        entry_waiting[alloc_next] <= 1'b1;
        entry_serial[alloc_next] <= alloc_serial;
        alloc_next <= alloc_next + 2'd1;
        alloc_serial <= alloc_serial + 4'd1;
      end
      if (entry_release) issue_serial <= issue_serial + 4'd1;
      if (word_taken) begin
        out_words <= item_last ? 7'd0 : out_words + 7'd1;
        if (item_last) out_id <= out_id + 8'd1;
        if (codeword_last) codeword_serial <= codeword_serial + 4'd1;
      end
    end
  end

  // every word belongs to the oldest order entry that has not finished, so
  // items leave in push order and never interleave
  wire follows_order = !word_taken || word_id == out_id;

  // a word never comes from an entry that was not pushed
  wire pushed_first = !out_valid || word_id != push_id;

  // a codeword item is its own entry's words, first and last marked
  wire codeword_framed = !out_valid || word_kind != DEC_KIND_CODEWORD ||
      (out_sop == (out_words == 7'd0) && out_eop == codeword_last &&
      (!codeword_last || out_bytes == last_bytes));

  // the k-th codeword item carries the result of the k-th loaded entry
  wire codeword_entry = !out_valid || word_kind != DEC_KIND_CODEWORD ||
      out_result[CW_RES_ITER_LO+:CW_RES_ITER_W] == codeword_serial;

  // A token leaves as one-word items, a rest token as its count of them.
  // The corrected-bit field is left out, because it would bring the
  // decision RAMs and their bit counts into the proof.
  wire token_words = !out_valid || word_kind == DEC_KIND_CODEWORD ||
      (out_sop && out_eop && (word_kind != DEC_KIND_DROPPED || out_result[CW_RES_DROPPED]));
  wire rest_marked = !out_valid || word_kind != DEC_KIND_EMPTY || out_tag[CW_TAG_LAST] == rest_last;

  // the engine's entry pointer agrees with the one we keep
  wire entry_in_step = alloc_entry == alloc_next;

  // Helper invariants for the induction. The words in flight (the output
  // FIFO, oldest first, then the word being assembled) must continue the
  // output from the word expected next, one position each, and end where
  // the emitter stands in the head entry of the order queue.
  wire [ORDER_W-1:0] order_mem[0:31];
  wire [OUT_W-1:0] out_mem[0:3];

  for (genvar s = 0; s < 32; s++) begin : g_order_slot
    assign order_mem[s] = u_dut.u_order.fifo_mem[s];
  end

  for (genvar s = 0; s < 4; s++) begin : g_out_slot
    assign out_mem[s] = u_dut.u_out.fifo_mem[s];
  end

  wire [4:0] order_rd = u_dut.u_order.fifo_rd_ptr;
  wire [4:0] order_wr = u_dut.u_order.fifo_wr_ptr;
  wire [5:0] order_count = u_dut.u_order.fifo_count;
  wire [1:0] out_rd = u_dut.u_out.fifo_rd_ptr;
  wire [1:0] out_wr = u_dut.u_out.fifo_wr_ptr;
  wire [2:0] out_count = u_dut.u_out.fifo_count;

  // Order entries as the harness pushes them. The push number runs with the
  // write pointer, so an entry's number is its slot and the lap it was
  // written in, which keeps adders out of the per-slot terms.
  wire [2:0] lap = push_id[7:5];
  wire [2:0] lap_before = lap - 3'd1;
  logic order_entries_ok;

  always_comb begin
    order_entries_ok = 1'b1;
    for (int s = 0; s < 32; s++) begin
      automatic logic [CW_TAG_W-1:0] tag = order_mem[s][CW_TAG_W-1:0];
      automatic logic [1:0] kind = order_mem[s][CW_TAG_W+:DEC_KIND_W];
      automatic logic [CW_RES_CORR_W-1:0] number = order_mem[s][CW_TAG_W+DEC_KIND_W+:CW_RES_CORR_W];
      automatic logic [10:0] length = tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
      automatic logic [7:0] offset = tag[CW_TAG_OFFSET_LO+:8];
      automatic logic after_write = 5'(s) >= order_wr;
      automatic logic after_read = 5'(s) >= order_rd;
      automatic logic wrapped = order_rd > order_wr;
      automatic logic span = wrapped ? after_read || !after_write : after_read && !after_write;
      automatic logic held = order_count[5] || span;
      if (held) begin
        if (tag[CW_TAG_ONU_LO+:CW_ONU_W] != {after_write ? lap_before : lap, 5'(s)})
          order_entries_ok = 1'b0;
        if (tag[CW_TAG_STATUS_LO+:CW_STATUS_W] != kind || kind == 2'd3) order_entries_ok = 1'b0;
        if (kind == DEC_KIND_CODEWORD && (length == 11'd0 || length > 11'd64 || offset != 8'd0 ||
            tag[CW_TAG_LAST]))
          order_entries_ok = 1'b0;
        if (kind != DEC_KIND_CODEWORD && (length != 11'd0 || number != {7'd0, offset}))
          order_entries_ok = 1'b0;
        if (kind == DEC_KIND_EMPTY && (offset > 8'd3 || !tag[CW_TAG_LAST])) order_entries_ok = 1'b0;
        if (kind == DEC_KIND_DROPPED && tag[CW_TAG_LAST]) order_entries_ok = 1'b0;
      end
    end
  end

  // the head entry and where the emitter stands in it
  wire [ORDER_W-1:0] head = order_mem[order_rd];
  wire [CW_TAG_W-1:0] head_tag = head[CW_TAG_W-1:0];
  wire [1:0] head_kind = head[CW_TAG_W+:DEC_KIND_W];
  wire [7:0] head_id = head_tag[CW_TAG_ONU_LO+:CW_ONU_W];
  wire [7:0] head_number = head[CW_TAG_W+DEC_KIND_W+:8];
  wire [10:0] head_len = head_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
  wire [5:0] head_words = 6'({1'b0, head_len[10:5]} + {6'd0, head_len[4:0] != 5'd0});
  wire [1:0] emit_state = u_dut.emit_state;
  wire [7:0] head_position = (emit_state == EMIT_SEND) ? {2'd0, u_dut.emit_word} : u_dut.token_word;

  // words in flight, checked one after the other
  logic flight_ok;
  logic [7:0] end_id;
  logic [6:0] end_words;
  logic [3:0] end_serial;

  always_comb begin
    flight_ok  = 1'b1;
    end_id     = out_id;
    end_words  = out_words;
    end_serial = codeword_serial;
    for (int j = 0; j < 5; j++) begin
      automatic logic [1:0] slot = out_rd + 2'(j);
      automatic logic [OUT_W-1:0] word = (j < 4) ? out_mem[slot] : u_dut.out_fifo_in_data;
      automatic logic present = (j < 4) ? (3'(j) < out_count) : u_dut.send_v1;
      automatic logic [CW_RES_W-1:0] result = word[CW_RES_W-1:0];
      automatic logic [CW_TAG_W-1:0] tag = word[CW_RES_W+:CW_TAG_W];
      automatic logic eop = word[CW_RES_W+CW_TAG_W];
      automatic logic sop = word[CW_RES_W+CW_TAG_W+1];
      automatic logic [5:0] bytes = word[CW_RES_W+CW_TAG_W+2+:CW_BYTE_CNT_W];
      automatic logic [1:0] kind = tag[CW_TAG_STATUS_LO+:CW_STATUS_W];
      automatic logic [10:0] length = tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
      automatic logic [7:0] offset = tag[CW_TAG_OFFSET_LO+:8];
      automatic logic [6:0] words = {1'b0, length[10:5]} + {6'd0, length[4:0] != 5'd0};
      automatic logic last = 1'b1;
      if (present) begin
        if (tag[CW_TAG_ONU_LO+:CW_ONU_W] != end_id || kind == 2'd3) flight_ok = 1'b0;
        if (j == 4 && kind != DEC_KIND_CODEWORD) flight_ok = 1'b0;
        if (kind == DEC_KIND_CODEWORD) begin
          last = end_words + 7'd1 == words;
          if (length == 11'd0 || length > 11'd64 || end_words >= words) flight_ok = 1'b0;
          if (sop != (end_words == 7'd0) || eop != last) flight_ok = 1'b0;
          if (last && bytes != ((length[4:0] == 5'd0) ? 6'd32 : {1'b0, length[4:0]}))
            flight_ok = 1'b0;
          if (result[CW_RES_ITER_LO+:CW_RES_ITER_W] != end_serial) flight_ok = 1'b0;
        end else if (kind == DEC_KIND_EMPTY) begin
          last = {1'b0, end_words} == offset;
          if (!sop || !eop || offset > 8'd3 || {1'b0, end_words} > offset) flight_ok = 1'b0;
          if (tag[CW_TAG_LAST] != last) flight_ok = 1'b0;
        end else begin
          if (!sop || !eop || !result[CW_RES_DROPPED] || end_words != 7'd0) flight_ok = 1'b0;
        end
        end_words = last ? 7'd0 : end_words + 7'd1;
        if (last) end_id = end_id + 8'd1;
        if (last && kind == DEC_KIND_CODEWORD) end_serial = end_serial + 4'd1;
      end
    end
  end

  // entries between the emitter's and the next to load, oldest first
  logic entries_ok;

  always_comb begin
    entries_ok = 1'b1;
    for (int j = 0; j < 4; j++) begin
      automatic logic [1:0] e = u_dut.emit_entry + 2'(j);
      if (3'(j) < u_dut.out_used) begin
        if (entry_serial[e] != issue_serial + 4'(j)) entries_ok = 1'b0;
        if (entry_waiting[e] == u_dut.ent_done[e]) entries_ok = 1'b0;
        if (u_dut.ent_done[e] && u_dut.ent_iter[e] != entry_serial[e]) entries_ok = 1'b0;
      end else begin
        if (entry_waiting[e] || u_dut.ent_done[e]) entries_ok = 1'b0;
      end
    end
  end

  // The syndrome check runs only in the check state, and its one pass is
  // reading, or its last group is on the way to check_done.
  wire check_reading = u_dut.u_check.reading;
  wire check_data_valid = u_dut.u_check.data_valid;
  wire check_fold_valid = u_dut.u_check.fold_valid;
  wire check_done = u_dut.u_check.check_done;
  wire check_data_last = check_data_valid && u_dut.u_check.data_row == DEC_LAST_ROW &&
      u_dut.u_check.data_group == CHECK_GROUP_LAST;
  wire check_fold_last = check_fold_valid && u_dut.u_check.fold_last;

  // helpers
  wire order_pointers = order_count <= 6'd32 && order_wr == order_rd + order_count[4:0] &&
      push_id[4:0] == order_wr;
  wire order_entries = order_entries_ok;
  wire out_pointers = {1'b0, out_count} + {3'd0, u_dut.send_v1} <= 4'd3 &&
      out_wr == out_rd + out_count[1:0];
  wire in_flight = flight_ok;
  wire flight_ends_at_head = end_serial == issue_serial && (order_count != 6'd0 ?
      (end_id == head_id && {1'b0, end_words} == head_position) :
      (end_id == push_id && end_words == 7'd0 && emit_state == EMIT_IDLE && u_dut.token_word == 8'd0));
  wire emitter_on_head = emit_state == EMIT_IDLE ||
      (order_count != 6'd0 && head_kind == DEC_KIND_CODEWORD &&
      u_dut.emit_tag == head_tag && u_dut.emit_words == head_words && u_dut.out_used != 3'd0 &&
      u_dut.ent_done[u_dut.emit_entry] && (emit_state != EMIT_SEND ? !u_dut.send_v1 :
      u_dut.emit_word < u_dut.emit_words));
  wire token_on_head = u_dut.token_word == 8'd0 ||
      (emit_state == EMIT_IDLE && order_count != 6'd0 && head_kind == DEC_KIND_EMPTY &&
      u_dut.token_word <= head_number);
  wire word_entry = !u_dut.send_v1 ||
      (u_dut.send_last_v1 ? u_dut.emit_entry_v1 + 2'd1 == u_dut.emit_entry :
      u_dut.emit_entry_v1 == u_dut.emit_entry);
  wire check_in_step = emit_state != EMIT_CHECK ?
      !check_reading && !check_data_valid && !check_fold_valid && !check_done :
      (check_reading ? !check_data_last && !check_fold_last && !check_done :
      check_data_valid ? check_data_last && !check_fold_last && !check_done :
      check_fold_valid ? check_fold_last && !check_done : check_done);
  wire entries_in_step = u_dut.out_used <= 3'd4 &&
      alloc_next == u_dut.emit_entry + u_dut.out_used[1:0] &&
      alloc_serial == issue_serial + {1'b0, u_dut.out_used} && entries_ok;

  // The rules and their helpers are asserted as one. With an assertion each,
  // Yices takes more than twice as long over the same induction.
  wire [16:0] rules_hold = {
    follows_order,
    pushed_first,
    codeword_framed,
    codeword_entry,
    token_words,
    rest_marked,
    entry_in_step,
    order_pointers,
    order_entries,
    out_pointers,
    in_flight,
    flight_ends_at_head,
    emitter_on_head,
    token_on_head,
    word_entry,
    entries_in_step,
    check_in_step
  };

  always_comb if (rst_n && !start) rules : assert (&rules_hold);

  // The cover task must reach a rest token of four words and a second
  // codeword item. It runs steered, with the output always ready and the
  // engine loading and finishing entries as soon as it can and forcing none,
  // which keeps its search short.
  if (STEERED != 0) begin : g_steered
    always_comb begin
      assume (out_ready);
      assume (!done_forced);
      assume (alloc == (out_room && codewords_waiting != 8'd0));
      if (entry_waiting != 4'd0) assume (done);
    end
  end

  rest_of_four :
  cover property (@(posedge clk) rst_n && word_taken && rest_last && word_number == 8'd3);

  second_codeword :
  cover property (@(posedge clk) rst_n && word_taken && codeword_last && codeword_serial == 4'd1);

endmodule
