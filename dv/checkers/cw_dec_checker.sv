// Decoder invariants: no silent input loss, arrival order kept, output handshake
module cw_dec_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         in_enable,
    input logic         usa_cw_valid,
    input logic         usa_cw_sop,
    input logic [  7:0] usa_cw_count,
    input logic [ 55:0] usa_cw_tag,
    input logic         load_start,
    input logic         load_last,
    input logic         in_ready,
    input logic         out_room,
    input logic [  2:0] in_used,
    input logic [  2:0] out_used,
    input logic         in_drop,
    input logic         order_push,
    input logic         order_full,
    input logic         order_room,
    input logic         ovf_valid,
    input logic         asm_word,
    input logic         asm_end,
    input logic         held_valid,
    input logic         now_valid,
    input logic         now_extra,
    input logic [  5:0] asm_end_col,
    input logic [  8:0] asm_end_pos,
    input logic         dec_out_valid,
    input logic         dec_out_ready,
    input logic [255:0] dec_out_data,
    input logic [  5:0] dec_out_bytes,
    input logic         dec_out_sop,
    input logic         dec_out_eop,
    input logic [ 55:0] dec_out_tag,
    input logic [ 21:0] dec_out_result
);

  localparam int TAG_EMPTY = 29;
  localparam int TAG_STATUS_LO = 16;
  localparam logic [1:0] STATUS_DISCOVERY = 2'd3;
  localparam int TAG_LAST = 30;
  localparam int TAG_INFO_LEN_LO = 18;
  localparam int TAG_SEQ_LO = 40;
  localparam int RES_DROPPED = 21;
  localparam int RES_CORR_LO = 4;

  wire [319:0] out_bundle = {dec_out_data, dec_out_bytes, dec_out_sop, dec_out_eop, dec_out_tag};

  // output handshake
  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid && !dec_out_ready |=> dec_out_valid)
  else $error("decoder output dropped valid before ready");

  out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid && !dec_out_ready |=> $stable(
      out_bundle
  ) && $stable(
      dec_out_result
  ))
  else $error("decoder output changed while stalled");

  out_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid |-> dec_out_bytes <= 6'd32)
  else $error("decoder output word with %0d bytes", dec_out_bytes);

  token_is_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_out_valid && (dec_out_tag[TAG_EMPTY] || dec_out_result[RES_DROPPED])
      |-> dec_out_sop && dec_out_eop && dec_out_bytes == 6'd0)
  else $error("empty token or dropped placeholder is not a single empty word");

  // buffers
  in_slots_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_used <= 3'd4)
  else $error("input buffer holds %0d codewords", in_used);

  out_entries_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_used <= 3'd4)
  else $error("output buffer holds %0d codewords", out_used);

  load_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> in_ready && out_room)
  else $error("codeword loaded without a complete input or a free output entry");

  // a codeword without a slot is dropped and counted, never lost silently
  full_input_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_enable && usa_cw_valid && usa_cw_sop && !usa_cw_tag[TAG_EMPTY]
      && in_used == 3'd4 && !load_last |=> in_drop)
  else $error("codeword arrived at a full input buffer without a drop");

  // an arrival without room in the order queue waits as an overflow placeholder
  overflow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_enable && usa_cw_valid && usa_cw_sop && !order_room |=> ovf_valid)
  else $error("arrival at a full order queue was not held as a placeholder");

  order_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full)
  else $error("arrival order queue overflowed");

  // A codeword may end short, but never carries more samples than its
  // info_len gives: only its last word can reach the end of column 44.
  codeword_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_end |-> asm_end_col < 6'd45 || (asm_end_col == 6'd45 && asm_end_pos == 9'd0))
  else $error("codeword ended at column %0d position %0d", asm_end_col, asm_end_pos);

  codeword_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) asm_word && !asm_end |-> asm_end_col < 6'd45)
  else $error("codeword runs past its last parity column");

  // at most one column write waits for its bank
  column_write_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !now_extra)
  else $error("input buffer had three column writes in two cycles");

  // Output order equals arrival order. A rest token leaves as one word per
  // codeword, and a dropped item stands for the run of arrivals from the one
  // named by its offset up to the newest, whose burst it counts in corrected.
  logic [55:0] arrival_tag[$];
  int arrival_rest[$];
  int rest_sent;

  function automatic bit run_matches(logic [55:0] tag, int codewords);
    logic [15:0] newest;
    int counted;
    newest  = tag[TAG_SEQ_LO+:16];
    counted = 0;
    if (arrival_tag.size() == 0 || arrival_tag[0][TAG_SEQ_LO+:16] != tag[15:0]) return 0;
    while (arrival_tag.size() != 0) begin
      logic [55:0] head;
      int weight;
      head   = arrival_tag.pop_front();
      weight = arrival_rest.pop_front();
      if (head[TAG_STATUS_LO+:2] == STATUS_DISCOVERY) weight = 0;
      else if (weight == 0) weight = 1;
      counted = (head[TAG_SEQ_LO+:16] == newest) ? counted + weight : 0;
      if (counted == codewords && head[55:16] == tag[55:16]) return 1;
      if (counted > codewords) return 0;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_tag.delete();
      arrival_rest.delete();
      rest_sent = 0;
    end else begin
      if (dec_out_valid && dec_out_ready && dec_out_sop) begin
        if (dec_out_result[RES_DROPPED]) begin
          dropped_run_in_order :
          assert (rest_sent == 0 && run_matches(dec_out_tag, int'(dec_out_result[RES_CORR_LO+:15])))
          else
            $error(
                "dropped item %h (%0d codewords) matches no run of arrivals",
                dec_out_tag,
                dec_out_result[RES_CORR_LO+:15]
            );
        end else begin
          logic [55:0] expected;
          bit last_word;
          expected  = (arrival_tag.size() != 0) ? arrival_tag[0] : 'x;
          last_word = arrival_rest.size() == 0 || rest_sent + 1 >= arrival_rest[0];
          if (!last_word) begin
            expected[TAG_INFO_LEN_LO+:11] = 11'd1824;
            expected[TAG_LAST] = 1'b0;
          end
          order_in_sequence :
          assert (arrival_tag.size() != 0 && expected == dec_out_tag)
          else $error("decoder output tag %h out of arrival order", dec_out_tag);
          empty_result_zero :
          assert (!dec_out_tag[TAG_EMPTY] || dec_out_result == '0)
          else $error("empty token %h left with result %h", dec_out_tag, dec_out_result);
          if (last_word) begin
            if (arrival_tag.size() != 0) begin
              void'(arrival_tag.pop_front());
              void'(arrival_rest.pop_front());
            end
            rest_sent = 0;
          end else begin
            rest_sent++;
          end
        end
      end
      if (in_enable && usa_cw_valid && usa_cw_sop) begin
        arrival_tag.push_back(usa_cw_tag);
        arrival_rest.push_back(usa_cw_tag[TAG_EMPTY] ? int'(usa_cw_count) : 0);
      end
    end
  end

endmodule

bind cw_dec cw_dec_checker u_dec_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_enable     (dec_init_done),
    .usa_cw_valid  (usa_cw_valid),
    .usa_cw_sop    (usa_cw_sop),
    .usa_cw_count  (usa_cw_count),
    .usa_cw_tag    (usa_cw_tag),
    .load_start    (load_start),
    .load_last     (u_in.load_last),
    .in_ready      (in_ready),
    .out_room      (out_room),
    .in_used       (in_used),
    .out_used      (out_used),
    .in_drop       (in_drop),
    .order_push    (order_push),
    .order_full    (order_full),
    .order_room    (u_in.order_room),
    .ovf_valid     (u_in.ovf_valid),
    .asm_word      (u_in.a_valid),
    .asm_end       (u_in.a_valid && u_in.a_eop),
    .held_valid    (u_in.held_valid),
    .now_valid     (u_in.now_valid),
    .now_extra     (u_in.now_extra),
    .asm_end_col   (u_in.next_col),
    .asm_end_pos   (u_in.next_pos),
    .dec_out_valid (dec_out_valid),
    .dec_out_ready (dec_out_ready),
    .dec_out_data  (dec_out_data),
    .dec_out_bytes (dec_out_bytes),
    .dec_out_sop   (dec_out_sop),
    .dec_out_eop   (dec_out_eop),
    .dec_out_tag   (dec_out_tag),
    .dec_out_result(dec_out_result)
);

// Engine invariants: the Q fifo never overruns and a slot never has more
// layers in flight than the pipeline can hold
module cw_dec_core_checker #(
    parameter int QD = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       q_write,
    input logic       q_read,
    input logic [2:0] inflight0,
    input logic [2:0] inflight1,
    input logic [1:0] slot_active,
    input logic       copy_busy,
    input logic       copy_slot,
    input logic       w3_write,
    input logic       w3_slot
);

  int q_fill;

  always @(posedge clk) begin
    if (!rst_n) q_fill <= 0;
    else q_fill <= q_fill + (q_write ? 1 : 0) - (q_read ? 1 : 0);
  end

  q_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) q_fill <= QD && q_fill >= 0)
  else $error("Q fifo holds %0d groups of %0d", q_fill, QD);

  q_read_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) q_read |-> q_fill > 0 || q_write)
  else $error("Q fifo read while empty");

  inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) inflight0 <= 3'd4 && inflight1 <= 3'd4)
  else $error("too many layers in flight");

  // a slot's banks take either the load or the write-back, never both
  no_write_back_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy && w3_write |-> w3_slot != copy_slot)
  else $error("write-back into a slot that is being loaded");

  copy_into_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> !slot_active[copy_slot])
  else $error("copy into a slot that still holds a codeword");

