// Top-level tests. Each one sets up the ONUs, grants and faults, runs
// traffic, drains and lets the scoreboard decide.

typedef class cw_smoke_test;
typedef class cw_backpressure_test;
typedef class cw_delimiter_test;
typedef class cw_missing_test;
typedef class cw_minburst_test;
typedef class cw_guard_test;
typedef class cw_uncorrectable_test;
typedef class cw_reset_test;
typedef class cw_threshold_test;
typedef class cw_hold_test;
typedef class cw_itercap_test;
typedef class cw_mapcap_test;
typedef class cw_backlog_test;
typedef class cw_mixed_test;
typedef class cw_us_target;
typedef class cw_timeout_test;
typedef class cw_noise_target;
typedef class cw_ds_random_target;
typedef class cw_ds_rate_target;
typedef class cw_closes_test;
typedef class cw_overflow_test;
typedef class cw_closes_ranged_test;

class cw_top_test;
  cw_env env;
  string name;
  int ds_frames = 120;
  int us_frames = 10;
  int ds_min_length = 64;
  int ds_max_length = 9600;
  int us_min_length = 64;
  int us_max_length = 2000;
  int run_frames = 6;
  int drain_frames = 3;
  bit [11:0] ds_ports[$];
  int ds_next_id;
  bit us_rate = CW_RATE_10G;
  int onu_count = ONU_COUNT;
  int alloc_count = ALLOC_COUNT;

  // +US_RATE=25 runs the test's first ONU at 25 Gb/s
  function new(cw_env test_env, string test_name);
    int rate;
    env  = test_env;
    name = test_name;
    if ($value$plusargs("US_RATE=%d", rate)) us_rate = rate == 25 ? CW_RATE_25G : CW_RATE_10G;
  endfunction

  static function cw_top_test create(string test_name, cw_env test_env);
    case (test_name)
      "smoke": begin
        cw_smoke_test t = new(test_env, test_name);
        return t;
      end
      "traffic": begin
        cw_top_test t = new(test_env, test_name);
        return t;
      end
      "backpressure": begin
        cw_backpressure_test t = new(test_env, test_name);
        return t;
      end
      "delimiter": begin
        cw_delimiter_test t = new(test_env, test_name);
        return t;
      end
      "missing": begin
        cw_missing_test t = new(test_env, test_name);
        return t;
      end
      "minburst": begin
        cw_minburst_test t = new(test_env, test_name);
        return t;
      end
      "guard": begin
        cw_guard_test t = new(test_env, test_name);
        return t;
      end
      "uncorrectable": begin
        cw_uncorrectable_test t = new(test_env, test_name);
        return t;
      end
      "reset": begin
        cw_reset_test t = new(test_env, test_name);
        return t;
      end
      "threshold": begin
        cw_threshold_test t = new(test_env, test_name);
        return t;
      end
      "hold": begin
        cw_hold_test t = new(test_env, test_name);
        return t;
      end
      "itercap": begin
        cw_itercap_test t = new(test_env, test_name);
        return t;
      end
      "mapcap": begin
        cw_mapcap_test t = new(test_env, test_name);
        return t;
      end
      "backlog": begin
        cw_backlog_test t = new(test_env, test_name);
        return t;
      end
      "mixed": begin
        cw_mixed_test t = new(test_env, test_name);
        return t;
      end
      "timeout": begin
        cw_timeout_test t = new(test_env, test_name);
        return t;
      end
      "closes": begin
        cw_closes_test t = new(test_env, test_name);
        return t;
      end
      "overflow": begin
        cw_overflow_test t = new(test_env, test_name);
        return t;
      end
      "closes_ranged": begin
        cw_closes_ranged_test t = new(test_env, test_name);
        return t;
      end
      "us_target": begin
        cw_us_target t = new(test_env, test_name);
        return t;
      end
      "hard_noise", "soft_noise": begin
        cw_noise_target t = new(test_env, test_name);
        return t;
      end
      "ds_random": begin
        cw_ds_random_target t = new(test_env, test_name);
        return t;
      end
      "ds_rate": begin
        cw_ds_rate_target t = new(test_env, test_name);
        return t;
      end
      default: return null;
    endcase
  endfunction

  // The first landing's configuration: one 10 Gb/s ONU, two allocation IDs
  // with fixed grants, four downstream port IDs
  virtual function void setup();
    cw_onu_setup   onu = new;
    cw_grant_setup grant;
    onu.onu_id = 5;
    onu.rate = us_rate;
    onu.allocs = '{12'h040, 12'h041};
    onu.us_ports = '{12'h300, 12'h301};
    onu.ds_ports = '{12'h010, 12'h011, 12'h012, 12'h013};
    ds_ports = onu.ds_ports;
    void'(env.add_onu(onu));
    grant = new;
    grant.alloc = 12'h040;
    grant.onu_id = onu.onu_id;
    grant.size = 1000;
    env.grants.push_back(grant);
    grant = new;
    grant.alloc = 12'h041;
    grant.onu_id = onu.onu_id;
    grant.size = 120;
    grant.bursts = 2;
    env.grants.push_back(grant);
  endfunction

  virtual function void add_faults();
  endfunction

  // Registers a test sets beyond the common configuration, and reads at the end
  virtual task configure_more();
  endtask

  virtual task check_more();
  endtask

  // Nothing lost silently: per port ID the deframer's FRAMES_GOOD,
  // FRAMES_ERRORED and FRAMES_DROPPED must equal the frames that arrived
  // good, arrived errored and never arrived
  int total_dropped;
  int total_errored;

  task check_port_counts(bit drops_expected);
    bit [31:0] value[4];
    bit slverr;
    foreach (env.scoreboard.us_port_sent[port]) begin
      int sent = env.scoreboard.us_port_sent[port];
      int good = env.scoreboard.us_port_good.exists(port) ? env.scoreboard.us_port_good[port] : 0;
      int errored = env.scoreboard.us_port_errored.exists(
          port
      ) ? env.scoreboard.us_port_errored[port] : 0;
      for (int i = 0; i < 4; i++) begin
        env.regs.read(CW_UNIT_USD, 20'h10000 + 16 * port + 4 * i, value[i], slverr);
        env.check(!slverr, $sformatf("port %0d counter %0d refused", port, i));
      end
      env.check(value[0] == good && value[1] == errored && value[2] == sent - good - errored,
                $sformatf(
                "port %0d: %0d sent, %0d good, %0d errored; FRAMES_GOOD %0d, FRAMES_ERRORED %0d, FRAMES_DROPPED %0d",
                port,
                sent,
                good,
                errored,
                value[0],
                value[1],
                value[2]
                ));
      total_dropped += value[2];
      total_errored += value[1];
    end
    $display("upstream: %0d frames dropped and %0d errored by the deframer's counters",
             total_dropped, total_errored);
    if (drops_expected)
      env.check(total_dropped > 0, "no frame dropped: the buffer limit was never reached");
    else env.check(total_dropped == 0, $sformatf("%0d frames dropped", total_dropped));
  endtask

  function void queue_ds_traffic(int count);
    for (int i = 0; i < count; i++) begin
      cw_eth_frame frame = new;
      frame.id = ds_next_id++;
      frame.min_length = ds_min_length;
      frame.max_length = ds_max_length;
      if (!frame.randomize() with {port inside {ds_ports};}) $fatal(1, "randomize failed");
      env.source.pending.push_back(frame);
    end
  endfunction

  function void queue_us_traffic(int count);
    foreach (env.onus[o])
    foreach (env.onus[o].allocs[a]) begin
      cw_alloc_queue queue = env.onus[o].allocs[a];
      if (queue.no_traffic) continue;
      for (int i = 0; i < count; i++) begin
        cw_eth_frame frame = new;
        frame.id = 100000 * (o + 1) + 1000 * a + i;
        frame.min_length = us_min_length;
        frame.max_length = us_max_length;
        if (!frame.randomize() with {port == queue.ports[0];}) $fatal(1, "randomize failed");
        queue.frames.push_back(frame);
      end
    end
  endfunction

  task wait_frames(int count);
    repeat (count * CW_FRAME_CYCLES) @(posedge env.ds_vif.clk);
  endtask

  function bit us_idle();
    foreach (env.onus[o])
    foreach (env.onus[o].allocs[a]) if (env.onus[o].allocs[a].frames.size() != 0) return 0;
    return 1;
  endfunction

  // Frames one byte outside the length range are dropped and counted
  function void queue_bad_lengths();
    cw_eth_frame frame = new;
    frame.id = 90000;
    frame.fill(CW_FRAME_MIN_BYTES - 1, ds_ports[0]);
    env.source.pending.push_back(frame);
    frame = new;
    frame.id = 90001;
    frame.fill(CW_FRAME_MAX_BYTES + 1, ds_ports[0]);
    env.source.pending.push_back(frame);
  endfunction

  virtual task body();
    queue_ds_traffic(ds_frames / 2);
    queue_bad_lengths();
    queue_ds_traffic(ds_frames / 2);
    queue_us_traffic(us_frames);
    wait_frames(run_frames);
  endtask

  // Stop offering traffic and give the line time to empty
  task drain();
    int waited = 0;
    while ((env.source.pending.size() != 0 || !us_idle()) && waited < 20) begin
      wait_frames(1);
      waited++;
    end
    wait_frames(drain_frames);
  endtask

  // Traffic must have flowed, or the scoreboard proves nothing
  virtual function void final_checks();
    if (ds_frames > 0)
      env.check(
          (env.scoreboard.ds_delivered + env.scoreboard.ds_threshold_drops_seen) * 10
              >= env.scoreboard.ds_accepted_frames * 9
                && env.scoreboard.ds_accepted_frames > 0,
          $sformatf(
          "%0d of %0d downstream frames delivered",
          env.scoreboard.ds_delivered,
          env.scoreboard.ds_accepted_frames
          ));
    if (us_frames > 0) env.check(env.scoreboard.us_delivered > 0, "no upstream frame delivered");
  endfunction

  // Decoder counters against the codewords the ONUs put on the line. No test
  // overloads the decoder, so nothing may be dropped, and every codeword the
  // receiver model forced past correction must be counted uncorrectable.
  // At the code's design error rate a codeword may fail without being
  // forced, so the failures are compared with the NumPy decoder after the run
  bit failures_by_reference;
  int decoder_codewords;
  int decoder_uncorrectable;
  int decoder_forced;
  int decoder_lost;
  real mean_iterations;

  virtual task check_decoder();
    bit [31:0] value[9];
    bit slverr[9];
    int codewords_min, codewords_max, failed_min, failed_max;
    env.rx.expected_decoder(env.cycle, codewords_min, codewords_max, failed_min, failed_max);
    for (int i = 0; i < 9; i++) env.regs.read(CW_UNIT_DEC, 20'h010 + 4 * i, value[i], slverr[i]);
    foreach (slverr[i])
      env.check(!slverr[i], $sformatf("decoder register 0x%03h refused", 16 + 4 * i));
    decoder_codewords = value[0];
    decoder_uncorrectable = value[2];
    decoder_forced = value[3];
    decoder_lost = value[4];
    mean_iterations = value[0] != 0 ? real'(value[6]) / real'(value[0]) : 0.0;
    $display(
        "decoder: %0d codewords, %0d corrected bits, %0d uncorrectable, %0d forced, %0d lost, %0d dropped, %.3f mean iterations, %0d busy and %0d stall cycles",
        value[0], value[1], value[2], value[3], value[4], value[5], mean_iterations, value[7],
        value[8]);
    env.check(value[0] >= codewords_min && value[0] <= codewords_max, $sformatf(
              "decoder CODEWORDS %0d, expected %0d to %0d", value[0], codewords_min, codewords_max));
    if (!failures_by_reference)
      env.check(value[2] >= failed_min && value[2] <= failed_max, $sformatf(
                "decoder UNCORRECTABLE %0d, expected %0d to %0d", value[2], failed_min, failed_max));
    env.check(value[5] == 0, $sformatf("decoder DROPPED %0d", value[5]));
    if (!failures_by_reference)
      env.check(value[4] <= failed_max, $sformatf(
                "decoder LOST %0d, more than the %0d codewords that could fail", value[4], failed_max));
  endtask

  // The map model learns the ONU profiles and fixed entries as they are
  // written, and the first ONU's parser hands it every map
  cw_map_check map_check = new;

  function void model_table();
    foreach (env.onu_setups[i]) begin
      cw_onu_setup onu = env.onu_setups[i];
      int unit_bytes = onu.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
      int overhead = onu.guard_units + (onu.preamble_bytes + 8 + unit_bytes - 1) / unit_bytes;
      map_check.add_onu(onu.onu_id, onu.rate, overhead, onu.msg_period);
    end
    if (env.grants.size() != 0) map_check.commit(env.grants);
  endfunction

  // Many ONUs share the first one's parser, which hands them maps and frames,
  // since every ONU sees the same broadcast line
  function cw_onu add_quiet_onu(cw_onu_setup setup);
    cw_onu onu = env.add_onu(setup);
    if (env.onus.size() > 1) begin
      void'(env.ser.listeners.pop_back());
      env.onus[0].parser.map_listeners.push_back(onu);
    end
    return onu;
  endfunction

  function void finish_maps();
    map_check.final_check();
    env.passed += map_check.passed;
    env.failed += map_check.failed;
  endfunction

  virtual task run();
    bit ready;
    setup();
    add_faults();
    if (env.onus.size() != 0) env.onus[0].parser.map_check = map_check;
    map_check.structure_cap = 2 * alloc_count;
    map_check.rx = env.rx;
    model_table();
    env.start_agents();
    env.reset_and_wait(ready);
    if (!ready) begin
      env.final_report(env.cycle);
      $fatal(1, "%s failed: the block never became ready", name);
    end
    env.configure();
    configure_more();
    if (env.failed != 0) begin
      env.final_report(env.cycle);
      $fatal(1, "%s failed: the block could not be configured", name);
    end
    body();
    drain();
    env.close_scoreboard(env.cycle - (drain_frames - 1) * CW_FRAME_CYCLES);
    final_checks();
    env.check_registers();
    check_decoder();
    check_more();
    finish_maps();
    env.final_report(env.cycle);
    if (env.failed != 0) $fatal(1, "%s failed", name);
    $finish;
  endtask
endclass

// Initialization, registers, an idle line and closed message channels
class cw_smoke_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void setup();
    cw_onu_setup onu = new;
    onu.onu_id = 5;
    onu.rate   = us_rate;
    void'(env.add_onu(onu));
  endfunction

  virtual task body();
    env.cpu.offer();
    wait_frames(3);
  endtask

  virtual function void final_checks();
    env.check(env.onus[0].parser.frames_seen >= 2, $sformatf(
              "%0d downstream frames parsed", env.onus[0].parser.frames_seen));
    env.check(env.onus[0].parser.codeword_failures == 0, "downstream parity check in the model");
    env.check(env.ser.started, "no serializer word taken");
  endfunction
endclass

// Backpressure on every port that has it, and bursty serializer ready
class cw_backpressure_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void setup();
    super.setup();
    env.ser.bursty = 1;
    env.sink.mode = cw_axis_sink::ModeBursty;
    env.source.gap_percent = 40;
    env.rx.set_channel(1e-3, 0);
  endfunction

  virtual task body();
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(run_frames / 2);
    env.sink.mode = cw_axis_sink::ModeRandom;
    env.sink.ready_percent = 30;
    wait_frames(run_frames - run_frames / 2);
  endtask
endclass

// Delimiters with errors: within the tolerance the burst is found, past it
// the burst is lost and counted
class cw_delimiter_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void add_faults();
    cw_burst_fault fault = new;
    fault.frame = 2;
    fault.burst_index = 0;
    fault.delimiter_errors = 6;
    env.onus[0].faults.push_back(fault);
    fault = new;
    fault.frame = 3;
    fault.burst_index = 0;
    fault.delimiter_errors = 20;
    fault.expect_loss = 1;
    env.onus[0].faults.push_back(fault);
  endfunction
endclass

// A missing burst between two good ones
class cw_missing_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void add_faults();
    cw_burst_fault fault = new;
    fault.frame = 3;
    fault.burst_index = 0;
    fault.missing = 1;
    env.onus[0].faults.push_back(fault);
  endfunction
endclass

// A 25 Gb/s ONU whose grant is one codeword of the minimum size with pad
// bytes. Its guard is long enough for the aligner's margin and allowance.
class cw_minburst_test extends cw_top_test;
  int guard_units = 64;
  cw_onu second_onu;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void setup();
    cw_onu_setup   onu = new;
    cw_grant_setup grant = new;
    super.setup();
    onu.onu_id = 9;
    onu.rate = CW_RATE_25G;
    onu.guard_units = guard_units;
    onu.allocs = '{12'h050};
    onu.us_ports = '{12'h350};
    second_onu = env.add_onu(onu);
    second_onu.allocs[12'h050].no_traffic = 1;
    grant.alloc = 12'h050;
    grant.onu_id = onu.onu_id;
    grant.size = 0;
    env.grants.push_back(grant);
  endfunction

  // 8 + 8 information bytes and 336 parity bytes, rounded up to 5-byte units
  virtual function void final_checks();
    super.final_checks();
    env.check(second_onu.bursts_sent > 0 && second_onu.shortest_burst == 355, $sformatf(
              "%0d minimum bursts sent, shortest %0d bytes",
              second_onu.bursts_sent,
              second_onu.shortest_burst
              ));
  endfunction
endclass

// The same two ONUs with a 32-unit guard, which is shorter than the
// aligner's margin, allowance and delimiter together
class cw_guard_test extends cw_minburst_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    guard_units = 32;
  endfunction
endclass

// Uncorrectable codewords inside frames that are fragmented across grants.
// The first burst of a frame carries allocation 64 (8,000 bytes) and then
// allocation 65, whose frames span several grants.
class cw_uncorrectable_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 8;
    us_max_length = 9600;
  endfunction

  // Allocation 65 gets 3,200 bytes per burst, from codeword 4 to the end
  virtual function void setup();
    super.setup();
    env.grants[1].size = 400;
  endfunction

  virtual function void add_faults();
    int codeword[3] = '{1, 5, 6};
    for (int frame = 2; frame < 5; frame++) begin
      cw_burst_fault fault = new;
      fault.frame = frame;
      fault.burst_index = 0;
      fault.corrupt_codeword = codeword[frame-2];
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  virtual function void final_checks();
    super.final_checks();
    env.check(env.scoreboard.us_doomed_errored > 0,
              "no frame in an uncorrectable codeword came out with the errored flag");
  endfunction
endclass

// rst_n in mid-traffic, then every port in use in the first cycle after ready
class cw_reset_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual task body();
    bit ready;
    queue_ds_traffic(ds_frames / 2);
    queue_us_traffic(us_frames / 2);
    wait_frames(3);
    repeat ($urandom_range(999, 0)) @(posedge env.ds_vif.clk);

    // The fabric finishes its frame first, so that no frame is cut at its
    // source. Everything inside the block and on the line is lost.
    env.throttle = 0;
    env.source.active = 0;
    while (env.source.busy) @(posedge env.ds_vif.clk);
    env.source.pending.delete();
    env.assert_reset($urandom_range(40, 2));
    map_check.reset();

    // Offer on every input during reset, so the first ready cycle is used
    queue_ds_traffic(ds_frames / 2);
    env.source.active = 1;
    env.throttle = 1;
    env.sink.mode = cw_axis_sink::ModeAlways;
    env.cpu_vif.s_tvalid <= 1;
    env.release_and_wait(ready);
    env.cpu_vif.s_tvalid <= 0;
    if (!ready) return;
    env.configure();
    model_table();
    queue_us_traffic(us_frames / 2);
    wait_frames(run_frames);
  endtask
endclass

// Tail drop: one port ID gets a 20,000-byte threshold and a back-to-back
// run of 1,500-byte frames, faster than the line drains it, so later frames
// are refused and counted. DROPS must equal the frames that never arrive.
class cw_threshold_test extends cw_top_test;
  bit hold;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 4;
  endfunction

  virtual task body();
    bit slverr;
    bit [11:0] port = ds_ports[0];
    env.regs.write(CW_UNIT_DSQ, 20'h10000 + 4 * port, {1'b1, 11'd0, 20'd20000}, slverr);
    env.check(!slverr, "PORT_LIMIT write refused");
    env.scoreboard.ds_port_threshold[port] = 20000;
    if (hold) begin
      env.regs.write(CW_UNIT_DSQ, 20'h00000, 32'h1, slverr);
      env.check(!slverr, "queue manager HOLD write refused");
      env.scoreboard.idle_check = 0;
    end
    env.source.gap_percent = 0;
    for (int i = 0; i < 40; i++) begin
      cw_eth_frame frame = new;
      frame.id = ds_next_id++;
      frame.fill(1500, port);
      env.source.pending.push_back(frame);
    end
    while (env.source.pending.size() != 0) @(posedge env.ds_vif.clk);
    env.source.gap_percent = 20;
    queue_ds_traffic(20);
    wait_frames(1);
    if (hold) begin
      env.regs.write(CW_UNIT_DSQ, 20'h00000, 32'h0, slverr);
      env.check(!slverr, "queue manager HOLD release refused");
      wait_frames(2);
      env.scoreboard.idle_check = 1;
    end
    queue_us_traffic(us_frames);
    wait_frames(3);
  endtask

  virtual function void final_checks();
    int port = ds_ports[0];
    super.final_checks();
    env.check(env.scoreboard.ds_lost.exists(port) && env.scoreboard.ds_lost[port] > 0, $sformatf(
              "no frame of port %0d was refused", port));
  endfunction
