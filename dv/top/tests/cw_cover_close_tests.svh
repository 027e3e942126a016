// Top-level tests for allocator points that no other test reaches

typedef class cw_cap_classes_test;
typedef class cw_report_edge_test;

function automatic cw_top_test cw_cover_close_create(string name, cw_env env);
  case (name)
    "cap_classes": begin
      cw_cap_classes_test t = new(env, name);
      return t;
    end
    "report_edge": begin
      cw_report_edge_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

// The crowded table of classes_cap, with every dynamic allocation
// non-assured or best-effort. The fixed structures fill the cap but for 8,
// so these two classes ask for grants in maps that are already full. The
// grant model follows each map, deferrals at the cap and the resume point
// included, and the wait bound at the cap is checked on every map. Half the
// allocations start non-assured and half best-effort, and the commit halfway
// through swaps the two.
class cw_cap_classes_test extends cw_classes_test;
  localparam int NonAssured = 2;
  localparam int BestEffort = 3;
  bit swapped;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    crowd = 1;
    if (tb_top.watchdog_cycles < 3000000) tb_top.watchdog_cycles = 3000000;
  endfunction

  task write_dynamic();
    bit slverr;
    foreach (dynamic[i]) begin
      bit [19:0] base = 20'h10000 + 16 * dynamic[i];
      int cls = (i % 2 == 0) != swapped ? NonAssured : BestEffort;
      int assured = cls == BestEffort ? 0 : $urandom_range(400, 50);
      int maximum = assured + $urandom_range(3000, 500);
      int weight = $urandom_range(8, 2);
      env.regs.write(CW_UNIT_BWA, base + 8, {maximum[15:0], assured[15:0]}, slverr);
      env.check(!slverr, $sformatf("rate write for allocation %0d refused", dynamic[i]));
      env.regs.write(CW_UNIT_BWA, base + 12, weight, slverr);
      env.check(!slverr, $sformatf("weight write for allocation %0d refused", dynamic[i]));
      env.regs.write(CW_UNIT_BWA, base, {1'b1, 1'b0, cls[1:0], 20'd0, dynamic_onu[i][7:0]},
                     slverr);
      env.check(!slverr, $sformatf("allocation %0d write refused", dynamic[i]));
      $display("cap_classes: allocation %0d of ONU %0d class %0d assured %0d maximum %0d weight %0d",
               dynamic[i], dynamic_onu[i], cls, assured, maximum, weight);
    end
  endtask

  // the profiles and fixed flows as classes_cap writes them
  task write_profiles();
    bit slverr;
    foreach (env.onu_setups[i]) begin
      cw_onu_setup onu = env.onu_setups[i];
      int unit_bytes = onu.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
      int overhead = onu.guard_units + (onu.preamble_bytes + 8 + unit_bytes - 1) / unit_bytes;
      bit [7:0] period = onu_periods[i];
      env.regs.write(CW_UNIT_BWA, 20'h30000 + 4 * onu.onu_id, {
                     1'b1, 6'd0, onu.rate, period, 4'd0, overhead[11:0]}, slverr);
      env.check(!slverr, $sformatf("ONU profile write for ONU %0d refused", onu.onu_id));
    end
    foreach (fixed[i]) env.regs.add_grant(fixed[i], env);
    write_dynamic();
  endtask

  virtual task configure_more();
    bit slverr;
    env.regs.write(CW_UNIT_USD, 20'h000, 32'd0, slverr);
    env.check(!slverr, "deframer AGE_LIMIT write refused");
    foreach (fixed[i]) env.grants.push_back(fixed[i]);
    write_profiles();
    write_settings();
    env.regs.commit(env);
  endtask

  virtual task body();
    int waited = 0;
    queue_ds_traffic(ds_frames);
    for (int f = 0; f < traffic_frames; f++) begin
      add_backlog();
      if (f == 1 || f == change_frame + 2) ask_quiet();
      if (f == change_frame) begin
        swapped = 1;
        write_profiles();
        write_settings();
        map_check.commit(fixed);
        env.regs.commit(env);
      end else wait_frames(1);
    end
    while (!us_idle() && waited < idle_frames) begin
      wait_frames(1);
      waited++;
    end
  endtask
endclass

// Reports in the cycles around a map start. Two 25 Gb/s ONUs with eight
// fixed bursts each. ONU 1 carries REPORTERS size-0 allocations in every
// burst, so its bursts turn into runs of reports, one per allocation header.
// Its last burst of the frame starts floor(7 x 78,125 / 8) = 68,359 units
// after its first, and ONU 0's first region, one large flow in burst 0, sets
// where ONU 1's regions start. Each commit shrinks that flow so that ONU 1's
// last burst ends a further 500 units before the end of the upstream frame,
// which moves its run of reports across the next map start. Every map must
// match the model, no map may fall back, and no report may go stale.
class cw_report_edge_test extends cw_top_test;
  localparam int Reporters = 400;
  localparam int Steps = 6;
  localparam int StepUnits = 500;
  cw_grant_setup flow;
  int overhead[2];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 20;
    us_frames = 4;
    us_max_length = 3000;
    run_frames = 3;
    if (tb_top.watchdog_cycles < 2000000) tb_top.watchdog_cycles = 2000000;
  endfunction

  function int onu_overhead(cw_onu_setup onu);
    return onu.guard_units + (onu.preamble_bytes + 8 + CW_US_BYTES_PER_UNIT_25G - 1)
        / CW_US_BYTES_PER_UNIT_25G;
  endfunction

  // Size of the large flow that ends ONU 1's last burst gap units before the
  // end of the frame
  function int unsigned flow_size(int gap);
    int last_units = cw_map_check::burst_units(1 + CW_MSG_BYTES / 8 + Reporters, CW_RATE_25G);
    int region = CW_US_UNITS_PER_FRAME - gap - last_units - overhead[1]
        - cw_map_check::burst_offset(7, 8);
    int unsigned size = 0;
    while (overhead[0] + cw_map_check::burst_units(1 + CW_MSG_BYTES / 8 + 2 + size + 1,
                                                   CW_RATE_25G) < region)
      size++;
    return size;
  endfunction

  virtual function void setup();
    cw_onu_setup onus[2];
    for (int o = 0; o < 2; o++) begin
      onus[o] = new;
      onus[o].onu_id = o;
      onus[o].rate = CW_RATE_25G;
      onus[o].guard_units = 16;
      onus[o].distance_cycles = $urandom_range(4000, 500);
      overhead[o] = onu_overhead(onus[o]);
    end
    onus[0].allocs = '{12'd10, 12'd11};
    onus[0].us_ports = '{12'h300, 12'h301};
    onus[0].ds_ports = '{12'h010, 12'h011};
    ds_ports = onus[0].ds_ports;
    for (int a = 0; a < Reporters; a++) begin
      onus[1].allocs.push_back(100 + a);
      onus[1].us_ports.push_back(12'h400 + a);
    end
    void'(add_quiet_onu(onus[0]));
    void'(add_quiet_onu(onus[1]));
    env.onus[0].allocs[11].no_traffic = 1;
    foreach (onus[1].allocs[a]) env.onus[1].allocs[onus[1].allocs[a]].no_traffic = 1;

    flow = new;
    flow.alloc = 10;
    flow.onu_id = 0;
    flow.size = flow_size(20);
    env.grants.push_back(flow);
    begin
      cw_grant_setup marker = new;
      marker.alloc = 11;
      marker.onu_id = 0;
      marker.size = 0;
      marker.bursts = 8;
      env.grants.push_back(marker);
    end
    foreach (onus[1].allocs[a]) begin
      cw_grant_setup grant = new;
      grant.alloc = onus[1].allocs[a];
      grant.onu_id = 1;
      grant.size = 0;
      grant.bursts = 8;
      env.grants.push_back(grant);
    end
  endfunction

  task read_expect_zero(bit [19:0] address, string field);
    bit [31:0] value;
    bit slverr;
    env.regs.read(CW_UNIT_BWA, address, value, slverr);
    env.check(!slverr && value == 0, $sformatf("allocator %s reads %0d, expected 0", field, value));
  endtask

  // The active schedule must hold the committed table, and the map must be
  // out within 36,000 cycles of its sync
  task check_map_time(int step);
    bit [31:0] value[4];
    bit slverr[4];
    env.regs.read(CW_UNIT_BWA, 20'h004, value[0], slverr[0]);
    env.regs.read(CW_UNIT_BWA, 20'h008, value[1], slverr[1]);
    env.regs.read(CW_UNIT_BWA, 20'h010, value[2], slverr[2]);
    env.regs.read(CW_UNIT_BWA, 20'h014, value[3], slverr[3]);
    $display("report_edge: step %0d, ONU 1 ends %0d units before the frame end, STATUS 0x%02h, MAP_CYCLES %0d, STRUCTURES %0d, BURSTS %0d",
             step, 20 + step * StepUnits, value[0], value[1], value[2], value[3]);
    env.check(!slverr[1] && value[1] <= 36000, $sformatf("MAP_CYCLES %0d past 36,000", value[1]));
    env.check(!slverr[2] && value[2] == 1 + 8 * (Reporters + 1), $sformatf(
              "STRUCTURES %0d, %0d committed", value[2], 1 + 8 * (Reporters + 1)));
    env.check(!slverr[3] && value[3] == 16, $sformatf("BURSTS %0d, 16 committed", value[3]));
  endtask

  virtual task body();
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(run_frames);
    check_map_time(0);
    for (int step = 1; step < Steps; step++) begin
      // the banks swap at a commit, so the whole table is written again
      flow.size = flow_size(20 + step * StepUnits);
      foreach (env.onu_setups[o]) env.regs.setup_onu(env.onu_setups[o], env);
      foreach (env.grants[g]) env.regs.add_grant(env.grants[g], env);
      map_check.commit(env.grants);
      env.regs.commit(env);
      wait_frames(run_frames);
      check_map_time(step);
    end
  endtask

  virtual task check_more();
    read_expect_zero(20'h00C, "MISSES");
    read_expect_zero(20'h038, "STALE_REPORTS");
  endtask
endclass