endmodule

// the Q fifo holds four rows of groups
bind cw_dec_core cw_dec_core_checker #(
    .QD(4 * 32 / DEC_P)
) u_core_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .q_write    (u_layer.s2_valid),
    .q_read     (u_layer.q_read),
    .inflight0  (slot_inflight[0]),
    .inflight1  (slot_inflight[1]),
    .slot_active(slot_active),
    .copy_busy  (copy_busy),
    .copy_slot  (copy_slot),
    .w3_write   (w3_write),
    .w3_slot    (w3_slot)
);

// Arrival side: every arrival is named by exactly one order queue entry, in
// arrival order, and a dropped item names its run as the output does
module cw_dec_in_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        in_enable,
    input logic        usa_cw_valid,
    input logic        usa_cw_sop,
    input logic [ 7:0] usa_cw_count,
    input logic [55:0] usa_cw_tag,
    input logic        order_push,
    input logic [ 1:0] order_kind,
    input logic [55:0] order_tag,
    input logic [14:0] order_number,
    input logic [ 5:0] order_count
);

  localparam int TAG_EMPTY = 29;
  localparam int TAG_STATUS_LO = 16;
  localparam int TAG_SEQ_LO = 40;
  localparam logic [1:0] STATUS_DISCOVERY = 2'd3;
  localparam logic [1:0] KIND_EMPTY = 2'd1;
  localparam logic [1:0] KIND_DROPPED = 2'd2;

  logic [55:0] arrival_tag[$];
  int arrival_codewords[$];
  int named;

  // arrivals named by the entry now on its way, 0 if it names none rightly
  function automatic int entry_span();
    int counted;
    if (arrival_tag.size() == 0) return 0;
    if (order_kind != KIND_DROPPED) begin
      if (arrival_tag[0] !== order_tag) return 0;
      if ((order_kind == KIND_EMPTY) != order_tag[TAG_EMPTY]) return 0;
      if (order_kind == KIND_EMPTY && int'(order_number) + 1 != arrival_codewords[0]) return 0;
      return 1;
    end
    if (arrival_tag[0][TAG_SEQ_LO+:16] != order_tag[15:0]) return 0;
    counted = 0;
    for (int index = 0; index < arrival_tag.size(); index++) begin
      counted = (arrival_tag[index][TAG_SEQ_LO+:16] == order_tag[TAG_SEQ_LO+:16]) ?
          counted + arrival_codewords[index] : 0;
      if (counted == int'(order_number) && arrival_tag[index][55:16] == order_tag[55:16])
        return index + 1;
      if (counted > int'(order_number)) return 0;
    end
    return 0;
  endfunction

  always_comb named = order_push ? entry_span() : 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_tag.delete();
      arrival_codewords.delete();
    end else begin
      for (int index = 0; index < named; index++) begin
        void'(arrival_tag.pop_front());
        void'(arrival_codewords.pop_front());
      end
      if (in_enable && usa_cw_valid && usa_cw_sop) begin
        arrival_tag.push_back(usa_cw_tag);
        arrival_codewords.push_back(
            (usa_cw_tag[TAG_STATUS_LO+:2] == STATUS_DISCOVERY) ? 0 :
            (usa_cw_tag[TAG_EMPTY] && usa_cw_count != 0) ? int'(usa_cw_count) : 1);
      end
    end
  end

  entry_names_arrivals :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> named != 0)
  else
    $error(
        "order entry %h (kind %0d, number %0d) names no run of waiting arrivals",
        order_tag,
        order_kind,
        order_number
    );

  // with room in the order queue, no arrival waits three cycles for its entry
  int room_run;

  always @(posedge clk) begin
    if (!rst_n || (in_enable && usa_cw_valid && usa_cw_sop) || order_count >= 6'd30) room_run <= 0;
    else if (room_run < 3) room_run <= room_run + 1;
  end

  arrivals_named :
  assert property (@(posedge clk) disable iff (!rst_n) room_run == 3 |-> arrival_tag.size() == 0)
  else $error("%0d arrivals wait for an order entry", arrival_tag.size());

endmodule

bind cw_dec_in cw_dec_in_checker u_dec_in_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_enable   (in_enable),
    .usa_cw_valid(usa_cw_valid),
    .usa_cw_sop  (usa_cw_sop),
    .usa_cw_count(usa_cw_count),
    .usa_cw_tag  (usa_cw_tag),
    .order_push  (order_push),
    .order_kind  (order_kind),
    .order_tag   (order_tag),
    .order_number(order_number),
    .order_count (order_count)
);

// Output side: every word belongs to the oldest order entry not yet sent, a
// codeword item is framed by its length, and the k-th codeword item carries
// the result of the k-th loaded entry
module cw_dec_out_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         order_push,
    input logic [  1:0] order_kind,
    input logic [ 55:0] order_tag,
    input logic [ 14:0] order_number,
    input logic         out_alloc,
    input logic [  1:0] out_alloc_entry,
    input logic         done_valid,
    input logic [  1:0] done_entry,
    input logic [  3:0] done_iter,
    input logic         dec_out_valid,
    input logic         dec_out_ready,
    input logic [  5:0] dec_out_bytes,
    input logic         dec_out_sop,
    input logic         dec_out_eop,
    input logic [ 55:0] dec_out_tag,
    input logic [ 21:0] dec_out_result
);

  localparam logic [1:0] KIND_CODEWORD = 2'd0;
  localparam logic [1:0] KIND_EMPTY = 2'd1;
  localparam logic [1:0] KIND_DROPPED = 2'd2;
  localparam int TAG_LAST = 30;
  localparam int TAG_INFO_LEN_LO = 18;
  localparam int RES_DROPPED = 21;
  localparam int RES_CORR_LO = 4;

  // entries pushed and not yet sent, oldest first
  logic [1:0] entry_kind[$];
  logic [55:0] entry_tag[$];
  int entry_words[$];
  int words_sent;

  // results of the loaded entries, in load order
  logic [1:0] loaded_entry[$];
  logic [3:0] entry_iter[4];
  logic [1:0] loads;

  wire word_taken = dec_out_valid && dec_out_ready;
  wire [1:0] head_kind = (entry_kind.size() != 0) ? entry_kind[0] : 2'd3;
  wire [55:0] head_tag = (entry_tag.size() != 0) ? entry_tag[0] : '0;
  wire [31:0] head_words = (entry_words.size() != 0) ? entry_words[0] : 0;
  wire head_last = words_sent + 1 >= head_words;

  // the tag a word of the head entry must carry
  logic [55:0] expected_tag;

  always_comb begin
    expected_tag = head_tag;
    if (head_kind == KIND_EMPTY && !head_last) begin
      expected_tag[TAG_INFO_LEN_LO+:11] = 11'd1824;
      expected_tag[TAG_LAST] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_kind.delete();
      entry_tag.delete();
      entry_words.delete();
      loaded_entry.delete();
      words_sent = 0;
      loads <= 2'd0;
    end else begin
      if (word_taken && entry_kind.size() != 0) begin
        if (head_last) begin
          if (head_kind == KIND_CODEWORD && loaded_entry.size() != 0) void'(loaded_entry.pop_front());
          void'(entry_kind.pop_front());
          void'(entry_tag.pop_front());
          void'(entry_words.pop_front());
          words_sent = 0;
        end else begin
          words_sent++;
        end
      end
      if (order_push) begin
        entry_kind.push_back(order_kind);
        entry_tag.push_back(order_tag);
        if (order_kind == KIND_CODEWORD)
          entry_words.push_back((int'(order_tag[TAG_INFO_LEN_LO+:11]) + 31) / 32);
        else if (order_kind == KIND_EMPTY) entry_words.push_back(int'(order_number[7:0]) + 1);
        else entry_words.push_back(1);
      end
      if (out_alloc) loaded_entry.push_back(out_alloc_entry);
      if (out_alloc) loads <= loads + 2'd1;
      if (done_valid) entry_iter[done_entry] <= done_iter;
    end
  end

  follows_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_out_valid |-> entry_kind.size() != 0 && dec_out_tag == expected_tag)
  else $error("decoder output word %h is not of the oldest order entry", dec_out_tag);

  codeword_framed :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid && head_kind == KIND_CODEWORD |->
      dec_out_sop == (words_sent == 0) && dec_out_eop == head_last)
  else $error("codeword item framed wrong at word %0d of %0d", words_sent, head_words);

  codeword_entry :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid && head_kind == KIND_CODEWORD |->
      loaded_entry.size() != 0 && dec_out_result[3:0] == entry_iter[loaded_entry[0]])
  else $error("codeword item carries the result of another entry");

  token_words :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid && head_kind != KIND_CODEWORD |->
      dec_out_sop && dec_out_eop && (head_kind != KIND_DROPPED || dec_out_result[RES_DROPPED]))
  else $error("token word %h not a one-word item", dec_out_tag);

  // entries are loaded in turn
  entry_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_alloc_entry == loads)
  else $error("entry %0d loaded where %0d is next", out_alloc_entry, loads);

