// Control-plane tests: statistics, alarms, shadow commit, encryption,
// messages, activation and ranging

typedef class cw_ctl_counters_test;
typedef class cw_ctl_alarms_test;
typedef class cw_ctl_shadow_test;
typedef class cw_ctl_crypt_test;
typedef class cw_ctl_messages_test;
typedef class cw_ctl_activation_test;
typedef class cw_ctl_drift_test;
typedef class cw_ctl_reset_test;

// Frames taken on m_us, per port ID, with the cycle of their last beat
class cw_us_counter_watch;
  virtual cw_axis_if vif;
  longint unsigned cycle;
  longint unsigned frames[int];
  longint unsigned bytes[int];
  longint unsigned errored[int];
  longint unsigned last_cycles[int][$];
  longint unsigned frame_bytes;

  function new(virtual cw_axis_if axis_vif);
    vif = axis_vif;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        frame_bytes += $countones(vif.tkeep);
        if (vif.tlast === 1'b1) begin
          int port = vif.tuser[11:0];
          frames[port]++;
          bytes[port] += frame_bytes;
          if (vif.tuser[12]) errored[port]++;
          last_cycles[port].push_back(cycle);
          frame_bytes = 0;
        end
      end
    end
  endtask

  function void reset();
    frames.delete();
    bytes.delete();
    errored.delete();
    last_cycles.delete();
    frame_bytes = 0;
  endfunction

  function int unsigned frames_by(int port, longint unsigned at_cycle);
    int unsigned count = 0;
    if (!last_cycles.exists(port)) return 0;
    foreach (last_cycles[port][i]) if (last_cycles[port][i] <= at_cycle) count++;
    return count;
  endfunction
endclass

class cw_ctl_test extends cw_top_test;
  cw_keystream keystream;
  cw_us_counter_watch us_watch;

  // statistics map
  localparam bit [19:0] StatCounterHigh = 20'h0000C;
  localparam bit [19:0] StatLosFrames = 20'h00004;
  localparam bit [19:0] StatLosStatus = 20'h00008;
  localparam int PortUsFrames = 0;
  localparam int PortUsBytes = 1;
  localparam int PortUsErrored = 2;
  localparam int PortDsFrames = 3;
  localparam int PortDsBytes = 4;
  localparam int PortDsDrops = 5;
  localparam int OnuBursts = 0;
  localparam int OnuMissing = 1;
  localparam int OnuLate = 2;
  localparam int OnuCodewords = 3;
  localparam int OnuCorrected = 4;
  localparam int OnuUncorrectable = 5;
  localparam int OnuHecCorrected = 6;
  localparam int OnuHecFailed = 7;

  // global alarms
  localparam bit [19:0] GlobalAlarm = 20'h020;
  localparam bit [19:0] GlobalAlarmMask = 20'h024;
  localparam bit [19:0] GlobalAlarmStatus = 20'h028;

  function new(cw_env test_env, string test_name);
    string path;
    super.new(test_env, test_name);
    if (!$value$plusargs("KEYS=%s", path)) path = "";
    keystream = new(path);
    us_watch  = new(test_env.us_vif);
  endfunction

  // Tests that wait for round trips over many frames stretch tb_top's
  // cycle watchdog themselves, so they also run under the test-top rule
  function void stretch_watchdog(int frames);
    if (tb_top.watchdog_cycles < longint'(frames) * CW_FRAME_CYCLES)
      tb_top.watchdog_cycles = longint'(frames) * CW_FRAME_CYCLES;
  endfunction

  static function bit [19:0] port_counter(int port, int field);
    return 20'h40000 + 64 * port + 8 * field;
  endfunction

  static function bit [19:0] onu_counter(int onu, int field);
    return 20'h80000 + 64 * onu + 8 * field;
  endfunction

  // Low word first; it latches the high word for the read that follows
  task read_counter(bit [19:0] offset, output longint unsigned value, output bit slverr);
    bit [31:0] low, high;
    bit error_low, error_high;
    env.regs.read(CW_UNIT_STAT, offset, low, error_low);
    env.regs.read(CW_UNIT_STAT, offset + 4, high, error_high);
    value  = {high, low};
    slverr = error_low || error_high;
  endtask

  task check_register(bit [3:0] unit, bit [19:0] offset, longint expected, string what);
    bit [31:0] value;
    bit slverr;
    env.regs.read(unit, offset, value, slverr);
    env.check(!slverr && value == expected, $sformatf(
              "%s reads %0d%s, expected %0d", what, value, slverr ? " with PSLVERR" : "", expected));
  endtask

  task write_expect(bit [3:0] unit, bit [19:0] offset, bit [31:0] value, bit refused, string what);
    bit slverr;
    env.regs.write(unit, offset, value, slverr);
    env.check(slverr == refused, $sformatf(
              "%s %s", what, refused ? "accepted, PSLVERR expected" : "refused"));
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge env.ds_vif.clk);
  endtask

  // Line frame as the first ONU's parser sees it
  function longint unsigned line_frame();
    return env.onus[0].parser.frame_counter;
  endfunction

  task wait_line_frame(longint unsigned frame);
    while (line_frame() < frame || !env.onus[0].parser.counter_known) wait_cycles(100);
  endtask

  virtual task start_watchers();
    fork
      us_watch.run();
    join_none
  endtask

  virtual function void final_checks();
    super.final_checks();
    keystream.close();
  endfunction

  virtual task run();
    start_watchers();
    super.run();
  endtask
endclass

// Per-port-ID and per-ONU counters against the model, reads during traffic,
// the 64-bit read protocol and refused accesses
class cw_ctl_counters_test extends cw_ctl_test;
  int reads_in_traffic;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void setup();
    super.setup();
    env.hard_receiver = 1;
    env.rx.set_channel(1e-3, 0);
  endfunction

  virtual function void add_faults();
    cw_burst_fault fault = new;
    fault.frame = 3;
    fault.burst_index = 0;
    fault.missing = 1;
    env.onus[0].faults.push_back(fault);
  endfunction

  // Reads of the busiest upstream port while frames leave: each must lie
  // between the frames done 4 cycles before the request and those done by
  // the answer
  task read_during_traffic();
    bit [11:0] port = env.onus[0].allocs[12'h040].ports[0];
    wait_frames(2);
    repeat (60) begin
      bit [31:0] value;
      bit slverr;
      longint unsigned asked, answered;
      int unsigned low, high;
      wait_cycles($urandom_range(3000, 200));
      asked = us_watch.cycle;
      env.regs.read(CW_UNIT_STAT, port_counter(port, PortUsFrames), value, slverr);
      answered = us_watch.cycle;
      low  = us_watch.frames_by(port, asked - 2);
      high = us_watch.frames_by(port, answered);
      env.check(!slverr && value >= low && value <= high, $sformatf(
                "US_FRAMES of port %0d read %0d during traffic, %0d to %0d frames done",
                port,
                value,
                low,
                high
                ));
      if (low != high) reads_in_traffic++;
    end
  endtask

  // The last beat of an upstream frame is held at m_us until the cycle
  // that puts it at a chosen distance from the request of a US_FRAMES read
  // (the cycle after the access phase begins). Inside the window of the
  // specification the read may or may not include the frame, and the next
  // read must.
  int unsigned aimed_reads;

  task read_at_update(int distance);
    bit [11:0] port;
    bit [31:0] value, again;
    bit slverr;
    longint unsigned before_count;
    longint taken, request, answered;
    int waited = 0;
    bit must_include, must_exclude;
    bit read_done = 0;

    // hold the bus until a last beat waits
    @(negedge env.us_vif.clk);
    while (!(env.us_vif.tvalid === 1'b1 && env.us_vif.tlast === 1'b1)
           && waited < 3 * CW_FRAME_CYCLES) begin
      env.us_vif.tready = env.us_vif.tvalid === 1'b1;
      @(negedge env.us_vif.clk);
      waited++;
    end
    if (waited >= 3 * CW_FRAME_CYCLES) begin
      env.check(0, "no upstream frame came to aim a counter read at");
      return;
    end
    env.us_vif.tready = 0;
    port = env.us_vif.tuser[11:0];
    before_count = us_watch.frames.exists(port) ? us_watch.frames[port] : 0;

    // A read started at the falling edge of cycle t has its request in
    // cycle t + 3. The beat is taken in cycle taken.
    taken   = longint'(us_watch.cycle) + 12;
    request = taken - distance;
    fork
      begin
        while (longint'(us_watch.cycle) + 3 < request) @(negedge env.us_vif.clk);
        env.regs.read(CW_UNIT_STAT, port_counter(port, PortUsFrames), value, slverr);
        @(negedge env.us_vif.clk);
        answered  = longint'(us_watch.cycle);
        read_done = 1;
      end
      begin
        env.us_vif.tready = 0;
        while (longint'(us_watch.cycle) + 1 < taken) begin
          @(negedge env.us_vif.clk);
          env.us_vif.tready = 0;
        end
        env.us_vif.tready = 1;
        @(negedge env.us_vif.clk);
        while (!read_done) begin
          env.us_vif.tready = 0;
          @(negedge env.us_vif.clk);
        end
        env.us_vif.tready = 0;
      end
    join

    // included when done 4 cycles before the request, excluded when done
    // after the acknowledgment (the cycle before PREADY)
    must_include = distance <= -4;
    must_exclude = taken > answered - 1;
    env.check(!slverr && (value == before_count + 1 && !must_exclude
                          || value == before_count && !must_include), $sformatf(
              "US_FRAMES of port %0d read %0d with its frame taken %0d cycles from the request (PREADY %0d cycles after it), %0d before",
              port,
              value,
              distance,
              answered - request,
              before_count
              ));
    // no other frame may complete before the second read
    fork
      begin
        repeat (20) @(posedge env.us_vif.clk);
        env.regs.read(CW_UNIT_STAT, port_counter(port, PortUsFrames), again, slverr);
      end
      repeat (80) begin
        @(negedge env.us_vif.clk);
        env.us_vif.tready = 0;
      end
    join
    env.check(!slverr && again == before_count + 1, $sformatf(
              "US_FRAMES of port %0d is %0d after a read at its update, %0d frames left", port,
              again, before_count + 1));
    aimed_reads++;
  endtask

  virtual task body();
    queue_ds_traffic(ds_frames / 2);
    queue_bad_lengths();
    queue_ds_traffic(ds_frames / 2);
    queue_us_traffic(us_frames);
    read_during_traffic();
    queue_us_traffic(12);
    for (int distance = -6; distance <= 3; distance++) read_at_update(distance);
  endtask

  virtual function void final_checks();
    super.final_checks();
    env.check(aimed_reads == 10, $sformatf("%0d of 10 reads aimed at a counter update", aimed_reads));
  endfunction

  task check_counters();
    longint unsigned value;
    bit slverr;
    bit [31:0] word;
    cw_onu onu = env.onus[0];

    // per port ID, upstream from the port and downstream from the line
    foreach (onu.allocs[a])
    foreach (onu.allocs[a].ports[i]) begin
      int port = onu.allocs[a].ports[i];
      read_counter(port_counter(port, PortUsFrames), value, slverr);
      env.check(!slverr && value == us_watch.frames[port], $sformatf(
                "US_FRAMES of port %0d is %0d, %0d frames left", port, value, us_watch.frames[port]));
      read_counter(port_counter(port, PortUsBytes), value, slverr);
      env.check(!slverr && value == us_watch.bytes[port], $sformatf(
                "US_BYTES of port %0d is %0d, %0d bytes left", port, value, us_watch.bytes[port]));
      read_counter(port_counter(port, PortUsErrored), value, slverr);
      env.check(!slverr && value == us_watch.errored[port], $sformatf(
                "US_ERRORED of port %0d is %0d, %0d errored frames left",
                port,
                value,
                us_watch.errored[port]
                ));
    end
    foreach (ds_ports[i]) begin
      int port = ds_ports[i];
      longint unsigned frames = onu.ds_port_frames.exists(port) ? onu.ds_port_frames[port] : 0;
      longint unsigned bytes = onu.ds_port_bytes.exists(port) ? onu.ds_port_bytes[port] : 0;
      longint unsigned drops = env.scoreboard.ds_lost.exists(port) ? env.scoreboard.ds_lost[port] : 0;
      read_counter(port_counter(port, PortDsFrames), value, slverr);
      env.check(!slverr && value == frames, $sformatf(
                "DS_FRAMES of port %0d is %0d, %0d frames on the line", port, value, frames));
      read_counter(port_counter(port, PortDsBytes), value, slverr);
      env.check(!slverr && value == bytes, $sformatf(
                "DS_BYTES of port %0d is %0d, %0d bytes on the line", port, value, bytes));
      read_counter(port_counter(port, PortDsDrops), value, slverr);
      env.check(!slverr && value == drops, $sformatf(
                "DS_DROPS of port %0d is %0d, %0d frames refused", port, value, drops));
    end

    // Per ONU, from the bursts placed on the line. Maps run ahead of the
    // line, so bursts still to arrive give each count a band.
    begin
      longint unsigned found[2], missing[2], codewords[2], corrected[2];
      longint unsigned now = env.rx.cycle;
      found = '{0, 0};
      missing = '{0, 0};
      codewords = '{0, 0};
      corrected = '{0, 0};
      foreach (env.rx.burst_record[i]) begin
        cw_line_burst burst = env.rx.burst_record[i];
        longint unsigned arrival = env.rx.burst_arrival[i];
        if (burst.onu != onu.onu_id || burst.discovery || arrival >= now) continue;
        for (int bound = 0; bound < 2; bound++) begin
          if (bound == 0 && arrival + burst.bits / 16 + 8000 >= now) continue;
          if (env.rx.burst_found[i]) begin
            found[bound]++;
            codewords[bound] += burst.cw_info.size();
            foreach (burst.cw_info_errors[c]) corrected[bound] += burst.cw_info_errors[c];
          end
          if (env.rx.burst_missing[i]) missing[bound]++;
        end
      end
      read_counter(onu_counter(onu.onu_id, OnuBursts), value, slverr);
      env.check(!slverr && value >= found[0] && value <= found[1], $sformatf(
                "BURSTS of ONU %0d is %0d, %0d to %0d bursts found", onu.onu_id, value, found[0],
                found[1]));
      read_counter(onu_counter(onu.onu_id, OnuMissing), value, slverr);
      env.check(!slverr && value >= missing[0] && value <= missing[1], $sformatf(
                "MISSING of ONU %0d is %0d, %0d to %0d bursts missing", onu.onu_id, value,
                missing[0], missing[1]));
      read_counter(onu_counter(onu.onu_id, OnuLate), value, slverr);
      env.check(!slverr && value == 0, $sformatf("LATE of ONU %0d is %0d", onu.onu_id, value));
      read_counter(onu_counter(onu.onu_id, OnuCodewords), value, slverr);
      env.check(!slverr && value >= codewords[0] && value <= codewords[1], $sformatf(
                "CODEWORDS of ONU %0d is %0d, %0d to %0d codewords sent in bursts found",
                onu.onu_id,
                value,
                codewords[0],
                codewords[1]
                ));
      read_counter(onu_counter(onu.onu_id, OnuCorrected), value, slverr);
      env.check(!slverr && value >= corrected[0] && value <= corrected[1] && corrected[0] > 0,
                $sformatf(
                "CORRECTED_BITS of ONU %0d is %0d, the channel flipped %0d to %0d information bits",
                onu.onu_id,
                value,
                corrected[0],
                corrected[1]
                ));

      // at 1e-3 the decoder clears every error before a header is read
      for (int field = OnuUncorrectable; field <= OnuHecFailed; field++) begin
        read_counter(onu_counter(onu.onu_id, field), value, slverr);
        env.check(!slverr && value == 0, $sformatf(
                  "ONU %0d counter %0d is %0d, expected 0", onu.onu_id, field, value));
      end
    end

    // no bank dropped an event
    for (int bank = 0; bank < 6; bank++)
      check_register(CW_UNIT_STAT, 20'h00010 + 4 * bank, 0, $sformatf("EVENTS_LOST of bank %0d",
                                                                       bank));

    // where the bursts went, for the log
    for (int other = 0; other < 16; other++) begin
      longint unsigned bursts, codewords;
      read_counter(onu_counter(other, OnuBursts), bursts, slverr);
      read_counter(onu_counter(other, OnuCodewords), codewords, slverr);
      if (bursts != 0 || codewords != 0)
        $display("counters: ONU %0d BURSTS %0d CODEWORDS %0d", other, bursts, codewords);
    end

    // the high word comes from the latest low-word read
    env.regs.read(CW_UNIT_STAT, port_counter(ds_ports[0], PortDsBytes), word, slverr);
    check_register(CW_UNIT_STAT, StatCounterHigh, 0, "COUNTER_HIGH after a low-word read");
    check_register(CW_UNIT_STAT, port_counter(ds_ports[1], PortUsFrames) + 4, 0,
                   "high word of another counter");

    // refused accesses
    write_expect(CW_UNIT_STAT, port_counter(ds_ports[0], PortDsFrames), 32'h5, 1,
                 "write to a counter");
    check_register(CW_UNIT_STAT, port_counter(ds_ports[0], PortDsFrames),
                   onu.ds_port_frames.exists(ds_ports[0]) ? onu.ds_port_frames[ds_ports[0]] : 0,
                   "counter after a refused write");
    env.regs.read(CW_UNIT_STAT, port_counter(ds_ports[0], 6), word, slverr);
    env.check(slverr && word == 0, "port counter field 6 answered");
    env.regs.read(CW_UNIT_STAT, onu_counter(16, 0), word, slverr);
    env.check(slverr && word == 0, "counter of ONU 16 answered in a 16-ONU build");
    write_expect(CW_UNIT_STAT, StatCounterHigh, 32'h1, 1, "write to COUNTER_HIGH");
  endtask

  virtual task run();
    start_watchers();
    setup();
    add_faults();
    env.start_agents();
    begin
      bit ready;
      env.reset_and_wait(ready);
      if (!ready) begin
        env.final_report(env.cycle);
        $fatal(1, "%s failed: the block never became ready", name);
      end
    end
    env.configure();
    check_register(CW_UNIT_STAT, 20'h00000, 1, "statistics STATUS");
    body();
    drain();
    env.close_scoreboard(env.cycle - (drain_frames - 1) * CW_FRAME_CYCLES);
    check_counters();
    final_checks();
    env.check_registers();
    env.final_report(env.cycle);
    if (env.failed != 0) $fatal(1, "%s failed", name);
    $finish;
  endtask
endclass

// Every alarm that the ports can raise: sticky bit, mask, irq, clear while
// raised, status
class cw_ctl_alarms_test extends cw_ctl_test;
  int dark_from = 12;
  int dark_frames = 5;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 4;
    us_max_length = 9600;
    stretch_watchdog(70);
  endfunction

  // A large grant fills the 64 KiB reassembly buffer of this build in a few
  // frames once the fabric stops taking frames
  virtual function void setup();
    super.setup();
    env.grants[0].size = 3000;
  endfunction

  // The ONU goes dark: every burst of some frames is missing
  virtual function void add_faults();
    for (int frame = dark_from; frame < dark_from + dark_frames; frame++)
    for (int index = 0; index < 2; index++) begin
      cw_burst_fault fault = new;
      fault.frame = frame;
      fault.burst_index = index;
      fault.missing = 1;
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  task check_irq(bit expected, string when);
    @(posedge env.apb_vif.clk);
    env.check(env.apb_vif.irq === expected, $sformatf("irq %b %s", env.apb_vif.irq, when));
  endtask

  task read_alarm(output bit [31:0] value);
    bit slverr;
    env.regs.read(CW_UNIT_GLOBAL, GlobalAlarm, value, slverr);
    env.check(!slverr, "ALARM read refused");
  endtask

  virtual task body();
    bit [31:0] value;
    bit slverr;
    bit [11:0] port = ds_ports[0];

    // nothing raised after configuration, mask reads back
    read_alarm(value);
    env.check(value == 0, $sformatf("ALARM 0x%02h after configuration", value));
    check_irq(0, "with no alarm");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'hff, slverr);
    env.check(!slverr, "ALARM_MASK write refused");
    check_register(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'hff, "ALARM_MASK");
    write_expect(CW_UNIT_GLOBAL, GlobalAlarmStatus, 32'h1, 1, "write to ALARM_STATUS");

    // Loss of signal after two dark periods, from the start: traffic that
    // starts must not count as dark while its windows are still ahead.
    env.regs.write(CW_UNIT_STAT, StatLosFrames, 2, slverr);
    env.check(!slverr, "LOS_FRAMES write refused");

    // queue drop: a port with a small threshold and back-to-back frames
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h0, slverr);
    env.regs.write(CW_UNIT_DSQ, 20'h10000 + 4 * port, {1'b1, 11'd0, 20'd6000}, slverr);
    env.check(!slverr, "PORT_LIMIT write refused");
    env.scoreboard.ds_port_threshold[port] = 6000;
    env.source.gap_percent = 0;
    for (int i = 0; i < 30; i++) begin
      cw_eth_frame frame = new;
      frame.id = ds_next_id++;
      frame.fill(1500, port);
      env.source.pending.push_back(frame);
    end
    while (env.source.pending.size() != 0) wait_cycles(10);
    wait_cycles(200);
    read_alarm(value);
    env.check(value[3], $sformatf("queue drop alarm not set (ALARM 0x%02h)", value));
    check_irq(0, "with the alarm masked");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h8, slverr);
    check_irq(value[3], "with the queue drop alarm unmasked");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h8, slverr);
    env.check(!slverr, "ALARM clear refused");
    read_alarm(value);
    env.check(!value[3], "queue drop alarm still set after its clear");
    check_irq(0, "after the clear");
    env.regs.write(CW_UNIT_DSQ, 20'h10000 + 4 * port, 32'h800f_ffff, slverr);
    env.scoreboard.ds_port_threshold.delete(port);

    // Reassembly overflow: the fabric stops taking frames, and every frame
    // sent meanwhile may be dropped. The frames are long enough that twelve
    // of them overflow the 64 KiB buffer whatever lengths the seed draws.
    begin
      int dropped = 0;
      env.sink.mode = cw_axis_sink::ModeRandom;
      env.sink.ready_percent = 0;
      us_min_length = 6000;
      queue_us_traffic(12);
      us_min_length = 64;
      foreach (env.onus[0].allocs[a])
      foreach (env.onus[0].allocs[a].frames[i]) env.onus[0].allocs[a].frames[i].at_risk = 1;
      wait_frames(6);
      read_alarm(value);
      env.check(value[4], $sformatf("reassembly overflow alarm not set (ALARM 0x%02h)", value));
      env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h10, slverr);
      check_irq(value[4], "with reassembly overflow unmasked");
      env.sink.mode = cw_axis_sink::ModeAlways;
      wait_frames(1);
      env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h10, slverr);
      read_alarm(value);
      env.check(!value[4], "reassembly overflow alarm still set after its clear");
      check_irq(0, "after the reassembly overflow clear");
      foreach (env.onus[0].allocs[a]) begin
        bit [31:0] count;
        env.regs.read(CW_UNIT_USD, 20'h10000 + 16 * env.onus[0].allocs[a].ports[0] + 8, count,
                      slverr);
        dropped += count;
      end
      env.check(dropped > 0, "no FRAMES_DROPPED while the fabric was stopped");
      $display("alarms: %0d frames dropped by the reassembly buffer", dropped);
      env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h0, slverr);
    end

    // loss of signal while the ONU is dark, held while dark, cleared after
    queue_us_traffic(us_frames);
    queue_ds_traffic(20);
    read_alarm(value);
    env.check(!value[0], "loss of signal alarm set before the ONU went dark");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h1, slverr);
    wait_line_frame(env.onus[0].first_frame + dark_from + 1 + dark_frames - 1);
    begin
      bit [31:0] status;
      env.regs.read(CW_UNIT_STAT, StatLosStatus, status, slverr);
      env.check(!slverr && status[0], $sformatf(
                "loss of signal not declared after %0d dark frames (LOS_STATUS 0x%04h)",
                dark_frames,
                status
                ));
    end
    read_alarm(value);
    env.check(value[0], $sformatf("loss of signal alarm not set (ALARM 0x%02h)", value));
    check_irq(1, "with loss of signal unmasked");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h1, slverr);
    read_alarm(value);
    env.check(value[0], "loss of signal alarm cleared while the signal is still lost");
    check_register(CW_UNIT_GLOBAL, GlobalAlarmStatus, 1, "ALARM_STATUS while dark");

    // light again: the status falls at a frame sync, then the clear holds
    wait_frames(4);
    begin
      bit [31:0] status;
      env.regs.read(CW_UNIT_STAT, StatLosStatus, status, slverr);
      env.check(!slverr && !status[0], $sformatf(
                "loss of signal still declared with bursts found (LOS_STATUS 0x%04h)", status));
    end
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h1, slverr);
    read_alarm(value);
    env.check(!value[0], "loss of signal alarm not cleared once light");
    check_irq(0, "after loss of signal cleared");
    check_register(CW_UNIT_GLOBAL, GlobalAlarmStatus, 0, "ALARM_STATUS when light");

    // the alarms no port can raise in this build are written down, not faked
    $display("alarms: bits 1, 2, 5, 6 and 7 not raised by this test");
  endtask

  // The dark frames lose their frames, and the drops are expected
  virtual function void final_checks();
    super.final_checks();
  endfunction
