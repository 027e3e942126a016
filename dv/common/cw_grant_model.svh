// Dynamic grant model: the allocator's demand and grant passes, map by map

typedef class cw_rx_model;

// One bank of the allocation table and the ONU profiles
class cw_grant_table;
  bit alloc_enable[int];
  int alloc_class[int];
  int alloc_onu[int];
  int fixed_size[int];
  int fixed_bursts[int];
  int assured[int];
  int maximum[int];
  int weight[int];
  bit onu_enable[int];
  bit onu_rate[int];
  int onu_period[int];
  int onu_overhead[int];

  function cw_grant_table copy();
    cw_grant_table table_copy = new;
    table_copy.alloc_enable = alloc_enable;
    table_copy.alloc_class = alloc_class;
    table_copy.alloc_onu = alloc_onu;
    table_copy.fixed_size = fixed_size;
    table_copy.fixed_bursts = fixed_bursts;
    table_copy.assured = assured;
    table_copy.maximum = maximum;
    table_copy.weight = weight;
    table_copy.onu_enable = onu_enable;
    table_copy.onu_rate = onu_rate;
    table_copy.onu_period = onu_period;
    table_copy.onu_overhead = onu_overhead;
    return table_copy;
  endfunction

  function int get(const ref int field[int], input int index);
    return field.exists(index) ? field[index] : 0;
  endfunction

  function bit enabled_onu(int onu, int onu_count);
    return onu < onu_count && onu_enable.exists(onu) && onu_enable[onu];
  endfunction

  function bit takes_part(int alloc, int onu_count);
    return alloc_enable.exists(alloc) && alloc_enable[alloc]
        && enabled_onu(get(alloc_onu, alloc), onu_count);
  endfunction
endclass

// Per-allocation state that the demand pass keeps from map to map
class cw_grant_state;
  int demand[int];
  int credit[int];
  int age[int];
  int poll[int];
  int msg_count[int];
  // non-fixed grants of each allocation by map
  int granted[int][longint];
  // first allocation deferred at the structure cap in the last map
  bit resume_valid;
  int resume_onu;
  int resume_alloc;

  function bit same(cw_grant_state other);
    if (!same_values(demand, other.demand) || !same_values(credit, other.credit)
        || !same_values(age, other.age) || !same_values(poll, other.poll)
        || !same_values(msg_count, other.msg_count) || granted.num() != other.granted.num()
        || resume_valid != other.resume_valid || resume_onu != other.resume_onu
        || resume_alloc != other.resume_alloc)
      return 0;
    foreach (granted[a]) begin
      if (!other.granted.exists(a) || granted[a].num() != other.granted[a].num()) return 0;
      foreach (granted[a][f])
      if (!other.granted[a].exists(f) || granted[a][f] != other.granted[a][f]) return 0;
    end
    return 1;
  endfunction

  // Grants of maps before the first one kept are never taken off again
  function void forget(longint first_kept);
    foreach (granted[a]) begin
      longint old_maps[$];
      foreach (granted[a][f]) if (f < first_kept) old_maps.push_back(f);
      foreach (old_maps[i]) granted[a].delete(old_maps[i]);
    end
  endfunction

  static function bit same_values(int mine[int], int theirs[int]);
    if (mine.num() != theirs.num()) return 0;
    foreach (mine[i]) if (!theirs.exists(i) || theirs[i] != mine[i]) return 0;
    return 1;
  endfunction

  function cw_grant_state copy();
    cw_grant_state state_copy = new;
    state_copy.demand = demand;
    state_copy.credit = credit;
    state_copy.age = age;
    state_copy.poll = poll;
    state_copy.msg_count = msg_count;
    state_copy.granted = granted;
    state_copy.resume_valid = resume_valid;
    state_copy.resume_onu = resume_onu;
    state_copy.resume_alloc = resume_alloc;
    return state_copy;
  endfunction
endclass

// What one map's passes did, for the results line
class cw_grant_counts;
  int unsigned budget_cut;
  int unsigned assured_cut;
  int unsigned capped;
  int unsigned polls;
  int unsigned shares;
  int unsigned forced;
  int unsigned deferred;
  int unsigned slots;
  // for the wait bound: dynamic room, dynamic allocations, and the
  // allocations deferred at the cap in this map
  int room;
  int dynamic;
  bit capped_allocs[int];

  function void add(cw_grant_counts other);
    budget_cut += other.budget_cut;
    assured_cut += other.assured_cut;
    capped += other.capped;
    polls += other.polls;
    shares += other.shares;
    forced += other.forced;
    deferred += other.deferred;
    slots += other.slots;
  endfunction
endclass

// A state the allocator may be in, with the first report it has not taken
class cw_grant_candidate;
  cw_grant_state state;
  int first_report;
  int next_report;
  cw_grant_counts counts;

  function new(cw_grant_state from_state, int report);
    state = from_state;
    next_report = report;
  endfunction
