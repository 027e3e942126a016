// Allocator tests on the whole block

// Words granted, grants and polls (grants of size 0) per watched allocation,
// counted from every map that the first ONU's parser hands the map check
class cw_bwa_grant_tally;
  longint words[int];
  int polls[int];
  int grants[int];
  longint last_grant_frame[int];
  int unsigned maps_seen;

  function void watch(int alloc);
    words[alloc] = 0;
    polls[alloc] = 0;
    grants[alloc] = 0;
    last_grant_frame[alloc] = -1;
  endfunction

  // Maps come once a frame, so looking at the last one every cycle misses
  // none.
  task run(cw_map_check maps, virtual cw_axis_if vif);
    forever begin
      @(posedge vif.clk);
      if (maps.maps_checked == maps_seen) continue;
      maps_seen = maps.maps_checked;
      foreach (maps.last_bursts[b]) begin
        if (maps.last_bursts[b].ranging) continue;
        foreach (maps.last_bursts[b].entries[e]) begin
          int alloc = int'(maps.last_bursts[b].entries[e].alloc);
          int size = int'(maps.last_bursts[b].entries[e].size);
          if (!words.exists(alloc)) continue;
          if (size == 0) polls[alloc]++;
          else begin
            words[alloc] += size;
            grants[alloc]++;
            last_grant_frame[alloc] = maps.last_frame;
          end
        end
      end
    end
  endtask
endclass

// A backlog with no new arrivals is drained once. Two allocations of one ONU
// (10 Gb/s, or 25 Gb/s with +US_RATE=25), non-assured and best effort,
// report their backlog in polls and in their own grants while Teqd is 3, so
// every report crosses up to five maps of grants. The words granted after the backlog is queued must
// cover it and pass it by no more than one map's grant at the maximum rate.
// A few words over are expected, since the allocator takes each crossing
// grant off one word short and a frame cut at the end of a grant needs
// another header for its rest.
class cw_bwa_drain_test extends cw_top_test;
  bit [11:0] allocs[2] = '{12'h020, 12'h021};
  int classes[2] = '{2, 3};
  int maximum[2] = '{400, 600};
  int weight[2] = '{1, 2};
  int frames_each = 24;
  int fixed_size = 40;
  longint backlog[2];
  longint granted_before[2];
  int polls_before[2];
  longint queued_frame;
  cw_bwa_grant_tally tally = new;
  cw_grant_setup fixed;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
    us_max_length = 1500;
    drain_frames = 8;
  endfunction

  virtual function void setup();
    cw_onu_setup onu = new;
    env.teqd = 3;
    onu.onu_id = 3;
    onu.rate = us_rate;
    onu.allocs = '{allocs[0], allocs[1], 12'h022};
    onu.us_ports = '{12'h500, 12'h501, 12'h502};
    onu.ds_ports = '{12'h010};
    ds_ports = onu.ds_ports;
    void'(env.add_onu(onu));
    fixed = new;
    fixed.alloc = 12'h022;
    fixed.onu_id = onu.onu_id;
    fixed.size = fixed_size;
    map_check.alloc_onu[12'h022] = onu.onu_id;
    foreach (allocs[a]) begin
      map_check.alloc_onu[allocs[a]] = onu.onu_id;
      tally.watch(allocs[a]);
    end
    begin
      int unit_bytes = us_rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
      map_check.add_onu(onu.onu_id, onu.rate,
                        onu.guard_units + (onu.preamble_bytes + 8 + unit_bytes - 1) / unit_bytes, 0);
    end
    map_check.commit('{fixed});
  endfunction

  // The fixed flow and the two others go in one commit. QUANTUM 400 fills
  // both credits to their maximum rate every map, demand never ages out, and
  // an allocation without demand is polled in every map.
  virtual task configure_more();
    bit slverr;
    env.regs.add_grant(fixed, env);
    env.grants.push_back(fixed);
    foreach (allocs[a]) begin
      bit [19:0] base = 20'h10000 + 16 * allocs[a];
      bit [1:0] cls = 2'(classes[a]);
      env.regs.write(CW_UNIT_BWA, base + 8, {maximum[a][15:0], 16'd0}, slverr);
      env.check(!slverr, $sformatf("rate write for allocation %0d refused", allocs[a]));
      env.regs.write(CW_UNIT_BWA, base + 12, weight[a], slverr);
      env.check(!slverr, $sformatf("weight write for allocation %0d refused", allocs[a]));
      env.regs.write(CW_UNIT_BWA, base, {1'b1, 1'b0, cls, 20'd0, 8'd3}, slverr);
      env.check(!slverr, $sformatf("allocation %0d write refused", allocs[a]));
    end
    env.regs.write(CW_UNIT_BWA, 20'h020, 32'd400, slverr);
    env.check(!slverr, "QUANTUM write refused");
    env.regs.write(CW_UNIT_BWA, 20'h024, {16'd0, 8'd1, 8'd0}, slverr);
    env.check(!slverr, "AGEING write refused");
    env.regs.commit(env);
    fork
      tally.run(map_check, env.ds_vif);
    join_none
  endtask

  // Polls run for a few frames, then the whole backlog is queued at once.
  // Its size is the ONU model's own count, as its reports give it.
  virtual task body();
    wait_frames(4);
    foreach (allocs[a]) begin
      cw_alloc_queue queue = env.onus[0].allocs[allocs[a]];
      for (int i = 0; i < frames_each; i++) begin
        cw_eth_frame frame = new;
        frame.id = 500000 + 1000 * a + i;
        frame.max_length = us_max_length;
        if (!frame.randomize() with {port == queue.ports[0];}) $fatal(1, "randomize failed");
        queue.frames.push_back(frame);
      end
      backlog[a] = queue.backlog_words();
      granted_before[a] = tally.words[allocs[a]];
      polls_before[a] = tally.polls[allocs[a]];
    end
    queued_frame = map_check.last_frame;
  endtask

  virtual function void final_checks();
    env.check(env.scoreboard.us_delivered >= 2 * frames_each, $sformatf(
              "%0d upstream frames delivered of %0d", env.scoreboard.us_delivered,
              2 * frames_each));
    foreach (allocs[a]) begin
      longint granted = tally.words[allocs[a]] - granted_before[a];
      int polls = tally.polls[allocs[a]] - polls_before[a];
      env.check(env.onus[0].allocs[allocs[a]].frames.size() == 0, $sformatf(
                "allocation %0d still holds %0d frames", allocs[a],
                env.onus[0].allocs[allocs[a]].frames.size()));
      env.check(granted >= backlog[a], $sformatf(
                "allocation %0d granted %0d words for a backlog of %0d", allocs[a], granted,
                backlog[a]));
      env.check(granted <= backlog[a] + maximum[a], $sformatf(
                "allocation %0d granted %0d words for a backlog of %0d, over the bound of %0d",
                allocs[a], granted, backlog[a], backlog[a] + maximum[a]));
      $display(
          "map: allocation %0d (class %0d, %0d Gb/s) granted %0d words for a backlog of %0d (bound %0d) in %0d grants, the last in map %0d, and %0d polls after map %0d",
          allocs[a], classes[a], us_rate ? 25 : 10, granted, backlog[a], backlog[a] + maximum[a],
          tally.grants[allocs[a]], tally.last_grant_frame[allocs[a]], polls, queued_frame);
    end
  endfunction
endclass

function automatic cw_top_test cw_bwa_create(string test_name, cw_env test_env);
  case (test_name)
    "bwa_drain": begin
      cw_bwa_drain_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
