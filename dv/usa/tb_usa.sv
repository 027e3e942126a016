// Aligner testbench: allocator, ONUs and burst receiver against the reference model
module tb_usa;
  import usa_env_pkg::*;

  localparam longint WATCHDOG_CYCLES = 120000;
  localparam int LEAD_CYCLES = 2000;
  localparam int FIRST_UNIT = 4500;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         bwa_desc_valid = 1'b0;
  logic         bwa_desc_ready;
  logic [ 80:0] bwa_desc_data = '0;
  logic         dsf_sync = 1'b0;
  logic [ 50:0] dsf_sync_frame = '0;
  logic [  1:0] cfg_teqd = 2'd0;
  logic         win_valid;
  logic         win_quiet;
  logic [ 15:0] win_frame;
  logic [ 16:0] win_start;
  logic [ 17:0] win_length;
  logic         win_rate;
  logic         rx_valid = 1'b0;
  logic         rx_start = 1'b0;
  logic [639:0] rx_data = '0;
  logic         usa_cw_valid;
  logic [639:0] usa_cw_data;
  logic [  7:0] usa_cw_count;
  logic         usa_cw_sop;
  logic         usa_cw_eop;
  logic [ 55:0] usa_cw_tag;
  logic         usa_drift_valid;
  logic [  7:0] usa_drift_onu;
  logic [ 15:0] usa_drift_offset;
  logic         usa_cfg_req = 1'b0;
  logic         usa_cfg_write = 1'b0;
  logic [ 19:0] usa_cfg_addr = '0;
  logic [ 31:0] usa_cfg_wdata = '0;
  logic         usa_cfg_ack;
  logic [ 31:0] usa_cfg_rdata;
  logic         usa_cfg_error;
  logic         usa_init_done;

  always #1 clk = ~clk;

  cw_usa u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bwa_desc_valid  (bwa_desc_valid),
      .bwa_desc_ready  (bwa_desc_ready),
      .bwa_desc_data   (bwa_desc_data),
      .dsf_sync        (dsf_sync),
      .dsf_sync_frame  (dsf_sync_frame),
      .cfg_teqd        (cfg_teqd),
      .win_valid       (win_valid),
      .win_quiet       (win_quiet),
      .win_frame       (win_frame),
      .win_start       (win_start),
      .win_length      (win_length),
      .win_rate        (win_rate),
      .rx_valid        (rx_valid),
      .rx_start        (rx_start),
      .rx_data         (rx_data),
      .usa_cw_valid    (usa_cw_valid),
      .usa_cw_data     (usa_cw_data),
      .usa_cw_count    (usa_cw_count),
      .usa_cw_sop      (usa_cw_sop),
      .usa_cw_eop      (usa_cw_eop),
      .usa_cw_tag      (usa_cw_tag),
      .usa_drift_valid (usa_drift_valid),
      .usa_drift_onu   (usa_drift_onu),
      .usa_drift_offset(usa_drift_offset),
      .usa_cfg_req     (usa_cfg_req),
      .usa_cfg_write   (usa_cfg_write),
      .usa_cfg_addr    (usa_cfg_addr),
      .usa_cfg_wdata   (usa_cfg_wdata),
      .usa_cfg_ack     (usa_cfg_ack),
      .usa_cfg_rdata   (usa_cfg_rdata),
      .usa_cfg_error   (usa_cfg_error),
      .usa_init_done   (usa_init_done)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // environment state
  usa_settings settings;
  usa_model model;
  usa_burst plan[$];
  usa_burst commanded[$];
  usa_window line[$];
  usa_codeword expected[$];
  int drift_onu[$];
  int drift_offset[$];
  longint cycle = 0;
  longint t0 = 0;
  longint activity = 0;
  longint next_unit;
  // end of the last burst's FEC data, or of the last quiet window
  longint last_burst_end;
  int next_seq = 0;
  bit flushing = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // windows commanded and not yet started, as the receiver sees them
  int outstanding = 0;
  int most_outstanding = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding = 0;
    end else begin
      outstanding += (win_valid ? 1 : 0) - ((rx_valid && rx_start) ? 1 : 0);
      if (outstanding > most_outstanding) most_outstanding = outstanding;
    end
  end

  // descriptor driver: valid stays up through reset, so the first descriptor
  // after a reset is offered in the first cycle after initialization
  usa_burst offered;
  longint   taken_cycle;

  always @(posedge clk) begin
    if (bwa_desc_valid && bwa_desc_ready && !flushing) begin
      commanded.push_back(offered);
      taken_cycle = cycle;
      activity = cycle;
      offered = null;
    end
    if (offered == null && plan.size() > 0 && !flushing) begin
      offered = plan.pop_front();
    end
    bwa_desc_valid <= (offered != null);
    bwa_desc_data  <= (offered != null) ? offered.descriptor() : '0;
  end

  // command monitor: checks each command and hands its window to the line
  always @(posedge clk) begin
    if (win_valid && rst_n) begin
      usa_burst  b;
      usa_window w;
      activity = cycle;
      if (commanded.size() == 0) begin
        check(0, "window command without a descriptor");
      end else begin
        b = commanded.pop_front();
        w = model.command(b);
        check(
            {win_quiet, win_frame, win_start, win_length, win_rate} ==
                  {w.quiet, w.frame[15:0], w.start[16:0], w.length[17:0], w.rate},
            $sformatf(
            "seq %0d command %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
            b.seq,
            win_quiet,
            win_frame,
            win_start,
            win_length,
            win_rate,
            w.quiet,
            w.frame,
            w.start,
            w.length,
            w.rate
            ));
        w.open_cycle = model.open_cycle(w, t0);
        check((w.open_cycle - cycle >= LEAD_CYCLES) == !b.short_lead, $sformatf(
              "seq %0d command %0d cycles ahead", b.seq, w.open_cycle - cycle));
        model.build_line(w);
        model.expect_window(w, expected, drift_onu, drift_offset);
        line.push_back(w);
      end
    end
  end

  // burst receiver: delivers each window's words at line pace from its start
  usa_window current;
  int word_index;
  int word_count;
  int stray_words = 0;
  // cycle of the last word of a window that ends early, until it is closed
  longint cut_last = -1;

  // An early end is closed by the next word's rx_start, or by the time-out
  // when WINDOW_TIMEOUT + 2 cycles pass without a word.
  function automatic bit cut_expired();
    return cut_last >= 0 && settings.window_timeout != 0 && cycle - cut_last >= settings.window_timeout + 2;
  endfunction

  function automatic bit may_start(usa_window w);
    if (w.burst.follow == FOLLOW_WORD) return 1'b1;
    if (w.burst.follow == FOLLOW_TIMEOUT && cut_last >= 0) return cut_expired();
    return w.open_cycle <= cycle + 1;
  endfunction

  function automatic longint due(usa_window w, int index);
    if (w.burst.fast) return w.open_cycle + index;
    return w.open_cycle + (longint'(index) * 160 * 72) / (125 * bits_per_unit(w.rate));
  endfunction

  always @(posedge clk) begin
    rx_valid <= 1'b0;
    rx_start <= 1'b0;
    // a window under way runs on through a reset of the block
    if (current == null && line.size() > 0 && may_start(line[0])) begin
      current = line.pop_front();
      // a window started early counts its words from here; the block measures
      // offsets from word counts alone
      if (current.burst.follow != FOLLOW_NONE) current.open_cycle = cycle;
      word_index = 0;
      word_count = current.line_bits / 160;
      if (!current.burst.stray_start) word_count = model.delivered(current);
    end
    if (cut_expired()) begin
      model.timed_out++;
      cut_last = -1;
    end
    if (current != null && due(current, word_index) <= cycle + 1) begin
      if (cut_last >= 0) begin
        model.cut_short++;
        cut_last = -1;
      end
      rx_valid <= 1'b1;
      rx_start <= (word_index == 0) ||
          (current.burst.stray_start && word_index == current.burst.cut_words);
      rx_data <= model.word(current, word_index);
      word_index++;
      if (word_index == word_count) begin
        if (!current.burst.stray_start && word_count < current.line_bits / 160 && !flushing) cut_last = cycle;
        current = null;
      end
    end else if (current == null && stray_words > 0) begin
      if (cut_last >= 0) begin
        model.cut_short++;
        cut_last = -1;
      end
      // words of windows that were never commanded, each with its own rx_start
      rx_valid <= 1'b1;
      rx_start <= 1'b1;
      rx_data  <= {20{$urandom}};
      stray_words--;
    end
  end

  // codeword stream monitor
  usa_codeword got;
  int got_samples;
  int got_count;
  bit got_hard[];
  bit [2:0] got_rel[];
  bit [55:0] got_tag;
  int seen_codewords = 0;
  int seen_tokens = 0;
  int seen_responses = 0;
  int seen_rest = 0;

  task automatic compare_codeword();
    usa_codeword want;
    int wrong;
    int first_wrong;
    if (expected.size() == 0) begin
      check(0, $sformatf("unexpected codeword, tag %h", got_tag));
      return;
    end
    want = expected.pop_front();
    if (want.count > 0) seen_rest++;
    if (want.tag[29]) seen_tokens++;
    else if (want.tag[17:16] == 2'(STATUS_DISCOVERY)) seen_responses++;
    else seen_codewords++;
    check(got_tag == want.tag, $sformatf("tag %h, expected %h", got_tag, want.tag));
    if (want.tag[29]) begin
      check(got_count == want.count, $sformatf(
            "seq %0d: token count %0d, expected %0d", want.tag[55:40], got_count, want.count));
    end
    check(got_samples == want.samples, $sformatf(
          "seq %0d: %0d samples, expected %0d", want.tag[55:40], got_samples, want.samples));
    wrong = 0;
    first_wrong = -1;
    for (int n = 0; n < want.samples && n < got_samples; n++) begin
      if (got_hard[n] != want.hard[n] || got_rel[n] != want.rel[n]) begin
        wrong++;
        if (first_wrong < 0) first_wrong = n;
      end
    end
    check(wrong == 0, $sformatf(
          "seq %0d: %0d wrong samples, first at %0d", want.tag[55:40], wrong, first_wrong));
  endtask

  always @(posedge clk) begin
    if (usa_cw_valid && rst_n) begin
      activity = cycle;
      if (usa_cw_sop) begin
        got_tag = usa_cw_tag;
        got_samples = 0;
        got_count = usa_cw_count;
        got_hard = new[2160 * 8];
        got_rel = new[2160 * 8];
      end
      // an empty token's count is codewords, not samples
      for (int i = 0; i < usa_cw_count && got_samples < 2160 * 8 && !got_tag[29]; i++) begin
        got_hard[got_samples] = usa_cw_data[4*i+3];
        got_rel[got_samples]  = usa_cw_data[4*i+:3];
        got_samples++;
      end
      if (usa_cw_eop) compare_codeword();
    end
  end

  // drift reports
  always @(posedge clk) begin
    if (usa_drift_valid && rst_n) begin
      if (drift_onu.size() == 0) begin
        check(0, "unexpected drift report");
      end else begin
        int onu;
        int offset;
        onu = drift_onu.pop_front();
        offset = drift_offset.pop_front();
        check(
            usa_drift_onu == onu[7:0] && $signed(usa_drift_offset) == offset, $sformatf(
            "drift %0d %0d, expected %0d %0d", usa_drift_onu, $signed(usa_drift_offset), onu, offset
            ));
      end
    end
  end

  // the first register answer after a reset
  longint first_ack_cycle = -1;
  int first_ack_data;

  always @(posedge clk) begin
    if (usa_cfg_ack && first_ack_cycle < 0) begin
      first_ack_cycle = cycle;
      first_ack_data  = usa_cfg_rdata;
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle - activity > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // configuration port
  task automatic cfg_access(input bit write, input int address, input int data,
                            output int read_data, output bit error);
    @(posedge clk);
    usa_cfg_req   <= 1'b1;
    usa_cfg_write <= write;
    usa_cfg_addr  <= address[19:0];
    usa_cfg_wdata <= data;
    do @(posedge clk); while (!usa_cfg_ack);
    read_data = usa_cfg_rdata;
    error = usa_cfg_error;
    usa_cfg_req <= 1'b0;
  endtask

  task automatic check_register(int address, int value, string name);
    int data;
    bit error;
    cfg_access(1'b0, address, 0, data, error);
    check(!error && data == value, $sformatf("%s reads %0d, expected %0d", name, data, value));
  endtask

  // first unit, counted from upstream frame 0, that opens at or after a cycle
  function automatic longint unit_at(longint at_cycle);
    return ((at_cycle - t0 - longint'(settings.teqd) * FRAME_CYCLES) * 125 + 71) / 72;
  endfunction

  // keep new windows at least 4,000 cycles ahead of the line
  function automatic void catch_up();
    longint unit_now;
    unit_now = unit_at(cycle + 4000);
    if (next_unit < unit_now) next_unit = unit_now;
    if (last_burst_end < unit_now) last_burst_end = unit_now;
  endfunction

  // schedule one burst or quiet window after the previous window
  function automatic void schedule(usa_burst b, int gap_units);
    longint window_start;
    longint start;
    int head;
    b.seq = next_seq++;
    window_start = next_unit + gap_units;
    if (b.kind == KIND_QUIET) begin
      b.onu = 8'hff;
      b.frame = settings.frame_base + int'(window_start / UNITS_PER_FRAME);
      b.start = int'(window_start % UNITS_PER_FRAME);
      next_unit = window_start + b.length;
      last_burst_end = next_unit;
    end else begin
      head = settings.margin + delim_units(b.rate);
      start = window_start + head;
      b.frame = settings.frame_base + int'(start / UNITS_PER_FRAME);
      b.start = int'(start % UNITS_PER_FRAME);
      next_unit = window_start + head + ceil_div(b.length, b.rate ? 5 : 2) + settings.allowance;
      last_burst_end = start + ceil_div(b.length, b.rate ? 5 : 2);
    end
    plan.push_back(b);
  endfunction

  // Place a burst (at its start unit) or a quiet window (at its first unit)
  // a given number of units after the end of the previous one, as the
  // allocator does with one ONU overhead between bursts. The windows of the
  // two may then meet.
  function automatic void schedule_after(usa_burst b, int gap_units);
    longint start;
    b.seq   = next_seq++;
    start   = last_burst_end + gap_units;
    b.frame = settings.frame_base + int'(start / UNITS_PER_FRAME);
    b.start = int'(start % UNITS_PER_FRAME);
    if (b.kind == KIND_QUIET) begin
      b.onu = 8'hff;
      last_burst_end = start + b.length;
      if (next_unit < last_burst_end) next_unit = last_burst_end;
    end else begin
      last_burst_end = start + ceil_div(b.length, b.rate ? 5 : 2);
      if (next_unit < last_burst_end + settings.allowance)
        next_unit = last_burst_end + settings.allowance;
    end
    plan.push_back(b);
  endfunction

  function automatic usa_burst data_burst(bit rate, int info_bytes, int drift, int onu);
    usa_burst b;
    b = new();
    b.rate = rate;
    b.info_bytes = info_bytes;
    b.drift = drift;
    b.onu = onu;
    b.fill();
    return b;
  endfunction

  function automatic usa_burst quiet_window(bit rate, int length_units, int positions[$]);
    usa_burst b;
    b = new();
    b.kind = KIND_QUIET;
    b.rate = rate;
    b.length = length_units;
    foreach (positions[i]) begin
      usa_response r;
      r = new();
      r.position = positions[i];
      r.coded = new[DR_BYTES];
      foreach (r.coded[k]) r.coded[k] = byte'($urandom);
      b.responses.push_back(r);
    end
    return b;
  endfunction

  // make a response's data carry the discovery delimiter after scrambling,
  // so a search that does not skip the response's own bits finds a false one
  function automatic void plant_delimiter(usa_response r, int byte_offset);
    usa_scrambler scrambler;
    bit [63:0] sequence_bits;
    scrambler = new(0, 0);
    for (int n = 0; n < byte_offset * 8; n++) void'(scrambler.next());
    for (int k = 0; k < 64; k++) sequence_bits[63-k] = scrambler.next();
    for (int i = 0; i < 8; i++) begin
      r.coded[byte_offset+i] = (DELIM_DISCOVERY ^ sequence_bits) >> (56 - 8 * i);
    end
  endfunction

  task automatic wait_idle(string phase);
    while (plan.size() > 0 || commanded.size() > 0 || line.size() > 0 || current != null ||
           expected.size() > 0 || offered != null)
      @(posedge clk);
    repeat (20) @(posedge clk);
    check(drift_onu.size() == 0, $sformatf("%s: %0d drift reports missing", phase, drift_onu.size()
          ));
  endtask

  task automatic check_counters(string phase);
    check_register('h10, model.found, {phase, " FOUND"});
    check_register('h14, model.late, {phase, " LATE"});
    check_register('h18, model.missing, {phase, " MISSING"});
    check_register('h1c, model.discovery, {phase, " DISCOVERY"});
    check_register('h20, model.short_lead, {phase, " SHORT_LEAD"});
    check_register('h24, model.cut_short, {phase, " CUT_SHORT"});
    check_register('h2c, model.timed_out, {phase, " TIMED_OUT"});
    check_register('h30, model.closed_cw, {phase, " CLOSED_CW"});
  endtask

  task automatic write_settings();
    int data;
    bit error;
    cfg_access(1'b1, 'h00, settings.mismatch, data, error);
    check(!error, "MISMATCH write refused");
    cfg_access(1'b1, 'h04, settings.late_threshold, data, error);
    check(!error, "LATE_THRESHOLD write refused");
    cfg_access(1'b1, 'h08, settings.margin, data, error);
    check(!error, "MARGIN write refused");
    cfg_access(1'b1, 'h0c, settings.allowance, data, error);
    check(!error, "ALLOWANCE write refused");
    cfg_access(1'b1, 'h28, settings.window_timeout, data, error);
    check(!error, "WINDOW_TIMEOUT write refused");
    check_register('h28, settings.window_timeout, "WINDOW_TIMEOUT");
    check_register('h00, settings.mismatch, "MISMATCH");
    check_register('h04, settings.late_threshold, "LATE_THRESHOLD");
    check_register('h08, settings.margin, "MARGIN");
    check_register('h0c, settings.allowance, "ALLOWANCE");
  endtask

  // start the time base: frame 0 begins in the cycle after this call
  task automatic start_time_base();
    dsf_sync <= 1'b1;
    dsf_sync_frame <= 51'(settings.frame_base);
    @(posedge clk);
    t0 = cycle;
    dsf_sync <= 1'b0;
    next_unit = FIRST_UNIT;
  endtask

  // directed cases and a random mix
  task automatic directed();
    usa_burst b;
    int positions[$];

    // multi-codeword bursts at both rates, early and late drift
    schedule(data_burst(1'b1, 4000, 13, 1), 40);
    schedule(data_burst(1'b0, 2000, -27, 2), 40);
    schedule(data_burst(1'b1, 2 * INFO_BYTES, 0, 3), 40);

    // one-codeword bursts shortened to the minimum, with pad at 25 Gb/s
    schedule(data_burst(1'b1, 8, 0, 4), 40);
    schedule(data_burst(1'b0, 8, 5, 5), 40);

    // delimiter errors up to the threshold and beyond it, at both rates
    b = data_burst(1'b1, 512, 3, 6);
    b.delim_errors = settings.mismatch;
    b.clean_delimiter = 1'b1;
    schedule(b, 40);
    b = data_burst(1'b0, 512, -3, 7);
    b.delim_errors = settings.mismatch + 1;
    b.clean_delimiter = 1'b1;
    schedule(b, 40);
    b = data_burst(1'b0, 512, 5, 20);
    b.delim_errors = settings.mismatch;
    b.clean_delimiter = 1'b1;
    schedule(b, 40);
    b = data_burst(1'b1, 512, -5, 21);
    b.delim_errors = settings.mismatch + 1;
    b.clean_delimiter = 1'b1;
    schedule(b, 40);

    // a missing burst between two good ones
    schedule(data_burst(1'b1, 800, 7, 8), 40);
    b = data_burst(1'b1, 800, 0, 9);
    b.present = 1'b0;
    schedule(b, 40);
    schedule(data_burst(1'b1, 800, -7, 10), 40);

    // late bursts and early ones
    schedule(data_burst(1'b1, 1000, 150, 11), 40);
    schedule(data_burst(1'b0, 1000, 90, 12), 40);
    schedule(data_burst(1'b1, 1000, -200, 13), 40);
    schedule(data_burst(1'b0, 1000, -150, 14), 40);
    schedule(data_burst(1'b1, 5600, 40000, 16), 40);

    // quiet windows with two responses, the second close behind the first
    positions = '{2000, 9000};
    schedule(quiet_window(1'b1, 800, positions), 40);
    positions = '{1000, 8000};
    schedule(quiet_window(1'b0, 1500, positions), 40);
    positions = '{1000, 1000 + 64 + DR_BYTES * 8 + 150};
    schedule(quiet_window(1'b1, 400, positions), 40);
    positions = '{700, 7000};
    b = quiet_window(1'b0, 900, positions);
    schedule(b, 40);
    plant_delimiter(b.responses[0], 125);

    // responses with no gap at all: the second is found when the first one's
    // delimiter ended at word position 32 or later, and missed otherwise
    positions = '{1000, 1000 + 64 + DR_BYTES * 8};
    b = quiet_window(1'b1, 400, positions);
    b.responses[1].preamble_bytes = 0;
    schedule(b, 40);
    positions = '{1060, 1060 + 64 + DR_BYTES * 8};
    b = quiet_window(1'b1, 400, positions);
    b.responses[1].preamble_bytes = 0;
    schedule(b, 40);

    // a data burst in a quiet window and a discovery response in a data
    // window are both ignored
    positions = '{1500, 6000};
    b = quiet_window(1'b1, 400, positions);
    b.responses[0].data_delimiter = 1'b1;
    schedule(b, 40);
    b = data_burst(1'b1, 40, 0, 17);
    b.coded = new[DR_BYTES];
    foreach (b.coded[i]) b.coded[i] = byte'($urandom);
    b.discovery_delimiter = 1'b1;
    schedule(b, 40);

    // an ONU so early that its delimiter begins one bit before the window
    schedule(data_burst(1'b0, 200, -(settings.margin + delim_units(1'b0)) * 16 + 63, 15), 40);

    // back to back at the guard time, alternating rates
    for (int i = 0; i < 6; i++) schedule(data_burst(i % 2 == 0, 600 + 8 * i, i - 3, 20 + i), 0);

    // a ranging burst
    b = data_burst(1'b1, 64, 21, 30);
    b.kind = KIND_RANGING;
    schedule(b, 40);

    // exactly at the late threshold and one bit past it
    schedule(data_burst(1'b1, 600, settings.late_threshold, 31), 40);
    schedule(data_burst(1'b1, 600, settings.late_threshold + 1, 32), 40);
    schedule(data_burst(1'b0, 600, settings.late_threshold, 33), 40);
    schedule(data_burst(1'b0, 600, settings.late_threshold + 1, 34), 40);

    // one-unit quiet sub-windows back to back, so that windows start in
    // consecutive cycles, then a burst that must still find its own command
    positions = {};
    for (int i = 0; i < 8; i++) schedule(quiet_window(1'b1, 1, positions), 0);
    schedule(data_burst(1'b1, 300, 0, 40), 0);

    // one and three whole codewords, and 344-byte bursts back to back
    schedule(data_burst(1'b1, INFO_BYTES, 0, 35), 40);
    schedule(data_burst(1'b0, INFO_BYTES, 0, 36), 40);
    schedule(data_burst(1'b0, 3 * INFO_BYTES, -1, 37), 40);
    schedule(data_burst(1'b0, 8, 1, 38), 0);
    schedule(data_burst(1'b0, 8, -1, 39), 0);
  endtask

  task automatic random_mix(int count);
    for (int i = 0; i < count; i++) begin
      usa_burst b;
      int roll;
      roll = $urandom_range(0, 99);
      if (roll < 6) begin
        int positions[$];
        positions = '{$urandom_range(0, 2000), 6000 + $urandom_range(0, 2000)};
        b = quiet_window($urandom_range(0, 1), 1200, positions);
        b.fast = ($urandom_range(0, 2) == 0);
        schedule(b, 40);
      end else begin
        b = new();
        if (!b.randomize()) check(0, "randomize failed");
        b.onu  = $urandom_range(0, 127);
        b.fast = ($urandom_range(0, 2) == 0);
        if (roll < 12) b.present = 1'b0;
        // one window in twenty ends early, anywhere in it
        if (roll >= 95) b.cut_words = $urandom_range(1, model.window(b).line_bits / 160 - 1);
        // some bursts follow the previous one by a short ONU overhead, so
        // that their windows are clipped
        if (roll >= 20 && roll < 35) schedule_after(b, $urandom_range(20, 60));
        else schedule(b, $urandom_range(0, 60));
      end
    end
  endtask

  // a window whose start lies in the previous upstream frame
  task automatic frame_edge();
    usa_burst b;
    longint target;
    int head;
    b = data_burst(1'b1, 300, 4, 40);
    head = settings.margin + delim_units(1'b1);
    target = (next_unit / UNITS_PER_FRAME + 1) * UNITS_PER_FRAME + 10 - head;
    schedule(b, int'(target - next_unit));
  endtask

  // a command just under and one just over the lead, so SHORT_LEAD counts one
  task automatic lead_probe(int lead, bit expect_short);
    usa_burst b;
    @(posedge clk);
    b = data_burst(1'b1, 200, 0, 80);
    b.short_lead = expect_short;
    next_unit = unit_at(cycle + lead);
    schedule(b, 0);
    if (expect_short) model.short_lead++;
    wait_idle("lead probe");
  endtask

  // with the late threshold out of the way, a delimiter ending in the word
  // from which the burst no longer fits is late, and one word earlier it fits
  task automatic fit_edge();
    usa_burst b;
    usa_window w;
    int info;
    int out_bits;
    int word_index;
    int position;
    for (info = 8; info < 8000; info += 8) begin
      b = data_burst(1'b1, info, 0, 90);
      w = model.window(b);
      out_bits = ceil_div(b.length * 8, 160) * 160;
      if ((w.length * 40 - out_bits) % 160 == 0) break;
    end
    word_index = (w.length * 40 - out_bits) / 160;
    position = 160 * word_index - 63 + 20;
    b.drift = position - w.expected;
    schedule(b, 40);
    schedule(data_burst(1'b1, info, position - 160 - w.expected, 91), 40);
  endtask

  // the delimiter's last bit at every position of a word, at one rate
  task automatic offset_sweep(bit rate);
    usa_burst  b;
    usa_window w;
    int        first;
    b = data_burst(rate, 8, 0, 0);
    w = model.window(b);
    first = -((w.expected + 63) % 160);
    for (int i = 0; i < 160; i++) begin
      b = data_burst(rate, 8, first + i, i);
      b.fast = (i % 3 == 0);
      schedule(b, 0);
    end
  endtask

  function automatic int delimiter_word(usa_burst b);
    usa_window w;
    w = model.window(b);
    return (w.expected + b.drift + 63) / 160;
  endfunction

  // Bursts of different ONUs one overhead (guard, preamble and delimiter)
  // apart, so each window would open inside the previous one's allowance.
  localparam int OVERHEAD_UNITS = 37;

  // the first bit of a delimiter at the start of a window clipped behind a
  // burst one overhead earlier
  function automatic int clipped_expected(bit rate);
    return (OVERHEAD_UNITS - settings.allowance) * bits_per_unit(rate) - 64;
  endfunction

  task automatic guard_spacing();
    usa_burst b;
    int positions[$];

    // pairs at each combination of rates
    for (int pair = 0; pair < 4; pair++) begin
      schedule(data_burst(pair[1], 600, 5, 200 + 2 * pair), 40);
      schedule_after(data_burst(pair[0], 800, -7, 201 + 2 * pair), OVERHEAD_UNITS);
    end

    // ten back to back: the first at the late threshold, one early by the
    // whole clipped margin, the last one bit past the late threshold
    schedule(data_burst(1'b1, 400, settings.late_threshold, 210), 40);
    for (int i = 1; i < 9; i++) begin
      bit rate;
      rate = (i % 3 != 1);
      schedule_after(data_burst(
                     rate,
                     160 + 56 * i,
                     (i == 4) ? -clipped_expected(
                         rate
                     ) : $urandom_range(
                         0, 200
                     ) - 140,
                     210 + i
                     ), OVERHEAD_UNITS);
    end
    schedule_after(data_burst(1'b0, 300, settings.late_threshold + 1, 219), OVERHEAD_UNITS);

    // the delimiter one bit before the clipped window is missing, at both
    // rates, though it is inside the window's own margin
    schedule(data_burst(1'b0, 300, 0, 220), 40);
    schedule_after(data_burst(1'b0, 300, -clipped_expected(1'b0) - 1, 221), OVERHEAD_UNITS);
    schedule_after(data_burst(1'b1, 300, -clipped_expected(1'b1) - 1, 222), OVERHEAD_UNITS);

    // a quiet sub-window restarting soon after a burst loses its front, and
    // its responses keep their nominal positions
    schedule(data_burst(1'b1, 900, 0, 223), 40);
    positions = '{200, 1500};
    schedule_after(quiet_window(1'b1, 500, positions), 5);
    // a burst whose window would open 13 units before the quiet sub-window
    // ends
    schedule_after(data_burst(1'b0, 700, -30, 224), 23);

    // a quiet sub-window wholly inside the previous window's allowance
    schedule(data_burst(1'b1, 500, 0, 225), 40);
    positions = {};
    schedule_after(quiet_window(1'b1, 6, positions), 3);
    schedule_after(data_burst(1'b1, 500, 0, 226), OVERHEAD_UNITS);
  endtask

  // a pair one overhead apart whose second window would open in the frame
  // before its burst, behind a first window that ends in the burst's frame
  task automatic guard_frame_edge();
    usa_burst first;
    longint   first_start;
    first = data_burst(1'b1, 400, 0, 230);
    first_start = ((next_unit + 400) / UNITS_PER_FRAME + 1) * UNITS_PER_FRAME - 10 -
        ceil_div(first.length, 5);
    schedule(first, int'(first_start - settings.margin - 2 - next_unit));
    schedule_after(data_burst(1'b1, 600, -20, 231), OVERHEAD_UNITS);
  endtask

  // windows that the receiver ends early, each followed by a whole one
  task automatic cut_short_cases();
    usa_burst b;
    int positions[$];

    // before the delimiter
    b = data_burst(1'b1, 3000, 0, 100);
    b.cut_words = 3;
    schedule(b, 40);
    schedule(data_burst(1'b1, 400, 0, 101), 0);

    // inside the second codeword, and inside the last word of the first one
    b = data_burst(1'b1, 4000, 5, 102);
    b.cut_words = delimiter_word(b) + 1 + 108 + 40;
    schedule(b, 40);
    schedule(data_burst(1'b0, 600, -4, 103), 0);
    b = data_burst(1'b0, 3000, 17, 104);
    b.cut_words = delimiter_word(b) + 1 + 107;
    b.fast = 1'b1;
    schedule(b, 40);
    schedule(data_burst(1'b1, 600, 2, 105), 0);

    // at the edge after the first codeword
    b = data_burst(1'b0, 3000, -9, 106);
    b.cut_words = delimiter_word(b) + 1 + 108;
    schedule(b, 40);
    schedule(data_burst(1'b0, 600, 0, 107), 0);

    // delimiter in the last word delivered
    b = data_burst(1'b1, 900, 12, 108);
    b.cut_words = delimiter_word(b) + 1;
    schedule(b, 40);
    schedule(data_burst(1'b1, 300, 0, 109), 0);

    // a one-codeword burst cut in its last word
    b = data_burst(1'b1, 8, 0, 110);
    b.cut_words = delimiter_word(b) + 1 + 17;
    schedule(b, 40);
    schedule(data_burst(1'b1, 8, 0, 111), 0);

    // a quiet window cut inside its first response
    positions = '{1000, 7000};
    b = quiet_window(1'b1, 600, positions);
    b.cut_words = (1000 + 63) / 160 + 1 + 10;
    schedule(b, 40);
    schedule(data_burst(1'b0, 400, 0, 112), 0);
  endtask

  // an rx_start that no command explains, inside a window
  task automatic stray_cases();
    usa_burst b;
    b = data_burst(1'b1, 4000, 0, 113);
    b.cut_words = delimiter_word(b) + 1 + 50;
    b.stray_start = 1'b1;
    schedule(b, 40);
    wait_idle("stray inside a burst");
    catch_up();
    b = data_burst(1'b0, 500, 0, 114);
    b.cut_words = 2;
    b.stray_start = 1'b1;
    schedule(b, 40);
    wait_idle("stray before the delimiter");
  endtask

  // more than 64 windows that all open after the next frame tick, so the
  // descriptors behind them wait in the pipeline across the tick
  task automatic stall_across_frame();
    longint unit_now;
    catch_up();
    unit_now  = unit_at(cycle + 4000);
    next_unit = (unit_now / UNITS_PER_FRAME + 1) * UNITS_PER_FRAME + 500;
    for (int i = 0; i < 72; i++) schedule(data_burst(i % 2 == 0, 8, i % 7 - 3, 130 + i), 0);
  endtask

  // the receiver goes on with a window under way, as a real one would
  task automatic reset_block();
    #0.5 rst_n = 1'b0;
    flushing = 1'b1;
    @(posedge clk);
    plan.delete();
    model.forget();
    commanded.delete();
    line.delete();
    expected.delete();
    drift_onu.delete();
    drift_offset.delete();
    model.found = 0;
    model.late = 0;
    model.missing = 0;
    model.discovery = 0;
    model.short_lead = 0;
    model.cut_short = 0;
    model.timed_out = 0;
    model.closed_cw = 0;
    cut_last = -1;
    offered = null;
    repeat (4) @(posedge clk);
    flushing = 1'b0;
  endtask

  // With no margin the next window's first word can already decide its
  // burst, in the same slot as the close of the window before it.
  task automatic close_meets_late();
    usa_burst b;
    settings.margin = 0;
    settings.late_threshold = 20;
    // the early ends below must wait for the next window, not time out
    settings.window_timeout = 0;
    write_settings();
    catch_up();
    b = data_burst(1'b1, 900, 100, 115);
    b.cut_words = 1;
    schedule(b, 40);
    schedule(data_burst(1'b1, 600, 40, 116), 0);
    b = data_burst(1'b1, 3000, 0, 117);
    b.cut_words = delimiter_word(b) + 1 + 30;
    schedule(b, 40);
    b = data_burst(1'b1, 600, 40, 118);
    b.fast = 1'b1;
    schedule(b, 0);

    // and a burst found on time in that first word
    b = data_burst(1'b1, 3000, 0, 119);
    b.cut_words = delimiter_word(b) + 1 + 30;
    schedule(b, 40);
    b = data_burst(1'b1, 600, 10, 120);
    b.fast = 1'b1;
    schedule(b, 0);
    wait_idle("close meets late");
    settings.window_timeout = 64;
  endtask

  // A four-codeword burst whose window ends early at each kind of place,
  // every one followed by a whole window a given gap later: before the
  // delimiter, with the delimiter in the last word, inside each codeword, in
  // the last word of the first codeword and at the edge after the second.
  localparam int REST_CASES = 8;

  task automatic rest_token_set(int gap_units, int onu);
    int info;
    int ends[$];
    info = 3 * INFO_BYTES + 496;
    for (int i = 0; i < REST_CASES; i++) begin
      usa_burst b;
      bit rate;
      rate = (i % 2 == 0);
      b = data_burst(rate, info, i - 4, onu + i);
      ends = '{
          2,
          delimiter_word(b) + 1,
          delimiter_word(b) + 1 + 50,
          delimiter_word(b) + 1 + 108 + 3,
          delimiter_word(b) + 1 + 216 + 100,
          delimiter_word(b) + 1 + 324 + 20,
          delimiter_word(b) + 1 + 107,
          delimiter_word(b) + 1 + 216
      };
      b.cut_words = ends[i];
      schedule(b, 40);
      schedule(data_burst(!rate, 400, 0, onu + 16 + i), gap_units);
    end
  endtask

  // Rest tokens after windows closed by the time-out and by the next
  // window's rx_start, then closes that put more items on the stream than
  // their slots carry.
  task automatic rest_token_cases();
    usa_burst b;
    int positions[$];
    int timed_before;
    int cut_before;

    // far from the next window, so that the time-out closes each one
    settings.margin = 32;
    settings.late_threshold = 64;
    settings.window_timeout = 64;
    write_settings();
    catch_up();
    timed_before = model.timed_out;
    rest_token_set(200, 150);
    // a discovery response found in the last word leaves nothing
    positions = '{1000, 7000};
    b = quiet_window(1'b1, 600, positions);
    b.cut_words = (1000 + 63) / 160 + 1;
    schedule(b, 40);
    schedule(data_burst(1'b0, 400, 0, 189), 200);
    // A window ended before its delimiter is closed by a one-unit window that
    // lies inside it and whose only word decides its burst missing, so two
    // missing tokens come from one slot.
    b = data_burst(1'b1, 2000, 0, 187);
    b.cut_words = 2;
    schedule(b, 40);
    b = data_burst(1'b1, 344 - PARITY_BYTES, 0, 188);
    b.present = 1'b0;
    b.follow = FOLLOW_WORD;
    schedule_after(b, -100);
    schedule(data_burst(1'b0, 400, 0, 186), 200);
    wait_idle("rest tokens by the time-out");
    check(model.timed_out - timed_before == REST_CASES + 1, $sformatf(
          "%0d windows timed out, expected %0d", model.timed_out - timed_before, REST_CASES + 1));

    // with the time-out off, the next window's rx_start closes each one
    settings.window_timeout = 0;
    write_settings();
    catch_up();
    cut_before = model.cut_short;
    rest_token_set(0, 170);
    wait_idle("rest tokens by rx_start");
    check(model.cut_short - cut_before == REST_CASES, $sformatf(
          "%0d windows cut short, expected %0d", model.cut_short - cut_before, REST_CASES));

    // With no margin a burst is decided in its window's first word. The next
    // window starts in the first slot after a time-out close, once with a
    // late burst and once with one on time.
    settings.margin = 0;
    settings.late_threshold = 20;
    settings.window_timeout = 64;
    write_settings();
    catch_up();
    timed_before = model.timed_out;
    b = data_burst(1'b1, 3 * INFO_BYTES, 0, 190);
    b.cut_words = delimiter_word(b) + 1 + 108 + 30;
    schedule(b, 40);
    b = data_burst(1'b1, 600, 40, 191);
    b.follow = FOLLOW_TIMEOUT;
    b.fast = 1'b1;
    schedule(b, 0);
    b = data_burst(1'b0, 3 * INFO_BYTES, 0, 192);
    b.cut_words = delimiter_word(b) + 1 + 60;
    schedule(b, 40);
    b = data_burst(1'b1, 600, 10, 193);
    b.follow = FOLLOW_TIMEOUT;
    b.fast = 1'b1;
    schedule(b, 0);
    wait_idle("next window after a time-out close");
    check(model.timed_out - timed_before == 2, $sformatf(
          "%0d windows timed out, expected 2", model.timed_out - timed_before));

    // Windows that start in the cycle after the previous one's last word. A
    // burst found in its first word sends codeword words in every cycle behind
    // the previous window's rest token, and is itself cut by a window whose
    // first word decides a late burst, so three items wait.
    catch_up();
    cut_before = model.cut_short;
    b = data_burst(1'b1, 3 * INFO_BYTES + 100, 0, 194);
    b.cut_words = delimiter_word(b) + 1 + 108 + 30;
    schedule(b, 40);
    b = data_burst(1'b1, 2 * INFO_BYTES, 10, 195);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.cut_words = delimiter_word(b) + 1 + 60;
    schedule(b, 0);
    b = data_burst(1'b1, 600, 40, 196);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    schedule(b, 0);
    // a close at a codeword edge meeting a late burst
    b = data_burst(1'b0, 3 * INFO_BYTES, 0, 197);
    b.cut_words = delimiter_word(b) + 1 + 108;
    schedule(b, 40);
    b = data_burst(1'b1, 600, 40, 198);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    schedule(b, 0);
    // Windows in a row at once after each other. The second is cut in its
    // first codeword behind the first one's rest token, and its close puts a
    // closing word and a rest token in the slot where the third finds its
    // burst, so three items wait and the third burst is still cut. The third
    // is itself cut, which breaks the receiver's close rule, and the fourth,
    // found with four items waiting, goes as one rest token.
    b = data_burst(1'b1, 3 * INFO_BYTES, 0, 199);
    b.cut_words = delimiter_word(b) + 1 + 108 + 10;
    schedule(b, 40);
    b = data_burst(1'b1, 2 * INFO_BYTES + 200, 5, 200);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.cut_words = delimiter_word(b) + 1 + 40;
    schedule(b, 0);
    b = data_burst(1'b1, 2 * INFO_BYTES, 0, 201);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.cut_words = delimiter_word(b) + 1 + 20;
    schedule(b, 0);
    b = data_burst(1'b1, 600, 0, 202);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.crowded = 1'b1;
    schedule(b, 0);
    // two cut windows and then a quiet window, whose response found in its
    // first word is kept
    b = data_burst(1'b0, 3 * INFO_BYTES, 0, 203);
    b.cut_words = delimiter_word(b) + 1 + 108 + 10;
    schedule(b, 40);
    b = data_burst(1'b1, 2 * INFO_BYTES + 200, 5, 204);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.cut_words = delimiter_word(b) + 1 + 40;
    schedule(b, 0);
    positions = '{10, 5000};
    b = quiet_window(1'b1, 300, positions);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    schedule(b, 0);
    schedule(data_burst(1'b1, 600, 0, 205), 0);
    // the same with one more cut window, so the response is dropped
    b = data_burst(1'b0, 3 * INFO_BYTES, 0, 206);
    b.cut_words = delimiter_word(b) + 1 + 108 + 10;
    schedule(b, 40);
    b = data_burst(1'b1, 2 * INFO_BYTES + 200, 5, 207);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.cut_words = delimiter_word(b) + 1 + 40;
    schedule(b, 0);
    b = data_burst(1'b1, 2 * INFO_BYTES, 0, 208);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    b.cut_words = delimiter_word(b) + 1 + 20;
    schedule(b, 0);
    positions = '{10, 5000};
    b = quiet_window(1'b1, 300, positions);
    b.responses[0].crowded = 1'b1;
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    schedule(b, 0);
    schedule(data_burst(1'b1, 600, 0, 209), 0);
    wait_idle("windows at once after a close");
    check(model.cut_short - cut_before == 11, $sformatf(
          "%0d windows cut short, expected 11", model.cut_short - cut_before));
    check_counters("rest tokens");
  endtask

  // Bursts of 161 and 181 codewords at 25 Gb/s whose windows close right
  // after the delimiter word, so each rest token stands for the whole burst.
  // The first fills upstream frame 1 and is closed by the time-out, like the
  // second. The third is closed by the fourth's rx_start, and the fourth by
  // that of a short burst.
  localparam int LAST_INFO = 1000;

  function automatic usa_burst whole_rest(int codewords, int onu);
    usa_burst b;
    b = data_burst(1'b1, (codewords - 1) * INFO_BYTES + LAST_INFO, 0, onu);
    b.cut_words = delimiter_word(b) + 1;
    return b;
  endfunction

  task automatic full_frame_rests();
    usa_burst b;
    int closed_before;
    int timed_before;
    int cut_before;
    int rest_before;
    int burst_end;
    closed_before = model.closed_cw;
    timed_before = model.timed_out;
    cut_before = model.cut_short;
    rest_before = seen_rest;

    b = whole_rest(181, 20);
    schedule(b, int'(UNITS_PER_FRAME - next_unit));
    burst_end = b.start + ceil_div(b.length, 5);
    check(b.frame == 1 && burst_end <= UNITS_PER_FRAME, $sformatf(
          "181-codeword burst in frame %0d ends at unit %0d", b.frame, burst_end));
    b = whole_rest(161, 21);
    b.follow = FOLLOW_TIMEOUT;
    b.fast = 1'b1;
    schedule(b, 0);
    b = whole_rest(181, 22);
    b.follow = FOLLOW_TIMEOUT;
    b.fast = 1'b1;
    schedule(b, int'((next_unit / UNITS_PER_FRAME + 1) * UNITS_PER_FRAME - next_unit));
    b = whole_rest(161, 23);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    schedule(b, 0);
    b = data_burst(1'b1, 600, 0, 24);
    b.follow = FOLLOW_WORD;
    b.fast = 1'b1;
    schedule(b, 0);
    wait_idle("full frame rests");

    check(seen_rest - rest_before == 4, $sformatf(
          "%0d rest tokens, expected 4", seen_rest - rest_before));
    check(model.closed_cw - closed_before == 2 * (181 + 161), $sformatf(
          "%0d codewords closed, expected %0d", model.closed_cw - closed_before, 2 * (181 + 161)));
    check(model.timed_out - timed_before == 2 && model.cut_short - cut_before == 2, $sformatf(
          "%0d windows timed out and %0d cut short, expected 2 and 2",
          model.timed_out - timed_before,
          model.cut_short - cut_before
          ));
    check_counters("full frame rests");
  endtask

  task automatic finish_run();
    $display("compared %0d codewords, %0d empty tokens (%0d rest), %0d discovery responses",
             seen_codewords, seen_tokens, seen_rest, seen_responses);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "usa test failed");
    $finish;
  endtask

  // windows started in consecutive cycles
  int     adjacent_starts = 0;
  longint last_start_cycle = -10;

  always @(posedge clk) begin
    if (rst_n && rx_valid && rx_start) begin
      if (last_start_cycle == cycle - 1) adjacent_starts++;
      last_start_cycle = cycle;
    end
  end

  // each way of closing a window early, counted inside the cutter
  int close_words = 0;
  int close_empties = 0;
  int close_tokens = 0;
  int most_queued = 0;
  int queued_words = 0;
  int crowded_finds = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      close_words += u_dut.u_cut.usa_close_word ? 1 : 0;
      close_empties += u_dut.u_cut.usa_close_empty ? 1 : 0;
      close_tokens += u_dut.u_cut.usa_close_token_s5 ? 1 : 0;
      if (u_dut.u_cut.usa_queue_count > most_queued) most_queued = u_dut.u_cut.usa_queue_count;
      queued_words += (u_dut.u_cut.usa_queue_count != 0 && u_dut.u_cut.usa_emit_c1) ? 1 : 0;
      crowded_finds += u_dut.u_cut.usa_found_rest ? 1 : 0;
    end
  end

  int seed;
  string test;

  initial begin
    settings = new();
    model = new(settings);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));

    // reset and registers
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!usa_init_done) @(posedge clk);
    check_register('h00, settings.mismatch, "MISMATCH");
    check_register('h04, settings.late_threshold, "LATE_THRESHOLD");
    check_register('h08, settings.margin, "MARGIN");
    check_register('h0c, settings.allowance, "ALLOWANCE");
    begin
      int data;
      bit error;
      cfg_access(1'b1, 'h10, 5, data, error);
      check(error, "write to FOUND accepted");
      cfg_access(1'b0, 'h40, 0, data, error);
      check(error, "read of an unmapped address accepted");
      cfg_access(1'b1, 'h0c, settings.allowance, data, error);
      check(!error, "write to ALLOWANCE refused");
    end

    // directed cases, a random mix and a window across a frame edge
    start_time_base();
    if (test == "full_rest") begin
      full_frame_rests();
      finish_run();
    end
    directed();
    wait_idle("directed");
    check_counters("directed");
    check(adjacent_starts >= 7, $sformatf("%0d windows started right after another", adjacent_starts
          ));
    catch_up();
    guard_spacing();
    guard_frame_edge();
    wait_idle("guard spacing");
    check_counters("guard spacing");
    check(model.clipped == 20 && model.clipped_across == 1 && model.enclosed == 1, $sformatf(
          "%0d windows clipped, %0d into another frame, %0d enclosed, expected 20, 1 and 1",
          model.clipped,
          model.clipped_across,
          model.enclosed
          ));
    catch_up();
    offset_sweep(1'b0);
    offset_sweep(1'b1);
    wait_idle("offset sweep");
    catch_up();
    cut_short_cases();
    wait_idle("cut short");
    stall_across_frame();
    wait_idle("stall across a frame");
    check_counters("sweep and cut short");
    check(model.timed_out > 0 && model.cut_short > 0, $sformatf(
          "%0d windows timed out and %0d cut short, expected some of each", model.timed_out, model.cut_short));
    catch_up();
    random_mix(80);
    frame_edge();
    wait_idle("random");
    check_counters("random");
    check(most_outstanding == 64, $sformatf(
          "at most %0d windows outstanding, expected 64", most_outstanding));
    catch_up();
    stray_cases();
    check_counters("stray");

    // other register settings: wider margin and allowance, later late limit
    // and a looser delimiter match
    settings.margin = 40;
    settings.allowance = 24;
    settings.late_threshold = 100;
    settings.mismatch = 10;
    write_settings();
    catch_up();
    begin
      usa_burst b;
      b = data_burst(1'b1, 1500, 95, 70);
      schedule(b, 40);
      b = data_burst(1'b0, 900, 40, 71);
      b.delim_errors = 10;
      b.clean_delimiter = 1'b1;
      schedule(b, 40);
      b = data_burst(1'b0, 900, 120, 72);
      schedule(b, 40);
      b = data_burst(1'b1, 900, -(settings.margin + 2) * 40 + 64 + 96, 73);
      b.preamble_bytes = 12;
      schedule(b, 40);
    end
    wait_idle("settings");
    settings.margin = 32;
    settings.allowance = 16;
    settings.late_threshold = 2000;
    settings.teqd = 1;
    // a short time-out still lets windows at line pace run to their end
    settings.window_timeout = 20;
    cfg_teqd <= 2'd1;
    write_settings();
    catch_up();
    fit_edge();
    wait_idle("fit edge");
    settings.margin = 900;
    write_settings();
    catch_up();
    schedule(data_burst(1'b1, 700, -34000, 92), 40);
    wait_idle("wide margin");
    close_meets_late();
    rest_token_cases();
    settings.margin = 32;
    settings.late_threshold = 2000;
    write_settings();
    lead_probe(1950, 1'b1);
    lead_probe(2100, 1'b0);

    // a map so late that the window has opened before its command, so the
    // receiver starts it in the cycle after the command
    repeat (300) @(posedge clk);
    lead_probe(-50, 1'b1);
    check_counters("settings");
    settings.late_threshold = 64;
    settings.mismatch = 8;
    settings.teqd = 0;
    cfg_teqd <= 2'd0;
    write_settings();

    // reset in the middle of a burst
    catch_up();
    schedule(data_burst(1'b1, 5000, 0, 50), 40);
    schedule(data_burst(1'b0, 3000, 0, 51), 40);
    while (line.size() == 0 && current == null) @(posedge clk);
    while (current == null) @(posedge clk);
    repeat (300) @(posedge clk);
    reset_block();

    // a descriptor and frame sync waiting in the first cycle after init
    next_unit = FIRST_UNIT;
    schedule(data_burst(1'b1, 900, 2, 60), 0);
    offered = plan.pop_front();
    bwa_desc_valid <= 1'b1;
    bwa_desc_data <= offered.descriptor();
    dsf_sync <= 1'b1;
    dsf_sync_frame <= '0;
    usa_cfg_req <= 1'b1;
    usa_cfg_write <= 1'b0;
    usa_cfg_addr <= 20'h00000;
    first_ack_cycle = -1;
    @(posedge clk);
    check(first_ack_cycle < 0, "register access answered in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    while (!usa_init_done) @(posedge clk);
    t0 = cycle;
    dsf_sync <= 1'b0;
    usa_cfg_req <= 1'b0;
    @(posedge clk);
    check(first_ack_cycle == t0 && first_ack_data == settings.mismatch, $sformatf(
          "first register read answered in cycle %0d with %0d", first_ack_cycle, first_ack_data));
    check(taken_cycle == t0, $sformatf("descriptor taken in cycle %0d, init in %0d", taken_cycle, t0
          ));
    schedule(data_burst(1'b0, 1200, -5, 61), 0);
    schedule(data_burst(1'b1, 4000, 9, 62), 20);
    wait_idle("after reset");
    check_counters("after reset");

    // Reset again and start the time base at upstream frame 65,535, so that
    // windows cross the 16-bit wrap of the frame number. Every receiver word
    // around the release raises rx_start with no command behind it.
    reset_block();
    stray_words = 8;
    rst_n <= 1'b1;
    @(posedge clk);
    while (!usa_init_done) @(posedge clk);
    settings.frame_base = 65535;
    start_time_base();
    schedule(data_burst(1'b1, 2000, 3, 140), 40);
    guard_frame_edge();
    frame_edge();
    schedule(data_burst(1'b0, 1500, -2, 141), 40);
    begin
      int positions[$];
      positions = '{900, 6500};
      schedule(quiet_window(1'b1, 600, positions), 40);
    end
    schedule(data_burst(1'b1, 3 * INFO_BYTES, 0, 142), 0);
    wait_idle("frame wrap");
    check_counters("frame wrap");
    check(model.clipped_across == 2, $sformatf(
          "%0d windows clipped into another frame, expected 2", model.clipped_across));

    check(close_words >= 3 && close_empties >= 2 && close_tokens >= 3, $sformatf(
          "closes: %0d words, %0d empty, %0d tokens", close_words, close_empties, close_tokens));
    check(seen_rest >= 10 && most_queued >= 3 && queued_words > 0 && crowded_finds == 1,
          $sformatf(
          "%0d rest tokens, at most %0d items queued, %0d codeword words queued, %0d crowded finds, expected 10, 3, some and 1",
          seen_rest,
          most_queued,
          queued_words,
          crowded_finds
          ));
    finish_run();
  end

endmodule
