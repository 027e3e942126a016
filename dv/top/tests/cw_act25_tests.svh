// Activation with 25 Gb/s ONUs, alone and beside 10 Gb/s ONUs

typedef class cw_act25_test;

function automatic cw_top_test cw_act25_create(string name, cw_env env);
  case (name)
    "ctl_act25", "ctl_act_mixed": begin
      cw_act25_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

// ctl_act25 finds and ranges four 25 Gb/s ONUs in 25 Gb/s windows
// (QUIET_RATE 1). ctl_act_mixed puts two ONUs of each rate on the line at
// once and alternates the window rate (QUIET_RATE 2), so every window is
// open to ONUs of both rates and only those of its own rate may be found.
// Profiles follow the rate of the ONU that took each ONU ID.
class cw_act25_test extends cw_ctl_activation_test;
  localparam bit [19:0] RngQuietRate = 20'h044;
  bit mixed_rates;
  int found_10g;
  int found_25g;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    onu_count = 4;
    mixed_rates = test_name == "ctl_act_mixed";
    tb_top.watchdog_cycles = longint'(rate_bound() + 60) * CW_FRAME_CYCLES;
  endfunction

  // The bound of the 10 Gb/s runs. With alternating rates an ONU may wait
  // one more quiet period for a window of its own rate.
  function int rate_bound();
    int per_onu = RangeDelayReset + env.teqd + 3;
    return 6 + env.teqd + 1 + onu_count * 2 * per_onu + (mixed_rates ? 2 : 1) * QuietPeriod;
  endfunction

  // As the 10 Gb/s runs wait, against the bound above
  task activate_all();
    int bound = rate_bound();
    int waited = 0;
    bit [31:0] ranged = 0;
    bit slverr;
    if (!ranging_started) return;
    forever begin
      env.regs.read(CW_UNIT_RNG, RngRanged, ranged, slverr);
      foreach (env.onus[i]) if (env.onus[i].onu_id != cw_onu::Unassigned) adopt(env.onus[i]);
      if (ranged >= onu_count && all_assigned() || waited >= bound) break;
      wait_frames(1);
      waited++;
    end
    $display("activation: %0d of %0d ONUs assigned, RANGED %0d after %0d frames (bound %0d)",
             onu_ids.size(), onu_count, ranged, waited, bound);
    env.check(!slverr && ranged >= onu_count, $sformatf(
              "RANGED %0d of %0d ONUs after %0d frames, the bound from RANGE_DELAY, Teqd and QUIET_PERIOD",
              ranged, onu_count, waited));
    foreach (env.onus[i])
    env.check(env.onus[i].windows != 0 && env.onus[i].windows_unannounced == 0, $sformatf(
              "%s: %0d of %0d quiet windows without a ranging parameters message ahead of them",
              env.onus[i].name, env.onus[i].windows_unannounced, env.onus[i].windows));
  endtask

  static function int bits_per_unit(bit rate);
    return rate ? 8 * CW_US_BYTES_PER_UNIT_25G : 8 * CW_US_BYTES_PER_UNIT_10G;
  endfunction

  // Round trips of 2,000 to 13,100 bits at 10 Gb/s, the same distances in
  // 25 Gb/s bits
  virtual function void setup();
    env.scoreboard.idle_watcher = -1;
    env.cpu.closed = 0;
    for (int i = 0; i < onu_count; i++) begin
      cw_onu_setup setup = new;
      cw_onu onu;
      bit rate = mixed_rates ? i % 2 : CW_RATE_25G;
      int bits = bits_per_unit(rate);
      setup.onu_id = 200 + i;
      setup.rate = rate;
      setup.map_ports = 0;
      onu = env.add_onu(setup);
      onu.activation = 1;
      onu.onu_id = cw_onu::Unassigned;
      onu.serial = {32'h4357_3235, i[31:0]};
      onu.rtt_bits = longint'(2000 + 3700 * i) * bits / 16;
      onu.distance_cycles = int'(real'(onu.rtt_bits) * 0.288 / bits);
      onu.drift_bits_per_frame = real'($urandom_range(10, 0)) / 10.0 - 0.5;
      onu.max_delay_bits = quiet_units * bits - int'(onu.rtt_bits) - 4000;
      onu.id_alloc_base = 12'h060;
      onu.id_us_port_base = 12'h200;
      onu.id_ds_port_base = 12'h400;
    end
  endfunction

  // Profile and fixed flow of an ONU ID, at the rate of the ONU that holds it
  task provision_id(int id, bit rate);
    bit slverr;
    cw_grant_setup grant = new;
    int unit_bytes = rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
    int overhead = 32 + (16 + 8 + unit_bytes - 1) / unit_bytes;
    env.regs.write(CW_UNIT_DSQ, 20'h20000 + 4 * (12'h400 + id), id, slverr);
    env.check(!slverr, "PORT_MAP write refused");
    env.regs.write(CW_UNIT_BWA, 20'h30000 + 4 * id, {1'b1, 6'd0, rate, 8'd0, 4'd0, overhead[11:0]},
                   slverr);
    env.check(!slverr, "ONU profile write refused");
    grant.alloc = 12'h060 + id;
    grant.onu_id = id;
    grant.size = 60;
    env.regs.add_grant(grant, env);
  endtask

  task check_ranged(cw_onu onu);
    bit [31:0] status, eqd;
    bit slverr;
    longint expected_eqd = longint'(env.teqd) * CW_US_UNITS_PER_FRAME * bits_per_unit(onu.rate)
        - onu.round_trip(line_frame());
    env.regs.write(CW_UNIT_RNG, RngOnuSelect, onu.onu_id, slverr);
    wait_cycles(1000);
    env.regs.read(CW_UNIT_RNG, RngOnuStatus, status, slverr);
    env.check(!slverr && status[31] && status[2:0] == 3 && status[5] == onu.rate, $sformatf(
              "%s (ONU ID %0d, %0d Gb/s): ONU_STATUS 0x%08h, operation and its rate expected",
              onu.name, onu.onu_id, onu.rate ? 25 : 10, status));
    env.regs.read(CW_UNIT_RNG, RngOnuEqd, eqd, slverr);
    env.check(!slverr && longint'(eqd) - expected_eqd <= 24 && expected_eqd - longint'(eqd) <= 24,
              $sformatf(
              "%s: ONU_EQD %0d, round trip %0d gives %0d", onu.name, eqd,
              onu.round_trip(line_frame()), expected_eqd));
    env.check(onu.eqd_messages > 0 && onu.ranging_bursts > 0, $sformatf(
              "%s: %0d delay messages, %0d ranging bursts", onu.name, onu.eqd_messages,
              onu.ranging_bursts));
  endtask

  // Every response that ranging took came from a window of the ONU's rate
  function void count_rates();
    foreach (env.cpu.from_block[i]) begin
      cw_cpu_msg event_message = env.cpu.from_block[i];
      bit [63:0] serial = '0;
      if (event_message.kind != CW_CPU_DISCOVERY) continue;
      for (int b = 0; b < 8; b++) serial = {serial[55:0], event_message.body[b]};
      foreach (env.onus[o])
      if (env.onus[o].serial == serial) begin
        env.check(event_message.body[12] == env.onus[o].rate, $sformatf(
                  "%s: discovery event gives rate %0d", env.onus[o].name, event_message.body[12]));
        if (env.onus[o].rate) found_25g++;
        else found_10g++;
      end
    end
  endfunction

  virtual task body();
    bit slverr;
    bit [31:0] value;
    env.regs.write(CW_UNIT_RNG, RngQuietRate, mixed_rates ? 2 : 1, slverr);
    env.check(!slverr, "QUIET_RATE write refused");
    env.regs.read(CW_UNIT_RNG, RngQuietRate, value, slverr);
    env.check(!slverr && value == (mixed_rates ? 2 : 1), $sformatf("QUIET_RATE reads %0d", value));
    enable_ranging(ranging_started);

    // The profiles wait for the ONU IDs in the mixed run, because an ID's
    // rate is known only once an ONU has taken it
    if (!mixed_rates) begin
      for (int id = 0; id < 16; id++) provision_id(id, CW_RATE_25G);
      env.regs.commit(env);
    end
    activate_all();
    env.check(all_assigned(), $sformatf("%0d of %0d ONUs got an ONU ID", onu_ids.size(), onu_count));
    if (mixed_rates) begin
      foreach (env.onus[i])
      if (env.onus[i].onu_id != cw_onu::Unassigned)
        provision_id(env.onus[i].onu_id, env.onus[i].rate);
      env.regs.commit(env);
    end
    foreach (env.onus[i]) if (env.onus[i].onu_id != cw_onu::Unassigned) check_ranged(env.onus[i]);

    // then traffic, both ways
    if (onu_ids.size() != 0) begin
      ds_frames = 8 * onu_ids.size();
      queue_ds_traffic(ds_frames);
      queue_us_traffic(us_frames);
      wait_frames(5);
    end
    check_discovery_events();
    count_rates();
    $display("activation: %0d responses from 10 Gb/s ONUs and %0d from 25 Gb/s ONUs reached the CPU",
             found_10g, found_25g);
    env.check(found_10g >= (mixed_rates ? onu_count / 2 : 0) && found_25g >= (mixed_rates ?
              onu_count / 2 : onu_count), $sformatf(
              "%0d responses at 10 Gb/s and %0d at 25 Gb/s for %0d ONUs", found_10g, found_25g,
              onu_count));
    env.check(count_discovery() >= onu_count, $sformatf(
              "%0d discovery responses reached the CPU for %0d ONUs", count_discovery(), onu_count));
    foreach (env.onus[i])
    env.check(env.onus[i].responses_sent >= 1, $sformatf(
              "%s never answered a quiet window", env.onus[i].name));
  endtask
endclass