endclass

// A queue report on its way from the line to the allocator
class cw_grant_report;
  longint unsigned cycle;
  int alloc;
  int value;
  longint frame;
  bit doubtful;
endclass

// A write that takes effect from a cycle on
class cw_grant_setting;
  longint unsigned cycle;
  bit [31:0] value;
endclass

class cw_grant_commit;
  longint unsigned cycle;
  cw_grant_table table_written;
endclass

// A dynamic burst as the model places it or as the map carries it
class cw_grant_burst;
  int onu;
  int unsigned start;
  bit msg;
  int allocs[$];
  int sizes[$];

  function string text();
    string result = $sformatf("start %0d msg %0d:", start, msg);
    foreach (allocs[i]) result = {result, $sformatf(" %0d/%0d", allocs[i], sizes[i])};
    return result;
  endfunction

  function bit same(cw_grant_burst other);
    if (other.start != start || other.msg != msg || other.allocs.size() != allocs.size())
      return 0;
    foreach (allocs[i]) if (other.allocs[i] != allocs[i] || other.sizes[i] != sizes[i]) return 0;
    return 1;
  endfunction
endclass

class cw_grant_model;
  int onu_count = 16;
  int alloc_count = 128;

  // a report's codeword has fully arrived at this cycle and reaches the
  // allocator within this many cycles after it
  int report_latency = 8000;

  // A report is taken less the non-fixed grants of the maps after its
  // burst's map, each one word short, of the five most recent maps only
  int kept_maps = 5;

  cw_rx_model rx;
  longint unsigned sync_cycles[$];

  // configuration as written over APB
  cw_grant_table shadow;
  cw_grant_table active;
  cw_grant_table map_tables[longint unsigned];
  cw_grant_commit commits[$];
  cw_grant_setting quantum_writes[$];
  cw_grant_setting ageing_writes[$];
  longint unsigned ranging_from;
  bit ranging_on;
  longint unsigned commit_pending_until;

  // reports in line order
  cw_grant_report reports[$];
  int next_record;

  // every state that gives the maps seen so far
  cw_grant_candidate candidates[$];
  int max_candidates = 256;

  // +GRANT_TRACE=first:last prints the passes of those maps
  longint trace_first = -1;
  longint trace_last = -1;
  bit tracing;

  // results
  int unsigned passed;
  int unsigned failed;
  int unsigned maps_compared;
  int unsigned bursts_compared;
  int unsigned grants_compared;
  cw_grant_counts totals = new;
  int unsigned doubtful_reports;
  int unsigned uncertain_maps;
  int unsigned most_candidates;
  int unsigned candidates_dropped;
  int unsigned quiet_maps;
  // maps in a row that each allocation has been deferred at the cap, and
  // the fewest dynamic structures of those maps
  int cap_wait[int];
  int cap_room[int];
  int unsigned longest_cap_wait;
  // A report counts by map F + Teqd + 3 at the latest, F being its burst's
  // map. Teqd is taken as the largest seen, since it may rise in a test.
  int largest_teqd;
  int longest_distance;
  string skip_reason;
  bit stopped;

  function new();
    string range;
    `CW_KEEP_RANDOM_BEGIN
    reset();
    if ($value$plusargs("GRANT_TRACE=%s", range)) void'($sscanf(range, "%d:%d", trace_first, trace_last));
    `CW_KEEP_RANDOM_END
  endfunction

  function void reset();
    cw_grant_state state = new;
    cw_grant_candidate first = new(state, 0);
    shadow = new;
    active = new;
    candidates.delete();
    candidates.push_back(first);
    commits.delete();
    quantum_writes.delete();
    ageing_writes.delete();
    reports.delete();
    sync_cycles.delete();
    map_tables.delete();
    commit_pending_until = 0;
    cap_wait.delete();
    cap_room.delete();
    next_record = 0;
    ranging_on = 0;
    stopped = 0;
  endfunction

  function void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 20) $error("grants: %s", text);
    end
  endfunction

  // APB writes that the block took, with the first cycle of their access
  // phase
  function void apb_write_body(bit [23:0] address, bit [31:0] value, longint unsigned cycle);
    bit [3:0] unit = address[23:20];
    bit [19:0] offset = address[19:0];
    if (unit == 4'd8 && offset == 20'h0 && value[0] && !ranging_on) begin
      ranging_on = 1;
      ranging_from = cycle;
    end
    if (unit != 4'd7) return;
    if (offset == 20'h000 && value[0]) begin
      cw_grant_commit commit = new;
      commit.cycle = cycle;
      commit.table_written = shadow.copy();
      commits.push_back(commit);
    end else if (offset == 20'h020 || offset == 20'h024) begin
      cw_grant_setting setting = new;
      setting.cycle = cycle;
      setting.value = value;
      if (offset == 20'h020) quantum_writes.push_back(setting);
      else ageing_writes.push_back(setting);
    end else if (offset >= 20'h10000 && offset < 20'h20000) begin
      int alloc = (offset - 20'h10000) / 16;
      case (offset[3:0])
        4'h0: begin
          shadow.alloc_enable[alloc] = value[31];
          shadow.alloc_class[alloc] = value[29:28];
          shadow.fixed_bursts[alloc] = value[26:24] + 1;
          shadow.alloc_onu[alloc] = value[7:0];
        end
        4'h4: shadow.fixed_size[alloc] = value[16:0];
        4'h8: begin
          shadow.assured[alloc] = value[15:0];
          shadow.maximum[alloc] = value[31:16];
        end
        4'hC: shadow.weight[alloc] = value[7:0];
        default: ;
      endcase
    end else if (offset >= 20'h30000 && offset < 20'h40000 && offset[1:0] == 0) begin
      int onu = (offset - 20'h30000) / 4;
      shadow.onu_enable[onu] = value[31];
      shadow.onu_rate[onu] = value[24];
      shadow.onu_period[onu] = value[23:16];
      shadow.onu_overhead[onu] = value[11:0];
    end
  endfunction

  // The sync of frame N starts map N + 1 with the table active after it
  function void sync_seen_body(longint unsigned cycle);
    sync_cycles.push_back(cycle);
    take_commits(cycle);
    map_tables[sync_cycles.size()] = active;
  endfunction

  // A map starts two cycles after the sync of the frame before its own
  function longint unsigned map_start(longint unsigned frame);
    if (frame == 0 || frame - 1 >= sync_cycles.size()) return 0;
    return sync_cycles[frame-1] + 2;
  endfunction

  // A register written in an access phase that begins at cycle A counts
  // from cycle A + 1
  function bit [31:0] setting_at(cw_grant_setting writes[$], longint unsigned cycle);
    bit [31:0] value = 0;
    foreach (writes[i]) if (writes[i].cycle + 1 < cycle) value = writes[i].value;
    return value;
  endfunction

  // A commit whose access phase begins two or more cycles before a sync
  // swaps the banks for the map that sync starts. A commit written while one
  // is pending changes nothing.
  function void take_commits(longint unsigned sync);
    while (commits.size() != 0 && commits[0].cycle + 2 <= sync) begin
      cw_grant_commit commit = commits.pop_front();
      cw_grant_table old = active;
      if (commit.cycle < commit_pending_until) continue;
      active = commit.table_written;
      shadow = old.copy();
      commit_pending_until = sync;
    end
  endfunction

  function int first_untaken();
    first_untaken = reports.size();
    foreach (candidates[c])
    if (candidates[c].next_report < first_untaken) first_untaken = candidates[c].next_report;
  endfunction

  // Every allocation header of a burst that has fully arrived, with the
  // cycle its codeword ends
  function void collect_reports();
    if (rx == null) return;
    while (next_record < rx.burst_record.size()) begin
      cw_line_burst burst = rx.burst_record[next_record];
      longint unsigned arrival = rx.burst_arrival[next_record];
      int bits_per_unit = burst.rate ? 8 * CW_US_BYTES_PER_UNIT_25G : 8 * CW_US_BYTES_PER_UNIT_10G;
      next_record++;
      if (burst.discovery || burst.ranging) continue;
      foreach (burst.report_allocs[a]) begin
        cw_grant_report report = new;
        int codeword = burst.alloc_start[a] / CW_INFO_BYTES;
        longint end_bit = 8 * longint'(burst.cw_first[codeword] + burst.cw_info[codeword]
            + CW_PARITY_BYTES) + burst.offset_bits;
        int at = reports.size();
        if (burst.missing || burst.late || burst.lost) continue;
        report.doubtful = burst.cw_errors[codeword] != 0;
        report.cycle = arrival + (end_bit * 576 / bits_per_unit + 999) / 1000;
        report.alloc = burst.report_allocs[a];
        report.value = burst.reports[a];
        report.frame = burst.frame;
        while (at > first_untaken() && reports[at-1].cycle > report.cycle) at--;
        reports.insert(at, report);
      end
    end
  endfunction

  // Burst units at each rate, as the burst length rule gives them
  static function int units(int words, bit rate);
    return cw_map_check::burst_units(words, rate);
  endfunction

  // Fixed regions of the active table, in line-time order
  function void fixed_regions(cw_grant_table table_used, ref int unsigned firsts[$],
                              ref int unsigned ends[$], output int structures, ref bit has_fixed[int]);
    int unsigned region = 0;
    int big_k[int];
    int largest[int];
    structures = 0;
    for (int a = 0; a < alloc_count; a++) begin
      int onu;
      if (!table_used.takes_part(a, onu_count) || table_used.get(table_used.alloc_class, a) != 0)
        continue;
      onu = table_used.alloc_onu[a];
      if (!largest.exists(onu)) begin
        largest[onu] = 1 + CW_MSG_BYTES / 8;
        big_k[onu] = 0;
      end
      largest[onu] += 1 + table_used.get(table_used.fixed_size, a);
      if (table_used.fixed_bursts[a] > big_k[onu]) big_k[onu] = table_used.fixed_bursts[a];
      structures += table_used.fixed_bursts[a];
      has_fixed[onu] = 1;
    end
    foreach (largest[onu]) begin
      int length = table_used.onu_overhead[onu] + units(largest[onu], table_used.onu_rate[onu]);
      for (int j = 0; j < big_k[onu]; j++) begin
        int unsigned first = region + cw_map_check::burst_offset(j, big_k[onu]);
        int at = firsts.size();
        while (at > 0 && firsts[at-1] > first) at--;
        firsts.insert(at, first);
        ends.insert(at, first + length);
      end
      region += length;
    end
  endfunction

  // Free intervals: the gaps between fixed regions with the quiet
  // sub-windows cut out
  function void free_intervals(int unsigned region_first[$], int unsigned region_end[$],
                               int unsigned quiet_first[$], int unsigned quiet_end[$],
                               ref int unsigned free_first[$], ref int unsigned free_end[$]);
    int unsigned edges_first[$];
    int unsigned edges_end[$];
    int unsigned cursor = 0;
    foreach (region_first[r]) begin
      edges_first.push_back(region_first[r]);
      edges_end.push_back(region_end[r]);
    end
    foreach (quiet_first[q]) begin
      int at = edges_first.size();
      while (at > 0 && edges_first[at-1] > quiet_first[q]) at--;
      edges_first.insert(at, quiet_first[q]);
      edges_end.insert(at, quiet_end[q]);
    end
    foreach (edges_first[e]) begin
      if (edges_first[e] > cursor) begin
        free_first.push_back(cursor);
        free_end.push_back(edges_first[e]);
      end
      if (edges_end[e] > cursor) cursor = edges_end[e];
    end
    if (cursor < CW_US_UNITS_PER_FRAME) begin
      free_first.push_back(cursor);
      free_end.push_back(CW_US_UNITS_PER_FRAME);
    end
  endfunction

  // Demand and grant passes of one map on a copy of the state. Returns the
  // bursts placed and leaves the new state in next.
  function void run_map(longint unsigned frame, cw_grant_table table_used, int reported[int],
                        longint reported_frame[int], bit [31:0] quantum, bit [31:0] ageing,
                        int unsigned quiet_first[$], int unsigned quiet_end[$],
                        cw_grant_state previous, cw_grant_counts counts,
                        output cw_grant_state next, ref cw_grant_burst bursts[$]);
    int unsigned region_first[$], region_end[$];
    int unsigned free_first[$], free_end[$];
    bit has_fixed[int];
    bit marked[int];
    int list[int][$];
    int assured_grant[int];
    int wanted[int];
    bit polled[int];
    int assured_words[int];
    bit charged[int];
    longint budget;
    longint free_units = 0;
    int structures;
    int cap = 2 * alloc_count;
    int age_limit = ageing[7:0];
    int poll_period = ageing[15:8];
    int unsigned cursor = 0;
    int published[int];
    int published_share[int];
    bit published_any[int];

    next = previous.copy();
    fixed_regions(table_used, region_first, region_end, structures, has_fixed);
    structures += quiet_first.size();
    free_intervals(region_first, region_end, quiet_first, quiet_end, free_first, free_end);
    foreach (free_first[i]) free_units += free_end[i] - free_first[i];

    // message pass, over every profile of the bank, enabled or not
    for (int o = 0; o < onu_count; o++) begin
      int period;
      int count;
      period = table_used.get(table_used.onu_period, o);
      count = next.msg_count.exists(o) ? next.msg_count[o] : 0;
      marked[o] = period != 0 && count == 0;
      if (period == 0) next.msg_count[o] = 0;
      else next.msg_count[o] = count == 0 ? period - 1 : count - 1;
    end

    // demand pass, over the dynamic list by ONU and ascending ID
    for (int a = 0; a < alloc_count; a++) begin
      int cls, onu, demand, age, poll, maximum, assured, credit;
      if (!table_used.takes_part(a, onu_count)) continue;
      cls = table_used.alloc_class[a];
      if (cls == 0) continue;
      onu = table_used.alloc_onu[a];
      list[onu].push_back(a);
      demand = next.demand.exists(a) ? next.demand[a] : 0;
      age = next.age.exists(a) ? next.age[a] : 0;
      poll = next.poll.exists(a) ? next.poll[a] : 0;
      credit = next.credit.exists(a) ? next.credit[a] : 0;
      // a report from before the map ahead of the kept ones is dropped
      if (reported.exists(a) && reported_frame[a] + kept_maps + 1 < frame) reported.delete(a);
      if (reported.exists(a)) begin
        demand = reported[a];
        age = 0;
        begin
          longint taken = 0;
          if (next.granted.exists(a))
            foreach (next.granted[a][f])
            if (f > reported_frame[a] && f + kept_maps >= frame && f < frame && next.granted[a][f] > 0)
              taken += next.granted[a][f] - 1;
          demand = taken > demand ? 0 : demand - int'(taken);
        end
      end else begin
        age = age + 1 > 255 ? 255 : age + 1;
        if (age_limit != 0 && age >= age_limit) demand = 0;
      end
      poll = poll + 1 > 255 ? 255 : poll + 1;
      maximum = table_used.get(table_used.maximum, a);
      assured = cls == 3 ? 0 : table_used.get(table_used.assured, a);
      assured_grant[a] = demand < assured ? demand : assured;
      if (cls == 1 || maximum <= assured_grant[a]) wanted[a] = 0;
      else begin
        int left = demand - assured_grant[a];
        wanted[a] = left < maximum - assured_grant[a] ? left : maximum - assured_grant[a];
      end
      if (wanted[a] > 0) begin
        longint gained = longint'(credit) + table_used.get(table_used.weight, a) * quantum[15:0];
        credit = gained > maximum ? maximum : int'(gained);
      end else credit = 0;
      polled[a] = demand == 0 && poll_period != 0 && poll >= poll_period;
      next.demand[a] = demand;
      next.age[a] = age;
      next.poll[a] = poll;
      next.credit[a] = credit;
      if (tracing)
        $display("grants: trace map %0d allocation %0d class %0d%s D %0d C %0d A %0d P %0d, G_a %0d S_w %0d%s",
                 frame, a, cls, reported.exists(a) ? $sformatf(" report %0d from map %0d,", reported[a], reported_frame[a]) : "",
                 demand, credit, age, poll, assured_grant[a], wanted[a], polled[a] ? " polled" : "");
    end

    // assured bursts are charged before shares are handed out
    budget = free_units;
    foreach (list[onu]) begin
      bit slot = marked.exists(onu) && marked[onu] && !has_fixed.exists(onu);
      int words = 1 + (slot ? CW_MSG_BYTES / 8 : 0);
      bit any = 0;
      foreach (list[onu][i]) begin
        int a = list[onu][i];
        if (assured_grant[a] > 0 || polled[a]) begin
          words += 1 + assured_grant[a];
          any = 1;
        end
      end
      if (slot && !any) begin
        words++;
        any = 1;
      end
      assured_words[onu] = words;
      if (any) budget -= table_used.onu_overhead[onu] + units(words, table_used.onu_rate[onu]);
    end
    if (budget < 0) budget = 0;

    // grant pass, one burst per ONU from ONU frame mod ONU_COUNT on, or from
    // the allocation that the last map deferred first at the cap
    next.resume_valid = 0;
    counts.room = cap - structures;
    foreach (list[onu]) if (table_used.enabled_onu(onu, onu_count)) counts.dynamic += list[onu].size();
    for (int step = 0; step < onu_count; step++) begin
      int onu = ((previous.resume_valid ? previous.resume_onu : frame) + step) % onu_count;
      bit rate;
      int overhead, charge, longest, limit, assured_room, share_room, words;
      longint saved_budget = budget;
      int saved_structures = structures;
      bit slot;
      cw_grant_burst burst;
      int grant_assured[$];
      int grant_share[$];
      if (!list.exists(onu)) continue;
      rate = table_used.onu_rate[onu];
      overhead = table_used.onu_overhead[onu];
      charge = rate ? 2 : 5;
      slot = marked.exists(onu) && marked[onu] && !has_fixed.exists(onu);

      // word limit from the longest free interval left at the cursor
      longest = 0;
      foreach (free_first[i])
      if (free_end[i] > cursor) begin
        int length = free_end[i] - (free_first[i] > cursor ? free_first[i] : cursor);
        if (length > longest) longest = length;
      end
      limit = rate ? longest - overhead - 69 : longest - overhead - 169;
      limit = limit < 0 ? 0 : (rate ? limit / 2 : limit / 5);
      assured_room = limit - 1 - (slot ? CW_MSG_BYTES / 8 : 0);
      share_room = limit - assured_words[onu];
      if (share_room < 0) share_room = 0;

      burst = new;
      burst.onu = onu;
      burst.msg = slot;
      words = 1 + (slot ? CW_MSG_BYTES / 8 : 0);
      foreach (list[onu][i]) begin
        int a = list[onu][i];
        int assured = assured_grant[a];
        bit poll = polled[a];
        bit headed = assured > 0 || poll;
        int share = 0;

        // a resumed ONU starts at the resume point
        if (previous.resume_valid && step == 0 && a < previous.resume_alloc) continue;

        // an assured grant cut to 0 is no grant and takes no room
        if (assured > 0) begin
          if (assured_room >= 2) begin
            if (assured > assured_room - 1) begin
              assured = assured_room - 1;
              counts.assured_cut++;
            end
            assured_room -= 1 + assured;
          end else begin
            assured = 0;
            headed = 0;
          end
        end else if (poll) begin
          if (assured_room >= 1) assured_room--;
          else begin
            poll = 0;
            headed = 0;
          end
        end
        if (wanted[a] > 0) begin
          longint room = headed ? share_room : share_room - 1;
          longint most = wanted[a];
          if (next.credit[a] < most) most = next.credit[a];
          if (budget / charge < most) begin
            most = budget / charge;
            counts.budget_cut++;
          end
          if (room < most) most = room;
          share = most < 0 ? 0 : int'(most);
        end
        if (assured + share == 0 && !poll) continue;
        if (structures >= cap) begin
          counts.capped++;
          counts.capped_allocs[a] = 1;
          if (!next.resume_valid) begin
            next.resume_valid = 1;
            next.resume_onu = onu;
            next.resume_alloc = a;
          end
          continue;
        end
        structures++;
        budget -= share * charge;
        share_room -= share + (headed ? 0 : 1);
        burst.allocs.push_back(a);
        burst.sizes.push_back(assured + share);
        grant_assured.push_back(assured);
        grant_share.push_back(share);
        words += 1 + assured + share;
        if (poll && assured + share == 0) counts.polls++;
        if (share > 0) counts.shares++;
      end
      if (burst.allocs.size() == 0 && slot && structures < cap) begin
        counts.forced++;
        structures++;
        burst.allocs.push_back(list[onu][0]);
        burst.sizes.push_back(0);
        grant_assured.push_back(0);
        grant_share.push_back(0);
        words++;
      end
      if (burst.allocs.size() == 0) continue;

      // first fit forward from the cursor, or deferred whole
      begin
        int region = overhead + units(words, rate);
        bit placed = 0;
        foreach (free_first[i]) begin
          int unsigned position = free_first[i] > cursor ? free_first[i] : cursor;
          if (free_end[i] <= cursor || position + region > free_end[i]) continue;
          burst.start = position + overhead;
          cursor = position + region;
          placed = 1;
          break;
        end
        if (!placed) begin
          budget = saved_budget;
          structures = saved_structures;
          counts.deferred++;
          continue;
        end
      end
      foreach (burst.allocs[i]) begin
        int a = burst.allocs[i];
        published[a] = grant_assured[i] + grant_share[i];
        published_share[a] = grant_share[i];
        published_any[a] = 1;
      end
      counts.slots += slot;
      bursts.push_back(burst);
    end

    // publication takes the grants off demand and credit
    foreach (published_any[a]) begin
      next.demand[a] -= published[a];
      next.credit[a] -= published_share[a];
      next.poll[a] = 0;
      next.granted[a][frame] = published[a];
    end
  endfunction

  // The dynamic bursts of a map as the line carries them
  function void seen_bursts(cw_map_entry map[$], cw_grant_table table_used,
                            ref cw_grant_burst bursts[$],
                            ref int unsigned quiet_first[$], ref int unsigned quiet_end[$],
                            output bit ranging);
    cw_grant_burst burst;
    ranging = 0;
    foreach (map[i]) begin
      cw_map_entry entry = map[i];
      if (entry.quiet) begin
        quiet_first.push_back(entry.start);
        quiet_end.push_back(entry.start + entry.size);
        burst = null;
        continue;
      end
      if (entry.ranging) begin
        ranging = 1;
        burst = null;
        continue;
      end
      if (entry.burst) begin
        burst = null;
        if (table_used.takes_part(entry.alloc, onu_count)
            && table_used.get(table_used.alloc_class, entry.alloc) == 0)
          continue;
        burst = new;
        burst.onu = table_used.get(table_used.alloc_onu, entry.alloc);
        burst.start = entry.start;
        burst.msg = entry.msg;
        bursts.push_back(burst);
      end
      if (burst == null) continue;
      burst.allocs.push_back(entry.alloc);
      burst.sizes.push_back(entry.size);
    end
  endfunction

  function bit same_bursts(cw_grant_burst expected[$], cw_grant_burst seen[$]);
    if (expected.size() != seen.size()) return 0;
    foreach (expected[b]) begin
      bit found = 0;
      foreach (seen[s]) if (seen[s].onu == expected[b].onu && seen[s].same(expected[b])) found = 1;
      if (!found) return 0;
    end
    return 1;
  endfunction

  // Every map the line carries. Reports whose codeword ended within the
  // latency band before the map start may or may not count in it; they
  // reach the allocator in line order, so each count of them is one cut. We
  // keep every state whose cut gives the map seen, since two cuts can give
  // the same map and part only in a later one, and fail the map when no
  // state gives it.
  function void take_map_body(longint unsigned frame, cw_map_entry map[$]);
    longint unsigned start = map_start(frame);
    cw_grant_burst seen[$];
    int unsigned quiet_first[$], quiet_end[$];
    bit ranging;
    bit reports_near = 0;
    cw_grant_candidate kept[$];
    cw_grant_candidate fallback;
    cw_grant_burst fallback_bursts[$];
    cw_grant_table table_used;
    if (stopped) return;
    if (frame == 0) return;
    if (start == 0) return;
    if (ranging_on && ranging_from < start) begin
      stopped = 1;
      skip_reason = "ranging is enabled, so ONU activity is not known";
      return;
    end
    table_used = map_tables.exists(frame) ? map_tables[frame] : active;
    collect_reports();
    seen_bursts(map, table_used, seen, quiet_first, quiet_end, ranging);
    if (ranging) begin
      stopped = 1;
      skip_reason = "a ranging burst takes its share";
      return;
    end
    tracing = frame >= trace_first && frame <= trace_last;

    foreach (candidates[c]) begin
      cw_grant_candidate from = candidates[c];
      int sure = from.next_report;
      int last;
      if (rx != null && rx.teqd > largest_teqd) largest_teqd = rx.teqd;
      while (sure < reports.size() && (reports[sure].cycle + report_latency < start
             || reports[sure].frame + largest_teqd + 3 <= longint'(frame)))
        sure++;
      last = sure;
      while (last < reports.size() && reports[last].cycle < start) last++;
      if (last > sure) reports_near = 1;
      if (c == 0)
        for (int r = from.next_report; r < last; r++)
          if (reports[r].doubtful && table_used.takes_part(reports[r].alloc, onu_count)
              && table_used.get(table_used.alloc_class, reports[r].alloc) != 0)
            doubtful_reports++;
      if (tracing)
        for (int r = from.next_report; r < last; r++)
        $display("grants: trace state %0d report %0d cycle %0d allocation %0d value %0d map %0d", c,
                 r - from.next_report, reports[r].cycle, reports[r].alloc, reports[r].value,
                 reports[r].frame);
      for (int cut = sure; cut <= last; cut++) begin
        int reported[int];
        longint reported_frame[int];
        cw_grant_state next;
        cw_grant_burst expected[$];
        cw_grant_counts counts = new;
        bit known = 0;
        // a report of a fixed or idle allocation changes nothing, so it
        // opens no cut of its own
        if (cut > sure && !(table_used.takes_part(reports[cut-1].alloc, onu_count)
            && table_used.get(table_used.alloc_class, reports[cut-1].alloc) != 0))
          continue;
        if (tracing)
          $display("grants: trace map %0d start %0d, state %0d, reports %0d to %0d, trying %0d",
                   frame, start, c, sure - from.next_report, last - from.next_report,
                   cut - from.next_report);
        for (int r = from.next_report; r < cut; r++) begin
          reported[reports[r].alloc] = reports[r].value;
          reported_frame[reports[r].alloc] = reports[r].frame;
        end
        run_map(frame, table_used, reported, reported_frame, setting_at(quantum_writes, start),
                setting_at(ageing_writes, start), quiet_first, quiet_end, from.state, counts,
                next, expected);
        if (!same_bursts(expected, seen)) begin
          if (c == 0 && cut == sure) begin
            fallback = new(next, cut);
            fallback.counts = counts;
            fallback_bursts = expected;
          end
          continue;
        end
        foreach (kept[k]) if (kept[k].next_report == cut && kept[k].state.same(next)) known = 1;
        if (!known) begin
          cw_grant_candidate candidate = new(next, cut);
          candidate.first_report = from.next_report;
          candidate.counts = counts;
          kept.push_back(candidate);
        end
      end
    end
    if (reports_near) uncertain_maps++;
    maps_compared++;
    if (quiet_first.size() != 0) quiet_maps++;
    bursts_compared += seen.size();
    foreach (seen[s]) grants_compared += seen[s].allocs.size();
    check(kept.size() != 0, $sformatf(
          "map %0d: %0d dynamic bursts, and none of the %0d states kept gives them", frame,
          seen.size(), candidates.size()));
    if (kept.size() != 0) check_cap_wait(frame, kept[0].counts);
    if (kept.size() != 0)
      for (int r = kept[0].first_report; r < kept[0].next_report; r++) begin
        int distance = int'(longint'(frame) - reports[r].frame);
        if (distance > longest_distance) longest_distance = distance;
        check(distance <= largest_teqd + 3, $sformatf(
              "map %0d: a report from map %0d counts %0d maps on, past Teqd %0d + 3", frame,
              reports[r].frame, distance, largest_teqd));
      end
    if (kept.size() == 0) begin
      describe(frame, fallback_bursts, seen);
      kept.push_back(fallback);
    end
    totals.add(kept[0].counts);
    if (kept.size() > most_candidates) most_candidates = kept.size();
    while (kept.size() > max_candidates) begin
      void'(kept.pop_back());
      candidates_dropped++;
    end
    candidates = kept;
    foreach (candidates[c]) candidates[c].state.forget(longint'(frame) - kept_maps);
  endfunction

  // Wait bound at the structure cap. An allocation deferred at the cap in
  // maps in a row must get its structure within ceil(N / R) of them, where N
  // is the number of dynamic allocations and R the fewest dynamic structures
  // left in those maps. A map with no room left counts neither way.
  function void check_cap_wait(longint unsigned frame, cw_grant_counts counts);
    int done[$];
    if (counts.room <= 0) return;
    foreach (cap_wait[a]) if (!counts.capped_allocs.exists(a)) done.push_back(a);
    foreach (done[i]) begin
      cap_wait.delete(done[i]);
      cap_room.delete(done[i]);
    end
    foreach (counts.capped_allocs[a]) begin
      int bound;
      if (!cap_wait.exists(a)) begin
        cap_wait[a] = 0;
        cap_room[a] = counts.room;
      end
      cap_wait[a]++;
      if (counts.room < cap_room[a]) cap_room[a] = counts.room;
      if (cap_wait[a] > longest_cap_wait) longest_cap_wait = cap_wait[a];
      bound = (counts.dynamic + cap_room[a] - 1) / cap_room[a];
      check(cap_wait[a] <= bound, $sformatf(
            "map %0d: allocation %0d deferred at the structure cap in %0d maps in a row, bound %0d (%0d allocations, room %0d)",
            frame, a, cap_wait[a], bound, counts.dynamic, cap_room[a]));
    end
  endfunction

  // The model creates objects, which would draw on the random state of the
  // agent's thread that calls it, so each entry point puts that state back
  // and the stimulus stays what it was without the model.
  function void apb_write(bit [23:0] address, bit [31:0] value, longint unsigned cycle);
    `CW_KEEP_RANDOM_BEGIN
    apb_write_body(address, value, cycle);
    `CW_KEEP_RANDOM_END
  endfunction

  function void sync_seen(longint unsigned cycle);
    `CW_KEEP_RANDOM_BEGIN
    sync_seen_body(cycle);
    `CW_KEEP_RANDOM_END
  endfunction

  function void take_map(longint unsigned frame, cw_map_entry map[$]);
    `CW_KEEP_RANDOM_BEGIN
    take_map_body(frame, map);
    `CW_KEEP_RANDOM_END
  endfunction

  function void describe(longint unsigned frame, cw_grant_burst expected[$],
                         cw_grant_burst seen[$]);
    if (failed > 20) return;
    foreach (expected[b]) begin
      string line = "none";
      foreach (seen[s]) if (seen[s].onu == expected[b].onu) line = seen[s].text();
      if (line != expected[b].text())
        $display("grants: map %0d ONU %0d expected %s, seen %s", frame, expected[b].onu,
                 expected[b].text(), line);
    end
    foreach (seen[s]) begin
      bit known = 0;
      foreach (expected[b]) if (expected[b].onu == seen[s].onu) known = 1;
      if (!known)
        $display("grants: map %0d ONU %0d expected none, seen %s", frame, seen[s].onu,
                 seen[s].text());
    end
  endfunction

  function void final_check();
    if (stopped)
      $display("grants: model stopped after %0d maps: %s", maps_compared, skip_reason);
    $display(
        "grants: %0d maps compared (%0d with quiet sub-windows), %0d dynamic bursts and %0d grants, %0d maps with reports near their start, %0d shares, %0d cut by the budget, %0d assured grants cut, %0d polls, %0d message slots (%0d with a forced grant), %0d deferred at the cap (at most %0d maps in a row), %0d bursts deferred, at most %0d states kept",
        maps_compared, quiet_maps, bursts_compared, grants_compared, uncertain_maps,
        totals.shares, totals.budget_cut, totals.assured_cut, totals.polls, totals.slots,
        totals.forced, totals.capped, longest_cap_wait, totals.deferred, most_candidates);
    $display("grants: reports counted at most %0d maps after their burst's map, Teqd up to %0d",
             longest_distance, largest_teqd);
    check(candidates_dropped == 0, $sformatf(
          "%0d states dropped past the %0d kept, so a later map may fail for want of the right one",
          candidates_dropped, max_candidates));
    check(doubtful_reports == 0, $sformatf(
          "%0d reports sat in codewords with bit errors, which the model cannot place",
          doubtful_reports));
  endfunction
endclass
