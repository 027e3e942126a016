// Queue manager testbench top; +test=NAME picks the test
interface dsq_if (
    input logic clk
);
  logic         rst_n;
  logic         s_tvalid;
  logic         s_tready;
  logic [255:0] s_tdata;
  logic [ 31:0] s_tkeep;
  logic         s_tlast;
  logic [ 11:0] s_tuser;
  logic         o_valid;
  logic         o_ready;
  logic [255:0] o_data;
  logic         o_last;
  logic [ 11:0] o_port;
  logic [ 13:0] o_length;
  logic [  7:0] o_onu;
  logic         o_crypt;
  logic         backlog;
  logic         cfg_req;
  logic         cfg_write;
  logic [ 19:0] cfg_addr;
  logic [ 31:0] cfg_wdata;
  logic         cfg_ack;
  logic [ 31:0] cfg_rdata;
  logic         cfg_error;
  logic         init_done;
endinterface

module tb_dsq;
  import tb_dsq_pkg::*;

  parameter int ONU_COUNT = 128;
  parameter int DSQ_CELLS = 8192;
  localparam int PORT_COUNT = 4096;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  dsq_if vif (.clk(clk));

  cw_dsq #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT),
      .DSQ_CELLS (DSQ_CELLS)
  ) dut (
      .clk          (clk),
      .rst_n        (vif.rst_n),
      .s_ds_tvalid  (vif.s_tvalid),
      .s_ds_tready  (vif.s_tready),
      .s_ds_tdata   (vif.s_tdata),
      .s_ds_tkeep   (vif.s_tkeep),
      .s_ds_tlast   (vif.s_tlast),
      .s_ds_tuser   (vif.s_tuser),
      .dsq_ds_valid (vif.o_valid),
      .dsq_ds_ready (vif.o_ready),
      .dsq_ds_data  (vif.o_data),
      .dsq_ds_last  (vif.o_last),
      .dsq_ds_port  (vif.o_port),
      .dsq_ds_length(vif.o_length),
      .dsq_ds_onu   (vif.o_onu),
      .dsq_ds_crypt (vif.o_crypt),
      .dsq_backlog  (vif.backlog),
      .dsq_cfg_req  (vif.cfg_req),
      .dsq_cfg_write(vif.cfg_write),
      .dsq_cfg_addr (vif.cfg_addr),
      .dsq_cfg_wdata(vif.cfg_wdata),
      .dsq_cfg_ack  (vif.cfg_ack),
      .dsq_cfg_rdata(vif.cfg_rdata),
      .dsq_cfg_error(vif.cfg_error),
      .dsq_init_done(vif.init_done)
  );

  dsq_checks checks;
  dsq_source source;
  dsq_sink sink;
  dsq_cfg_agent cfg;
  dsq_scoreboard scoreboard;
  dsq_generator generator;
  int unsigned serial = 0;
  longint cycle = 0;
  longint watchdog_limit = 5_000_000;
  longint last_progress = 0;
  int unsigned stall_limit = 50_000;
  int unsigned port_onu[int];
  int unsigned port_class[int];
  int unsigned port_quantum[int];
  bit port_crypt[int];
  int unsigned onu_quantum[int];

  // cycle count and watchdogs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((vif.s_tvalid && vif.s_tready) || (vif.o_valid && vif.o_ready) || vif.cfg_ack || !vif.rst_n)
      last_progress <= cycle;
    if (cycle > watchdog_limit) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      finish_test();
    end
    if (cycle - last_progress > stall_limit) begin
      $error("watchdog: no transfer for %0d cycles", stall_limit);
      finish_test();
    end
  end

  function automatic void finish_test();
    if (checks == null) checks = new();
    if (checks.failed == 0 && checks.passed == 0) checks.check(0, "test ran no checks");
    $display("%0d passed, %0d failed", checks.passed, checks.failed);
    if (checks.failed != 0) $fatal(1, "test failed");
    $finish;
  endfunction

  // ---------------------------------------------------------------------
  // helpers

  task automatic reset_dut(int cycles);
    vif.rst_n <= 1'b0;
    source.abort = 1;
    source.idle();
    vif.cfg_req <= 1'b0;
    repeat (cycles) @(posedge clk);
    source.abort = 0;
    // release between edges, as the block's reset synchronizer would
    @(negedge clk);
    vif.rst_n = 1'b1;
    port_onu.delete();
    port_class.delete();
    port_quantum.delete();
    port_crypt.delete();
    onu_quantum.delete();
  endtask

  task automatic wait_ready();
    longint start = cycle;
    while (!vif.init_done) @(posedge clk);
    checks.check(cycle - start <= 8320, $sformatf("initialization took %0d cycles", cycle - start));
    $display("init: ready %0d cycles after reset release", cycle - start);
  endtask

  function automatic int unsigned onu_of(int port);
    return port_onu.exists(port) ? port_onu[port] : port % ONU_COUNT;
  endfunction

  task automatic config_port(int port, int onu, int class_id, int quantum, bit crypt);
    cfg.set_port(port, onu, class_id, quantum, crypt);
    port_onu[port] = onu;
    port_class[port] = class_id;
    port_quantum[port] = quantum;
    port_crypt[port] = crypt;
  endtask

  task automatic config_onu(int onu, int quantum);
    cfg.write(TAB_ONU_QUANTUM + 20'(4 * onu), 32'(quantum));
    onu_quantum[onu] = quantum;
  endtask

  task automatic set_hold(bit hold);
    cfg.write(REG_CONTROL, {31'd0, hold});
  endtask

  function automatic dsq_frame new_frame(int unsigned ports[$], int bad_pct, int small_pct);
    dsq_frame frame = generator.create(ports, bad_pct, small_pct, serial++);
    frame.onu   = onu_of(frame.port);
    frame.crypt = port_crypt.exists(frame.port) ? port_crypt[frame.port] : 1'b0;
    return frame;
  endfunction

  function automatic dsq_frame fixed_frame(int unsigned port, int unsigned length);
    dsq_frame frame = new();
    frame.port   = port;
    frame.length = length;
    frame.serial = serial++;
    frame.fill();
    frame.onu   = onu_of(port);
    frame.crypt = port_crypt.exists(port) ? port_crypt[port] : 1'b0;
    return frame;
  endfunction

  task automatic send(dsq_frame frame);
    bit done;
    scoreboard.sent(frame);
    source.send(frame, done);
    source.idle();
  endtask

  task automatic gap(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // hand every collected frame to the scoreboard
  function automatic void drain_sink();
    while (sink.frames.size() != 0) scoreboard.received(sink.frames.pop_front());
  endfunction

  // wait until nothing is queued and nothing is in flight
  task automatic wait_empty();
    int quiet = 0;
    while (quiet < 64) begin
      @(posedge clk);
      drain_sink();
      if (vif.backlog || vif.o_valid || vif.s_tvalid) quiet = 0;
      else quiet++;
    end
    drain_sink();
  endtask

  // counters against the scoreboard, and every cell back in the free list
  task automatic check_counters();
    bit [31:0] value;
    int unsigned ports[$];
    scoreboard.finish();
    foreach (scoreboard.drops[port]) ports.push_back(port);
    foreach (scoreboard.length_errors[port]) ports.push_back(port);
    foreach (port_onu[port]) ports.push_back(port);
    ports = ports.unique();
    foreach (ports[i]) begin
      int unsigned want_drops = scoreboard.drops.exists(ports[i]) ? scoreboard.drops[ports[i]] : 0;
      int unsigned want_errors = scoreboard.length_errors.exists(
          ports[i]
      ) ? scoreboard.length_errors[ports[i]] : 0;
      cfg.read(TAB_DROPS + 20'(4 * ports[i]), value);
      checks.check(value == want_drops, $sformatf(
                   "port %0d: %0d drops counted, %0d expected", ports[i], value, want_drops));
      cfg.read(TAB_LENGTH_ERRORS + 20'(4 * ports[i]), value);
      checks.check(value == want_errors, $sformatf(
                   "port %0d: %0d length errors counted, %0d expected", ports[i], value, want_errors
                   ));
    end
    cfg.read(REG_ACCEPTED, value);
    checks.check(value == scoreboard.matched, $sformatf(
                 "%0d frames accepted, %0d left the block", value, scoreboard.matched));
    cfg.read(REG_FREE_CELLS, value);
    checks.check(value == DSQ_CELLS, $sformatf("%0d free cells after draining", value));
    $display("cfg: longest wait for an ack %0d cycles", cfg.longest_wait);
    checks.check(!vif.backlog, "backlog still set after draining");
  endtask

  // ---------------------------------------------------------------------
  // tests

  task automatic test_cfg();
    bit [31:0] value;
    bit error;
    cfg.read(REG_STATUS, value);
    checks.check(value == 1, "status not ready");
    cfg.read(TAB_PORT_LIMIT + 20'(4 * 77), value);
    checks.check(value == 32'h800f_ffff, $sformatf("port limit reset value %h", value));
    cfg.read(TAB_PORT_MAP + 20'(4 * 300), value);
    checks.check(value == 32'(300 % ONU_COUNT), $sformatf("port map reset value %h", value));
    cfg.read(TAB_PORT_SERVICE + 20'(4 * 4095), value);
    checks.check(value == 9600, $sformatf("port service reset value %h", value));
    cfg.read(TAB_ONU_QUANTUM + 20'(4 * (ONU_COUNT - 1)), value);
    checks.check(value == 9600, $sformatf("ONU quantum reset value %h", value));
    cfg.read(REG_FREE_CELLS, value);
    checks.check(value == DSQ_CELLS, $sformatf("free cells %0d after reset", value));

    // write and read back each table
    for (int i = 0; i < 40; i++) begin
      int port = $urandom_range(PORT_COUNT - 1);
      int onu = $urandom_range(ONU_COUNT - 1);
      bit [31:0] limit = {1'($urandom), 11'd0, 20'($urandom)};
      bit [31:0] map = 32'(($urandom_range(3) << 8) | $urandom_range(ONU_COUNT - 1));
      bit [31:0] service = {1'($urandom), 11'd0, 20'($urandom)};
      bit [31:0] quantum = 32'(20'($urandom));
      cfg.write(TAB_PORT_LIMIT + 20'(4 * port), limit);
      cfg.write(TAB_PORT_MAP + 20'(4 * port), map);
      cfg.write(TAB_PORT_SERVICE + 20'(4 * port), service);
      cfg.write(TAB_ONU_QUANTUM + 20'(4 * onu), quantum);
      cfg.read(TAB_PORT_LIMIT + 20'(4 * port), value);
      checks.check(value == limit, $sformatf("port limit %0d: %h, wrote %h", port, value, limit));
      cfg.read(TAB_PORT_MAP + 20'(4 * port), value);
      checks.check(value == map, $sformatf("port map %0d: %h, wrote %h", port, value, map));
      cfg.read(TAB_PORT_SERVICE + 20'(4 * port), value);
      checks.check(value == service, $sformatf(
                   "port service %0d: %h, wrote %h", port, value, service));
      cfg.read(TAB_ONU_QUANTUM + 20'(4 * onu), value);
      checks.check(value == quantum, $sformatf("ONU quantum %0d: %h, wrote %h", onu, value, quantum
                   ));
    end

    // refused accesses
    cfg.access(1'b1, TAB_DROPS, 32'd1, value, error);
    checks.check(error, "write to a drop counter accepted");
    cfg.access(1'b1, REG_STATUS, 32'd1, value, error);
    checks.check(error, "write to the status register accepted");
    cfg.access(1'b0, 20'h70000, 32'd0, value, error);
    checks.check(error, "read of an unmapped table accepted");
    cfg.access(1'b0, 20'h00010, 32'd0, value, error);
    checks.check(error, "read of an unmapped register accepted");
    cfg.access(1'b0, TAB_PORT_LIMIT + 20'h4000, 32'd0, value, error);
    checks.check(error, "read past the port table accepted");
    cfg.access(1'b0, TAB_ONU_QUANTUM + 20'(4 * ONU_COUNT), 32'd0, value, error);
    checks.check(error || ONU_COUNT == 4096, "read past the ONU table accepted");
    if (ONU_COUNT < 256) begin
      cfg.access(1'b1, TAB_PORT_MAP, 32'(ONU_COUNT), value, error);
      checks.check(error, "port mapped to a missing ONU");
    end
    cfg.write(REG_CONTROL, 32'd1);
    cfg.read(REG_CONTROL, value);
    checks.check(value == 1, "hold bit not set");
    cfg.write(REG_CONTROL, 32'd0);
  endtask

  // random traffic on many port IDs and ONUs with backpressure
  task automatic test_random(int frames, int port_count, int gap_pct, int ready_pct);
    int unsigned ports[$];
    int unsigned disabled[int];
    bit stop = 0;
    for (int i = 0; i < port_count; i++) begin
      int port = $urandom_range(PORT_COUNT - 1);
      ports.push_back(port);
    end
    ports = ports.unique();
    foreach (ports[i]) begin
      int onu = $urandom_range(ONU_COUNT - 1);
      config_port(ports[i], onu, $urandom_range(3), $urandom_range(9600, 40000), 1'($urandom));
      if (!onu_quantum.exists(onu)) config_onu(onu, $urandom_range(9600, 40000));
      if ($urandom_range(15) == 0) begin
        cfg.set_limit(ports[i], 1'b0, 20'hfffff);
        disabled[ports[i]] = 1;
      end
    end
    source.idle_pct = gap_pct;
    sink.ready_pct  = ready_pct;
    fork
      begin
        for (int i = 0; i < frames; i++) begin
          dsq_frame frame = new_frame(ports, 3, 30);
          if (disabled.exists(frame.port)) frame.fate = FATE_DROP;
          send(frame);
          drain_sink();
        end
        stop = 1;
      end
      // register reads compete with the datapath for the table RAMs
      begin
        while (!stop) begin
          bit [31:0] value;
          bit [19:0] table_base[4] = '{TAB_PORT_LIMIT, TAB_PORT_MAP, TAB_PORT_SERVICE, TAB_DROPS};
          int port = ports[$urandom_range(ports.size()-1)];
          cfg.read(table_base[$urandom_range(3)] + 20'(4 * port), value);
          cfg.read(TAB_ONU_QUANTUM + 20'(4 * onu_of(port)), value);
          gap($urandom_range(8));
        end
      end
    join
    sink.ready_pct = 100;
    wait_empty();
    check_counters();
  endtask

  // HOLD toggled while maximum frames to three port IDs leave back to back.
  // Frames already chosen go on leaving while HOLD is set and dsq_backlog is
  // low then, which is the case this test must reach.
  task automatic test_hold_toggle(int frames);
    int unsigned ports[$] = '{700, 1801, 2902};
    int unsigned received = 0;
    int unsigned toggles = 0;
    int unsigned beats_held = 0;
    int unsigned backlog_held = 0;
    bit hold = 0;
    longint hold_changed = 0;
    source.idle_pct = 0;
    sink.ready_pct  = 100;
    fork
      for (int i = 0; i < frames; i++) begin
        dsq_frame frame = fixed_frame(ports[i%3], 9600);
        frame.fate = FATE_ACCEPT;
        send(frame);
      end

      while (received < frames) begin
        gap($urandom_range(200, 400));
        set_hold(!hold);
        hold = !hold;
        hold_changed = cycle;
        toggles++;
      end

      // beats and backlog while HOLD has been set for over two cycles
      while (received < frames) begin
        @(posedge clk);
        if (hold && cycle - hold_changed > 2) begin
          if (vif.o_valid && vif.o_ready) beats_held++;
          if (vif.backlog) backlog_held++;
        end
        while (sink.frames.size() != 0) begin
          scoreboard.received(sink.frames.pop_front());
          received++;
        end
      end
    join
    if (hold) set_hold(1'b0);
    $display("hold: %0d toggles, %0d beats left while held", toggles, beats_held);
    checks.check(toggles >= 8, $sformatf("HOLD toggled only %0d times", toggles));
    checks.check(beats_held > 0, "no beat left while HOLD was set");
    checks.check(backlog_held == 0, $sformatf(
                 "dsq_backlog high in %0d cycles while HOLD was set", backlog_held));
    wait_empty();
    check_counters();
  endtask

  // exact order: load with the scheduler held, then release
  // Mode 0 uses quanta of a maximum frame and more, mode 1 small quanta on
  // fewer port IDs with more frames each, mode 2 fixed 1,000-byte frames with
  // quanta in whole frames, so deficits land exactly on zero. Every class
  // ring holds two port IDs.
  task automatic test_order(int frames, int mode);
    dsq_sched_model model = new();
    int unsigned ports[$];
    int unsigned onus[$];
    int unsigned out_index = 0;
    int unsigned last_class[int];
    int unsigned cells_used = 0;
    for (int i = 0; i < 5; i++) onus.push_back((i * 37 + 3) % ONU_COUNT);
    foreach (onus[i]) begin
      int quantum = (mode == 1) ? 1000 + 1500 * i : (mode == 2) ? 1000 * (i + 2) :
          (i == 4) ? 3000 : 9600 * (i + 1);
      config_onu(onus[i], quantum);
      model.onu_quantum[onus[i]] = quantum;
    end
    for (int i = 0; i < ((mode == 1) ? 10 : 40); i++) begin
      int port = 100 + 97 * i;
      int onu = onus[i%onus.size()];
      int class_id = (mode == 1) ? 0 : (i / 5) % 4;
      int quantum = (mode == 1) ? 500 + 700 * (i % 5) : (mode == 2) ? 1000 * (1 + i % 3) :
          (i % 7 == 6) ? 2000 : 9600 + 3000 * (i % 4);
      config_port(port, onu, class_id, quantum, 1'(i % 2));
      model.port_onu[port] = onu;
      model.port_class[port] = class_id;
      model.port_quantum[port] = quantum;
      ports.push_back(port);
    end
    set_hold(1'b1);
    source.idle_pct = 0;
    // stay clear of the reserve, so every frame is kept
    for (int i = 0; i < frames; i++) begin
      dsq_frame frame = (mode == 2) ? fixed_frame(
          ports[$urandom_range(ports.size()-1)], 1000
      ) : new_frame(
          ports, 0, (mode == 1) ? 75 : 40
      );
      if (cells_used + frame.cells() + RESERVE_CELLS + 8 > DSQ_CELLS) break;
      cells_used += frame.cells();
      frame.fate = FATE_ACCEPT;
      model.enqueue(frame.serial, frame.port, frame.length);
      send(frame);
    end
    gap(32);
    checks.check(!vif.o_valid, "frame sent while the scheduler was held");
    sink.ready_pct = 70;
    set_hold(1'b0);
    while (!model.empty()) begin
      int unsigned port, expected;
      int unsigned got;
      model.decide(port, expected);
      while (sink.frames.size() == 0) @(posedge clk);
      begin
        dsq_out_frame out = sink.frames[0];
        got = {out.data[3], out.data[2], out.data[1], out.data[0]};
        checks.check(out.port == port && got == expected, $sformatf(
                     "frame %0d out: port %0d serial %0d, model says port %0d serial %0d",
                     out_index,
                     out.port,
                     got,
                     port,
                     expected
                     ));
        // classes of one ONU never go back up while everything is loaded
        if (last_class.exists(out.onu))
          checks.check(port_class[out.port] >= last_class[out.onu], $sformatf(
                       "ONU %0d sent class %0d after class %0d",
                       out.onu,
                       port_class[out.port],
                       last_class[out.onu]
                       ));
        last_class[out.onu] = port_class[out.port];
      end
      scoreboard.received(sink.frames.pop_front());
      out_index++;
    end
    sink.ready_pct = 100;
    wait_empty();
    check_counters();
  endtask

  // admission by threshold, decided at the first beat
  task automatic test_threshold();
    int unsigned queued[int];
    int unsigned ports[$] = '{10, 11, 12};
    int unsigned thresholds[$] = '{5000, 20000, 0};
    set_hold(1'b1);
    foreach (ports[i]) begin
      cfg.set_limit(ports[i], 1'b1, thresholds[i]);
      queued[ports[i]] = 0;
    end
    cfg.set_limit(13, 1'b0, 20'hfffff);
    for (int i = 0; i < 80; i++) begin
      int pick = $urandom_range(3);
      int unsigned port = (pick == 3) ? 13 : ports[pick];
      dsq_frame frame = fixed_frame(port, $urandom_range(64, 3000));
      if (port == 13) frame.fate = FATE_DROP;
      else if (queued[port] < thresholds[pick]) begin
        frame.fate = FATE_ACCEPT;
        queued[port] += frame.length;
      end else frame.fate = FATE_DROP;
      send(frame);
      gap(12);
    end
    // a runt and an over-long frame on a port under its threshold
    begin
      dsq_frame runt = fixed_frame(14, 40);
      dsq_frame long_frame = fixed_frame(14, 9700);
      send(runt);
      gap(4);
      send(long_frame);
      gap(4);
      runt = fixed_frame(14, 1);
      send(runt);
    end
    // A two-beat runt and a one-beat runt back to back count two length
    // errors of one port ID in consecutive cycles.
    source.idle_pct = 0;
    for (int i = 0; i < 20; i++) begin
      dsq_frame runt = fixed_frame(16, $urandom_range(33, 63));
      send(runt);
      runt = fixed_frame(16, $urandom_range(1, 32));
      send(runt);
    end

    // back-to-back one-beat frames while registers are read: the reads must
    // still find free table slots
    begin
      bit stop = 0;
      fork
        begin
          source.idle_pct = 0;
          for (int i = 0; i < 300; i++) begin
            dsq_frame runt = fixed_frame(15, $urandom_range(1, 32));
            bit done;
            scoreboard.sent(runt);
            source.send(runt, done);
          end
          source.idle();
          stop = 1;
        end
        begin
          bit [31:0] value;
          while (!stop) begin
            cfg.read(TAB_LENGTH_ERRORS + 20'(4 * 15), value);
            cfg.read(TAB_PORT_LIMIT + 20'(4 * 15), value);
          end
        end
      join
    end
    gap(16);
    sink.ready_pct = 60;
    set_hold(1'b0);
    wait_empty();
    foreach (ports[i]) port_onu[ports[i]] = onu_of(ports[i]);
    port_onu[13] = onu_of(13);
    port_onu[14] = onu_of(14);
    port_onu[15] = onu_of(15);
    port_onu[16] = onu_of(16);
    check_counters();
  endtask

  // fill the buffer with the scheduler held: frames beyond the reserve drop
  task automatic test_exhaust();
    int unsigned free_cells = DSQ_CELLS;
    int unsigned fill = DSQ_CELLS - RESERVE_CELLS - 1;
    bit [31:0] value;
    int unsigned ports[$] = '{200, 201, 202, 203};
    int unsigned lengths[$];
    set_hold(1'b1);

    // an over-long frame first: its cells come back
    lengths.push_back(9650);
    // fill the buffer to one cell above the reserve
    for (int i = 0; i < fill / 150; i++) lengths.push_back(9600);
    if (fill % 150 != 0) lengths.push_back(64 * (fill % 150));
    // one cell takes it to the reserve, then nothing fits
    lengths.push_back(64);
    lengths.push_back(64);
    lengths.push_back(9600);
    lengths.push_back(300);

    foreach (lengths[i]) begin
      dsq_frame frame = fixed_frame(ports[i%4], lengths[i]);
      if (frame.legal()) begin
        if (free_cells > RESERVE_CELLS) begin
          frame.fate = FATE_ACCEPT;
          free_cells -= frame.cells();
        end else frame.fate = FATE_DROP;
      end
      send(frame);
      if (i == 0) gap(400);
    end
    gap(16);
    cfg.read(REG_FREE_CELLS, value);
    checks.check(value == free_cells, $sformatf("%0d free cells, model has %0d", value, free_cells
                 ));
    checks.check(free_cells == RESERVE_CELLS, "buffer did not stop exactly at its reserve");
    sink.ready_pct = 50;
    set_hold(1'b0);
    wait_empty();
    foreach (ports[i]) port_onu[ports[i]] = onu_of(ports[i]);
    check_counters();
  endtask

  // Short queues, so enqueue and dequeue meet on one queue. Port IDs 500 to
  // 503 share one class ring, so joins also meet decisions on that ring.
  task automatic test_collide(int frames);
    int unsigned ports[$] = '{500, 501, 502, 503, 504};
    int unsigned same_queue = 0;
    int unsigned last_frame = 0;
    int unsigned ring_to_decision = 0;
    int unsigned ring_to_enqueue = 0;
    bit stop = 0;
    for (int i = 0; i < 4; i++) config_port(500 + i, 9, 0, 9600 + 2000 * i, 1'(i));
    config_port(504, 9, 1, 9600, 1'b1);
    sink.ready_pct = 100;
    fork
      begin
        while (!stop) begin
          @(posedge clk);
          if (dut.u_engine.enq_valid_e1 && dut.u_engine.enq_qt_hit_e1) same_queue++;
          if (dut.u_engine.dec_valid_s3 && dut.u_engine.dec_empty_s3 &&
              dut.u_engine.enq_valid_e1 && dut.u_engine.enq_port_e1 == dut.u_engine.dec_port_s3)
            last_frame++;
          if (dut.u_engine.dec_valid_s1 && dut.u_engine.enq_cr_wr_q &&
              dut.u_engine.enq_cr_waddr_q == {dut.u_engine.dec_onu_s1, dut.u_engine.dec_class_s1})
            ring_to_decision++;
          if (dut.u_engine.enq_valid_e1 && dut.u_engine.enq_cr_hit_e1) ring_to_enqueue++;
        end
      end
      begin
        for (int i = 0; i < frames; i++) begin
          dsq_frame frame = fixed_frame(ports[$urandom_range(4)], $urandom_range(64, 160));
          frame.fate = FATE_ACCEPT;
          source.idle_pct = $urandom_range(60);
          send(frame);
          gap($urandom_range(3));
          drain_sink();
        end
        wait_empty();
        stop = 1;
      end
    join
    $display("collide: %0d enqueues met a dequeue of the same queue, %0d met its last frame",
             same_queue, last_frame);
    $display("collide: %0d ring joins forwarded to a decision, %0d ring updates to a join",
             ring_to_decision, ring_to_enqueue);
    checks.check(same_queue > 0, "no enqueue met a dequeue on one queue");
    checks.check(last_frame > 0, "no enqueue met the dequeue of a queue's last frame");
    checks.check(ring_to_decision > 0, "no ring join met a decision on that ring");
    checks.check(ring_to_enqueue > 0, "no ring update met a join on that ring");
    check_counters();
  endtask

  // reset in mid-traffic, then a frame and a register access in the first
  // cycle after initialization
  task automatic test_reset();
    int unsigned ports[$];
    bit [31:0] value;
    bit error;
    longint ready_cycle;
    bit stop = 0;
    for (int i = 0; i < 16; i++) ports.push_back(1000 + 3 * i);
    sink.ready_pct = 50;
    // the reset cuts the frame in progress short
    fork
      begin
        for (int i = 0; i < 400 && !stop; i++) begin
          dsq_frame frame = new_frame(ports, 0, 50);
          send(frame);
        end
      end
      begin
        gap($urandom_range(2000, 4000));
        stop = 1;
        reset_dut($urandom_range(1, 5));
      end
    join
    scoreboard.flush();
    sink.flush();
    source.idle();
    checks.check(!vif.init_done, "ready straight after reset");
    fork
      begin
        wait_ready();
      end
      begin
        dsq_frame frame = fixed_frame(ports[0], 300);
        bit done;
        frame.fate = FATE_ACCEPT;
        scoreboard.sent(frame);
        @(posedge vif.init_done);
        ready_cycle = cycle;
        source.send(frame, done);
        source.idle();
        checks.check(source.beats_taken != 0 && done, "first frame after reset not taken");
      end
      begin
        @(posedge vif.init_done);
        cfg.access(1'b0, REG_FREE_CELLS, 32'd0, value, error);
        checks.check(!error, "register access in the first ready cycle refused");
      end
      begin
        // both requests are up in the first ready cycle, and the beat is taken in it
        @(posedge vif.init_done);
        @(posedge clk);
        checks.check(vif.s_tvalid && vif.s_tready, "first beat not taken in the first ready cycle");
        checks.check(vif.cfg_req, "no register request in the first ready cycle");
      end
    join
    for (int i = 0; i < 200; i++) begin
      dsq_frame frame = new_frame(ports, 2, 50);
      send(frame);
      drain_sink();
    end
    sink.ready_pct = 100;
    wait_empty();
    check_counters();
  endtask

  // ingress, decision and egress rates
  task automatic measure_ingress(string what, int length, int frames);
    int unsigned ports[$];
    longint start_cycle, start_beats;
    real beats_per_cycle, gbps;
    int unsigned bytes = 0;
    for (int i = 0; i < 64; i++) ports.push_back(2000 + i);
    source.idle_pct = 0;
    sink.ready_pct = 100;
    start_cycle = cycle;
    start_beats = source.beats_taken;
    for (int i = 0; i < frames; i++) begin
      // length -1 mixes 64- and 65-byte frames at random
      dsq_frame frame = (length == 0) ? new_frame(
          ports, 0, 20
      ) : fixed_frame(
          ports[i%64], (length < 0) ? $urandom_range(64, 65) : length
      );
      frame.fate = FATE_ACCEPT;
      bytes += frame.length;
      scoreboard.sent(frame);
      begin
        bit done;
        source.send(frame, done);
      end
      drain_sink();
    end
    source.idle();
    beats_per_cycle = real'(source.beats_taken - start_beats) / real'(cycle - start_cycle);
    gbps = real'(bytes) * 8.0 * 0.36 / real'(cycle - start_cycle);
    $display("rate: ingress %s: %0.3f beats per cycle, %0.2f Gb/s of frames", what,
             beats_per_cycle, gbps);
    checks.check(gbps >= 46.0, $sformatf("ingress %s at %0.2f Gb/s, under 46", what, gbps));
    wait_empty();
  endtask

  task automatic measure_egress(string what, int length, int frames);
    int unsigned ports[$];
    longint start_cycle;
    int unsigned decisions = 0;
    int unsigned bytes = 0;
    int unsigned start_beats;
    real gbps;
    for (int i = 0; i < 40; i++) begin
      ports.push_back(2500 + i);
      config_port(2500 + i, i % 8, i % 3, 9600, 1'b0);
    end
    set_hold(1'b1);
    for (int i = 0; i < frames; i++) begin
      dsq_frame frame = (length == 0) ? new_frame(ports, 0, 20) : fixed_frame(ports[i%40], length);
      frame.fate = FATE_ACCEPT;
      bytes += frame.length;
      send(frame);
    end
    gap(16);
    sink.ready_pct = 100;
    start_beats = sink.beats_out;
    set_hold(1'b0);
    start_cycle = cycle;
    while (sink.frames.size() < frames) begin
      @(posedge clk);
      if (dut.u_engine.cmd_push) decisions++;
    end
    // steady state: from the first beat of the first frame to the first beat
    // of the last, which covers every frame but the last
    begin
      longint first = sink.frames[0].cycle;
      longint last = sink.frames[frames-1].cycle;
      longint unsigned window_bytes = 0;
      real decisions_per_cycle = real'(decisions) / real'(cycle - start_cycle);
      for (int i = 0; i < frames - 1; i++) window_bytes += sink.frames[i].length;
      gbps = real'(window_bytes) * 8.0 * 0.36 / real'(last - first);
      $display("rate: egress %s: %0.3f decisions per cycle, %0.3f beats per cycle, %0.2f Gb/s",
               what, decisions_per_cycle,
               real'(sink.beats_out - start_beats) / real'(cycle - start_cycle), gbps);
      checks.check(gbps > 46.0, $sformatf("egress %s at %0.2f Gb/s, not over 46", what, gbps));
      if (length == 64)
        checks.check(real'(frames - 1) / real'(last - first) >= 0.25,
                     "decisions slower than one every four cycles");
    end
    wait_empty();
  endtask

  task automatic test_rate();
    measure_ingress("64-byte frames", 64, 600);
    measure_ingress("65-byte frames", 65, 600);
    measure_ingress("64- and 65-byte frames", -1, 600);
    measure_ingress("9600-byte frames", 9600, 40);
    measure_ingress("random 64..9600", 0, 150);
    measure_egress("64-byte frames", 64, 600);
    measure_egress("1500-byte frames", 1500, 200);
    measure_egress("random 64..9600", 0, 60);
    check_counters();
  endtask

  // compare the frames of a held load with the model, in order
  task automatic drain_against_model(dsq_sched_model model, string what);
    int unsigned out_index = 0;
    while (!model.empty()) begin
      int unsigned port, expected, got;
      model.decide(port, expected);
      while (sink.frames.size() == 0) @(posedge clk);
      begin
        dsq_out_frame out = sink.frames[0];
        got = {out.data[3], out.data[2], out.data[1], out.data[0]};
        checks.check(out.port == port && got == expected, $sformatf(
                     "%s: frame %0d out: port %0d serial %0d, model says port %0d serial %0d",
                     what,
                     out_index,
                     out.port,
                     got,
                     port,
                     expected
                     ));
      end
      scoreboard.received(sink.frames.pop_front());
      out_index++;
    end
  endtask

  // a remapped frame leaves with one of the ONUs its port ID had
  function automatic void receive_remapped(dsq_out_frame out, ref int unsigned allowed[int][$]);
    int unsigned found[$] = allowed[out.port].find_first with (item == out.onu);
    checks.check(found.size() != 0, $sformatf(
                 "port %0d left with ONU %0d, never mapped to it", out.port, out.onu));
    scoreboard.received(out);
  endfunction

  // A port ID keeps the ONU and class it joined with until its queue
  // empties. First with the scheduler held, where the model gives the exact
  // order and ONU, then under traffic, where every frame must still leave
  // once and in order with an ONU that its port ID was mapped to.
  task automatic test_remap();
    int unsigned base = ONU_COUNT / 8;
    dsq_sched_model model = new();
    int unsigned ports[$];
    int unsigned allowed[int][$];
    int unsigned cells_used = 0;
    bit stop = 0;
    for (int onu = base; onu < base + 4; onu++) begin
      config_onu(onu, 4000 * (onu - base + 2));
      model.onu_quantum[onu] = 4000 * (onu - base + 2);
    end
    for (int i = 0; i < 12; i++) begin
      int port = 600 + 11 * i;
      config_port(port, base + i % 3, i % 4, 3000 + 1500 * (i % 5), 1'(i % 2));
      model.port_onu[port] = base + i % 3;
      model.port_class[port] = i % 4;
      model.port_quantum[port] = 3000 + 1500 * (i % 5);
      ports.push_back(port);
    end

    // held: remap and change quanta between frames, in three loads
    source.idle_pct = 0;
    for (int load = 0; load < 3; load++) begin
      set_hold(1'b1);
      cells_used = 0;
      for (int i = 0; i < 100; i++) begin
        dsq_frame frame;
        if (i % 10 == 9) begin
          int port = ports[$urandom_range(ports.size()-1)];
          int onu = $urandom_range(base, base + 3);
          int class_id = $urandom_range(3);
          int quantum = $urandom_range(0, 20000);
          config_port(port, onu, class_id, quantum, port_crypt[port]);
          model.port_onu[port] = onu;
          model.port_class[port] = class_id;
          model.port_quantum[port] = quantum;
          config_onu(onu, $urandom_range(0, 30000));
          model.onu_quantum[onu] = onu_quantum[onu];
        end
        frame = new_frame(ports, 0, 60);
        if (cells_used + frame.cells() + RESERVE_CELLS + 8 > DSQ_CELLS) break;
        cells_used += frame.cells();
        frame.fate = FATE_ACCEPT;
        model.enqueue(frame.serial, frame.port, frame.length);
        frame.onu = model.ring_of_port[frame.port] / CLASS_COUNT;
        send(frame);
      end
      gap(32);
      sink.ready_pct = 70;
      set_hold(1'b0);
      // map writes while draining change nothing, since no queue joins a ring
      fork
        drain_against_model(model, "remap held");
        begin
          for (int i = 0; i < 10; i++) begin
            int port = ports[$urandom_range(ports.size()-1)];
            int onu = $urandom_range(base, base + 3);
            int class_id = $urandom_range(3);
            cfg.write(TAB_PORT_MAP + 20'(4 * port), 32'((class_id << 8) | onu));
            port_onu[port] = onu;
            port_class[port] = class_id;
            model.port_onu[port] = onu;
            model.port_class[port] = class_id;
            gap($urandom_range(50));
          end
        end
      join
      wait_empty();
    end

    // traffic: remap under load
    foreach (ports[i]) begin
      config_port(ports[i], base + i % 4, i % 4, 9600, port_crypt[ports[i]]);
      allowed[ports[i]].push_back(base + i % 4);
    end
    source.idle_pct = 10;
    sink.ready_pct  = 60;
    fork
      begin
        for (int i = 0; i < 1500; i++) begin
          dsq_frame frame = new_frame(ports, 0, 70);
          frame.onu_checked = 0;
          send(frame);
          while (sink.frames.size() != 0) begin
            receive_remapped(sink.frames.pop_front(), allowed);
          end
        end
        stop = 1;
      end
      begin
        while (!stop) begin
          int port = ports[$urandom_range(ports.size()-1)];
          int onu = $urandom_range(base, base + 3);
          allowed[port].push_back(onu);
          config_port(port, onu, $urandom_range(3), $urandom_range(0, 20000), port_crypt[port]);
          config_onu(onu, $urandom_range(0, 30000));
          gap($urandom_range(10, 200));
        end
      end
    join
    sink.ready_pct = 100;
    while (vif.backlog || vif.o_valid || sink.frames.size() != 0) begin
      @(posedge clk);
      while (sink.frames.size() != 0) begin
        receive_remapped(sink.frames.pop_front(), allowed);
      end
    end
    wait_empty();
    check_counters();
  endtask

  // Exact threshold edges, and quanta of 0, 1 and the largest value, which
  // the model must still order exactly.
  task automatic test_edges();
    int unsigned base = ONU_COUNT / 4;
    dsq_sched_model model = new();
    int unsigned edge_ports[$] = '{30, 31, 32, 33, 34};
    int unsigned limits[$] = '{1000, 1001, 1, 20'hfffff, 20'hfffff};
    int unsigned quantum_ports[$] = '{35, 36, 37, 38};
    int unsigned cells_used = 0;
    config_onu(base, 0);
    config_onu(base + 1, 20'hfffff);
    config_onu(base + 2, 1);
    config_onu(base + 3, 9600);
    model.onu_quantum[base]   = 0;
    model.onu_quantum[base+1] = 20'hfffff;
    model.onu_quantum[base+2] = 1;
    model.onu_quantum[base+3] = 9600;
    foreach (edge_ports[i]) begin
      config_port(edge_ports[i], base + 3, 0, 9600, 1'b0);
      model.port_onu[edge_ports[i]] = base + 3;
      model.port_class[edge_ports[i]] = 0;
      model.port_quantum[edge_ports[i]] = 9600;
      cfg.set_limit(edge_ports[i], i != 4, limits[i]);
    end
    config_port(35, base, 0, 0, 1'b0);
    config_port(36, base, 0, 20'hfffff, 1'b1);
    config_port(37, base + 1, 2, 20'hfffff, 1'b0);
    config_port(38, base + 2, 3, 1, 1'b1);
    foreach (quantum_ports[i]) begin
      model.port_onu[quantum_ports[i]] = port_onu[quantum_ports[i]];
      model.port_class[quantum_ports[i]] = port_class[quantum_ports[i]];
      model.port_quantum[quantum_ports[i]] = port_quantum[quantum_ports[i]];
    end
    set_hold(1'b1);
    source.idle_pct = 0;

    // each row: port, length, kept; the byte count is exact once linked
    begin
      int unsigned rows[$][3] = '{
          '{30, 1000, 1},
          '{30, 64, 0},
          '{31, 1000, 1},
          '{31, 64, 1},
          '{31, 64, 0},
          '{32, 64, 1},
          '{32, 64, 0},
          '{33, 9600, 1},
          '{33, 9600, 1},
          '{33, 9600, 1},
          '{34, 64, 0}
      };
      foreach (rows[i]) begin
        dsq_frame frame = fixed_frame(rows[i][0], rows[i][1]);
        frame.fate = rows[i][2] ? FATE_ACCEPT : FATE_DROP;
        if (rows[i][2]) begin
          model.enqueue(frame.serial, frame.port, frame.length);
          cells_used += frame.cells();
        end
        send(frame);
        gap(12);
      end
    end
    for (int i = 0; i < 80; i++) begin
      dsq_frame frame = new_frame(quantum_ports, 0, 50);
      if (cells_used + frame.cells() + RESERVE_CELLS + 8 > DSQ_CELLS) break;
      cells_used += frame.cells();
      frame.fate = FATE_ACCEPT;
      model.enqueue(frame.serial, frame.port, frame.length);
      send(frame);
    end
    gap(32);
    sink.ready_pct = 80;
    set_hold(1'b0);
    drain_against_model(model, "edges");
    sink.ready_pct = 100;
    wait_empty();
    check_counters();
  endtask

  // long-run shares under constant backlog
  task automatic test_share(int cycles);
    int unsigned onus[4] = '{5, 6, 7, 8};
    int unsigned ports[$];
    longint unsigned onu_bytes[int];
    longint unsigned port_bytes[int];
    longint unsigned offered[int];
    longint unsigned total = 0;
    longint start_cycle;
    int next = 0;
    bit measuring = 0;
    bit stop = 0;
    foreach (onus[i]) config_onu(onus[i], 9600 * (i + 1));
    for (int i = 0; i < 8; i++) begin
      int port = 3000 + i;
      config_port(port, onus[i/2], 0, 9600 * (1 + i % 2), 1'b0);
      cfg.set_limit(port, 1'b1, 40000);
      ports.push_back(port);
    end
    // a class-1 port ID of a busy ONU must get nothing
    config_port(3010, onus[0], 1, 9600, 1'b0);
    cfg.set_limit(3010, 1'b1, 40000);
    ports.push_back(3010);
    source.idle_pct = 0;
    sink.ready_pct = 30;
    start_cycle = cycle;
    fork
      begin
        // Ports take turns, so every queue is offered the same bytes on
        // average. A random pick left this to the solver's distribution,
        // which under Verilator chose the last port of the list for about
        // half the frames and let the heavier port IDs run dry.
        while (!stop) begin
          dsq_frame frame = new_frame('{ports[next]}, 0, 20);
          next = (next + 1) % ports.size();
          if (measuring) offered[frame.port] += frame.length;
          send(frame);
          while (sink.frames.size() != 0) begin
            dsq_out_frame out = sink.frames.pop_front();
            if (measuring) begin
              onu_bytes[out.onu] += out.length;
              port_bytes[out.port] += out.length;
              total += out.length;
            end
            scoreboard.received(out);
          end
        end
      end
      begin
        gap(20000);
        measuring = 1;
        gap(cycles);
        measuring = 0;
        stop = 1;
      end
    join
    source.idle();

    // The shares hold only while every queue stays backlogged, so each
    // class-0 port ID must have been offered well over what it sent.
    for (int i = 0; i < 8; i++) begin
      int port = 3000 + i;
      checks.check(real'(offered[port]) > 1.2 * real'(port_bytes[port]), $sformatf(
                   "port %0d offered %0d bytes and sent %0d, so it may have run dry", port,
                   offered[port], port_bytes[port]));
    end

    foreach (onus[i]) begin
      real share = real'(onu_bytes[onus[i]]) / real'(total);
      real want = real'(i + 1) / 10.0;
      $display("share: ONU %0d quantum %0d: %0.4f of %0d bytes, expected %0.4f", onus[i],
               9600 * (i + 1), share, total, want);
      checks.check(share > want * 0.95 && share < want * 1.05, $sformatf(
                   "ONU %0d share %0.4f, expected %0.4f within 5%%", onus[i], share, want));
    end
    // Within an ONU the port IDs share 1:2. Deficit round robin can be off by
    // a quantum and a maximum frame at each end of the window.
    for (int i = 0; i < 8; i += 2) begin
      real onu_total = real'(port_bytes[3000+i] + port_bytes[3000+i+1]);
      real want = onu_total * 2.0 / 3.0;
      real slack = 2.0 * (19200.0 + 9600.0);
      real error = real'(port_bytes[3000+i+1]) - want;
      if (slack < 0.05 * want) slack = 0.05 * want;
      $display(
          "share: port IDs %0d and %0d: ratio %0.3f, expected 2 (heavier %0d bytes, %0.0f +- %0.0f)",
          3000 + i, 3001 + i, real'(port_bytes[3000+i+1]) / real'(port_bytes[3000+i]),
          port_bytes[3000+i+1], want, slack);
      checks.check(error < slack && error > -slack, $sformatf(
                   "port %0d got %0d bytes, expected %0.0f within %0.0f",
                   3001 + i,
                   port_bytes[3000+i+1],
                   want,
                   slack
                   ));
    end
    checks.check(!port_bytes.exists(3010), "class 1 port ID served while class 0 was backlogged");
    sink.ready_pct = 100;
    wait_empty();
    check_counters();
  endtask

  // ---------------------------------------------------------------------

  initial begin
    string test;
    int seed;
    checks = new();
    source = new(vif);
    sink = new(vif, checks);
    cfg = new(vif, checks);
    scoreboard = new(checks);
    generator = new();
    if (!$value$plusargs("test=%s", test)) test = "random";
    if ($value$plusargs("watchdog=%d", watchdog_limit)) begin
    end
    vif.o_ready = 1'b0;
    vif.s_tvalid = 1'b0;
    vif.s_tlast = 1'b0;
    vif.s_tdata = '0;
    vif.s_tkeep = '0;
    vif.s_tuser = '0;
    vif.cfg_req = 1'b0;
    vif.cfg_write = 1'b0;
    vif.cfg_addr = '0;
    vif.cfg_wdata = '0;
    vif.rst_n = 1'b0;
    fork
      sink.run();
    join_none
    gap(3);
    @(negedge clk);
    vif.rst_n = 1'b1;
    wait_ready();
    $display("test %s, %0d ONUs, %0d cells", test, ONU_COUNT, DSQ_CELLS);
    case (test)
      "cfg": test_cfg();
      "random": test_random(1500, 96, 20, 60);
      "random_long": test_random(12000, 400, 10, 55);
      "order": test_order(400, 0);
      "order_small": test_order(900, 1);
      "order_exact": test_order(400, 2);
      "threshold": test_threshold();
      "exhaust": test_exhaust();
      "collide": test_collide(600);
      "reset": test_reset();
      "rate": test_rate();
      "share": test_share(1200000);
      "remap": test_remap();
      "edges": test_edges();
      "hold_toggle": test_hold_toggle(12);
      default: checks.check(0, {"unknown test ", test});
    endcase
    finish_test();
  end

endmodule