endclass

// A shadow commit whose access phase falls two cycles before, one cycle
// before, in, and one cycle after the frame sync cycle
class cw_ctl_shadow_test extends cw_ctl_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 4;
    ds_frames = 20;
  endfunction

  // Cycle of the serializer handshake that carries the first PSBd byte of
  // a frame, from the regular ready pattern; valid never drops once started
  function longint unsigned sync_cycle(longint unsigned frame);
    longint unsigned word = frame * CW_PHY_FRAME_BYTES / CW_SER_BYTES;
    longint unsigned at = env.ser.cycle;
    longint unsigned words = env.ser.words;
    int unsigned credit = env.ser.credit;
    bit ready = env.ser_vif.ready;
    if (env.ser.bursty || words > word) return 0;
    forever begin
      at++;
      if (ready) begin
        if (words == word) return at;
        words++;
      end
      credit += 625;
      ready = credit >= 720;
      if (ready) credit -= 720;
    end
  endfunction

  // The word taken in the predicted cycle must start the frame's PSBd
  task check_sync(longint unsigned frame, longint unsigned sync);
    int offset = frame % 2 ? 10 : 0;
    while (env.ser.cycle + 1 < sync) @(negedge env.ds_vif.clk);
    env.check(env.ser_vif.valid === 1'b1 && env.ser_vif.ready === 1'b1
              && env.ser_vif.data[8*offset+:8] == CW_PSYNC[79:72], $sformatf(
              "cycle %0d: the serializer word taken is not the start of frame %0d", sync, frame));
  endtask

  virtual task body();
    int deltas[4] = '{-2, -1, 0, 1};
    queue_ds_traffic(ds_frames);
    foreach (deltas[t]) begin
      longint unsigned frame = line_frame() + 2;
      longint unsigned sync;
      bit [31:0] status;
      bit slverr;
      // the write counts in the cycle after its access phase begins
      bit expect_now = deltas[t] + 1 < 0;

      // After a swap the shadow bank holds the table from before, so the
      // whole table is written again and the commit changes nothing.
      foreach (env.onu_setups[i]) env.regs.setup_onu(env.onu_setups[i], env);
      foreach (env.grants[i]) env.regs.add_grant(env.grants[i], env);
      @(negedge env.ds_vif.clk);
      sync = sync_cycle(frame);
      if (sync == 0) begin
        env.check(0, $sformatf("frame %0d sync cannot be predicted", frame));
        break;
      end
      if (env.onus[0].verbose)
        $display("shadow: frame %0d sync predicted at cycle %0d, now %0d", frame, sync,
                 env.ser.cycle);
      fork
        check_sync(frame, sync);
      join_none
      while (longint'(env.ser.cycle) + 2 < longint'(sync) + deltas[t]) @(negedge env.ds_vif.clk);
      env.regs.write(CW_UNIT_BWA, 20'h000, 32'h1, slverr);
      env.check(!slverr, "allocator COMMIT write refused");
      while (env.ser.cycle < sync + 3000) @(negedge env.ds_vif.clk);
      env.regs.read(CW_UNIT_BWA, 20'h004, status, slverr);
      env.check(!slverr && status[1] == !expect_now, $sformatf(
                "commit with its access phase %0d cycles from the frame sync: pending %b after that sync",
                deltas[t],
                status[1]
                ));
      while (env.ser.cycle < sync + CW_FRAME_CYCLES + 3000) @(negedge env.ds_vif.clk);
      env.regs.read(CW_UNIT_BWA, 20'h004, status, slverr);
      env.check(!slverr && !status[1] && !status[2], $sformatf(
                "commit %0d cycles from the frame sync: STATUS 0x%02h a frame later",
                deltas[t],
                status
                ));
    end
    queue_us_traffic(us_frames);
    wait_frames(2);
  endtask
endclass

// Encryption both ways with a key switch, a fragment across the switch
// frame in each direction, two bursts per frame under one key, and the
// lock on the slot that was left
class cw_ctl_crypt_test extends cw_ctl_test;
  localparam bit [19:0] AesKey0 = 20'h000;
  localparam bit [19:0] AesKeyWrite = 20'h010;
  localparam bit [19:0] AesSwitchFrame = 20'h014;
  localparam bit [19:0] AesSwitchArm = 20'h018;
  localparam bit [19:0] AesControl = 20'h01C;
  localparam bit [19:0] AesStatus = 20'h020;
  localparam bit [19:0] AesUnmatched = 20'h024;
  localparam bit [19:0] AesOnuState = 20'h1000;

  cw_aes::block_t new_key;
  longint unsigned switch_frame;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_max_length = 9600;
    ds_frames = 100;
    us_frames = 12;
    run_frames = 9;
  endfunction

  virtual function void setup();
    super.setup();
    env.onus[0].keystream = keystream;
    foreach (env.onus[0].allocs[a])
    foreach (env.onus[0].allocs[a].ports[i]) env.onus[0].crypt_port[env.onus[0].allocs[a].ports[i]] = 1;
    env.onus[0].key_set = '{1, 1};
    env.onus[0].keys = '{'0, '0};
  endfunction

  task write_key(int onu, bit slot, cw_aes::block_t key, bit refused, string what);
    bit slverr;
    for (int i = 0; i < 4; i++) begin
      env.regs.write(CW_UNIT_AES, AesKey0 + 4 * i, key[127-32*i-:32], slverr);
      env.check(!slverr, $sformatf("KEY%0d write refused", i));
    end
    write_expect(CW_UNIT_AES, AesKeyWrite, {23'd0, slot, onu[7:0]}, refused, what);
  endtask

  virtual task body();
    bit slverr;
    bit [31:0] state;
    int onu = env.onus[0].onu_id;
    cw_aes::block_t refused_key = {$urandom, $urandom, $urandom, $urandom};

    // every port of the ONU is encrypted, slot 0 (all-zero key) first
    foreach (ds_ports[i]) begin
      env.regs.write(CW_UNIT_DSQ, 20'h30000 + 4 * ds_ports[i], {1'b1, 11'd0, 20'd9600}, slverr);
      env.check(!slverr, "PORT_SERVICE write refused");
    end
    env.regs.write(CW_UNIT_AES, AesControl, 32'h1, slverr);
    env.check(!slverr, "AES CONTROL write refused");
    check_register(CW_UNIT_AES, AesOnuState + 4 * onu, 0, "ONU_STATE after reset");
    new_key = {$urandom, $urandom, $urandom, $urandom};
    write_key(onu, 1, new_key, 0, "KEY_WRITE to the inactive slot");
    env.onus[0].keys[1] = new_key;
    write_key(onu, 0, refused_key, 1, "KEY_WRITE to the active slot");

    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(2);

    // arm the switch three frames ahead of the line
    switch_frame = line_frame() + 3;
    env.onus[0].us_switch_frame = switch_frame;
    env.regs.write(CW_UNIT_AES, AesSwitchFrame, switch_frame[31:0], slverr);
    env.check(!slverr, "SWITCH_FRAME write refused");
    write_expect(CW_UNIT_AES, AesSwitchArm, onu, 0, "SWITCH_ARM");
    write_expect(CW_UNIT_AES, AesSwitchArm, onu, 1, "a second SWITCH_ARM");
    write_expect(CW_UNIT_AES, AesSwitchFrame, switch_frame[31:0] + 1, 1,
                 "SWITCH_FRAME write while armed");
    write_key(onu, 1, refused_key, 1, "KEY_WRITE to the armed slot");
    check_register(CW_UNIT_AES, AesStatus, 1, "AES STATUS while armed");
    env.regs.read(CW_UNIT_AES, AesOnuState + 4 * onu, state, slverr);
    env.check(!slverr && state[1:0] == 2'b10, $sformatf("ONU_STATE 0x%02h while armed", state));

    // a backlog across the switch, so that a fragment is cut at its boundary
    wait_line_frame(switch_frame - 2);
    queue_ds_traffic(300);
    queue_us_traffic(us_frames);

    // in the switch frame and the next, the slot left behind is locked
    wait_line_frame(switch_frame);
    env.regs.read(CW_UNIT_AES, AesOnuState + 4 * onu, state, slverr);
    env.check(!slverr && state[0] && !state[1] && state[2], $sformatf(
              "ONU_STATE 0x%02h in the switch frame", state));
    write_key(onu, 0, refused_key, 1, "KEY_WRITE to the locked slot");
    wait_line_frame(switch_frame + 1);
    write_key(onu, 0, refused_key, 1, "KEY_WRITE to the locked slot a frame later");

    // the lock ends at the frame sync of S' + Teqd + 2
    wait_line_frame(switch_frame + env.teqd + 2);
    wait_cycles(2000);
    env.regs.read(CW_UNIT_AES, AesOnuState + 4 * onu, state, slverr);
    env.check(!slverr && state[0] && !state[2], $sformatf(
              "ONU_STATE 0x%02h after the lock", state));
    write_key(onu, 0, refused_key, 0, "KEY_WRITE to slot 0 after the lock");
    env.onus[0].keys[0] = refused_key;
    wait_frames(2);
  endtask

  virtual function void final_checks();
    cw_onu onu = env.onus[0];
    int frames_before = 0, frames_after = 0;
    super.final_checks();
    foreach (onu.ds_key_seen[frame]) begin
      bit [1:0] expected = frame < switch_frame ? CW_KEY_SLOT0 : CW_KEY_SLOT1;
      env.check(onu.ds_key_seen[frame] == expected, $sformatf(
                "downstream frame %0d carries key field %b, switch at %0d",
                frame,
                onu.ds_key_seen[frame],
                switch_frame
                ));
      if (frame < switch_frame) frames_before++;
      else frames_after++;
    end
    env.check(frames_before > 0 && frames_after > 0, $sformatf(
              "encrypted downstream frames: %0d before and %0d after the switch", frames_before,
              frames_after));
    env.check(onu.ds_continued.exists(switch_frame)
              && onu.ds_continued[switch_frame] == CW_KEY_SLOT1
              && onu.ds_key_seen.exists(switch_frame - 1), $sformatf(
              "no downstream fragment continued into switch frame %0d under slot 1", switch_frame));
    env.check(onu.us_continued_at_switch > 0, $sformatf(
              "no upstream fragment continued into switch frame %0d", switch_frame));
    env.check(onu.ds_decrypted > 0 && onu.us_encrypted > 0, $sformatf(
              "%0d downstream and %0d upstream encrypted fragments", onu.ds_decrypted,
              onu.us_encrypted));
    $display("crypt: switch at frame %0d, %0d keystream blocks, %0d and %0d encrypted fragments",
             switch_frame, keystream.blocks, onu.ds_decrypted, onu.us_encrypted);
  endfunction
endclass

// Downstream messages with losses of messages and acknowledgments, retries,
// the failure event, a full queue, and upstream messages under backpressure
class cw_ctl_messages_test extends cw_ctl_test;
  localparam bit [19:0] MsgTimeout = 20'h000;
  localparam bit [19:0] MsgRetryLimit = 20'h004;
  localparam bit [19:0] MsgQueueDepth = 20'h008;
  localparam bit [19:0] MsgOnuReset = 20'h00C;
  localparam bit [19:0] MsgRefused = 20'h010;
  localparam bit [19:0] MsgFailed = 20'h014;
  localparam bit [19:0] MsgCpuBad = 20'h01C;
  localparam bit [19:0] MsgAcked = 20'h024;
  localparam bit [19:0] MsgUpSent = 20'h028;

  cw_cpu_msg offered[$];
  int unsigned next_tag = 1;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 20;
    us_frames = 4;
    stretch_watchdog(140);
  endfunction

  virtual function void setup();
    super.setup();
    env.cpu.closed = 0;
  endfunction

  // Byte 1 is the message type and bytes 4 on carry a tag that names it
  function cw_cpu_msg make_message(int onu);
    cw_cpu_msg message = new;
    message.kind = CW_CPU_SEND;
    message.onu  = onu;
    foreach (message.body[i]) message.body[i] = $urandom;
    message.body[1] = 8'h10;
    {message.body[4], message.body[5]} = next_tag[15:0];
    next_tag++;
    return message;
  endfunction

  function int tag_of(const ref u8 body[CW_MSG_BYTES]);
    return {body[4], body[5]};
  endfunction

  // what the ONU delivered, in order, by tag
  function void delivered_tags(cw_onu onu, ref int tags[$]);
    tags.delete();
    foreach (onu.messages[i]) if (onu.messages[i].onu() != 8'hff)
      tags.push_back({onu.messages[i].body[4], onu.messages[i].body[5]});
  endfunction

  function int count_events(bit [7:0] kind);
    count_events = 0;
    foreach (env.cpu.from_block[i]) if (env.cpu.from_block[i].kind == kind) count_events++;
  endfunction

  task send(cw_cpu_msg message);
    env.cpu.send(message);
    offered.push_back(message);
  endtask

  // The channel must take a transfer within a frame
  task wait_sent();
    int waited = 0;
    while ((env.cpu.to_block.size() != 0 || env.cpu.busy) && waited < CW_FRAME_CYCLES) begin
      wait_cycles(10);
      waited += 10;
    end
    env.check(waited < CW_FRAME_CYCLES, $sformatf(
              "CPU channel did not take %0d transfers within a frame", env.cpu.to_block.size()));
    if (waited >= CW_FRAME_CYCLES) begin
      env.cpu.to_block.delete();
      env.cpu.closed = 1;
    end
  endtask

  // Wait for the ONU to hold a number of delivered messages and the CPU a
  // number of events of one kind, up to a number of frames
  task wait_for(cw_onu onu, int delivered, bit [7:0] kind, int events, int frames);
    int tags[$];
    repeat (frames) begin
      delivered_tags(onu, tags);
      if (tags.size() >= delivered && count_events(kind) >= events) return;
      wait_frames(1);
    end
  endtask

  virtual task body();
    bit slverr;
    int tags[$];
    cw_onu onu = env.onus[0];
    int id = onu.onu_id;
    int failed_seq;
    cw_cpu_msg bad;

    env.regs.write(CW_UNIT_MSG, MsgTimeout, 4, slverr);
    env.check(!slverr, "TIMEOUT write refused");
    env.regs.write(CW_UNIT_MSG, MsgRetryLimit, 1, slverr);
    env.check(!slverr, "RETRY_LIMIT write refused");
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);

    // three messages, in order, each acknowledged once
    repeat (3) send(make_message(id));
    wait_sent();
    if (env.cpu.closed) return;
    wait_for(onu, 3, CW_CPU_ACKED, 3, 16);
    delivered_tags(onu, tags);
    env.check(tags.size() == 3 && tags[0] == 1 && tags[1] == 2 && tags[2] == 3, $sformatf(
              "ONU delivered tags %p, sent 1 to 3", tags));
    env.check(count_events(CW_CPU_ACKED) == 3, $sformatf(
              "%0d acknowledged events for 3 messages", count_events(CW_CPU_ACKED)));
    foreach (onu.messages[i])
    env.check(onu.messages[i].seq() == i && onu.messages[i].body[3][0] == (i == 0), $sformatf(
              "message %0d: sequence %0d flags 0x%02h", i, onu.messages[i].seq(),
              onu.messages[i].body[3]));

    // a lost message comes again after the time-out
    onu.drop_messages = 1;
    send(make_message(id));
    wait_sent();
    wait_for(onu, 4, CW_CPU_ACKED, 4, 16);
    delivered_tags(onu, tags);
    env.check(tags.size() == 4 && tags[3] == 4, $sformatf(
              "lost message 4 not delivered by its retry: tags %p", tags));
    env.check(onu.messages_dropped == 1, "the ONU dropped no message");

    // lost acknowledgments: the retry is a duplicate, acknowledged once
    onu.drop_acks = 12;
    send(make_message(id));
    wait_sent();
    wait_for(onu, 5, CW_CPU_ACKED, 5, 20);
    delivered_tags(onu, tags);
    env.check(tags.size() == 5 && tags[4] == 5, $sformatf("message 5 not delivered: tags %p", tags));
    env.check(onu.duplicates > 0, "no duplicate seen while acknowledgments were lost");
    env.check(count_events(CW_CPU_ACKED) == 5, $sformatf(
              "%0d acknowledged events for 5 messages", count_events(CW_CPU_ACKED)));

    // every transmission lost: the retry limit gives a failure event
    onu.drop_messages = 100;
    send(make_message(id));
    wait_sent();
    wait_for(onu, 0, CW_CPU_FAILED, 1, 16);
    env.check(count_events(CW_CPU_FAILED) == 1, $sformatf(
              "%0d failure events after the retry limit", count_events(CW_CPU_FAILED)));
    foreach (env.cpu.from_block[i])
    if (env.cpu.from_block[i].kind == CW_CPU_FAILED) begin
      failed_seq = env.cpu.from_block[i].seq;
      env.check(env.cpu.from_block[i].onu == id && failed_seq == 5, $sformatf(
                "failure event %s", env.cpu.from_block[i].describe()));
    end
    onu.drop_messages = 0;
    check_register(CW_UNIT_MSG, MsgFailed, 1, "message FAILED");

    // the held ONU's queue fills: QUEUE_DEPTH of 2 refuses the third and fourth
    env.regs.write(CW_UNIT_MSG, MsgQueueDepth, 2, slverr);
    repeat (4) send(make_message(id));
    wait_sent();
    wait_cycles(2000);
    env.check(count_events(CW_CPU_REFUSED) == 2, $sformatf(
              "%0d refused events for a queue of 2 with 4 offered", count_events(CW_CPU_REFUSED)));
    check_register(CW_UNIT_MSG, MsgRefused, 2, "message REFUSED");

    // a malformed transfer is dropped and counted, with no event
    bad = make_message(id);
    bad.last_beat = 3;
    env.cpu.send(bad);
    wait_sent();
    wait_cycles(500);
    check_register(CW_UNIT_MSG, MsgCpuBad, 1, "CPU_BAD");

    // an ONU reset releases the queue, the next message restarts the sequence
    env.regs.write(CW_UNIT_MSG, MsgOnuReset, id, slverr);
    env.check(!slverr, "ONU_RESET write refused");
    wait_for(onu, 7, CW_CPU_ACKED, 7, 16);
    delivered_tags(onu, tags);
    env.check(tags.size() == 7 && tags[5] == 7 && tags[6] == 8, $sformatf(
              "after the ONU reset the two queued messages 7 and 8 should arrive: tags %p", tags));
    if (onu.messages.size() >= 6)
      env.check(onu.messages[5].body[3][0] && onu.messages[5].seq() == 6, $sformatf(
                "first message after the ONU reset: sequence %0d flags 0x%02h",
                onu.messages[5].seq(),
                onu.messages[5].body[3]
                ));

    // upstream messages through the message slot, with the CPU slow to take them
    env.cpu.ready_percent = 15;
    for (int i = 0; i < 3; i++) begin
      cw_up_message up = new;
      foreach (up.body[b]) up.body[b] = $urandom;
      up.body[1] = 8'h20 + i;
      onu.up_queue.push_back(up);
    end
    repeat (12) if (onu.up_queue.size() != 0) wait_frames(1);
    wait_frames(env.teqd + 3);
    env.cpu.ready_percent = 100;
    wait_cycles(2000);
    foreach (onu.up_sent[i])
    $display("messages: upstream message %0d in the burst of frame %0d%s, line frame now %0d", i,
             onu.up_sent[i].frame, onu.up_sent[i].lost ? " (lost)" : "", line_frame());
    begin
      int index = 0;
      foreach (env.cpu.from_block[i]) begin
        cw_cpu_msg event_message = env.cpu.from_block[i];
        if (event_message.kind != CW_CPU_UP_MESSAGE) continue;
        if (index < onu.up_sent.size()) begin
          bit same = 1;
          foreach (event_message.body[b])
          if (event_message.body[b] != onu.up_sent[index].body[b]) same = 0;
          env.check(same && event_message.onu == id, $sformatf(
                    "upstream message %0d reached the CPU as %s with other bytes", index,
                    event_message.describe()));
        end
        index++;
      end
      env.check(index == 3 && onu.up_sent.size() == 3, $sformatf(
                "%0d upstream messages sent, %0d reached the CPU", onu.up_sent.size(), index));
    end
    check_register(CW_UNIT_MSG, MsgUpSent, 3, "UP_SENT");
    env.check(env.cpu.longest_wait <= 8, $sformatf(
              "s_cpu_tready kept a beat waiting %0d cycles", env.cpu.longest_wait));
  endtask
endclass

// ONUs that start unregistered are found, ranged and put into operation by
// the block itself, then carry traffic
class cw_ctl_activation_test extends cw_ctl_test;
  localparam bit [19:0] RngControl = 20'h000;
  localparam bit [19:0] RngQuietPeriod = 20'h004;
  localparam bit [19:0] RngQuietUnits = 20'h008;
  localparam bit [19:0] RngDriftHold = 20'h014;
  localparam bit [19:0] RngRangeDelay = 20'h020;
  localparam bit [19:0] RngOnuSelect = 20'h028;
  localparam bit [19:0] RngOnuStatus = 20'h02C;
  localparam bit [19:0] RngOnuEqd = 20'h038;
  localparam bit [19:0] RngResponses = 20'h080;
  localparam bit [19:0] RngRanged = 20'h08C;
  localparam bit [19:0] RngCorrections = 20'h098;
  localparam bit [19:0] RngStopped = 20'h09C;
  localparam bit [19:0] RngLossOfBurst = 20'h0A0;

  localparam int RangeDelayReset = 3;
  localparam int DriftHoldReset = 8;
  localparam int QuietPeriod = 8;

  int onu_count = 16;
  bit collide;
  bit still;
  int quiet_units = 30000;
  int quiet_start = 40000;
  int onu_ids[$];
  bit ranging_started;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 3;
    if (test_name == "ctl_collide") begin
      onu_count = 2;
      collide = 1;
      still = 1;
    end
    if (test_name == "ctl_activation_small") onu_count = 4;
    if (test_name == "ctl_drift") begin
      onu_count = 2;
      still = 1;
    end
    stretch_watchdog(activation_bound() + 60);
  endfunction

  // Frames from enabling ranging until every ONU is in operation, from the
  // specification's figures. The first window's map follows at most six
  // frame syncs after the enable (the first sync, three to the request, the
  // map built a frame ahead), and its responses arrive Teqd frames later
  // and are taken within a frame. ONUs are then ranged one at a time, each in
  // RANGE_DELAY + Teqd + 3 frames, or twice that when the first ranging
  // burst needs a correction. ONUs dropped from a full queue answer the next
  // window, and a collision costs one more quiet period.
  function int activation_bound();
    int per_onu = RangeDelayReset + env.teqd + 3;
    return 6 + env.teqd + 1 + onu_count * 2 * per_onu + (collide ? 2 : 1) * QuietPeriod;
  endfunction

  // Every ONU at 10 Gb/s, at its own distance and drift, with a serial number
  virtual function void setup();
    env.scoreboard.idle_watcher = -1;
    env.cpu.closed = 0;
    for (int i = 0; i < onu_count; i++) begin
      cw_onu_setup setup = new;
      cw_onu onu;
      setup.onu_id = 200 + i;
      setup.rate = CW_RATE_10G;
      setup.map_ports = 0;
      onu = env.add_onu(setup);
      onu.activation = 1;
      onu.onu_id = cw_onu::Unassigned;
      onu.serial = {32'h4357_4f4e, i[31:0]};
      onu.rtt_bits = collide ? 5000 : 2000 + 3700 * i;
      onu.distance_cycles = onu.rtt_bits / 55;
      onu.drift_bits_per_frame = still ? 0.0 : real'($urandom_range(10, 0)) / 10.0 - 0.5;
      onu.max_delay_bits = quiet_units * 16 - onu.rtt_bits - 4000;
      onu.id_alloc_base = 12'h060;
      onu.id_us_port_base = 12'h200;
      onu.id_ds_port_base = 12'h400;
      if (collide) onu.forced_delay = 30000;
    end
  endfunction

  // Allocation 0x60 + n and port IDs 0x200 + n and 0x400 + n belong to
  // whichever ONU gets ONU ID n
  task provision();
    bit slverr;
    for (int id = 0; id < 16; id++) begin
      cw_grant_setup grant = new;
      env.regs.write(CW_UNIT_DSQ, 20'h20000 + 4 * (12'h400 + id), id, slverr);
      env.check(!slverr, "PORT_MAP write refused");
      env.regs.write(CW_UNIT_BWA, 20'h30000 + 4 * id, {1'b1, 6'd0, CW_RATE_10G, 8'd0, 4'd0, 12'd44},
                     slverr);
      env.check(!slverr, "ONU profile write refused");
      grant.alloc = 12'h060 + id;
      grant.onu_id = id;
      grant.size = 60;
      env.regs.add_grant(grant, env);
    end
    env.regs.commit(env);
  endtask

  // Returns 0 when the ranging unit refuses to start, which ends the test
  task enable_ranging(output bit started);
    bit slverr;
    check_register(CW_UNIT_RNG, RngRangeDelay, RangeDelayReset, "RANGE_DELAY after reset");
    check_register(CW_UNIT_RNG, RngDriftHold, DriftHoldReset, "DRIFT_HOLD after reset");
    env.regs.write(CW_UNIT_BWA, 20'h02C, quiet_start, slverr);
    env.check(!slverr, "allocator QUIET_START write refused");
    env.regs.write(CW_UNIT_RNG, RngQuietUnits, quiet_units, slverr);
    env.check(!slverr, "QUIET_UNITS write refused");
    env.regs.write(CW_UNIT_RNG, RngQuietPeriod, QuietPeriod, slverr);
    env.check(!slverr, "QUIET_PERIOD write refused");
    env.regs.write(CW_UNIT_RNG, RngControl, 32'h3, slverr);
    env.check(!slverr, "ranging CONTROL write refused");
    started = !slverr;
  endtask

  function bit all_assigned();
    foreach (env.onus[i]) if (env.onus[i].onu_id == cw_onu::Unassigned) return 0;
    return 1;
  endfunction

  // An ONU with its ID has taken its allocation and port IDs
  function void adopt(cw_onu onu);
    int id = onu.onu_id;
    foreach (onu_ids[i]) if (onu_ids[i] == id) return;
    ds_ports.push_back(12'h400 + id);
    onu_ids.push_back(id);
  endfunction

  // Waits until RANGED covers every ONU, and fails past the bound
  task activate();
    int bound = activation_bound();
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
    begin
      bit [31:0] counts[10];
      for (int i = 0; i < 10; i++) env.regs.read(CW_UNIT_RNG, 20'h080 + 4 * i, counts[i], slverr);
      $display(
          "activation: RESPONSES %0d DROPPED %0d RANGE_ERROR %0d RANGED %0d RANGE_RETRY %0d RANGE_FAILED %0d CORRECTIONS %0d STOPPED %0d LOSS_OF_BURST %0d QUIET_WINDOWS %0d",
          counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[7],
          counts[8], counts[9]);
    end
    foreach (env.onus[i])
    env.check(env.onus[i].windows != 0 && env.onus[i].windows_unannounced == 0, $sformatf(
              "%s: %0d of %0d quiet windows without a ranging parameters message ahead of them",
              env.onus[i].name, env.onus[i].windows_unannounced, env.onus[i].windows));
  endtask

  task check_onu_state(cw_onu onu, int expected_state);
    bit [31:0] status, eqd;
    bit slverr;
    longint expected_eqd = longint'(env.teqd) * CW_US_UNITS_PER_FRAME * 16
        - onu.round_trip(line_frame());
    env.regs.write(CW_UNIT_RNG, RngOnuSelect, onu.onu_id, slverr);
    wait_cycles(1000);
    env.regs.read(CW_UNIT_RNG, RngOnuStatus, status, slverr);
    env.check(!slverr && status[31] && status[2:0] == expected_state, $sformatf(
              "%s (ONU ID %0d): ONU_STATUS 0x%08h, state %0d expected", onu.name, onu.onu_id,
              status, expected_state));
    if (expected_state != 3) return;
    env.regs.read(CW_UNIT_RNG, RngOnuEqd, eqd, slverr);
    env.check(!slverr && longint'(eqd) - expected_eqd <= 24 && expected_eqd - longint'(eqd) <= 24,
              $sformatf(
              "%s: ONU_EQD %0d, round trip %0d gives %0d", onu.name, eqd,
              onu.round_trip(line_frame()), expected_eqd));
    env.check(onu.eqd_messages > 0 && onu.ranging_bursts > 0, $sformatf(
              "%s: %0d delay messages, %0d ranging bursts", onu.name, onu.eqd_messages,
              onu.ranging_bursts));
  endtask

  virtual task body();
    enable_ranging(ranging_started);
    provision();
    activate();
    env.check(all_assigned(), $sformatf("%0d of %0d ONUs got an ONU ID", onu_ids.size(), onu_count));
    begin
      int distinct[int];
      foreach (onu_ids[i]) distinct[onu_ids[i]] = 1;
      env.check(distinct.num() == onu_ids.size(), $sformatf("ONU IDs %p not distinct", onu_ids));
    end
    if (collide) begin
      env.check(env.rx.collided_bits > 0, "the two responses never overlapped");
      foreach (env.onus[i])
      env.check(env.onus[i].responses_sent >= 2, $sformatf(
                "%s answered %0d quiet windows, a collision needs a second",
                env.onus[i].name,
                env.onus[i].responses_sent
                ));
    end
    foreach (env.onus[i]) if (env.onus[i].onu_id != cw_onu::Unassigned) check_onu_state(env.onus[i], 3);

    // then traffic, both ways
    if (onu_ids.size() != 0) begin
      ds_frames = 8 * onu_ids.size();
      queue_ds_traffic(ds_frames);
      queue_us_traffic(us_frames);
      wait_frames(5);
    end
    check_discovery_events();
    env.check(count_discovery() >= onu_count, $sformatf(
              "%0d discovery responses reached the CPU for %0d ONUs", count_discovery(), onu_count));
  endtask

  // Each response event names the serial number, the delay the ONU drew and
  // the position the block measured: for a window that starts at the first
  // sub-window, the position is the delay plus the round trip.
  function void check_discovery_events();
    foreach (env.cpu.from_block[i]) begin
      cw_cpu_msg event_message = env.cpu.from_block[i];
      bit [63:0] serial = '0;
      int delay, position;
      bit known = 0;
      if (event_message.kind != CW_CPU_DISCOVERY) continue;
      for (int b = 0; b < 8; b++) serial = {serial[55:0], event_message.body[b]};
      delay = {event_message.body[8], event_message.body[9], event_message.body[10],
               event_message.body[11]};
      position = {event_message.body[16], event_message.body[17], event_message.body[18]};
      env.check(event_message.onu == 8'hff, $sformatf("discovery event %s", event_message.describe()));
      foreach (env.onus[o])
      foreach (env.onus[o].response_delays[r])
      if (!known && env.onus[o].serial == serial && env.onus[o].response_delays[r] == delay) begin
        longint trip = env.onus[o].response_round_trips[r];
        known = 1;
        env.check(position == delay + trip, $sformatf(
                  "%s: response position %0d bits, its delay %0d plus round trip %0d give %0d",
                  env.onus[o].name, position, delay, trip, delay + trip));
      end
      env.check(known, $sformatf("discovery event for serial 0x%016h with delay %0d", serial, delay));
    end
  endfunction

  function int count_discovery();
    count_discovery = 0;
    foreach (env.cpu.from_block[i])
    if (env.cpu.from_block[i].kind == CW_CPU_DISCOVERY) count_discovery++;
  endfunction

  // Grants exist only once ranging has put ONUs in operation
  virtual function void final_checks();
    if (us_frames > 0) env.check(env.scoreboard.us_delivered > 0, "no upstream frame delivered");
    if (ds_frames > 0) env.check(env.scoreboard.ds_delivered > 0, "no downstream frame delivered");
  endfunction

  // the allocator's reports and the aligner counts cover static grants only
  virtual task run();
    bit ready;
    start_watchers();
    setup();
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
    env.final_report(env.cycle);
    if (env.failed != 0) $fatal(1, "%s failed", name);
    $finish;
  endtask
endclass

// One ONU in operation drifts between map and burst: a step of 40 bits
// lands on bursts whose maps were already sent. Ranging must correct it
// before bursts overlap. A silent ONU is lost with its alarm, and then a
// step past the second threshold stops the other.
class cw_ctl_drift_test extends cw_ctl_activation_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    stretch_watchdog(160);
  endfunction

  virtual task body();
    cw_onu onu;
    bit [31:0] value;
    bit slverr;
    int corrections;
    enable_ranging(ranging_started);
    provision();
    activate();
    if (onu_ids.size() < 2) begin
      env.check(0, "drift test needs both ONUs in operation");
      return;
    end

    // discovery off, so that ONUs that are stopped or lost stay silent
    env.regs.write(CW_UNIT_RNG, RngControl, 32'h1, slverr);
    env.check(!slverr, "ranging CONTROL write refused");
    wait_frames(3);
    onu = env.onus[0];
    queue_us_traffic(us_frames);

    // A 40-bit step on frames whose maps the ONU already holds. The
    // filter needs about 30 frames to bring it under the threshold, taking
    // it off in steps that never overshoot.
    onu.step_frame = onu.parser.frame_counter;
    onu.step_bits  = 40;
    begin
      int previous = 40;
      bit overshoot = 0;
      for (int f = 0; f < 30; f++) begin
        int residual;
        wait_frames(1);
        residual = onu.arrival_offset(onu.parser.frame_counter + 2);
        if (residual > previous || residual < -8) overshoot = 1;
        previous = residual;
      end
      env.check(!overshoot, $sformatf("%s: a correction overshot, %0d bits off", onu.name,
                                      previous));
      env.check(previous <= 16, $sformatf(
                "%s still lands %0d bits off 30 frames after a 40-bit step", onu.name, previous));
    end
    env.regs.read(CW_UNIT_RNG, RngCorrections, value, slverr);
    env.check(!slverr && value >= 2, $sformatf("CORRECTIONS %0d after a 40-bit step", value));

    // the other ONU goes silent: loss of burst after LOB_COUNT missing bursts
    begin
      cw_onu silent = env.onus[1];
      for (int f = 0; f < 8; f++) begin
        cw_burst_fault fault = new;
        fault.frame = silent.parser.frame_counter + 1 + f - silent.first_frame;
        fault.burst_index = 0;
        fault.missing = 1;
        silent.faults.push_back(fault);
      end
      wait_frames(7);
      env.regs.read(CW_UNIT_GLOBAL, GlobalAlarm, value, slverr);
      env.check(!slverr && value[1], $sformatf("loss of burst alarm not set: ALARM 0x%02h", value));
      check_register(CW_UNIT_RNG, RngLossOfBurst, 1, "LOSS_OF_BURST");
      env.check(silent.deactivations == 1, $sformatf(
                "%s got %0d deactivate messages after going silent", silent.name,
                silent.deactivations));
      foreach (silent.faults[f]) silent.faults[f].applied = 1;
    end

    // A step past the second threshold stops the ONU at once. Bursts already
    // mapped still land 440 bits late, which no OLT can prevent, so this
    // comes last, once the silent ONU is lost and discovery is off, and no
    // other burst can be overlapped.
    onu.step_frame = onu.parser.frame_counter;
    onu.step_bits += 400;
    wait_frames(4);
    check_register(CW_UNIT_RNG, RngStopped, 1, "STOPPED");
    env.check(onu.deactivations == 1, $sformatf(
              "%s got %0d deactivate messages after a 400-bit step", onu.name, onu.deactivations));
  endtask

  virtual function void final_checks();
    env.check(env.rx.errors == 0, "bursts overlapped or windows were wrong during the drift");
  endfunction
endclass

// Reset in mid-traffic with every control unit busy, then each port used
// in the first cycle after ready, the CPU channel included; counters and
// message state start again from zero
class cw_ctl_reset_test extends cw_ctl_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void setup();
    super.setup();
    env.cpu.closed = 0;
  endfunction

  virtual task body();
    bit ready;
    bit slverr;
    bit [31:0] value;
    cw_cpu_msg message;
    queue_ds_traffic(ds_frames / 2);
    queue_us_traffic(us_frames / 2);
    message = new;
    message.kind = CW_CPU_SEND;
    message.onu = env.onus[0].onu_id;
    foreach (message.body[i]) message.body[i] = $urandom;
    message.body[1] = 8'h11;
    env.cpu.send(message);
    wait_frames(3);
    repeat ($urandom_range(999, 0)) @(posedge env.ds_vif.clk);

    env.throttle = 0;
    env.source.active = 0;
    while (env.source.busy) @(posedge env.ds_vif.clk);
    repeat (2000) if (env.cpu.busy) @(posedge env.ds_vif.clk);
    env.source.pending.delete();
    env.assert_reset($urandom_range(40, 2));
    map_check.reset();
    us_watch.reset();

    // a CPU message waits at the closed channel through the reset
    queue_ds_traffic(ds_frames / 2);
    env.source.active = 1;
    env.throttle = 1;
    env.sink.mode = cw_axis_sink::ModeAlways;
    message = new;
    message.kind = CW_CPU_SEND;
    message.onu = env.onus[0].onu_id;
    foreach (message.body[i]) message.body[i] = $urandom;
    message.body[1] = 8'h12;
    env.cpu.send(message);
    env.release_and_wait(ready);
    if (!ready) return;
    wait_cycles(200);
    env.check(env.cpu.sent == 2, $sformatf("%0d CPU transfers taken across the reset", env.cpu.sent
              ));

    // the counters start again after reset
    check_register(CW_UNIT_STAT, 20'h00000, 1, "statistics STATUS in the first ready cycles");
    env.configure();
    model_table();
    queue_us_traffic(us_frames / 2);
    wait_frames(run_frames);
    foreach (env.onus[0].allocs[a]) begin
      int port = env.onus[0].allocs[a].ports[0];
      longint unsigned count;
      read_counter(port_counter(port, PortUsFrames), count, slverr);
      env.check(!slverr && count == us_watch.frames[port], $sformatf(
                "US_FRAMES of port %0d is %0d after reset, %0d frames left since", port, count,
                us_watch.frames[port]));
    end
    env.check(env.onus[0].messages.size() == 1 && env.onus[0].messages[0].body[1] == 8'h12
              && env.onus[0].messages[0].seq() == 0 && env.onus[0].messages[0].body[3][0],
              $sformatf(
              "after reset the ONU should get the waiting message with sequence 0 and restart: %0d messages",
              env.onus[0].messages.size()
              ));
  endtask
endclass

function automatic cw_top_test cw_ctl_create(string test_name, cw_env test_env);
  case (test_name)
    "ctl_counters": begin
      cw_ctl_counters_test t = new(test_env, test_name);
      return t;
    end
    "ctl_alarms": begin
      cw_ctl_alarms_test t = new(test_env, test_name);
      return t;
    end
    "ctl_shadow": begin
      cw_ctl_shadow_test t = new(test_env, test_name);
      return t;
    end
    "ctl_crypt": begin
      cw_ctl_crypt_test t = new(test_env, test_name);
      return t;
    end
    "ctl_messages": begin
      cw_ctl_messages_test t = new(test_env, test_name);
      return t;
    end
    "ctl_activation", "ctl_activation_small", "ctl_collide": begin
      cw_ctl_activation_test t = new(test_env, test_name);
      return t;
    end
    "ctl_drift": begin
      cw_ctl_drift_test t = new(test_env, test_name);
      return t;
    end
    "ctl_reset": begin
      cw_ctl_reset_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction

`include "tests/cw_cov_tests.svh"