endmodule

bind cw_dec_out cw_dec_out_checker u_dec_out_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .order_push     (order_push),
    .order_kind     (order_kind),
    .order_tag      (order_tag),
    .order_number   (order_number),
    .out_alloc      (out_alloc),
    .out_alloc_entry(out_alloc_entry),
    .done_valid     (done_valid),
    .done_entry     (done_entry),
    .done_iter      (done_iter),
    .dec_out_valid  (dec_out_valid),
    .dec_out_ready  (dec_out_ready),
    .dec_out_bytes  (dec_out_bytes),
    .dec_out_sop    (dec_out_sop),
    .dec_out_eop    (dec_out_eop),
    .dec_out_tag    (dec_out_tag),
    .dec_out_result (dec_out_result)
);

// Syndrome check of a forced codeword: it has the entry's RAMs to itself, runs
// for exactly seven rows of reads, and never starts while one is under way
module cw_dec_check_checker #(
    parameter int DEC_P = 8
) (
    input logic clk,
    input logic rst_n,
    input logic check_start,
    input logic check_read,
    input logic check_done,
    input logic col_read
);

  localparam int Reads = 7 * 32 / DEC_P;

  int running;

  always @(posedge clk) begin
    if (!rst_n) running <= 0;
    else if (check_start) running <= 1;
    else if (check_done) running <= 0;
  end

  check_owns_ram :
  assert property (@(posedge clk) disable iff (!rst_n) !(check_read && col_read))
  else $error("syndrome check read and emitter column read in one cycle");

  check_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> running == 0)
  else $error("syndrome check started while another runs");

  check_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_start |=> check_read [* Reads] ##1 !check_read ##2 check_done)
  else $error("syndrome check did not read %0d groups and finish", Reads);

endmodule

bind cw_dec_out cw_dec_check_checker #(
    .DEC_P(DEC_P)
) u_dec_check_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .check_start(check_start),
    .check_read (check_read),
    .check_done (check_done),
    .col_read   (col_read)
);
