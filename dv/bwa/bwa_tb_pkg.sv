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
    int alloc_count;
    int onu_count;
    bwa_table table_out;

    constraint shape {
      onu_used inside {[1 : 24]};
      max_bursts inside {[1 : 4]};
      max_size inside {[0 : 40]};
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
      // entries the map must leave out
      for (int n = 0; n < 6 && next_alloc.size() > 0; n++) begin
        int id = next_alloc.pop_front();
        case (n % 4)
          0: table_out.allocs[id] = '{en: 0, cls: 0, k: 2, onu: onu_ids[0], size: 5, rates: 0, weight: 0};
          1: table_out.allocs[id] = '{en: 1, cls: 2'($urandom_range(1, 3)), k: 1, onu: onu_ids[0], size: 7,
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

    // expected output items
    bit [65:0] map_items[$];
    bit [80:0] desc_items[$];
    bit [55:0] rec_items[$];

    function new(int alloc_count, int onu_count);
      this.alloc_count = alloc_count;
      this.onu_count = onu_count;
      banks[0] = new(alloc_count, onu_count);
      banks[1] = new(alloc_count, onu_count);
      msg_count = new[onu_count];
      reset();
    endfunction

    function void reset();
      banks[0] = new(alloc_count, onu_count);
      banks[1] = new(alloc_count, onu_count);
      active = 0;
      schedule[0].delete();
      schedule[1].delete();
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
      map_items.delete();
      desc_items.delete();
      rec_items.delete();
    endfunction

    function bwa_table shadow();
      return banks[1-active];
    endfunction

    static function int spacing(int bursts);
      return UNITS_PER_FRAME / bursts;
    endfunction

    // schedule of a table, or a refusal
    function bit compile(bwa_table t, output burst_t result[$], output bit placement_error,
                         output bit count_error, output int structure_count);
      int cursor = 0;
      int base[];
      int region[];
      int bursts_of[];
      grant_t owned[][$];
      result.delete();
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
      // reserved regions packed from unit 0 in ONU order
      for (int o = 0; o < onu_count; o++) begin
        int words = 0;
        int units, bytes;
        if (owned[o].size() == 0) continue;
        bursts_of[o] = 1;
        foreach (owned[o][i]) begin
          words += 1 + owned[o][i].size;
          if (words > WORDS_MAX) words = WORDS_MAX;
          if (t.allocs[owned[o][i].alloc].k > bursts_of[o]) bursts_of[o] = t.allocs[owned[o][i].alloc].k;
        end
        words += 1 + (t.onus[o].period != 0 ? MSG_WORDS : 0);
        if (words > WORDS_MAX) words = WORDS_MAX;
        burst_size(words, t.onus[o].rate, units, bytes);
        region[o] = units + t.onus[o].overhead;
        base[o] = cursor;
        if (cursor + region[o] > spacing(bursts_of[o])) begin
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
          b.region = base[o] + j * spacing(bursts_of[o]);
          b.length = region[o];
          b.start = b.region + t.onus[o].overhead;
          b.onu = o;
          b.burst = j;
          b.rate = t.onus[o].rate;
          b.first = (j == 0);
          b.words = 1;
          foreach (owned[o][i]) begin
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
      return 1;
    endfunction

    function void write_commit();
      if (commit_pending) return;
      commit_pending = 1;
      refused = 0;
      refused_placement = 0;
      refused_count = 0;
    endfunction

    // a frame sync reaches the allocator
    function void sync_seen();
      if (commit_pending) commit_armed = 1;
    endfunction

    // the check of an armed commit, at the start of a map
    function void run_check();
      burst_t result[$];
      bit placement_error, count_error;
      int structure_count;
      if (compile(shadow(), result, placement_error, count_error, structure_count)) begin
        schedule[1-active] = result;
        structures[1-active] = structure_count;
        active = 1 - active;
      end else begin
        refused = 1;
        refused_placement = placement_error;
        refused_count = count_error;
      end
      commit_pending = 0;
      commit_armed = 0;
    endfunction

    // Expected outputs of one map. A fallback map has no message slots and
    // leaves the slot counts as they were.
    function void publish(bit fallback);
      bit flags[];
      int next[];
      bwa_table t = banks[active];
      flags = new[onu_count];
      next = new[onu_count];
      foreach (flags[o]) begin
        int period = t.onus[o].period;
        flags[o] = (period != 0) && (msg_count[o] == 0);
        next[o] = (period == 0) ? 0 : ((msg_count[o] == 0) ? period - 1 : msg_count[o] - 1);
      end
      if (schedule[active].size() == 0) begin
        map_items.push_back({1'b1, 1'b1, 64'd0});
      end
      foreach (schedule[active][i]) begin
        burst_t b = schedule[active][i];
        bit msg = !fallback && b.first && flags[b.onu];
        int words = b.words + (msg ? MSG_WORDS : 0);
        int units, bytes;
        burst_size(words, b.rate, units, bytes);
        desc_items.push_back({16'(seq), 16'(frame), 17'(b.start), 20'(bytes), 8'(b.onu), b.rate, msg, 2'd0});
        rec_items.push_back({16'(seq), 17'(words), 12'd0, 8'(b.onu), msg, 1'b0, 1'b0});
        foreach (b.grants[g]) begin
          bit first = (g == 0);
          bit last_entry = (i == schedule[active].size() - 1) && (g == b.grants.size() - 1);
          bit [50:0] fields = {12'(b.grants[g].alloc), first, first && msg, 2'b00, first ? 17'(b.start) : 17'd0,
                               17'(b.grants[g].size), 1'b0};
          map_items.push_back({1'b0, last_entry, with_hec(fields)});
          rec_items.push_back({16'(seq), 17'(b.grants[g].size), 12'(b.grants[g].alloc), 8'(b.onu), 1'b0,
                               g == b.grants.size() - 1, 1'b1});
        end
        seq++;
      end
      if (!fallback) msg_count = next;
      last_fallback = fallback;
      if (fallback) misses++;
    endfunction

    // map of the next frame: check if armed, then publish
    function void build(bit fallback);
      if (commit_armed && !fallback) run_check();
      publish(fallback);
      frame++;
    endfunction
  endclass

endpackage