endclass

// As threshold, with the scheduler held for a frame while the queues fill.
// The line must keep its words coming, with idle filler.
class cw_hold_test extends cw_threshold_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    hold = 1;
  endfunction
endclass

// Upstream at the input error rates the code is meant for: hard decisions
// at 1e-2 with the decoder told to ignore reliability, or soft values at
// 2.1e-2. Every codeword must still decode, since the model marks none lost.
class cw_noise_target extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_max_length = 9600;
  endfunction

  virtual function void setup();
    super.setup();
    if (name == "hard_noise") begin
      env.hard_receiver = 1;
      env.rx.set_channel(1e-2, 0);
    end else env.rx.set_channel(2.1e-2, 1);
  endfunction

  virtual function void final_checks();
    super.final_checks();
    env.check(env.rx.bit_errors > 0, "no channel errors injected");
    $display("channel: %0d bit errors injected", env.rx.bit_errors);
  endfunction
endclass

// Downstream target: every port ID active with random frame sizes, no idle
// filler while a queue holds a frame
class cw_ds_random_target extends cw_top_test;
  int ports_used[int];
  bit all_ports = 1;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames  = 6000;
    us_frames  = 0;
    run_frames = 32;
  endfunction

  // A realistic map beside the traffic: 128 ONUs at 25 Gb/s with four
  // allocations each in 1, 1, 2 and 4 bursts of 6 words, so 1,024 structures
  // in 512 bursts per map. Each ONU's region is 145 units (35 words with the
  // message slot), and 128 of them fit the 19,531 units between an ONU's
  // four bursts.
  int map_onus = 128;

  // The CPU offers 30 messages a frame, to each ONU in turn and broadcast,
  // more than the 16 a TC frame can hold, so the message partition stays full
  bit full_messages = 1;
  bit feeding;

  virtual function void setup();
    int bursts[4] = '{4, 2, 1, 1};
    if (full_messages) env.cpu.closed = 0;
    for (int o = 0; o < (map_onus > 0 ? map_onus : 1); o++) begin
      cw_onu_setup onu = new;
      onu.onu_id = map_onus > 0 ? o : 5;
      onu.rate = map_onus > 0 ? CW_RATE_25G : CW_RATE_10G;
      onu.guard_units = 16;
      // every port ID stays on its reset ONU, and the model watches them all
      if (o == 0) for (int port = 0; port < 4096; port++) onu.ds_ports.push_back(port);
      onu.map_ports = 0;
      if (map_onus > 0)
        for (int a = 0; a < 4; a++) begin
          cw_grant_setup grant = new;
          onu.allocs.push_back(4 * o + a);
          onu.us_ports.push_back(12'hC00 + 4 * o + a);
          grant.alloc = 4 * o + a;
          grant.onu_id = o;
          grant.size = 6;
          grant.bursts = bursts[a];
          env.grants.push_back(grant);
        end
      void'(add_quiet_onu(onu));
    end
    env.source.gap_percent = 0;
  endfunction

  // Configuration of a large map takes a while, so frames are measured from
  // the first one that starts after the source does
  int first_measured;

  virtual task configure_more();
    bit slverr;
    if (!full_messages) return;
    env.regs.write(CW_UNIT_MSG, 20'h008, 32'd15, slverr);
    env.check(!slverr, "message engine QUEUE_DEPTH write refused");
    feeding = 1;
    fork
      feed_messages();
    join_none
  endtask

  task feed_messages();
    int onu = 0;
    while (feeding) begin
      @(posedge env.ds_vif.clk);
      if (env.cpu.to_block.size() < 2) begin
        cw_cpu_msg message = new;
        message.kind = CW_CPU_SEND;
        message.onu = onu < map_onus ? onu : 8'hff;
        foreach (message.body[i]) message.body[i] = $urandom;
        message.body[CW_MSG_TYPE_BYTE] = 8'h10;
        env.cpu.send(message);
        onu = onu == map_onus ? 0 : onu + 1;
        repeat (1500) @(posedge env.ds_vif.clk);
      end
    end
  endtask

  // Port IDs come round in a shuffled order, so all 4,096 carry frames
  virtual task body();
    bit [11:0] order[4096];
    first_measured = env.scoreboard.ds_frame_payload.size() + 1;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    for (int i = 0; i < ds_frames; i++) begin
      cw_eth_frame frame = new;
      frame.id = ds_next_id++;
      frame.min_length = ds_min_length;
      frame.max_length = ds_max_length;
      if (!frame.randomize() with {port == order[i%4096];}) $fatal(1, "randomize failed");
      env.source.pending.push_back(frame);
    end
    for (int f = 0; f < run_frames; f++) begin
      wait_frames(1);
      foreach (env.scoreboard.ds_expected[port]) ports_used[port] = 1;
    end
    env.source.pending.delete();
    feeding = 0;
  endtask

  // Frames from the first full one to the last before the source stopped
  virtual function void final_checks();
    int full = 0;
    super.final_checks();
    env.check(env.scoreboard.ds_idle_violations == 0, "idle filler while a queue held a frame");
    if (all_ports)
      env.check(ports_used.num() == 4096, $sformatf("%0d port IDs carried frames", ports_used.num()
                ));
    foreach (env.scoreboard.ds_frame_payload[i]) begin
      real rate = real'(env.scoreboard.ds_frame_payload[i]) * 8.0 / 125000.0;
      int messages = i < map_check.msg_counts.size() ? map_check.msg_counts[i] : -1;
      $display(
          "downstream frame %0d: map of %0d structures, %0d messages, %0d Ethernet bytes, %0d idle bytes, %.2f Gb/s",
          i, env.scoreboard.ds_frame_map[i], messages, env.scoreboard.ds_frame_payload[i],
          env.scoreboard.ds_frame_idle[i], rate);
      if (i >= first_measured && i < first_measured + run_frames - 2) begin
        check_frame(i, rate);
        // the builder works a frame ahead of the line, so the first measured
        // frame's header may have been built before the first message came
        if (full_messages && i > first_measured)
          env.check(messages == 16, $sformatf("frame %0d carried %0d messages", i, messages));
        full++;
      end
    end
    env.check(full >= run_frames - 2, $sformatf("only %0d downstream frames measured", full));
    if (map_onus > 0)
      env.check(map_check.max_structures == 1024 && map_check.maps_matched > run_frames - 4,
                $sformatf("%0d maps matched the model, largest %0d structures",
                          map_check.maps_matched, map_check.max_structures));
  endfunction

  // While the source still offers frames, a frame carries no idle filler
  virtual function void check_frame(int index, real rate);
    env.check(env.scoreboard.ds_frame_idle[index] == 0, $sformatf(
              "frame %0d carried %0d idle bytes with frames queued",
              index,
              env.scoreboard.ds_frame_idle[index]
              ));
  endfunction
endclass

// Downstream target: 1,500-byte frames, Ethernet rate delivered per frame
class cw_ds_rate_target extends cw_ds_random_target;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_min_length = 1500;
    ds_max_length = 1500;
    ds_frames = 3900;
    run_frames = 8;
    all_ports = 0;
  endfunction

  virtual function void check_frame(int index, real rate);
    super.check_frame(index, rate);
    env.check(rate >= 40.0, $sformatf("frame %0d carried %.2f Gb/s of Ethernet", index, rate));
  endfunction
endclass

// Iteration cap on consecutive codewords across back-to-back bursts. Two ONUs
// get one allocation of 911 words each, so a burst holds 913 words: four full
// codewords and a minimum tail of one word (344 coded bytes). Their regions
// are packed next to each other, so ONU 9's burst follows ONU 5's at the
// guard spacing. In two frames the receiver model turns ONU 5's last two
// codewords and ONU 9's first two into random bits, four codewords in a row
// that can only run to the cap. Everything after them must still decode.
class cw_itercap_test extends cw_top_test;
  int corrupted_per_event = 4;
  int events = 2;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 8;
    us_max_length = 9600;
    ds_frames = 40;
  endfunction

  virtual function void setup();
    int ids[2] = '{5, 9};
    for (int i = 0; i < 2; i++) begin
      cw_onu_setup   onu = new;
      cw_grant_setup grant = new;
      onu.onu_id = ids[i];
      onu.rate = us_rate;
      onu.allocs = '{12'h040 + 16 * i};
      onu.us_ports = '{12'h300 + 16 * i};
      if (i == 0) begin
        onu.ds_ports = '{12'h010, 12'h011};
        ds_ports = onu.ds_ports;
      end
      void'(env.add_onu(onu));
      grant.alloc = onu.allocs[0];
      grant.onu_id = onu.onu_id;
      grant.size = 911;
      env.grants.push_back(grant);
    end
  endfunction

  virtual function void add_faults();
    for (int e = 0; e < events; e++) begin
      cw_rx_fault fault = new;
      fault.frame = 2 + 2 * e;
      fault.corrupt_codeword = 3;
      fault.corrupt_more = '{4};
      fault.corrupt_ber = 0.5;
      env.onus[0].faults.push_back(fault);
      fault = new;
      fault.frame = 2 + 2 * e;
      fault.corrupt_codeword = 0;
      fault.corrupt_more = '{1};
      fault.corrupt_ber = 0.5;
      env.onus[1].faults.push_back(fault);
    end
  endfunction

  virtual function void final_checks();
    super.final_checks();
    env.check(env.scoreboard.us_doomed_errored > 0,
              "no frame in a corrupted codeword came out with the errored flag");
    foreach (env.onus[i])
      env.check(env.onus[i].bursts_sent > 0 && env.onus[i].shortest_burst > 0, $sformatf(
                "%s sent %0d bursts", env.onus[i].name, env.onus[i].bursts_sent));
  endfunction

  // Exactly the corrupted codewords fail; any other failure is a good
  // codeword lost behind the cap
  task check_decoder();
    super.check_decoder();
    env.check(decoder_uncorrectable == corrupted_per_event * events, $sformatf(
              "decoder UNCORRECTABLE %0d, %0d codewords corrupted",
              decoder_uncorrectable,
              corrupted_per_event * events
              ));
  endtask
