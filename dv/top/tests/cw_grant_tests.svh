// Dynamic grants of all four classes against the grant model

typedef class cw_classes_test;

function automatic cw_top_test cw_grant_create(string name, cw_env env);
  case (name)
    "classes", "classes_cap": begin
      cw_classes_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

// Six ONUs at random rates, each with three to six allocations of random
// classes, rates and weights. Every other ONU also has a large fixed flow,
// so the fixed regions take most of the frame and split it into short
// gaps. Backlog arrives at random times, so reports rise and fall from map
// to map, and many maps ask for more than the frame holds. Two software
// quiet windows take more of the frame. Halfway through, a second commit
// moves the allocations to other classes and rates.
//
// classes_cap gives each fixed ONU a smaller flow and size-0 flows, all in
// eight bursts, so that the fixed structures fill the cap but for 16, and
// dynamic grants and quiet sub-windows meet it.
class cw_classes_test extends cw_top_test;
  localparam int ExtraBase = 64;
  bit crowd;
  int extra_alloc = ExtraBase;
  int onu_total = 6;
  int traffic_frames = 10;
  int change_frame = 5;
  int idle_frames = 30;
  int next_frame_id = 500000;
  cw_grant_setup fixed[$];
  int onu_ids[$];
  int onu_periods[$];
  bit [11:0] dynamic[$];
  int dynamic_onu[$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 20;
    us_frames = 0;
    run_frames = 0;
    crowd = test_name == "classes_cap";
  endfunction

  // Size-0 fixed flows in eight bursts, which carry no traffic
  function void add_extra_flows(cw_onu_setup onu, int flows);
    for (int f = 0; f < flows; f++) begin
      cw_grant_setup grant = new;
      grant.alloc = extra_alloc++;
      grant.onu_id = onu.onu_id;
      grant.size = 0;
      grant.bursts = 8;
      fixed.push_back(grant);
      onu.allocs.push_back(grant.alloc);
      onu.us_ports.push_back(12'h600 + grant.alloc);
      map_check.alloc_onu[grant.alloc] = onu.onu_id;
    end
  endfunction

  virtual function void setup();
    int next_alloc = 8;
    for (int o = 0; o < onu_total; o++) begin
      cw_onu_setup onu = new;
      int count = $urandom_range(6, 3);
      onu.onu_id = o * (onu_count / onu_total) + $urandom_range(onu_count / onu_total - 1, 0);
      onu.rate = $urandom_range(1, 0);
      onu.preamble_bytes = $urandom_range(32, 8);
      onu.distance_cycles = $urandom_range(4000, 500);
      for (int c = 0; c < count; c++) begin
        bit [11:0] alloc = next_alloc;
        next_alloc += crowd ? 1 : $urandom_range(3, 1);
        onu.allocs.push_back(alloc);
        onu.us_ports.push_back(12'h600 + alloc);
        map_check.alloc_onu[alloc] = onu.onu_id;
        if (c == 0 && o % 2 == 0) begin
          cw_grant_setup grant = new;
          grant.alloc = alloc;
          grant.onu_id = onu.onu_id;
          if (crowd) begin
            grant.size = $urandom_range(300, 50);
            grant.bursts = 8;
          end else begin
            grant.size = $urandom_range(1500, 200);
            grant.bursts = $urandom_range(3, 1);
          end
          fixed.push_back(grant);
        end else begin
          dynamic.push_back(alloc);
          dynamic_onu.push_back(onu.onu_id);
        end
      end
      if (crowd && o % 2 == 0) add_extra_flows(onu, (2 * alloc_count - 8) / 24 - 1);
      if (o == 0) begin
        onu.ds_ports = '{12'h020, 12'h021};
        ds_ports = onu.ds_ports;
      end
      onu_ids.push_back(onu.onu_id);
      onu_periods.push_back(o % 2 == 1 && $urandom_range(1, 0) ? $urandom_range(3, 1) : 0);
      void'(env.add_onu(onu));
      foreach (onu.allocs[a])
        if (crowd && onu.allocs[a] >= ExtraBase) env.onus[o].allocs[onu.allocs[a]].no_traffic = 1;
    end
    foreach (env.onu_setups[i]) begin
      cw_onu_setup onu = env.onu_setups[i];
      int unit_bytes = onu.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
      map_check.add_onu(onu.onu_id, onu.rate,
                        onu.guard_units + (onu.preamble_bytes + 8 + unit_bytes - 1) / unit_bytes, 0);
    end
    map_check.commit(fixed);
  endfunction

  // Profiles again with the message periods, the fixed flows, then every
  // dynamic entry with a random class, rates and weight
  task write_table();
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
    foreach (dynamic[i]) begin
      bit [19:0] base = 20'h10000 + 16 * dynamic[i];
      int cls = $urandom_range(3, 1);
      int assured = cls == 3 ? 0 : cls == 1 ? $urandom_range(800, 300) : $urandom_range(400, 50);
      int maximum = cls == 1 ? assured : assured + $urandom_range(3000, 500);
      int weight = $urandom_range(8, 2);
      env.regs.write(CW_UNIT_BWA, base + 8, {maximum[15:0], assured[15:0]}, slverr);
      env.check(!slverr, $sformatf("rate write for allocation %0d refused", dynamic[i]));
      env.regs.write(CW_UNIT_BWA, base + 12, weight, slverr);
      env.check(!slverr, $sformatf("weight write for allocation %0d refused", dynamic[i]));
      env.regs.write(CW_UNIT_BWA, base, {1'b1, 1'b0, cls[1:0], 20'd0, dynamic_onu[i][7:0]},
                     slverr);
      env.check(!slverr, $sformatf("allocation %0d write refused", dynamic[i]));
      $display("classes: allocation %0d of ONU %0d class %0d assured %0d maximum %0d weight %0d",
               dynamic[i], dynamic_onu[i], cls, assured, maximum, weight);
    end
  endtask

  // Polls are always on: an allocation whose demand has run out reports new
  // backlog only in a poll, and a frame it left cut would stay open. A share
  // grows by at most weight x QUANTUM words a map, so QUANTUM is kept high
  // enough for the largest backlog to leave within the run.
  task write_settings();
    bit slverr;
    int quantum = $urandom_range(300, 100);
    int age_limit = $urandom_range(1, 0) ? $urandom_range(8, 4) : 0;
    int poll_period = $urandom_range(3, 1);
    env.regs.write(CW_UNIT_BWA, 20'h020, quantum, slverr);
    env.check(!slverr, "QUANTUM write refused");
    env.regs.write(CW_UNIT_BWA, 20'h024, {16'd0, poll_period[7:0], age_limit[7:0]}, slverr);
    env.check(!slverr, "AGEING write refused");
    $display("classes: QUANTUM %0d, AGE_LIMIT %0d, POLL_PERIOD %0d", quantum, age_limit,
             poll_period);
  endtask

  // A crowded map can pass over a best-effort allocation for longer than
  // the deframer's age limit of 8 frames, which would close its cut frame,
  // so the age check is off here
  virtual task configure_more();
    bit slverr;
    env.regs.write(CW_UNIT_USD, 20'h000, 32'd0, slverr);
    env.check(!slverr, "deframer AGE_LIMIT write refused");
    foreach (fixed[i]) env.grants.push_back(fixed[i]);
    write_table();
    write_settings();
    env.regs.commit(env);
  endtask

  // A few frames of up to 3,000 bytes for some allocations, now and then a
  // backlog of up to 48,000 bytes. At the cap an allocation gets a
  // structure only every few maps, so there the large backlogs are left out.
  function void add_backlog();
    foreach (env.onus[o])
    foreach (env.onus[o].allocs[a]) begin
      cw_alloc_queue queue = env.onus[o].allocs[a];
      int frames = 0;
      int pick;
      if (queue.no_traffic) continue;
      pick = $urandom_range(9, 0);
      if (pick < 4) frames = $urandom_range(3, 1);
      else if (pick >= 8 && !crowd) frames = $urandom_range(16, 6);
      for (int i = 0; i < frames; i++) begin
        cw_eth_frame frame = new;
        frame.id = next_frame_id++;
        frame.fill($urandom_range(3000, 64), queue.ports[0]);
        queue.frames.push_back(frame);
      end
    end
  endfunction

  // The backlog of a class 1 allocation leaves at its assured rate, so the
  // run waits longer than the common drain for the queues to empty
  // A software quiet window of 40,000 to 156,250 units takes its share of
  // two or three maps and splits their free time
  task ask_quiet();
    bit slverr;
    int start = $urandom_range(70000, 0);
    int units = $urandom_range(156250, 40000);
    bit rate = $urandom_range(1, 0);
    env.regs.write(CW_UNIT_BWA, 20'h02C, {7'd0, rate, 7'd0, start[16:0]}, slverr);
    env.check(!slverr, "QUIET_START write refused");
    env.regs.write(CW_UNIT_BWA, 20'h028, {1'b1, 13'd0, units[17:0]}, slverr);
    env.check(!slverr, "QUIET write refused");
    $display("classes: quiet window of %0d units from unit %0d", units, start);
  endtask

  virtual task body();
    int waited = 0;
    queue_ds_traffic(ds_frames);
    for (int f = 0; f < traffic_frames; f++) begin
      add_backlog();
      if (f == 1 || f == change_frame + 2) ask_quiet();
      if (f == change_frame) begin
        write_table();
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

  virtual function void final_checks();
    super.final_checks();
    if (crowd)
      env.check(env.grant_model.totals.capped > 0, "no dynamic grant met the structure cap");
    env.check(env.scoreboard.us_delivered > 0, "no upstream frame delivered");
    foreach (env.onus[o])
    foreach (env.onus[o].allocs[a])
    env.check(env.onus[o].allocs[a].frames.size() == 0, $sformatf(
              "ONU %0d allocation %0d still holds %0d frames",
              env.onus[o].onu_id,
              a,
              env.onus[o].allocs[a].frames.size()
              ));
  endfunction
endclass
