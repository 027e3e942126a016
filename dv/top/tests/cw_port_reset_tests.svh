// Resets in mid-transfer per port, pad bytes at 25 Gb/s, the last lane of a TC frame, an ONU disabled while lost

typedef class cw_port_reset_test;
typedef class cw_pad_bytes_test;
typedef class cw_lob_disable_test;
typedef class cw_last_lane_test;

// rst_n lands while one port has a transfer open, first with the rest of the
// block quiet and then in mid-traffic. From the reset to the first ready
// cycle no port may open, and in that cycle the fabric, the CPU channel and
// APB each start an access that must be taken normally.
class cw_port_reset_test extends cw_top_test;
  localparam bit [19:0] GlobalId = 20'h000;
  localparam bit [19:0] GlobalStatus = 20'h004;
  localparam bit [19:0] GlobalAlarmMask = 20'h024;
  localparam bit [7:0] CutType = 8'h21;
  localparam bit [7:0] FirstType = 8'h22;
  localparam bit [7:0] EarlyType = 8'h24;
  localparam bit [7:0] IdleOnu = 3;

  string port;
  bit closing;
  int unsigned opened[string];
  int unsigned resets;

  // cycle at which the first ready cycle began, and what each port did in it
  longint unsigned rise_cycle;
  bit first_ds_taken;
  bit first_cpu_taken;
  bit first_cpu_ready;
  int unsigned flag_before_rise;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    port = test_name.substr(11, test_name.len() - 1);
    ds_frames = 20;
    us_frames = 4;
    run_frames = 3;
  endfunction

  virtual function void setup();
    super.setup();
    env.cpu.closed = 0;
    if (port == "ser") env.ser.bursty = 1;
  endfunction

  // Every output that opens a transfer must stay low from the falling edge of
  // rst_n to the first ready cycle; PREADY only while rst_n is low, because
  // an access during initialization completes with PSLVERR
  function void note_open(string name, logic value);
    if (value !== 1'b0) begin
      if (!opened.exists(name)) opened[name] = 0;
      opened[name]++;
    end
  endfunction

  task watch_closed();
    forever begin
      @(posedge env.ds_vif.clk);
      if (!closing) continue;
      note_open("s_ds_tready", env.ds_vif.tready);
      note_open("s_cpu_tready", env.cpu_vif.s_tready);
      note_open("m_us_tvalid", env.us_vif.tvalid);
      note_open("m_cpu_tvalid", env.cpu_vif.m_tvalid);
      note_open("ser_valid", env.ser_vif.valid);
      note_open("win_valid", env.rx_vif.win_valid);
      if (env.reset_vif.rst_n !== 1'b1) note_open("pready", env.apb_vif.pready);
      if (tb_top.u_olt.u_reg.reg_ready_q === 1'b1) flag_before_rise++;
    end
  endtask

  // The caller decides the cycle: rst_n falls right after this edge. APB is
  // left as it is, so that an access can run into the reset.
  task hit_reset(int hold_cycles);
    $display("port reset %0d (%s): rst_n falls after a cycle with s_ds_tvalid %b, m_us_tvalid %b m_us_tready %b, s_cpu_tvalid %b, m_cpu_tvalid %b, psel %b penable %b, rx_valid %b, ser_valid %b ser_ready %b",
             resets + 1, port, env.ds_vif.tvalid, env.us_vif.tvalid, env.us_vif.tready,
             env.cpu_vif.s_tvalid, env.cpu_vif.m_tvalid, env.apb_vif.psel, env.apb_vif.penable,
             env.rx_vif.rx_valid, env.ser_vif.valid, env.ser_vif.ready);
    env.reset_vif.rst_n <= 0;
    env.ser.in_reset = 1;
    resets++;
    @(posedge env.ds_vif.clk);
    closing = 1;
    env.scoreboard.reset();
    env.ser.reset();
    env.rx.reset();
    env.grant_model.reset();
    foreach (env.onus[i]) env.onus[i].reset();
    env.cpu.reset();
    env.ds_monitor.reset();
    env.us_monitor.reset();
    map_check.reset();
    repeat (hold_cycles) @(posedge env.ds_vif.clk);
  endtask

  // A frame and a CPU transfer wait at the closed ports through the reset
  function void offer_first_transfers();
    cw_eth_frame frame = new;
    cw_cpu_msg message = new;
    frame.id = ds_next_id++;
    frame.fill($urandom_range(1500, 64), ds_ports[1]);
    env.source.pending.push_back(frame);
    env.source.active = 1;
    message.kind = CW_CPU_SEND;
    message.onu = env.onus[0].onu_id;
    foreach (message.body[i]) message.body[i] = $urandom;
    message.body[1] = FirstType;
    env.cpu.send(message);
  endfunction

  // Release, then wait for s_ds_tready. In the cycle it rises an APB read of
  // ID begins, and the waiting beat and CPU header must be taken at once.
  task reopen(output bit ready);
    longint unsigned release_cycle;
    bit [31:0] value;
    bit slverr;
    ready = 0;
    env.reset_vif.rst_n <= 1;
    @(posedge env.ds_vif.clk);
    env.ser.in_reset = 0;
    release_cycle = env.cycle;
    while (port == "apb" && !apb_cut_done && env.cycle - release_cycle < 64)
      @(posedge env.ds_vif.clk);
    env.regs.read(CW_UNIT_GLOBAL, GlobalId, value, slverr);
    if (env.ds_vif.tready !== 1'b1)
      env.check(slverr && value == 0, $sformatf(
                "ID read during initialization answered 0x%08h, PSLVERR %b", value, slverr));

    while (env.ds_vif.tready !== 1'b1 && env.cycle - release_cycle <= 2 * CW_INIT_CYCLES_MAX)
      @(env.ds_vif.tready or posedge env.ds_vif.clk);
    if (env.ds_vif.tready !== 1'b1) begin
      env.check(0, "s_ds_tready never rose after the reset");
      return;
    end
    closing = 0;
    rise_cycle = env.cycle;
    fork
      begin
        @(posedge env.ds_vif.clk);
        first_ds_taken  = env.ds_vif.tvalid === 1'b1 && env.ds_vif.tready === 1'b1;
        first_cpu_ready = env.cpu_vif.s_tready === 1'b1;
        first_cpu_taken = env.cpu_vif.s_tvalid === 1'b1 && first_cpu_ready;
        // The ready flag behind STATUS is read here for the log only, to
        // show that the APB setup phase fell in its first cycle
        $display("port reset %0d: first ready cycle has psel %b penable %b, ready flag %b (%0d cycles before)",
                 resets, env.apb_vif.psel, env.apb_vif.penable, tb_top.u_olt.u_reg.reg_ready_q,
                 flag_before_rise);
        flag_before_rise = 0;
      end
    join_none
    env.regs.read(CW_UNIT_GLOBAL, GlobalId, value, slverr);
    $display("port reset %0d: ready %0d cycles after the release, first APB setup phase in that cycle",
             resets, rise_cycle - release_cycle);
    env.check(rise_cycle - release_cycle <= CW_INIT_CYCLES_MAX + 1, $sformatf(
              "ready %0d cycles after the release", rise_cycle - release_cycle));
    env.check(!slverr && value == 32'h4357_0100, $sformatf(
              "ID read begun in the first ready cycle answered 0x%08h, PSLVERR %b", value, slverr));
    env.check(first_ds_taken, "beat offered at s_ds not taken in the first ready cycle");
    env.check(first_cpu_ready && first_cpu_taken, $sformatf(
              "CPU header not taken in the first ready cycle (s_cpu_tready %b)", first_cpu_ready));
    env.regs.read(CW_UNIT_GLOBAL, GlobalStatus, value, slverr);
    env.check(!slverr && value[0], $sformatf("STATUS 0x%08h after the first ready cycle", value));
    foreach (opened[name])
      env.check(0, $sformatf("%s high in %0d cycles between rst_n and ready (reset %0d)", name,
                             opened[name], resets));
    opened.delete();
    ready = 1;
  endtask

  // Traffic on every port, so that the reset finds the block busy
  task start_traffic();
    cw_cpu_msg message = new;
    env.throttle = 1;
    env.source.active = 1;
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    message.kind = CW_CPU_SEND;
    message.onu = env.onus[0].onu_id;
    foreach (message.body[i]) message.body[i] = $urandom;
    message.body[1] = EarlyType;
    env.cpu.send(message);
    wait_frames(1);
  endtask

  // Five messages for an ONU ID that no ONU holds: four fill its queue, and
  // the fifth is refused with a 0x83 event
  function void fill_idle_queue();
    for (int i = 0; i < 5; i++) begin
      cw_cpu_msg message = new;
      message.kind = CW_CPU_SEND;
      message.onu = IdleOnu;
      message.body[1] = 8'h23;
      env.cpu.send(message);
    end
  endfunction

  function int idle_events(int from, bit refused_only = 0);
    int count = 0;
    for (int i = from; i < env.cpu.from_block.size(); i++)
    if (env.cpu.from_block[i].onu == IdleOnu
        && (!refused_only || env.cpu.from_block[i].kind == CW_CPU_REFUSED))
      count++;
    return count;
  endfunction

  // A master output held high for some cycles before the reset
  task wait_offered(string which, int hold);
    int waited = 0;
    int held = 0;
    while (held < hold && waited < 3 * CW_FRAME_CYCLES) begin
      logic value;
      @(posedge env.ds_vif.clk);
      waited++;
      value = which == "m_us_tvalid" ? env.us_vif.tvalid : env.cpu_vif.m_tvalid;
      held  = value === 1'b1 ? held + 1 : 0;
    end
    env.check(held >= hold, $sformatf("%s never offered before the reset", which));
  endtask

  // The port's own transfer, with rst_n falling in the middle of it
  bit apb_cut_done;
  bit apb_cut_slverr;

  task reset_in_port(bit busy);
    int hold = $urandom_range(30, 4);
    case (port)
      "ds": begin
        cw_eth_frame frame = new;
        env.throttle = 0;
        env.source.active = 0;
        while (env.source.busy) @(posedge env.ds_vif.clk);
        env.source.gap_percent = 0;
        frame.id = ds_next_id++;
        frame.fill(CW_FRAME_MAX_BYTES, ds_ports[0]);
        env.source.pending.push_front(frame);
        env.source.active = 1;
        while (env.ds_monitor.bytes.size() < 320) @(posedge env.ds_vif.clk);
        do @(posedge env.ds_vif.clk); while (env.ds_vif.tvalid !== 1'b1);
        hit_reset(hold);
        env.source.gap_percent = 20;
      end
      "us": begin
        env.sink.mode = cw_axis_sink::ModeRandom;
        env.sink.ready_percent = 0;
        if (!busy) queue_us_traffic(2);
        wait_offered("m_us_tvalid", 8);
        hit_reset(hold);
        env.sink.mode = cw_axis_sink::ModeAlways;
      end
      "cpu_in": begin
        cw_cpu_msg message = new;
        int beats = 0;
        message.kind = CW_CPU_SEND;
        message.onu = env.onus[0].onu_id;
        foreach (message.body[i]) message.body[i] = $urandom;
        message.body[1] = CutType;
        env.cpu.send(message);
        while (env.cpu.to_block.size() != 0) @(posedge env.ds_vif.clk);
        while (beats < 3) begin
          @(posedge env.ds_vif.clk);
          if (env.cpu_vif.s_tvalid === 1'b1 && env.cpu_vif.s_tready === 1'b1) beats++;
        end
        while (env.cpu_vif.s_tvalid !== 1'b1) @(posedge env.ds_vif.clk);
        hit_reset(hold);
      end
      "cpu_out": begin
        env.cpu.ready_percent = 0;
        fill_idle_queue();
        wait_offered("m_cpu_tvalid", 8);
        hit_reset(hold);
      end
      "apb": begin
        apb_cut_done = 0;
        fork
          begin
            bit [31:0] unused;
            bit slverr;
            env.apb.access(1, cw_regs::address(CW_UNIT_GLOBAL, GlobalAlarmMask), 32'hff, unused,
                           slverr);
            apb_cut_slverr = slverr;
            apb_cut_done = 1;
          end
        join_none
        // The agent counts the reset cycles against the 16-cycle PREADY
        // bound, so this reset is kept short.
        @(posedge env.ds_vif.clk);
        hit_reset($urandom_range(6, 2));
      end
      "rx": begin
        int words = 0;
        while (words < 4) begin
          @(posedge env.ds_vif.clk);
          if (env.rx_vif.rx_valid === 1'b1) words = env.rx_vif.rx_start === 1'b1 ? 1 : words + 1;
        end
        while (env.rx_vif.rx_valid !== 1'b1) @(posedge env.ds_vif.clk);
        hit_reset(hold);
      end
      "ser": begin
        // a gap of the bursty pattern keeps ready low over the falling edge
        do @(posedge env.ds_vif.clk);
        while (!(env.ser.started && env.ser_vif.valid === 1'b1 && env.ser_vif.ready === 1'b0
                 && env.ser.gap >= 3));
        hit_reset(hold);
      end
      default: $fatal(1, "no port named %s", port);
    endcase
  endtask

  // What each port must show once the block is ready again
  int events_at_reset;

  task check_after(bit busy);
    bit [31:0] value;
    bit slverr;
    case (port)
      "apb": begin
        env.check(apb_cut_done && apb_cut_slverr,
                  "APB write cut by rst_n completed without PSLVERR");
        env.regs.read(CW_UNIT_GLOBAL, GlobalAlarmMask, value, slverr);
        env.check(!slverr && value == 0, $sformatf(
                  "ALARM_MASK reads 0x%02h after a write cut by the reset, reset value 0", value));
      end
      "rx": begin
        bit [19:0] counters[5] = '{20'h010, 20'h014, 20'h018, 20'h024, 20'h02C};
        foreach (counters[i]) begin
          env.regs.read(CW_UNIT_USA, counters[i], value, slverr);
          env.check(!slverr && value == 0, $sformatf(
                    "aligner counter 0x%03h reads %0d after a reset inside a burst", counters[i], value));
        end
      end
      "cpu_out": begin
        int from = env.cpu.from_block.size();
        env.cpu.ready_percent = 100;
        repeat (3000) @(posedge env.ds_vif.clk);
        env.check(idle_events(from) == 0, $sformatf(
                  "%0d transfers for ONU %0d after the reset, before any new refusal",
                  idle_events(from), IdleOnu));
        fill_idle_queue();
        repeat (3000) @(posedge env.ds_vif.clk);
        env.check(idle_events(from) == 1 && idle_events(from, 1) == 1,
                  $sformatf("%0d transfers for ONU %0d after a new refusal, expected one 0x83",
                            idle_events(from), IdleOnu));
      end
      default: ;
    endcase
  endtask

  task one_reset(bit busy);
    bit ready;
    if (busy) start_traffic();
    else begin
      env.throttle = 0;
      env.source.active = 0;
      while (env.source.busy) @(posedge env.ds_vif.clk);
    end
    reset_in_port(busy);
    offer_first_transfers();
    reopen(ready);
    if (!ready) return;
    check_after(busy);
    env.throttle = 1;
    env.configure();
    model_table();
  endtask

  virtual task body();
    fork
      watch_closed();
    join_none
    wait_frames(2);
    one_reset(0);
    wait_frames(2);
    one_reset(1);
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(run_frames);
  endtask

  // The transfer cut by the reset never reaches the ONU; the one taken in
  // the first ready cycle does, as the first message of a restarted sequence
  virtual function void final_checks();
    cw_onu onu = env.onus[0];
    int first = 0;
    super.final_checks();
    foreach (onu.messages[i]) begin
      env.check(!(onu.messages[i].body[1] inside {CutType, EarlyType}), $sformatf(
                "message of type 0x%02h from before the reset reached the ONU",
                onu.messages[i].body[1]));
      if (onu.messages[i].body[1] == FirstType) first++;
    end
    env.check(first == 1 && onu.messages.size() != 0 && onu.messages[0].body[1] == FirstType
              && onu.messages[0].seq() == 0 && onu.messages[0].body[3][0], $sformatf(
              "the ONU got %0d messages, %0d of them the first transfer after the reset; expected it once, with sequence 0 and restart",
              onu.messages.size(), first));
    env.check(resets == 2, $sformatf("%0d resets made, 2 planned", resets));
  endfunction
endclass

// Grants whose coded length leaves 0, 1, 2 and 4 pad bytes at 25 Gb/s. At
// 10 Gb/s a unit is 2 bytes and every coded length is even, so no pad byte
// is ever needed there.
class cw_pad_bytes_test extends cw_top_test;
  int sizes[4] = '{196, 199, 197, 198};
  cw_onu pad_onus[$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 20;
    us_frames = 6;
    us_max_length = 1500;
  endfunction

  // information bytes: burst header, allocation header and payload
  static function int coded_bytes(int size, bit rate);
    int info = 16 + 8 * size;
    int codewords = (info + CW_INFO_BYTES - 1) / CW_INFO_BYTES;
    int unit_bytes = rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
    int coded = info + CW_PARITY_BYTES * codewords;
    return (coded + unit_bytes - 1) / unit_bytes * unit_bytes;
  endfunction

  virtual function void setup();
    super.setup();
    foreach (sizes[i]) begin
      cw_onu_setup onu = new;
      cw_grant_setup grant = new;
      onu.onu_id = 8 + i;
      onu.rate = CW_RATE_25G;
      onu.guard_units = 64;
      onu.allocs = '{12'h050 + i};
      onu.us_ports = '{12'h350 + i};
      pad_onus.push_back(env.add_onu(onu));
      grant.alloc = 12'h050 + i;
      grant.onu_id = onu.onu_id;
      grant.size = sizes[i];
      env.grants.push_back(grant);
    end
  endfunction

  virtual function void final_checks();
    int expected_pad[4] = '{0, 1, 2, 4};
    super.final_checks();
    foreach (pad_onus[i]) begin
      cw_onu onu = pad_onus[i];
      int length = coded_bytes(sizes[i], CW_RATE_25G);
      int pad = length - (16 + 8 * sizes[i] + CW_PARITY_BYTES);
      int port = 12'h350 + i;
      int delivered = 0;
      env.check(pad == expected_pad[i], $sformatf("size %0d gives %0d pad bytes", sizes[i], pad));
      env.check(onu.bursts_sent > 2 && onu.shortest_burst == length && onu.cover_pad == pad,
                $sformatf("%s: %0d bursts, shortest %0d bytes with %0d pad bytes; expected %0d and %0d",
                          onu.name, onu.bursts_sent, onu.shortest_burst, onu.cover_pad, length, pad));
      if (env.scoreboard.us_port_good.exists(port)) delivered = env.scoreboard.us_port_good[port];
      env.check(delivered > 0, $sformatf("no frame of port %0d delivered from %0d-pad bursts", port,
                                         pad));
      $display("upstream: %s sends %0d-byte bursts with %0d pad bytes, %0d frames of port 0x%03h delivered",
               onu.name, length, pad, delivered, port);
    end
  endfunction
endclass

// One ranged ONU goes dark until loss of burst and loss of signal. Both
// alarms are held masked, then unmasked, and survive a clear while raised.
// The lost ONU is disabled, and enabling it frees the ID, which takes loss
// of burst down, so its clear then holds.
class cw_lob_disable_test extends cw_closes_ranged_test;
  localparam bit [19:0] RngOnuCommand = 20'h03C;
  localparam bit [19:0] RngCommandStatus = 20'h040;
  localparam bit [19:0] GlobalAlarm = 20'h020;
  localparam bit [19:0] GlobalAlarmMask = 20'h024;
  localparam bit [19:0] GlobalAlarmStatus = 20'h028;
  localparam int StateFree = 0;
  localparam int StateLost = 4;
  localparam int StateDisabled = 5;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 4;
    if (tb_top.watchdog_cycles < 100 * CW_FRAME_CYCLES)
      tb_top.watchdog_cycles = 100 * CW_FRAME_CYCLES;
  endfunction

  task read_status(int onu_id, output bit [31:0] value);
    bit slverr;
    env.regs.write(CW_UNIT_RNG, RngOnuSelect, onu_id, slverr);
    repeat (1000) @(posedge env.ds_vif.clk);
    env.regs.read(CW_UNIT_RNG, RngOnuStatus, value, slverr);
    env.check(!slverr && value[31], $sformatf("ONU_STATUS 0x%08h without a snapshot", value));
  endtask

  task read_global(bit [19:0] offset, output bit [31:0] value);
    bit slverr;
    env.regs.read(CW_UNIT_GLOBAL, offset, value, slverr);
    env.check(!slverr, $sformatf("global register 0x%03h refused", offset));
  endtask

  task check_irq(bit expected, string when);
    @(posedge env.apb_vif.clk);
    env.check(env.apb_vif.irq === expected, $sformatf("irq %b %s", env.apb_vif.irq, when));
  endtask

  task command(int onu_id, int code, string what);
    bit [31:0] value;
    bit slverr;
    int polls = 0;
    env.regs.write(CW_UNIT_RNG, RngOnuCommand, {22'd0, code[1:0], onu_id[7:0]}, slverr);
    env.check(!slverr, $sformatf("%s command refused", what));
    do begin
      repeat (200) @(posedge env.ds_vif.clk);
      env.regs.read(CW_UNIT_RNG, RngCommandStatus, value, slverr);
      polls++;
    end while (value[0] && polls < 50);
    env.check(!slverr && !value[0], $sformatf("%s command still waiting", what));
  endtask

  virtual task body();
    bit ranged;
    bit [31:0] value;
    bit slverr;
    cw_onu onu = env.onus[0];
    int onu_id;
    int waited = 0;
    enable_ranging();
    provision();
    activate(ranged);
    if (!ranged) return;
    onu_id = onu.onu_id;
    queue_us_traffic(us_frames);
    wait_frames(3);
    read_global(GlobalAlarm, value);
    env.check(value == 0, $sformatf("ALARM 0x%02h with the ONU in operation", value));

    // dark from the next frame on, every frame to the end of the test
    for (int f = 0; f < 40; f++) begin
      cw_burst_fault fault = new;
      fault.frame = onu.parser.frame_counter + 1 + f - onu.first_frame;
      fault.burst_index = 0;
      fault.missing = 1;
      fault.expect_loss = 1;
      onu.faults.push_back(fault);
    end
    foreach (onu.allocs[a])
    foreach (onu.allocs[a].frames[i]) onu.allocs[a].frames[i].at_risk = 1;
    do begin
      wait_frames(1);
      read_global(GlobalAlarm, value);
      waited++;
    end while (!value[1] && waited < 10);
    env.check(value[1], $sformatf("loss of burst alarm not set after %0d dark frames", waited));
    read_status(onu_id, value);
    foreach (onu.allocs[a]) begin
      onu.allocs[a].frames.delete();
      onu.allocs[a].head_offset = 0;
    end
    env.check(value[2:0] == StateLost && value[4], $sformatf(
              "ONU %0d status 0x%08h after loss of burst, expected lost with its alarm", onu_id,
              value));

    // The only ONU is dark, so loss of signal follows after LOS_FRAMES (reset
    // 4) dark periods and stays, since no window is due once the ONU is lost
    wait_frames(2);
    env.regs.read(CW_UNIT_STAT, 20'h00008, value, slverr);
    env.check(!slverr && value[0], $sformatf("LOS_STATUS 0x%04h with the only ONU dark", value));

    // held masked, then unmasked, and a clear while raised does not hold
    check_irq(0, "with loss of burst and loss of signal set and masked");
    read_global(GlobalAlarmStatus, value);
    env.check(value[1:0] == 2'b11, $sformatf("ALARM_STATUS 0x%02h while the ONU is lost", value));
    read_global(GlobalAlarm, value);
    env.check(value[1:0] == 2'b11, $sformatf("ALARM 0x%02h while the ONU is lost", value));
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h2, slverr);
    env.check(!slverr, "ALARM_MASK write refused");
    check_irq(1, "with loss of burst unmasked while raised");
    $display("alarms: loss of burst held with its mask set, irq high");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h2, slverr);
    read_global(GlobalAlarm, value);
    env.check(value[1], "loss of burst cleared while the ONU is still lost");
    check_irq(1, "after a clear while loss of burst is raised");

    // disabled while lost
    command(onu_id, 1, "disable");
    read_status(onu_id, value);
    env.check(value[2:0] == StateDisabled, $sformatf(
              "ONU %0d status 0x%08h after disable, expected disabled", onu_id, value));
    $display("activation: ONU %0d disabled while lost, ONU_STATUS 0x%08h", onu_id, value);
    wait_frames(3);
    env.check(onu.disabled, "no disable message for the serial number of the lost ONU");

    // enabled again: the ID is free, so the alarm is down and a clear holds
    command(onu_id, 2, "enable");
    read_status(onu_id, value);
    env.check(value[2:0] == StateFree && !value[4], $sformatf(
              "ONU %0d status 0x%08h after enable, expected free without alarm", onu_id, value));
    wait_frames(3);
    env.check(!onu.disabled, "no enable message for the serial number");
    read_global(GlobalAlarmStatus, value);
    env.check(!value[1], $sformatf("ALARM_STATUS 0x%02h with no ONU lost", value));
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h2, slverr);
    read_global(GlobalAlarm, value);
    env.check(!value[1], "loss of burst still set after its clear");
    check_irq(0, "after the loss of burst clear");
    env.regs.read(CW_UNIT_RNG, RngLossOfBurst, value, slverr);
    env.check(!slverr && value == 1, $sformatf("LOSS_OF_BURST %0d, expected 1", value));

    // loss of signal unmasked while held, and a clear does not hold either
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h1, slverr);
    check_irq(1, "with loss of signal unmasked while raised");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h1, slverr);
    read_global(GlobalAlarm, value);
    env.check(value[0], "loss of signal cleared while no burst is found");
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h0, slverr);
    check_irq(0, "with every alarm masked again");
    foreach (onu.faults[f]) onu.faults[f].applied = 1;
  endtask

  virtual task check_more();
  endtask
endclass

// Back-to-back 64-byte frames (72 bytes encapsulated) on one port ID. With
// two map structures and no message the payload partition is 659,560 bytes,
// so the bytes left after the last whole frame of a TC frame step by 32
// modulo 72 from frame to frame and come to exactly 8 within nine frames.
// Those 8 bytes can only hold an idle header of length 0.
class cw_last_lane_test extends cw_top_test;
  localparam int Batch = 4000;
  localparam int MaxFrames = 16;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
    drain_frames = 2;
  endfunction

  virtual function void setup();
    super.setup();
    env.grants[1].bursts = 1;
    env.source.gap_percent = 0;
  endfunction

  function void queue_short_frames(int count);
    for (int i = 0; i < count; i++) begin
      cw_eth_frame frame = new;
      frame.id = ds_next_id++;
      frame.fill(CW_FRAME_MIN_BYTES, ds_ports[0]);
      env.source.pending.push_back(frame);
    end
  endfunction

  virtual task body();
    cw_ds_parser parser = env.onus[0].parser;
    longint unsigned start = parser.frames_seen;
    while (parser.last_lane_idles == 0 && parser.frames_seen < start + MaxFrames) begin
      if (env.source.pending.size() < Batch) queue_short_frames(Batch);
      repeat (1000) @(posedge env.ds_vif.clk);
    end
    env.source.pending.delete();
    if (parser.last_lane_idles != 0)
      $display("downstream: TC frame %0d ends in an idle header of length 0 right after a whole frame, %0d frames after the traffic started",
               parser.last_lane_idle_frame, parser.frames_seen - start);
    env.check(parser.last_lane_idles != 0, $sformatf(
              "no TC frame ended 8 bytes after a whole frame in %0d frames", MaxFrames));
  endtask

  virtual function void final_checks();
    super.final_checks();
    env.check(env.scoreboard.ds_accepted_frames > 10000 && env.onus[0].parser.errors == 0,
              $sformatf("%0d short frames accepted, %0d line errors",
                        env.scoreboard.ds_accepted_frames, env.onus[0].parser.errors));
  endfunction
endclass

function automatic cw_top_test cw_port_reset_create(string test_name, cw_env test_env);
  case (test_name)
    "port_reset_ds", "port_reset_us", "port_reset_cpu_in", "port_reset_cpu_out", "port_reset_apb",
        "port_reset_rx", "port_reset_ser": begin
      cw_port_reset_test t = new(test_env, test_name);
      return t;
    end
    "pad_bytes": begin
      cw_pad_bytes_test t = new(test_env, test_name);
      return t;
    end
    "last_lane": begin
      cw_last_lane_test t = new(test_env, test_name);
      return t;
    end
    "lob_disable": begin
      cw_lob_disable_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
