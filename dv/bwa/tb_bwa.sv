// Allocator testbench: random tables of all four classes against the
// reference model, reports and demand, message slots, quiet windows, ranging
// bursts, refusal, forced deadline and map build time
module tb_bwa_env #(
    parameter int ONU_COUNT = 128,
    parameter int ALLOC_COUNT = 1024,
    parameter bit FULL = 1
);
  import bwa_tb_pkg::*;

  localparam bit [19:0] REG_COMMIT = 20'h00000;
  localparam bit [19:0] REG_STATUS = 20'h00004;
  localparam bit [19:0] REG_MAP_CYCLES = 20'h00008;
  localparam bit [19:0] REG_MISSES = 20'h0000c;
  localparam bit [19:0] REG_STRUCTURES = 20'h00010;
  localparam bit [19:0] REG_BURSTS = 20'h00014;
  localparam bit [19:0] REG_CHECK_CYCLES = 20'h00018;
  localparam bit [19:0] REG_QUANTUM = 20'h00020;
  localparam bit [19:0] REG_AGEING = 20'h00024;
  localparam bit [19:0] REG_QUIET = 20'h00028;
  localparam bit [19:0] REG_QUIET_START = 20'h0002c;
  localparam bit [19:0] REG_DYNAMIC = 20'h00030;
  localparam bit [19:0] REG_RANGE_OVERHEAD = 20'h00034;
  localparam bit [19:0] REG_STALE_REPORTS = 20'h00038;
  localparam bit [19:0] WIN_DEMAND = 20'h40000;
  localparam int DEADLINE = 36000;
  localparam longint WATCHDOG = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  logic cfg_req = 1'b0;
  logic cfg_write = 1'b0;
  logic [19:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_error;
  logic init_done;
  logic dsf_sync = 1'b0;
  logic [50:0] dsf_sync_frame = '0;
  logic map_valid;
  logic map_ready = 1'b0;
  logic [63:0] map_data;
  logic map_last;
  logic map_empty;
  logic desc_valid;
  logic desc_ready = 1'b0;
  logic [80:0] desc_data;
  logic rec_valid;
  logic rec_ready = 1'b0;
  logic [55:0] rec_data;
  logic rpt_valid = 1'b0;
  logic rpt_ready;
  logic [11:0] rpt_alloc = '0;
  logic [23:0] rpt_words = '0;
  logic [15:0] rpt_seq = '0;
  logic deadline_alarm;
  logic bh_valid = 1'b0;
  logic [7:0] bh_onu = '0;
  logic bh_pending = 1'b0;
  logic quiet_req = 1'b0;
  logic [17:0] quiet_units = '0;
  logic quiet_rate_in = 1'b0;
  logic quiet_ack;
  logic [15:0] quiet_frame;
  logic [16:0] quiet_start;
  logic range_req = 1'b0;
  logic [7:0] range_onu = '0;
  logic range_rate = 1'b0;
  logic range_ack;
  logic [ONU_COUNT-1:0] onu_active = '1;
  int range_acks = 0;
  int alarms = 0;
  int ready_percent = 80;
  int map_seen = 0;
  int desc_seen = 0;
  int rec_seen = 0;
  int quiet_seen = 0;
  int ranging_seen = 0;
  int rec_granted[int];
  // sequence numbers seen on the outputs, for the reports' burst numbers
  bit [15:0] desc_last_seq = 16'hffff;
  bit [15:0] rec_last_seq[int];
  longint seen_class_words[4];
  longint shown_class_words[4];

  bwa_model model;
  table_gen generator;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test stalled at cycle %0d", cycle);
    if (rst_n && deadline_alarm) alarms++;
    if (rst_n && range_ack) range_acks++;
    if (rst_n && quiet_ack) begin
      if (model.quiet_acks.size() == 0) check(0, "unexpected quiet-window acknowledgment");
      else begin
        int expected;
        expected = model.quiet_acks.pop_front();
        check(quiet_frame == 16'(expected >> 17) && quiet_start == 17'(expected), $sformatf(
              "quiet window acknowledged for frame %0d unit %0d, expected %0d unit %0d",
              quiet_frame, quiet_start, expected >> 17, expected & 32'h1ffff));
      end
    end
  end

  cw_bwa #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .bwa_cfg_req       (cfg_req),
      .bwa_cfg_write     (cfg_write),
      .bwa_cfg_addr      (cfg_addr),
      .bwa_cfg_wdata     (cfg_wdata),
      .bwa_cfg_ack       (cfg_ack),
      .bwa_cfg_rdata     (cfg_rdata),
      .bwa_cfg_error     (cfg_error),
      .bwa_init_done     (init_done),
      .dsf_sync          (dsf_sync),
      .dsf_sync_frame    (dsf_sync_frame),
      .bwa_map_valid     (map_valid),
      .bwa_map_ready     (map_ready),
      .bwa_map_data      (map_data),
      .bwa_map_last      (map_last),
      .bwa_map_empty     (map_empty),
      .bwa_desc_valid    (desc_valid),
      .bwa_desc_ready    (desc_ready),
      .bwa_desc_data     (desc_data),
      .bwa_rec_valid     (rec_valid),
      .bwa_rec_ready     (rec_ready),
      .bwa_rec_data      (rec_data),
      .usd_rpt_valid     (rpt_valid),
      .usd_rpt_ready     (rpt_ready),
      .usd_rpt_alloc     (rpt_alloc),
      .usd_rpt_words     (rpt_words),
      .usd_rpt_seq       (rpt_seq),
      .usd_bh_valid      (bh_valid),
      .usd_bh_onu        (bh_onu),
      .usd_bh_pending    (bh_pending),
      .rng_quiet_req     (quiet_req),
      .rng_quiet_units   (quiet_units),
      .rng_quiet_rate    (quiet_rate_in),
      .bwa_quiet_ack     (quiet_ack),
      .bwa_quiet_frame   (quiet_frame),
      .bwa_quiet_start   (quiet_start),
      .rng_range_req     (range_req),
      .rng_range_onu     (range_onu),
      .rng_range_rate    (range_rate),
      .bwa_range_ack     (range_ack),
      .rng_onu_active    (onu_active),
      .bwa_deadline_alarm(deadline_alarm)
  );

  // background reports, one per cycle over every allocation ID, held off
  // around each frame sync so that each counts in a known map
  bit report_stream = 0;
  bit report_hold = 0;
  int report_next = 0;
  int reports_sent = 0;

  always @(negedge clk) begin
    if (report_stream && !report_hold) begin
      rpt_valid <= 1'b1;
      rpt_alloc <= 12'(report_next);
      // a fixed pseudo-random sequence, so the build times do not move with
      // the random draws of the tests before
      rpt_words <= 24'(((longint'(report_next) * 2654435761 + longint'(reports_sent) * 40503) >> 9) % 601);
      // burst numbers from the newest descriptor seen back to past the kept
      // maps, so that some reports have grants taken off
      rpt_seq <= desc_last_seq - 16'((reports_sent * 37) % 3001);
      report_next <= (report_next + 1) % ALLOC_COUNT;
    end else if (report_stream) begin
      rpt_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (report_stream && rpt_valid && rpt_ready) begin
      model.report(int'(rpt_alloc), int'(rpt_words), int'(rpt_seq));
      reports_sent++;
    end
  end

  // output consumers with random backpressure, compared item by item
  // Readiness comes from a generator of its own, restarted before the build
  // time runs, so their figures stay put when other tests change.
  bit [31:0] ready_state = 32'h1234_5678;

  function automatic bit [31:0] ready_step(bit [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  always @(negedge clk) begin
    bit [31:0] a, b, c;
    a = ready_step(ready_state);
    b = ready_step(a);
    c = ready_step(b);
    ready_state <= c;
    map_ready  <= ((a % 100) < ready_percent);
    desc_ready <= ((b % 100) < ready_percent);
    rec_ready  <= ((c % 100) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && map_valid && map_ready) begin
      map_seen++;
      if (model.map_items.size() == 0)
        check(0, $sformatf("unexpected map item %h", {map_empty, map_last, map_data}));
      else begin
        bit [65:0] expected;
        expected = model.map_items.pop_front();
        check({map_empty, map_last, map_data} == expected, $sformatf(
              "map item %h, expected %h", {map_empty, map_last, map_data}, expected));
      end
    end
    if (rst_n && desc_valid && desc_ready) begin
      desc_seen++;
      desc_last_seq = desc_data[80:65];
      if (desc_data[1:0] == 2'd1) quiet_seen++;
      if (desc_data[1:0] == 2'd2) ranging_seen++;
      if (model.desc_items.size() == 0) check(0, $sformatf("unexpected descriptor %h", desc_data));
      else begin
        bit [80:0] expected;
        expected = model.desc_items.pop_front();
        check(desc_data == expected, $sformatf("descriptor %h, expected %h", desc_data, expected));
      end
    end
    if (rst_n && rec_valid && rec_ready) begin
      rec_seen++;
      if (model.rec_items.size() == 0) check(0, $sformatf("unexpected record %h", rec_data));
      else begin
        bit [55:0] expected;
        int record_class;
        expected = model.rec_items.pop_front();
        record_class = model.rec_class.pop_front();
        check(rec_data == expected, $sformatf("record %h, expected %h", rec_data, expected));
        if (rec_data[0]) begin
          int a;
          a = int'(rec_data[22:11]);
          if (record_class >= 0) seen_class_words[record_class] += longint'(rec_data[39:23]);
          rec_granted[a] = (rec_granted.exists(a) ? rec_granted[a] : 0) + int'(rec_data[39:23]);
          rec_last_seq[a] = rec_data[55:40];
        end
      end
    end
  end

  // configuration port master
  task automatic cfg_access(bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    int waited = 0;
    cfg_req   <= 1'b1;
    cfg_write <= write;
    cfg_addr  <= addr;
    cfg_wdata <= wdata;
    do begin
      @(negedge clk);
      waited++;
    end while (cfg_ack !== 1'b1 && waited < 40);
    check(waited <= 13, $sformatf(
          "configuration access to %h acknowledged after %0d cycles", addr, waited));
    rdata = cfg_rdata;
    error = cfg_error;
    cfg_req <= 1'b0;
    @(negedge clk);
  endtask

  task automatic cfg_write_ok(bit [19:0] addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit error;
    cfg_access(1, addr, wdata, rdata, error);
    check(!error, $sformatf("write to %h refused", addr));
  endtask

  task automatic cfg_read(bit [19:0] addr, output bit [31:0] rdata);
    bit error;
    cfg_access(0, addr, 0, rdata, error);
    check(!error, $sformatf("read of %h refused", addr));
  endtask

  function automatic bit [31:0] alloc_word0(alloc_t e);
    return {e.en, 1'b0, e.cls, 1'b0, 3'(e.k - 1), 16'd0, 8'(e.onu)};
  endfunction

  function automatic bit [31:0] profile_word(profile_t p);
    return {p.en, 6'd0, p.rate, 8'(p.period), 4'd0, 12'(p.overhead)};
  endfunction

  // write the entries of a table that differ from the shadow bank
  task automatic write_table(bwa_table t);
    bwa_table s = model.shadow();
    foreach (t.allocs[a]) begin
      bit [19:0] base = 20'h10000 + 20'(a * 16);
      if (alloc_word0(t.allocs[a]) != alloc_word0(s.allocs[a]))
        cfg_write_ok(base, alloc_word0(t.allocs[a]));
      if (t.allocs[a].size != s.allocs[a].size) cfg_write_ok(base + 4, 32'(t.allocs[a].size));
      if (t.allocs[a].rates != s.allocs[a].rates) cfg_write_ok(base + 8, t.allocs[a].rates);
      if (t.allocs[a].weight != s.allocs[a].weight)
        cfg_write_ok(base + 12, 32'(t.allocs[a].weight));
      s.allocs[a] = t.allocs[a];
    end
    foreach (t.onus[o]) begin
      if (profile_word(t.onus[o]) != profile_word(s.onus[o])) begin
        cfg_write_ok(20'h30000 + 20'(o * 4), profile_word(t.onus[o]));
        s.onus[o] = t.onus[o];
      end
    end
  endtask

  // read back a few shadow entries
  task automatic read_back(int count);
    bwa_table s = model.shadow();
    bit [31:0] rdata;
    for (int n = 0; n < count; n++) begin
      int a = $urandom_range(ALLOC_COUNT - 1);
      int o = $urandom_range(ONU_COUNT - 1);
      int word = $urandom_range(3);
      bit [31:0] expected;
      case (word)
        0: expected = alloc_word0(s.allocs[a]);
        1: expected = 32'(s.allocs[a].size);
        2: expected = s.allocs[a].rates;
        default: expected = 32'(s.allocs[a].weight);
      endcase
      cfg_read(20'h10000 + 20'(a * 16 + word * 4), rdata);
      check(rdata == expected, $sformatf(
            "allocation %0d word %0d reads %h, expected %h", a, word, rdata, expected));
      cfg_read(20'h30000 + 20'(o * 4), rdata);
      check(rdata == profile_word(s.onus[o]), $sformatf(
            "ONU %0d profile reads %h, expected %h", o, rdata, profile_word(s.onus[o])));
    end
  endtask

  task automatic commit();
    cfg_write_ok(REG_COMMIT, 32'h1);
    model.write_commit();
  endtask

  // one frame sync; the map of the next frame is expected
  task automatic sync(bit fallback = 0);
    if (report_stream) begin
      report_hold = 1;
      @(negedge clk);
      @(negedge clk);
    end
    dsf_sync <= 1'b1;
    dsf_sync_frame <= 51'(model.frame - 1);
    model.sync_seen();
    model.build(fallback);
    @(negedge clk);
    dsf_sync <= 1'b0;
    // the map starts two cycles after the sync
    if (report_stream) @(negedge clk);
    report_hold = 0;
  endtask

  // wait until every expected item has come out and the allocator is idle
  task automatic drain(output int cycles);
    longint start = cycle;
    do
      @(negedge clk);
    while ((model.map_items.size() != 0 || model.desc_items.size() != 0 ||
            model.rec_items.size() != 0 || dut.u_seq.map_state != 4'd1) && cycle - start < 200000);
    check(
        model.map_items.size() == 0 && model.desc_items.size() == 0 && model.rec_items.size() == 0,
        $sformatf(
        "outputs missing after %0d cycles: %0d map, %0d descriptors, %0d records",
        cycle - start,
        model.map_items.size(),
        model.desc_items.size(),
        model.rec_items.size()
        ));
    cycles = int'(cycle - start);
    // grants class by class against the model's
    for (int c = 0; c < 4; c++)
      check(seen_class_words[c] == model.class_words[c], $sformatf(
            "class %0d granted %0d words, model %0d", c, seen_class_words[c], model.class_words[c]));
    repeat (4) @(negedge clk);
  endtask

  task automatic check_status();
    bit [31:0] status, misses, structures;
    cfg_read(REG_STATUS, status);
    check(
        status[0] == model.active && status[1] == model.commit_pending && status[2] == model.refused
          && status[3] == model.refused_placement && status[4] == model.refused_count
          && status[5] == model.last_fallback && status[6] == model.range_none,
        $sformatf(
        "status %h: bank %0d pending %0d refused %0d/%0d/%0d fallback %0d expected",
        status,
        model.active,
        model.commit_pending,
        model.refused,
        model.refused_placement,
        model.refused_count,
        model.last_fallback
        ));
    cfg_read(REG_MISSES, misses);
    check(misses == model.misses, $sformatf(
          "deadline misses %0d, expected %0d", misses, model.misses));
    cfg_read(REG_STRUCTURES, structures);
    check(structures == model.structures[model.active], $sformatf(
          "structures %0d, expected %0d", structures, model.structures[model.active]));
  endtask

  task automatic frames(int count);
    int cycles;
    for (int n = 0; n < count; n++) begin
      sync();
      drain(cycles);
    end
  endtask

  // random tables, each committed and followed for a few frames
  task automatic random_tables(int count);
    int cycles;
    for (int n = 0; n < count; n++) begin
      if (!generator.randomize()) $fatal(1, "randomize failed");
      write_table(generator.table_out);
      read_back(4);
      commit();
      sync();
      drain(cycles);
      check_status();
      $display("table %0d: %s, %0d bursts, %0d structures, map built in %0d cycles", n,
               model.refused ? "refused" : "accepted", model.schedule[model.active].size(),
               model.structures[model.active], cycles);
      frames(3);
    end
  endtask

  // a table whose bursts overlap is refused and the old bank stays
  task automatic refused_table();
    bwa_table t = model.banks[model.active].copy();
    bit [31:0] rdata;
    bit error;
    int cycles;
    int old_bank = model.active;
    foreach (t.allocs[a]) t.allocs[a].en = 0;
    foreach (t.onus[o]) t.onus[o].en = 0;
    // ONU 0 with two bursts of 30,000 units and ONU 1 with one of 20,000
    t.onus[0]   = '{en: 1, rate: 1, period: 0, overhead: 40};
    t.onus[1]   = '{en: 1, rate: 1, period: 0, overhead: 40};
    t.allocs[0] = '{en: 1, cls: 0, k: 2, onu: 0, size: 15000, rates: 0, weight: 0};
    t.allocs[1] = '{en: 1, cls: 0, k: 1, onu: 1, size: 9000, rates: 0, weight: 0};
    write_table(t);
    commit();
    // table accesses are refused while the commit is pending
    cfg_access(1, 20'h10000, 32'h0, rdata, error);
    check(error, "table write accepted while a commit was pending");
    cfg_access(0, 20'h30000, 32'h0, rdata, error);
    check(error && rdata == 0, "profile read accepted while a commit was pending");
    sync();
    drain(cycles);
    check(model.refused && model.refused_placement && model.active == old_bank,
          "model did not refuse the table");
    check_status();
    frames(2);
  endtask

  // more fixed structures than 2 x ALLOC_COUNT are refused before placement
  task automatic too_many_structures();
    bwa_table t = model.banks[model.active].copy();
    int cycles;
    int old_bank = model.active;
    foreach (t.allocs[a]) begin
      t.allocs[a].en = (a < ALLOC_COUNT / 4 + 1);
      t.allocs[a].cls = 0;
      t.allocs[a].k = 8;
      t.allocs[a].onu = a % 4;
      t.allocs[a].size = 0;
    end
    foreach (t.onus[o]) t.onus[o] = '{en: (o < 4), rate: 1, period: 0, overhead: 8};
    write_table(t);
    commit();
    sync();
    drain(cycles);
    check(model.refused && model.refused_count && model.active == old_bank,
          "model did not refuse the table for its size");
    check_status();
    frames(1);
  endtask

  // a commit written in the sync cycle takes effect at the following sync
  task automatic commit_in_sync_cycle();
    int cycles;
    if (!generator.randomize() with {max_bursts == 2;}) $fatal(1, "randomize failed");
    write_table(generator.table_out);
    cfg_req   <= 1'b1;
    cfg_write <= 1'b1;
    cfg_addr  <= REG_COMMIT;
    cfg_wdata <= 32'h1;
    // the request is seen in the same cycle as the sync
    sync();
    model.write_commit();
    while (cfg_ack !== 1'b1) @(negedge clk);
    cfg_req <= 1'b0;
    drain(cycles);
    check_status();
    check(model.commit_pending, "model lost the commit written in the sync cycle");
    frames(2);
    check_status();
  endtask

  // Syncs faster than the map: a second sync ONU_COUNT / 2 cycles after the
  // first ends the message pass (ONU_COUNT cycles), so the map goes out as
  // the fallback.
  task automatic forced_deadline(bit with_commit);
    int cycles;
    int alarms_before = alarms;
    if (with_commit) begin
      if (!generator.randomize()) $fatal(1, "randomize failed");
      write_table(generator.table_out);
      commit();
    end
    sync(1);
    repeat (ONU_COUNT / 2) @(negedge clk);
    sync(0);
    drain(cycles);
    check(alarms == alarms_before + 1, $sformatf(
          "%0d deadline alarms, expected 1", alarms - alarms_before));
    check_status();
    frames(1);
  endtask

  // A sync that arrives during the grant pass: the demand pass has run, the
  // map falls back to the fixed schedule and nothing is taken off demand.
  task automatic deadline_in_grant_pass();
    int cycles;
    int alarms_before = alarms;
    random_reports(100, 3000);
    dsf_sync <= 1'b1;
    dsf_sync_frame <= 51'(model.frame - 1);
    model.sync_seen();
    model.build(1, 1);
    @(negedge clk);
    dsf_sync <= 1'b0;
    for (int n = 0; n < 20000 && dut.u_seq.map_state != 4'd7; n++) @(negedge clk);
    repeat (2) @(negedge clk);
    check(dut.u_seq.map_state == 4'd7, "deadline test: grant pass not reached");
    sync(0);
    drain(cycles);
    check(alarms == alarms_before + 1, $sformatf(
          "%0d deadline alarms, expected 1", alarms - alarms_before));
    check_status();
    check_demand(4);
    frames(1);
  endtask

  // map build cycles from the sync, with and without the commit check
  task automatic build_time(string label, bwa_table t);
    bit [31:0] commit_cycles, check_cycles, steady_cycles, bursts;
    int cycles;
    ready_state = 32'h1234_5678;
    write_table(t);
    commit();
    sync();
    drain(cycles);
    cfg_read(REG_MAP_CYCLES, commit_cycles);
    cfg_read(REG_CHECK_CYCLES, check_cycles);
    cfg_read(REG_BURSTS, bursts);
    check_status();
    sync();
    drain(cycles);
    cfg_read(REG_MAP_CYCLES, steady_cycles);
    $display(
        "map build %s: %0d allocation IDs, %0d structures, %0d bursts: %0d cycles with the commit check (check %0d), %0d cycles without; %0.1f cycles per ID",
        label, ALLOC_COUNT, model.structures[model.active], bursts, commit_cycles, check_cycles,
        steady_cycles, real'(commit_cycles) / ALLOC_COUNT);
    check(!model.refused, "build-time table refused");
    check(commit_cycles <= DEADLINE && steady_cycles <= DEADLINE, $sformatf(
          "map build %0d / %0d cycles over the deadline", commit_cycles, steady_cycles));
    check(commit_cycles <= 17 * ALLOC_COUNT, $sformatf(
          "map build %0d cycles over 17 per allocation ID", commit_cycles));
  endtask

  // All four classes with multiburst while reports arrive for every
  // allocation ID: fixed flows with four bursts (two on 256 ONUs) and one
  // burst, assured, non-assured and best-effort flows on every ONU.
  task automatic class_build_time();
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int per_onu = ALLOC_COUNT / ONU_COUNT;
    int bursts = (ONU_COUNT > 128) ? 2 : 4;
    bit [31:0] commit_cycles, check_cycles, cycles_now, worst;
    int cycles;
    foreach (t.onus[o]) t.onus[o] = '{en: 1, rate: 1, period: 1 + (o % 3), overhead: 20};
    foreach (t.allocs[a]) begin
      int r = (a % per_onu) % 8;
      int o = a / per_onu;
      case (r)
        0: t.allocs[a] = '{en: 1, cls: 0, k: bursts, onu: o, size: 2, rates: 0, weight: 0};
        1: t.allocs[a] = '{en: 1, cls: 0, k: 1, onu: o, size: 4, rates: 0, weight: 0};
        2, 3: t.allocs[a] = '{en: 1, cls: 1, k: 1, onu: o, size: 0, rates: {16'd40, 16'd20}, weight: 1};
        4, 5: t.allocs[a] = '{en: 1, cls: 2, k: 1, onu: o, size: 0, rates: {16'd100, 16'd5}, weight: 2};
        default: t.allocs[a] = '{en: 1, cls: 3, k: 1, onu: o, size: 0, rates: {16'd100, 16'd0}, weight: 1};
      endcase
    end
    write_table(t);
    settings(8, 8, 2);
    commit();
    report_next = 0;
    reports_sent = 0;
    ready_state = 32'h1234_5678;
    report_stream = 1;
    sync();
    drain(cycles);
    cfg_read(REG_MAP_CYCLES, commit_cycles);
    cfg_read(REG_CHECK_CYCLES, check_cycles);
    check_status();
    worst = 0;
    for (int f = 0; f < 4; f++) begin
      sync();
      drain(cycles);
      cfg_read(REG_MAP_CYCLES, cycles_now);
      if (cycles_now > worst) worst = cycles_now;
    end
    report_stream = 0;
    rpt_valid <= 1'b0;
    @(negedge clk);
    $display(
        "map build all classes: %0d allocation IDs, %0d fixed bursts, %0d dynamic bursts, %0d reports: %0d cycles with the commit check (check %0d), at most %0d without; %0.1f cycles per ID",
        ALLOC_COUNT, model.schedule[model.active].size(), model.placed_count, reports_sent,
        commit_cycles, check_cycles, worst, real'(commit_cycles) / ALLOC_COUNT);
    check(!model.refused, "build-time table refused");
    check(model.placed_count > 0, "no dynamic bursts in the build-time maps");
    check(commit_cycles <= DEADLINE && worst <= DEADLINE, $sformatf(
          "map build %0d / %0d cycles over the deadline", commit_cycles, worst));
    check(commit_cycles <= 17 * ALLOC_COUNT && worst <= 17 * ALLOC_COUNT, $sformatf(
          "map build %0d / %0d cycles over 17 per allocation ID", commit_cycles, worst));
    check_demand(4);
  endtask

  // every allocation ID fixed, on ONUs with one or two bursts
  function automatic bwa_table full_table();
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int per_onu = ALLOC_COUNT / ONU_COUNT;
    foreach (t.onus[o]) t.onus[o] = '{en: 1, rate: 1, period: 1 + (o % 3), overhead: 8};
    foreach (t.allocs[a]) begin
      int o = a / per_onu;
      int k = ((o % 2) == 1 && (a % per_onu) < 2) ? 2 : 1;
      t.allocs[a] = '{en: 1, cls: 0, k: k, onu: o, size: a % 2, rates: 0, weight: 0};
    end
    return t;
  endfunction

  // Eight bursts on each of up to 64 ONUs, one allocation in all eight and
  // the rest in the first, so the check walks every list eight times.
  function automatic bwa_table eight_burst_table();
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int onus = (ONU_COUNT < 64) ? ONU_COUNT : 64;
    int per_onu = ALLOC_COUNT / onus;
    for (int o = 0; o < onus; o++) t.onus[o] = '{en: 1, rate: 1, period: 1, overhead: 8};
    foreach (t.allocs[a]) begin
      t.allocs[a] = '{
          en: 1,
          cls: 0,
          k: ((a % per_onu) == 0) ? 8 : 1,
          onu: a / per_onu,
          size: 0,
          rates: 0,
          weight: 0
      };
    end
    return t;
  endfunction

  // reset while a map is being published, then an access in the first
  // cycle of init_done and map 0 again
  task automatic reset_mid_map();
    bit [31:0] rdata;
    bit error;
    int cycles;
    sync();
    for (int n = 0; n < 20000 && dut.u_seq.map_state != 4'd5; n++) @(negedge clk);
    repeat (20) @(negedge clk);
    check(dut.u_seq.map_state == 4'd5, "reset test: map not in publication");
    rst_n <= 1'b0;
    repeat (5) begin
      @(negedge clk);
      check(!map_valid && !desc_valid && !rec_valid && !init_done && !cfg_ack,
            "outputs active during reset");
    end
    model.reset();
    desc_last_seq = 16'hffff;
    rec_last_seq.delete();
    range_acks = 0;
    foreach (seen_class_words[c]) shown_class_words[c] += seen_class_words[c];
    seen_class_words = '{0, 0, 0, 0};
    rst_n   <= 1'b1;
    cfg_req <= 1'b0;
    while (init_done !== 1'b1) begin
      @(negedge clk);
      if (init_done !== 1'b1)
        check(!map_valid && !desc_valid && !rec_valid && !rpt_ready, $sformatf(
              "outputs active during initialization: %0d%0d%0d%0d",
              map_valid,
              desc_valid,
              rec_valid,
              rpt_ready
              ));
    end
    model.build(0);
    cfg_access(0, REG_STATUS, 0, rdata, error);
    check(!error && rdata == 32'h0, $sformatf(
          "first access after initialization: status %h error %0d", rdata, error));
    drain(cycles);
    read_back(4);
    frames(1);
  endtask

  // Reports for the next map, each taken while no map is being built. A
  // report without a burst number names the newest descriptor seen.
  task automatic send_reports(int alloc[$], int words[$], int seqs[$] = {});
    foreach (alloc[n]) begin
      bit [15:0] report_seq = (n < seqs.size()) ? 16'(seqs[n]) : desc_last_seq;
      rpt_valid <= 1'b1;
      rpt_alloc <= 12'(alloc[n]);
      rpt_words <= 24'(words[n]);
      rpt_seq <= report_seq;
      @(negedge clk);
      check(rpt_ready, "report not taken");
      model.report(alloc[n], words[n], int'(report_seq));
    end
    rpt_valid <= 1'b0;
  endtask

  // a burst header with the message-pending flag
  task automatic pending_flag(int onu);
    bh_valid <= 1'b1;
    bh_onu <= 8'(onu);
    bh_pending <= 1'b1;
    @(negedge clk);
    bh_valid <= 1'b0;
    if (onu < ONU_COUNT) model.msg_pending[onu] = 1;
  endtask

  // demand after the last map, read back for some allocation IDs
  task automatic check_demand(int count);
    bit [31:0] rdata;
    for (int n = 0; n < count; n++) begin
      int a = $urandom_range(ALLOC_COUNT - 1);
      cfg_read(WIN_DEMAND + 20'(a * 4), rdata);
      check(rdata == 32'(model.state[a].demand), $sformatf(
            "demand of %0d reads %0d, expected %0d", a, rdata, model.state[a].demand));
    end
  endtask

  task automatic settings(int quantum, int age_limit, int poll_period);
    cfg_write_ok(REG_QUANTUM, 32'(quantum));
    cfg_write_ok(REG_AGEING, {16'd0, 8'(poll_period), 8'(age_limit)});
    model.quantum = quantum;
    model.age_limit = age_limit;
    model.poll_period = poll_period;
  endtask

  // random reports for the non-fixed allocations of the active table
  // random reports for the non-fixed allocations of the active table, from
  // the allocation's last burst or from a descriptor up to a few maps back
  task automatic random_reports(int percent, int max_words);
    int alloc[$], words[$], seqs[$];
    bwa_table t = model.banks[model.active];
    foreach (t.allocs[a]) begin
      if (t.allocs[a].en && t.allocs[a].cls != 0 && $urandom_range(99) < percent) begin
        alloc.push_back(a);
        words.push_back($urandom_range(max_words));
        if (rec_last_seq.exists(a) && $urandom_range(1)) seqs.push_back(int'(rec_last_seq[a]));
        else seqs.push_back(int'(desc_last_seq - 16'($urandom_range(300))));
      end
    end
    alloc.push_back(ALLOC_COUNT + $urandom_range(3));
    words.push_back(5);
    seqs.push_back(0);
    send_reports(alloc, words, seqs);
  endtask

  // random tables of all four classes, followed with random reports
  task automatic class_tables(int count, int follow);
    int cycles;
    bit [31:0] dynamic;
    for (int n = 0; n < count; n++) begin
      if (!generator.randomize() with {dynamic_flows > 0;}) $fatal(1, "randomize failed");
      write_table(generator.table_out);
      commit();
      settings($urandom_range(0, 40), $urandom_range(0, 4), $urandom_range(0, 3));
      for (int f = 0; f < follow; f++) begin
        if ($urandom_range(3) == 0) pending_flag($urandom_range(ONU_COUNT - 1));
        random_reports(60, (f % 2) ? 300 : 4000);
        sync();
        drain(cycles);
        check_demand(4);
      end
      cfg_read(REG_DYNAMIC, dynamic);
      check(dynamic == {16'(model.deferred_count), 16'(model.placed_count)}, $sformatf(
            "DYNAMIC reads %h, expected %0d placed and %0d deferred", dynamic, model.placed_count,
            model.deferred_count));
      check_status();
      $display("class table %0d: %s, %0d fixed bursts, last map %0d dynamic bursts, %0d deferred", n,
               model.refused ? "refused" : "accepted", model.schedule[model.active].size(),
               model.placed_count, model.deferred_count);
    end
  endtask

  // A reported backlog is granted over the following maps and no more: the
  // grants seen on the record stream add up to the report.
  task automatic backlog_followed();
    bwa_table t = model.banks[model.active].copy();
    int alloc[$], words[$];
    int granted[int];
    int cycles;
    foreach (t.allocs[a]) t.allocs[a].en = 0;
    foreach (t.onus[o]) t.onus[o].en = 0;
    t.onus[1] = '{en: 1, rate: 0, period: 0, overhead: 30};
    t.onus[2] = '{en: 1, rate: 1, period: 0, overhead: 30};
    t.allocs[3] = '{en: 1, cls: 1, k: 1, onu: 1, size: 0, rates: {16'd2000, 16'd700}, weight: 1};
    t.allocs[4] = '{en: 1, cls: 2, k: 1, onu: 1, size: 0, rates: {16'd900, 16'd100}, weight: 2};
    t.allocs[5] = '{en: 1, cls: 3, k: 1, onu: 2, size: 0, rates: {16'd1200, 16'd0}, weight: 3};
    t.allocs[6] = '{en: 1, cls: 3, k: 1, onu: 2, size: 0, rates: {16'd1200, 16'd0}, weight: 1};
    write_table(t);
    commit();
    // an age limit of one map clears what earlier tests left behind
    settings(400, 1, 0);
    sync();
    drain(cycles);
    settings(400, 0, 0);
    alloc = '{3, 4, 5, 6};
    words = '{5000, 3000, 4000, 4000};
    send_reports(alloc, words);
    model.granted.delete();
    rec_granted.delete();
    for (int f = 0; f < 12; f++) begin
      sync();
      drain(cycles);
      // credits of 1,200 and 400 words a map share by weight 3 to 1
      if (f == 2)
        check(rec_granted[5] == 3600 && rec_granted[6] == 1200, $sformatf(
              "weights 3 and 1 gave %0d and %0d words in three maps", rec_granted[5], rec_granted[6]));
    end
    foreach (alloc[n]) begin
      int total = model.granted.exists(alloc[n]) ? model.granted[alloc[n]] : 0;
      check(total == words[n], $sformatf("allocation %0d granted %0d words of a %0d-word backlog",
                                          alloc[n], total, words[n]));
      check(model.state[alloc[n]].demand == 0, $sformatf(
            "allocation %0d still has demand %0d", alloc[n], model.state[alloc[n]].demand));
    end
    check_demand(2);
  endtask

  // Reports and grants cross: a report from the burst of map F is lowered by
  // the grants of the maps after F, up to the five most recent, each one word
  // short. Expected demand comes from the grants counted on the record stream.
  task automatic grants_in_flight();
    bwa_table t = model.banks[model.active].copy();
    int alloc[$], words[$], seqs[$];
    int per_map[$];
    int first_seq, before_seq, model_stale;
    int cycles, granted_before, taken, demand;
    bit [31:0] rdata, stale_before;
    foreach (t.allocs[a]) t.allocs[a].en = 0;
    foreach (t.onus[o]) t.onus[o].en = 0;
    t.onus[1] = '{en: 1, rate: 0, period: 0, overhead: 30};
    t.allocs[7] = '{en: 1, cls: 3, k: 1, onu: 1, size: 0, rates: {16'd1000, 16'd0}, weight: 1};
    write_table(t);
    commit();
    settings(1000, 1, 0);
    sync();
    drain(cycles);
    settings(1000, 0, 0);
    rec_granted.delete();

    // 3,000 words reported from the newest map go out as three grants
    send_reports('{7}, '{3000});
    for (int f = 0; f < 3; f++) begin
      granted_before = rec_granted.exists(7) ? rec_granted[7] : 0;
      sync();
      drain(cycles);
      per_map.push_back((rec_granted.exists(7) ? rec_granted[7] : 0) - granted_before);
      if (f == 0) first_seq = int'(rec_last_seq[7]);
    end
    check(per_map[0] == 1000 && per_map[1] == 1000 && per_map[2] == 1000, $sformatf(
          "backlog of 3,000 granted as %0d, %0d and %0d", per_map[0], per_map[1], per_map[2]));

    // The ONU saw 2,000 left after the first grant. The two grants after it
    // cover that but for a word each, which is all that is granted again.
    send_reports('{7}, '{2000}, '{first_seq});
    sync();
    drain(cycles);
    demand = 2000 - (per_map[1] - 1) - (per_map[2] - 1);
    check(demand == 2 && rec_granted[7] == 3000 + demand, $sformatf(
          "backlog of 3,000 with a crossing report granted %0d words in all, expected %0d",
          rec_granted[7], 3000 + demand));
    cfg_read(WIN_DEMAND + 20'(7 * 4), rdata);
    check(rdata == 0, $sformatf("demand after the crossing report reads %0d", rdata));

    // A report from the map before the five kept ones has all five taken
    // off. One from before that is dropped and counted as stale. The last
    // map granted the two words, so its burst is the newest descriptor.
    before_seq = int'(desc_last_seq);
    send_reports('{7}, '{2500});
    per_map.delete();
    for (int f = 0; f < 5; f++) begin
      granted_before = rec_granted[7];
      sync();
      drain(cycles);
      per_map.push_back(rec_granted[7] - granted_before);
    end
    taken = 0;
    foreach (per_map[f]) taken += (per_map[f] > 0) ? per_map[f] - 1 : 0;
    check(taken == 2497, $sformatf("the kept maps granted %0d words less one a grant, not 2,497",
                                   taken));
    cfg_read(REG_STALE_REPORTS, stale_before);
    model_stale = model.stale_reports;
    send_reports('{7}, '{4000}, '{before_seq});
    sync();
    drain(cycles);
    demand = 4000 - taken;
    cfg_read(WIN_DEMAND + 20'(7 * 4), rdata);
    check(rdata == 32'((demand > 1000) ? demand - 1000 : 0), $sformatf(
          "old report of 4,000 with %0d words taken off leaves demand %0d", taken, rdata));
    demand = (demand > 1000) ? demand - 1000 : 0;
    granted_before = rec_granted[7];
    send_reports('{7}, '{4000}, '{first_seq});
    sync();
    drain(cycles);
    check(rec_granted[7] - granted_before == demand, $sformatf(
          "stale report of 4,000: %0d words granted after it, expected %0d", rec_granted[7] - granted_before,
          demand));
    cfg_read(REG_STALE_REPORTS, rdata);
    check(rdata - stale_before == 1 && model.stale_reports - model_stale == 1, $sformatf(
          "STALE_REPORTS went from %0d to %0d, model from %0d to %0d, after one stale report",
          stale_before, rdata, model_stale, model.stale_reports));
    check_demand(2);
  endtask

  // A polled allocation has no wanted share, so its credit is cleared: after
  // a grant that leaves credit over, two polled maps, then a new report, the
  // share is held to one map's credit gain.
  task automatic credit_after_polls();
    bwa_table t = model.banks[model.active].copy();
    int cycles, granted_before;
    int per_map[$];
    foreach (t.allocs[a]) t.allocs[a].en = 0;
    foreach (t.onus[o]) t.onus[o].en = 0;
    t.onus[1] = '{en: 1, rate: 0, period: 0, overhead: 30};
    t.allocs[11] = '{en: 1, cls: 2, k: 1, onu: 1, size: 0, rates: {16'd2507, 16'd62}, weight: 6};
    write_table(t);
    commit();
    settings(215, 1, 1);
    sync();
    drain(cycles);
    settings(215, 0, 1);
    rec_granted.delete();
    send_reports('{11}, '{1275});
    for (int f = 0; f < 4; f++) begin
      if (f == 3) send_reports('{11}, '{3719});
      granted_before = rec_granted.exists(11) ? rec_granted[11] : 0;
      sync();
      drain(cycles);
      per_map.push_back((rec_granted.exists(11) ? rec_granted[11] : 0) - granted_before);
    end
    check(per_map[0] == 1275 && per_map[1] == 0 && per_map[2] == 0 && per_map[3] == 62 + 6 * 215,
          $sformatf("grants %0d, %0d, %0d and %0d; expected 1,275, two polls and %0d",
                    per_map[0], per_map[1], per_map[2], per_map[3], 62 + 6 * 215));
  endtask

  // Descriptor numbers wrap at 2^16. Maps of 512 fixed bursts bring them
  // close to the wrap, then tables of all four classes take reports across it.
  task automatic sequence_wrap();
    int cycles;
    int guard = 0;
    write_table(eight_burst_table());
    commit();
    while ((model.seq % 65536) < 65536 - 700 && guard < 400) begin
      sync();
      drain(cycles);
      guard++;
    end
    check((model.seq % 65536) >= 65536 - 700, $sformatf(
          "descriptor numbers at %0d after %0d maps, short of the wrap", model.seq, guard));
    for (int n = 0; n < 4 && model.seq < 65536 + 200; n++) class_tables(1, 6);
    check(model.seq >= 65536 + 200, $sformatf("descriptor numbers did not wrap: %0d", model.seq));
  endtask

  // ageing drops an old demand; an idle allocation is polled
  task automatic ageing_and_polls();
    int alloc[$], words[$];
    int cycles;
    settings(5, 3, 2);
    alloc = '{3, 4};
    words = '{50000, 60000};
    send_reports(alloc, words);
    for (int f = 0; f < 6; f++) begin
      sync();
      drain(cycles);
      check_demand(1);
    end
    check(model.state[3].demand == 0 && model.state[4].demand == 0, "demand did not age out");
  endtask

  // Polls without room. Two single-burst fixed flows leave between
  // free_low and free_high units at the end of the frame, and three idle
  // allocations (classes 1 to 3) on ONUs 2 to 4 are polled in every map.
  // Only one or two of their bursts fit, and DYNAMIC counts the others. With
  // a message slot on ONU 2 and less than 260 units free, its forced size-0
  // grant is sized and then refused by placement, which counts it once.
  task automatic polls_without_room(int free_low, int free_high, int maps, int slot_period = 0);
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int cycles, burst_units, bytes, poll_region, fixed_region, free_units = -1;
    int room, fit = 0;
    bit [31:0] dynamic;
    for (int o = 0; o < 5; o++) t.onus[o] = '{en: 1, rate: 0, period: 0, overhead: 60};
    t.onus[2].period = slot_period;
    for (int c = 1; c <= 3; c++)
      t.allocs[8 * c] = '{en: 1, cls: 2'(c), k: 1, onu: 1 + c, size: 0,
                          rates: {16'd400, 16'd100}, weight: 1};

    // Fixed sizes that leave the free units in the range. A codeword more
    // adds 168 units at once, so the first flow moves in steps of 4 units to
    // fill the steps of the second.
    for (int first = 7000; first < 7060 && free_units < 0; first++) begin
      burst_size(first + 8, 0, burst_units, bytes);
      fixed_region = 60 + burst_units;
      for (int second = 8000; second < 12000 && free_units < 0; second++) begin
        int left;
        burst_size(second + 8, 0, burst_units, bytes);
        left = UNITS_PER_FRAME - fixed_region - 60 - burst_units;
        if (left inside {[free_low : free_high]}) begin
          t.allocs[0] = '{en: 1, cls: 0, k: 1, onu: 0, size: first, rates: 0, weight: 0};
          t.allocs[1] = '{en: 1, cls: 0, k: 1, onu: 1, size: second, rates: 0, weight: 0};
          free_units = left;
        end
      end
    end
    check(free_units >= 0, $sformatf("no fixed size leaves %0d to %0d units", free_low, free_high));
    write_table(t);
    commit();
    settings(0, 0, 1);

    // Bursts that fit, worked out from the word limit: a poll's burst of 2
    // words needs a limit of 2 words, and each one placed takes its region
    // off the single free interval.
    burst_size(2, 0, burst_units, bytes);
    poll_region = 60 + burst_units;
    room = free_units;
    for (int n = 0; n < 3; n++) begin
      if ((room - 60 - 169) / 5 >= 2) begin
        fit++;
        room -= poll_region;
      end
    end
    if (slot_period != 0) check(fit == 0, "a burst fits beside the forced message slot");

    for (int m = 0; m < maps; m++) begin
      sync();
      drain(cycles);
      check(!model.refused, "table of the polls without room refused");
      check(model.placed_count == fit && model.deferred_count == 3 - fit, $sformatf(
            "model: %0d polls placed and %0d without room at %0d units free, expected %0d and %0d",
            model.placed_count, model.deferred_count, free_units, fit, 3 - fit));
      cfg_read(REG_DYNAMIC, dynamic);
      check(dynamic == {16'(model.deferred_count), 16'(model.placed_count)}, $sformatf(
            "map %0d, %0d units free: DYNAMIC reads %h, expected %0d placed and %0d without room",
            m, free_units, dynamic, model.placed_count, model.deferred_count));
    end
    $display("polls without room: %0d units free, %0d of 3 polls placed in each of %0d maps",
             free_units, model.placed_count, maps);
  endtask

  // Polls at the structure cap. Fixed flows leave 24 structures of the map
  // to 48 idle allocations on 12 ONUs, all polled in every map. Every ONU
  // is either placed or counted once as without room.
  task automatic polls_at_cap(int maps);
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int next = 32;
    int cycles;
    bit [31:0] dynamic;
    for (int o = 0; o < ONU_COUNT; o++) t.onus[o] = '{en: 1, rate: 0, period: 0, overhead: 60};
    for (int a = 0; a < 29; a++)
      t.allocs[a] = '{en: 1, cls: 0, k: 8, onu: a % 4, size: 0, rates: 0, weight: 0};
    for (int o = 4; o < ONU_COUNT; o++) begin
      for (int n = 0; n < 3 + o % 3; n++) begin
        t.allocs[next] = '{en: 1, cls: 2'(1 + next % 3), k: 1, onu: o, size: 0,
                           rates: {16'd400, 16'd100}, weight: 1};
        next++;
      end
    end
    write_table(t);
    commit();
    settings(0, 0, 1);
    for (int m = 0; m < maps; m++) begin
      sync();
      drain(cycles);
      check(!model.refused && model.structures[model.active] == 232, $sformatf(
            "cap table: refused %0d, %0d fixed structures", model.refused,
            model.structures[model.active]));
      check(model.deferred_count > 0 && model.placed_count + model.deferred_count == ONU_COUNT - 4,
            $sformatf("model at the cap: %0d bursts placed and %0d without room of %0d ONUs",
                      model.placed_count, model.deferred_count, ONU_COUNT - 4));
      cfg_read(REG_DYNAMIC, dynamic);
      check(dynamic == {16'(model.deferred_count), 16'(model.placed_count)}, $sformatf(
            "map %0d at the cap: DYNAMIC reads %h, expected %0d placed and %0d without room", m,
            dynamic, model.placed_count, model.deferred_count));
    end
    $display("polls at the cap: %0d bursts placed and %0d without room in the last of %0d maps",
             model.placed_count, model.deferred_count, maps);
  endtask

  // message slot asked for by a burst header, on an ONU without fixed bursts
  task automatic message_requests();
    int cycles;
    pending_flag(2);
    pending_flag(ONU_COUNT + 1);
    sync();
    drain(cycles);
    check(!model.msg_pending[2], "pending flag of ONU 2 not served");
    frames(1);
  endtask

  // inactive ONUs get nothing
  task automatic inactive_onus();
    int cycles;
    onu_active = '1;
    onu_active[1] = 1'b0;
    onu_active[$urandom_range(ONU_COUNT - 1)] = 1'b0;
    foreach (model.onu_active[o]) model.onu_active[o] = onu_active[o];
    random_reports(100, 500);
    sync();
    drain(cycles);
    frames(1);
    onu_active = '1;
    foreach (model.onu_active[o]) model.onu_active[o] = 1;
  endtask

  // Fixed structures up to spare above the least room that the commit check
  // leaves (a ranging structure, a sub-window in each of the eight gaps and
  // one dynamic structure): of the dynamic grants asked for, only the room
  // get a structure and the rest wait.
  task automatic structure_cap(int spare);
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int room = 10 + spare;
    int target = 2 * ALLOC_COUNT - room;
    int fixed = (target + 7) / 8;
    int alloc[$], words[$];
    int cycles;
    bit [31:0] dynamic;
    for (int o = 0; o < 8; o++) t.onus[o] = '{en: 1, rate: 1, period: 0, overhead: 8};
    for (int a = 0; a < fixed; a++) begin
      int k = (a == fixed - 1 && target % 8 != 0) ? target % 8 : 8;
      t.allocs[a] = '{en: 1, cls: 0, k: k, onu: a % 4, size: 0, rates: 0, weight: 0};
    end
    for (int n = 0; n < 12; n++) begin
      int a = fixed + n;
      t.allocs[a] = '{en: 1, cls: 1, k: 1, onu: 4 + n % 4, size: 0, rates: {16'd50, 16'd20}, weight: 1};
      alloc.push_back(a);
      words.push_back(100);
    end
    write_table(t);
    commit();
    settings(0, 0, 0);
    sync();
    drain(cycles);
    check(!model.refused && model.structures[model.active] == target &&
          model.gaps[model.active].size() == 8, $sformatf(
          "cap table: refused %0d, %0d fixed structures, %0d gaps", model.refused,
          model.structures[model.active], model.gaps[model.active].size()));
    send_reports(alloc, words);
    for (int f = 0; f < 4; f++) begin
      sync();
      drain(cycles);
    end
    cfg_read(REG_DYNAMIC, dynamic);
    check(dynamic[15:0] == 16'(model.placed_count) && model.placed_count <= room, $sformatf(
          "DYNAMIC reads %h at the structure cap, model %0d placed", dynamic, model.placed_count));
    check_demand(2);

    // A quiet window over the whole frame and a ranging request take the
    // room first, and the check has left enough of it for both.
    cfg_write_ok(REG_QUIET_START, 32'd0);
    model.quiet_start = 0;
    model.quiet_rate = 0;
    cfg_write_ok(REG_QUIET, {1'b1, 13'd0, 18'd100000});
    model.quiet_sw_request = 1;
    model.quiet_sw_units = 100000;
    range_req <= 1'b1;
    range_onu <= 8'd5;
    model.rng_range_req = 1;
    model.rng_range_onu = 5;
    for (int f = 0; f < 10; f++) begin
      int acks_before = range_acks;
      send_reports(alloc, words);
      sync();
      drain(cycles);
      if (range_acks != acks_before) break;
    end
    range_req <= 1'b0;
    model.rng_range_req = 0;
    check(range_acks == model.range_acks, $sformatf("%0d ranging acknowledgments, expected %0d",
                                                    range_acks, model.range_acks));
    check(!model.range_none && range_acks != 0, "ranging request near the cap not placed");
    check_status();
    frames(2);
  endtask

  // Eight fixed bursts that leave no gap long enough for a 10 Gb/s ranging
  // burst and its overhead: the request is answered without a burst after
  // eight maps and STATUS bit 6 is set.
  task automatic ranging_without_room();
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int cycles, units, bytes;
    int size = 0;
    int acks_before = range_acks;
    for (int words = 3000; words < 6000; words++) begin
      burst_size(1 + MSG_WORDS + 1 + words, 1, units, bytes);
      if (1000 + units <= 9765 - 200) size = words;
    end
    t.onus[2] = '{en: 1, rate: 1, period: 0, overhead: 1000};
    t.allocs[5] = '{en: 1, cls: 0, k: 8, onu: 2, size: size, rates: 0, weight: 0};
    write_table(t);
    commit();
    sync();
    drain(cycles);
    check(!model.refused, "table of eight large bursts refused");
    foreach (model.gaps[model.active][g])
      check(model.gaps[model.active][g].last - model.gaps[model.active][g].first <
            model.range_overhead + 172, "a gap holds a ranging burst");
    range_req <= 1'b1;
    range_onu <= 8'd9;
    range_rate <= 1'b0;
    model.rng_range_req = 1;
    model.rng_range_onu = 9;
    model.rng_range_rate = 0;
    frames(8);
    range_req <= 1'b0;
    model.rng_range_req = 0;
    check(range_acks == acks_before + 1 && model.range_none, $sformatf(
          "%0d ranging acknowledgments without room, none %0d", range_acks - acks_before,
          model.range_none));
    check_status();
    frames(1);
  endtask

  // Crowded maps: every ONU asks for more than the frame holds while a quiet
  // window and a ranging burst take their share, so bursts are deferred.
  task automatic crowded_maps();
    int cycles;
    burst_t bursts[$];
    gap_t free[$];
    bit placement_error, count_error;
    int structures;
    do begin
      if (!generator.randomize() with {
            max_bursts inside {[2 : 4]};
            dynamic_flows == 3;
            onu_used > 8;
          })
        $fatal(1, "randomize failed");
    end while (!model.compile(
        generator.table_out, bursts, free, placement_error, count_error, structures
    ));
    // rates far above what the frame holds
    foreach (generator.table_out.allocs[a])
      if (generator.table_out.allocs[a].cls != 0)
        generator.table_out.allocs[a].rates = {16'd30000, 16'($urandom_range(0, 3000))};
    write_table(generator.table_out);
    commit();
    settings(2000, 0, 1);
    cfg_write_ok(REG_QUIET_START, 32'd20000);
    model.quiet_start = 20000;
    model.quiet_rate = 0;
    cfg_write_ok(REG_QUIET, {1'b1, 13'd0, 18'd100000});
    model.quiet_sw_request = 1;
    model.quiet_sw_units = 100000;
    range_req <= 1'b1;
    range_onu <= 8'(ONU_COUNT - 1);
    range_rate <= 1'b0;
    model.rng_range_req = 1;
    model.rng_range_onu = ONU_COUNT - 1;
    model.rng_range_rate = 0;
    for (int f = 0; f < 4; f++) begin
      random_reports(100, 60000);
      sync();
      drain(cycles);
      if (range_acks == model.range_acks && model.range_acks > 0) begin
        range_req <= 1'b0;
        model.rng_range_req = 0;
      end
    end
    range_req <= 1'b0;
    model.rng_range_req = 0;
    check(range_acks == model.range_acks, $sformatf("%0d ranging acknowledgments, expected %0d",
                                                    range_acks, model.range_acks));
    $display("crowded maps: last map %0d dynamic bursts placed, %0d found no room",
             model.placed_count, model.deferred_count);
    frames(1);
  endtask

  // a table with four-burst fixed flows, whose bursts the windows must keep
  task automatic fixed_bursts_kept();
    int cycles;
    burst_t bursts[$];
    gap_t free[$];
    bit placement_error, count_error;
    int structures;
    // draw until the model places the table
    do begin
      if (!generator.randomize() with {
            max_bursts == 4;
            dynamic_flows > 0;
            onu_used > 4;
          })
        $fatal(1, "randomize failed");
    end while (!model.compile(
        generator.table_out, bursts, free, placement_error, count_error, structures
    ));
    write_table(generator.table_out);
    commit();
    settings(20, 0, 2);
    sync();
    drain(cycles);
    check(!model.refused, "table for the quiet windows refused");
  endtask

  // quiet windows from software and from ranging, over up to three maps
  task automatic quiet_windows(int start, int units, bit from_ranging);
    int cycles;
    cfg_write_ok(REG_QUIET_START, {7'd0, 1'b1, 7'd0, 17'(start)});
    model.quiet_start = start;
    model.quiet_rate = 1;
    if (from_ranging) begin
      // ranging's rate goes with its window, whatever QUIET_START says
      quiet_req <= 1'b1;
      quiet_units <= 18'(units);
      quiet_rate_in <= 1'b0;
      model.rng_quiet_req = 1;
      model.rng_quiet_units = units;
      model.rng_quiet_rate = 0;
    end else begin
      cfg_write_ok(REG_QUIET, {1'b1, 13'd0, 18'(units)});
      model.quiet_sw_request = 1;
      model.quiet_sw_units = units;
    end
    random_reports(80, 2000);
    // ranging's request is held until the first sub-window is acknowledged
    for (int f = 0; f < 4; f++) begin
      int acks_before = model.quiet_acks.size();
      if (f != 0) random_reports(50, 2000);
      sync();
      if (from_ranging && quiet_req && model.quiet_acks.size() > acks_before) begin
        while (quiet_ack !== 1'b1) @(negedge clk);
        quiet_req <= 1'b0;
        model.rng_quiet_req = 0;
      end
      drain(cycles);
    end
    check(model.quiet_acks.size() == 0, "quiet window not acknowledged");
  endtask

  // A software window whose first map falls back loses that map's
  // sub-windows, so it must be acknowledged with the first sub-window of the
  // next normal map instead.
  task automatic quiet_window_after_fallback();
    int cycles;
    int alarms_before = alarms;
    cfg_write_ok(REG_QUIET_START, {7'd0, 1'b1, 7'd0, 17'(60000)});
    model.quiet_start = 60000;
    model.quiet_rate = 1;
    cfg_write_ok(REG_QUIET, {1'b1, 13'd0, 18'(156250)});
    model.quiet_sw_request = 1;
    model.quiet_sw_units = 156250;
    sync(1);
    repeat (ONU_COUNT / 2) @(negedge clk);
    check(model.quiet_acks.size() == 0, "window acknowledged in its fallback map");
    sync(0);
    drain(cycles);
    for (int f = 0; f < 3; f++) begin
      sync();
      drain(cycles);
    end
    check(alarms == alarms_before + 1, $sformatf(
          "%0d deadline alarms, expected 1", alarms - alarms_before));
    check(model.quiet_acks.size() == 0, "window after a fallback map not acknowledged");
    check_status();
  endtask

  // a ranging burst for an ONU, asked for until it is placed
  task automatic ranging_burst(int onu);
    int cycles;
    int acks_before = range_acks;
    bit [31:0] rdata;
    cfg_read(REG_RANGE_OVERHEAD, rdata);
    check(rdata == 32'd64, $sformatf("RANGE_OVERHEAD resets to %0d, expected 64", rdata));
    cfg_write_ok(REG_RANGE_OVERHEAD, 32'd37);
    model.range_overhead = 37;
    range_req <= 1'b1;
    range_onu <= 8'(onu);
    range_rate <= 1'b1;
    model.rng_range_req = 1;
    model.rng_range_onu = onu;
    model.rng_range_rate = 1;
    for (int f = 0; f < 3 && range_acks == acks_before; f++) begin
      sync();
      drain(cycles);
    end
    range_req <= 1'b0;
    model.rng_range_req = 0;
    check(range_acks == model.range_acks, $sformatf("%0d ranging acknowledgments, expected %0d",
                                                    range_acks, model.range_acks));
    frames(1);
  endtask

  task automatic unmapped_accesses();
    bit [31:0] rdata;
    bit error;
    cfg_access(1, REG_STATUS, 32'h1, rdata, error);
    check(error, "write to STATUS accepted");
    cfg_access(0, 20'h00100, 0, rdata, error);
    check(error, "read of an unmapped register accepted");
    cfg_access(0, 20'h10000 + 20'(ALLOC_COUNT * 16), 0, rdata, error);
    check(error, "read past the allocation table accepted");
    cfg_access(0, 20'h30000 + 20'(ONU_COUNT * 4), 0, rdata, error);
    check(error, "read past the ONU profiles accepted");
    cfg_access(1, WIN_DEMAND, 0, rdata, error);
    check(error, "write to the demand table accepted");
    cfg_access(1, REG_DYNAMIC, 0, rdata, error);
    check(error, "write to DYNAMIC accepted");
  endtask

  // commit a table at the next sync and read STATUS once the map is out
  task automatic commit_table(bwa_table t, output bit [31:0] status);
    int cycles;
    write_table(t);
    commit();
    sync();
    drain(cycles);
    check_status();
    cfg_read(REG_STATUS, status);
  endtask

  // Fixed tables whose burst counts divide one another: burst j of an ONU
  // with K bursts starts floor(j x 78,125 / K) after its first, so regions
  // packed side by side never overlap in a later burst.
  task automatic spacing_table(int onu_low, int bursts_low, int onu_high, int bursts_high,
                               int words);
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    bit [31:0] status, bursts;
    t.onus[onu_low] = '{en: 1, rate: 0, period: 0, overhead: 60};
    t.onus[onu_high] = '{en: 1, rate: 0, period: 0, overhead: 60};
    t.allocs[8] = '{en: 1, cls: 0, k: bursts_low, onu: onu_low, size: words, rates: 0, weight: 0};
    t.allocs[704] = '{en: 1, cls: 0, k: bursts_high, onu: onu_high, size: words, rates: 0,
                      weight: 0};
    commit_table(t, status);
    cfg_read(REG_BURSTS, bursts);
    check(!model.refused && status[2] == 1'b0 && bursts == 32'(bursts_low + bursts_high),
          $sformatf("ONU %0d with %0d bursts and ONU %0d with %0d of %0d words: STATUS %h BURSTS %0d",
                    onu_low, bursts_low, onu_high, bursts_high, words, status, bursts));
    frames(2);
  endtask

  task automatic spacing_tables();
    spacing_table(35, 2, 74, 6, 10);
    spacing_table(35, 3, 74, 6, 10);
    spacing_table(20, 4, 60, 8, 782);
    spacing_table(20, 3, 60, 6, 1057);
  endtask

  // QUIET against the model: bit 31 waiting, bit 29 the last software
  // window got no sub-window
  task automatic check_quiet();
    bit [31:0] quiet;
    bit busy = model.quiet_running || model.window_in_map;
    cfg_read(REG_QUIET, quiet);
    check(quiet[31] == model.quiet_sw_request && quiet[30] == busy &&
          quiet[29] == model.quiet_missed, $sformatf(
          "QUIET reads %h, expected waiting %0d, in progress %0d, missed %0d", quiet,
          model.quiet_sw_request, busy, model.quiet_missed));
  endtask

  task automatic quiet_request(int start, int units);
    cfg_write_ok(REG_QUIET_START, 32'(start));
    model.quiet_start = start;
    model.quiet_rate = 0;
    cfg_write_ok(REG_QUIET, {1'b1, 13'd0, 18'(units)});
    model.quiet_sw_request = 1;
    model.quiet_sw_units = units;
  endtask

  // 16 ONUs of 32 fixed flows of four bursts, less the flows dropped, and
  // 512 dynamic allocations on the other 112 ONUs
  function automatic bwa_table room_table(int dropped, int extra_bursts);
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    for (int o = 0; o < ONU_COUNT; o++) t.onus[o] = '{en: 1, rate: 0, period: 0, overhead: 30};
    for (int a = 0; a < 512; a++)
      t.allocs[a] = '{en: (a % 32 != 0 || a / 32 >= dropped), cls: 0, k: 4, onu: a / 32,
                      size: a % 2, rates: 0, weight: 0};
    for (int a = 512; a < 1024; a++) begin
      int cls = 1 + a % 3;
      t.allocs[a] = '{en: 1, cls: cls, k: 1, onu: 16 + (a - 512) % 112, size: 0,
                      rates: {16'd400, 16'(cls == 3 ? 0 : 40)}, weight: 1 + a % 4};
    end
    if (extra_bursts != 0) begin
      t.allocs[0] = '{en: 1, cls: 0, k: extra_bursts, onu: 0, size: 0, rates: 0, weight: 0};
    end
    return t;
  endfunction

  task automatic room_commit(bwa_table t, bit accepted, int structures);
    bit [31:0] status;
    commit_table(t, status);
    if (accepted)
      check(status[2] == 1'b0 && model.structures[model.active] == structures, $sformatf(
            "table of %0d fixed structures refused: STATUS %h", structures, status));
    else
      check(status[2] == 1'b1 && status[4] == 1'b1 && model.refused_count, $sformatf(
            "table of %0d fixed structures not refused for size: STATUS %h", structures, status));
  endtask

  // The commit check keeps room in every map for a ranging structure, a
  // sub-window in each gap and one dynamic structure. With four gaps at
  // 1,024 IDs that allows 2,042 fixed structures.
  task automatic structure_room();
    int cycles;
    bit [31:0] dynamic;
    int start = $urandom_range(16000, 8000);
    int units = $urandom_range(3000, 500);
    int sub_windows;
    settings(100, 0, 1);
    quiet_request(start, units);
    room_commit(room_table(0, 0), 0, 2048);
    check(model.quiet_acks.size() == 0, "quiet window not acknowledged under the refused table");
    check_quiet();
    room_commit(room_table(2, 3), 0, 2043);
    room_commit(room_table(2, 2), 1, 2042);
    sub_windows = quiet_seen;
    quiet_request(start, units);
    for (int f = 0; f < 3; f++) begin
      sync();
      drain(cycles);
      cfg_read(REG_DYNAMIC, dynamic);
      check(dynamic[15:0] != 0 && dynamic[15:0] == 16'(model.placed_count), $sformatf(
            "DYNAMIC reads %h next to 2,042 fixed structures, model %0d placed", dynamic,
            model.placed_count));
    end
    check(model.quiet_acks.size() == 0 && quiet_seen > sub_windows,
          "quiet window not placed next to 2,042 structures");
    check_quiet();
    check_status();
  endtask

  // A software window that gets no sub-window, because it lies under a
  // fixed region or its only map falls back, reads QUIET bit 29 until a
  // later software window is placed.
  task automatic quiet_missed();
    bwa_table t = new(ALLOC_COUNT, ONU_COUNT);
    int cycles;
    int alarms_before = alarms;
    t.onus[0] = '{en: 1, rate: 0, period: 0, overhead: 60};
    t.allocs[3] = '{en: 1, cls: 0, k: 1, onu: 0, size: 10, rates: 0, weight: 0};
    write_table(t);
    commit();
    sync();
    drain(cycles);
    check(!model.refused && model.gaps[model.active][0].first == 300,
          "model did not place ONU 0's region at [0, 300)");

    quiet_request(5, 10);
    sync();
    drain(cycles);
    check_quiet();
    frames(1);
    check(model.quiet_missed, "model placed a window under a fixed region");
    check_quiet();

    quiet_request(1000, 600);
    frames(1);
    check(!model.quiet_missed, "model missed a window in a gap");
    check_quiet();

    quiet_request(20000, 500);
    sync(1);
    repeat (ONU_COUNT / 2) @(negedge clk);
    sync(0);
    drain(cycles);
    frames(1);
    check(alarms == alarms_before + 1 && model.quiet_missed, $sformatf(
          "%0d deadline alarms, window missed %0d", alarms - alarms_before, model.quiet_missed));
    check_quiet();
    check_status();
  endtask

  task automatic finish_run();
    $display("compared %0d map structures, %0d descriptors, %0d records", map_seen, desc_seen,
             rec_seen);
    $display("%0d quiet sub-windows and %0d ranging bursts among the descriptors", quiet_seen,
             ranging_seen);
    foreach (seen_class_words[c]) shown_class_words[c] += seen_class_words[c];
    $display("words granted by class, each equal to the model's: fixed %0d, assured %0d, non-assured %0d, best effort %0d",
             shown_class_words[0], shown_class_words[1], shown_class_words[2], shown_class_words[3]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "allocator test failed");
    $finish;
  endtask

  initial begin
    int cycles;
    string single;
    model = new(ALLOC_COUNT, ONU_COUNT);
    generator = new(ALLOC_COUNT, ONU_COUNT);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    while (init_done !== 1'b1) @(negedge clk);
    // map 0 comes right after initialization
    model.build(0);
    drain(cycles);

    // one group of tests alone
    if ($test$plusargs("no_room")) begin
      polls_without_room(360, 470, 2);
      polls_without_room(480, 640, 2);
      polls_without_room(120, 230, 2, 1);
      polls_at_cap(3);
      finish_run();
    end
    if ($value$plusargs("BWA_TEST=%s", single)) begin
      case (single)
        "spacing": spacing_tables();
        "room": structure_room();
        "quiet": quiet_missed();
        default: check(0, {"unknown test ", single});
      endcase
      finish_run();
    end

    if (FULL) begin
      unmapped_accesses();
      random_tables(6);
      class_tables(6, 4);
      backlog_followed();
      ageing_and_polls();
      message_requests();
      inactive_onus();
      structure_cap(2);
      structure_cap(0);
      ranging_without_room();
      fixed_bursts_kept();
      quiet_windows(60000, 156250, 0);
      quiet_windows(1000, 40000, 1);
      ranging_burst(2);
      deadline_in_grant_pass();
      crowded_maps();
      grants_in_flight();
      credit_after_polls();
      class_tables(2, 3);
      refused_table();
      too_many_structures();
      commit_in_sync_cycle();
      forced_deadline(0);
      forced_deadline(1);
      random_tables(2);
    end
    build_time("full table", full_table());
    build_time("eight bursts per ONU", eight_burst_table());
    class_build_time();
    if (FULL && ALLOC_COUNT >= 1024) sequence_wrap();
    if (FULL) begin
      quiet_window_after_fallback();
      reset_mid_map();
      random_tables(2);
      // no grants are kept across the reset
      class_tables(1, 4);
    end

    finish_run();
  end

endmodule

module tb_bwa;
  tb_bwa_env #(
      .ONU_COUNT(128),
      .ALLOC_COUNT(1024),
      .FULL(1)
  ) env ();
endmodule

module tb_bwa_2048;
  tb_bwa_env #(
      .ONU_COUNT(128),
      .ALLOC_COUNT(2048),
      .FULL(0)
  ) env ();
endmodule

module tb_bwa_small;
  tb_bwa_env #(
      .ONU_COUNT(16),
      .ALLOC_COUNT(128),
      .FULL(1)
  ) env ();
endmodule

module tb_bwa_256;
  tb_bwa_env #(
      .ONU_COUNT(256),
      .ALLOC_COUNT(2048),
      .FULL(0)
  ) env ();
endmodule
