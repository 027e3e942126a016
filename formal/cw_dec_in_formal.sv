// Proof of the decoder arrival order: one order queue entry per arrival
module cw_dec_in_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        in_enable,
    input logic        cw_valid,
    input logic [ 7:0] cw_count,
    input logic        cw_sop,
    input logic        cw_eop,
    input logic        cw_empty,
    input logic [ 1:0] cw_status,
    input logic        cw_new_burst,
    input logic [ 2:0] cw_flags,
    input logic [15:0] cw_offset,
    input logic        load_start,
    input logic        load_read,
    input logic        load_last,
    input logic        order_pop,
    input logic [ 5:0] order_held
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_dec_params.vh"

  localparam HISTORY = 4;

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // ghost state: arrivals seen, the newest ones, and the entry boundary
  logic [7:0] next_id;
  logic [15:0] last_seq;
  logic [15:0] last_total;
  logic any_arrival;
  logic [7:0] pending;
  logic [7:0] done_id;
  logic done_any;
  logic [15:0] done_seq;
  logic [15:0] done_total;
  logic [15:0] first_seq;
  logic hist_valid[0:HISTORY-1];
  logic [7:0] hist_id[0:HISTORY-1];
  logic [15:0] hist_seq[0:HISTORY-1];
  logic [15:0] hist_total[0:HISTORY-1];

  // the arrival on the port now
  wire arrival = cw_valid && cw_sop;
  wire [15:0] arrival_seq = (any_arrival && !cw_new_burst) ? last_seq : last_seq + 16'd1;
  wire [7:0] arrival_codewords = (cw_status == CW_STATUS_DISCOVERY) ? 8'd0 :
      (cw_empty && cw_count != 8'd0) ? cw_count : 8'd1;
  wire [15:0] arrival_total = ((any_arrival && !cw_new_burst) ? last_total : 16'd0) +
      {8'd0, arrival_codewords};

  // Each arrival carries its serial number in the onu field and its burst's
  // running codeword count in info_len. The order logic passes both through,
  // so an entry tells which arrivals it names.
  logic [CW_TAG_W-1:0] cw_tag;

  always_comb begin
    cw_tag = {CW_TAG_W{1'b0}};
    cw_tag[CW_TAG_OFFSET_LO+:16] = cw_offset;
    cw_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] = cw_status;
    cw_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W] = arrival_total[CW_INFO_LEN_W-1:0];
    cw_tag[CW_TAG_EMPTY] = cw_empty;
    cw_tag[CW_TAG_LAST] = cw_flags[0];
    cw_tag[CW_TAG_FIRST] = cw_flags[1];
    cw_tag[CW_TAG_ONU_LO+:CW_ONU_W] = next_id;
    cw_tag[CW_TAG_SEQ_LO+:CW_SEQ_W] = arrival_seq;
  end

  // The aligner sends nothing before the decoder is enabled. A token is one
  // word and never a discovery response, and a burst has at most 181
  // codewords. A run stays under 128 arrivals, so that serial numbers do not
  // wrap.
  always_comb begin
    if (cw_valid) assume (in_enable);
    if (cw_valid && cw_empty) assume (cw_sop && cw_eop);
    if (cw_valid && cw_empty) assume (cw_status != CW_STATUS_DISCOVERY);
    if (arrival) assume (arrival_total <= 16'd181);
    if (arrival) assume (pending < 8'd127);
    if (!rst_n) assume (order_held <= DEC_ORDER_DEPTH);
  end

  // the engine loads one offered slot at a time
  logic in_ready;
  logic [2:0] in_used;
  logic loading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loading <= 1'b0;
    else if (load_start) loading <= 1'b1;
    else if (load_last) loading <= 1'b0;
  end

  always_comb begin
    if (load_start) assume (in_ready && !loading);
    if (load_last) assume (loading && !load_start);
    if (load_read) assume (loading);
  end

  // The order queue, as a count. It may hold entries from before the reset,
  // so that short traces reach a full queue.
  logic                     order_push;
  logic [   DEC_KIND_W-1:0] order_kind;
  logic [     CW_TAG_W-1:0] order_tag;
  logic [CW_RES_CORR_W-1:0] order_number;
  logic [              5:0] order_count;
  logic                     order_taken;

  assign order_taken = order_pop && (order_count != 6'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) order_count <= order_held;
    else order_count <= order_count + {5'd0, order_push} - {5'd0, order_taken};
  end

  cw_dec_in #(
      .DEC_P(2)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_enable         (in_enable),
      .usa_cw_valid      (cw_valid),
      .usa_cw_data       ('0),
      .usa_cw_count      (cw_count),
      .usa_cw_sop        (cw_sop),
      .usa_cw_eop        (cw_eop),
      .usa_cw_tag        (cw_tag),
      .load_start        (load_start),
      .load_read         (load_read),
      .load_place        ('0),
      .load_last         (load_last),
      .load_samples      (),
      .load_bound_col    (),
      .load_bound_fill   (),
      .load_end_col      (),
      .load_end_pos      (),
      .in_ready          (in_ready),
      .in_used           (in_used),
      .order_push        (order_push),
      .order_kind        (order_kind),
      .order_tag         (order_tag),
      .order_number      (order_number),
      .order_tokens      (),
      .order_count       (order_count),
      .in_force          (),
      .in_drop           (),
      .in_arrival_dropped()
  );

  // the entry pushed now: its newest arrival, and where it sits in the history
  wire    [ 7:0] entry_id = order_tag[CW_TAG_ONU_LO+:CW_ONU_W];
  wire    [15:0] entry_seq = order_tag[CW_TAG_SEQ_LO+:CW_SEQ_W];
  wire    [ 7:0] entry_span = entry_id - done_id;
  wire           entry_dropped = (order_kind == DEC_KIND_DROPPED);
  wire           entry_empty = order_tag[CW_TAG_EMPTY];

  logic          entry_known;
  logic   [15:0] entry_total;
  logic          after_known;
  logic   [15:0] after_seq;
  integer        place;

  always_comb begin
    entry_known = 1'b0;
    entry_total = 16'd0;
    after_known = 1'b0;
    after_seq   = 16'd0;
    for (place = HISTORY - 1; place >= 0; place = place - 1) begin
      if (hist_valid[place] && hist_id[place] == entry_id) begin
        entry_known = (hist_seq[place] == entry_seq);
        entry_total = hist_total[place];
      end
      if (hist_valid[place] && hist_id[place] == entry_id + 8'd1) begin
        after_known = 1'b1;
        after_seq   = hist_seq[place];
      end
    end
  end

  // codewords of the entry's newest burst that lie in its run
  wire [15:0] run_codewords = entry_total -
      ((done_any && done_seq == entry_seq) ? done_total : 16'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_id     <= 8'd0;
      last_seq    <= 16'd0;
      last_total  <= 16'd0;
      any_arrival <= 1'b0;
      pending     <= 8'd0;
      done_id     <= 8'hff;
      done_any    <= 1'b0;
      done_seq    <= 16'd0;
      done_total  <= 16'd0;
      first_seq   <= 16'd0;
      for (int index = 0; index < HISTORY; index++) begin
        hist_valid[index] <= 1'b0;
        hist_id[index]    <= 8'd0;
        hist_seq[index]   <= 16'd0;
        hist_total[index] <= 16'd0;
      end
    end else begin
      pending <= pending + {7'd0, arrival} - (order_push ? entry_span : 8'd0);
      if (order_push) begin
        done_id    <= entry_id;
        done_any   <= 1'b1;
        done_seq   <= entry_seq;
        done_total <= entry_total;
        if (after_known) first_seq <= after_seq;
      end
      if (arrival) begin
        next_id     <= next_id + 8'd1;
        last_seq    <= arrival_seq;
        last_total  <= arrival_total;
        any_arrival <= 1'b1;
        if ((order_push ? pending - entry_span : pending) == 8'd0) first_seq <= arrival_seq;
        hist_valid[0] <= 1'b1;
        hist_id[0]    <= next_id;
        hist_seq[0]   <= arrival_seq;
        hist_total[0] <= arrival_total;
        for (int index = 1; index < HISTORY; index++) begin
          hist_valid[index] <= hist_valid[index-1];
          hist_id[index]    <= hist_id[index-1];
          hist_seq[index]   <= hist_seq[index-1];
          hist_total[index] <= hist_total[index-1];
        end
      end
    end
  end

  // an entry names arrivals that have come and are not yet named
  entry_names_new :
  assert property (@(posedge clk) !rst_n || start || !order_push ||
      (entry_span != 8'd0 && entry_span <= pending));

  // an entry's newest arrival is a recent one with its own sequence number
  entry_recent :
  assert property (@(posedge clk) !rst_n || start || !order_push || entry_known);

  // only a dropped item may stand for more than one arrival
  entry_single :
  assert property (@(posedge clk) !rst_n || start || !order_push || entry_dropped ||
      entry_span == 8'd1);

  // the arrival after the entry is known once it has come
  entry_next_known :
  assert property (@(posedge clk) !rst_n || start || !order_push || pending == entry_span ||
      after_known);

  // an empty token entry stays one, and a codeword entry is no token
  entry_kind :
  assert property (@(posedge clk) !rst_n || start || !order_push || entry_dropped ||
      ((order_kind == DEC_KIND_EMPTY) == entry_empty));

  // a dropped item names the oldest arrival of its run by sequence number
  dropped_oldest :
  assert property (@(posedge clk) !rst_n || start || !order_push || !entry_dropped ||
      order_tag[CW_TAG_OFFSET_LO+:16] == first_seq);

  // and counts the codewords of its newest burst in the run
  dropped_codewords :
  assert property (@(posedge clk) !rst_n || start || !order_push || !entry_dropped ||
      {1'b0, order_number} == run_codewords);

  // a rest token's entry holds its count less one, a burst token's 0
  empty_words :
  assert property (@(posedge clk) !rst_n || start || !order_push ||
      order_kind != DEC_KIND_EMPTY || {1'b0, order_number} + 16'd1 == run_codewords);

  // Helper invariants for the induction. They tie the ghost state to the
  // overflow placeholder (ovf_valid, ovf_tag, ovf_codewords), which always
  // holds the arrivals after the entry that is on its way.
  wire [7:0] named_id = order_push ? entry_id : done_id;
  wire [15:0] named_seq = order_push ? entry_seq : done_seq;
  wire [15:0] named_total = order_push ? entry_total : done_total;
  wire named_any = order_push || done_any;
  wire [15:0] run_first_seq = order_push ? after_seq : first_seq;
  wire [CW_TAG_W-1:0] held_tag = u_dut.ovf_tag;

  pending_by_id :
  assert property (@(posedge clk) !rst_n || start || pending == next_id - 8'd1 - done_id);

  all_named :
  assert property (@(posedge clk) !rst_n || start || u_dut.ovf_valid || named_id == next_id - 8'd1);

  held_newest :
  assert property (@(posedge clk) !rst_n || start || !u_dut.ovf_valid ||
      (held_tag[CW_TAG_ONU_LO+:CW_ONU_W] == next_id - 8'd1 &&
       held_tag[CW_TAG_SEQ_LO+:CW_SEQ_W] == last_seq && any_arrival &&
       next_id - 8'd1 - named_id != 8'd0 && next_id - 8'd1 - named_id < 8'd128));

  held_oldest :
  assert property (@(posedge clk) !rst_n || start || !u_dut.ovf_valid ||
      held_tag[CW_TAG_OFFSET_LO+:16] == run_first_seq);

  held_codewords :
  assert property (@(posedge clk) !rst_n || start || !u_dut.ovf_valid ||
      {1'b0, u_dut.ovf_codewords} == last_total -
      ((named_any && named_seq == last_seq) ? named_total : 16'd0));

  history_ids :
  assert property (@(posedge clk) !rst_n || start ||
      ((!hist_valid[0] || hist_id[0] == next_id - 8'd1) &&
       (!hist_valid[1] || hist_id[1] == next_id - 8'd2) &&
       (!hist_valid[2] || hist_id[2] == next_id - 8'd3) &&
       (!hist_valid[3] || hist_id[3] == next_id - 8'd4) &&
       (hist_valid[0] == any_arrival) && (!hist_valid[1] || hist_valid[0]) &&
       (!hist_valid[2] || hist_valid[1]) && (!hist_valid[3] || hist_valid[2]) &&
       (!any_arrival || (hist_seq[0] == last_seq && hist_total[0] == last_total))));

  named_recent :
  assert property (@(posedge clk) !rst_n || start || !order_push ||
      entry_id == next_id - 8'd1 || entry_id == next_id - 8'd2);

  first_pending :
  assert property (@(posedge clk) !rst_n || start || pending == 8'd0 || !hist_valid[0] ||
      next_id - 8'd1 - done_id > 8'd4 ||
      (next_id - 8'd1 - done_id == 8'd1 && hist_seq[0] == first_seq) ||
      (next_id - 8'd1 - done_id == 8'd2 && hist_seq[1] == first_seq) ||
      (next_id - 8'd1 - done_id == 8'd3 && hist_seq[2] == first_seq) ||
      (next_id - 8'd1 - done_id == 8'd4 && hist_seq[3] == first_seq));

  done_current :
  assert property (@(posedge clk) !rst_n || start || !done_any || pending != 8'd0 ||
      (done_seq == last_seq && done_total == last_total));

  done_behind :
  assert property (@(posedge clk) !rst_n || start || !done_any ||
      (last_seq - done_seq <= {8'd0, pending} && (pending == 8'd0 || first_seq - done_seq <= 16'd1) &&
       (pending == 8'd0 || last_seq - first_seq < {8'd0, pending}) &&
       (done_seq != last_seq || (last_total >= done_total &&
        last_total - done_total <= {8'd0, pending} * 16'd181))));

  first_behind :
  assert property (@(posedge clk) !rst_n || start || done_any || pending == 8'd0 ||
      (last_seq - first_seq < {8'd0, pending} && last_total <= {8'd0, pending} * 16'd181));

  done_in_history :
  assert property (@(posedge clk) !rst_n || start || !done_any ||
      ((!hist_valid[0] || hist_id[0] != done_id || (hist_seq[0] == done_seq && hist_total[0] == done_total)) &&
       (!hist_valid[1] || hist_id[1] != done_id || (hist_seq[1] == done_seq && hist_total[1] == done_total)) &&
       (!hist_valid[2] || hist_id[2] != done_id || (hist_seq[2] == done_seq && hist_total[2] == done_total)) &&
       (!hist_valid[3] || hist_id[3] != done_id || (hist_seq[3] == done_seq && hist_total[3] == done_total))));

  history_chain :
  assert property (@(posedge clk) !rst_n || start ||
      ((!hist_valid[1] || (hist_seq[0] - hist_seq[1] <= 16'd1 && (hist_seq[0] != hist_seq[1] ||
         hist_total[0] > hist_total[1] || hist_total[0] == hist_total[1]))) &&
       (!hist_valid[2] || (hist_seq[1] - hist_seq[2] <= 16'd1)) &&
       (!hist_valid[3] || (hist_seq[2] - hist_seq[3] <= 16'd1))));

  totals_in_range :
  assert property (@(posedge clk) !rst_n || start || (last_total <= 16'd181 &&
      done_total <= 16'd181 && hist_total[0] <= 16'd181 && hist_total[1] <= 16'd181 &&
      hist_total[2] <= 16'd181 && hist_total[3] <= 16'd181));

  done_consistent :
  assert property (@(posedge clk) !rst_n || start || pending < 8'd128 &&
      (done_any || (done_id == 8'hff && any_arrival == (next_id != 8'd0))));

  // the order queue never overflows
  order_in_range :
  assert property (@(posedge clk) !rst_n || start || order_count <= DEC_ORDER_DEPTH);

  // with room in the queue, nothing waits more than two cycles
  logic [1:0] room_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_run <= 2'd0;
    else if (arrival || order_count >= DEC_ORDER_DEPTH - 2) room_run <= 2'd0;
    else if (room_run != 2'd3) room_run <= room_run + 2'd1;
  end

  nothing_left :
  assert property (@(posedge clk) !rst_n || start || room_run != 2'd3 || pending == 8'd0);

endmodule
