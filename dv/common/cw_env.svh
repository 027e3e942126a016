// Top-level environment: every agent and model around one cw_olt

class cw_onu_setup;
  int onu_id;
  bit rate;
  int distance_cycles = 2000;
  int preamble_bytes = 16;
  int guard_units = 32;
  bit map_ports = 1;
  real drift_bits_per_frame = 0.0;
  // message slot every this many frames, 0 for none
  int msg_period;
  bit [11:0] allocs[$];
  bit [11:0] us_ports[$];
  bit [11:0] ds_ports[$];
endclass

class cw_grant_setup;
  bit [11:0] alloc;
  int onu_id;
  int unsigned size;
  int bursts = 1;
endclass

class cw_env;
  virtual cw_axis_if ds_vif;
  virtual cw_axis_if us_vif;
  virtual cw_ser_if ser_vif;
  virtual cw_rx_if rx_vif;
  virtual cw_apb_if apb_vif;
  virtual cw_cpu_if cpu_vif;
  virtual cw_reset_if reset_vif;

  cw_axis_source source;
  cw_axis_monitor ds_monitor;
  cw_axis_sink sink;
  cw_axis_monitor us_monitor;
  cw_ser_model ser;
  cw_rx_model rx;
  cw_apb_agent apb;
  cw_cpu_agent cpu;
  cw_scoreboard scoreboard;
  cw_regs regs;
  cw_cw_dump dump;
  cw_onu onus[$];
  cw_onu_setup onu_setups[$];
  cw_grant_setup grants[$];
  cw_grant_model grant_model;

  int teqd = 1;
  // aligner MARGIN, which the window check needs
  int usa_margin = 32;
  bit hard_receiver;
  bit [31:0] pon_id;
  bit [7:0] profile;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  longint unsigned release_cycle;
  longint unsigned ready_cycle;
  longint unsigned first_open_cycle;
  longint unsigned last_closed_cycle;
  bit in_init;

  function new(virtual cw_axis_if ds, virtual cw_axis_if us, virtual cw_ser_if ser_port,
               virtual cw_rx_if rx_port, virtual cw_apb_if apb_port, virtual cw_cpu_if cpu_port,
               virtual cw_reset_if reset_port, string dump_path);
    ds_vif = ds;
    us_vif = us;
    ser_vif = ser_port;
    rx_vif = rx_port;
    apb_vif = apb_port;
    cpu_vif = cpu_port;
    reset_vif = reset_port;
    scoreboard = new;
    source = new(ds);
    ds_monitor = new("fabric downstream", ds, 0);
    ds_monitor.scoreboard = scoreboard;
    sink = new(us);
    us_monitor = new("fabric upstream", us, 1);
    us_monitor.scoreboard = scoreboard;
    ser = new(ser_port);
    rx = new(rx_port);
    apb = new(apb_port);
    cpu = new(cpu_port);
    regs = new(apb);
    dump = new(dump_path);
    begin
      `CW_KEEP_RANDOM_BEGIN
      grant_model = new;
      grant_model.rx = rx;
      `CW_KEEP_RANDOM_END
    end
  endfunction

  function void set_build(int onu_count, int alloc_count);
    grant_model.onu_count = onu_count;
    grant_model.alloc_count = alloc_count;
  endfunction

  function void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 20) $error("test: %s", text);
    end
  endfunction

  function cw_onu add_onu(cw_onu_setup setup);
    cw_onu onu = new($sformatf("onu%0d", setup.onu_id), setup.onu_id, setup.rate);
    onu.distance_cycles = setup.distance_cycles;
    onu.preamble_bytes  = setup.preamble_bytes;
    if (setup.rate) rx.guard_bits_25g = setup.guard_units * 8 * CW_US_BYTES_PER_UNIT_25G;
    else rx.guard_bits_10g = setup.guard_units * 8 * CW_US_BYTES_PER_UNIT_10G;
    onu.drift_bits_per_frame = setup.drift_bits_per_frame;
    foreach (setup.allocs[i]) onu.add_alloc(setup.allocs[i], setup.us_ports[i]);
    foreach (setup.ds_ports[i]) onu.own_port(setup.ds_ports[i]);
    onu.rx = rx;
    onu.verbose = $test$plusargs("VERBOSE");
    rx.verbose = onu.verbose;
    onu.scoreboard = scoreboard;
    onu.dump = dump;
    if (onus.size() == 0) begin
      onu.parser.dump = dump;
      scoreboard.idle_watcher = setup.onu_id;
    end
    ser.listeners.push_back(onu.parser);
    onus.push_back(onu);
    onu_setups.push_back(setup);
    return onu;
  endfunction

  // Port states while the block initializes, one cycle at a time
  task watch_ports();
    forever begin
      @(posedge ds_vif.clk);
      cycle++;
      watch_for_grants();
      if (reset_vif.rst_n !== 1'b1) continue;
      if (ds_vif.tready === 1'b1 || us_vif.tvalid === 1'b1 || ser_vif.valid === 1'b1
          || rx_vif.win_valid === 1'b1 || cpu_vif.s_tready === 1'b1
          || cpu_vif.m_tvalid === 1'b1) begin
        if (first_open_cycle == 0) first_open_cycle = cycle;
      end
    end
  endtask

  // Offer downstream frames only while the model's buffer is a quarter empty, so
  // that no frame meets the admission limits unless a test wants it to
  bit throttle = 1;

  task throttle_source();
    forever begin
      @(posedge ds_vif.clk);
      if (throttle) source.active = scoreboard.ds_cells_used < scoreboard.ds_buffer_cells * 3 / 4;
    end
  endtask

  // The grant model takes every APB write the block accepted and the cycle
  // of every frame sync. Frame N starts in serializer word N x 39,062.5.
  // This runs inside watch_ports rather than in a thread of its own, because
  // one more thread would reseed every agent forked after it.
  longint unsigned grant_access_cycle;
  longint unsigned grant_words;
  longint unsigned grant_next_frame;
  bit grant_in_access;

  function void watch_for_grants();
    if (reset_vif.rst_n !== 1'b1) begin
      grant_words = 0;
      grant_next_frame = 0;
      grant_in_access = 0;
      return;
    end
    if (ser_vif.valid === 1'b1 && ser_vif.ready === 1'b1) begin
      if (grant_words == grant_next_frame * CW_PHY_FRAME_BYTES / 20) begin
        grant_model.sync_seen(ser.cycle);
        grant_next_frame++;
      end
      grant_words++;
    end
    if (apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1) begin
      if (!grant_in_access) grant_access_cycle = ser.cycle;
      grant_in_access = 1;
      if (apb_vif.pready === 1'b1) begin
        grant_in_access = 0;
        if (apb_vif.pwrite && apb_vif.pslverr !== 1'b1)
          grant_model.apb_write(apb_vif.paddr, apb_vif.pwdata, grant_access_cycle);
      end
    end
  endfunction

  task start_agents();
    if (onus.size() != 0 && onus[0].parser.map_check != null)
      onus[0].parser.map_check.grant_model = grant_model;
    fork
      throttle_source();
      watch_ports();
      source.run();
      ds_monitor.run();
      sink.run();
      us_monitor.run();
      ser.run();
      rx.monitor_windows();
      rx.deliver();
      cpu.run();
      t0_watch();
    join_none
  endtask

  task t0_watch();
    forever begin
      @(posedge ser_vif.clk);
      if (ser.started && !rx.t0_known) rx.set_t0(ser.t0_cycle);
    end
  endtask

  // Everything inside the block and on the line is lost with a reset
  task assert_reset(int hold_cycles = 20);
    apb.idle();
    reset_vif.rst_n <= 0;
    @(posedge ds_vif.clk);
    scoreboard.reset();
    ser.reset();
    rx.reset();
    grant_model.reset();
    foreach (onus[i]) onus[i].reset();
    cpu.reset();
    ds_monitor.reset();
    us_monitor.reset();
    repeat (hold_cycles) @(posedge ds_vif.clk);
  endtask

  task reset_and_wait(output bit ready, input int hold_cycles = 20);
    assert_reset(hold_cycles);
    release_and_wait(ready);
  endtask

  // Release, then wait for the ready bit with reads of STATUS and ID. Every
  // port must stay closed, and APB must refuse, until ready.
  task release_and_wait(output bit ready);
    bit [31:0] value;
    bit slverr;
    int polls = 0;
    ready = 0;
    reset_vif.rst_n <= 1;
    @(posedge ds_vif.clk);
    release_cycle = cycle;
    first_open_cycle = 0;
    last_closed_cycle = 0;
    forever begin
      longint unsigned asked = cycle;
      regs.read(CW_UNIT_GLOBAL, 20'h004, value, slverr);
      polls++;
      if (value[0] === 1'b1) break;
      last_closed_cycle = asked;
      check(!slverr, "STATUS read refused during initialization");
      if (polls % 8 == 0) begin
        regs.read(CW_UNIT_GLOBAL, 20'h000, value, slverr);
        check(slverr && value == 0, "ID read answered during initialization");
        last_closed_cycle = cycle - 1;
      end
      if (cycle - release_cycle > 2 * CW_INIT_CYCLES_MAX) begin
        check(0, "ready bit never set");
        return;
      end
    end
    ready = 1;
    ready_cycle = cycle;
    check(ready_cycle - release_cycle <= CW_INIT_CYCLES_MAX + 8, $sformatf(
          "ready %0d cycles after reset release", ready_cycle - release_cycle));
    check(first_open_cycle == 0 || first_open_cycle > last_closed_cycle, $sformatf(
          "a port opened at cycle %0d, before the block was ready (cycle %0d)",
          first_open_cycle - release_cycle,
          last_closed_cycle - release_cycle
          ));
    regs.read(CW_UNIT_GLOBAL, 20'h000, value, slverr);
    check(!slverr && value == 32'h4357_0100, $sformatf("ID reads 0x%08h", value));
  endtask

  task configure();
    bit slverr;
    bit [31:0] value;
    regs.write(CW_UNIT_GLOBAL, 20'h008, {hard_receiver, 6'd0, teqd[1:0]}, slverr);
    check(!slverr, "CONTROL write refused");
    regs.read(CW_UNIT_GLOBAL, 20'h008, value, slverr);
    check(!slverr && value == {hard_receiver, 6'd0, teqd[1:0]}, $sformatf(
          "CONTROL reads 0x%08h", value));
    rx.teqd = teqd;

    // PSBd fields, checked on the line at the end
    pon_id  = $urandom;
    profile = $urandom;
    regs.write(CW_UNIT_DSF, 20'h000, pon_id, slverr);
    check(!slverr, "PON_ID write refused");
    regs.write(CW_UNIT_DSF, 20'h004, profile, slverr);
    check(!slverr, "PROFILE write refused");
    regs.read(CW_UNIT_DSF, 20'h004, value, slverr);
    check(!slverr && value == profile, $sformatf("PROFILE reads 0x%08h", value));
    regs.read(CW_UNIT_USA, 20'h000, value, slverr);
    check(!slverr && value == 8, $sformatf("aligner MISMATCH reads %0d, reset value 8", value));
    foreach (onu_setups[i]) regs.setup_onu(onu_setups[i], this);
    foreach (grants[i]) regs.add_grant(grants[i], this);
    if (grants.size() != 0) regs.commit(this);
  endtask

  // Drops and length errors of the queue manager, per port ID, must match
  // what the model saw go missing
  task check_queue_counters();
    bit [31:0] value;
    bit slverr;
    int ports[$];
    foreach (onu_setups[o])
      foreach (onu_setups[o].ds_ports[i]) ports.push_back(onu_setups[o].ds_ports[i]);
    foreach (ports[i]) begin
      int port = ports[i];
      int lost = scoreboard.ds_lost.exists(port) ? scoreboard.ds_lost[port] : 0;
      int length_errors = scoreboard.ds_length_errors.exists(
          port
      ) ? scoreboard.ds_length_errors[port] : 0;
      regs.read(CW_UNIT_DSQ, 20'h50000 + 4 * port, value, slverr);
      check(!slverr && value == lost, $sformatf(
            "port %0d DROPS %0d, %0d frames missing", port, value, lost));
      regs.read(CW_UNIT_DSQ, 20'h60000 + 4 * port, value, slverr);
      check(!slverr && value == length_errors, $sformatf(
            "port %0d LENGTH_ERRORS %0d, %0d sent", port, value, length_errors));
    end
  endtask

  // Counters and status the register sections define
  task check_registers();
    bit [31:0] value;
    bit slverr;
    bit demand_kept;
    int found_min, found_max, missing_min, missing_max;
    longint unsigned at;

    regs.read(CW_UNIT_DSF, 20'h010, value, slverr);
    check(!slverr && value[0] == 0, $sformatf("framer STATUS 0x%08h: underrun", value));
    regs.read(CW_UNIT_DSF, 20'h008, value, slverr);
    if (onus.size() != 0) begin
      int seen = onus[0].parser.frames_seen;
      check(!slverr && value >= seen && value <= seen + 2, $sformatf(
            "framer FRAMES %0d, %0d frames parsed from the line", value, seen));
      check(onus[0].parser.pon_id == pon_id && onus[0].parser.profile == profile, $sformatf(
            "PSBd carries PON ID 0x%08h profile 0x%02h, written 0x%08h 0x%02h",
            onus[0].parser.pon_id,
            onus[0].parser.profile,
            pon_id,
            profile
            ));
    end
    regs.write(CW_UNIT_DSF, 20'h008, 32'h0, slverr);
    check(slverr, "write to framer FRAMES accepted");

    check_queue_counters();
    regs.read(CW_UNIT_BWA, 20'h008, value, slverr);
    check(!slverr && value <= 36000, $sformatf("allocator MAP_CYCLES %0d", value));
    regs.read(CW_UNIT_BWA, 20'h00C, value, slverr);
    check(!slverr && value == 0, $sformatf("allocator MISSES %0d", value));
    // An allocator with classes answers QUANTUM and keeps demand, not the
    // last report, at 0x40000. Fixed allocations have no demand.
    regs.read(CW_UNIT_BWA, 20'h020, value, slverr);
    demand_kept = !slverr;
    foreach (grants[i]) begin
      longint reports[$];
      bit known = 0;
      rx.expected_reports(grants[i].alloc, cycle, reports);
      regs.read(CW_UNIT_BWA, 20'h40000 + 4 * grants[i].alloc, value, slverr);
      foreach (reports[r]) if (reports[r] == value) known = 1;
      if (demand_kept)
        check(!slverr && value == 0, $sformatf(
              "fixed allocation %0d DEMAND %0d", grants[i].alloc, value));
      else
        check(!slverr && known, $sformatf(
              "allocation %0d REPORT %0d, last reports sent %p", grants[i].alloc, value, reports));
    end

    begin
      int compared;
      int mismatches = rx.check_windows(usa_margin, 16, compared);
      check(mismatches == 0, $sformatf(
            "%0d of %0d window commands differ from the bursts", mismatches, compared));
    end

    at = cycle;
    rx.expected_counts(at, found_min, found_max, missing_min, missing_max);
    regs.read(CW_UNIT_USA, 20'h010, value, slverr);
    check(!slverr && value >= found_min && value <= found_max, $sformatf(
          "aligner FOUND %0d, expected %0d to %0d", value, found_min, found_max));
    regs.read(CW_UNIT_USA, 20'h018, value, slverr);
    check(!slverr && value >= missing_min && value <= missing_max, $sformatf(
          "aligner MISSING %0d, expected %0d to %0d", value, missing_min, missing_max));
    regs.read(CW_UNIT_USA, 20'h014, value, slverr);
    check(!slverr && value == 0, $sformatf("aligner LATE %0d, expected 0", value));
    regs.read(CW_UNIT_USA, 20'h020, value, slverr);
    check(!slverr && value == 0, $sformatf("aligner SHORT_LEAD %0d, expected 0", value));
  endtask

  // What is still expected after the drain is settled before the counters
  // are read, so that they can be compared
  bit scoreboard_closed;

  function void close_scoreboard(longint unsigned until_cycle);
    scoreboard.final_check(until_cycle);
    scoreboard_closed = 1;
  endfunction

  function void final_report(longint unsigned until_cycle);
    dump.close();
    if (!scoreboard_closed) scoreboard.final_check(until_cycle);
    scoreboard.report();
    check(ser.underruns == 0, $sformatf(
          "serializer saw %0d cycles of ready without valid", ser.underruns));
    check(rx.errors == 0, $sformatf("%0d receiver model errors", rx.errors));
    check(cpu.errors == 0, "CPU channel left its closed state");
    check(apb.errors == 0, "APB accesses over 16 cycles");
    check(ds_monitor.errors == 0 && us_monitor.errors == 0, "fabric protocol errors");
    foreach (onus[i]) begin
      foreach (onus[i].faults[f])
      check(onus[i].faults[f].applied, $sformatf(
            "%s: fault for burst %0d of granted frame %0d never applied",
            onus[i].name,
            onus[i].faults[f].burst_index,
            onus[i].faults[f].frame
            ));
      check(onus[i].errors == 0, $sformatf("%s model errors", onus[i].name));
      check(onus[i].parser.errors == 0, $sformatf("%s downstream errors", onus[i].name));
      if (cpu.closed)
        check(onus[i].parser.messages == 0, $sformatf(
              "%0d downstream messages with the message engine closed", onus[i].parser.messages));
    end
    begin
      int limit_bursts = 0;
      foreach (onus[i]) limit_bursts += onus[i].delimiter_limit_bursts;
      $display("cover burst_cover.delimiter.limit: %0d", limit_bursts);
    end
    $display("line: %0d downstream frames, %0d codewords, %0d bursts, %0d windows, %0d words",
             onus.size() ? onus[0].parser.frames_seen : 0, dump.count, rx.bursts_placed,
             rx.windows_delivered, rx.words_delivered);
    passed += scoreboard.passed;
    failed += scoreboard.failed;
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass
