// Bandwidth map model and checks on every map the line carries

typedef class cw_onu_setup;
typedef class cw_grant_setup;
typedef class cw_grant_model;
typedef class cw_rx_model;

// One burst of a map, with the line units it takes
class cw_map_burst;
  int onu;
  bit rate;
  int unsigned start;
  int overhead;
  int words;
  int units;
  bit msg;
  bit ranging;
  cw_map_entry entries[$];
endclass

class cw_map_check;
  int unsigned passed;
  int unsigned failed;

  // ONU profiles and fixed entries as written to the shadow bank
  bit onu_rate[int];
  int onu_overhead[int];
  int onu_msg_period[int];
  int alloc_onu[int];

  bit alloc_fixed[int];
  int structure_cap = 256;
  cw_grant_model grant_model;
  cw_rx_model rx;

  // maps the table should give, in the order the commits were written, and
  // the fixed regions that dynamic bursts must keep out of
  cw_map_entry tables[$][$];
  int unsigned region_first[$][$];
  int unsigned region_end[$][$];
  int unsigned dynamic_bursts;
  int table_index;
  bit table_seen[$];

  // results
  int msg_counts[$];
  int unsigned maps_checked;
  int unsigned maps_matched;
  int unsigned bursts_checked;
  int unsigned max_structures;
  int unsigned max_bursts;
  bit have_last;
  longint unsigned last_frame;
  cw_map_burst last_bursts[$];

  function void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 20) $error("map: %s", text);
    end
  endfunction

  // Map 0 and every map before the first commit are empty
  function void reset();
    cw_map_entry empty[$];
    int unsigned none[$];
    tables.delete();
    table_seen.delete();
    region_first.delete();
    region_end.delete();
    tables.push_back(empty);
    table_seen.push_back(1);
    region_first.push_back(none);
    region_end.push_back(none);
    table_index = 0;
    have_last = 0;
  endfunction

  function new();
    reset();
  endfunction

  function void add_onu(int onu_id, bit rate, int overhead, int msg_period);
    onu_rate[onu_id] = rate;
    onu_overhead[onu_id] = overhead;
    onu_msg_period[onu_id] = msg_period;
  endfunction

  // Burst length: n codewords, C coded bytes, rounded up to whole units
  static function int burst_units(int words, bit rate);
    longint n = (longint'(words) + 227) * 147169 >> 25;
    longint coded = 8 * longint'(words) + 336 * n;
    return rate ? int'((coded + 4) / 5) : int'((coded + 1) / 2);
  endfunction

  // Burst j of an ONU with K bursts starts floor(j x 78,125 / K) units after
  // its first. Stepping by floor(78,125 / K) instead falls short by up to
  // K - 1 units, so regions of ONUs with K and 2K bursts would meet.
  static function int unsigned burst_offset(int j, int bursts);
    return int'(longint'(j) * CW_US_UNITS_PER_FRAME / bursts);
  endfunction

  // Fixed placement: a region holds the ONU's overhead and its largest burst,
  // message slot included, regions are packed from unit 0 in ONU order, burst
  // j of an ONU sits at burst_offset from its first, and an allocation with
  // k bursts is in burst j when (j k) mod K < k
  function void commit(cw_grant_setup grants[$]);
    cw_grant_setup by_onu[int][$];
    cw_map_burst bursts[$];
    cw_map_entry map[$];
    int unsigned region = 0;
    int unsigned firsts[$];
    int unsigned ends[$];
    foreach (grants[i]) begin
      alloc_onu[grants[i].alloc] = grants[i].onu_id;
      alloc_fixed[grants[i].alloc] = 1;
    end
    foreach (grants[i]) begin
      int at = by_onu[grants[i].onu_id].size();
      while (at > 0 && by_onu[grants[i].onu_id][at-1].alloc > grants[i].alloc) at--;
      by_onu[grants[i].onu_id].insert(at, grants[i]);
    end
    foreach (by_onu[onu]) begin
      cw_grant_setup list[$] = by_onu[onu];
      int big_k = 0;
      int largest = 1 + CW_MSG_BYTES / 8;
      foreach (list[a]) begin
        if (list[a].bursts > big_k) big_k = list[a].bursts;
        largest += 1 + list[a].size;
      end
      for (int j = 0; j < big_k; j++) begin
        cw_map_burst burst = new;
        burst.onu = onu;
        burst.start = region + onu_overhead[onu] + burst_offset(j, big_k);
        foreach (list[a]) begin
          cw_grant_setup grant = list[a];
          if ((j * grant.bursts) % big_k < grant.bursts) begin
            cw_map_entry entry = new;
            entry.alloc = grant.alloc;
            entry.size  = grant.size;
            burst.entries.push_back(entry);
          end
        end
        begin
          int at = bursts.size();
          while (at > 0 && bursts[at-1].start > burst.start) at--;
          bursts.insert(at, burst);
        end
      end
      for (int j = 0; j < big_k; j++) begin
        firsts.push_back(region + burst_offset(j, big_k));
        ends.push_back(region + burst_offset(j, big_k) + onu_overhead[onu]
                       + burst_units(largest, onu_rate[onu]));
      end
      region += onu_overhead[onu] + burst_units(largest, onu_rate[onu]);
    end
    foreach (bursts[b])
    foreach (bursts[b].entries[e]) begin
      cw_map_entry entry = bursts[b].entries[e];
      entry.burst = e == 0;
      entry.start = e == 0 ? bursts[b].start : 0;
      map.push_back(entry);
    end
    tables.push_back(map);
    table_seen.push_back(0);
    region_first.push_back(firsts);
    region_end.push_back(ends);
  endfunction

  function bit same_map(cw_map_entry map[$], cw_map_entry expected[$]);
    if (map.size() != expected.size()) return 0;
    foreach (map[i]) begin
      if (map[i].alloc != expected[i].alloc || map[i].burst != expected[i].burst
          || map[i].start != expected[i].start || map[i].size != expected[i].size
          || map[i].quiet || map[i].ranging)
        return 0;
    end
    return 1;
  endfunction

  // Group the structures into bursts and work out the units each takes
  function void bursts_of(cw_map_entry map[$], longint unsigned frame, ref cw_map_burst bursts[$],
                          ref int unsigned quiet_first[$], ref int unsigned quiet_end[$]);
    cw_map_burst burst;
    foreach (map[i]) begin
      cw_map_entry entry = map[i];
      if (entry.quiet) begin
        quiet_first.push_back(entry.start);
        quiet_end.push_back(entry.start + entry.size);
        burst = null;
        continue;
      end
      // a ranging burst is the burst header alone, with the ONU ID as its
      // allocation
      if (entry.ranging) begin
        burst = new;
        burst.start = entry.start;
        burst.ranging = 1;
        burst.words = 1;
        burst.onu = entry.alloc;
        if (onu_rate.exists(burst.onu)) begin
          burst.rate = onu_rate[burst.onu];
          burst.overhead = onu_overhead[burst.onu];
        end
        bursts.push_back(burst);
        burst = null;
        continue;
      end
      if (entry.burst) begin
        burst = new;
        burst.start = entry.start;
        burst.msg = entry.msg;
        burst.words = 1 + (entry.msg ? CW_MSG_BYTES / 8 : 0);
        burst.onu = alloc_onu.exists(entry.alloc) ? alloc_onu[entry.alloc] : -1;
        check(burst.onu >= 0, $sformatf(
              "map %0d structure %0d: allocation %0d is not in the table", frame, i, entry.alloc));
        if (burst.onu >= 0 && onu_rate.exists(burst.onu)) begin
          burst.rate = onu_rate[burst.onu];
          burst.overhead = onu_overhead[burst.onu];
        end
        bursts.push_back(burst);
      end else begin
        check(burst != null && entry.start == 0, $sformatf(
              "map %0d structure %0d: allocation %0d outside a burst or with start %0d",
              frame,
              i,
              entry.alloc,
              entry.start
              ));
        if (burst == null) continue;
        if (alloc_onu.exists(entry.alloc))
          check(alloc_onu[entry.alloc] == burst.onu, $sformatf(
                "map %0d structure %0d: allocation %0d of ONU %0d inside a burst of ONU %0d",
                frame,
                i,
                entry.alloc,
                alloc_onu[entry.alloc],
                burst.onu
                ));
      end
      burst.words += 1 + entry.size;
      burst.entries.push_back(entry);
    end
    foreach (bursts[b]) bursts[b].units = burst_units(bursts[b].words, bursts[b].rate);
  endfunction

  // Second invariant on the map itself: each burst, with its ONU's overhead
  // (guard, preamble and delimiter) before its start unit, keeps clear of the
  // burst before it, of quiet windows, and of the first burst of the next
  // frame. The burst must also end inside the frame.
  function void check_spacing(longint unsigned frame, cw_map_burst bursts[$],
                              int unsigned quiet_first[$], int unsigned quiet_end[$]);
    for (int b = 0; b < bursts.size(); b++) begin
      cw_map_burst burst = bursts[b];
      longint first = longint'(burst.start) - burst.overhead;
      longint stop = longint'(burst.start) + burst.units;
      bursts_checked++;
      check(stop <= CW_US_UNITS_PER_FRAME, $sformatf(
            "map %0d: burst of ONU %0d at unit %0d (%0d units) ends past the frame",
            frame,
            burst.onu,
            burst.start,
            burst.units
            ));
      if (b == 0) begin
        if (have_last && last_frame + 1 == frame && last_bursts.size() != 0) begin
          cw_map_burst previous = last_bursts[$];
          longint previous_end = longint'(previous.start) + previous.units - CW_US_UNITS_PER_FRAME;
          check(previous_end <= first, $sformatf(
                "map %0d: first burst (ONU %0d, units %0d to %0d) meets the last burst of map %0d (ONU %0d, ends at unit %0d)",
                frame,
                burst.onu,
                first,
                stop,
                last_frame,
                previous.onu,
                previous.start + previous.units
                ));
        end
      end else begin
        cw_map_burst previous = bursts[b-1];
        check(previous.start < burst.start && longint'(previous.start) + previous.units <= first,
              $sformatf(
              "map %0d: burst of ONU %0d at unit %0d (overhead %0d) overlaps ONU %0d's burst at unit %0d (%0d units)",
              frame,
              burst.onu,
              burst.start,
              burst.overhead,
              previous.onu,
              previous.start,
              previous.units
              ));
      end
      foreach (quiet_first[q])
      check(stop <= quiet_first[q] || first >= quiet_end[q], $sformatf(
            "map %0d: burst of ONU %0d at unit %0d overlaps the quiet window at units %0d to %0d",
            frame,
            burst.onu,
            burst.start,
            quiet_first[q],
            quiet_end[q]
            ));
    end
  endfunction

  // Every map: spacing, then the table's expected map (the active table's,
  // or the next committed one's once it has taken over)
  virtual function void take(longint unsigned frame, cw_map_entry map[$]);
    cw_map_burst bursts[$];
    int unsigned quiet_first[$];
    int unsigned quiet_end[$];
    maps_checked++;
    bursts_of(map, frame, bursts, quiet_first, quiet_end);
    check_spacing(frame, bursts, quiet_first, quiet_end);
    if (map.size() > max_structures) max_structures = map.size();
    if (bursts.size() > max_bursts) max_bursts = bursts.size();
    have_last = 1;
    last_frame = frame;
    last_bursts = bursts;
    check(map.size() <= structure_cap, $sformatf(
          "map %0d has %0d structures, over the cap of %0d", frame, map.size(), structure_cap));
    check_dynamic(frame, map, bursts);
    if (grant_model != null) grant_model.take_map(frame, map);
    if (rx != null)
      foreach (map[i]) if (map[i].quiet) rx.expect_quiet(frame, map[i].start, map[i].size);
  endfunction

  // The fixed bursts must be the committed table's, and every other burst
  // (one dynamic burst per ONU, ranging bursts), with its overhead, must sit
  // in the free time between the fixed regions. A message slot may ride
  // only on an ONU's first fixed burst of the frame.
  function void check_dynamic(longint unsigned frame, cw_map_entry map[$], cw_map_burst bursts[$]);
    cw_map_entry fixed[$];
    bit onu_seen[int];
    bit onu_fixed_seen[int];
    foreach (bursts[b]) begin
      cw_map_burst burst = bursts[b];
      bit is_fixed = !burst.ranging && alloc_fixed.exists(burst.entries[0].alloc);
      foreach (burst.entries[e])
        check(alloc_fixed.exists(burst.entries[e].alloc) == is_fixed, $sformatf(
              "map %0d: burst at unit %0d mixes fixed and non-fixed allocations", frame,
              burst.start));
      if (is_fixed) begin
        check(!burst.msg || !onu_fixed_seen.exists(burst.onu), $sformatf(
              "map %0d: message slot on a later fixed burst of ONU %0d", frame, burst.onu));
        onu_fixed_seen[burst.onu] = 1;
        foreach (burst.entries[e]) fixed.push_back(burst.entries[e]);
        continue;
      end
      if (!burst.ranging) begin
        dynamic_bursts++;
        check(!onu_seen.exists(burst.onu), $sformatf(
              "map %0d: second dynamic burst of ONU %0d", frame, burst.onu));
        onu_seen[burst.onu] = 1;
      end
      for (int r = 0; r < region_first[table_index].size(); r++) begin
        longint first = longint'(burst.start) - burst.overhead;
        longint stop = longint'(burst.start) + burst.units;
        check(stop <= region_first[table_index][r] || first >= region_end[table_index][r],
              $sformatf(
              "map %0d: dynamic burst of ONU %0d at unit %0d enters the fixed region at units %0d to %0d",
              frame,
              burst.onu,
              burst.start,
              region_first[table_index][r],
              region_end[table_index][r]
              ));
      end
    end
    if (table_index + 1 < tables.size() && same_map(fixed, tables[table_index+1])) begin
      table_index++;
      table_seen[table_index] = 1;
    end
    check(same_map(fixed, tables[table_index]), $sformatf(
          "map %0d has %0d fixed structures, not the %0d of the committed table",
          frame,
          fixed.size(),
          tables[table_index].size()
          ));
    if (same_map(fixed, tables[table_index])) maps_matched++;
    else describe(frame, fixed, tables[table_index]);
  endfunction

  function void describe(longint unsigned frame, cw_map_entry map[$], cw_map_entry expected[$]);
    int shown = 0;
    if (failed > 20) return;
    for (int i = 0; (i < map.size() || i < expected.size()) && shown < 8; i++) begin
      string seen = "none", want = "none";
      if (i < map.size())
        seen = $sformatf(
            "alloc %0d burst %0d msg %0d quiet %0d start %0d size %0d",
            map[i].alloc,
            map[i].burst,
            map[i].msg,
            map[i].quiet,
            map[i].start,
            map[i].size
        );
      if (i < expected.size())
        want = $sformatf(
            "alloc %0d burst %0d msg 0 quiet 0 start %0d size %0d",
            expected[i].alloc,
            expected[i].burst,
            expected[i].start,
            expected[i].size
        );
      if (seen != want) begin
        $display("map %0d structure %0d: %s, expected %s", frame, i, seen, want);
        shown++;
      end
    end
  endfunction

  // Every committed table must have reached the line
  function void final_check();
    foreach (table_seen[t])
      check(table_seen[t], $sformatf(
            "committed table %0d (%0d structures) never seen on the line", t, tables[t].size()));
    $display("map: %0d maps checked, %0d matched the model, %0d bursts spaced, %0d dynamic, at most %0d structures and %0d bursts",
             maps_checked, maps_matched, bursts_checked, dynamic_bursts, max_structures,
             max_bursts);
    if (grant_model != null) begin
      grant_model.final_check();
      passed += grant_model.passed;
      failed += grant_model.failed;
    end
  endfunction
endclass