endclass

// Map model of the mapcap test. Beside the common checks it keeps the size
// of every map and whether its quiet sub-windows are exactly the gaps of the
// committed table, as they are under a quiet window over the whole frame.
class cw_mapcap_check extends cw_map_check;
  bit quiet_rate;
  longint unsigned frames[$];
  int unsigned sizes[$];
  int unsigned burst_counts[$];
  int unsigned window_counts[$];
  bit windows_fill_gaps[$];
  bit fixed_matched[$];

  // Gaps of a committed table: the free intervals between the regions of
  // all its bursts, in line-time order
  function void gaps_of(int index, ref int unsigned gap_first[$], ref int unsigned gap_end[$]);
    int unsigned first[$] = region_first[index];
    int unsigned stop[$] = region_end[index];
    int unsigned cursor = 0;
    int order[$];
    foreach (first[r]) begin
      int at = order.size();
      while (at > 0 && first[order[at-1]] > first[r]) at--;
      order.insert(at, r);
    end
    gap_first.delete();
    gap_end.delete();
    foreach (order[i]) begin
      if (first[order[i]] > cursor) begin
        gap_first.push_back(cursor);
        gap_end.push_back(first[order[i]]);
      end
      if (stop[order[i]] > cursor) cursor = stop[order[i]];
    end
    if (cursor < CW_US_UNITS_PER_FRAME) begin
      gap_first.push_back(cursor);
      gap_end.push_back(CW_US_UNITS_PER_FRAME);
    end
  endfunction

  virtual function void take(longint unsigned frame, cw_map_entry map[$]);
    int unsigned matched_before = maps_matched;
    int unsigned gap_first[$];
    int unsigned gap_end[$];
    int unsigned quiet_first[$];
    int unsigned quiet_size[$];
    bit fill = 1;
    super.take(frame, map);
    gaps_of(table_index, gap_first, gap_end);

    // sub-windows by start unit
    foreach (map[i])
    if (map[i].quiet) begin
      int at = quiet_first.size();
      while (at > 0 && quiet_first[at-1] > map[i].start) at--;
      quiet_first.insert(at, map[i].start);
      quiet_size.insert(at, map[i].size);
      if (map[i].rate != quiet_rate) fill = 0;
    end
    if (quiet_first.size() != gap_first.size()) fill = 0;
    else
      foreach (quiet_first[q])
      if (quiet_first[q] != gap_first[q] || quiet_size[q] != gap_end[q] - gap_first[q]) fill = 0;

    frames.push_back(frame);
    sizes.push_back(map.size());
    burst_counts.push_back(last_bursts.size());
    window_counts.push_back(quiet_first.size());
    windows_fill_gaps.push_back(fill);
    fixed_matched.push_back(maps_matched != matched_before);
  endfunction
