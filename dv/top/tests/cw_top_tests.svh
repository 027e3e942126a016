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
typedef class cw_noise_target;
typedef class cw_ds_random_target;
typedef class cw_ds_rate_target;

class cw_top_test;
  cw_env env;
  string name;
  int ds_frames = 120;
  int us_frames = 10;
  int ds_min_length = 64;
  int ds_max_length = 9600;
  int us_max_length = 2000;
  int run_frames = 6;
  int drain_frames = 3;
  bit [11:0] ds_ports[$];
  int ds_next_id;

  function new(cw_env test_env, string test_name);
    env  = test_env;
    name = test_name;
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
    onu.rate = CW_RATE_10G;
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

  task run();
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
    if (env.failed != 0) begin
      env.final_report(env.cycle);
      $fatal(1, "%s failed: the block could not be configured", name);
    end
    body();
    drain();
    env.close_scoreboard(env.cycle - (drain_frames - 1) * CW_FRAME_CYCLES);
    final_checks();
    env.check_registers();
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
    onu.rate   = CW_RATE_10G;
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

  virtual function void setup();
    cw_onu_setup onu = new;
    onu.onu_id = 5;
    onu.rate   = CW_RATE_10G;
    // every port ID stays on its reset ONU, and the model watches them all
    for (int port = 0; port < 4096; port++) onu.ds_ports.push_back(port);
    onu.map_ports = 0;
    void'(env.add_onu(onu));
    env.source.gap_percent = 0;
  endfunction

  // Port IDs come round in a shuffled order, so all 4,096 carry frames
  virtual task body();
    bit [11:0] order[4096];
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
      $display(
          "downstream frame %0d: map of %0d structures, %0d Ethernet bytes, %0d idle bytes, %.2f Gb/s",
          i, env.scoreboard.ds_frame_map[i], env.scoreboard.ds_frame_payload[i],
          env.scoreboard.ds_frame_idle[i], rate);
      if (i >= 1 && i < run_frames - 1) begin
        check_frame(i, rate);
        full++;
      end
    end
    env.check(full >= run_frames - 2, $sformatf("only %0d downstream frames measured", full));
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
