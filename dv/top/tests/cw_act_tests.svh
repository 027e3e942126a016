// Activation tests: serial number look-up, delay events, kept pool slots,
// Teqd 0 and 25 Gb/s ONUs

class cw_act_test extends cw_ctl_activation_test;
  localparam bit [19:0] RngRangeTimeout = 20'h018;
  localparam bit [19:0] RngRangeRetries = 20'h01C;
  localparam bit [19:0] RngThreshold1 = 20'h00C;
  localparam bit [19:0] RngQuietRate = 20'h044;
  localparam bit [19:0] RngDropped = 20'h084;
  localparam bit [19:0] RngRangeRetry = 20'h090;
  localparam bit [19:0] RngRangeFailed = 20'h094;
  localparam bit [19:0] RngKnown = 20'h0AC;
  localparam bit [19:0] MsgTimeout = 20'h000;
  localparam bit [19:0] MsgQueueDepth = 20'h008;
  localparam bit [19:0] GlobalControl = 20'h008;
  localparam int Threshold1Reset = 8;

  bit rates[$];
  int quiet_rate_mode;
  int profiled[int];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    rates.delete();
    case (test_name)
      "act_rate25": begin
        rates = '{1, 1};
        quiet_rate_mode = 1;
      end
      "act_mixed": begin
        rates = '{0, 1, 0, 1};
        quiet_rate_mode = 2;
      end
      "act_refused", "act_pool": rates = '{0, 0};
      default: rates = '{0};
    endcase
    onu_count = rates.size();
    still = 1;
    // a missed or refused assign costs one more quiet window, as a collision
    collide = (test_name == "act_reassign" || test_name == "act_refused");
    stretch_watchdog(activation_bound() + 140);
  endfunction

  // ONUs at their own distances and rates, with serial numbers
  virtual function void setup();
    env.scoreboard.idle_watcher = -1;
    env.cpu.closed = 0;
    for (int i = 0; i < onu_count; i++) begin
      cw_onu_setup onu_setup = new;
      cw_onu onu;
      int bits = rates[i] ? 40 : 16;
      onu_setup.onu_id = 200 + i;
      onu_setup.rate = rates[i];
      onu_setup.map_ports = 0;
      onu = env.add_onu(onu_setup);
      onu.activation = 1;
      onu.onu_id = cw_onu::Unassigned;
      onu.serial = {32'h4357_4143, i[31:0]};
      onu.rtt_bits = (2000 + 3700 * i) * bits / 16;
      onu.distance_cycles = onu.rtt_bits / (bits == 40 ? 137 : 55);
      onu.max_delay_bits = quiet_units * bits - onu.rtt_bits - 4000;
      onu.id_alloc_base = 12'h060;
      onu.id_us_port_base = 12'h200;
      onu.id_ds_port_base = 12'h400;
    end
  endfunction

  task enable_with_rate();
    bit slverr;
    if (quiet_rate_mode != 0) begin
      env.regs.write(CW_UNIT_RNG, RngQuietRate, quiet_rate_mode, slverr);
      env.check(!slverr, "QUIET_RATE write refused");
    end
    enable_ranging(ranging_started);
  endtask

  // An ONU that has its ID gets the profile of its own rate. The shadow bank
  // holds the table from before the last commit, so every grant is written
  // again with the profiles.
  task profile_assigned();
    bit slverr;
    bit any = 0;
    foreach (env.onus[i]) begin
      int id = env.onus[i].onu_id;
      if (id == cw_onu::Unassigned || profiled.exists(id)) continue;
      profiled[id] = env.onus[i].rate;
      any = 1;
    end
    if (!any) return;
    for (int id = 0; id < 16; id++) begin
      cw_grant_setup grant = new;
      bit rate = profiled.exists(id) ? profiled[id] : CW_RATE_10G;
      env.regs.write(CW_UNIT_BWA, 20'h30000 + 4 * id, {1'b1, 6'd0, rate, 8'd0, 4'd0, 12'd44},
                     slverr);
      env.check(!slverr, "ONU profile write refused");
      grant.alloc = 12'h060 + id;
      grant.onu_id = id;
      grant.size = 60;
      env.regs.add_grant(grant, env);
    end
    env.regs.commit(env);
  endtask

  // state and delay of an ONU, the delay from its rate and round trip
  task check_rate_state(cw_onu onu);
    bit [31:0] status, eqd;
    bit slverr;
    longint expected = longint'(env.teqd) * CW_US_UNITS_PER_FRAME * onu.bits_per_unit()
        - onu.round_trip(line_frame());
    env.regs.write(CW_UNIT_RNG, RngOnuSelect, onu.onu_id, slverr);
    wait_cycles(1000);
    env.regs.read(CW_UNIT_RNG, RngOnuStatus, status, slverr);
    env.check(!slverr && status[31] && status[2:0] == 3 && status[5] == onu.rate, $sformatf(
              "%s (ONU ID %0d): ONU_STATUS 0x%08h, operation at rate %0d expected", onu.name,
              onu.onu_id, status, onu.rate));
    env.regs.read(CW_UNIT_RNG, RngOnuEqd, eqd, slverr);
    env.check(!slverr && longint'(eqd) - expected <= 24 && expected - longint'(eqd) <= 24,
              $sformatf("%s: ONU_EQD %0d, round trip %0d gives %0d", onu.name, eqd,
                        onu.round_trip(line_frame()), expected));
  endtask

  // Waits for every ONU in operation, giving each its profile on the way
  task activate_rates();
    int bound = activation_bound();
    bit [31:0] ranged;
    bit slverr;
    int waited;
    for (waited = 0; waited < bound; waited++) begin
      profile_assigned();
      env.regs.read(CW_UNIT_RNG, RngRanged, ranged, slverr);
      if (ranged >= onu_count && all_assigned()) break;
      wait_frames(1);
    end
    $display("activation: RANGED %0d after %0d frames with the profiles of their rates", ranged,
             waited);
    activate();
  endtask

  function int count_events(bit [7:0] kind, bit ranging);
    count_events = 0;
    foreach (env.cpu.from_block[i])
    if (env.cpu.from_block[i].kind == kind && env.cpu.from_block[i].status[0] == ranging)
      count_events++;
  endfunction

  task traffic_and_checks();
    foreach (env.onus[i]) if (env.onus[i].onu_id != cw_onu::Unassigned) check_rate_state(env.onus[i]);
    if (onu_ids.size() != 0) begin
      ds_frames = 8 * onu_ids.size();
      queue_ds_traffic(ds_frames);
      queue_us_traffic(us_frames);
      wait_frames(5);
    end
  endtask

  // ---------------------------------------------------------------- tests

  // 25 Gb/s ONUs alone, and 10 and 25 Gb/s ONUs on one PON with windows of
  // alternating rates
  task body_rates();
    enable_with_rate();
    provision();
    activate_rates();
    env.check(all_assigned(), $sformatf("%0d of %0d ONUs got an ONU ID", onu_ids.size(), onu_count));
    foreach (env.onus[i])
    env.check(env.onus[i].responses_sent >= 1 && env.onus[i].ranging_bursts >= 1, $sformatf(
              "%s at %0d Gb/s: %0d responses, %0d ranging bursts", env.onus[i].name,
              env.onus[i].rate ? 25 : 10, env.onus[i].responses_sent, env.onus[i].ranging_bursts));
    traffic_and_checks();
  endtask

  // The ONU misses its assign message and answers the next window: it is
  // sent the same ID again, and no second ID is given
  task body_reassign();
    cw_onu onu = env.onus[0];
    onu.drop_assigns = 1;
    enable_ranging(ranging_started);
    provision();
    activate();
    env.check(onu.responses_sent >= 2, $sformatf("%s answered %0d windows, a missed assign needs two",
                                                 onu.name, onu.responses_sent));
    env.check(onu.assign_ids.size() >= 2 && onu.assign_ids[0] == onu.assign_ids[$], $sformatf(
              "%s was sent assign messages for IDs %p", onu.name, onu.assign_ids));
    check_register(CW_UNIT_RNG, RngResponses, 1, "RESPONSES, responses given a new ID");
    check_register(CW_UNIT_RNG, RngRangeFailed, 0, "RANGE_FAILED");
    begin
      bit [31:0] known;
      bit slverr;
      env.regs.read(CW_UNIT_RNG, RngKnown, known, slverr);
      env.check(!slverr && known >= 1, $sformatf("KNOWN %0d after a missed assign", known));
    end
    traffic_and_checks();
  endtask

  // The ranging burst is 100 bits late, so the delay is corrected, and the
  // correction is lost. The ranging burst that follows still comes under the
  // old delay, and must not correct the new one again.
  task body_lost_delay();
    cw_onu onu = env.onus[0];
    bit slverr;
    longint expected;
    env.regs.write(CW_UNIT_RNG, RngRangeRetries, 6, slverr);
    enable_ranging(ranging_started);
    provision();
    while (onu.onu_id == cw_onu::Unassigned) wait_cycles(200);
    onu.step_frame = onu.parser.frame_counter + 1;
    onu.step_bits  = 100;
    while (onu.eqd_messages == 0) wait_cycles(200);
    onu.drop_messages = 1;
    activate();
    env.check(onu.messages_dropped == 1, $sformatf("%s dropped %0d messages", onu.name,
                                                   onu.messages_dropped));
    // every delay after the first is the right one, from the round trip
    expected = longint'(env.teqd) * CW_US_UNITS_PER_FRAME * 16 - onu.round_trip(line_frame());
    foreach (onu.eqd_bits[i])
    if (i > 0)
      env.check(onu.eqd_bits[i] - expected <= 24 && expected - onu.eqd_bits[i] <= 24, $sformatf(
                "%s: delay %0d is %0d bits off the round trip's %0d", onu.name, onu.eqd_bits[i],
                onu.eqd_bits[i] - expected, expected));
    env.check(onu.eqd_bits.size() >= 2, $sformatf("%s took %0d delays", onu.name, onu.eqd_bits.size()));
    traffic_and_checks();
  endtask

  // The CPU keeps the broadcast queue full, so the second of two assign
  // messages in one frame is refused. The ONU answers again and is given
  // the same ID, never a second one.
  task body_refused();
    bit slverr;
    int id_first[$];
    env.regs.write(CW_UNIT_MSG, MsgQueueDepth, 15, slverr);
    env.check(!slverr, "QUEUE_DEPTH write refused");
    foreach (env.onus[i]) env.onus[i].forced_delay = 1000 + 6000 * i;
    enable_ranging(ranging_started);
    provision();
    // A broadcast queue kept full also keeps the sweep on it, so the flood
    // stops at the first refusal, before any delay message is due.
    for (int cycles = 0; cycles < 20 * CW_FRAME_CYCLES; cycles += 50) begin
      if (count_events(CW_CPU_REFUSED, 1) != 0) break;
      if (env.cpu.to_block.size() < 4) begin
        cw_cpu_msg message = new;
        message.kind = CW_CPU_SEND;
        message.onu  = 8'hff;
        foreach (message.body[b]) message.body[b] = 0;
        message.body[1] = 8'h10;
        env.cpu.send(message);
      end
      wait_cycles(50);
    end
    env.cpu.to_block.delete();
    activate();
    env.check(count_events(CW_CPU_REFUSED, 1) >= 1, "no ranging message refused");
    check_register(CW_UNIT_RNG, RngResponses, onu_count, "RESPONSES, responses given a new ID");
    check_register(CW_UNIT_RNG, RngRangeFailed, 0, "RANGE_FAILED");
    traffic_and_checks();
  endtask

  // The CPU fills the message pool with messages for ONU IDs that nobody
  // holds. Its transfers are refused at the kept slots, and activation goes
  // on without a ranging message refused.
  task body_pool();
    bit slverr;
    bit [31:0] free;
    bit filling = 1;
    env.regs.write(CW_UNIT_MSG, MsgQueueDepth, 15, slverr);
    enable_ranging(ranging_started);
    provision();
    fork
      begin : fill
        int id = 32;
        // 17 queues of 15 outgrow the 240 slots the CPU may take
        while (filling) begin
          if (env.cpu.to_block.size() < 4) begin
            cw_cpu_msg message = new;
            message.kind = CW_CPU_SEND;
            message.onu  = id;
            foreach (message.body[b]) message.body[b] = 0;
            message.body[1] = 8'h10;
            env.cpu.send(message);
            id = (id == 48) ? 32 : id + 1;
          end
          wait_cycles(30);
        end
      end
    join_none
    activate();
    env.regs.read(CW_UNIT_MSG, 20'h02C, free, slverr);
    filling = 0;
    env.cpu.to_block.delete();
    $display("activation: %0d CPU messages refused, %0d free slots at the end",
             count_events(CW_CPU_REFUSED, 0), free);
    env.check(count_events(CW_CPU_REFUSED, 0) > 0, "the CPU never reached the kept slots");
    env.check(count_events(CW_CPU_REFUSED, 1) == 0, $sformatf(
              "%0d ranging messages refused", count_events(CW_CPU_REFUSED, 1)));
    traffic_and_checks();
  endtask

  // Teqd 3: ENABLE is refused at Teqd 0, DRIFT_HOLD resets to 8, and a
  // 40-bit step is corrected without an overshoot
  task body_teqd();
    bit slverr;
    bit [31:0] value;
    cw_onu onu;
    env.regs.write(CW_UNIT_GLOBAL, GlobalControl, 32'd0, slverr);
    write_expect(CW_UNIT_RNG, RngControl, 32'h3, 1, "CONTROL ENABLE at Teqd 0");
    check_register(CW_UNIT_RNG, RngControl, 0, "CONTROL after ENABLE at Teqd 0");
    env.regs.write(CW_UNIT_GLOBAL, GlobalControl, {env.hard_receiver, 6'd0, env.teqd[1:0]}, slverr);
    check_register(CW_UNIT_RNG, RngDriftHold, 8, "DRIFT_HOLD after reset");
    enable_ranging(ranging_started);
    provision();
    activate();
    if (onu_ids.size() == 0) return;
    onu = env.onus[0];
    env.regs.write(CW_UNIT_RNG, RngControl, 32'h1, slverr);
    queue_us_traffic(us_frames);
    onu.step_frame = onu.parser.frame_counter;
    onu.step_bits  = 40;
    begin
      int previous = 40;
      bit overshoot = 0;
      // At Teqd 3 each correction waits for its acknowledgment and the hold,
      // about 10 frames, so four corrections of 9 bits take up to 50 frames.
      for (int f = 0; f < 60; f++) begin
        int residual;
        wait_frames(1);
        residual = onu.arrival_offset(onu.parser.frame_counter + 2);
        if (residual > previous || residual < -Threshold1Reset) overshoot = 1;
        previous = residual;
      end
      env.check(!overshoot, $sformatf("%s: a correction overshot, %0d bits off", onu.name,
                                      previous));
      env.check(previous <= 16, $sformatf("%s still lands %0d bits off 60 frames after a step",
                                          onu.name, previous));
    end
    env.regs.read(CW_UNIT_RNG, RngCorrections, value, slverr);
    env.check(!slverr && value >= 1, $sformatf("CORRECTIONS %0d after a 40-bit step", value));
  endtask

  virtual task body();
    case (name)
      "act_rate25", "act_mixed": body_rates();
      "act_reassign": body_reassign();
      "act_lost_delay": body_lost_delay();
      "act_refused": body_refused();
      "act_pool": body_pool();
      "act_teqd": body_teqd();
      default: env.check(0, $sformatf("no body for %s", name));
    endcase
    $display("activation: %s done, %0d discovery responses at the CPU", name, count_discovery());
  endtask

  virtual function void final_checks();
    super.final_checks();
    if (name == "act_teqd")
      env.check(env.rx.errors == 0, "bursts overlapped or windows were wrong during the drift");
  endfunction
endclass

function automatic cw_top_test cw_act_create(string test_name, cw_env test_env);
  cw_act_test test;
  case (test_name)
    "act_rate25", "act_mixed", "act_reassign", "act_lost_delay", "act_refused", "act_pool",
        "act_teqd": begin
      if (test_name == "act_teqd") test_env.teqd = 3;
      test = new(test_env, test_name);
      return test;
    end
    default: return null;
  endcase
endfunction