endclass

// Design review S4: Teqd of three frames and every map as large as the
// commit check lets it be, with 8 bursts for each of the build's ONUs. Each
// ONU has ALLOC_COUNT / ONU_COUNT allocations of 11 words: one in all 8
// bursts, one in 2 and the rest in 1, which is 16 structures per ONU with
// the default 8. The size rule asks for S + G + 2 <= 2 x ALLOC_COUNT, so the
// two-burst allocations of the first ONUs drop to one burst until S is
// exactly 2 x ALLOC_COUNT - G - 2, with G counted from the table's own
// placement. That leaves every region as it was, so G does not move.
//
// A software quiet window over two whole frames, asked for again whenever
// the last request has been taken, puts a sub-window in every gap of every
// map, so each map holds S + G structures (254 in this build). The two
// structures the rule keeps free are for a ranging burst and a dynamic
// burst, and neither can be placed while the window covers all the free
// time of the frame. S + G is therefore the largest map this table reaches.
class cw_mapcap_test extends cw_top_test;
  localparam int QuietUnits = 156250;

  cw_mapcap_check mapcap_check;
  int structures;
  int gaps;
  int renewals;
  longint unsigned last_renewed_map;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 1;
    us_max_length = 200;
    ds_frames = 40;
    run_frames = 5;
    mapcap_check = new;
    map_check = mapcap_check;
  endfunction

  virtual function void setup();
    int per_onu = alloc_count / onu_count;
    int cut;
    int unsigned gap_first[$];
    int unsigned gap_end[$];
    cw_grant_setup two_burst[$];
    env.teqd = 3;
    mapcap_check.quiet_rate = us_rate;
    for (int o = 0; o < onu_count; o++) begin
      cw_onu_setup onu = new;
      onu.onu_id = o;
      onu.rate = us_rate;
      onu.guard_units = 16;
      for (int a = 0; a < per_onu; a++) begin
        onu.allocs.push_back(o * per_onu + a);
        onu.us_ports.push_back(12'h800 + o * per_onu + a);
      end
      if (o == 0) begin
        onu.ds_ports = '{12'h010, 12'h011};
        ds_ports = onu.ds_ports;
      end
      void'(add_quiet_onu(onu));
      for (int a = 0; a < per_onu; a++) begin
        cw_grant_setup grant = new;
        grant.alloc = onu.allocs[a];
        grant.onu_id = o;
        grant.size = 11;
        grant.bursts = a == 0 ? 8 : (a == 1 ? per_onu - 6 : 1);
        if (a == 1 && grant.bursts > 1) two_burst.push_back(grant);
        structures += grant.bursts;
        env.grants.push_back(grant);
      end
    end

    // gaps of the full table, then back to an empty model for the run
    model_table();
    mapcap_check.gaps_of(1, gap_first, gap_end);
    gaps = gap_first.size();
    map_check.reset();

    cut = structures + gaps + 2 - 2 * alloc_count;
    if (cut < 0 || cut > two_burst.size())
      $fatal(
          1,
          "mapcap: %0d structures and %0d gaps cannot be brought to the size rule",
          structures,
          gaps
      );
    for (int i = 0; i < cut; i++) two_burst[i].bursts--;
    structures -= cut;
    $display("mapcap: %0d fixed structures, %0d gaps, %0d two-burst allocations cut to one",
             structures, gaps, cut);
  endfunction

  // A refused table leaves every map empty, so name the rule that refused it
  virtual task configure_more();
    bit slverr;
    bit [31:0] status;
    int unsigned gap_first[$];
    int unsigned gap_end[$];
    env.regs.read(CW_UNIT_BWA, 20'h004, status, slverr);
    env.check(!slverr && !status[2], $sformatf(
              "mapcap table refused, allocator STATUS 0x%08h (bit 3 placement rule, bit 4 size rule) with S = %0d and G = %0d against 2 x ALLOC_COUNT = %0d",
              status,
              structures,
              gaps,
              2 * alloc_count
              ));
    mapcap_check.gaps_of(1, gap_first, gap_end);
    if (gap_first.size() != gaps)
      $fatal(1, "mapcap: the committed table has %0d gaps, not %0d", gap_first.size(), gaps);

    env.regs.write(CW_UNIT_BWA, 20'h02C, {7'd0, us_rate, 24'd0}, slverr);
    env.check(!slverr, "QUIET_START write refused");
    renew_quiet();
  endtask

  // A request written while a window is in progress waits for it to end, so
  // the windows follow each other with no map between them
  task renew_quiet();
    bit slverr;
    bit [31:0] value;
    env.regs.read(CW_UNIT_BWA, 20'h028, value, slverr);
    env.check(!slverr, "QUIET read refused");
    if (slverr || value[31]) return;
    env.regs.write(CW_UNIT_BWA, 20'h028, {1'b1, 13'd0, 18'(QuietUnits)}, slverr);
    env.check(!slverr, "QUIET write refused");
    renewals++;
  endtask

  virtual task body();
    queue_ds_traffic(ds_frames / 2);
    queue_bad_lengths();
    queue_ds_traffic(ds_frames / 2);
    queue_us_traffic(us_frames);
    repeat (4 * run_frames) begin
      repeat (CW_FRAME_CYCLES / 4) @(posedge env.ds_vif.clk);
      renew_quiet();
    end
    last_renewed_map = map_check.last_frame;
  endtask

  // Every map from the first quiet one to the last one built while the
  // requests were renewed must be at the size the rule allows. For case S4
  // at least Teqd + 2 maps in a row must be, so that the descriptor and
  // record FIFOs hold as many maximum maps as can be live at once.
  virtual function void final_checks();
    int full = 0;
    int in_row = 0;
    int first = -1;
    super.final_checks();
    foreach (mapcap_check.frames[i]) begin
      bit at_size;
      if (first < 0 && mapcap_check.window_counts[i] != 0) first = i;
      if (first < 0) continue;
      at_size = mapcap_check.sizes[i] == structures + gaps
          && mapcap_check.burst_counts[i] == 8 * onu_count
          && mapcap_check.windows_fill_gaps[i] && mapcap_check.fixed_matched[i];
      if (at_size && in_row == i - first) in_row++;
      if (mapcap_check.frames[i] > last_renewed_map) continue;
      env.check(at_size, $sformatf(
                "map %0d: %0d structures, %0d bursts, %0d quiet sub-windows%s%s; expected %0d, %0d and one in each of %0d gaps",
                mapcap_check.frames[i],
                mapcap_check.sizes[i],
                mapcap_check.burst_counts[i],
                mapcap_check.window_counts[i],
                mapcap_check.windows_fill_gaps[i] ? "" : " not filling the gaps",
                mapcap_check.fixed_matched[i] ? "" : ", fixed bursts not the model's",
                structures + gaps,
                8 * onu_count,
                gaps
                ));
      full++;
    end
    $display(
        "mapcap: %0d maps of %0d structures in a row under %0d quiet windows, %0d of them checked while the windows were renewed",
        in_row, structures + gaps, renewals, full);
    env.check(full >= run_frames - 2 && in_row >= env.teqd + 2, $sformatf(
              "%0d maps at %0d structures in a row and %0d while the windows were renewed, expected at least %0d and %0d",
              in_row,
              structures + gaps,
              full,
              env.teqd + 2,
              run_frames - 2
              ));
    env.check(
        map_check.max_structures == structures + gaps && map_check.max_bursts == 8 * onu_count,
        $sformatf(
        "largest map %0d structures and %0d bursts, expected %0d and %0d",
        map_check.max_structures,
        map_check.max_bursts,
        structures + gaps,
        8 * onu_count
        ));
    env.check(us_idle(), "upstream frames still queued in the ONUs");
  endfunction
endclass

// Design review S5: every allocation ID backlogged with maximum frames that
// span many bursts, so that open frames fill the reassembly buffer. Every
// frame is at risk, and per port ID the frames that never arrive must equal
// FRAMES_DROPPED, errored ones FRAMES_ERRORED and good ones FRAMES_GOOD.
class cw_backlog_test extends cw_top_test;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 1;
    us_max_length = 9600;
    ds_frames = 20;
    run_frames = 4;
    drain_frames = 4;
  endfunction

  virtual function void setup();
    int per_onu = alloc_count / onu_count;
    env.scoreboard.us_all_at_risk = 1;
    env.scoreboard.us_early_close = 1;
    for (int o = 0; o < onu_count; o++) begin
      cw_onu_setup onu = new;
      onu.onu_id = o;
      onu.rate = us_rate;
      onu.guard_units = 16;
      for (int a = 0; a < per_onu; a++) begin
        onu.allocs.push_back(o * per_onu + a);
        onu.us_ports.push_back(12'h800 + o * per_onu + a);
      end
      if (o == 0) begin
        onu.ds_ports = '{12'h010, 12'h011};
        ds_ports = onu.ds_ports;
      end
      void'(add_quiet_onu(onu));
      for (int a = 0; a < per_onu; a++) begin
        cw_grant_setup grant = new;
        grant.alloc = onu.allocs[a];
        grant.onu_id = o;
        grant.size = 96;
        env.grants.push_back(grant);
      end
    end
  endfunction

  // Open frames age out after two frames rather than eight, so the run
  // sees the buffer fill, drain by the sweep and fill again
  virtual task configure_more();
    bit slverr;
    env.regs.write(CW_UNIT_USD, 20'h000, 32'd2, slverr);
    env.check(!slverr, "deframer AGE_LIMIT write refused");
  endtask

  // Stop the ONUs' queues, so that the drain sees every frame closed
  virtual task body();
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(run_frames);
    foreach (env.onus[o])
      foreach (env.onus[o].allocs[a]) begin
        cw_alloc_queue queue = env.onus[o].allocs[a];
        while (queue.frames.size() > (queue.head_offset != 0)) void'(queue.frames.pop_back());
      end
  endtask

  virtual task check_more();
    check_port_counts(1);
  endtask
endclass

// Fixed, assured, non-assured and best-effort allocations side by side, on
// the highest ONU and allocation IDs the build has. Frames queued on every
// allocation must all be granted from the ONUs' reports and arrive. The map
// model checks the fixed part and the spacing, and the grant model every
// dynamic burst.
class cw_mixed_test extends cw_top_test;
  int onus[2];
  bit [11:0] allocs[2][4];
  cw_grant_setup fixed[$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 6;
    us_max_length = 3000;
    ds_frames = 60;
  endfunction

  virtual function void setup();
    onus = '{3, onu_count - 1};
    for (int o = 0; o < 2; o++) begin
      cw_onu_setup   onu = new;
      cw_grant_setup grant = new;
      onu.onu_id = onus[o];
      onu.rate = o == 0 ? CW_RATE_10G : CW_RATE_25G;
      for (int c = 0; c < 4; c++) begin
        allocs[o][c] = o == 0 ? 12'h010 + c : alloc_count - 4 + c;
        map_check.alloc_onu[allocs[o][c]] = onus[o];
        onu.allocs.push_back(allocs[o][c]);
        onu.us_ports.push_back(12'h400 + 16 * o + c);
      end
      if (o == 0) begin
        onu.ds_ports = '{12'h010, 12'h011, 12'h012};
        ds_ports = onu.ds_ports;
      end
      void'(env.add_onu(onu));
      grant.alloc = allocs[o][0];
      grant.onu_id = onus[o];
      grant.size = 100;
      grant.bursts = 2;
      fixed.push_back(grant);
    end
    foreach (env.onu_setups[i]) begin
      cw_onu_setup onu = env.onu_setups[i];
      int unit_bytes = onu.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
      map_check.add_onu(onu.onu_id, onu.rate,
                        onu.guard_units + (onu.preamble_bytes + 8 + unit_bytes - 1) / unit_bytes, 0);
    end
    map_check.commit(fixed);
  endfunction

  // The fixed and the other entries go in one commit, since the shadow bank
  // holds the old table after a swap. Class 1 assured 300 words per frame up
  // to 600, class 2 up to 400 with weight 4, class 3 up to 400 with weight 2.
  // QUANTUM is 100 words, demand never ages out, and idle allocations are
  // polled every second map.
  virtual task configure_more();
    bit slverr;
    int assured[4] = '{0, 300, 0, 0};
    int maximum[4] = '{0, 600, 400, 400};
    int weight[4] = '{0, 1, 4, 2};
    foreach (fixed[i]) begin
      env.regs.add_grant(fixed[i], env);
      env.grants.push_back(fixed[i]);
    end
    for (int o = 0; o < 2; o++)
      for (int c = 1; c < 4; c++) begin
        bit [19:0] base = 20'h10000 + 16 * allocs[o][c];
        env.regs.write(CW_UNIT_BWA, base + 8, {maximum[c][15:0], assured[c][15:0]}, slverr);
        env.check(!slverr, $sformatf("rate write for allocation %0d refused", allocs[o][c]));
        env.regs.write(CW_UNIT_BWA, base + 12, weight[c], slverr);
        env.check(!slverr, $sformatf("weight write for allocation %0d refused", allocs[o][c]));
        env.regs.write(CW_UNIT_BWA, base, {1'b1, 1'b0, c[1:0], 20'd0, onus[o][7:0]}, slverr);
        env.check(!slverr, $sformatf("allocation %0d write refused", allocs[o][c]));
      end
    env.regs.write(CW_UNIT_BWA, 20'h020, 32'd100, slverr);
    env.check(!slverr, "QUANTUM write refused");
    env.regs.write(CW_UNIT_BWA, 20'h024, {16'd0, 8'd2, 8'd0}, slverr);
    env.check(!slverr, "AGEING write refused");
    env.regs.commit(env);
  endtask

  virtual function void final_checks();
    super.final_checks();
    for (int o = 0; o < 2; o++)
      for (int c = 0; c < 4; c++)
        env.check(env.onus[o].allocs[allocs[o][c]].frames.size() == 0, $sformatf(
                  "ONU %0d allocation %0d (class %0d) still holds %0d frames",
                  onus[o],
                  allocs[o][c],
                  c,
                  env.onus[o].allocs[allocs[o][c]].frames.size()
                  ));
  endfunction
endclass

// Upstream target: 64 ONUs at 25 Gb/s with back-to-back bursts of three
// codewords, a hard-decision input BER of 1e-2, until 2,000 codewords have
// crossed the line. One fixed allocation of 615 words per ONU gives a region
// of 21 units of overhead and 1,199 units for 623 words (the message slot is
// reserved), so the 64 regions take 78,080 of the frame's 78,125 units. The
// bursts themselves have 617 words, 5,944 coded bytes and 1,189 units. No
// codeword may be lost to overflow or dropped.
class cw_us_target extends cw_top_test;
  int onu_total = 64;
  int codeword_goal = 2000;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 14;
    us_max_length = 9600;
    ds_frames = 20;
    drain_frames = 2;
  endfunction

  // +US_BER=x sets another input error rate, to see how the load scales
  virtual function void setup();
    real ber = 1e-2;
    string flips;
    void'($value$plusargs("US_BER=%f", ber));
    if ($value$plusargs("FLIPS=%s", flips)) env.rx.flip_file = $fopen(flips, "w");
    env.hard_receiver = 1;
    env.rx.set_channel(ber, 0);
    env.scoreboard.us_all_at_risk = 1;
    failures_by_reference = 1;
    for (int o = 0; o < onu_total; o++) begin
      cw_onu_setup   onu = new;
      cw_grant_setup grant = new;
      onu.onu_id = o;
      onu.rate = CW_RATE_25G;
      onu.guard_units = 16;
      onu.allocs = '{12'h100 + o};
      onu.us_ports = '{12'h900 + o};
      if (o == 0) begin
        onu.ds_ports = '{12'h010, 12'h011};
        ds_ports = onu.ds_ports;
      end
      void'(add_quiet_onu(onu));
      grant.alloc = onu.allocs[0];
      grant.onu_id = o;
      grant.size = 615;
      env.grants.push_back(grant);
    end
  endfunction

  function int codewords_placed();
    int count = 0;
    foreach (env.rx.burst_record[i]) count += env.rx.burst_record[i].cw_info.size();
    return count;
  endfunction

  // Decoder STATUS polled through the run: how often each count of input
  // slots and output entries in use was seen
  int input_seen[8];
  int output_seen[8];

  bit poll_stop;

  task poll_decoder();
    bit [31:0] value;
    bit slverr;
    while (!poll_stop) begin
      repeat (500) @(posedge env.ds_vif.clk);
      env.regs.read(CW_UNIT_DEC, 20'h004, value, slverr);
      if (slverr) continue;
      input_seen[value[10:8]]++;
      output_seen[value[14:12]]++;
    end
  endtask

  // Run until the ONUs have put the goal on the line, then stop their queues
  virtual task body();
    int frames = 0;
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    fork
      poll_decoder();
    join_none
    while (codewords_placed() < codeword_goal && frames < 30) begin
      wait_frames(1);
      frames++;
    end
    poll_stop = 1;
    $display("decoder: STATUS polls with 0 to 4 input slots in use %0d %0d %0d %0d %0d, output entries %0d %0d %0d %0d %0d",
             input_seen[0], input_seen[1], input_seen[2], input_seen[3], input_seen[4],
             output_seen[0], output_seen[1], output_seen[2], output_seen[3], output_seen[4]);
    foreach (env.onus[o])
      foreach (env.onus[o].allocs[a]) begin
        cw_alloc_queue queue = env.onus[o].allocs[a];
        while (queue.frames.size() > (queue.head_offset != 0)) void'(queue.frames.pop_back());
      end
  endtask

  virtual task check_more();
    int bursts = 0;
    int codewords = 0;
    longint unsigned first_arrival = 0, last_arrival = 0;
    foreach (env.rx.burst_record[i]) begin
      if (env.rx.burst_record[i].frame != env.rx.burst_record[0].frame + 2) continue;
      bursts++;
      codewords += env.rx.burst_record[i].cw_info.size();
    end
    env.check(bursts == onu_total && codewords == 3 * onu_total, $sformatf(
              "a full frame carries %0d bursts and %0d codewords", bursts, codewords));
    $display("upstream target: %0d ONUs at 25 Gb/s, %0d codewords per frame, %.1f cycles per codeword, %0d bit errors",
             onu_total, codewords, real'(CW_FRAME_CYCLES) / real'(codewords), env.rx.bit_errors);
    env.check(decoder_codewords >= codeword_goal, $sformatf(
              "only %0d codewords decoded", decoder_codewords));
    env.check(decoder_lost == 0 && decoder_forced == 0, $sformatf(
              "%0d codewords forced, %0d lost to overflow", decoder_forced, decoder_lost));
    env.check(env.rx.bit_errors > 0, "no channel errors injected");
    check_port_counts(0);
    if (env.rx.flip_file != 0) $fclose(env.rx.flip_file);
  endtask
endclass

// The receiver's words stop halfway through the third codeword of one burst
// and do not come back before the next window. The aligner must close the
// window after WINDOW_TIMEOUT cycles (64 from reset), count it in TIMED_OUT
// and not in CUT_SHORT, and end the burst on the codeword stream, with a
// rest token for the codewords that never started (counted in CLOSED_CW),
// so that the deframer loses only that burst's rest and counts it against
// the allocation. Every later burst and frame must come through.
class cw_timeout_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_max_length = 4000;
  endfunction

  virtual function void add_faults();
    cw_rx_fault fault = new;
    fault.frame = 3;
    fault.burst_index = 0;
    fault.stop_codeword = 2;
    env.onus[0].faults.push_back(fault);
  endfunction

  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    env.regs.read(CW_UNIT_USA, 20'h028, value, slverr);
    env.check(!slverr && value == 64, $sformatf("aligner WINDOW_TIMEOUT reads %0d, reset value 64",
                                                value));
    env.regs.read(CW_UNIT_USA, 20'h02C, value, slverr);
    env.check(!slverr && value == env.rx.windows_stopped && value == 1, $sformatf(
              "aligner TIMED_OUT %0d, %0d windows stopped", value, env.rx.windows_stopped));
    env.regs.read(CW_UNIT_USA, 20'h024, value, slverr);
    env.check(!slverr && value == 0, $sformatf("aligner CUT_SHORT %0d, expected 0", value));
    env.regs.read(CW_UNIT_USA, 20'h030, value, slverr);
    env.check(!slverr && value == env.rx.closed_codewords, $sformatf(
              "aligner CLOSED_CW %0d%s, expected %0d", value, slverr ? " with PSLVERR" : "",
              env.rx.closed_codewords));
    env.regs.read(CW_UNIT_USD, 20'h20000 + 8 * 12'h040, value, slverr);
    env.check(!slverr && value[15:0] != 0, $sformatf(
              "deframer LOSS of allocation 64 is %0d after a cut burst", value[15:0]));
    env.regs.read(CW_UNIT_USD, 20'h20004 + 8 * 12'h040, value, slverr);
    env.check(!slverr && value != 0, $sformatf(
              "deframer SKIPPED_BYTES of allocation 64 is %0d after a cut burst", value));
    $display("upstream: %0d window stopped, TIMED_OUT read back", env.rx.windows_stopped);
  endtask
endclass

// Lane losses the deframer must show, from the model's codeword states:
// per allocation ID the loss count and skipped bytes, per port ID the frame
// counters, and no missing-burst effect beyond the bursts really missing
class cw_loss_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  task read_stat(bit [19:0] offset, output longint unsigned value, output bit slverr);
    bit [31:0] low, high;
    bit error_low, error_high;
    env.regs.read(CW_UNIT_STAT, offset, low, error_low);
    env.regs.read(CW_UNIT_STAT, offset + 4, high, error_high);
    value  = {high, low};
    slverr = error_low || error_high;
  endtask

  // Every allocation that meets a lost or uncorrectable codeword counts
  // once, at the allocation's end. Skipped bytes run from the first lost lane
  // to the allocation's end; garbage headers in an uncorrectable codeword can
  // only add to them. Bursts go on arriving while the counters are read, and
  // a burst is counted only after the decoder, the walk and the count of its
  // skipped records have passed it. So a burst must have counted once it
  // ended 8,000 cycles before the read, may have counted once it began to
  // arrive, and cannot have counted before that.
  task check_allocations();
    bit known[int];
    longint unsigned arrival[int][$];
    longint unsigned settled[int][$];
    longint skipped_low[int][$];
    longint skipped_high[int][$];
    int in_flight = 0;
    longint unsigned first_read = env.cycle;
    bit [31:0] loss, skipped;
    bit loss_error, skipped_error;
    foreach (env.grants[i]) known[env.grants[i].alloc] = 1;
    foreach (env.rx.burst_record[i]) begin
      cw_line_burst burst = env.rx.burst_record[i];
      longint unsigned arrived = env.rx.burst_arrival[i];
      longint unsigned done = arrived + burst.bits / 16 + 8000;
      if (!burst.any_loss()) continue;
      if (done >= first_read) in_flight++;
      foreach (burst.report_allocs[g]) begin
        int alloc = burst.report_allocs[g];
        int payload = burst.alloc_start[g] + 8;
        int lost = burst.first_at(burst.alloc_start[g], burst.alloc_end[g], burst.CwLost);
        int bad = burst.first_at(burst.alloc_start[g], burst.alloc_end[g], burst.CwShort);
        if (bad < 0) continue;
        known[alloc] = 1;
        arrival[alloc].push_back(arrived);
        settled[alloc].push_back(done);
        skipped_low[alloc].push_back(
            lost >= 0 ? burst.alloc_end[g] - (lost > payload ? lost : payload) : 0);
        skipped_high[alloc].push_back(burst.alloc_end[g] - (bad > payload ? bad : payload));
      end
    end
    if (in_flight != 0)
      $display("upstream: %0d bursts with lost lanes not yet settled at cycle %0d", in_flight,
               first_read);
    foreach (known[alloc]) begin
      longint unsigned read_start = env.cycle;
      int loss_min = 0, loss_max = 0;
      longint skipped_min = 0, skipped_max = 0;
      env.regs.read(CW_UNIT_USD, 20'h20000 + 8 * alloc, loss, loss_error);
      env.regs.read(CW_UNIT_USD, 20'h20004 + 8 * alloc, skipped, skipped_error);
      if (arrival.exists(alloc))
        foreach (arrival[alloc][k]) begin
          if (settled[alloc][k] < read_start) begin
            loss_min++;
            skipped_min += skipped_low[alloc][k];
          end
          if (arrival[alloc][k] < env.cycle) begin
            loss_max++;
            skipped_max += skipped_high[alloc][k];
          end
        end
      env.check(!loss_error && loss[15:0] >= loss_min && loss[15:0] <= loss_max, $sformatf(
                "deframer LOSS of allocation %0d is %0d, the model has %0d to %0d", alloc,
                loss[15:0], loss_min, loss_max));
      env.check(!skipped_error && skipped >= skipped_min && skipped <= skipped_max, $sformatf(
                "deframer SKIPPED_BYTES of allocation %0d is %0d, the model has %0d to %0d",
                alloc, skipped, skipped_min, skipped_max));
    end
  endtask

  // How a fragment header fares: 0 parsed, 1 maybe garbage, 2 never parsed
  function int header_fate(cw_line_burst burst, cw_fragment_place place);
    int g = place.alloc_index;
    int lost = burst.first_at(burst.alloc_start[g], burst.alloc_end[g], burst.CwLost);
    int bad = burst.first_at(burst.alloc_start[g], burst.alloc_end[g], burst.CwShort);
    if (lost >= 0 && lost < place.first_byte + 8) return 2;
    if (bad >= 0 && bad < place.first_byte + 8) return 1;
    return 0;
  endfunction

  // Discards the deframer must count on one port ID, walking its fragments
  // in line order. A later fragment joins whatever frame is open, and only
  // with nothing open is it discarded. A last fragment that lost lanes
  // closes its frame at the cut. A frame that closes with no payload counts
  // as a discard too. A header in an uncorrectable codeword may or may not
  // be parsed, so the walk is run for every choice: bit n of garbage says
  // whether the n-th such header is lost. A frame left open with no payload
  // at the end may still be closed by the sweep, which empty_open reports.
  function int discards(cw_line_burst bursts[$], cw_fragment_place places[$], bit first[$],
                        bit last[$], longint unsigned garbage, output bit empty_open);
    bit open = 0;
    bit payload = 0;
    int count = 0;
    int uncertain = 0;
    foreach (places[i]) begin
      cw_line_burst burst = bursts[i];
      cw_fragment_place place = places[i];
      int g = place.alloc_index;
      int fate = burst.cw_state.size() ? header_fate(burst, place) : 0;
      int lost = burst.cw_state.size()
          ? burst.first_at(burst.alloc_start[g], burst.alloc_end[g], burst.CwLost) : -1;
      bit cut = lost >= 0 && lost < place.end_byte;
      bit got = !cut || lost > place.first_byte + 8;
      if (fate == 1) begin
        bit header_lost = garbage[uncertain];
        uncertain++;
        if (header_lost) continue;
      end
      if (fate == 2) continue;
      if (first[i]) begin
        if (open && !payload) count++;
        payload = got;
      end else if (!open) begin
        count++;
        continue;
      end else payload |= got;
      open = !last[i];
      if (last[i] && cut && !payload) count++;
    end
    empty_open = open && !payload;
    return count;
  endfunction

  function int uncertain_headers(cw_line_burst bursts[$], cw_fragment_place places[$]);
    int count = 0;
    foreach (places[i])
      if (bursts[i].cw_state.size() && header_fate(bursts[i], places[i]) == 1) count++;
    return count;
  endfunction

  // Per port ID: good and errored frames as the scoreboard saw them, none
  // dropped, every frame good that no loss touched, and the discards of the
  // walk above
  task check_ports();
    int doomed[int];
    cw_line_burst port_bursts[int][$];
    cw_fragment_place port_places[int][$];
    bit port_first[int][$];
    bit port_last[int][$];
    int fragments[int];
    int seen[int];
    bit [31:0] value[4];
    bit slverr;
    foreach (env.rx.burst_record[i])
      foreach (env.rx.burst_record[i].places[p])
        fragments[env.rx.burst_record[i].places[p].frame.id]++;
    foreach (env.rx.burst_record[i]) begin
      cw_line_burst burst = env.rx.burst_record[i];
      foreach (burst.places[p]) begin
        cw_fragment_place place = burst.places[p];
        int id = place.frame.id;
        int port = place.frame.port;
        seen[id]++;
        if (seen[id] == fragments[id] && place.frame.doomed) doomed[port]++;
        port_bursts[port].push_back(burst);
        port_places[port].push_back(place);
        port_first[port].push_back(seen[id] == 1);
        port_last[port].push_back(seen[id] == fragments[id]);
      end
    end
    foreach (env.scoreboard.us_port_sent[port]) begin
      int sent = env.scoreboard.us_port_sent[port];
      int good = env.scoreboard.us_port_good.exists(port) ? env.scoreboard.us_port_good[port] : 0;
      int errored = env.scoreboard.us_port_errored.exists(
          port
      ) ? env.scoreboard.us_port_errored[port] : 0;
      int low = 0, high = 0;
      if (port_places.exists(port)) begin
        int headers = uncertain_headers(port_bursts[port], port_places[port]);
        env.check(headers <= 12, $sformatf(
                  "port %0d has %0d headers in uncorrectable codewords, too many to walk", port,
                  headers));
        low = -1;
        for (longint unsigned garbage = 0; garbage < (64'd1 << headers); garbage++) begin
          bit empty_open;
          int count = discards(port_bursts[port], port_places[port], port_first[port],
                               port_last[port], garbage, empty_open);
          if (low < 0 || count < low) low = count;
          if (count + empty_open > high) high = count + empty_open;
        end
      end
      for (int i = 0; i < 4; i++) begin
        env.regs.read(CW_UNIT_USD, 20'h10000 + 16 * port + 4 * i, value[i], slverr);
        env.check(!slverr, $sformatf("port %0d counter %0d refused", port, i));
      end
      env.check(good == sent - (doomed.exists(port) ? doomed[port] : 0), $sformatf(
                "port %0d: %0d of %0d frames good, %0d doomed by lost or uncorrectable lanes", port,
                good, sent, doomed.exists(port) ? doomed[port] : 0));
      env.check(value[0] == good && value[1] == errored && value[2] == 0, $sformatf(
                "port %0d: %0d sent, %0d good, %0d errored; FRAMES_GOOD %0d, FRAMES_ERRORED %0d, FRAMES_DROPPED %0d",
                port, sent, good, errored, value[0], value[1], value[2]));
      env.check(value[3] >= low && value[3] <= high, $sformatf(
                "port %0d FRAGS_DISCARDED %0d, the model has %0d to %0d", port, value[3], low, high
                ));
      $display(
          "upstream: port %0d sent %0d, good %0d, errored %0d, %0d fragments discarded (model %0d to %0d)",
          port, sent, good, errored, value[3], low, high);
    end
  endtask

  // Only a burst that was never found is missing: no rest token and no
  // dropped codeword may count as one, nor may a codeword lack its record
  task check_missing(bit overflow_expected);
    bit [31:0] value;
    bit slverr;
    longint unsigned count;
    foreach (env.onus[o]) begin
      int missing = 0;
      foreach (env.rx.burst_record[i])
        if (env.rx.burst_record[i].onu == env.onus[o].onu_id && env.rx.burst_missing[i])
          missing++;
      read_stat(20'h80000 + 64 * env.onus[o].onu_id + 8, count, slverr);
      env.check(!slverr && count == missing, $sformatf(
                "statistics MISSING of ONU %0d is %0d, %0d bursts never found",
                env.onus[o].onu_id, count, missing));
    end
    begin
      int responses = 0;
      foreach (env.rx.burst_record[i]) responses += env.rx.burst_record[i].discovery;
      env.regs.read(CW_UNIT_USD, 20'h01C, value, slverr);
      env.check(!slverr && value == responses, $sformatf(
                "deframer CW_UNMATCHED %0d, %0d discovery responses", value, responses));
    end
    env.regs.read(CW_UNIT_GLOBAL, 20'h020, value, slverr);
    env.check(!slverr && value[1:0] == 0, $sformatf(
              "global ALARM 0x%02h: loss of signal or of burst", value));
    env.check(value[5] == overflow_expected, $sformatf(
              "global ALARM 0x%02h: decoder overflow bit should be %0d", value, overflow_expected
              ));
  endtask
endclass

// Windows closed early at each point the aligner tells apart, in burst 0 of
// ONU 5 (five codewords) in consecutive frames: inside codeword 1, at the
// leading edge of codeword 3, inside the last codeword, before the delimiter,
// inside codeword 2 with the next window started at once so that its rx_start
// cuts this one, right after the delimiter, and in the last word slot of
// codeword 1. The codewords that never started reach the deframer as rest
// tokens and are counted in CLOSED_CW.
class cw_closes_test extends cw_loss_test;
  int stops[7][3] = '{
      '{1, 30, 0},
      '{3, 0, 0},
      '{4, 20, 0},
      '{-1, 0, 0},
      '{2, 50, 1},
      '{0, 0, 0},
      '{1, 107, 0}
  };

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 30;
    us_max_length = 3000;
    run_frames = 10;
  endfunction

  virtual function void setup();
    super.setup();
    env.grants[0].size = 700;
    env.grants[1].size = 300;
  endfunction

  virtual function void add_faults();
    foreach (stops[i]) begin
      cw_rx_fault fault = new;
      fault.frame = 2 + i;
      fault.burst_index = 0;
      fault.stop_codeword = stops[i][0];
      fault.stop_words = stops[i][1];
      fault.stop_before_delimiter = stops[i][0] < 0;
      fault.cut_by_next = stops[i][2];
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    int unsigned cut, timed_out;
    env.rx.classify_close(env.rx.cycle, 1);
    $display(
        "upstream: %0d windows stopped, %0d cut and %0d timed out by the model (%0d either), %0d codewords closed, %0d short",
        env.rx.windows_stopped, env.rx.closes_cut, env.rx.closes_timed_out, env.rx.closes_either,
        env.rx.closed_codewords, env.rx.closed_shorts);
    env.check(env.rx.windows_stopped == 7 && env.rx.closes_cut == 1
                && env.rx.closes_timed_out == 6,
              "the receiver model did not close the seven windows as planned");
    env.regs.read(CW_UNIT_USA, 20'h024, cut, slverr);
    env.check(!slverr && cut >= env.rx.closes_cut
                && cut <= env.rx.closes_cut + env.rx.closes_either, $sformatf(
              "aligner CUT_SHORT %0d, expected %0d", cut, env.rx.closes_cut));
    env.regs.read(CW_UNIT_USA, 20'h02C, timed_out, slverr);
    env.check(!slverr && timed_out >= env.rx.closes_timed_out && cut + timed_out
                == env.rx.closes_cut + env.rx.closes_timed_out + env.rx.closes_either, $sformatf(
              "aligner TIMED_OUT %0d, expected %0d", timed_out, env.rx.closes_timed_out));
    env.regs.read(CW_UNIT_USA, 20'h030, value, slverr);
    env.check(!slverr && value == env.rx.closed_codewords, $sformatf(
              "aligner CLOSED_CW %0d%s, expected %0d", value, slverr ? " with PSLVERR" : "",
              env.rx.closed_codewords));
    check_allocations();
    check_ports();
    check_missing(0);
  endtask
endclass

// Decoded stream stall: dec_out_ready between decoder and deframer is held
// low by the testbench. The deframer never stalls this long at the line
// rates, so the force stands for a stall the block cannot make by itself.
bit dec_out_stall;

always @(dec_out_stall)
  if (dec_out_stall) force u_olt.dec_out_ready = 1'b0;
  else release u_olt.dec_out_ready;

// One arrival on the codeword stream, with the line burst it belongs to
class cw_arrival;
  bit [CW_TAG_W-1:0] tag;
  longint unsigned cycle;
  int count;
  cw_line_burst burst;
  int codeword;

  function bit [15:0] seq();
    return tag[CW_TAG_SEQ_LO+:16];
  endfunction

  function bit empty();
    return tag[CW_TAG_EMPTY];
  endfunction

  // Codewords of its burst that the arrival stands for
  function int span();
    if (!empty()) return 1;
    return count == 0 ? burst.cw_info.size() : count;
  endfunction
endclass

// Decoder output against the aligner's arrivals, by the rules of the decoded
// stream: items leave in arrival order, a rest token as one word per
// codeword, and a dropped item stands for the run from its oldest sequence
// number up to the counted codewords of its own burst. The run's codewords
// are lost to the deframer, which the line bursts record.
class cw_dec_stream_check;
  cw_env env;
  cw_arrival arrivals[$];
  cw_line_burst seq_burst[int];
  int next_codeword[int];
  bit matched[int];
  int rest_left;
  int unsigned errors;
  int unsigned codewords_out;
  int unsigned dropped_arrivals;
  int unsigned dropped_items;
  int unsigned merged_items;
  int unsigned longest_run;
  int unsigned rest_dropped;
  int unsigned codewords_lost;
  int unsigned failed_out;

  function new(cw_env test_env);
    env = test_env;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("decoded stream: %s", text);
  endfunction

  // The earliest line burst of the ONU not yet matched to a sequence number
  function cw_line_burst burst_for(int onu);
    int best = -1;
    foreach (env.rx.burst_record[i]) begin
      cw_line_burst burst = env.rx.burst_record[i];
      if (burst.onu != onu || burst.discovery || matched.exists(i)) continue;
      if (best < 0 || burst.abs_first_bit < env.rx.burst_record[best].abs_first_bit) best = i;
    end
    if (best < 0) return null;
    matched[best] = 1;
    return env.rx.burst_record[best];
  endfunction

  function void take_arrival(bit [CW_TAG_W-1:0] tag, int count);
    cw_arrival arrival = new;
    int seq = tag[CW_TAG_SEQ_LO+:16];
    arrival.tag = tag;
    arrival.count = count;
    arrival.cycle = env.cycle;
    if (tag[CW_TAG_STATUS_LO+:2] == CW_STATUS_DISCOVERY) return;
    if (!seq_burst.exists(seq)) begin
      cw_line_burst burst = burst_for(tag[CW_TAG_ONU_LO+:8]);
      if (burst == null) begin
        error($sformatf("arrival of ONU %0d with no burst on the line", tag[CW_TAG_ONU_LO+:8]));
        return;
      end
      seq_burst[seq] = burst;
      next_codeword[seq] = 0;
      if (burst.cw_state.size() == 0) foreach (burst.cw_info[c]) burst.cw_state.push_back(0);
    end
    arrival.burst = seq_burst[seq];
    arrival.codeword = next_codeword[seq];
    next_codeword[seq] += arrival.span();
    if (!arrival.empty()) begin
      int c = arrival.codeword;
      int n = arrival.burst.cw_info.size();
      if (c >= n || tag[CW_TAG_INFO_LEN_LO+:11] != arrival.burst.cw_info[c]
          || tag[CW_TAG_FIRST] != (c == 0) || tag[CW_TAG_LAST] != (c == n - 1))
        error($sformatf("arrival seq %0d codeword %0d of %0d: tag 0x%014h does not fit the line burst",
                        seq, c, n, tag));
    end
    arrivals.push_back(arrival);
  endfunction

  function void take_item(bit [CW_TAG_W-1:0] tag, bit [CW_RES_W-1:0] result);
    cw_arrival head;
    if (tag[CW_TAG_STATUS_LO+:2] == CW_STATUS_DISCOVERY && !result[CW_RES_DROPPED]) return;
    if (arrivals.size() == 0) begin
      error($sformatf("item with tag 0x%014h and no arrival", tag));
      return;
    end
    head = arrivals[0];
    if (result[CW_RES_DROPPED]) begin
      take_dropped(tag, result);
      return;
    end
    if (head.empty() && head.count != 0) begin
      bit [CW_TAG_W-1:0] expected = head.tag;
      if (rest_left == 0) rest_left = head.count;
      if (rest_left > 1) begin
        expected[CW_TAG_INFO_LEN_LO+:11] = CW_INFO_BYTES;
        expected[CW_TAG_LAST] = 0;
      end
      if (tag != expected || result != 0)
        error($sformatf("rest token item 0x%014h result 0x%06h, expected 0x%014h", tag, result,
                        expected));
      rest_left--;
      if (rest_left == 0) void'(arrivals.pop_front());
      return;
    end
    if (tag != head.tag)
      error($sformatf("item tag 0x%014h, the next arrival has 0x%014h", tag, head.tag));
    if (head.empty() && result != 0)
      error($sformatf("burst token 0x%014h with result 0x%06h", tag, result));
    if (!head.empty()) begin
      bit cut_short = head.burst.cw_state[head.codeword] == head.burst.CwShort;
      codewords_out++;
      if (cut_short && result[CW_RES_OK])
        error($sformatf("codeword 0x%014h cut short by a close left with ok set", tag));
      if (!result[CW_RES_OK]) begin
        failed_out++;
        if (!result[CW_RES_FORCED] && !cut_short)
          error($sformatf("codeword 0x%014h failed without a forced stop on a clean line", tag));
        head.burst.cw_state[head.codeword] = head.burst.CwShort;
        head.burst.mark_states();
      end
    end
    void'(arrivals.pop_front());
  endfunction

  function void take_dropped(bit [CW_TAG_W-1:0] tag, bit [CW_RES_W-1:0] result);
    int oldest = tag[CW_TAG_OFFSET_LO+:16];
    int newest = tag[CW_TAG_SEQ_LO+:16];
    int counted = result[CW_RES_CORR_LO+:CW_RES_CORR_W];
    int seen = 0;
    int run = 0;
    cw_line_burst touched[$];
    dropped_items++;
    if (rest_left != 0) error("dropped item inside a rest token's words");
    if (arrivals[0].seq() != oldest)
      error($sformatf("dropped item names oldest seq %0d, the next arrival has %0d", oldest,
                      arrivals[0].seq()));
    while (arrivals.size() != 0) begin
      cw_arrival arrival = arrivals.pop_front();
      int lost = arrival.span();
      run++;
      if (arrival.empty() && arrival.count != 0) rest_dropped++;
      for (int c = arrival.codeword; c < arrival.codeword + lost; c++)
      if (c < arrival.burst.cw_state.size()) begin
        arrival.burst.cw_state[c] = arrival.burst.CwLost;
        codewords_lost++;
      end
      touched.push_back(arrival.burst);
      if (arrival.seq() == newest)
        seen += arrival.empty() && arrival.count != 0 ? arrival.count : 1;
      if (arrival.seq() == newest && seen >= counted) begin
        bit [CW_TAG_W-1:0] expected = arrival.tag;
        expected[CW_TAG_OFFSET_LO+:16] = oldest;
        if (seen != counted || tag != expected)
          error($sformatf("dropped item 0x%014h counting %0d ends a run at 0x%014h with %0d counted",
                          tag, counted, arrival.tag, seen));
        break;
      end
    end
    if (seen < counted)
      error($sformatf("dropped item 0x%014h counting %0d: only %0d arrivals of seq %0d", tag,
                      counted, seen, newest));
    dropped_arrivals += run;
    if (run > 1) merged_items++;
    if (run > longest_run) longest_run = run;
    foreach (touched[i]) touched[i].mark_states();
  endfunction

  task run();
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.reset_if.rst_n !== 1'b1) continue;
      if (tb_top.u_olt.usa_cw_valid === 1'b1 && tb_top.u_olt.usa_cw_sop === 1'b1)
        take_arrival(tb_top.u_olt.usa_cw_tag, tb_top.u_olt.usa_cw_count);
      if (tb_top.u_olt.dec_out_valid === 1'b1 && tb_top.u_olt.dec_out_ready === 1'b1
          && tb_top.u_olt.dec_out_sop === 1'b1)
        take_item(tb_top.u_olt.dec_out_tag, tb_top.u_olt.dec_out_result);
    end
  endtask
endclass

// Decoder order queue overflow: 16 ONUs with four-codeword bursts, and the
// decoded stream stalled for 60,000 cycles from the third frame, long
// enough that the input slots and the 32-entry order queue fill and later
// arrivals merge into placeholders. Four windows, one a frame, time out
// inside codeword 1 around the stall, so rest tokens can join a run. Every frame with bytes in
// a dropped codeword must leave errored or not at all, everything else
// exactly, and the deframer must stay in step with the records.
class cw_overflow_test extends cw_loss_test;
  cw_dec_stream_check stream;
  int stall_cycles = 60000;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 40;
    us_max_length = 3000;
    ds_frames = 20;
    run_frames = 9;
    stream = new(test_env);
  endfunction

  virtual function void setup();
    int count = onu_count < 16 ? onu_count : 16;
    for (int o = 0; o < count; o++) begin
      cw_onu_setup   onu = new;
      cw_grant_setup grant = new;
      onu.onu_id = o;
      onu.rate = us_rate;
      onu.guard_units = 16;
      onu.allocs = '{12'h040 + o};
      onu.us_ports = '{12'h900 + o};
      if (o == 0) begin
        onu.ds_ports = '{12'h010, 12'h011};
        ds_ports = onu.ds_ports;
      end
      void'(add_quiet_onu(onu));
      grant.alloc = onu.allocs[0];
      grant.onu_id = o;
      grant.size = 900;
      env.grants.push_back(grant);
    end
  endfunction

  virtual function void add_faults();
    for (int i = 0; i < 4; i++) begin
      cw_rx_fault fault = new;
      fault.frame = 2 + i;
      fault.burst_index = 0;
      fault.stop_codeword = 1;
      fault.stop_words = 40;
      env.onus[2+i].faults.push_back(fault);
    end
  endfunction

  virtual task body();
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    fork
      stream.run();
    join_none
    wait_frames(3);
    tb_top.dec_out_stall = 1;
    repeat (stall_cycles) @(posedge env.ds_vif.clk);
    tb_top.dec_out_stall = 0;
    $display("decoder: output stalled for %0d cycles", stall_cycles);
    wait_frames(run_frames - 3 - stall_cycles / CW_FRAME_CYCLES);
  endtask

  // Idle bursts still flow while the registers are read, so the stream's
  // counts are taken on both sides of the reads
  virtual task check_decoder();
    bit [31:0] value[9];
    bit slverr[9];
    int unsigned codewords_before = stream.codewords_out;
    for (int i = 0; i < 9; i++) env.regs.read(CW_UNIT_DEC, 20'h010 + 4 * i, value[i], slverr[i]);
    foreach (slverr[i]) env.check(!slverr[i], $sformatf("decoder register 0x%03h refused", 16 + 4 * i));
    $display(
        "decoder: %0d codewords, %0d uncorrectable, %0d forced, %0d lost, %0d dropped; the stream showed %0d codewords, %0d failed, %0d dropped items (%0d merged, longest run %0d) for %0d arrivals (%0d rest tokens) and %0d codewords",
        value[0], value[2], value[3], value[4], value[5], stream.codewords_out, stream.failed_out,
        stream.dropped_items, stream.merged_items, stream.longest_run, stream.dropped_arrivals,
        stream.rest_dropped, stream.codewords_lost);
    env.check(stream.errors == 0, $sformatf("%0d decoded stream errors", stream.errors));
    env.check(stream.arrivals.size() == 0 || stream.arrivals[0].cycle + 20000 > env.cycle,
              $sformatf("%0d arrivals still in the decoder, the oldest from cycle %0d",
                        stream.arrivals.size(),
                        stream.arrivals.size() ? stream.arrivals[0].cycle : 0));
    env.check(stream.merged_items > 0, "the order queue never overflowed: no arrivals merged");
    env.check(value[0] >= codewords_before && value[0] <= stream.codewords_out
                && value[2] == stream.failed_out, $sformatf(
              "decoder CODEWORDS %0d and UNCORRECTABLE %0d, %0d and %0d on its output", value[0],
              value[2], stream.codewords_out, stream.failed_out));
    env.check(value[5] == stream.dropped_arrivals, $sformatf(
              "decoder DROPPED %0d, %0d arrivals dropped", value[5], stream.dropped_arrivals));
  endtask

  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    env.regs.read(CW_UNIT_USA, 20'h030, value, slverr);
    env.check(!slverr && value == env.rx.closed_codewords, $sformatf(
              "aligner CLOSED_CW %0d%s, expected %0d", value, slverr ? " with PSLVERR" : "",
              env.rx.closed_codewords));
    check_allocations();
    check_ports();
    check_missing(1);
  endtask
endclass

// Rest tokens against ranging: one ONU is activated through discovery and
// ranging, and then six of its windows in a row close early after its burst
// was found (right after the delimiter, at codeword edges and inside
// codewords). Ranging must count none of the rest tokens as a missing
// burst: the ONU's entry, read just after each close, stays in operation
// with a missing count of 0, and neither loss of burst nor LOSS_OF_BURST is
// raised.
class cw_closes_ranged_test extends cw_loss_test;
  localparam bit [19:0] RngControl = 20'h000;
  localparam bit [19:0] RngQuietPeriod = 20'h004;
  localparam bit [19:0] RngQuietUnits = 20'h008;
  localparam bit [19:0] RngOnuSelect = 20'h028;
  localparam bit [19:0] RngOnuStatus = 20'h02C;
  localparam bit [19:0] RngRanged = 20'h08C;
  localparam bit [19:0] RngLossOfBurst = 20'h0A0;
  localparam int QuietUnits = 30000;
  localparam int ActivationFrames = 40;
  int stops[6][2] = '{'{0, 0}, '{1, 0}, '{0, 40}, '{1, 60}, '{2, 0}, '{0, 0}};
  cw_grant_setup id_grants[$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 40;
    us_max_length = 2000;
    if (tb_top.watchdog_cycles < 80 * CW_FRAME_CYCLES) tb_top.watchdog_cycles = 80 * CW_FRAME_CYCLES;
  endfunction

  virtual function void setup();
    cw_onu_setup setup = new;
    cw_onu onu;
    env.scoreboard.idle_watcher = -1;
    env.cpu.closed = 0;
    setup.onu_id = 200;
    setup.rate = CW_RATE_10G;
    setup.map_ports = 0;
    onu = env.add_onu(setup);
    onu.activation = 1;
    onu.onu_id = cw_onu::Unassigned;
    onu.serial = 64'h4357_4f4e_0000_0001;
    onu.rtt_bits = 2000;
    onu.distance_cycles = onu.rtt_bits / 55;
    onu.max_delay_bits = QuietUnits * 16 - onu.rtt_bits - 4000;
    onu.id_alloc_base = 12'h060;
    onu.id_us_port_base = 12'h200;
    onu.id_ds_port_base = 12'h400;
  endfunction

  // Every ONU ID gets a 10 Gb/s profile and a 500-word allocation (three
  // codewords a burst), so the ONU has its grant whichever ID it is given
  task provision();
    bit slverr;
    for (int id = 0; id < 16; id++) begin
      cw_grant_setup grant = new;
      env.regs.write(CW_UNIT_BWA, 20'h30000 + 4 * id, {1'b1, 6'd0, CW_RATE_10G, 8'd0, 4'd0, 12'd44},
                     slverr);
      env.check(!slverr, "ONU profile write refused");
      grant.alloc = 12'h060 + id;
      grant.onu_id = id;
      grant.size = 500;
      env.regs.add_grant(grant, env);
      id_grants.push_back(grant);
    end
    env.regs.commit(env);
  endtask

  // Ranging is enabled before the grants are committed, so that no ONU ID
  // is granted before it is in operation
  task enable_ranging();
    bit slverr;
    env.regs.write(CW_UNIT_BWA, 20'h02C, 40000, slverr);
    env.check(!slverr, "allocator QUIET_START write refused");
    env.regs.write(CW_UNIT_RNG, RngQuietUnits, QuietUnits, slverr);
    env.check(!slverr, "QUIET_UNITS write refused");
    env.regs.write(CW_UNIT_RNG, RngQuietPeriod, 8, slverr);
    env.check(!slverr, "QUIET_PERIOD write refused");
    env.regs.write(CW_UNIT_RNG, RngControl, 32'h3, slverr);
    env.check(!slverr, "ranging CONTROL write refused");
  endtask

  task activate(output bit ranged);
    bit [31:0] value;
    bit slverr;
    ranged = 0;
    for (int f = 0; f < ActivationFrames && !ranged; f++) begin
      wait_frames(1);
      env.regs.read(CW_UNIT_RNG, RngRanged, value, slverr);
      ranged = !slverr && value == 1 && env.onus[0].onu_id != cw_onu::Unassigned;
    end
    env.check(ranged, "the ONU never entered operation");
    env.regs.write(CW_UNIT_RNG, RngControl, 32'h1, slverr);
    env.check(!slverr, "ranging CONTROL write refused");
  endtask

  virtual task body();
    bit ranged;
    cw_onu onu = env.onus[0];
    enable_ranging();
    provision();
    activate(ranged);
    if (!ranged) return;
    wait_frames(2);
    queue_us_traffic(us_frames);
    foreach (stops[i]) begin
      cw_rx_fault fault = new;
      fault.frame = onu.parser.frame_counter + 3 + i - onu.first_frame;
      fault.burst_index = 0;
      fault.stop_codeword = stops[i][0];
      fault.stop_words = stops[i][1];
      onu.faults.push_back(fault);
    end

    // The ONU's entry just after each close, before its next burst
    for (int i = 0; i < $size(stops); i++) begin
      int waited = 0;
      while (env.rx.windows_stopped <= i && waited < 3 * CW_FRAME_CYCLES) begin
        @(posedge env.ds_vif.clk);
        waited++;
      end
      repeat (3000) @(posedge env.ds_vif.clk);
      check_entry($sformatf("after close %0d", i));
    end
    wait_frames(4);
  endtask

  task check_entry(string when);
    bit [31:0] value;
    bit slverr;
    env.regs.write(CW_UNIT_RNG, RngOnuSelect, env.onus[0].onu_id, slverr);
    repeat (1000) @(posedge env.ds_vif.clk);
    env.regs.read(CW_UNIT_RNG, RngOnuStatus, value, slverr);
    env.check(!slverr && value[31] && value[2:0] == 3 && value[4] == 0 && value[11:8] == 0,
              $sformatf("%s: ONU ID %0d ONU_STATUS 0x%08h, expected operation, no alarm, no misses",
                        when, env.onus[0].onu_id, value));
  endtask

  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    cw_onu onu = env.onus[0];
    env.rx.classify_close(env.rx.cycle, 1);
    $display("upstream: %0d windows stopped, %0d timed out, %0d codewords closed",
             env.rx.windows_stopped, env.rx.closes_timed_out, env.rx.closed_codewords);
    env.check(env.rx.windows_stopped == 6 && env.rx.closes_timed_out == 6,
              "the receiver model did not close the six windows as planned");
    env.regs.read(CW_UNIT_USA, 20'h02C, value, slverr);
    env.check(!slverr && value == env.rx.closes_timed_out, $sformatf(
              "aligner TIMED_OUT %0d, expected %0d", value, env.rx.closes_timed_out));
    env.regs.read(CW_UNIT_USA, 20'h030, value, slverr);
    env.check(!slverr && value == env.rx.closed_codewords, $sformatf(
              "aligner CLOSED_CW %0d, expected %0d", value, env.rx.closed_codewords));
    check_entry("at the end");
    env.regs.read(CW_UNIT_RNG, RngLossOfBurst, value, slverr);
    env.check(!slverr && value == 0, $sformatf("ranging LOSS_OF_BURST %0d", value));
    env.check(onu.deactivations == 0, $sformatf("%0d deactivate messages", onu.deactivations));
    env.grants = id_grants;
    check_allocations();
    check_ports();
    check_missing(0);
  endtask

  virtual function void final_checks();
    env.check(env.scoreboard.us_delivered > 0, "no upstream frame delivered");
  endfunction

  // Grants exist only once ranging has put the ONU in operation, so the map
  // and static register checks of the other tests do not apply
  virtual task run();
    bit ready;
    setup();
    add_faults();
    env.start_agents();
    env.reset_and_wait(ready);
    if (!ready) begin
      env.final_report(env.cycle);
      $fatal(1, "%s failed: the block never became ready", name);
    end
    env.configure();
    body();
    drain();
    env.close_scoreboard(env.cycle - (drain_frames - 1) * CW_FRAME_CYCLES);
    final_checks();
    check_more();
    env.final_report(env.cycle);
    if (env.failed != 0) $fatal(1, "%s failed", name);
    $finish;
  endtask
endclass
