// Aligner testbench classes: burst plans, line model, reference model
package usa_env_pkg;

  localparam int UNITS_PER_FRAME = 78125;
  localparam int FRAME_CYCLES = 45000;
  localparam int CW_BYTES = 2160;
  localparam int INFO_BYTES = 1824;
  localparam int PARITY_BYTES = 336;
  localparam int DR_BYTES = 368;
  localparam int DR_INFO = 32;
  localparam int WORD_SAMPLES = 160;
  localparam bit [63:0] DELIM_DATA = 64'h39b8_f4a7_0554_fad0;
  localparam bit [63:0] DELIM_DISCOVERY = 64'h6bb4_d3fd_23b0_2845;
  localparam int KIND_DATA = 0;
  localparam int KIND_QUIET = 1;
  localparam int KIND_RANGING = 2;
  localparam int FOLLOW_NONE = 0;
  localparam int FOLLOW_WORD = 1;
  localparam int FOLLOW_TIMEOUT = 2;
  localparam int STATUS_NORMAL = 0;
  localparam int STATUS_LATE = 1;
  localparam int STATUS_MISSING = 2;
  localparam int STATUS_DISCOVERY = 3;

  // register values the model works with
  class usa_settings;
    int margin = 32;
    int allowance = 16;
    int late_threshold = 64;
    int mismatch = 8;
    int window_timeout = 64;
    int teqd = 0;
    int ber_per_10k = 100;
    // upstream frame number at the time base's first sync
    int frame_base = 0;
  endclass

  function automatic int bits_per_unit(bit rate);
    return rate ? 40 : 16;
  endfunction

  function automatic int delim_units(bit rate);
    return rate ? 2 : 4;
  endfunction

  function automatic int ceil_div(longint a, longint b);
    return int'((a + b - 1) / b);
  endfunction

  function automatic bit [15:0] saturate16(int value);
    if (value > 32767) return 16'h7fff;
    if (value < -32768) return 16'h8000;
    return value[15:0];
  endfunction

  // Bit-serial upstream scrambler, written from the line format
  class usa_scrambler;
    bit [57:0] state;

    function new(int frame, int start);
      bit [23:0] frame_bits;
      bit [16:0] start_bits;
      frame_bits = frame[23:0];
      start_bits = start[16:0];
      state = {frame_bits, start_bits, 17'h1ffff};
    endfunction

    function bit next();
      bit b;
      b = state[57] ^ state[38];
      state = {state[56:0], b};
      return b;
    endfunction
  endclass

  // One expected item on the codeword stream
  class usa_codeword;
    bit [55:0] tag;
    int samples;
    // codewords an empty token stands for: 0 for a burst token, r for a rest
    // token
    int count;
    bit hard[];
    bit [2:0] rel[];

    function bit [55:0] make_tag(int seq, int onu, bit first, bit last, bit empty, int info_len,
                                 int status, bit [15:0] offset);
      bit [55:0] t;
      t = '0;
      t[55:40] = seq[15:0];
      t[39:32] = onu[7:0];
      t[31] = first;
      t[30] = last;
      t[29] = empty;
      t[28:18] = info_len[10:0];
      t[17:16] = status[1:0];
      t[15:0] = offset;
      return t;
    endfunction
  endclass

  // A discovery response inside a quiet window
  class usa_response;
    int position;
    int preamble_bytes = 8;
    // an ONU's data burst where only discovery responses belong
    bit data_delimiter = 0;
    // found while the codeword stream is crowded, so it is dropped
    bit crowded = 0;
    byte coded[];
  endclass

  // One descriptor and what the ONU puts on the line for it
  class usa_burst;
    rand bit rate;
    rand int info_bytes;
    rand int drift;
    rand bit ranging;
    int kind = KIND_DATA;
    int seq;
    int frame;
    int start;
    int length;
    int onu;
    bit present = 1;
    // a discovery response where the data burst belongs
    bit discovery_delimiter = 0;
    // the command is meant to come with less than 2,000 cycles of lead
    bit short_lead = 0;
    // the receiver sends this window one word per cycle
    bit fast = 0;
    int delim_errors = 0;
    bit clean_delimiter = 0;
    int preamble_bytes = 12;
    // the receiver ends the window after this many words (0: all of them)
    int cut_words = 0;
    // when the receiver starts the window: at its start unit, in the cycle
    // after the previous window's last word, or in the first slot after the
    // previous window, ended early, is closed by the time-out
    int follow = FOLLOW_NONE;
    // found while the codeword stream is crowded, so its codewords go as one
    // rest token
    bit crowded = 0;
    // instead, it raises rx_start with no command at word cut_words and goes on
    bit stray_start = 0;
    byte coded[];
    usa_response responses[$];

    constraint c_size {
      info_bytes inside {[1 : 700]};
      drift inside {[-60 : 60]};
      ranging dist {
        0 := 9,
        1 := 1
      };
    }

    // random sizes count in 8-byte words; the coded bytes follow the rule of
    // the line format: parity per codeword, rounded up to a whole unit
    function void post_randomize();
      info_bytes = info_bytes * 8;
      kind = ranging ? KIND_RANGING : KIND_DATA;
      fill();
    endfunction

    function void fill();
      int codewords;
      int unit_bytes;
      int pad;
      codewords = ceil_div(info_bytes, INFO_BYTES);
      unit_bytes = rate ? 5 : 2;
      length = ceil_div(info_bytes + PARITY_BYTES * codewords, unit_bytes) * unit_bytes;
      pad = length - info_bytes - PARITY_BYTES * codewords;
      coded = new[length];
      foreach (coded[i]) coded[i] = byte'($urandom);
      // pad bytes end the last codeword's information part
      for (int i = 0; i < pad; i++) coded[length-PARITY_BYTES-1-i] = 8'h00;
    endfunction

    function bit [80:0] descriptor();
      bit [80:0] d;
      d = '0;
      d[80:65] = seq[15:0];
      d[64:49] = frame[15:0];
      d[48:32] = start[16:0];
      d[31:12] = length[19:0];
      d[11:4] = onu[7:0];
      d[3] = rate;
      d[2] = 1'b0;
      d[1:0] = kind[1:0];
      return d;
    endfunction
  endclass

  // A window as the model expects it on the receiver port, with its line bits
  class usa_window;
    usa_burst burst;
    bit quiet;
    int frame;
    int start;
    int length;
    bit rate;
    longint open_cycle;
    int expected;
    // bits cut from the front of the window by the previous window's end
    int clip_bits;
    int line_bits;
    bit hard[];
    bit error[];
    bit [2:0] rel[];
  endclass

  // Reference model: window commands, line bits and expected outputs
  class usa_model;
    usa_settings settings;
    int found;
    int late;
    int missing;
    int discovery;
    int short_lead;
    int cut_short;
    // windows closed by the word time-out; the receiver model counts these
    // and the cut short windows that it ends early, since only it knows
    // when the next word comes
    int timed_out;
    // codewords sent as rest tokens
    int closed_cw;
    // end of the last commanded window, in units from upstream frame 0
    bit have_end;
    longint last_end;
    // commands clipped, of them moved to another frame, and wholly inside one
    int clipped;
    int clipped_across;
    int enclosed;

    function new(usa_settings settings);
      this.settings = settings;
    endfunction

    function void forget();
      have_end = 0;
      last_end = 0;
    endfunction

    function usa_window window(usa_burst burst);
      usa_window w;
      int head;
      w = new();
      w.burst = burst;
      w.rate = burst.rate;
      w.quiet = (burst.kind == KIND_QUIET);
      if (w.quiet) begin
        w.start = burst.start;
        w.frame = burst.frame;
        w.length = burst.length;
        w.expected = 0;
      end else begin
        head = settings.margin + delim_units(burst.rate);
        w.start = burst.start - head;
        w.frame = burst.frame;
        if (w.start < 0) begin
          w.start += UNITS_PER_FRAME;
          w.frame -= 1;
        end
        w.length   = ceil_div(burst.length, burst.rate ? 5 : 2) + head + settings.allowance;
        w.expected = head * bits_per_unit(burst.rate) - 64;
      end
      w.clip_bits = 0;
      w.line_bits = ceil_div(longint'(w.length) * bits_per_unit(w.rate), WORD_SAMPLES) *
          WORD_SAMPLES;
      return w;
    endfunction

    // The window as commanded: it opens no earlier than the previous window
    // ends and keeps its own end. One that would lie wholly inside the
    // previous window gets a single unit at that window's end.
    function usa_window command(usa_burst burst);
      usa_window w;
      longint nominal_start;
      longint nominal_end;
      longint start;
      longint clip;
      w = window(burst);
      nominal_start = longint'(w.frame) * UNITS_PER_FRAME + w.start;
      nominal_end = nominal_start + w.length;
      start = nominal_start;
      if (have_end && last_end > nominal_start) start = last_end;
      clip = start - nominal_start;
      if (clip > 0) clipped++;
      if (clip > 0 && start / UNITS_PER_FRAME != w.frame) clipped_across++;
      if (have_end && nominal_end <= last_end) begin
        enclosed++;
        w.length = 1;
        last_end = last_end + 1;
      end else begin
        w.length = w.length - int'(clip);
        last_end = nominal_end;
      end
      have_end = 1;
      w.frame = int'(start / UNITS_PER_FRAME);
      w.start = int'(start % UNITS_PER_FRAME);
      w.clip_bits = int'(clip) * bits_per_unit(w.rate);
      w.expected = w.expected - w.clip_bits;
      w.line_bits = ceil_div(longint'(w.length) * bits_per_unit(w.rate), WORD_SAMPLES) *
          WORD_SAMPLES;
      return w;
    endfunction

    function longint open_cycle(usa_window w, longint t0);
      return t0 + longint'(w.frame - settings.frame_base + settings.teqd) * FRAME_CYCLES +
          (longint'(w.start) * 72) / 125;
    endfunction

    // receiver words that reach the block inside the window
    function int delivered(usa_window w);
      int words;
      words = w.line_bits / WORD_SAMPLES;
      if (w.burst.cut_words > 0 && w.burst.cut_words < words) return w.burst.cut_words;
      return words;
    endfunction

    // place preamble, delimiter and scrambled data at a bit position
    function void place(usa_window w, int position, bit [63:0] delimiter, byte coded[],
                        int seed_frame, int seed_start, int preamble_bytes);
      usa_scrambler scrambler;
      scrambler = new(seed_frame, seed_start);
      for (int i = 0; i < preamble_bytes * 8; i++) begin
        int at;
        at = position - preamble_bytes * 8 + i;
        if (at >= 0 && at < w.line_bits) w.hard[at] = (i % 2 == 0);
      end
      for (int k = 0; k < 64; k++) begin
        if (position + k >= 0 && position + k < w.line_bits) w.hard[position+k] = delimiter[63-k];
      end
      for (int n = 0; n < coded.size() * 8; n++) begin
        bit data_bit;
        bit scramble_bit;
        int at;
        data_bit = coded[n/8][7-n%8];
        scramble_bit = scrambler.next();
        at = position + 64 + n;
        if (at < w.line_bits) w.hard[at] = data_bit ^ scramble_bit;
      end
    endfunction

    // build the window's line bits, errors and reliabilities
    function void build_line(usa_window w);
      usa_burst b;
      int guard_lo;
      int guard_hi;
      b = w.burst;
      w.hard = new[w.line_bits];
      w.error = new[w.line_bits];
      w.rel = new[w.line_bits];
      foreach (w.hard[i]) begin
        w.hard[i] = $urandom_range(0, 1);
        w.rel[i]  = 3'($urandom_range(0, 7));
      end
      guard_lo = -1;
      guard_hi = -1;
      if (w.quiet) begin
        // discovery responses are scrambled from frame 0, start 0
        foreach (b.responses[r]) begin
          place(w, b.responses[r].position - w.clip_bits,
                b.responses[r].data_delimiter ? DELIM_DATA : DELIM_DISCOVERY, b.responses[r].coded,
                0, 0, b.responses[r].preamble_bytes);
        end
      end else if (b.present) begin
        place(w, w.expected + b.drift, b.discovery_delimiter ? DELIM_DISCOVERY : DELIM_DATA,
              b.coded, b.frame, b.start, b.preamble_bytes);
        if (b.clean_delimiter) begin
          guard_lo = w.expected + b.drift;
          guard_hi = guard_lo + 63;
        end
      end
      foreach (w.error[i]) begin
        w.error[i] = (i < guard_lo || i > guard_hi) &&
            ($urandom_range(0, 9999) < settings.ber_per_10k);
      end
      if (!w.quiet && b.present && b.delim_errors > 0) begin
        int flipped;
        flipped = 0;
        while (flipped < b.delim_errors) begin
          int at;
          at = w.expected + b.drift + $urandom_range(0, 63);
          if (!w.error[at]) begin
            w.error[at] = 1'b1;
            flipped++;
          end
        end
      end
    endfunction

    // the received samples, as the block gets them
    function bit [639:0] word(usa_window w, int index);
      bit [639:0] value;
      for (int i = 0; i < WORD_SAMPLES; i++) begin
        int at;
        at = index * WORD_SAMPLES + i;
        value[4*i+3] = w.hard[at] ^ w.error[at];
        value[4*i+:3] = w.rel[at];
      end
      return value;
    endfunction

    // The codewords that the burst at a delimiter position must give. A window
    // that ends after `words` words closes the open codeword with a word of
    // zero samples, and the codewords that never started follow as one rest
    // token.
    function void cut(usa_window w, int position, byte coded[], int seq, int onu, int status,
                      bit [15:0] offset, bit [7:0] onu_field, int words, ref usa_codeword items[$]);
      int at;
      int left;
      int out_word;
      int end_word;
      int codewords;
      int last_info;
      int index;
      bit first;
      at = 0;
      left = coded.size();
      first = 1'b1;
      out_word = 0;
      index = 0;
      end_word = (position + 63) / WORD_SAMPLES;
      codewords = ceil_div(coded.size(), CW_BYTES);
      last_info = coded.size() - CW_BYTES * (codewords - 1) - PARITY_BYTES;
      while (left > 0) begin
        usa_codeword item;
        int cw;
        int cw_words;
        int receiver;
        int kept;
        item = new();
        cw = (left > CW_BYTES) ? CW_BYTES : left;
        cw_words = ceil_div(cw * 8, WORD_SAMPLES);
        receiver = end_word + 1 + out_word;
        // a quiet window sends no rest token
        if (receiver >= words) begin
          if (status != STATUS_DISCOVERY)
            items.push_back(rest(seq, onu_field, last_info, codewords - index));
          return;
        end
        kept = (receiver + cw_words > words) ? words - receiver : cw_words;
        item.tag = item.make_tag(seq, onu_field, first, left <= CW_BYTES, 1'b0, cw - PARITY_BYTES,
                                 status, offset);
        // the closing word of a cut codeword carries no samples
        item.samples = (kept < cw_words) ? WORD_SAMPLES * kept : cw * 8;
        item.hard = new[item.samples];
        item.rel = new[item.samples];
        for (int n = 0; n < item.samples; n++) begin
          int line;
          line = position + 64 + at * 8 + n;
          item.hard[n] = coded[at+n/8][7-n%8] ^ w.error[line];
          item.rel[n]  = w.rel[line];
        end
        items.push_back(item);
        if (kept < cw_words) begin
          if (index + 1 < codewords) items.push_back(rest(seq, onu_field, last_info,
                                                          codewords - index - 1));
          return;
        end
        at += cw;
        left -= cw;
        out_word += cw_words;
        first = 1'b0;
        index++;
      end
    endfunction

    // one empty token for the codewords of a burst that never started
    function usa_codeword rest(int seq, bit [7:0] onu_field, int last_info, int count);
      usa_codeword item;
      item = new();
      item.tag = item.make_tag(seq, onu_field, 1'b0, 1'b1, 1'b1, last_info, STATUS_MISSING, 16'h0);
      item.samples = 0;
      item.count = count;
      closed_cw += count;
      return item;
    endfunction

    function usa_codeword token(usa_burst b, int status, bit [15:0] offset);
      usa_codeword item;
      item = new();
      item.tag = item.make_tag(b.seq, b.onu, 1'b1, 1'b1, 1'b1, 0, status, offset);
      item.samples = 0;
      return item;
    endfunction

    // whether the burst, found with its delimiter at a position, still fits
    function bit fits(usa_window w, int position, int coded_bytes);
      int word_index;
      int out_bits;
      word_index = (position + 63) / WORD_SAMPLES;
      out_bits   = ceil_div(coded_bytes * 8, WORD_SAMPLES) * WORD_SAMPLES;
      return longint'(w.length) * bits_per_unit(
          w.rate
      ) - longint'(word_index) * WORD_SAMPLES > out_bits;
    endfunction

    // expected stream items and drift reports of one window
    function void expect_window(usa_window w, ref usa_codeword items[$], ref int drift_onu[$],
                                ref int drift_offset[$]);
      usa_burst b;
      int words;
      b = w.burst;
      words = delivered(w);
      if (words < w.line_bits / WORD_SAMPLES && w.burst.stray_start) cut_short++;
      if (w.quiet) begin
        int resume_word;
        int resume_index;
        bit armed;
        armed = 0;
        foreach (b.responses[r]) begin
          int position;
          int nominal;
          int word_index;
          int index;
          // positions count from the nominal start, the window from its own
          nominal  = b.responses[r].position;
          position = nominal - w.clip_bits;
          if (b.responses[r].data_delimiter || position < 0) continue;
          word_index = (position + 63) / WORD_SAMPLES;
          index = position + 63 - word_index * WORD_SAMPLES;
          if (armed && (word_index < resume_word ||
                        (word_index == resume_word && index < resume_index)))
            continue;
          if (word_index >= words) break;
          if (!fits(w, position, DR_BYTES)) break;
          if (!b.responses[r].crowded)
            cut(w, position, b.responses[r].coded, b.seq, 0, STATUS_DISCOVERY, nominal[15:0],
                nominal[23:16], words, items);
          discovery++;
          armed = 1;
          resume_word = word_index + 19;
          resume_index = (index >= 32) ? index - 32 : 0;
        end
      end else if (!b.present || b.delim_errors > settings.mismatch ||
                   w.expected + b.drift < 0 || b.discovery_delimiter ||
                   (w.expected + b.drift + 63) / WORD_SAMPLES >= words) begin
        items.push_back(token(b, STATUS_MISSING, 16'h0));
        missing++;
      end else begin
        int position;
        position = w.expected + b.drift;
        drift_onu.push_back(b.onu);
        drift_offset.push_back(int'($signed(saturate16(b.drift))));
        if (b.drift > settings.late_threshold || !fits(w, position, b.length)) begin
          items.push_back(token(b, STATUS_LATE, saturate16(b.drift)));
          late++;
        end else if (b.crowded) begin
          int codewords;
          codewords = ceil_div(b.length, CW_BYTES);
          items.push_back(rest(b.seq, b.onu[7:0],
                               b.length - CW_BYTES * (codewords - 1) - PARITY_BYTES, codewords));
          found++;
        end else begin
          cut(w, position, b.coded, b.seq, b.onu, STATUS_NORMAL, saturate16(b.drift), b.onu[7:0],
              words, items);
          found++;
        end
      end
    endfunction
  endclass

endpackage
