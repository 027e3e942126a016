// Allocator tests: multi-burst placement, polls without room, fixed table at the cap

typedef class cw_spread_test;
typedef class cw_no_room_test;
typedef class cw_cap_fixed_test;

function automatic cw_top_test cw_ver2_create(string name, cw_env env);
  case (name)
    "bwa_spread": begin
      cw_spread_test t = new(env, name);
      return t;
    end
    "bwa_no_room": begin
      cw_no_room_test t = new(env, name);
      return t;
    end
    "bwa_cap_fixed": begin
      cw_cap_fixed_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

// Idle ONUs at 10 Gb/s with overhead 60, every map as the line carried it,
// and register reads tied to the map that was built last
class cw_alloc_line_test extends cw_top_test;
  localparam int Overhead = 60;
  localparam int MsgWords = CW_MSG_BYTES / 8;
  cw_map_entry maps_by_frame[longint unsigned][$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
    drain_frames = 2;
  endfunction

  // guard 48 plus 24 bytes of preamble and delimiter gives 60 units
  function void add_idle_onu(int onu_id, bit [11:0] allocs[$]);
    cw_onu_setup onu = new;
    cw_onu model;
    onu.onu_id = onu_id;
    onu.rate = CW_RATE_10G;
    onu.guard_units = Overhead - 12;
    onu.distance_cycles = $urandom_range(4000, 500);
    onu.allocs = allocs;
    foreach (allocs[a]) onu.us_ports.push_back(12'h400 + allocs[a]);
    model = add_quiet_onu(onu);
    foreach (allocs[a]) begin
      model.allocs[allocs[a]].no_traffic = 1;
      map_check.alloc_onu[allocs[a]] = onu_id;
    end
    map_check.add_onu(onu_id, CW_RATE_10G, Overhead, 0);
  endfunction

  task watch_maps();
    int unsigned seen = 0;
    forever begin
      @(posedge env.ds_vif.clk);
      if (map_check.maps_checked == seen) continue;
      seen = map_check.maps_checked;
      maps_by_frame[env.onus[0].parser.last_map_frame] = env.onus[0].parser.last_map;
    end
  endtask

  task read_bwa(bit [19:0] offset, output bit [31:0] value);
    bit slverr;
    env.regs.read(CW_UNIT_BWA, offset, value, slverr);
    env.check(!slverr, $sformatf("allocator register 0x%05h refused", offset));
  endtask

  task write_bwa(bit [19:0] offset, bit [31:0] value);
    bit slverr;
    env.regs.write(CW_UNIT_BWA, offset, value, slverr);
    env.check(!slverr, $sformatf("allocator write of 0x%08h to 0x%05h refused", value, offset));
  endtask

  // COMMIT, then STATUS once the check is over
  task commit_table(output bit [31:0] status);
    int polls = 0;
    write_bwa(20'h000, 32'h1);
    do begin
      repeat (200) @(posedge env.ds_vif.clk);
      read_bwa(20'h004, status);
      polls++;
    end while (status[1] && polls < 2 * CW_FRAME_CYCLES / 200);
    env.check(!status[1], "allocator commit still pending after two frames");
  endtask

  // A map is complete 36,000 cycles after the sync that starts it, so a read
  // 40,000 cycles after a sync belongs to the map that sync started, as long
  // as the next sync has not come
  task read_after_map(bit [19:0] offset, output longint unsigned map, output bit [31:0] value,
                      output bit valid);
    longint unsigned sync;
    map = env.grant_next_frame;
    sync = env.grant_model.sync_cycles[$];
    while (env.ser.cycle < sync + 40000) @(posedge env.ds_vif.clk);
    read_bwa(offset, value);
    valid = env.grant_next_frame == map;
    if (!valid) @(posedge env.ds_vif.clk);
  endtask

  task wait_next_sync();
    longint unsigned frame = env.grant_next_frame;
    while (env.grant_next_frame == frame) @(posedge env.ds_vif.clk);
  endtask

  static function bit is_burst_of(cw_map_entry entry);
    return entry.burst && !entry.quiet && !entry.ranging;
  endfunction
endclass

// Fixed tables with several bursts per ONU, where one ONU's count is a
// multiple of the other's. Burst j of an ONU with K bursts starts
// floor(j x 78,125 / K) units after its first, and the first regions are
// packed from unit 0 in ONU order, so every table fits and must be taken.
// Each is committed in turn, the first before any traffic, and its maps
// must match the map check's model.
class cw_spread_test extends cw_alloc_line_test;
  cw_grant_setup tables[$][$];
  int expected_bursts[$];
  bit [11:0] all_allocs[$];
  int table_maps[$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  function cw_grant_setup flow(bit [11:0] alloc, int onu_id, int bursts, int size);
    cw_grant_setup grant = new;
    grant.alloc = alloc;
    grant.onu_id = onu_id;
    grant.bursts = bursts;
    grant.size = size;
    return grant;
  endfunction

  virtual function void setup();
    add_idle_onu(20, '{12'd100});
    add_idle_onu(35, '{12'd8});
    add_idle_onu(60, '{12'd600});
    add_idle_onu(74, '{12'd704});
    all_allocs = '{12'd8, 12'd100, 12'd600, 12'd704};

    // 2 and 6 bursts of 10 words, then 3 and 6
    tables.push_back('{flow(8, 35, 2, 10), flow(704, 74, 6, 10)});
    expected_bursts.push_back(8);
    tables.push_back('{flow(8, 35, 3, 10), flow(704, 74, 6, 10)});
    expected_bursts.push_back(9);

    // 4 and 8 bursts of 782 words, 3,808 units each without the message slot
    tables.push_back('{flow(100, 20, 4, 782), flow(600, 60, 8, 782)});
    expected_bursts.push_back(12);

    // 3 and 6 bursts of 1,057 words
    tables.push_back('{flow(100, 20, 3, 1057), flow(600, 60, 6, 1057)});
    expected_bursts.push_back(9);
  endfunction

  // The shadow bank holds the table before last after a swap, so the
  // profiles and every allocation are written again, each allocation
  // enabled only when the table has it
  task write_table(cw_grant_setup grants[$]);
    foreach (env.onu_setups[o]) env.regs.setup_onu(env.onu_setups[o], env);
    foreach (all_allocs[a]) begin
      bit found = 0;
      foreach (grants[g]) if (grants[g].alloc == all_allocs[a]) found = 1;
      if (!found) write_bwa(20'h10000 + 16 * all_allocs[a], 32'd0);
    end
    foreach (grants[g]) env.regs.add_grant(grants[g], env);
  endtask

  task try_table(int index);
    bit [31:0] status, structures, bursts;
    int fixed_structures = 0;
    write_table(tables[index]);
    map_check.commit(tables[index]);
    commit_table(status);
    read_bwa(20'h010, structures);
    read_bwa(20'h014, bursts);
    foreach (tables[index][g]) fixed_structures += tables[index][g].bursts;
    $display("spread: table %0d committed by map %0d: STATUS 0x%02h, STRUCTURES %0d, BURSTS %0d",
             index, env.grant_next_frame, status, structures, bursts);
    env.check(!status[2] && !status[3] && !status[4], $sformatf(
              "table %0d refused, STATUS 0x%02h", index, status));
    env.check(bursts == expected_bursts[index], $sformatf(
              "table %0d: BURSTS %0d, expected %0d", index, bursts, expected_bursts[index]));
    env.check(structures == fixed_structures, $sformatf(
              "table %0d: STRUCTURES %0d, expected %0d", index, structures, fixed_structures));
    wait_frames(2);
  endtask

  // the first table goes in right after configuration, before any traffic
  virtual task body();
    fork
      watch_maps();
    join_none
    foreach (tables[t]) try_table(t);
  endtask

  // Every map with fixed bursts, against the placement rule: within an ONU,
  // burst j at burst_offset(j, K) from burst 0, and each ONU's first burst
  // right after the region of the ONU before it. Burst 0 carries every
  // fixed allocation of its ONU, so it gives the region's length.
  virtual function void final_checks();
    int checked = 0;
    foreach (maps_by_frame[frame]) begin
      cw_map_entry map[$] = maps_by_frame[frame];
      int unsigned starts[int][$];
      int words[int];
      int unsigned region = 0;
      foreach (map[i]) begin
        int onu;
        if (!is_burst_of(map[i]) || !map_check.alloc_onu.exists(map[i].alloc)) continue;
        onu = map_check.alloc_onu[map[i].alloc];
        starts[onu].push_back(map[i].start);
        if (starts[onu].size() == 1) begin
          words[onu] = 1 + MsgWords;
          for (int e = i; e < map.size() && (e == i || !map[e].burst); e++)
            words[onu] += 1 + map[e].size;
        end
      end
      if (starts.size() == 0) continue;
      checked++;
      foreach (starts[onu]) begin
        int count = starts[onu].size();
        env.check(starts[onu][0] == region + Overhead, $sformatf(
                  "map %0d: ONU %0d first burst at unit %0d, expected %0d", frame, onu,
                  starts[onu][0], region + Overhead));
        for (int j = 1; j < count; j++) begin
          int unsigned offset = cw_map_check::burst_offset(j, count);
          env.check(starts[onu][j] - starts[onu][0] == offset, $sformatf(
                    "map %0d: ONU %0d burst %0d of %0d at unit %0d, %0d after its first, expected %0d",
                    frame, onu, j, count, starts[onu][j], starts[onu][j] - starts[onu][0], offset));
        end
        region += Overhead + cw_map_check::burst_units(words[onu], CW_RATE_10G);
      end
    end
    $display("spread: %0d maps with fixed bursts checked against the placement rule", checked);
    env.check(checked >= tables.size(), $sformatf(
              "%0d maps with fixed bursts, fewer than the %0d tables", checked, tables.size()));
  endfunction
endclass

// Two single-burst fixed flows leave 360 to 640 units free at the end of the
// frame, where one or two polls of 236 units fit. Three idle dynamic
// allocations of classes 1 to 3, each on an ONU of its own, are due a poll
// in every map (POLL_PERIOD 1). DYNAMIC bits 31:16 must count the polls that
// found no room: due polls less the polls in the map.
class cw_no_room_test extends cw_alloc_line_test;
  localparam int Maps = 5;
  cw_grant_setup fixed[$];
  bit [11:0] polled[$] = '{12'd40, 12'd41, 12'd42};
  int free_units;
  bit [31:0] dynamic_read[longint unsigned];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  static function int region_units(int size);
    return Overhead + cw_map_check::burst_units(1 + MsgWords + 1 + size, CW_RATE_10G);
  endfunction

  // largest size whose region fits the units given
  static function int size_within(int units);
    int size = 0;
    while (region_units(size + 1) <= units) size++;
    return size;
  endfunction

  virtual function void setup();
    int target = $urandom_range(460, 360);
    int first_region;
    add_idle_onu(2, '{12'd8});
    add_idle_onu(3, '{12'd9});
    for (int a = 0; a < 3; a++) add_idle_onu(5 + a, '{polled[a]});
    for (int f = 0; f < 2; f++) begin
      cw_grant_setup grant = new;
      grant.alloc = 8 + f;
      grant.onu_id = 2 + f;
      grant.size = f == 0 ? size_within(39000) : size_within(
          CW_US_UNITS_PER_FRAME - first_region - target
      );
      if (f == 0) first_region = region_units(grant.size);
      fixed.push_back(grant);
    end
    free_units = CW_US_UNITS_PER_FRAME - first_region - region_units(fixed[1].size);
    $display("no_room: fixed sizes %0d and %0d words leave %0d units free", fixed[0].size,
             fixed[1].size, free_units);
    map_check.commit(fixed);
  endfunction

  virtual task configure_more();
    foreach (fixed[f]) begin
      env.grants.push_back(fixed[f]);
      env.regs.add_grant(fixed[f], env);
    end
    foreach (polled[a]) begin
      bit [19:0] base = 20'h10000 + 16 * polled[a];
      bit [1:0] cls = 2'(a + 1);
      write_bwa(base + 8, a == 0 ? {16'd200, 16'd200} : {16'd500, a == 1 ? 16'd100 : 16'd0});
      write_bwa(base + 12, 32'd1);
      write_bwa(base, {1'b1, 1'b0, cls, 20'd0, 8'(5 + a)});
    end
    write_bwa(20'h020, 32'd100);
    write_bwa(20'h024, {16'd0, 8'd1, 8'd0});
    env.regs.commit(env);
    fork
      watch_maps();
    join_none
  endtask

  virtual task body();
    for (int m = 0; m < Maps; m++) begin
      longint unsigned map;
      bit [31:0] value;
      bit valid;
      read_after_map(20'h030, map, value, valid);
      if (valid) dynamic_read[map] = value;
      wait_next_sync();
    end
    wait_frames(1);
  endtask

  virtual function void final_checks();
    int compared = 0;
    int short_maps = 0;
    foreach (dynamic_read[map]) begin
      cw_map_entry entries[$];
      int polls = 0;
      int bursts = 0;
      bit has_fixed = 0;
      if (!maps_by_frame.exists(map)) continue;
      entries = maps_by_frame[map];
      foreach (entries[i]) begin
        if (entries[i].quiet || entries[i].ranging) continue;
        if (entries[i].alloc inside {8, 9}) has_fixed = 1;
        if (!(entries[i].alloc inside {polled})) continue;
        env.check(entries[i].size == 0, $sformatf(
                  "map %0d: idle allocation %0d granted %0d words", map, entries[i].alloc,
                  entries[i].size));
        polls++;
        if (entries[i].burst) bursts++;
      end
      if (!has_fixed) continue;
      compared++;
      if (polls < polled.size()) short_maps++;
      $display("no_room: map %0d holds %0d of %0d polls, DYNAMIC 0x%08h", map, polls,
               polled.size(), dynamic_read[map]);
      env.check(dynamic_read[map][15:0] == bursts, $sformatf(
                "map %0d: DYNAMIC bits 15:0 read %0d, the map has %0d dynamic bursts", map,
                dynamic_read[map][15:0], bursts));
      env.check(dynamic_read[map][31:16] == polled.size() - polls, $sformatf(
                "map %0d: DYNAMIC bits 31:16 read %0d, %0d polls due and %0d in the map", map,
                dynamic_read[map][31:16], polled.size(), polls));
    end
    env.check(compared >= Maps - 1, $sformatf(
              "DYNAMIC compared in %0d maps of the table, expected %0d", compared, Maps - 1));
    env.check(short_maps == compared, $sformatf(
              "only %0d of %0d maps left a poll out: the case was not reached", short_maps,
              compared));
  endfunction
endclass

// 16 ONUs with 32 fixed flows each of four bursts of 0 or 1 word, which is
// 2,048 fixed structures, and 512 idle dynamic allocations on the other 112
// ONUs, polled in every map. A software quiet window of 500 to 3,000 units
// is asked for once the table is active. The allocator may refuse the table
// at commit, and then nothing is granted. If it takes the table, every map
// must still poll some dynamic allocation and the quiet window must be
// placed, and QUIET must not read as done for a window without a
// sub-window.
class cw_cap_fixed_test extends cw_alloc_line_test;
  localparam int FixedOnus = 16;
  localparam int FlowsEach = 32;
  localparam int Maps = 4;
  cw_grant_setup fixed[$];
  int dynamic_count;
  bit refused;
  bit [31:0] status;
  longint unsigned first_map;
  int quiet_start;
  int quiet_units;
  bit [31:0] quiet_read;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual function void setup();
    bit [11:0] lists[int][$];
    for (int o = 0; o < FixedOnus; o++)
    for (int f = 0; f < FlowsEach; f++) begin
      cw_grant_setup grant = new;
      grant.alloc = FlowsEach * o + f;
      grant.onu_id = o;
      grant.size = $urandom_range(1, 0);
      grant.bursts = 4;
      fixed.push_back(grant);
      lists[o].push_back(grant.alloc);
    end
    for (int a = FixedOnus * FlowsEach; a < alloc_count; a++)
      lists[FixedOnus + a % (onu_count - FixedOnus)].push_back(a);
    dynamic_count = alloc_count - FixedOnus * FlowsEach;
    foreach (lists[o]) add_idle_onu(o, lists[o]);
    // A taken table would need more than 2 x ALLOC_COUNT structures a map,
    // so only the map partition's own limit is checked.
    map_check.structure_cap = 4096;
  endfunction

  // A quiet window that starts in free time, so a sub-window always fits
  function void pick_quiet();
    int unsigned firsts[$] = map_check.region_first[map_check.region_first.size()-1];
    int unsigned ends[$] = map_check.region_end[map_check.region_end.size()-1];
    bit clear;
    quiet_units = $urandom_range(3000, 500);
    do begin
      quiet_start = $urandom_range(CW_US_UNITS_PER_FRAME - quiet_units, 0);
      clear = 1;
      foreach (firsts[r]) if (quiet_start >= firsts[r] && quiet_start < ends[r]) clear = 0;
    end while (!clear);
  endfunction

  // the grant model keeps the cap of 2 x ALLOC_COUNT, so it is left out
  virtual task configure_more();
    map_check.grant_model = null;
    foreach (fixed[f]) env.regs.add_grant(fixed[f], env);
    for (int a = FixedOnus * FlowsEach; a < alloc_count; a++) begin
      bit [19:0] base = 20'h10000 + 16 * a;
      int cls = $urandom_range(3, 1);
      int onu = FixedOnus + a % (onu_count - FixedOnus);
      write_bwa(base + 8, {16'd400, cls == 3 ? 16'd0 : 16'd100});
      write_bwa(base + 12, 32'd1);
      write_bwa(base, {1'b1, 1'b0, 2'(cls), 20'd0, 8'(onu)});
    end
    write_bwa(20'h020, 32'd100);
    write_bwa(20'h024, {16'd0, 8'd1, 8'd0});
    fork
      watch_maps();
    join_none
    commit_table(status);
    first_map = env.grant_next_frame;
    refused = status[2];
    $display("cap_fixed: STATUS 0x%02h after the commit, first map %0d", status, first_map);
    if (!refused) begin
      map_check.commit(fixed);
      foreach (fixed[f]) env.grants.push_back(fixed[f]);
    end
    pick_quiet();
    write_bwa(20'h02C, quiet_start);
    write_bwa(20'h028, {1'b1, 13'd0, 18'(quiet_units)});
    $display("cap_fixed: quiet window of %0d units from unit %0d", quiet_units, quiet_start);
  endtask

  virtual task body();
    wait_frames(Maps + 1);
    read_bwa(20'h028, quiet_read);
  endtask

  virtual function void final_checks();
    int maps = 0;
    int quiet_maps = 0;
    foreach (maps_by_frame[map]) begin
      cw_map_entry entries[$] = maps_by_frame[map];
      int dynamic = 0;
      int granted = 0;
      int quiet = 0;
      if (map < first_map || map >= first_map + Maps) continue;
      maps++;
      foreach (entries[i]) begin
        if (entries[i].quiet) quiet++;
        else granted++;
        if (!entries[i].quiet && !entries[i].ranging && entries[i].alloc >= FixedOnus * FlowsEach)
          dynamic++;
      end
      if (quiet != 0) quiet_maps++;
      $display("cap_fixed: map %0d has %0d structures, %0d dynamic, %0d quiet", map,
               entries.size(), dynamic, quiet);
      if (refused)
        env.check(granted == 0, $sformatf(
                  "map %0d grants %0d structures after the table was refused", map, granted));
      else
        env.check(dynamic != 0, $sformatf(
                  "map %0d holds no dynamic structure, though %0d allocations are due a poll",
                  map, dynamic_count));
    end
    $display("cap_fixed: %s, QUIET reads 0x%08h at the end", refused ? "refused" : "accepted",
             quiet_read);
    env.check(maps == Maps, $sformatf("%0d maps seen of the %0d after the commit", maps, Maps));
    if (refused) begin
      env.check(status[4] && !status[3], $sformatf(
                "table refused with STATUS 0x%02h, not by the size rule (bit 4)", status));
      return;
    end
    env.check(quiet_maps != 0, $sformatf(
              "no map holds a quiet structure for the software window, QUIET reads 0x%08h",
              quiet_read));
    env.check(quiet_read[31:30] == 0, $sformatf(
              "QUIET reads 0x%08h %0d maps after the request", quiet_read, Maps));
  endfunction
endclass
