// Ranging testbench: allocator, aligner, deframer and message engine around cw_rng
module tb_rng #(
    parameter int ONU_COUNT = 128
);
  import rng_env_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int REG_CONTROL = 'h00;
  localparam int REG_QUIET_PERIOD = 'h04;
  localparam int REG_QUIET_UNITS = 'h08;
  localparam int REG_THRESHOLD1 = 'h0c;
  localparam int REG_THRESHOLD2 = 'h10;
  localparam int REG_HOLD = 'h14;
  localparam int REG_TIMEOUT = 'h18;
  localparam int REG_RETRIES = 'h1c;
  localparam int REG_DELAY = 'h20;
  localparam int REG_LOB = 'h24;
  localparam int REG_SELECT = 'h28;
  localparam int REG_STATUS = 'h2c;
  localparam int REG_SERIAL_HI = 'h30;
  localparam int REG_SERIAL_LO = 'h34;
  localparam int REG_EQD = 'h38;
  localparam int REG_COMMAND = 'h3c;
  localparam int REG_COMMAND_STATUS = 'h40;
  localparam int REG_QUIET_RATE = 'h44;
  localparam int REG_COUNTERS = 'h80;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [          1:0] cfg_teqd = 2'd1;
  logic                 dsf_sync = 1'b0;
  logic                 bwa_desc_valid = 1'b0;
  logic                 bwa_desc_ready = 1'b0;
  logic [         80:0] bwa_desc_data = '0;
  logic                 rng_quiet_req;
  logic [         17:0] rng_quiet_units;
  logic                rng_quiet_rate;
  logic                 bwa_quiet_ack = 1'b0;
  logic [         15:0] bwa_quiet_frame = '0;
  logic [         16:0] bwa_quiet_start = '0;
  logic                 rng_range_req;
  logic [          7:0] rng_range_onu;
  logic                rng_range_rate;
  logic                 bwa_range_ack = 1'b0;
  logic [ONU_COUNT-1:0] rng_onu_active;
  logic [ONU_COUNT-1:0] rng_onu_down;
  logic                 usa_drift_valid = 1'b0;
  logic [          7:0] usa_drift_onu = '0;
  logic [         15:0] usa_drift_offset = '0;
  logic                 usa_cw_valid = 1'b0;
  logic                 usa_cw_sop = 1'b0;
  logic [         55:0] usa_cw_tag = '0;
  logic                 dec_out_valid = 1'b0;
  logic                 dec_out_ready = 1'b0;
  logic [        255:0] dec_out_data = '0;
  logic                 dec_out_sop = 1'b0;
  logic [         55:0] dec_out_tag = '0;
  logic [         21:0] dec_out_result = '0;
  logic                 usd_disc_valid;
  logic [         15:0] usd_disc_seq;
  logic [         23:0] usd_disc_position;
  logic [         63:0] usd_disc_serial;
  logic [         31:0] usd_disc_delay;
  logic                 usd_disc_rate;
  logic                 rng_msg_valid;
  logic                 rng_msg_ready = 1'b1;
  logic [          7:0] rng_msg_onu;
  logic [          7:0] rng_msg_type;
  logic [         95:0] rng_msg_payload;
  logic                 msg_rng_valid = 1'b0;
  logic                 msg_rng_kind = 1'b0;
  logic [          7:0] msg_rng_onu = '0;
  logic [          1:0] msg_rng_event = '0;
  logic [          3:0] msg_rng_age = '0;
  logic                 rng_lob_alarm;
  logic                 rng_cfg_req = 1'b0;
  logic                 rng_cfg_write = 1'b0;
  logic [         19:0] rng_cfg_addr = '0;
  logic [         31:0] rng_cfg_wdata = '0;
  logic                 rng_cfg_ack;
  logic [         31:0] rng_cfg_rdata;
  logic                 rng_cfg_error;
  logic                 rng_init_done;

  always #1 clk = ~clk;

  cw_usd_disc u_usd_disc (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_out_valid    (dec_out_valid),
      .dec_out_ready    (dec_out_ready),
      .dec_out_data     (dec_out_data),
      .dec_out_tag      (dec_out_tag),
      .dec_out_result   (dec_out_result),
      .dec_out_sop      (dec_out_sop),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate)
  );

  cw_rng #(
      .ONU_COUNT(ONU_COUNT)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_teqd         (cfg_teqd),
      .dsf_sync         (dsf_sync),
      .bwa_desc_valid   (bwa_desc_valid),
      .bwa_desc_ready   (bwa_desc_ready),
      .bwa_desc_data    (bwa_desc_data),
      .rng_quiet_req    (rng_quiet_req),
      .rng_quiet_units  (rng_quiet_units),
      .rng_quiet_rate   (rng_quiet_rate),
      .bwa_quiet_ack    (bwa_quiet_ack),
      .bwa_quiet_frame  (bwa_quiet_frame),
      .bwa_quiet_start  (bwa_quiet_start),
      .rng_range_req    (rng_range_req),
      .rng_range_onu    (rng_range_onu),
      .rng_range_rate   (rng_range_rate),
      .bwa_range_ack    (bwa_range_ack),
      .rng_onu_active   (rng_onu_active),
      .rng_onu_down     (rng_onu_down),
      .usa_drift_valid  (usa_drift_valid),
      .usa_drift_onu    (usa_drift_onu),
      .usa_drift_offset (usa_drift_offset),
      .usa_cw_valid     (usa_cw_valid),
      .usa_cw_sop       (usa_cw_sop),
      .usa_cw_tag       (usa_cw_tag),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate),
      .rng_msg_valid    (rng_msg_valid),
      .rng_msg_ready    (rng_msg_ready),
      .rng_msg_onu      (rng_msg_onu),
      .rng_msg_type     (rng_msg_type),
      .rng_msg_payload  (rng_msg_payload),
      .msg_rng_valid    (msg_rng_valid),
      .msg_rng_kind     (msg_rng_kind),
      .msg_rng_onu      (msg_rng_onu),
      .msg_rng_event    (msg_rng_event),
      .msg_rng_age      (msg_rng_age),
      .rng_lob_alarm    (rng_lob_alarm),
      .rng_cfg_req      (rng_cfg_req),
      .rng_cfg_write    (rng_cfg_write),
      .rng_cfg_addr     (rng_cfg_addr),
      .rng_cfg_wdata    (rng_cfg_wdata),
      .rng_cfg_ack      (rng_cfg_ack),
      .rng_cfg_rdata    (rng_cfg_rdata),
      .rng_cfg_error    (rng_cfg_error),
      .rng_init_done    (rng_init_done)
  );

  rng_settings settings = new();
  rng_model model = new(settings, ONU_COUNT);
  rng_message seen[$];
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint activity = 0;
  int ready_pct = 100;
  int seq = 0;
  int frame = 10;
  // ONU agents: the round trip each one really has
  longint true_rtt[256];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string what);
    activity = cycle;
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle - activity > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Message engine: random ready, every message recorded. Unless a test
  // plays the engine's events itself, each delay message is sent at once
  // and acknowledged in the same frame, and every deactivate taken is
  // reported sent once the unit is idle.
  typedef struct {
    longint due;
    int onu;
    int kind;
    int age;
    bit deactivate;
  } engine_event_t;
  engine_event_t engine_events[$];
  bit engine_auto = 1'b1;
  bit deact_auto = 1'b1;
  int delays_taken[256];
  int deacts_taken[$];

  always @(posedge clk) begin
    rng_msg_ready <= ($urandom_range(99) < ready_pct);
    if (rst_n && rng_msg_valid && rng_msg_ready) begin
      automatic rng_message m = new(rng_msg_onu, rng_msg_type);
      foreach (m.bytes[i]) m.bytes[i] = rng_msg_payload[8*i+:8];
      seen.push_back(m);
      if (rng_msg_type == MSG_EQD) begin
        delays_taken[rng_msg_onu]++;
        if (engine_auto) begin
          engine_events.push_back('{cycle + 8, rng_msg_onu, EV_SENT, 0, 1'b0});
          engine_events.push_back('{cycle + 16, rng_msg_onu, EV_ACKED, 0, 1'b0});
        end
      end
      if (rng_msg_type == MSG_DEACTIVATE) deacts_taken.push_back(rng_msg_onu);
    end
  end

  always @(posedge clk) begin
    msg_rng_valid <= 1'b0;
    if (!rst_n) begin
      engine_events.delete();
    end else if (engine_events.size() != 0 && engine_events[0].due <= cycle) begin
      automatic engine_event_t e = engine_events.pop_front();
      msg_rng_valid <= 1'b1;
      msg_rng_kind  <= e.deactivate;
      msg_rng_onu   <= e.onu[7:0];
      msg_rng_event <= e.kind[1:0];
      msg_rng_age   <= e.age[3:0];
    end
  end

  // an event from the engine, as a test plays it
  task automatic engine_event(int onu, int kind, int age = 0);
    engine_events.push_back('{cycle, onu, kind, age, 1'b0});
    if (kind == EV_SENT) model.engine_sent(onu);
    else model.engine_end(onu, kind, age);
    settle("message engine event");
  endtask

  // the engine's one event about a deactivate: sent, failed or refused
  task automatic deact_event(int onu, int kind);
    engine_events.push_back('{cycle, onu, kind, 0, 1'b1});
    model.deact_end(onu);
    settle("deactivate event");
  endtask

  // configuration port
  task automatic cfg_access(input bit write, input int address, input int data, output int read_data,
                            output bit error);
    int waited = 0;
    @(posedge clk);
    rng_cfg_req   <= 1'b1;
    rng_cfg_write <= write;
    rng_cfg_addr  <= address[19:0];
    rng_cfg_wdata <= data;
    do begin
      @(posedge clk);
      waited++;
    end while (!rng_cfg_ack);
    check(waited <= 12, $sformatf("register access at %0h took %0d cycles", address, waited));
    read_data = rng_cfg_rdata;
    error = rng_cfg_error;
    rng_cfg_req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic write_reg(int address, int data, bit expect_error = 0);
    int unused;
    bit error;
    cfg_access(1'b1, address, data, unused, error);
    check(error == expect_error, $sformatf("write %0h to %0h: error %0b, expected %0b", data, address, error,
                                           expect_error));
  endtask

  task automatic read_reg(int address, output int data);
    bit error;
    cfg_access(1'b0, address, 0, data, error);
    check(!error, $sformatf("read of %0h answered an error", address));
  endtask

  task automatic check_register(int address, int value, string name);
    int data;
    read_reg(address, data);
    check(data == value, $sformatf("%s reads %0h, expected %0h", name, data, value));
  endtask

  // wait until nothing moves, then compare with the model
  task automatic settle(string what);
    int still;
    bit stalled = (ready_pct == 0);
    forever begin
      still = 0;
      while (still < 16) begin
        @(posedge clk);
        // A response held for the next frame's assign budget counts as idle,
        // and so does a message while the engine takes none.
        if (u_dut.u_ctl.rng_job_active || (rng_msg_valid && !stalled) || usd_disc_valid ||
            engine_events.size() != 0 || msg_rng_valid ||
            ((u_dut.u_disc.rng_busy || u_dut.u_disc.rng_q_valid) &&
             !(u_dut.u_disc.rng_res_valid && !u_dut.u_ctl.rng_assign_room)))
          still = 0;
        else still++;
      end
      if (!deact_auto || deacts_taken.size() == 0) break;
      foreach (deacts_taken[i]) begin
        engine_events.push_back('{cycle, deacts_taken[i], EV_SENT, 0, 1'b1});
        model.deact_end(deacts_taken[i]);
      end
      deacts_taken.delete();
    end
    // messages held back by a stalled engine are compared once it takes them
    if (!stalled) begin
      check(seen.size() == model.expected.size(), $sformatf("%s: %0d messages, expected %0d", what,
                                                            seen.size(), model.expected.size()));
      while (seen.size() > 0 && model.expected.size() > 0) begin
        rng_message got = seen.pop_front();
        rng_message want = model.expected.pop_front();
        check(got.image() == want.image(), $sformatf("%s: message %s, expected %s", what, got.image(),
                                                     want.image()));
      end
      seen.delete();
      model.expected.delete();
    end
    for (int onu = 0; onu < ONU_COUNT; onu++) begin
      if (rng_onu_active[onu] != model.active(onu) || rng_onu_down[onu] != model.down(onu)) begin
        check(0, $sformatf("%s: ONU %0d active %0b down %0b, model state %0d", what, onu, rng_onu_active[onu],
                           rng_onu_down[onu], model.state[onu]));
      end
    end
    check(rng_lob_alarm == model.lob_alarm(), $sformatf("%s: loss of burst %0b", what, rng_lob_alarm));
    check(rng_quiet_req == model.quiet_req, $sformatf("%s: quiet request %0b", what, rng_quiet_req));
    check(rng_range_req == (model.ctx == 2 || model.ctx == 4), $sformatf(
          "%s: ranging request %0b, model context %0d", what, rng_range_req, model.ctx));
    if (rng_range_req) begin
      check(rng_range_onu == model.ctx_onu, $sformatf("%s: ranging ONU %0d, expected %0d", what, rng_range_onu,
                                                      model.ctx_onu));
      check(rng_range_rate == model.rate[model.ctx_onu], $sformatf("%s: ranging rate %0b", what, rng_range_rate));
    end
    if (rng_quiet_req) begin
      check(rng_quiet_units == settings.quiet_units, $sformatf("%s: quiet units %0d", what, rng_quiet_units));
      check(rng_quiet_rate == model.quiet_rate, $sformatf("%s: quiet rate %0b", what, rng_quiet_rate));
    end
  endtask

  // stimulus: frame sync
  task automatic tick(int count = 1);
    repeat (count) begin
      @(posedge clk);
      dsf_sync <= 1'b1;
      @(posedge clk);
      dsf_sync <= 1'b0;
      model.tick();
      settle("frame sync");
    end
  endtask

  // stimulus: allocator
  // The allocator publishes a window's first sub-window right after its
  // acknowledgment; a test may hold it back.
  task automatic quiet_ack(int start, bit first_sub = 1);
    int unused;
    @(posedge clk);
    bwa_quiet_ack   <= 1'b1;
    bwa_quiet_frame <= frame[15:0];
    bwa_quiet_start <= start[16:0];
    @(posedge clk);
    bwa_quiet_ack <= 1'b0;
    model.quiet_ack(frame, start);
    settle("quiet acknowledgment");
    if (first_sub) descriptor(1, frame, start, unused);
  endtask

  task automatic range_ack();
    @(posedge clk);
    bwa_range_ack <= 1'b1;
    @(posedge clk);
    bwa_range_ack <= 1'b0;
    model.range_ack();
    settle("ranging acknowledgment");
  endtask

  // one accepted descriptor; a refused cycle comes first now and then
  task automatic descriptor(int kind, int desc_frame, int start, output int desc_seq);
    bit [80:0] d;
    d = '0;
    d[1:0] = kind[1:0];
    d[11:4] = (kind == 1) ? 8'hff : 8'd3;
    d[31:12] = 20'd1000;
    d[48:32] = start[16:0];
    d[64:49] = desc_frame[15:0];
    d[80:65] = seq[15:0];
    if ($urandom_range(3) == 0) begin
      @(posedge clk);
      bwa_desc_valid <= 1'b1;
      bwa_desc_ready <= 1'b0;
      bwa_desc_data  <= d;
    end
    @(posedge clk);
    bwa_desc_valid <= 1'b1;
    bwa_desc_ready <= 1'b1;
    bwa_desc_data  <= d;
    @(posedge clk);
    bwa_desc_valid <= 1'b0;
    bwa_desc_ready <= 1'b0;
    if (kind == 1) model.tap_quiet(seq, desc_frame, start);
    desc_seq = seq;
    seq = (seq + 1) & 16'hffff;
  endtask

  // stimulus: deframer, one decoded discovery codeword
  task automatic response(int desc_seq, int position, longint unsigned serial, longint unsigned delay, bit rate,
                          bit ok = 1);
    bit [255:0] data;
    bit [55:0] tag;
    data = '0;
    for (int i = 0; i < 8; i++) data[8*i+:8] = serial >> (8 * (7 - i));
    for (int i = 0; i < 4; i++) data[64+8*i+:8] = delay >> (8 * (3 - i));
    data[103:96] = rate;
    tag = '0;
    tag[55:40] = desc_seq[15:0];
    tag[39:32] = position[23:16];
    tag[31:30] = 2'b11;
    tag[28:18] = 11'd32;
    tag[17:16] = 2'd3;
    tag[15:0] = position[15:0];
    if ($urandom_range(2) == 0) begin
      @(posedge clk);
      dec_out_valid <= 1'b1;
      dec_out_ready <= 1'b0;
      dec_out_sop <= 1'b1;
      dec_out_data <= data;
      dec_out_tag <= tag;
      dec_out_result <= {2'b00, ok, 15'd3, 4'd2};
    end
    @(posedge clk);
    dec_out_valid <= 1'b1;
    dec_out_ready <= 1'b1;
    dec_out_sop <= 1'b1;
    dec_out_data <= data;
    dec_out_tag <= tag;
    dec_out_result <= {2'b00, ok, 15'd3, 4'd2};
    @(posedge clk);
    dec_out_valid <= 1'b0;
    dec_out_ready <= 1'b0;
    dec_out_sop   <= 1'b0;
    if (ok) model.discovery(desc_seq, position, serial, delay, rate);
    settle("discovery response");
  endtask

  // stimulus: aligner
  task automatic offset(int onu, int value);
    @(posedge clk);
    usa_drift_valid  <= 1'b1;
    usa_drift_onu    <= onu[7:0];
    usa_drift_offset <= value[15:0];
    @(posedge clk);
    usa_drift_valid <= 1'b0;
    model.offset(onu, value);
    settle($sformatf("offset %0d of ONU %0d", value, onu));
  endtask

  // a missing burst, or one of the other empty tokens that must not count
  task automatic token(int onu, int status, bit first);
    @(posedge clk);
    usa_cw_valid <= 1'b1;
    usa_cw_sop   <= 1'b1;
    usa_cw_tag   <= {16'd0, onu[7:0], first, 1'b1, 1'b1, 11'd0, status[1:0], 16'd0};
    @(posedge clk);
    usa_cw_valid <= 1'b0;
    usa_cw_sop   <= 1'b0;
    if (status == 2 && first) model.missing(onu);
    settle($sformatf("token of ONU %0d", onu));
  endtask

  task automatic command(int onu, int op);
    write_reg(REG_COMMAND, (op << 8) | onu);
    model.command(onu, op);
    settle("command");
  endtask

  // snapshot of one ONU against the model
  task automatic snapshot(int onu);
    int status, hi, lo, eqd;
    int polls = 0;
    write_reg(REG_SELECT, onu);
    do begin
      read_reg(REG_STATUS, status);
      polls++;
    end while (!status[31] && polls < 20);
    check(status[31], $sformatf("snapshot of ONU %0d not taken", onu));
    read_reg(REG_SERIAL_HI, hi);
    read_reg(REG_SERIAL_LO, lo);
    read_reg(REG_EQD, eqd);
    check(status[2:0] == model.state[onu], $sformatf("ONU %0d state %0d, expected %0d", onu, status[2:0],
                                                     model.state[onu]));
    check(status[4] == model.alarm[onu], $sformatf("ONU %0d alarm %0b", onu, status[4]));
    if (model.state[onu] != STATE_FREE) begin
      check({hi, lo} == model.serial[onu], $sformatf("ONU %0d serial %08x%08x", onu, hi, lo));
      check(eqd == int'(model.eqd[onu]), $sformatf("ONU %0d delay %0d, expected %0d", onu, eqd, model.eqd[onu]));
      check(status[5] == model.rate[onu], $sformatf("ONU %0d rate", onu));
      check(status[11:8] == model.miss[onu], $sformatf("ONU %0d missing count %0d, expected %0d", onu,
                                                      status[11:8], model.miss[onu]));
    end else begin
      check(hi == 0 && lo == 0 && eqd == 0 && status[11:5] == 0, $sformatf("free ONU %0d shows fields", onu));
    end
  endtask

  task automatic check_counters(string what);
    foreach (model.names[i]) begin
      check_register(REG_COUNTERS + 4 * i, model.counters[model.names[i]], {what, " ", model.names[i]});
    end
  endtask

  task automatic write_settings();
    write_reg(REG_QUIET_PERIOD, settings.quiet_period);
    write_reg(REG_QUIET_UNITS, settings.quiet_units);
    write_reg(REG_THRESHOLD1, settings.threshold1);
    write_reg(REG_THRESHOLD2, settings.threshold2);
    write_reg(REG_HOLD, settings.hold);
    write_reg(REG_TIMEOUT, settings.range_timeout);
    write_reg(REG_RETRIES, settings.range_retries);
    write_reg(REG_DELAY, settings.range_delay);
    write_reg(REG_LOB, settings.lob_count);
    write_reg(REG_QUIET_RATE, settings.quiet_rate_mode);
    cfg_teqd = settings.teqd[1:0];
  endtask

  task automatic set_control(bit enable, bit discovery);
    settings.enable = enable;
    settings.discovery = discovery;
    write_reg(REG_CONTROL, {discovery, enable});
    settle("control");
  endtask

  // counter totals over the run, kept across resets for the summary
  int total[string];

  function automatic void add_totals();
    foreach (model.names[i]) total[model.names[i]] += model.counters[model.names[i]];
  endfunction

  task automatic start(int cycles_after = 0);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    model.reset();
    seen.delete();
    while (!rng_init_done) @(posedge clk);
    repeat (cycles_after) @(posedge clk);
  endtask

  function automatic longint target_bits(bit rate);
    return longint'(settings.teqd) * UNITS_PER_FRAME * bits_per_unit(rate);
  endfunction

  task automatic defaults();
    settings = new();
    model.settings = settings;
  endtask

  // ticks until the ranging request is up, then its acknowledgment
  task automatic grant_ranging(int onu);
    int ticks = 0;
    while (!rng_range_req && ticks < 20) begin
      tick();
      ticks++;
    end
    check(rng_range_req && rng_range_onu == onu, $sformatf("no ranging request for ONU %0d", onu));
    range_ack();
  endtask

  // first quiet window of a test
  task automatic open_window(int start_unit);
    int ticks = 0;
    while (!rng_quiet_req && ticks < 40) begin
      tick();
      ticks++;
    end
    check(rng_quiet_req, "no quiet window request");
    quiet_ack(start_unit);
  endtask

  // ---------------------------------------------------------------- directed
  task automatic test_registers();
    int data;
    bit error;
    check_register(REG_CONTROL, 0, "CONTROL");
    check_register(REG_QUIET_PERIOD, 16, "QUIET_PERIOD");
    check_register(REG_QUIET_UNITS, 156250, "QUIET_UNITS");
    check_register(REG_THRESHOLD1, 8, "DRIFT_THRESHOLD1");
    check_register(REG_THRESHOLD2, 48, "DRIFT_THRESHOLD2");
    check_register(REG_HOLD, 8, "DRIFT_HOLD");
    check_register(REG_TIMEOUT, 8, "RANGE_TIMEOUT");
    check_register(REG_RETRIES, 3, "RANGE_RETRIES");
    check_register(REG_DELAY, 3, "RANGE_DELAY");
    check_register(REG_LOB, 4, "LOB_COUNT");
    check_register(REG_STATUS, 0, "ONU_STATUS");
    check_register(REG_COMMAND_STATUS, 0, "COMMAND_STATUS");
    check_counters("reset");
    check(&rng_onu_active && !(|rng_onu_down) && !rng_lob_alarm, "reset levels");
    write_reg(REG_STATUS, 1, 1);
    write_reg(REG_COUNTERS, 1, 1);
    write_reg('h48, 1, 1);
    check_register(REG_QUIET_RATE, 0, "QUIET_RATE");
    // ENABLE is refused at Teqd 0
    cfg_teqd = 2'd0;
    write_reg(REG_CONTROL, 3, 1);
    check_register(REG_CONTROL, 0, "CONTROL after ENABLE at Teqd 0");
    write_reg(REG_CONTROL, 2);
    check_register(REG_CONTROL, 2, "CONTROL with DISCOVERY alone at Teqd 0");
    write_reg(REG_CONTROL, 0);
    // Teqd 0 set after ENABLE freezes activation
    cfg_teqd = 2'd1;
    write_reg(REG_CONTROL, 1);
    repeat (4) @(posedge clk);
    check(!(&rng_onu_active), "activation enabled at Teqd 1 leaves free ONUs inactive");
    @(negedge clk);
    cfg_teqd = 2'd0;
    repeat (4) @(posedge clk);
    check(&rng_onu_active && !(|rng_onu_down), "Teqd 0 does not freeze activation");
    check_register(REG_CONTROL, 1, "CONTROL while Teqd is 0");
    @(negedge clk);
    cfg_teqd = 2'd1;
    write_reg(REG_CONTROL, 0);
    cfg_teqd = 2'(settings.teqd);
    cfg_access(1'b0, 'h200, 0, data, error);
    check(error && data == 0, "unmapped read");
    write_reg(REG_COMMAND, 0, 1);
    write_reg(REG_COMMAND, 3 << 8, 1);
    if (ONU_COUNT < 256) write_reg(REG_COMMAND, (1 << 8) | ONU_COUNT, 1);
    // with activation off a command waits, and a second one is refused
    write_reg(REG_COMMAND, (1 << 8) | 2);
    check_register(REG_COMMAND_STATUS, 1, "COMMAND_STATUS pending");
    write_reg(REG_COMMAND, (2 << 8) | 2, 1);
    write_reg(REG_QUIET_UNITS, 1000);
    check_register(REG_QUIET_UNITS, 1000, "QUIET_UNITS written");
    settings.quiet_units = 1000;
    settle("registers");
  endtask

  task automatic test_discovery();
    int s_first, s_far, s_next, s_example, s_data, s_unknown;
    settings.teqd = 1;
    settings.quiet_units = 1000;
    write_settings();
    set_control(1, 1);
    check_register(REG_COMMAND_STATUS, 0, "command carried out once enabled");
    model.command(2, 1);
    open_window(1000);
    descriptor(1, frame, 1000, s_first);
    descriptor(0, frame, 3000, s_data);
    descriptor(1, frame, 5000, s_example);
    descriptor(1, frame, 40000, s_far);
    descriptor(1, frame + 1, 200, s_next);
    // the specification's example: EqD of 2,924,660 bits
    response(s_example, 52340, 64'h0123_4567_89ab_cdef, 12000, 1);
    check(model.eqd[0] == 2924660, "model misses the specification's example");
    response(s_far, 1200, 64'h1111_2222_3333_4444, 400, 0);
    response(s_next, 96, 64'h5555_6666_7777_8888, 70000, 1);
    // unknown sub-window, round trip out of range, failed decode
    s_unknown = (seq + 100) & 16'hffff;
    response(s_unknown, 100, 64'hdead, 10, 1);
    response(s_first, 100, 64'hbeef, 5000, 1);
    response(s_first, 3200000, 64'hbeef, 0, 1);
    response(s_first, 100, 64'hfeed, 10, 1, 0);
    for (int onu = 0; onu < 4; onu++) snapshot(onu);
    // range all three: on time, one correction, then on time
    grant_ranging(0);
    offset(0, 3);
    grant_ranging(1);
    offset(1, -100);
    snapshot(1);
    grant_ranging(1);
    offset(1, -8);
    grant_ranging(2);
    offset(2, 8);
    for (int onu = 0; onu < 4; onu++) snapshot(onu);
    check_counters("discovery");
  endtask

  task automatic test_ranging_failures();
    int s;
    descriptor(1, frame, 1000, s);
    // no answer: every retry times out, then the ID is freed
    response(s, 5000, 64'h0a0a, 1000, 0);
    grant_ranging(3);
    for (int retry = 0; retry < settings.range_retries; retry++) begin
      tick(settings.range_timeout);
      check(rng_range_req, "retry after time-out");
      range_ack();
    end
    tick(settings.range_timeout);
    snapshot(3);
    // a correction below zero fails at once
    response(s, 1250980, 64'h0b0b, 1000, 0);
    grant_ranging(3);
    offset(3, 100);
    // a disable while the request is up is carried out after its acknowledgment
    response(s, 5000, 64'h0c0c, 1000, 0);
    tick(settings.range_delay);
    check(rng_range_req, "request before disable");
    command(3, 1);
    range_ack();
    snapshot(3);
    command(3, 2);
    check_counters("ranging failures");
  endtask

  task automatic test_drift();
    // ONU 0 in operation: small offsets filter out, a steady 20 bits corrects
    for (int i = 0; i < 6; i++) offset(0, (i % 2) ? 4 : -3);
    snapshot(0);
    for (int i = 0; i < 6; i++) offset(0, 20);
    snapshot(0);
    // offsets inside the hold are ignored, then filtering resumes
    offset(0, 300);
    offset(0, -384);
    tick(settings.hold);
    for (int i = 0; i < 3; i++) offset(0, 300);
    snapshot(0);
    // beyond the second threshold the ONU is stopped
    tick(settings.hold);
    offset(0, -3000);
    snapshot(0);
    check(!rng_onu_active[0] && rng_onu_down[0], "stopped ONU still active");
    check_counters("drift");
  endtask

  // A 400-bit step on top of an 11-bit residual, in the frame after a
  // correction, must stop the ONU inside the hold, because 411 >>> 3 = 51
  // exceeds DRIFT_THRESHOLD2 (48).
  task automatic test_drift_step_in_hold();
    int s;
    int onu = -1;
    int stopped;
    descriptor(1, frame, 1000, s);
    response(s, 5000, 64'h0d0d_0e0e, 1000, 0);
    tick();
    for (int n = 0; n < ONU_COUNT; n++) begin
      if (onu < 0 && model.serial[n] == 64'h0d0d_0e0e &&
          (model.state[n] == STATE_DISCOVERED || model.state[n] == STATE_RANGING)) begin
        onu = n;
      end
    end
    check(onu >= 0, "no ONU discovered for the step test");
    if (onu < 0) return;
    grant_ranging(onu);
    offset(onu, 2);
    check(model.state[onu] == STATE_OPERATION, "step test ONU not in operation");
    stopped = model.counters["STOPPED"];
    for (int i = 0; i < 12 && !model.hold[onu]; i++) begin
      offset(onu, 11);
      tick();
    end
    check(model.hold[onu], "a steady 11 bits gives no correction");
    offset(onu, 411);
    snapshot(onu);
    check(model.counters["STOPPED"] == stopped + 1, "the 411-bit offset in the hold stops no ONU");
    check(!rng_onu_active[onu] && rng_onu_down[onu], "ONU still active after a 411-bit step in the hold");
    check_counters("drift step in the hold");
  endtask


  function automatic int onu_of(longint unsigned serial);
    for (int n = 0; n < ONU_COUNT; n++)
      if (model.serial[n] == serial && model.state[n] != STATE_FREE) return n;
    return -1;
  endfunction

  // a discovered ONU answers once and takes its ID to ranging
  task automatic discover(longint unsigned serial, output int onu);
    int s;
    descriptor(1, frame, 1000, s);
    response(s, 5000, serial, 1000, 0);
    onu = onu_of(serial);
    check(onu >= 0, $sformatf("serial %0h given no ID", serial));
  endtask

  // The message engine ends the ranging delay late, lost, refused or failed.
  // Ranging uses an offset only when its grant followed the delay's last
  // transmission by RANGE_DELAY frames and the delay is acknowledged.
  task automatic test_delay_events();
    int onu;
    int delays;
    engine_auto = 1'b0;
    model.auto_ack = 0;

    // The correction is lost and sent again late: the next burst comes
    // under the old delay, and its offset must not correct the new one.
    discover(64'h7a7a_0001, onu);
    if (onu < 0) return;
    tick();
    engine_event(onu, EV_SENT);
    grant_ranging(onu);
    offset(onu, 200);
    check(model.ctx_held && model.state[onu] == STATE_RANGING, "no correction for 200 bits");
    // the engine gives up the first delay for the correction, then loses it
    engine_event(onu, EV_FAILED);
    engine_event(onu, EV_SENT);
    delays = delays_taken[onu];
    grant_ranging(onu);
    offset(onu, 198);
    check(delays_taken[onu] == delays, "a burst under the old delay corrected the new one");
    tick(settings.range_timeout);
    // acknowledged, last sent 4 frames before the grant asked at the time-out
    engine_event(onu, EV_ACKED, 4);
    grant_ranging(onu);
    offset(onu, 2);
    check(model.state[onu] == STATE_OPERATION && delays_taken[onu] == delays,
          "ranging did not end on the corrected delay");
    snapshot(onu);

    // refused: the same delay is handed over again
    discover(64'h7a7a_0002, onu);
    if (onu < 0) return;
    tick();
    delays = delays_taken[onu];
    engine_event(onu, EV_REFUSED);
    check(delays_taken[onu] == delays, "a refused delay was handed over again at once");
    tick(settings.range_timeout);
    check(delays_taken[onu] == delays + 1, "a refused delay was not handed over again");
    engine_event(onu, EV_SENT);
    engine_event(onu, EV_ACKED, 0);
    grant_ranging(onu);
    offset(onu, -3);
    snapshot(onu);

    // a correction in operation that fails is sent again, and the hold runs
    // until its acknowledgment, here 3 frames after its last transmission
    for (int i = 0; i < 6 && !model.delay_out[onu]; i++) offset(onu, 40);
    check(model.delay_out[onu], "no correction for a 40-bit drift");
    engine_event(onu, EV_SENT);
    engine_event(onu, EV_FAILED);
    tick(settings.hold + 2);
    offset(onu, 300);
    engine_event(onu, EV_SENT);
    tick(3);
    engine_event(onu, EV_ACKED, 3);
    offset(onu, 300);
    tick(settings.hold);
    offset(onu, 0);
    snapshot(onu);
    check_counters("delay events");
    engine_auto = 1'b1;
    model.auto_ack = 1;
  endtask

  // A response from a serial number that already has an ID is never given
  // a second one
  task automatic test_known_serial();
    int onu, again, known;
    int s;
    known = model.counters["KNOWN"];
    discover(64'h5e5e_0001, onu);
    if (onu < 0) return;
    // the assign was missed: the ONU answers again and gets the same ID
    descriptor(1, frame, 1000, s);
    response(s, 6000, 64'h5e5e_0001, 2000, 0);
    again = 0;
    for (int n = 0; n < ONU_COUNT; n++) if (model.serial[n] == 64'h5e5e_0001 && model.state[n] != STATE_FREE) again++;
    check(again == 1, $sformatf("serial known under %0d IDs", again));
    tick();
    grant_ranging(onu);
    offset(onu, 1);
    // in operation it answers again: it has lost its ID and is stopped
    descriptor(1, frame, 1000, s);
    response(s, 5000, 64'h5e5e_0001, 1000, 0);
    snapshot(onu);
    check(!rng_onu_active[onu] && rng_onu_down[onu], "known ONU in operation not stopped");
    // lost: the response is dropped
    descriptor(1, frame, 1000, s);
    response(s, 5000, 64'h5e5e_0001, 1000, 0);
    // disabled: it is sent the disable again
    discover(64'h5e5e_0002, onu);
    if (onu < 0) return;
    command(onu, 1);
    descriptor(1, frame, 1000, s);
    response(s, 5000, 64'h5e5e_0002, 1000, 0);
    snapshot(onu);
    command(onu, 2);
    tick();
    check(model.counters["KNOWN"] == known + 4, "KNOWN in the model");
    check_counters("known serial");
  endtask

  // a discovered ONU ranged on time
  task automatic bring_up(longint unsigned serial, output int onu);
    discover(serial, onu);
    if (onu < 0) return;
    tick();
    grant_ranging(onu);
    offset(onu, 0);
    check(model.state[onu] == STATE_OPERATION, $sformatf("ONU %0d not in operation", onu));
  endtask

  // every ONU waiting for ranging, in the order the context takes them
  task automatic range_all();
    for (int guard = 0; guard < 16 && model.ctx != 0; guard++) begin
      int n = model.ctx_onu;
      grant_ranging(n);
      offset(n, 0);
    end
    check(model.ctx == 0 && model.discovered.size() == 0, "ONUs left waiting for ranging");
  endtask

  // disable and enable, which leaves the ID free
  task automatic release_id(int onu);
    command(onu, 1);
    command(onu, 2);
  endtask

  function automatic int lowest_free();
    for (int n = 0; n < ONU_COUNT; n++) if (model.state[n] == STATE_FREE && !model.deact_out[n]) return n;
    return -1;
  endfunction

  // A lost ID whose deactivate waits for a pool slot (the engine holds its
  // ready low) is not given out, even once the sweep has freed it. The first
  // transmission of the deactivate releases it.
  task automatic test_deactivate_wait();
    int onu, low, other, third, frames;
    int extra[$];
    set_control(1, 0);
    if (rng_quiet_req) quiet_ack(1000);
    low = lowest_free();
    bring_up(64'h50de_0001, onu);
    if (onu < 0) return;
    check(onu == low, $sformatf("ONU given ID %0d, lowest free %0d", onu, low));
    ready_pct = 0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < settings.lob_count; i++) token(onu, 2, 1);
    check(model.state[onu] == STATE_LOST && model.deact_out[onu], "ONU not lost with its deactivate out");
    frames = 0;
    while (model.state[onu] != STATE_FREE && frames < 3 * ONU_COUNT) begin
      tick();
      frames++;
    end
    check(model.state[onu] == STATE_FREE, "lost ONU not freed by the sweep");
    check(rng_msg_valid && rng_msg_type == MSG_DEACTIVATE && rng_msg_onu == onu,
          "the deactivate does not wait at the engine");
    snapshot(onu);
    discover(64'h50de_0002, other);
    check(other != onu, $sformatf("ID %0d given out while its deactivate waits", onu));
    snapshot(onu);
    ready_pct = 100;
    settle("engine takes messages again");
    check(!model.deact_out[onu], "deactivate not reported sent");
    // the sweep may have freed lower IDs meanwhile, which go first
    third = -1;
    for (int tries = 0; tries < 4 && third != onu; tries++) begin
      tick();
      discover(64'h50de_0003 + tries, third);
      if (third >= 0) extra.push_back(third);
    end
    check(third == onu, $sformatf("ID %0d not given out after its deactivate, got %0d", onu, third));
    range_all();
    if (other >= 0) release_id(other);
    foreach (extra[i]) release_id(extra[i]);
    check_counters("deactivate wait");
  endtask

  // A disable is followed by a deactivate for the ID, which the engine
  // never refuses, and the ID stays out of use until that deactivate is out.
  task automatic test_disable_deactivate();
    int onu, other;
    bring_up(64'h5d5d_0001, onu);
    if (onu < 0) return;
    ready_pct = 0;
    repeat (2) @(posedge clk);
    command(onu, 1);
    command(onu, 2);
    check(model.state[onu] == STATE_FREE && model.deact_out[onu], "enabled ID not held for its deactivate");
    discover(64'h5d5d_0002, other);
    check(other != onu, $sformatf("ID %0d given out before its deactivate", onu));
    ready_pct = 100;
    settle("engine takes messages again");
    range_all();
    if (other >= 0) release_id(other);
    // a lost ID whose deactivate is out gets no second one with its disable
    bring_up(64'h5d5d_0003, onu);
    if (onu < 0) return;
    ready_pct = 0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < settings.lob_count; i++) token(onu, 2, 1);
    command(onu, 1);
    command(onu, 2);
    discover(64'h5d5d_0004, other);
    check(other != onu, $sformatf("ID %0d given out before its deactivate", onu));
    ready_pct = 100;
    settle("engine takes messages again");
    range_all();
    if (other >= 0) release_id(other);
    check_counters("disable and deactivate");
  endtask

  // A correction at Teqd 3 whose delay goes out one TC frame late, with
  // DRIFT_HOLD at its reset value. The sweep of frame t sends it, the ONU
  // applies it from upstream frame t + 4, and bursts under the old delay are
  // measured up to frame t + Teqd + 4. Every offset of the old delay through
  // frame t + 7 must be held (no second correction, and 100 >>> 3 stays under
  // DRIFT_THRESHOLD2), and the same offset in frame t + 8 is filtered again
  // and corrects.
  task automatic test_late_delay();
    int onu, delays, corrections;
    check_register(REG_HOLD, 8, "DRIFT_HOLD");
    settings.teqd = 3;
    cfg_teqd = 2'd3;
    bring_up(64'h1a7e_0001, onu);
    if (onu < 0) return;
    engine_auto = 1'b0;
    model.auto_ack = 0;
    offset(onu, 100);
    check(model.delay_out[onu], "no correction for 100 bits");
    delays = delays_taken[onu];
    corrections = model.counters["CORRECTIONS"];
    tick();
    engine_event(onu, EV_SENT);
    for (int k = 1; k <= 7; k++) begin
      tick();
      offset(onu, 100);
      if (k == 6) engine_event(onu, EV_ACKED, 6);
    end
    check(delays_taken[onu] == delays && model.counters["CORRECTIONS"] == corrections,
          "an offset under the old delay was filtered inside the hold");
    check(rng_onu_active[onu], "ONU stopped inside the hold");
    tick();
    offset(onu, 100);
    check(delays_taken[onu] == delays + 1 && model.counters["CORRECTIONS"] == corrections + 1,
          "the offset after the hold was not filtered");
    engine_event(onu, EV_SENT);
    engine_event(onu, EV_ACKED, 0);
    engine_auto = 1'b1;
    model.auto_ack = 1;
    release_id(onu);
    settings.teqd = 1;
    cfg_teqd = 2'd1;
    check_counters("late delay");
  endtask

  // A software window acknowledged in map m + 3, behind ranging's window of
  // maps m to m + 2, before the aligner has taken the sub-windows of m + 1
  // and m + 2. Those are measured from ranging's window start, and the
  // software window's from its own.
  task automatic test_window_behind();
    int base, s1, s2, s3;
    int onus[3];
    longint unsigned serials[3] = '{64'hb0b0_0001, 64'hb0b0_0002, 64'hb0b0_0003};
    set_control(1, 0);
    if (rng_quiet_req) quiet_ack(1000);
    base = frame;
    quiet_ack(60000);
    frame = base + 3;
    quiet_ack(30000, 0);
    descriptor(1, base + 1, 0, s1);
    descriptor(1, base + 2, 0, s2);
    descriptor(1, base + 3, 30000, s3);
    // each response 5,000 bits of round trip at 16 bits per unit
    response(s1, 1000, serials[0], 18125 * 16 + 1000 - 5000, 0);
    response(s2, 1000, serials[1], 96250 * 16 + 1000 - 5000, 0);
    response(s3, 6000, serials[2], 1000, 0);
    tick();
    foreach (serials[i]) begin
      onus[i] = onu_of(serials[i]);
      check(onus[i] >= 0 && model.eqd[onus[i]] == target_bits(0) - 5000,
            $sformatf("response %0d not measured from its own window", i));
    end
    range_all();
    foreach (onus[i]) if (onus[i] >= 0) release_id(onus[i]);
    frame = base;
    quiet_ack(1000);
    check_counters("window behind");
  endtask

  task automatic test_loss_of_burst();
    int lost_at;
    // ONU 1: three missing, one found, then four missing
    for (int i = 0; i < 3; i++) token(1, 2, 1);
    token(1, 2, 0);
    token(1, 1, 1);
    snapshot(1);
    offset(1, 0);
    for (int i = 0; i < 4; i++) token(1, 2, 1);
    snapshot(1);
    check(rng_lob_alarm, "loss of burst alarm");
    // the sweep holds the ID for one to two passes
    lost_at = 0;
    while (model.state[1] == STATE_LOST && lost_at < 3 * ONU_COUNT) begin
      tick();
      lost_at++;
    end
    check(lost_at >= ONU_COUNT - 1 && lost_at <= 2 * ONU_COUNT, $sformatf(
          "lost ONU freed after %0d frames", lost_at));
    snapshot(1);
    // disable and enable an ONU in operation
    command(2, 1);
    snapshot(2);
    offset(2, 0);
    command(2, 2);
    check_counters("loss of burst");
  endtask

  // events back to back: the four-entry queues overflow and count it
  task automatic test_overflow();
    int count_start, count_end, sent;
    int onu = ONU_COUNT - 1;
    read_reg(REG_COUNTERS + 40, count_start);
    sent = 0;
    @(posedge clk);
    for (int i = 0; i < 12; i++) begin
      usa_drift_valid <= 1'b1;
      usa_drift_onu <= onu[7:0];
      usa_drift_offset <= 16'd0;
      usa_cw_valid <= 1'b1;
      usa_cw_sop <= 1'b1;
      usa_cw_tag <= {16'd0, onu[7:0], 3'b111, 11'd0, 2'd2, 16'd0};
      sent += 2;
      @(posedge clk);
    end
    usa_drift_valid <= 1'b0;
    usa_cw_valid <= 1'b0;
    usa_cw_sop <= 1'b0;
    settle("event burst");
    read_reg(REG_COUNTERS + 40, count_end);
    // at most eight queued and one job per eight cycles started in the burst
    check(count_end - count_start <= sent - 8 && count_end - count_start >= sent - 8 - 4, $sformatf(
          "EVENT_OVERFLOW rose by %0d for %0d events", count_end - count_start, sent));
    model.counters["EVENT_OVERFLOW"] += count_end - count_start;
  endtask

  task automatic test_freeze();
    int s;
    set_control(0, 1);
    offset(2, 100);
    token(2, 2, 1);
    descriptor(1, frame, 1000, s);
    response(s, 5000, 64'h0d0d, 1000, 0);
    tick(3);
    snapshot(0);
    set_control(1, 0);
    check_counters("freeze");
  endtask

  // the discovered queue holds eight; the ONU table can fill up
  task automatic test_full();
    int s;
    settings.range_delay = 15;
    write_reg(REG_DELAY, 15);
    descriptor(1, frame, 1000, s);
    for (int i = 0; i < 11; i++) response(s, 5000 + i, 64'h7000 + i, 1000, 0);
    for (int onu = 0; onu < ONU_COUNT; onu++) begin
      if (model.state[onu] == STATE_RANGING) grant_ranging(onu);
      if (model.state[onu] == STATE_RANGING) offset(onu, 0);
    end
    settings.range_delay = 0;
    write_reg(REG_DELAY, 0);
    for (int i = 0; i < ONU_COUNT + 2; i++) begin
      response(s, 6000 + i, 64'h9000 + i, 1000, 0);
      if (rng_range_req) begin
        range_ack();
        offset(model.ctx_onu, 0);
      end
    end
    check_counters("table full");
  endtask


  // The parameters message leads the quiet request by three frame syncs, and
  // every ONU found in one window is sent its assignment at once (ranging
  // one at a time must not leave the others answering later windows).
  task automatic test_window_rules();
    int s, sent_at, raised_at, assigns, responses_before, dropped_before;
    set_control(1, 0);
    if (rng_quiet_req) quiet_ack(1000);
    set_control(1, 1);
    sent_at = -1;
    raised_at = -1;
    for (int t = 0; t < 40 && raised_at < 0; t++) begin
      @(posedge clk);
      dsf_sync <= 1'b1;
      @(posedge clk);
      dsf_sync <= 1'b0;
      model.tick();
      foreach (model.expected[i]) if (model.expected[i].kind == MSG_PARAMS && sent_at < 0) sent_at = t;
      settle("quiet lead");
      if (rng_quiet_req && raised_at < 0) raised_at = t;
    end
    check(sent_at >= 0 && raised_at == sent_at + 3, $sformatf(
          "quiet request %0d frame syncs after the parameters, expected 3", raised_at - sent_at));
    quiet_ack(20000);
    descriptor(1, frame, 20000, s);
    read_reg(REG_COUNTERS + 0, responses_before);
    read_reg(REG_COUNTERS + 4, dropped_before);
    for (int i = 0; i < 4; i++) response(s, 3000 + 5000 * i, 64'h4000 + i, 1000 + 5000 * i, 0);
    // two assign messages in this frame, two in the next; no drop, and three
    // ONUs then wait in discovered
    check_register(REG_COUNTERS + 0, responses_before + 2, "two responses taken in the first frame");
    tick();
    check_register(REG_COUNTERS + 0, responses_before + 4, "four responses in one window");
    check_register(REG_COUNTERS + 4, dropped_before, "no response dropped");
    assigns = 0;
    for (int onu = 0; onu < ONU_COUNT; onu++) if (model.state[onu] == STATE_DISCOVERED) assigns++;
    check(assigns == 3, $sformatf("%0d ONUs waiting for ranging, expected 3", assigns));
    for (int onu = 0; onu < ONU_COUNT; onu++) begin
      if (model.state[onu] == STATE_RANGING || model.state[onu] == STATE_DISCOVERED) begin
        grant_ranging(onu);
        offset(onu, 0);
      end
    end
    check_counters("window rules");
  endtask

  // A window that software asked for is acknowledged too, with no request
  // from ranging; its responses are measured from its own first sub-window.
  task automatic test_software_window();
    int s_soft;
    set_control(1, 0);
    tick(2);
    quiet_ack(50000);
    check(!rng_quiet_req, "request raised by a software window");
    descriptor(1, frame, 50000, s_soft);
    // 16 x 600 + 2,000 - 1,000 = 10,600 bits of round trip, not one frame more
    response(s_soft, 2000 + 16 * 600, 64'h5100, 1000, 0);
    check(model.state[model.ctx_onu] == STATE_RANGING && model.eqd[model.ctx_onu] == target_bits(0) - 10600,
          "software window response measured from its own start");
    grant_ranging(model.ctx_onu);
    offset(model.ctx_onu, 0);
    check_counters("software window");
  endtask

  // QUIET_RATE: every window at 25 Gb/s, then alternating from 10 Gb/s
  task automatic test_quiet_rate();
    bit want[$] = '{1, 1, 0, 1, 0};
    bit seen_rates[$];
    set_control(1, 0);
    if (rng_quiet_req) quiet_ack(1000);
    settings.quiet_rate_mode = 1;
    write_reg(REG_QUIET_RATE, 1);
    check_register(REG_QUIET_RATE, 1, "QUIET_RATE written");
    set_control(1, 1);
    for (int w = 0; w < want.size(); w++) begin
      if (w == 2) begin
        settings.quiet_rate_mode = 2;
        write_reg(REG_QUIET_RATE, 2);
      end
      open_window(2000);
      seen_rates.push_back(model.quiet_rate);
    end
    check(seen_rates == want, $sformatf("window rates %p, expected %p", seen_rates, want));
    set_control(1, 0);
    settings.quiet_rate_mode = 0;
    write_reg(REG_QUIET_RATE, 0);
    check_counters("quiet rate");
  endtask

  // ---------------------------------------------------------------- random
  task automatic test_random(int steps);
    int agents = (ONU_COUNT < 24) ? ONU_COUNT : 24;
    int s;
    int unit;
    for (int onu = 0; onu < 256; onu++) true_rtt[onu] = 0;
    set_control(1, 1);
    for (int step = 0; step < steps; step++) begin
      int pick = $urandom_range(99);
      ready_pct = (step % 50 < 25) ? 100 : 30 + $urandom_range(60);
      if (rng_quiet_req) begin
        frame = (frame + $urandom_range(1, 3)) & 16'hffff;
        unit = $urandom_range(70000);
        quiet_ack(unit);
      end else if (rng_range_req) begin
        if ($urandom_range(9) < 8) begin
          int onu = rng_range_onu;
          range_ack();
          if ($urandom_range(9) < 8) begin
            longint ideal = target_bits(model.rate[onu]) - true_rtt[onu];
            int err = int'(model.eqd[onu] - ideal);
            if (err > 30000) err = 30000;
            if (err < -30000) err = -30000;
            offset(onu, err);
          end
        end else begin
          tick();
        end
      end else if (pick < 25 && model.ref_valid) begin
        // a discovery response from a new ONU, now and then a stale or failed one
        int sub_frame = (model.ref_frame + $urandom_range(2)) & 16'hffff;
        int sub_start = $urandom_range(78124);
        bit rate = $urandom_range(1);
        int b = bits_per_unit(rate);
        longint rel = longint'(((sub_frame - model.ref_frame) & 16'hffff)) * UNITS_PER_FRAME + sub_start -
            model.ref_start;
        longint rtt = $urandom_range(200000);
        longint delay = $urandom_range(500000);
        longint position = rtt + delay - rel * b + $urandom_range(40) - 20;
        int onu_guess;
        descriptor(1, sub_frame, sub_start, s);
        if (position < 0 || position >= (1 << 24)) position = $urandom_range(100000);
        onu_guess = -1;
        for (int onu = 0; onu < ONU_COUNT && onu_guess < 0; onu++)
        if (model.state[onu] == STATE_FREE) onu_guess = onu;
        if (onu_guess >= 0) true_rtt[onu_guess] = rel * b + position - delay - ($urandom_range(40) - 20);
        if ($urandom_range(19) == 0) s = (s + 300) & 16'hffff;
        response(s, int'(position), {$urandom, $urandom}, delay, rate, $urandom_range(19) != 0);
      end else if (pick < 45) begin
        tick();
      end else if (pick < 75) begin
        int onu = $urandom_range(ONU_COUNT - 1);
        if (model.state[onu] == STATE_OPERATION) begin
          longint ideal = target_bits(model.rate[onu]) - true_rtt[onu];
          int err;
          true_rtt[onu] += $urandom_range(24) - 12;
          err = int'(model.eqd[onu] - ideal) + $urandom_range(4) - 2;
          if ($urandom_range(9) == 0) err += $urandom_range(240) - 120;
          if (err > 32767) err = 32767;
          if (err < -32768) err = -32768;
          offset(onu, err);
        end
      end else if (pick < 85) begin
        int onu = $urandom_range(ONU_COUNT - 1);
        token(onu, $urandom_range(3) == 0 ? 1 : 2, $urandom_range(4) != 0);
      end else if (pick < 89) begin
        int onu = $urandom_range(ONU_COUNT - 1);
        command(onu, $urandom_range(1, 2));
      end else if (pick < 97) begin
        snapshot($urandom_range(ONU_COUNT - 1));
      end else begin
        settings.threshold1 = $urandom_range(4, 20);
        settings.threshold2 = settings.threshold1 + $urandom_range(10, 60);
        settings.lob_count = $urandom_range(0, 6);
        settings.hold = $urandom_range(0, 6);
        settings.range_timeout = $urandom_range(0, 6);
        settings.range_retries = $urandom_range(0, 4);
        settings.range_delay = $urandom_range(0, 3);
        settings.quiet_rate_mode = $urandom_range(0, 3);
        write_settings();
      end
    end
    ready_pct = 100;
    settle("random end");
    for (int onu = 0; onu < agents; onu++) snapshot(onu);
    check_counters("random");
    add_totals();
  endtask

  // ---------------------------------------------------------------- reset
  task automatic test_reset();
    int data;
    bit error;
    int s;
    // reset with a response in flight and a request up, then an access at once
    descriptor(1, frame, 1000, s);
    @(posedge clk);
    dec_out_valid <= 1'b1;
    dec_out_ready <= 1'b1;
    dec_out_sop <= 1'b1;
    dec_out_tag <= {16'd1, 8'd0, 3'b110, 11'd32, 2'd3, 16'd100};
    dec_out_result <= {2'b00, 1'b1, 19'd0};
    @(posedge clk);
    dec_out_valid <= 1'b0;
    add_totals();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    defaults();
    model.reset();
    seen.delete();
    while (!rng_init_done) begin
      check(!rng_msg_valid && !rng_quiet_req && !rng_range_req && &rng_onu_active, "outputs during initialization");
      @(posedge clk);
    end
    cfg_access(1'b0, REG_CONTROL, 0, data, error);
    check(!error && data == 0, "access in the first cycle after initialization");
    settle("after reset");
    check_counters("after reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    start();
    test_registers();
    test_discovery();
    test_ranging_failures();
    test_drift();
    test_loss_of_burst();
    test_drift_step_in_hold();
    test_delay_events();
    test_known_serial();
    test_deactivate_wait();
    test_disable_deactivate();
    test_late_delay();
    test_window_behind();
    test_overflow();
    test_freeze();
    test_window_rules();
    test_software_window();
    test_quiet_rate();
    test_full();
    test_reset();
    write_settings();
    test_random(600);
    foreach (model.names[i]) $display("%s %0d", model.names[i], total[model.names[i]]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ranging testbench failed");
    $finish;
  end

endmodule
