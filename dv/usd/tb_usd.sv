// Upstream deframer testbench
module tb_usd;
  import usd_tb_pkg::*;

  localparam int ONU_COUNT = 16;
  localparam int ALLOC_COUNT = 128;
  localparam int PORT_COUNT = 4096;
  localparam int USR_CELLS = 1024;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic dec_out_valid = 1'b0;
  logic dec_out_ready;
  logic [255:0] dec_out_data = '0;
  logic [5:0] dec_out_bytes = '0;
  logic dec_out_sop = 1'b0;
  logic dec_out_eop = 1'b0;
  logic [55:0] dec_out_tag = '0;
  logic [21:0] dec_out_result = '0;
  logic bwa_rec_valid = 1'b0;
  logic bwa_rec_ready;
  logic [55:0] bwa_rec_data = '0;
  logic usd_rpt_valid;
  logic usd_rpt_ready = 1'b1;
  logic [11:0] usd_rpt_alloc;
  logic [23:0] usd_rpt_words;
  logic [15:0] usd_rpt_seq;
  logic usd_bh_valid;
  logic [7:0] usd_bh_onu;
  logic [7:0] usd_bh_ack;
  logic usd_bh_ack_valid;
  logic usd_bh_pending;
  logic usd_msg_valid;
  logic usd_msg_ready = 1'b1;
  logic [63:0] usd_msg_data;
  logic [7:0] usd_msg_onu;
  logic usd_msg_last;
  logic dsf_sync = 1'b0;
  logic [ONU_COUNT-1:0] rng_onu_down = '0;
  logic m_us_tvalid;
  logic m_us_tready = 1'b1;
  logic [255:0] m_us_tdata;
  logic [31:0] m_us_tkeep;
  logic m_us_tlast;
  logic [12:0] m_us_tuser;
  logic usd_cfg_req = 1'b0;
  logic usd_cfg_write = 1'b0;
  logic [19:0] usd_cfg_addr = '0;
  logic [31:0] usd_cfg_wdata = '0;
  logic usd_cfg_ack;
  logic [31:0] usd_cfg_rdata;
  logic usd_cfg_error;
  logic usd_init_done;
  logic usd_disc_valid;
  logic [23:0] usd_disc_position;

  cw_usd #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .PORT_COUNT (PORT_COUNT),
      .USR_CELLS  (USR_CELLS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_out_valid   (dec_out_valid),
      .dec_out_ready   (dec_out_ready),
      .dec_out_data    (dec_out_data),
      .dec_out_bytes   (dec_out_bytes),
      .dec_out_sop     (dec_out_sop),
      .dec_out_eop     (dec_out_eop),
      .dec_out_tag     (dec_out_tag),
      .dec_out_result  (dec_out_result),
      .bwa_rec_valid   (bwa_rec_valid),
      .bwa_rec_ready   (bwa_rec_ready),
      .bwa_rec_data    (bwa_rec_data),
      .usd_rpt_valid   (usd_rpt_valid),
      .usd_rpt_ready   (usd_rpt_ready),
      .usd_rpt_alloc   (usd_rpt_alloc),
      .usd_rpt_words   (usd_rpt_words),
      .usd_rpt_seq     (usd_rpt_seq),
      .usd_bh_valid    (usd_bh_valid),
      .usd_bh_onu      (usd_bh_onu),
      .usd_bh_ack      (usd_bh_ack),
      .usd_bh_ack_valid(usd_bh_ack_valid),
      .usd_bh_pending  (usd_bh_pending),
      .usd_msg_valid   (usd_msg_valid),
      .usd_msg_ready   (usd_msg_ready),
      .usd_msg_data    (usd_msg_data),
      .usd_msg_onu     (usd_msg_onu),
      .usd_msg_last    (usd_msg_last),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_position(usd_disc_position),
      .dsf_sync        (dsf_sync),
      .rng_onu_down    (rng_onu_down),
      .m_us_tvalid     (m_us_tvalid),
      .m_us_tready     (m_us_tready),
      .m_us_tdata      (m_us_tdata),
      .m_us_tkeep      (m_us_tkeep),
      .m_us_tlast      (m_us_tlast),
      .m_us_tuser      (m_us_tuser),
      .usd_cfg_req     (usd_cfg_req),
      .usd_cfg_write   (usd_cfg_write),
      .usd_cfg_addr    (usd_cfg_addr),
      .usd_cfg_wdata   (usd_cfg_wdata),
      .usd_cfg_ack     (usd_cfg_ack),
      .usd_cfg_rdata   (usd_cfg_rdata),
      .usd_cfg_error   (usd_cfg_error),
      .usd_init_done   (usd_init_done)
  );

  function automatic void check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // stimulus queues
  typedef struct {
    logic [255:0] data;
    logic [5:0] bytes;
    logic sop;
    logic eop;
    logic [55:0] tag;
    logic [21:0] result;
  } word_t;

  word_t words[$];
  logic [55:0] records[$];
  usd_ref model;
  usd_scoreboard scoreboard = new();
  int valid_percent = 100;
  int ready_percent = 100;
  int side_ready_percent = 100;
  int progress = 0;
  int beats_seen = 0;
  int discoveries_seen = 0;
  // cycles from a dropped item's transfer until the parser has skipped what
  // it stands for, and the cycles between in which a word waited with
  // dec_out_ready low (measured on the parser's token port)
  int cycle = 0;
  int drop_taken = -1;
  int drop_gap = -1;
  int drop_ready_low = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && dut.u_parse.tok_valid && dut.u_parse.tok_ready && dut.u_parse.tok_kind == 2'd3 &&
        drop_taken >= 0 && drop_gap < 0)
      drop_gap = cycle - drop_taken;
  end
  int init_cycles = 0;

  // tag and record packing from the interface specification
  function automatic logic [55:0] make_tag(int seq, int onu, bit first, bit last, bit empty,
                                            int info_len, int status);
    return {16'(seq), 8'(onu), first, last, empty, 11'(info_len), 2'(status), 16'd0};
  endfunction

  function automatic logic [55:0] make_record(int seq, int size, int alloc_id, int onu, bit msg,
                                               bit last, bit kind);
    return {16'(seq), 17'(size), 12'(alloc_id), 8'(onu), msg, last, kind};
  endfunction

  function automatic word_t token_word(logic [55:0] tag, logic [21:0] result);
    word_t w;
    w.data = '0;
    w.bytes = 0;
    w.sop = 1;
    w.eop = 1;
    w.tag = tag;
    w.result = result;
    return w;
  endfunction

  // A burst's records go out at once, and its arrivals at the decoder are
  // added to the plan: codewords, a burst token for a missing burst, or the
  // codewords before a cut followed by a rest token.
  task automatic plan_burst(usd_burst b, ref usd_arrival plan[$], input bit records_only = 1'b0);
    int count;
    int last_length;
    b.build();
    count = b.codewords();
    last_length = b.info.size() - (count - 1) * INFO_BYTES;
    records.push_back(make_record(b.seq, b.info_size / 8, 0, b.onu, b.msg, b.allocs.size() == 0,
                                  1'b0));
    foreach (b.allocs[a])
      records.push_back(make_record(b.seq, b.allocs[a].size, b.allocs[a].id, b.onu, 1'b0,
                                    a == b.allocs.size() - 1, 1'b1));
    model.records(b);
    if (records_only) return;
    if (b.missing) begin
      usd_arrival token = new();
      token.b = b;
      token.kind = ITEM_BURST_TOKEN;
      token.seq = b.seq;
      token.count = 1;
      token.tag = make_tag(b.seq, b.onu, 1, 1, 1, 0, 2);
      plan.push_back(token);
      return;
    end
    for (int c = 0; c < count; c++) begin
      usd_arrival arrival = new();
      int rest = 0;
      if (c == b.cut_at && !b.cut_inside) rest = count - c;
      else begin
        if (c == b.cut_at) begin
          b.cw_status[c] = CW_UNCORRECTABLE;
          rest = count - 1 - c;
        end
        arrival.b = b;
        arrival.kind = ITEM_CODEWORD;
        arrival.seq = b.seq;
        arrival.index = c;
        arrival.count = 1;
        arrival.tag = make_tag(b.seq, b.onu, c == 0, c == count - 1, 0,
                               (c == count - 1) ? last_length : INFO_BYTES, 0);
        plan.push_back(arrival);
      end
      if (rest > 0) begin
        usd_arrival token = new();
        token.b = b;
        token.kind = ITEM_REST;
        token.seq = b.seq;
        token.index = count - rest;
        token.count = rest;
        token.tag = make_tag(b.seq, b.onu, 0, 1, 1, last_length, 2);
        plan.push_back(token);
      end
      if (c == b.cut_at) break;
    end
  endtask

  // a discovery codeword in the quiet window of sequence number seq
  function automatic usd_arrival plan_discovery(int seq);
    usd_arrival arrival = new();
    arrival.kind = ITEM_DISCOVERY;
    arrival.seq = seq;
    arrival.count = 1;
    arrival.tag = make_tag(seq, 255, 1, 1, 0, 32, 3);
    return arrival;
  endfunction

  // The decoder's output for a plan: every arrival as the decoder passes it
  // on, except the runs [run_first[i], run_last[i]], each of which leaves as
  // one dropped item. The model reads the same items. A nonzero
  // run_count[i] replaces the count of codewords that run i stands for.
  task automatic send_plan(usd_arrival plan[$], int run_first[$] = {}, int run_last[$] = {},
                           int run_count[$] = {});
    int run = 0;
    foreach (plan[i]) begin
      usd_arrival arrival = plan[i];
      if (run < run_first.size() && i >= run_first[run]) begin
        if (i == run_last[run]) begin
          int oldest = plan[run_first[run]].seq;
          int count = 0;
          int tokens = 0;
          logic [55:0] tag = arrival.tag;
          // a discovery response counts 0, and burst tokens are counted to 15
          for (int k = run_first[run]; k <= i; k++) begin
            if (plan[k].seq == arrival.seq && plan[k].kind != ITEM_DISCOVERY) count += plan[k].count;
            if (plan[k].kind == ITEM_BURST_TOKEN && tokens < 15) tokens++;
          end
          if (run < run_count.size() && run_count[run] > 0) count = run_count[run];
          tag[15:0] = 16'(oldest);
          words.push_back(token_word(tag, {1'b1, 2'b00, 15'(count), 4'(tokens)}));
          model.item(ITEM_DROPPED, arrival.seq, tag[30], 0, 1'b0, oldest, count, tokens);
          run++;
        end
        continue;
      end
      case (arrival.kind)
        ITEM_BURST_TOKEN: begin
          words.push_back(token_word(arrival.tag, '0));
          model.item(ITEM_BURST_TOKEN, arrival.seq, 1'b1, 0, 1'b0);
        end
        ITEM_REST: begin
          for (int k = 0; k < arrival.count; k++) begin
            logic [55:0] tag = arrival.tag;
            if (k < arrival.count - 1) begin
              tag[28:18] = 11'(INFO_BYTES);
              tag[30] = 1'b0;
            end
            words.push_back(token_word(tag, '0));
            model.item(ITEM_REST, arrival.seq, tag[30], tag[28:18], 1'b0);
          end
        end
        ITEM_DISCOVERY: begin
          word_t w = token_word(arrival.tag, 22'h080000);
          w.data = '1;
          w.bytes = 32;
          words.push_back(w);
          model.item(ITEM_DISCOVERY, arrival.seq, 1'b1, 32, 1'b1);
        end
        default: begin
          usd_burst b = arrival.b;
          int offset = arrival.index * INFO_BYTES;
          int length = arrival.tag[28:18];
          bit good = b.cw_status[arrival.index] != CW_UNCORRECTABLE;
          for (int start = 0; start < length; start += 32) begin
            word_t w;
            w.data = '0;
            w.bytes = (length - start >= 32) ? 32 : length - start;
            for (int i = 0; i < w.bytes; i++) w.data[8*i+:8] = b.info[offset+start+i];
            w.sop = start == 0;
            w.eop = start + 32 >= length;
            w.tag = arrival.tag;
            w.result = good ? 22'h080000 : 22'h00000c;
            words.push_back(w);
          end
          model.item(ITEM_CODEWORD, arrival.seq, arrival.tag[30], length, good);
        end
      endcase
    end
  endtask

  // queue a burst; each codeword planned as dropped leaves as a dropped item
  // of its own
  task automatic send_burst(usd_burst b, bit records_only = 1'b0);
    usd_arrival plan[$];
    int run_first[$];
    int run_last[$];
    plan_burst(b, plan, records_only);
    foreach (plan[i])
      if (plan[i].kind == ITEM_CODEWORD && b.cw_status[plan[i].index] == CW_DROPPED) begin
        run_first.push_back(i);
        run_last.push_back(i);
      end
    send_plan(plan, run_first, run_last);
  endtask

  // drivers: the next word and record are loaded on the clock edge, so a
  // value is never taken from a queue that changes in the same time step
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_out_valid <= 1'b0;
      bwa_rec_valid <= 1'b0;
    end else begin
      if (dec_out_valid && dec_out_ready) begin
        if (dec_out_result[21]) begin
          drop_taken = cycle;
          drop_gap   = -1;
          drop_ready_low = 0;
        end
        void'(words.pop_front());
        progress++;
      end else if (dec_out_valid && drop_taken >= 0 && drop_gap < 0) drop_ready_low++;
      if (bwa_rec_valid && bwa_rec_ready) begin
        void'(records.pop_front());
        progress++;
      end
      if (!dec_out_valid || dec_out_ready) begin
        if (words.size() > 0 && $urandom_range(1, 100) <= valid_percent) begin
          dec_out_valid <= 1'b1;
          dec_out_data <= words[0].data;
          dec_out_bytes <= words[0].bytes;
          dec_out_sop <= words[0].sop;
          dec_out_eop <= words[0].eop;
          dec_out_tag <= words[0].tag;
          dec_out_result <= words[0].result;
        end else dec_out_valid <= 1'b0;
      end
      if (!bwa_rec_valid || bwa_rec_ready) begin
        bwa_rec_valid <= records.size() > 0;
        if (records.size() > 0) bwa_rec_data <= records[0];
      end
      m_us_tready <= $urandom_range(1, 100) <= ready_percent;
      usd_rpt_ready <= $urandom_range(1, 100) <= side_ready_percent;
      usd_msg_ready <= $urandom_range(1, 100) <= side_ready_percent;
    end
  end

  // fabric monitor and scoreboard
  byte rx_data[$];
  int rx_port = -1;
  bit rx_errored;


  always @(posedge clk) begin
    if (rst_n && m_us_tvalid && m_us_tready) begin
      progress++;
      beats_seen++;
      if (rx_port >= 0)
        check(rx_port == m_us_tuser[11:0] && rx_errored == m_us_tuser[12],
              "TUSER changed inside a frame");
      rx_port = m_us_tuser[11:0];
      rx_errored = m_us_tuser[12];
      for (int i = 0; i < 32; i++) if (m_us_tkeep[i]) rx_data.push_back(m_us_tdata[8*i+:8]);
      if (m_us_tlast) begin
        scoreboard.frame(rx_port, rx_errored, rx_data);
        rx_data.delete();
        rx_port = -1;
      end
    end
  end

  // reports, burst-header events, messages and discovery responses
  byte msg_data[$];
  always @(posedge clk) begin
    if (rst_n && usd_disc_valid) discoveries_seen++;
    if (rst_n && usd_rpt_valid && usd_rpt_ready) scoreboard.report(usd_rpt_alloc, usd_rpt_words, usd_rpt_seq);
    if (rst_n && usd_bh_valid)
      scoreboard.header({usd_bh_onu, usd_bh_ack, usd_bh_ack_valid, usd_bh_pending, 6'd0});
    if (rst_n && usd_msg_valid && usd_msg_ready) begin
      for (int i = 0; i < 8; i++) msg_data.push_back(usd_msg_data[8*i+:8]);
      if (usd_msg_last) begin
        scoreboard.message(msg_data, usd_msg_onu);
        msg_data.delete();
      end
    end
  end

  // register access
  task automatic cfg_read(input logic [19:0] addr, output logic [31:0] data);
    int wait_cycles = 0;
    @(posedge clk);
    usd_cfg_addr <= addr;
    usd_cfg_write <= 1'b0;
    usd_cfg_req <= 1'b1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!usd_cfg_ack);
    data = usd_cfg_rdata;
    usd_cfg_req <= 1'b0;
    check(!usd_cfg_error && wait_cycles <= 12, $sformatf(
          "register %h: error %0d after %0d cycles", addr, usd_cfg_error, wait_cycles));
  endtask

  task automatic cfg_write(input logic [19:0] addr, input logic [31:0] data);
    @(posedge clk);
    usd_cfg_addr <= addr;
    usd_cfg_wdata <= data;
    usd_cfg_write <= 1'b1;
    usd_cfg_req <= 1'b1;
    do @(posedge clk); while (!usd_cfg_ack);
    usd_cfg_req <= 1'b0;
    usd_cfg_write <= 1'b0;
    check(!usd_cfg_error, "register write refused");
  endtask

  // reset and wait for initialization
  task automatic reset_dut();
    rst_n <= 1'b0;
    words.delete();
    records.delete();
    rx_data.delete();
    msg_data.delete();
    rx_port = -1;
    model = new();
    scoreboard.model = model;
    discoveries_seen = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    init_cycles = 0;
    do begin
      @(posedge clk);
      init_cycles++;
    end while (!usd_init_done);
    check(init_cycles <= 8320, $sformatf("initialization took %0d cycles", init_cycles));
  endtask

  // wait until every queued word is taken and the fabric is quiet
  task automatic drain(input int quiet);
    int idle = 0;
    int last_progress = progress;
    int stalled = 0;
    while (idle < quiet) begin
      @(posedge clk);
      if (progress != last_progress || words.size() != 0 || records.size() != 0) begin
        idle = 0;
        last_progress = progress;
      end else idle++;
      if (words.size() != 0 && progress == last_progress) stalled++;
      else stalled = 0;
      if (stalled > WATCHDOG) begin
        failed++;
        $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG);
      end
    end
  endtask

  task automatic frame_sync();
    @(posedge clk);
    dsf_sync <= 1'b1;
    @(posedge clk);
    dsf_sync <= 1'b0;
    model.frame_sync();
  endtask

  // age every open frame out through the sweep
  task automatic sweep_all();
    repeat (10) frame_sync();
    model.flush();
    repeat (PORT_COUNT * 12) @(posedge clk);
    drain(200);
  endtask

  // compare counters and leftovers with the model
  task automatic final_checks(input string name);
    logic [31:0] value;
    int dropped_total = 0;
    scoreboard.finish(name);
    foreach (model.ports_seen[port]) begin
      cfg_read(20'h10000 + port * 16 + 0, value);
      if (!scoreboard.allow_drops)
        check(value == model.count_ok[port], $sformatf(
              "%s: port %0d good frames %0d, expected %0d", name, port, value,
              model.count_ok[port]));
      cfg_read(20'h10000 + port * 16 + 4, value);
      if (!scoreboard.allow_drops)
        check(value == model.count_errored[port], $sformatf(
              "%s: port %0d errored frames %0d, expected %0d", name, port, value,
              model.count_errored[port]));
      cfg_read(20'h10000 + port * 16 + 8, value);
      dropped_total += value;
      if (!scoreboard.allow_drops) check(value == 0, $sformatf("%s: port %0d dropped %0d", name, port, value));
      cfg_read(20'h10000 + port * 16 + 12, value);
      if (!scoreboard.allow_drops)
        check(value == model.count_discarded[port], $sformatf(
              "%s: port %0d discarded %0d, expected %0d", name, port, value,
              model.count_discarded[port]));
    end
    foreach (model.allocs_seen[id]) begin
      cfg_read(20'h20000 + id * 8, value);
      check(value == model.loss[id], $sformatf("%s: allocation %0d loss %0d, expected %0d", name,
                                               id, value, model.loss[id]));
      cfg_read(20'h20000 + id * 8 + 4, value);
      check(value == model.skipped[id], $sformatf(
            "%s: allocation %0d skipped %0d bytes, expected %0d", name, id, value,
            model.skipped[id]));
    end
    if (scoreboard.allow_drops) begin
      int left = 0;
      foreach (model.ports_seen[port]) left += model.pending(port);
      check(dropped_total > 0, $sformatf("%s: no frame was dropped", name));
      check(dropped_total == scoreboard.drops_seen + left, $sformatf(
            "%s: %0d drops counted, %0d frames missing", name, dropped_total, scoreboard.drops_seen + left));
    end
    cfg_read(20'h00004, value);
    check(value == USR_CELLS, $sformatf("%s: %0d cells free after drain", name, value));
    check(model.plan_errors == 0, $sformatf("%s: %0d dropped runs do not start at the walked burst",
                                            name, model.plan_errors));
    cfg_read(20'h00008, value);
    check(value == model.bursts_matched, $sformatf("%s: BURSTS %0d, expected %0d", name, value,
                                                   model.bursts_matched));
    cfg_read(20'h0000c, value);
    check(value == model.bh_bad, $sformatf("%s: BH_BAD %0d, expected %0d", name, value,
                                           model.bh_bad));
    cfg_read(20'h00014, value);
    check(value == model.msg_sent, $sformatf("%s: MSG_SENT %0d, expected %0d", name, value,
                                             model.msg_sent));
    cfg_read(20'h00018, value);
    check(value == model.msg_discarded, $sformatf("%s: MSG_DISCARDED %0d, expected %0d", name,
                                                  value, model.msg_discarded));
    cfg_read(20'h0001c, value);
    check(value == model.unmatched, $sformatf("%s: CW_UNMATCHED %0d, expected %0d", name, value,
                                              model.unmatched));
    check(discoveries_seen == model.discovered, $sformatf(
          "%s: %0d discovery responses passed on, expected %0d", name, discoveries_seen,
          model.discovered));
    begin
      int good = 0;
      int bad = 0;
      int discarded = 0;
      foreach (model.ports_seen[port]) begin
        good += model.count_ok[port];
        bad += model.count_errored[port];
        discarded += model.count_discarded[port];
      end
      $display("%s: model frames %0d good, %0d errored, %0d fragments discarded; %0d drops",
               name, good, bad, discarded, dropped_total);
    end
    $display("%s: done, %0d passed, %0d failed so far", name, passed, failed);
  endtask

  // random bursts of one ONU over a few allocation IDs
  task automatic random_bursts(usd_gen gen, int count, int error_mode);
    for (int n = 0; n < count; n++) begin
      int ids[$];
      int sizes[$];
      usd_burst b;
      int allocs = $urandom_range(1, 3);
      for (int a = 0; a < allocs; a++) begin
        ids.push_back(gen.onu * 4 + a);
        sizes.push_back($urandom_range(8, 500));
      end
      b = gen.burst(ids, sizes, $urandom_range(0, 3) == 0);
      if (error_mode != 0) begin
        int pick = $urandom_range(0, 5);
        b.build();
        if (pick == 0) b.missing = 1'b1;
        else if (pick == 1) b.cw_status[$urandom_range(0, b.codewords() - 1)] = CW_UNCORRECTABLE;
        else if (pick == 2) b.cw_status[$urandom_range(0, b.codewords() - 1)] = CW_DROPPED;
        else if (pick == 3 && b.allocs[0].items.size() > 0)
          b.flips[b.allocs[0].items[$urandom_range(0, b.allocs[0].items.size()-1)].header_lane] = 1;
        else if (pick == 4 && b.allocs[0].items.size() > 0)
          b.flips[b.allocs[0].items[$urandom_range(0, b.allocs[0].items.size()-1)].header_lane] = 2;
        b.cw_status = b.cw_status;
      end
      send_burst(b);
    end
  endtask

  // tests
  task automatic test_clean();
    usd_gen gen = new(3, 100);
    reset_dut();
    valid_percent = 60;
    ready_percent = 70;
    side_ready_percent = 30;
    random_bursts(gen, 30, 0);
    // counter reads in mid-traffic take slots from the parser
    fork
      drain(300);
      begin
        logic [31:0] value;
        for (int i = 0; i < 200; i++) begin
          cfg_read(20'h10000 + (24 + i % 8) * 16 + 4 * (i % 4), value);
          cfg_read(20'h20000 + (12 + i % 3) * 8 + 4 * (i % 2), value);
        end
      end
    join
    side_ready_percent = 100;
    sweep_all();
    final_checks("clean traffic with backpressure");
  endtask

  task automatic test_errors();
    usd_gen gen = new(5, 65530);
    reset_dut();
    valid_percent = 80;
    ready_percent = 90;
    random_bursts(gen, 40, 1);
    drain(300);
    sweep_all();
    final_checks("random errors");
  endtask

  function automatic usd_item make_item(int port, bit first, bit last, int length);
    usd_item item = new();
    item.port = port;
    item.first = first;
    item.last = last;
    item.len = length;
    repeat (length) item.payload.push_back(8'($urandom));
    return item;
  endfunction

  function automatic usd_alloc make_alloc(int id, usd_item items[$]);
    usd_alloc alloc = new();
    alloc.id = id;
    alloc.report = id;
    alloc.size = 0;
    foreach (items[k]) begin
      alloc.items.push_back(items[k]);
      alloc.size += 1 + (items[k].len + 7) / 8;
    end
    return alloc;
  endfunction

  // directed losses on three port IDs over four grants:
  //   port 300: first, middle in an uncorrectable codeword, last in a missing
  //   burst, then a new first fragment closes it;
  //   port 302: first, middle in the missing burst, last;
  //   port 304: a whole frame after everything, which must be good
  task automatic test_lost_fragments();
    usd_burst b;
    usd_item items[$];
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    for (int round = 0; round < 4; round++) begin
      b = new();
      b.seq = 500 + round;
      b.onu = 7;
      items.delete();
      case (round)
        0: begin
          items.push_back(make_item(300, 1, 0, 800));
          b.allocs.push_back(make_alloc(40, items));
          items.delete();
          items.push_back(make_item(302, 1, 0, 600));
          b.allocs.push_back(make_alloc(41, items));
        end
        1: begin
          items.push_back(make_item(300, 0, 0, 800));
          b.allocs.push_back(make_alloc(40, items));
        end
        2: begin
          items.push_back(make_item(300, 0, 1, 400));
          b.allocs.push_back(make_alloc(40, items));
          items.delete();
          items.push_back(make_item(302, 0, 0, 600));
          b.allocs.push_back(make_alloc(41, items));
          b.missing = 1'b1;
        end
        default: begin
          items.push_back(make_item(300, 1, 1, 200));
          b.allocs.push_back(make_alloc(40, items));
          items.delete();
          items.push_back(make_item(302, 0, 1, 100));
          items.push_back(make_item(304, 1, 1, 100));
          b.allocs.push_back(make_alloc(41, items));
        end
      endcase
      b.build();
      if (round == 1) b.cw_status[0] = CW_UNCORRECTABLE;
      send_burst(b);
    end
    check(model.count_errored[300] == 1 && model.count_errored[302] == 1 &&
          model.count_ok[300] == 1 && model.count_ok[304] == 1, "model outcome of the plan");
    drain(300);
    final_checks("lost middle and last fragments");
  endtask

  task automatic test_header_errors();
    usd_gen gen = new(9, 700);
    usd_burst b;
    int ids[$];
    int sizes[$];
    logic [31:0] value;
    reset_dut();
    gen.max_frame = 200;
    ids.push_back(60);
    ids.push_back(61);
    sizes.push_back(120);
    sizes.push_back(120);
    b = gen.burst(ids, sizes, 1);
    b.build();
    b.flips[0] = 1;
    b.flips[b.allocs[0].header_lane] = 1;
    b.flips[b.allocs[0].items[1].header_lane] = 1;
    send_burst(b);
    b = gen.burst(ids, sizes, 0);
    b.build();
    b.flips[b.allocs[0].items[1].header_lane] = 2;
    b.flips[b.allocs[1].header_lane] = 2;
    send_burst(b);
    check(b.lane_bad(b.allocs[0].items[1].header_lane) &&
          b.lane_bad(b.allocs[1].header_lane), "planned double errors are detectable");
    drain(300);
    cfg_read(20'h00010, value);
    check(value == 3, $sformatf("%0d headers corrected, expected 3", value));
    sweep_all();
    final_checks("header errors");
  endtask

  task automatic test_buffer_full();
    usd_gen gen = new(11, 900);
    reset_dut();
    scoreboard.allow_drops = 1'b1;
    scoreboard.drops_seen = 0;
    ready_percent = 0;
    gen.max_frame = 3000;
    random_bursts(gen, 30, 0);
    drain(2000);
    ready_percent = 100;
    drain(300);
    sweep_all();
    final_checks("buffer full");
    scoreboard.allow_drops = 1'b0;
  endtask

  // an abandoned partial frame is closed by the age sweep, another by ONU down
  task automatic test_sweep();
    usd_gen gen = new(12, 1200);
    usd_burst b;
    int ids[$];
    int sizes[$];
    int beats_before;
    reset_dut();
    gen.max_frame = 4000;
    ids.push_back(70);
    sizes.push_back(100);
    b = gen.burst(ids, sizes, 0);
    send_burst(b);
    drain(300);
    beats_before = beats_seen;
    model.flush();
    rng_onu_down[12] = 1'b1;
    repeat (PORT_COUNT * 12) @(posedge clk);
    rng_onu_down[12] = 1'b0;
    drain(100);
    check(beats_seen > beats_before, "ONU down closed the open frame");

    // age limit 3: three frame syncs later the partial frame is still open,
    // at the fourth it leaves
    cfg_write(20'h00000, 3);
    begin
      usd_item items[$];
      b = new();
      b.seq = gen.next_seq;
      gen.next_seq++;
      b.onu = 12;
      items.push_back(make_item(150, 1, 0, 400));
      b.allocs.push_back(make_alloc(71, items));
      send_burst(b);
    end
    drain(300);
    beats_before = beats_seen;
    repeat (3) frame_sync();
    model.age_sweep(3);
    repeat (PORT_COUNT * 12) @(posedge clk);
    check(beats_seen == beats_before, "partial frame closed before its age limit");
    check(model.open[150], "model keeps the partial frame open at three syncs");
    frame_sync();
    model.age_sweep(3);
    repeat (PORT_COUNT * 12) @(posedge clk);
    drain(100);
    check(beats_seen > beats_before, "partial frame closed past its age limit");
    check(!model.open[150], "model closes the partial frame at four syncs");
    cfg_write(20'h00000, 8);
    sweep_all();
    final_checks("age and ONU-down sweep");
  endtask

  // the reassembly model's stale-read cases: fragments of one port ID back to
  // back and with one idle lane between them
  task automatic test_back_to_back();
    usd_gen gen = new(13, 1500);
    usd_burst b = new();
    usd_alloc alloc = new();
    int lanes = 0;
    reset_dut();
    b.seq = 1500;
    b.onu = 13;
    alloc.id = 80;
    alloc.report = 5;
    for (int pattern = 0; pattern < 4; pattern++) begin
      usd_item first_part = new();
      usd_item last_part = new();
      first_part.port = 200;
      first_part.first = 1;
      first_part.len = 64;
      last_part.port = 200;
      last_part.last = 1;
      last_part.len = 36 + pattern;
      repeat (first_part.len) first_part.payload.push_back(8'($urandom));
      repeat (last_part.len) last_part.payload.push_back(8'($urandom));
      alloc.items.push_back(first_part);
      lanes += 9;
      if (pattern % 2 == 1) begin
        usd_item idle = new();
        idle.idle = 1;
        idle.len = 0;
        alloc.items.push_back(idle);
        lanes += 1;
      end
      alloc.items.push_back(last_part);
      lanes += 1 + (last_part.len + 7) / 8;
    end
    alloc.size = lanes;
    b.allocs.push_back(alloc);
    valid_percent = 100;
    ready_percent = 100;
    send_burst(b);
    drain(300);
    final_checks("back-to-back fragments of one port ID");
  endtask

  // 64 ONUs back to back at 25 Gb/s send a three-codeword burst every 702
  // cycles; the deframer must take such bursts at least that fast
  task automatic test_throughput();
    usd_gen gen = new(15, 2000);
    int first_cycle;
    int cycles = 0;
    int bursts = 12;
    int taken = 0;
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    gen.max_frame = 1500;
    for (int n = 0; n < bursts; n++) begin
      int ids[$];
      int sizes[$];
      usd_burst b;
      ids.push_back(100 + n % 4);
      ids.push_back(104 + n % 4);
      sizes.push_back(290);
      sizes.push_back(290);
      b = gen.burst(ids, sizes, 1);
      send_burst(b);
    end
    taken = words.size();
    while (words.size() == taken) @(posedge clk);
    while (words.size() != 0) begin
      @(posedge clk);
      cycles++;
    end
    $display("throughput: %0d bursts of 3 codewords in %0d cycles, %0d per burst", bursts, cycles,
             cycles / bursts);
    check(cycles <= bursts * 702, $sformatf(
          "%0d cycles for %0d bursts, the line allows %0d", cycles, bursts, bursts * 702));
    drain(300);
    sweep_all();
    final_checks("throughput");
  endtask

  // a discovery response, a codeword older than every record, and records
  // whose burst never came
  task automatic test_unmatched();
    usd_gen gen = new(10, 3000);
    usd_burst b;
    word_t w;
    int ids[$];
    int sizes[$];
    logic [31:0] value;
    reset_dut();
    ids.push_back(90);
    sizes.push_back(50);
    send_plan('{plan_discovery(2999)});
    b = gen.burst(ids, sizes, 0);
    b.missing = 1'b1;
    send_burst(b, 1'b1);
    w.data = '1;
    w.bytes = 32;
    w.sop = 1;
    w.eop = 1;
    w.tag = make_tag(2990, 10, 1, 1, 0, 32, 0);
    w.result = 22'h080000;
    words.push_back(w);
    model.item(ITEM_CODEWORD, 2990, 1'b1, 32, 1'b1);
    b = gen.burst(ids, sizes, 1);
    send_burst(b);
    drain(300);
    cfg_read(20'h0001c, value);
    check(value == 2, $sformatf("%0d unmatched codewords, expected 2", value));
    cfg_read(20'h00008, value);
    check(value == 1, $sformatf("%0d bursts matched, expected 1", value));
    sweep_all();
    final_checks("unmatched codewords and records");
  endtask

  // reset in mid-traffic, then a transfer in the first cycle after initialization
  task automatic test_reset();
    usd_gen gen = new(14, 1700);
    reset_dut();
    valid_percent = 100;
    ready_percent = 50;
    random_bursts(gen, 6, 0);
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    words.delete();
    records.delete();
    rx_data.delete();
    rx_port = -1;
    model = new();
    scoreboard.model = model;
    discoveries_seen = 0;
    gen = new(14, 1800);
    random_bursts(gen, 6, 0);
    rst_n <= 1'b1;
    @(negedge clk);
    while (!usd_init_done) begin
      check(!dec_out_ready && !bwa_rec_ready && !m_us_tvalid, "port open during initialization");
      @(negedge clk);
    end
    check(dec_out_valid && dec_out_ready && bwa_rec_valid && bwa_rec_ready,
          "transfer in the first cycle after initialization");
    drain(300);
    sweep_all();
    final_checks("reset in mid-traffic");
  endtask

  // a later fragment that would take its open frame past 9,600 bytes, with
  // the two lengths summing past 16,383: port 400 after a missing burst that
  // held its last fragment and the next frame's first, port 402 directly
  task automatic test_frame_limit();
    usd_burst b;
    usd_item items[$];
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    for (int round = 0; round < 3; round++) begin
      b = new();
      b.seq = 4000 + round;
      b.onu = 8;
      items.delete();
      case (round)
        0: begin
          items.push_back(make_item(400, 1, 0, 8000));
          b.allocs.push_back(make_alloc(50, items));
          items.delete();
          items.push_back(make_item(402, 1, 0, 8000));
          b.allocs.push_back(make_alloc(51, items));
        end
        1: begin
          items.push_back(make_item(400, 0, 1, 1000));
          items.push_back(make_item(400, 1, 0, 800));
          b.allocs.push_back(make_alloc(50, items));
          b.missing = 1'b1;
        end
        default: begin
          items.push_back(make_item(400, 0, 1, 8400));
          b.allocs.push_back(make_alloc(50, items));
          items.delete();
          items.push_back(make_item(402, 0, 1, 8400));
          b.allocs.push_back(make_alloc(51, items));
        end
      endcase
      send_burst(b);
    end
    check(model.count_errored[400] == 1 && model.count_errored[402] == 1 &&
          model.count_discarded[400] == 1 && model.count_discarded[402] == 1,
          "model outcome of the frame limit plan");
    drain(300);
    final_checks("fragment past the frame limit");
  endtask

  // The aligner closes a window early, inside a codeword or at a codeword
  // edge, and a rest token stands for the codewords that never came. With
  // five codewords: cut inside codeword 1, 3 and 4 (three, one and no rest
  // codewords) and at the start of codeword 0, 2 and 4. Each cut burst is
  // followed by a whole one.
  task automatic test_cut_bursts();
    usd_gen gen = new(6, 5000);
    int ids[$];
    int sizes[$];
    int cut_at[6] = '{1, 4, 2, 0, 3, 4};
    bit cut_inside[6] = '{1, 1, 0, 0, 1, 0};
    usd_burst b;
    logic [31:0] value;
    reset_dut();
    valid_percent = 70;
    ready_percent = 80;
    gen.max_frame = 3000;
    ids.push_back(24);
    ids.push_back(25);
    sizes.push_back(500);
    sizes.push_back(500);
    foreach (cut_at[variant]) begin
      b = gen.burst(ids, sizes, variant % 2);
      b.build();
      check(b.codewords() == 5, $sformatf("cut plan has %0d codewords", b.codewords()));
      b.cut_at = cut_at[variant];
      b.cut_inside = cut_inside[variant];
      send_burst(b);
      b = gen.burst(ids, sizes, 0);
      send_burst(b);
    end
    drain(300);
    cfg_read(20'h00008, value);
    check(value == 12, $sformatf("%0d bursts matched, expected 12", value));
    sweep_all();
    final_checks("bursts cut by the aligner");
  endtask

  // allocations of size 0: in a good burst, in a missing one and in a
  // dropped codeword
  task automatic test_empty_allocs();
    usd_gen gen = new(4, 6000);
    usd_burst b;
    usd_item items[$];
    usd_item none[$];
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    for (int round = 0; round < 3; round++) begin
      b = new();
      b.seq = 6000 + round;
      b.onu = 4;
      items.delete();
      items.push_back(make_item(500 + 2 * round, 1, 1, (round == 2) ? 2400 : 300));
      if (round == 2) begin
        b.allocs.push_back(make_alloc(33, items));
        b.allocs.push_back(make_alloc(32, none));
        b.allocs.push_back(make_alloc(34, none));
      end else begin
        b.allocs.push_back(make_alloc(32, none));
        b.allocs.push_back(make_alloc(33, items));
        b.allocs.push_back(make_alloc(34, none));
      end
      b.missing = (round == 1);
      b.build();
      if (round == 2) begin
        check(b.codewords() == 2 && b.allocs[1].header_lane * 8 >= INFO_BYTES,
              "size-0 allocations fall in the second codeword");
        b.cw_status[1] = CW_DROPPED;
      end
      send_burst(b);
    end
    drain(300);
    final_checks("allocations of size 0");
  endtask

  // a burst header with two bit errors, then one with a single error
  task automatic test_burst_header_errors();
    usd_gen gen = new(2, 7000);
    int ids[$];
    int sizes[$];
    usd_burst b;
    logic [31:0] value;
    reset_dut();
    ids.push_back(20);
    sizes.push_back(100);
    b = gen.burst(ids, sizes, 1);
    b.build();
    b.flips[0] = 2;
    send_burst(b);
    check(b.lane_bad(0), "planned burst-header double error is detectable");
    b = gen.burst(ids, sizes, 0);
    b.build();
    b.flips[0] = 1;
    send_burst(b);
    drain(300);
    cfg_read(20'h0000c, value);
    check(value == 1, $sformatf("%0d bad burst headers, expected 1", value));
    cfg_read(20'h00010, value);
    check(value == 1, $sformatf("%0d headers corrected, expected 1", value));
    sweep_all();
    final_checks("burst-header errors");
  endtask

  // register reads issued in the first cycle after initialization
  task automatic test_first_cycle_read();
    int wait_cycles;
    usd_gen gen = new(1, 8000);
    int ids[$];
    int sizes[$];
    reset_dut();
    ids.push_back(8);
    sizes.push_back(60);
    send_burst(gen.burst(ids, sizes, 0));
    drain(300);
    for (int window = 0; window < 2; window++) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      words.delete();
      records.delete();
      model = new();
      scoreboard.model = model;
      discoveries_seen = 0;
      rst_n <= 1'b1;
      @(negedge clk);
      while (!usd_init_done) @(negedge clk);
      usd_cfg_addr = (window == 0) ? 20'h20000 + 8 * 8 : 20'h10000 + 16 * 16;
      usd_cfg_write = 1'b0;
      usd_cfg_req = 1'b1;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        wait_cycles++;
      end while (!usd_cfg_ack && wait_cycles < 20);
      check(usd_cfg_ack && !usd_cfg_error && usd_cfg_rdata == 0 && wait_cycles <= 12, $sformatf(
            "read in the first cycle after initialization: ack %0d error %0d data %0d after %0d",
            usd_cfg_ack, usd_cfg_error, usd_cfg_rdata, wait_cycles));
      usd_cfg_req <= 1'b0;
    end
    send_burst(gen.burst(ids, sizes, 0));
    drain(300);
    sweep_all();
    final_checks("register read in the first cycle after initialization");
  endtask

  // a fragment end and a header of the same port ID with 0 to 3 idle lanes
  // between them, which covers each of the three write-back registers
  task automatic test_write_gaps();
    usd_burst b = new();
    usd_alloc alloc = new();
    int lanes = 0;
    reset_dut();
    b.seq = 1600;
    b.onu = 13;
    alloc.id = 81;
    alloc.report = 6;
    for (int pattern = 0; pattern < 8; pattern++) begin
      usd_item first_part = make_item(210, 1, 0, 64);
      usd_item last_part = make_item(210, 0, 1, 20 + pattern);
      alloc.items.push_back(first_part);
      lanes += 9;
      if (pattern % 4 != 0) begin
        usd_item idle = new();
        idle.idle = 1;
        idle.len = 8 * (pattern % 4 - 1);
        alloc.items.push_back(idle);
        lanes += pattern % 4;
      end
      alloc.items.push_back(last_part);
      lanes += 1 + (last_part.len + 7) / 8;
    end
    alloc.size = lanes;
    b.allocs.push_back(alloc);
    valid_percent = 100;
    ready_percent = 100;
    send_burst(b);
    drain(300);
    final_checks("fragments of one port ID with idle lanes between");
  endtask

  // encapsulation headers refused by the length rules, and fragments that
  // exactly fill their allocation
  task automatic test_header_rules();
    usd_burst b;
    usd_item items[$];
    usd_alloc alloc;
    logic [31:0] value;
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    for (int round = 0; round < 5; round++) begin
      b = new();
      b.seq = 9000 + round;
      b.onu = 9;
      items.delete();
      case (round)
        0: begin
          items.push_back(make_item(700, 1, 1, 300));
          b.allocs.push_back(make_alloc(90, items));
          items.delete();
          items.push_back(make_item(702, 1, 1, 9608));
          b.allocs.push_back(make_alloc(91, items));
        end
        1: begin
          items.push_back(make_item(704, 1, 0, 100));
          b.allocs.push_back(make_alloc(92, items));
        end
        2: begin
          // the item runs past its allocation, which is last in the burst
          items.push_back(make_item(706, 1, 1, 200));
          alloc = make_alloc(93, items);
          alloc.size = 20;
          b.allocs.push_back(alloc);
        end
        3: begin
          items.push_back(make_item(708, 1, 1, 797));
          b.allocs.push_back(make_alloc(94, items));
          items.delete();
          items.push_back(make_item(710, 1, 0, 800));
          b.allocs.push_back(make_alloc(95, items));
        end
        default: begin
          items.push_back(make_item(710, 0, 1, 5));
          b.allocs.push_back(make_alloc(95, items));
        end
      endcase
      send_burst(b);
    end
    check(model.count_ok[700] == 1 && model.count_ok[708] == 1 && model.count_ok[710] == 1 &&
          model.loss[91] == 1 && model.loss[92] == 1 && model.loss[93] == 1,
          "model outcome of the header rules plan");
    drain(300);
    cfg_read(20'h00028, value);
    check(value == 3, $sformatf("%0d encapsulation headers refused, expected 3", value));
    final_checks("encapsulation header rules and exact fills");
  endtask

  // a burst of the given number of codewords over allocation IDs first_id
  // and first_id + 1
  function automatic usd_burst planned_burst(usd_gen gen, int codewords, int first_id);
    int ids[$];
    int sizes[$];
    usd_burst b;
    int each = (codewords * CW_LANES - CW_LANES / 2 - 3) / 2;
    ids.push_back(first_id);
    ids.push_back(first_id + 1);
    sizes.push_back(each);
    sizes.push_back(each);
    b = gen.burst(ids, sizes, 1'b0);
    b.build();
    check(b.codewords() == codewords, $sformatf("planned %0d codewords, built %0d", codewords,
                                                b.codewords()));
    return b;
  endfunction

  function automatic usd_burst cut_burst(usd_burst b, int cut_at, bit inside_codeword);
    b.cut_at = cut_at;
    b.cut_inside = inside_codeword;
    return b;
  endfunction

  function automatic usd_burst missing_burst(usd_burst b);
    b.missing = 1'b1;
    return b;
  endfunction

  // a plan of whole bursts with one dropped run [first, last]
  task automatic send_run(usd_burst bursts[$], int first, int last);
    usd_arrival plan[$];
    foreach (bursts[i]) plan_burst(bursts[i], plan);
    send_plan(plan, '{first}, '{last});
  endtask

  // Dropped runs inside one burst and across bursts. Allocation IDs 40 and
  // 41 carry frames from burst to burst, so frames that a run touches from
  // either side are seen.
  task automatic test_dropped_runs();
    usd_gen gen = new(7, 10000);
    usd_burst bursts[$];
    usd_arrival plan[$];
    reset_dut();
    valid_percent = 80;
    ready_percent = 90;
    gen.max_frame = 2500;

    // within one burst: codewords 1 to 3 of 6, the walk resumes at 4
    bursts.delete();
    bursts.push_back(planned_burst(gen, 6, 40));
    bursts.push_back(planned_burst(gen, 2, 40));
    send_run(bursts, 1, 3);

    // across three bursts: from codeword 2 of the walked burst through the
    // middle burst to codeword 1 of the third, which resumes at codeword 2
    bursts.delete();
    bursts.push_back(planned_burst(gen, 4, 40));
    bursts.push_back(planned_burst(gen, 3, 40));
    bursts.push_back(planned_burst(gen, 5, 40));
    bursts.push_back(planned_burst(gen, 2, 40));
    send_run(bursts, 2, 8);

    // ending with the last codeword of the second burst
    bursts.delete();
    bursts.push_back(planned_burst(gen, 3, 40));
    bursts.push_back(planned_burst(gen, 3, 40));
    bursts.push_back(planned_burst(gen, 2, 40));
    send_run(bursts, 1, 5);

    // runs of one: a first, a middle and a last codeword, and a whole
    // one-codeword burst
    plan.delete();
    plan_burst(planned_burst(gen, 4, 40), plan);
    plan_burst(planned_burst(gen, 3, 40), plan);
    plan_burst(planned_burst(gen, 1, 40), plan);
    plan_burst(planned_burst(gen, 1, 40), plan);
    plan_burst(planned_burst(gen, 2, 40), plan);
    send_plan(plan, '{0, 2, 6, 8}, '{0, 2, 6, 8});

    // a count past any burst: 575 codewords are 131,100 lanes, which must
    // take the rest of the walked burst, not the 28 lanes left above 2^17
    plan.delete();
    plan_burst(planned_burst(gen, 3, 40), plan);
    plan_burst(planned_burst(gen, 2, 40), plan);
    send_plan(plan, '{1}, '{1}, '{575});

    drain(300);
    sweep_all();
    final_checks("dropped runs in and across bursts");
  endtask

  // Dropped runs that hold burst and rest tokens, quiet windows and
  // discovery codewords
  task automatic test_dropped_tokens();
    usd_gen gen = new(8, 20000);
    usd_burst bursts[$];
    usd_arrival plan[$];
    int quiet;
    reset_dut();
    valid_percent = 80;
    ready_percent = 90;
    gen.max_frame = 2500;

    // a burst token inside the run, which ends at codeword 0 of the next burst
    bursts.delete();
    bursts.push_back(planned_burst(gen, 3, 44));
    bursts.push_back(missing_burst(planned_burst(gen, 2, 44)));
    bursts.push_back(planned_burst(gen, 3, 44));
    send_run(bursts, 1, 4);

    // a run ending with a burst token
    bursts.delete();
    bursts.push_back(planned_burst(gen, 3, 44));
    bursts.push_back(missing_burst(planned_burst(gen, 2, 44)));
    bursts.push_back(planned_burst(gen, 2, 44));
    send_run(bursts, 2, 3);

    // a run from a burst token, with no burst walked, to codeword 1 of the
    // next burst
    bursts.delete();
    bursts.push_back(planned_burst(gen, 2, 44));
    bursts.push_back(missing_burst(planned_burst(gen, 2, 44)));
    bursts.push_back(planned_burst(gen, 3, 44));
    send_run(bursts, 2, 4);

    // a run ending with a rest token of two codewords
    bursts.delete();
    bursts.push_back(planned_burst(gen, 3, 44));
    bursts.push_back(cut_burst(planned_burst(gen, 4, 44), 2, 1'b0));
    bursts.push_back(planned_burst(gen, 2, 44));
    send_run(bursts, 1, 5);

    // a rest token alone, after a cut inside codeword 1
    bursts.delete();
    bursts.push_back(cut_burst(planned_burst(gen, 4, 44), 1, 1'b1));
    bursts.push_back(planned_burst(gen, 2, 44));
    send_run(bursts, 2, 2);

    // a quiet window with two discovery codewords inside a run
    plan.delete();
    plan_burst(planned_burst(gen, 3, 44), plan);
    quiet = gen.next_seq++;
    plan.push_back(plan_discovery(quiet));
    plan.push_back(plan_discovery(quiet));
    plan_burst(planned_burst(gen, 3, 44), plan);
    plan_burst(planned_burst(gen, 2, 44), plan);
    send_plan(plan, '{1}, '{6});

    // a run whose newest arrival is a discovery codeword, which has no record
    plan.delete();
    plan_burst(planned_burst(gen, 3, 44), plan);
    quiet = gen.next_seq++;
    plan.push_back(plan_discovery(quiet));
    plan.push_back(plan_discovery(quiet));
    plan_burst(planned_burst(gen, 2, 44), plan);
    send_plan(plan, '{1}, '{3});

    // a run from a discovery codeword, F being a quiet window, to codeword 0
    // of the next burst
    plan.delete();
    plan_burst(planned_burst(gen, 2, 44), plan);
    quiet = gen.next_seq++;
    plan.push_back(plan_discovery(quiet));
    plan_burst(planned_burst(gen, 2, 44), plan);
    plan_burst(planned_burst(gen, 2, 44), plan);
    send_plan(plan, '{2}, '{3});

    // runs ending in a quiet window with no grant after it, between discovery
    // codewords that must still reach ranging; five such items fill the
    // splitter and the register slice if the parser waits on them
    plan.delete();
    plan_burst(planned_burst(gen, 2, 44), plan);
    quiet = gen.next_seq++;
    repeat (12) plan.push_back(plan_discovery(quiet));
    send_plan(plan, '{1, 4, 6, 8, 10}, '{2, 4, 6, 8, 10});

    drain(300);
    sweep_all();
    final_checks("dropped runs with tokens and quiet windows");
  endtask

  // a run across the sequence number wrap: from codeword 1 of burst 65,534
  // over 65,535 and 0 to codeword 1 of burst 1, which is walked on from its
  // codeword 2
  task automatic test_wrap_run();
    usd_gen gen = new(11, 65533);
    usd_burst bursts[$];
    reset_dut();
    valid_percent = 80;
    ready_percent = 90;
    gen.max_frame = 2500;
    bursts.delete();
    bursts.push_back(planned_burst(gen, 2, 52));
    bursts.push_back(planned_burst(gen, 2, 52));
    bursts.push_back(planned_burst(gen, 2, 52));
    bursts.push_back(planned_burst(gen, 2, 52));
    bursts.push_back(planned_burst(gen, 4, 52));
    bursts.push_back(planned_burst(gen, 2, 52));
    check(bursts[1].seq == 65534 && bursts[4].seq == 1, "the run crosses the wrap");
    send_run(bursts, 3, 9);
    drain(300);
    sweep_all();
    final_checks("dropped run across the sequence wrap");
  endtask

  // random plans: missing, cut and uncorrectable bursts, quiet windows, and
  // dropped runs of one to six arrivals
  task automatic test_random_runs();
    usd_gen gen = new(9, 65500);
    usd_arrival plan[$];
    int run_first[$];
    int run_last[$];
    reset_dut();
    valid_percent = 80;
    ready_percent = 90;
    gen.max_frame = 2500;
    for (int n = 0; n < 40; n++) begin
      int pick = $urandom_range(0, 9);
      if (pick == 0) begin
        int quiet = gen.next_seq;
        gen.next_seq = (gen.next_seq + 1) % 65536;
        repeat ($urandom_range(0, 2)) plan.push_back(plan_discovery(quiet));
      end else begin
        usd_burst b = planned_burst(gen, $urandom_range(1, 4), 48 + 2 * $urandom_range(0, 1));
        if (pick == 1) b.missing = 1'b1;
        else if (pick == 2) begin
          b.cut_at = $urandom_range(0, b.codewords() - 1);
          b.cut_inside = 1'($urandom_range(0, 1));
        end else if (pick == 3) b.cw_status[$urandom_range(0, b.codewords() - 1)] = CW_UNCORRECTABLE;
        plan_burst(b, plan);
      end
    end
    for (int i = 0; i < plan.size(); i++) begin
      if ($urandom_range(0, 99) < 15) begin
        run_first.push_back(i);
        i += $urandom_range(0, 5);
        if (i >= plan.size()) i = plan.size() - 1;
        run_last.push_back(i);
      end
    end
    $display("random runs: %0d arrivals, %0d dropped runs", plan.size(), run_first.size());
    send_plan(plan, run_first, run_last);
    drain(300);
    sweep_all();
    final_checks("random dropped runs");
  endtask

  // One run over 16 whole bursts of three allocations each, from codeword 1
  // of the walked burst to codeword 0 of the last. The cycles it costs are
  // reported, not checked against a target.
  task automatic test_long_run();
    usd_gen gen = new(10, 30000);
    usd_arrival plan[$];
    int ids[$] = '{56, 57, 58};
    int sizes[$] = '{30, 30, 30};
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    gen.max_frame = 200;
    plan_burst(planned_burst(gen, 2, 56), plan);
    repeat (16) plan_burst(gen.burst(ids, sizes, 1'b1), plan);
    plan_burst(planned_burst(gen, 2, 56), plan);
    send_plan(plan, '{1}, '{plan.size() - 2});
    drain(300);
    $display("long dropped run: 16 whole bursts of 3 allocations skipped in %0d cycles, %0d of them with dec_out_ready low",
             drop_gap, drop_ready_low);
    check(drop_gap > 0, "the dropped item of the long run was taken");
    sweep_all();
    final_checks("long dropped run");
  endtask

  // Bursts of ONU 9 cut at or inside codeword 1 or 2 twenty lanes into a run
  // of 65 small allocations (all of size 0 in even rounds, 0 to 6 words in
  // odd ones). In the last four rounds that codeword is dropped alone
  // instead, so the walk skips it one structure at a time and goes on. Each is followed by a burst of ONU 10 and a burst of ONU 9.
  // The rest of a cut burst is skipped at once and its allocations are
  // counted behind the walk, so the second burst of ONU 9 may wait for them.
  // Two allocation IDs appear twice in the skipped part of each run, which
  // the allocator never does but the deframer must count all the same.
  // Bursts cut at the start of a codeword always leave records to skip. A
  // round is 75 records, so over twenty rounds the 256-record table wraps
  // and some skips run over its end.
  task automatic test_skip_runs();
    usd_gen gen = new(9, 12000);
    usd_burst b;
    int ids[$];
    int sizes[$];
    int skips_before;
    int wrapped_before;
    int cut_lane;
    reset_dut();
    valid_percent = 90;
    ready_percent = 90;
    gen.max_frame = 1200;
    skips_before = dut.u_skip_checker.skips;
    wrapped_before = dut.u_skip_checker.skips_wrapped;
    for (int round = 0; round < 20; round++) begin
      bit with_msg = round % 3 == 0;
      cut_lane = CW_LANES * (1 + round % 2);
      ids.delete();
      sizes.delete();
      ids.push_back(60);
      sizes.push_back(cut_lane - 20 - (with_msg ? 7 : 1) - 1);
      for (int a = 0; a < 65; a++) begin
        ids.push_back(61 + a);
        sizes.push_back((round % 2 == 0) ? 0 : $urandom_range(0, 6));
      end
      // Allocation IDs repeated one and two records apart, past every cut,
      // so that the counting of skipped records forwards its own updates.
      ids[42] = ids[41];
      ids[46] = ids[44];
      ids.push_back(50);
      sizes.push_back(300);
      b = gen.burst(ids, sizes, with_msg);
      b.build();
      if (round < 16) begin
        b.cut_at = 1 + round % 2;
        b.cut_inside = (round % 4) >= 2;
      end else begin
        b.cw_status[1+round%2] = CW_DROPPED;
      end
      send_burst(b);
      ids.delete();
      sizes.delete();
      ids.push_back(20);
      ids.push_back(21);
      sizes.push_back($urandom_range(0, 40));
      sizes.push_back($urandom_range(0, 40));
      b = gen.burst(ids, sizes, 1'b0);
      b.onu = 10;
      send_burst(b);
      ids.delete();
      sizes.delete();
      ids.push_back(60);
      ids.push_back(61);
      ids.push_back(50);
      sizes.push_back(10);
      sizes.push_back(0);
      sizes.push_back(20);
      send_burst(gen.burst(ids, sizes, 1'b0));
    end
    drain(400);
    $display("skip runs: %0d skips, %0d over the table's end, rest tokens waited at most %0d cycles",
             dut.u_skip_checker.skips - skips_before,
             dut.u_skip_checker.skips_wrapped - wrapped_before,
             dut.u_skip_checker.rest_wait_max);
    check(dut.u_skip_checker.skips - skips_before >= 8,
          "fewer skips than bursts cut at a codeword");
    check(dut.u_skip_checker.skips_wrapped != wrapped_before, "no skip over the table's end");
    sweep_all();
    final_checks("skip runs");
  endtask

  // Allocation 50 moves from ONU 9 to ONU 12 while records of both are in
  // the record table. It has six words in the bursts of ONU 9 and 40 in
  // those of ONU 12, so many frames start in one round's first burst, lose
  // a middle fragment in its second and end in its third. Each round cuts a burst of ONU 9 in codeword 1,
  // which skips 56 size-0 allocations and allocation 50 at once, and the
  // next burst, of ONU 12, starts with allocation 50. The walk must wait
  // there until the skipped records are counted, or a frame whose middle
  // fragment was lost leaves without the errored flag.
  task automatic test_moved_alloc();
    usd_gen gen = new(9, 21000);
    usd_burst b;
    int ids[$];
    int sizes[$];
    int unsigned holds_before;
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    gen.max_frame = 600;
    holds_before = dut.u_skip_checker.hold_cycles;
    for (int round = 0; round < 8; round++) begin
      ids = '{60, 50};
      sizes = '{20, 6};
      send_burst(gen.burst(ids, sizes, 1'b0));

      ids = '{60};
      sizes = '{CW_LANES - 2};
      for (int a = 0; a < 56; a++) begin
        ids.push_back(70 + a);
        sizes.push_back(0);
      end
      ids.push_back(50);
      sizes.push_back(6);
      b = gen.burst(ids, sizes, 1'b0);
      b.build();
      b.cut_at = 1;
      b.cut_inside = round % 2;
      send_burst(b);

      ids = '{50, 20};
      sizes = '{40, 10};
      b = gen.burst(ids, sizes, 1'b0);
      b.onu = 12;
      send_burst(b);
    end
    drain(400);
    $display("moved allocation: the walk waited %0d cycles for skipped records",
             dut.u_skip_checker.hold_cycles - holds_before);
    check(dut.u_skip_checker.hold_cycles - holds_before >= 8,
          "the walk never waited at the moved allocation");
    sweep_all();
    final_checks("moved allocation");
  endtask

  // Two ONUs send a message in every burst over three frames. In the middle
  // frame the header of ONU 3's burst has two bit errors and that of ONU 4's
  // burst names ONU 6 with a good HEC, so both of those slots are dropped and
  // counted, and the four other messages go out with their own ONU's ID.
  task automatic test_bad_header_messages();
    usd_gen gen = new(3, 300);
    usd_burst b;
    int ids[$];
    int sizes[$];
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;
    for (int frame = 0; frame < 3; frame++) begin
      for (int onu = 3; onu <= 4; onu++) begin
        ids = '{onu * 4};
        sizes = '{20};
        b = gen.burst(ids, sizes, 1'b1);
        b.onu = onu;
        b.msg_bytes[0] = 8'(onu);
        b.msg_bytes[1] = 8'(8'h20 + frame);
        if (frame == 1 && onu == 3) b.flips[0] = 2;
        if (frame == 1 && onu == 4) b.header_onu = 6;
        send_burst(b);
        if (frame == 1 && onu == 3)
          check(b.lane_bad(0), "planned burst-header double error is detectable");
      end
      frame_sync();
    end
    check(model.msg_sent == 4 && model.msg_discarded == 2 && model.bh_bad == 2,
          "model outcome of the bad-header plan");
    drain(300);
    sweep_all();
    final_checks("message slots of bursts with a bad header");
  endtask

  // Syncs come every 60,000 cycles, more than a quiet sweep round, and
  // every rest arrives a sweep round after a sync. The model closes its aged
  // frames at the sync, ahead of the round that closes them in the design. With AGE_LIMIT 1, port
  // 600's frame opens just before a sync and ends after it, open for less
  // than a frame, while port 602's frame stays open across two syncs and
  // leaves errored, its rest discarded. With AGE_LIMIT 2, port 604's frame
  // crosses two syncs in less than two frames and must leave intact. A short
  // frame follows each rest on the same port ID.
  task automatic test_age_limit();
    int frame_cycles = 60000;
    int round_cycles = PORT_COUNT * 12;
    usd_gen gen = new(5, 800);
    int opened;
    int synced;
    reset_dut();
    valid_percent = 100;
    ready_percent = 100;

    // AGE_LIMIT 1: one sync under a frame, then a second one
    cfg_write(20'h00000, 1);
    send_burst(age_burst(gen, '{60, 61}, '{make_item(600, 1, 0, 800)},
                         '{make_item(602, 1, 0, 800)}));
    drain(300);
    opened = cycle;
    frame_sync();
    model.age_sweep(1);
    synced = cycle;
    repeat (round_cycles) @(posedge clk);
    send_burst(age_burst(gen, '{60}, '{make_item(600, 0, 1, 300), make_item(600, 1, 1, 100)}));
    drain(300);
    check(cycle - opened < frame_cycles, $sformatf(
          "port 600's frame was open for %0d cycles, a frame is %0d", cycle - opened, frame_cycles));
    repeat (frame_cycles - (cycle - synced)) @(posedge clk);
    frame_sync();
    model.age_sweep(1);
    repeat (round_cycles) @(posedge clk);
    send_burst(age_burst(gen, '{61}, '{make_item(602, 0, 1, 300), make_item(602, 1, 1, 100)}));
    drain(300);
    check(cycle - opened > frame_cycles, $sformatf(
          "port 602's frame was open for %0d cycles, a frame is %0d", cycle - opened, frame_cycles));
    check(model.count_ok[600] == 2 && model.count_errored[602] == 1 &&
          model.count_discarded[602] == 1 && model.count_ok[602] == 1,
          "model outcome of the AGE_LIMIT 1 plan");

    // AGE_LIMIT 2: two syncs in under two frames
    cfg_write(20'h00000, 2);
    send_burst(age_burst(gen, '{62}, '{make_item(604, 1, 0, 800)}));
    drain(300);
    opened = cycle;
    frame_sync();
    model.age_sweep(2);
    repeat (frame_cycles) @(posedge clk);
    frame_sync();
    model.age_sweep(2);
    repeat (round_cycles) @(posedge clk);
    send_burst(age_burst(gen, '{62}, '{make_item(604, 0, 1, 300), make_item(604, 1, 1, 100)}));
    drain(300);
    check(cycle - opened < 2 * frame_cycles, $sformatf(
          "port 604's frame was open for %0d cycles, two frames are %0d", cycle - opened,
          2 * frame_cycles));
    check(model.count_ok[604] == 2, "model outcome of the AGE_LIMIT 2 plan");
    sweep_all();
    final_checks("frames against the age limit");
  endtask

  // a burst of ONU 5 with one allocation per list of items
  function automatic usd_burst age_burst(usd_gen gen, int ids[$], usd_item first[$],
                                         usd_item second[$] = {});
    usd_burst b = new();
    b.seq = gen.next_seq;
    gen.next_seq++;
    b.onu = gen.onu;
    b.allocs.push_back(make_alloc(ids[0], first));
    if (ids.size() > 1) b.allocs.push_back(make_alloc(ids[1], second));
    return b;
  endfunction

  initial begin
    int seed;
    string only;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // the tests with a make target of their own
    if ($value$plusargs("test=%s", only)) begin
      if (only == "bad_header_messages") test_bad_header_messages();
      else if (only == "age_limit") test_age_limit();
      else check(0, $sformatf("no test named %s", only));
    end else begin
      test_back_to_back();
      test_clean();
      test_header_errors();
      test_lost_fragments();
      test_errors();
      test_sweep();
      test_buffer_full();
      test_throughput();
      test_unmatched();
      test_reset();
      test_frame_limit();
      test_cut_bursts();
      test_empty_allocs();
      test_burst_header_errors();
      test_first_cycle_read();
      test_write_gaps();
      test_header_rules();
      test_dropped_runs();
      test_dropped_tokens();
      test_wrap_run();
      test_random_runs();
      test_long_run();
      test_skip_runs();
      test_moved_alloc();
    end
    $display("initialization: %0d cycles", init_cycles);
    passed += scoreboard.passed;
    failed += scoreboard.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "usd testbench failed");
    $finish;
  end

  // overall watchdog
  initial begin
    repeat (6000000) @(posedge clk);
    $display("%0d passed, %0d failed", passed + scoreboard.passed,
             failed + scoreboard.failed + 1);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
