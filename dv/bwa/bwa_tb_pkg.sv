// Allocator testbench classes: tables, table generator and reference model
package bwa_tb_pkg;

  localparam int UNITS_PER_FRAME = 78125;
  localparam int WORDS_MAX = 131071;
  localparam int MSG_WORDS = 6;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed < 30) $error("%s", what);
    end
  endfunction

  typedef struct {
    bit en;
    bit [1:0] cls;
    int k;
    int onu;
    int size;
    bit [31:0] rates;
    bit [7:0] weight;
  } alloc_t;

  typedef struct {
    bit en;
    bit rate;
    int period;
    int overhead;
  } profile_t;

  typedef struct {
    int alloc;
    int size;
  } grant_t;

  typedef struct {
    int region;
    int length;
    int start;
    int onu;
    int burst;
    bit rate;
    bit first;
    int words;
    grant_t grants[$];
  } burst_t;

  typedef struct {
    int first;
    int last;
  } gap_t;

  // demand state of a non-fixed allocation
  typedef struct {
    int demand;
    int credit;
    int age;
    int poll;
  } demand_t;

  // a dynamic grant and what it leaves behind once published
  typedef struct {
    int alloc;
    int size;
    int demand;
    int credit;
    int age;
  } dyn_grant_t;

  // dynamic list entry: kind 0 data burst, 1 quiet sub-window, 2 ranging burst
  typedef struct {
    int kind;
    int start;
    int length;
    int overhead;
    int onu;
    bit rate;
    bit msg;
    int words;
    dyn_grant_t grants[$];
  } dyn_burst_t;

  // HEC of the 51 field bits, CRC-13 with g(x) = x^13 + x^4 + x^3 + x + 1
  function automatic bit [63:0] with_hec(bit [50:0] fields);
    bit [12:0] crc = 0;
    bit feedback;
    for (int i = 50; i >= 0; i--) begin
      feedback = crc[12] ^ fields[i];
      crc = {crc[11:0], 1'b0} ^ (feedback ? 13'h001b : 13'h0);
    end
    return {fields, crc};
  endfunction

  // units of a burst with this many information words, and its grant in bytes
  function automatic void burst_size(int words, bit rate, output int units, output int bytes);
    int info = 8 * words;
    int codewords = (info + 1823) / 1824;
    int coded = info + 336 * codewords;
    int per_unit = rate ? 5 : 2;
    units = (coded + per_unit - 1) / per_unit;
    bytes = units * per_unit;
  endfunction

  // one bank of the allocation table and the ONU profiles
  class bwa_table;
    alloc_t allocs[];
    profile_t onus[];

    function new(int alloc_count, int onu_count);
      allocs = new[alloc_count];
      onus = new[onu_count];
      foreach (allocs[i]) allocs[i] = '{default: 0, k: 1};
      foreach (onus[i]) onus[i] = '{default: 0};
    endfunction

    function bwa_table copy();
      bwa_table result = new(allocs.size(), onus.size());
      result.allocs = allocs;
      result.onus = onus;
      return result;
    endfunction
  endclass

  // Random fixed table: a few ONUs with 1 to 4 bursts, some entries that
  // must be ignored (disabled, other classes, disabled or missing ONUs).
  class table_gen;
    rand int unsigned onu_used;
    rand int unsigned max_bursts;
    rand int unsigned max_size;
    rand bit mixed_rates;
    rand int unsigned dynamic_flows;
    int alloc_count;
    int onu_count;
    bwa_table table_out;

    constraint shape {
      onu_used inside {[1 : 24]};
      max_bursts inside {[1 : 4]};
      max_size inside {[0 : 40]};
      dynamic_flows inside {[0 : 3]};
    }

    function new(int alloc_count, int onu_count);
      this.alloc_count = alloc_count;
      this.onu_count = onu_count;
    endfunction

    function void post_randomize();
      int onu_ids[$];
      int next_alloc[$];
      table_out = new(alloc_count, onu_count);
      for (int i = 0; i < alloc_count; i++) next_alloc.push_back(i);
      next_alloc.shuffle();
      for (int i = 0; i < onu_count; i++) onu_ids.push_back(i);
      onu_ids.shuffle();
      for (int n = 0; n < onu_used && n < onu_count; n++) begin
        int onu = onu_ids[n];
        int flows = $urandom_range(1, 5);
        table_out.onus[onu] = '{en: 1, rate: mixed_rates ? 1'($urandom_range(1)) : 1'b1,
                                period: $urandom_range(0, 3), overhead: $urandom_range(8, 60)};
        for (int f = 0; f < flows && next_alloc.size() > 0; f++) begin
          int id = next_alloc.pop_front();
          table_out.allocs[id] = '{en: 1, cls: 0, k: $urandom_range(1, max_bursts), onu: onu,
                                   size: $urandom_range(0, max_size), rates: $urandom(),
                                   weight: 8'($urandom())};
        end
      end
      // non-fixed flows on the same ONUs and on ONUs of their own
      for (int n = 0; n < onu_used + 4 && n < onu_count; n++) begin
        int onu = onu_ids[n];
        if (!table_out.onus[onu].en)
          table_out.onus[onu] = '{en: 1, rate: 1'($urandom_range(1)), period: $urandom_range(0, 2),
                                  overhead: $urandom_range(20, 60)};
        for (int f = 0; f < dynamic_flows && next_alloc.size() > 8; f++) begin
          int id = next_alloc.pop_front();
          bit [15:0] assured = 16'($urandom_range(0, 60));
          bit [15:0] maximum = 16'($urandom_range(0, 400));
          table_out.allocs[id] = '{en: 1, cls: 2'($urandom_range(1, 3)), k: 1, onu: onu,
                                   size: $urandom_range(0, 9), rates: {maximum, assured},
                                   weight: 8'($urandom_range(1, 8))};
        end
      end
      // entries the map must leave out
      for (int n = 0; n < 6 && next_alloc.size() > 0; n++) begin
        int id = next_alloc.pop_front();
        case (n % 4)
          0: table_out.allocs[id] = '{en: 0, cls: 0, k: 2, onu: onu_ids[0], size: 5, rates: 0, weight: 0};
          1: table_out.allocs[id] = '{en: 0, cls: 2'($urandom_range(1, 3)), k: 1, onu: onu_ids[0], size: 7,
                                      rates: $urandom(), weight: 8'($urandom())};
          2: table_out.allocs[id] = '{en: 1, cls: 0, k: 1, onu: 255, size: 3, rates: 0, weight: 0};
          default: begin
            int idle = onu_ids[onu_count-1];
            table_out.allocs[id] = '{en: 1, cls: 0, k: 1, onu: idle, size: 3, rates: 0, weight: 0};
            table_out.onus[idle].en = 0;
            table_out.onus[idle].overhead = 30;
          end
        endcase
      end
    endfunction
  endclass

  // Reference allocator, written from the allocator's specification
  class bwa_model;
    int alloc_count;
    int onu_count;
    bwa_table banks[2];
    int active;
    burst_t schedule[2][$];
    gap_t gaps[2][$];
    int dyn_list[2][][$];
    bit has_fixed[2][];
    int structures[2];
    bit commit_pending;
    bit commit_armed;
    bit refused;
    bit refused_placement;
    bit refused_count;
    bit last_fallback;
    int misses;
    int frame;
    int seq;
    int msg_count[];
    bit msg_pending[];

    // settings and requests
    int quantum;
    int age_limit;
    int poll_period;
    int quiet_start;
    bit quiet_rate;
    bit rng_quiet_rate;
    bit window_rate;
    bit quiet_sw_request;
    int quiet_sw_units;
    bit rng_quiet_req;
    int rng_quiet_units;
    bit rng_range_req;
    int rng_range_onu;
    bit rng_range_rate;
    int range_overhead;
    bit onu_active[];

    // demand, reports and the quiet window in progress
    demand_t state[];
    int reports[int];
    int report_seqs[int];

    // the five most recent maps: first descriptor and non-fixed grants
    int kept_first[5];
    bit kept_used[5];
    int kept_grants[5][int];
    int kept_slot;
    // the map that last left the kept slots, and the reports dropped as
    // older than it
    int retired_first;
    bit retired_used;
    int stale_reports;
    bit quiet_running;
    int quiet_left;
    int placed_count;
    int deferred_count;

    // expected output items and events
    bit [65:0] map_items[$];
    bit [80:0] desc_items[$];
    bit [55:0] rec_items[$];
    int rec_class[$];
    int quiet_acks[$];
    bit quiet_ack_pending;
    // the window in progress came from software, and the last software
    // window that ended got no sub-window (QUIET bit 29)
    bit quiet_software;
    bit quiet_missed;
    // the last map had a window (QUIET bit 30 until the next map starts)
    bit window_in_map;
    int range_misses;
    // first allocation deferred at the structure cap in the last normal map
    bit resume_valid;
    int resume_onu;
    int resume_alloc;
    bit range_none;
    int range_acks;
    int granted[int];
    longint class_words[4];

    function new(int alloc_count, int onu_count);
      this.alloc_count = alloc_count;
      this.onu_count = onu_count;
      msg_count = new[onu_count];
      msg_pending = new[onu_count];
      onu_active = new[onu_count];
      state = new[alloc_count];
      reset();
    endfunction

    function void reset();
      banks[0] = new(alloc_count, onu_count);
      banks[1] = new(alloc_count, onu_count);
      active = 0;
      for (int b = 0; b < 2; b++) begin
        schedule[b].delete();
        gaps[b].delete();
        gaps[b].push_back('{first: 0, last: UNITS_PER_FRAME});
        dyn_list[b] = new[onu_count];
        has_fixed[b] = new[onu_count];
      end
      structures = '{0, 0};
      commit_pending = 0;
      commit_armed = 0;
      refused = 0;
      refused_placement = 0;
      refused_count = 0;
      last_fallback = 0;
      misses = 0;
      frame = 0;
      seq = 0;
      foreach (msg_count[i]) msg_count[i] = 0;
      foreach (msg_pending[i]) msg_pending[i] = 0;
      foreach (onu_active[i]) onu_active[i] = 1;
      rng_quiet_req = 0;
      rng_range_req = 0;
      rng_range_rate = 0;
      range_overhead = 64;
      foreach (state[i]) state[i] = '{default: 0};
      quantum = 0;
      age_limit = 0;
      poll_period = 0;
      quiet_start = 0;
      quiet_rate = 0;
      rng_quiet_rate = 0;
      window_rate = 0;
      quiet_sw_request = 0;
      quiet_sw_units = 0;
      quiet_running = 0;
      quiet_left = 0;
      reports.delete();
      report_seqs.delete();
      foreach (kept_used[k]) begin
        kept_used[k] = 0;
        kept_first[k] = 0;
        kept_grants[k].delete();
      end
      kept_slot = 4;
      retired_first = 0;
      retired_used = 0;
      stale_reports = 0;
      map_items.delete();
      desc_items.delete();
      rec_items.delete();
      rec_class.delete();
      quiet_acks.delete();
      quiet_ack_pending = 0;
      quiet_software = 0;
      quiet_missed = 0;
      window_in_map = 0;
      range_misses = 0;
      resume_valid = 0;
      resume_onu = 0;
      resume_alloc = 0;
      range_none = 0;
      range_acks = 0;
      class_words = '{0, 0, 0, 0};
    endfunction

    function bwa_table shadow();
      return banks[1-active];
    endfunction

    // burst j of an ONU with K bursts starts floor(j x 78,125 / K) after its first
    static function int burst_offset(int burst, int bursts);
      return (burst * UNITS_PER_FRAME) / bursts;
    endfunction

    static function int min2(int a, int b);
      return (a < b) ? a : b;
    endfunction

    static function int max2(int a, int b);
      return (a > b) ? a : b;
    endfunction

    // schedule, gaps and dynamic list of a table, or a refusal
    function bit compile(bwa_table t, output burst_t result[$], output gap_t free[$],
                         output bit placement_error, output bit count_error,
                         output int structure_count);
      int cursor = 0;
      int base[];
      int region[];
      int bursts_of[];
      int last_end = 0;
      grant_t owned[][$];
      result.delete();
      free.delete();
      placement_error = 0;
      count_error = 0;
      structure_count = 0;
      base = new[onu_count];
      region = new[onu_count];
      bursts_of = new[onu_count];
      owned = new[onu_count];
      foreach (t.allocs[a]) begin
        alloc_t e = t.allocs[a];
        if (!e.en || e.cls != 0 || e.onu >= onu_count) continue;
        if (!t.onus[e.onu].en) continue;
        owned[e.onu].push_back('{alloc: a, size: e.size});
        structure_count += e.k;
      end
      if (structure_count > 2 * alloc_count) begin
        count_error = 1;
        return 0;
      end
      // reserved regions packed from unit 0 in ONU order, message slot included
      for (int o = 0; o < onu_count; o++) begin
        int words = 0;
        int units, bytes;
        if (owned[o].size() == 0) continue;
        bursts_of[o] = 1;
        for (int i = 0; i < owned[o].size(); i++) begin
          words += 1 + owned[o][i].size;
          if (words > WORDS_MAX) words = WORDS_MAX;
          if (t.allocs[owned[o][i].alloc].k > bursts_of[o]) bursts_of[o] = t.allocs[owned[o][i].alloc].k;
        end
        words += 1 + MSG_WORDS;
        if (words > WORDS_MAX) words = WORDS_MAX;
        burst_size(words, t.onus[o].rate, units, bytes);
        region[o] = units + t.onus[o].overhead;
        base[o] = cursor;
        if (cursor + region[o] > burst_offset(1, bursts_of[o])) begin
          placement_error = 1;
          return 0;
        end
        cursor += region[o];
      end
      // every burst of every ONU
      for (int o = 0; o < onu_count; o++) begin
        if (owned[o].size() == 0) continue;
        for (int j = 0; j < bursts_of[o]; j++) begin
          burst_t b;
          b.region = base[o] + burst_offset(j, bursts_of[o]);
          b.length = region[o];
          b.start = b.region + t.onus[o].overhead;
          b.onu = o;
          b.burst = j;
          b.rate = t.onus[o].rate;
          b.first = (j == 0);
          b.words = 1;
          for (int i = 0; i < owned[o].size(); i++) begin
            int k = t.allocs[owned[o][i].alloc].k;
            if (((j * k) % bursts_of[o]) < k) begin
              b.grants.push_back(owned[o][i]);
              b.words += 1 + owned[o][i].size;
            end
          end
          if (b.words > WORDS_MAX) b.words = WORDS_MAX;
          result.push_back(b);
        end
      end
      result.sort(x) with (x.region);
      for (int i = 1; i < result.size(); i++) begin
        if (result[i].region < result[i-1].region + result[i-1].length) begin
          placement_error = 1;
          return 0;
        end
      end
      foreach (result[i]) begin
        if (result[i].region > last_end) free.push_back('{first: last_end, last: result[i].region});
        last_end = result[i].region + result[i].length;
      end
      if (last_end < UNITS_PER_FRAME) free.push_back('{first: last_end, last: UNITS_PER_FRAME});
      // room in every map for a ranging structure, a sub-window per gap and
      // one dynamic structure
      if (structure_count + free.size() + 2 > 2 * alloc_count) begin
        count_error = 1;
        return 0;
      end
      return 1;
    endfunction

    function void write_commit();
      if (commit_pending) return;
      commit_pending = 1;
      refused = 0;
      refused_placement = 0;
      refused_count = 0;
      range_none = 0;
    endfunction

    // a frame sync reaches the allocator
    function void sync_seen();
      if (commit_pending) commit_armed = 1;
    endfunction

    // the check of an armed commit, at the start of a map
    function void run_check();
      burst_t result[$];
      gap_t free[$];
      bit placement_error, count_error;
      int structure_count;
      if (compile(shadow(), result, free, placement_error, count_error, structure_count)) begin
        bwa_table t = shadow();
        int b = 1 - active;
        schedule[b] = result;
        gaps[b] = free;
        structures[b] = structure_count;
        dyn_list[b] = new[onu_count];
        has_fixed[b] = new[onu_count];
        foreach (t.allocs[a]) begin
          alloc_t e = t.allocs[a];
          if (!e.en || e.onu >= onu_count) continue;
          if (!t.onus[e.onu].en) continue;
          if (e.cls == 0) has_fixed[b][e.onu] = 1;
          else dyn_list[b][e.onu].push_back(a);
        end
        active = b;
      end else begin
        refused = 1;
        refused_placement = placement_error;
        refused_count = count_error;
      end
      commit_pending = 0;
      commit_armed = 0;
    endfunction

    // a report taken while no map is being built counts in the next map
    function void report(int alloc, int words, int report_seq);
      if (alloc < alloc_count) begin
        reports[alloc] = words;
        report_seqs[alloc] = report_seq & 16'hffff;
      end
    endfunction

    // A report is stale when the five kept maps and the one before them all
    // started after its burst, so grants it did not see are no longer kept
    function bit stale(int report_seq);
      int ahead = (retired_first - report_seq) & 16'hffff;
      if (!retired_used || ahead < 1 || ahead > 32767) return 0;
      foreach (kept_first[k]) begin
        ahead = (kept_first[k] - report_seq) & 16'hffff;
        if (!kept_used[k] || ahead < 1 || ahead > 32767) return 0;
      end
      return 1;
    endfunction

    // grants of the kept maps whose first descriptor comes after the report's,
    // each one word short
    function int crossing(int alloc, int report_seq);
      int total = 0;
      foreach (kept_first[k]) begin
        int ahead = (kept_first[k] - report_seq) & 16'hffff;
        if (kept_used[k] && ahead >= 1 && ahead <= 32767 && kept_grants[k].exists(alloc))
          total += max2(kept_grants[k][alloc] - 1, 0);
      end
      return total;
    endfunction

    // free intervals of a map: each gap with the window's part cut out
    function void map_gaps(bit window, int window_first, int window_last, output int quiet_first[],
                           output int quiet_last[], output int longest_after[], output int free);
      gap_t g[$] = gaps[active];
      int longest = 0;
      quiet_first = new[g.size()];
      quiet_last = new[g.size()];
      longest_after = new[g.size()];
      free = 0;
      for (int i = g.size() - 1; i >= 0; i--) begin
        if (window && window_first < g[i].last && window_last > g[i].first) begin
          quiet_first[i] = max2(g[i].first, window_first);
          quiet_last[i] = min2(g[i].last, window_last);
        end else begin
          quiet_first[i] = g[i].last;
          quiet_last[i] = g[i].last;
        end
        longest_after[i] = longest;
        longest = max2(longest, max2(quiet_first[i] - g[i].first, g[i].last - quiet_last[i]));
        free += (quiet_first[i] - g[i].first) + (g[i].last - quiet_last[i]);
      end
    endfunction

    // first fit forward from the cursor
    int cursor;
    int gap_index;
    int quiet_left_to_send;
    bit second_half;
    bit quiet_done;

    function void emit_quiet(int quiet_first[], int quiet_last[], ref dyn_burst_t list[$]);
      if (quiet_first[gap_index] != quiet_last[gap_index] && !quiet_done && quiet_left_to_send > 0) begin
        dyn_burst_t q;
        quiet_left_to_send--;
        q.kind = 1;
        q.start = quiet_first[gap_index];
        q.length = quiet_last[gap_index] - quiet_first[gap_index];
        q.rate = window_rate;
        q.onu = 255;
        list.push_back(q);
      end
      quiet_done = 1;
    endfunction

    // longest free interval from the cursor on
    function int longest_left(int quiet_first[], int quiet_last[], int longest_after[]);
      gap_t g[$] = gaps[active];
      int room_before, room_after;
      if (gap_index >= g.size()) return 0;
      room_before = (cursor > g[gap_index].first) ?
          max2(quiet_first[gap_index] - cursor, 0) : quiet_first[gap_index] - g[gap_index].first;
      room_after = (cursor > quiet_last[gap_index]) ?
          max2(g[gap_index].last - cursor, 0) : g[gap_index].last - quiet_last[gap_index];
      return max2(second_half ? room_after : max2(room_before, room_after), longest_after[gap_index]);
    endfunction

    function bit place(int region, int quiet_first[], int quiet_last[], int longest_after[],
                       ref dyn_burst_t list[$], output int position);
      gap_t g[$] = gaps[active];
      forever begin
        int room_before, room_after, longest;
        int pos_before, pos_after;
        if (gap_index >= g.size()) return 0;
        pos_before = max2(cursor, g[gap_index].first);
        pos_after = max2(cursor, quiet_last[gap_index]);
        room_before = (cursor > g[gap_index].first) ?
            max2(quiet_first[gap_index] - cursor, 0) : quiet_first[gap_index] - g[gap_index].first;
        room_after = (cursor > quiet_last[gap_index]) ?
            max2(g[gap_index].last - cursor, 0) : g[gap_index].last - quiet_last[gap_index];
        longest = max2(second_half ? room_after : max2(room_before, room_after),
                       longest_after[gap_index]);
        if (region > longest) return 0;
        if (!second_half && room_before >= region) begin
          position = pos_before;
          cursor = pos_before + region;
          return 1;
        end
        if (room_after >= region) begin
          second_half = 1;
          emit_quiet(quiet_first, quiet_last, list);
          position = pos_after;
          cursor = pos_after + region;
          return 1;
        end
        emit_quiet(quiet_first, quiet_last, list);
        gap_index++;
        second_half = 0;
        quiet_done = 0;
      end
    endfunction

    function int region_of(int words, bit rate, int overhead);
      int units, bytes;
      burst_size(words, rate, units, bytes);
      return overhead + units;
    endfunction

    // demand pass, grant pass and placement of one map
    function void grant(bit flags[], bit window, int window_first, int window_last,
                        output dyn_burst_t list[$], input bit demand_only = 0);
      bwa_table t = banks[active];
      int quiet_first[], quiet_last[], longest_after[];
      int free, charge, budget, room, used;
      int first_onu, capped_onu, capped_alloc;
      bit resuming, capped;
      int poll_new[];
      bit polled[];
      int assured_words[];
      int quiet_keep;
      bit range_reserved;
      list.delete();
      polled = new[alloc_count];
      assured_words = new[onu_count];

      // demand pass
      charge = 0;
      for (int o = 0; o < onu_count; o++) begin
        int words = 0;
        bit any = 0;
        bit slot = flags[o] && !has_fixed[active][o];
        if (dyn_list[active][o].size() == 0) continue;
        for (int i = 0; i < dyn_list[active][o].size(); i++) begin
          int a = dyn_list[active][o][i];
          alloc_t e = t.allocs[a];
          int assured, want, max_rate = int'(e.rates[31:16]);
          demand_t d = state[a];
          if (reports.exists(a) && stale(report_seqs[a])) begin
            reports.delete(a);
            stale_reports++;
          end
          if (reports.exists(a)) begin
            d.demand = max2(reports[a] - crossing(a, report_seqs[a]), 0);
            d.age = 0;
          end else begin
            d.age = min2(d.age + 1, 255);
            if (age_limit != 0 && d.age >= age_limit) d.demand = 0;
          end
          d.poll = min2(d.poll + 1, 255);
          assured = (e.cls == 3) ? 0 : min2(d.demand, int'(e.rates[15:0]));
          want = (e.cls == 1 || max_rate <= assured) ? 0 : min2(d.demand - assured, max_rate - assured);
          d.credit = (want > 0 && onu_active[o]) ? min2(d.credit + int'(e.weight) * quantum, max_rate) : 0;
          polled[a] = (d.demand == 0) && (poll_period != 0) && (d.poll >= poll_period);
          state[a] = d;
          if (assured > 0 || polled[a]) begin
            any = 1;
            words = min2(words + assured + 1, WORDS_MAX);
          end
        end
        assured_words[o] = min2(words + (slot ? (any ? 7 : 8) : 1), WORDS_MAX);
        if (onu_active[o] && (any || slot))
          charge += region_of(assured_words[o], t.onus[o].rate, t.onus[o].overhead);
      end
      reports.delete();
      report_seqs.delete();
      if (demand_only) return;

      map_gaps(window, window_first, window_last, quiet_first, quiet_last, longest_after, free);
      budget = (free > charge) ? free - charge : 0;
      cursor = 0;
      gap_index = 0;
      second_half = 0;
      quiet_done = 0;

      // room for the ranging structure, then the quiet sub-windows
      room = 2 * alloc_count - structures[active];
      range_reserved = rng_range_req && room > 0;
      if (range_reserved) room--;
      quiet_keep = 0;
      foreach (quiet_first[g]) if (quiet_first[g] != quiet_last[g]) quiet_keep++;
      quiet_keep = min2(quiet_keep, room);
      quiet_left_to_send = quiet_keep;
      room -= quiet_keep;

      // ranging burst first; an unused ranging room returns to the grants
      if (rng_range_req) begin
        bit range_placed = 0;
        if (range_reserved) begin
          int region = range_overhead + (rng_range_rate ? 69 : 172);
          int position;
          budget = (budget > region) ? budget - region : 0;
          if (place(region, quiet_first, quiet_last, longest_after, list, position)) begin
            dyn_burst_t r;
            r.kind = 2;
            r.start = position + range_overhead;
            r.overhead = range_overhead;
            r.onu = rng_range_onu;
            r.rate = rng_range_rate;
            r.words = 1;
            list.push_back(r);
            range_placed = 1;
          end else room++;
        end
        if (range_placed) begin
          range_acks++;
          range_misses = 0;
        end else if (range_misses == 7) begin
          range_acks++;
          range_none = 1;
          range_misses = 0;
        end else range_misses++;
      end else range_misses = 0;

      // grant pass from the rotating start, or from where the last map met
      // the cap
      used = 0;
      placed_count = 0;
      deferred_count = 0;
      first_onu = resume_valid ? resume_onu : frame % onu_count;
      resuming = resume_valid;
      capped = 0;
      for (int k = 0; k < onu_count; k++) begin
        int o = (first_onu + k) % onu_count;
        profile_t p = t.onus[o];
        bit slot = flags[o] && !has_fixed[active][o];
        int budget_saved = budget;
        int used_saved = used;
        int words = 0;
        int position;
        int limit_units, words_limit, share_room, assured_room;
        bit due = slot;
        dyn_burst_t b;
        if (!onu_active[o] || dyn_list[active][o].size() == 0) continue;
        limit_units = max2(longest_left(quiet_first, quiet_last, longest_after) - p.overhead -
                           (p.rate ? 69 : 169), 0);
        words_limit = p.rate ? limit_units / 2 : limit_units / 5;
        share_room = max2(words_limit - assured_words[o], 0);
        assured_room = max2(words_limit - (slot ? 7 : 1), 0);
        for (int i = 0; i < dyn_list[active][o].size(); i++) begin
          int a = dyn_list[active][o][i];
          alloc_t e = t.allocs[a];
          demand_t d = state[a];
          int max_rate = int'(e.rates[31:16]);
          bit skipped = resuming && k == 0 && a < resume_alloc;
          int assured = (e.cls == 3) ? 0 : min2(d.demand, int'(e.rates[15:0]));
          int want = (e.cls == 1 || max_rate <= assured) ? 0 : min2(d.demand - assured, max_rate - assured);
          int budget_words = min2(p.rate ? budget / 2 : budget / 5, 65535);
          int assured_given = (assured_room == 0) ? 0 : min2(assured, min2(assured_room - 1, 65535));
          bit polled_given = polled[a] && assured_room > 0;
          bit taken = (assured_given > 0) || polled_given;
          int room_words = taken ? min2(share_room, 65535) :
              ((share_room == 0) ? 0 : ((share_room > 65535) ? 65535 : share_room - 1));
          int share = min2(min2(want, d.credit), min2(budget_words, room_words));
          int size = assured_given + share;
          if (skipped) continue;
          if (assured > 0 || polled[a]) due = 1;
          if ((size > 0 || polled_given) && used >= room && !capped) begin
            capped = 1;
            capped_onu = o;
            capped_alloc = a;
          end
          if ((size > 0 || polled_given) && used < room) begin
            b.grants.push_back('{alloc: a, size: size, demand: d.demand - size,
                                 credit: d.credit - share, age: d.age});
            used++;
            words = min2(words + size + 1, WORDS_MAX);
            budget -= share * (p.rate ? 2 : 5);
            share_room -= share + ((!taken && share > 0) ? 1 : 0);
            if (taken) assured_room -= 1 + assured_given;
          end
        end
        if (b.grants.size() == 0 && slot && used < room) begin
          int a = dyn_list[active][o][0];
          b.grants.push_back('{alloc: a, size: 0, demand: state[a].demand, credit: state[a].credit,
                               age: state[a].age});
          used++;
          words += 1;
        end
        // a burst that was due and got no structure found no room
        if (b.grants.size() == 0) begin
          if (due) deferred_count++;
          continue;
        end
        b.kind = 0;
        b.words = min2(words + (slot ? 7 : 1), WORDS_MAX);
        b.overhead = p.overhead;
        b.onu = o;
        b.rate = p.rate;
        b.msg = slot;
        if (place(region_of(b.words, p.rate, p.overhead), quiet_first, quiet_last, longest_after, list,
                  position)) begin
          b.start = position + p.overhead;
          list.push_back(b);
          placed_count++;
        end else begin
          budget = budget_saved;
          used = used_saved;
          deferred_count++;
        end
      end
      resume_valid = capped;
      resume_onu = capped_onu;
      resume_alloc = capped_alloc;

      // quiet sub-windows after the last burst
      if (window) begin
        gap_t g[$] = gaps[active];
        while (gap_index < g.size()) begin
          emit_quiet(quiet_first, quiet_last, list);
          gap_index++;
          quiet_done = 0;
        end
      end
    endfunction

    // Expected outputs of one map. A fallback map has the fixed schedule
    // alone and leaves the slot counts as they were.
    function void publish(bit fallback, bit flags[], dyn_burst_t dyn[$]);
      bwa_table t = banks[active];
      dyn_burst_t merged[$];
      int map_total = 0;
      int map_index = 0;
      kept_slot = (kept_slot + 1) % 5;
      retired_first = kept_first[kept_slot];
      retired_used = kept_used[kept_slot];
      kept_used[kept_slot] = 1;
      kept_first[kept_slot] = seq & 16'hffff;
      kept_grants[kept_slot].delete();
      for (int i = 0; i < schedule[active].size(); i++) begin
        burst_t b = schedule[active][i];
        dyn_burst_t m;
        if (!onu_active[b.onu]) continue;
        m.kind = 3;
        m.start = b.start;
        m.onu = b.onu;
        m.rate = b.rate;
        m.msg = !fallback && b.first && flags[b.onu];
        m.words = b.words + (m.msg ? MSG_WORDS : 0);
        foreach (b.grants[g])
          m.grants.push_back('{alloc: b.grants[g].alloc, size: b.grants[g].size, demand: -1,
                               credit: 0, age: 0});
        merged.push_back(m);
      end
      if (!fallback) foreach (dyn[i]) merged.push_back(dyn[i]);
      merged.sort(x) with (x.start);
      foreach (merged[i]) map_total += (merged[i].kind == 0 || merged[i].kind == 3) ?
          merged[i].grants.size() : 1;
      if (map_total == 0) map_items.push_back({1'b1, 1'b1, 64'd0});
      foreach (merged[i]) begin
        dyn_burst_t b = merged[i];
        int units, bytes;
        burst_size(b.words, b.rate, units, bytes);
        if (b.kind == 1) begin
          map_index++;
          map_items.push_back({1'b0, map_index == map_total, with_hec(
              {12'hfff, 1'b1, 1'b0, 1'b1, 1'b0, 17'(b.start), 17'(b.length), b.rate})});
          desc_items.push_back({16'(seq), 16'(frame), 17'(b.start), 20'(b.length), 8'hff, b.rate, 1'b0,
                                2'd1});
          seq++;
          continue;
        end
        if (b.kind == 2) begin
          map_index++;
          map_items.push_back({1'b0, map_index == map_total, with_hec(
              {12'(b.onu), 1'b1, 1'b0, 1'b0, 1'b1, 17'(b.start), 17'd0, 1'b0})});
          desc_items.push_back({16'(seq), 16'(frame), 17'(b.start), 20'(bytes), 8'(b.onu), b.rate, 1'b0,
                                2'd2});
          rec_items.push_back({16'(seq), 17'd1, 12'd0, 8'(b.onu), 1'b0, 1'b1, 1'b0});
          rec_class.push_back(-1);
          seq++;
          continue;
        end
        desc_items.push_back({16'(seq), 16'(frame), 17'(b.start), 20'(bytes), 8'(b.onu), b.rate, b.msg,
                              2'd0});
        rec_items.push_back({16'(seq), 17'(b.words), 12'd0, 8'(b.onu), b.msg, 1'b0, 1'b0});
        rec_class.push_back(-1);
        if (b.msg) msg_pending[b.onu] = 0;
        foreach (b.grants[g]) begin
          bit first = (g == 0);
          bit [50:0] fields = {12'(b.grants[g].alloc), first, first && b.msg, 2'b00,
                               first ? 17'(b.start) : 17'd0, 17'(b.grants[g].size), 1'b0};
          map_index++;
          map_items.push_back({1'b0, map_index == map_total, with_hec(fields)});
          rec_items.push_back({16'(seq), 17'(b.grants[g].size), 12'(b.grants[g].alloc), 8'(b.onu), 1'b0,
                               g == b.grants.size() - 1, 1'b1});
          if (b.kind == 0) begin
            state[b.grants[g].alloc] = '{demand: b.grants[g].demand, credit: b.grants[g].credit,
                                         age: b.grants[g].age, poll: 0};
            kept_grants[kept_slot][b.grants[g].alloc] = b.grants[g].size;
          end
          class_words[t.allocs[b.grants[g].alloc].cls] += b.grants[g].size;
          rec_class.push_back(t.allocs[b.grants[g].alloc].cls);
          if (granted.exists(b.grants[g].alloc)) granted[b.grants[g].alloc] += b.grants[g].size;
          else granted[b.grants[g].alloc] = b.grants[g].size;
        end
        seq++;
      end
      last_fallback = fallback;
      if (fallback) misses++;
    endfunction

    // map of the next frame
    function void build(bit fallback, bit demand_ran = 0);
      bwa_table t;
      bit flags[];
      int next[];
      bit window = 0;
      int window_first = 0, window_last = 0;
      dyn_burst_t dyn[$];
      if (commit_armed && !fallback) run_check();
      t = banks[active];

      // quiet window of this map
      if (quiet_running) begin
        window = 1;
        window_first = 0;
        window_last = min2(quiet_left, UNITS_PER_FRAME);
        quiet_running = quiet_left > UNITS_PER_FRAME;
        quiet_left = max2(quiet_left - UNITS_PER_FRAME, 0);
      end else if (rng_quiet_req || quiet_sw_request) begin
        int units = min2(rng_quiet_req ? rng_quiet_units : quiet_sw_units, 156250);
        window = (units != 0);
        window_first = quiet_start;
        window_last = min2(quiet_start + units, UNITS_PER_FRAME);
        quiet_left = units - (window_last - window_first);
        quiet_running = quiet_left > 0;
        quiet_ack_pending = 1;
        quiet_software = !rng_quiet_req;
        window_rate = rng_quiet_req ? rng_quiet_rate : quiet_rate;
        if (!rng_quiet_req) quiet_sw_request = 0;
      end

      // message pass
      flags = new[onu_count];
      next = new[onu_count];
      foreach (flags[o]) begin
        int period = t.onus[o].period;
        flags[o] = ((period != 0) && (msg_count[o] == 0)) || msg_pending[o];
        next[o] = (period == 0) ? 0 : ((msg_count[o] == 0) ? period - 1 : msg_count[o] - 1);
      end

      if (!fallback || demand_ran) grant(flags, window, window_first, window_last, dyn, fallback);
      else begin
        reports.delete();
        report_seqs.delete();
      end

      // the window is acknowledged with its first sub-window
      if (!fallback && quiet_ack_pending) begin
        foreach (dyn[i]) begin
          if (dyn[i].kind == 1) begin
            quiet_acks.push_back((frame << 17) | dyn[i].start);
            quiet_ack_pending = 0;
            if (quiet_software) quiet_missed = 0;
            break;
          end
        end
      end
      window_in_map = window;
      if (window && !quiet_running && quiet_ack_pending) begin
        quiet_ack_pending = 0;
        if (quiet_software) quiet_missed = 1;
      end
      publish(fallback, flags, dyn);
      if (!fallback) msg_count = next;
      frame++;
    endfunction
  endclass

endpackage
