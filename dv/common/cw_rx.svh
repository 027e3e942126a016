// Burst-mode receiver model: window queue, line composition, channel errors

class cw_window;
  bit quiet;
  longint unsigned frame;
  int unsigned start;
  int unsigned length;
  bit rate;
  longint unsigned issue_cycle;
  longint unsigned open_millicycle;
endclass

// Faults of the receiver itself: more codewords past correction, and words
// that stop inside a codeword. With stop_words at 0 or more, the words stop
// once the aligner has cut that many words of codeword stop_codeword (0 is
// its leading edge); with stop_before_delimiter they stop before the word in
// which the delimiter ends. With cut_by_next the next window starts at once,
// so its rx_start closes the stopped one.
class cw_rx_fault extends cw_burst_fault;
  int corrupt_more[$];
  int stop_codeword = -1;
  int stop_words = -1;
  bit stop_before_delimiter;
  bit cut_by_next;
endclass

// Where the receiver stops a window, in the aligner's word grid. Codeword
// word j of a burst is cut from receiver words c + j and c + 1 + j, where c
// is the word in which the delimiter ends, so every codeword edge falls on a
// receiver word whatever the burst's bit offset.
class cw_close_plan;
  localparam int FullWords = 108;
  longint fec_bit;
  bit rate;
  int codeword;
  int words;
  bit before_delimiter;
  bit cut_by_next;

  function int last_word(longint base_bit);
    int delimiter_word = int'((fec_bit - base_bit - 1) / 160);
    if (before_delimiter) return delimiter_word - 1;
    return delimiter_word + FullWords * codeword + words;
  endfunction
endclass

class cw_rx_model;
  virtual cw_rx_if vif;
  cw_window windows[$];
  cw_line_burst bursts[$];
  longint unsigned cycle;
  longint unsigned t0_cycle;
  bit t0_known;
  int teqd = 1;
  int guard_bits_10g = 0;
  int guard_bits_25g = 0;

  bit verbose;

  // channel
  real ber = 0.0;
  bit soft_channel;
  bit noise_outside = 1;

  // results
  int unsigned errors;
  int unsigned windows_seen;
  int unsigned windows_delivered;
  longint unsigned words_delivered;
  int unsigned bursts_placed;
  int unsigned bursts_delivered;
  int unsigned bit_errors;
  int unsigned max_outstanding;
  int unsigned late_placements;
  bit have_last_window;
  longint last_window_end_units;
  int unsigned overlap_checks;
  longint unsigned collided_bits;
  cw_window issued[$];
  cw_window quiet_record[$];
  longint unsigned burst_arrival[$];
  cw_line_burst burst_record[$];
  bit burst_found[$];
  bit burst_missing[$];
  int burst_forced[$];
  int burst_risky[$];
  int burst_cut[$];
  longint stop_ps[$];
  int unsigned windows_stopped;

  // Early closes as the aligner must count them. A stopped window is closed
  // by the next rx_start if that comes within the time-out, else by the
  // time-out; the cycle either side of the limit may go either way.
  int window_timeout = 64;
  cw_close_plan plans[$];
  int unsigned closes_cut;
  int unsigned closes_timed_out;
  int unsigned closes_either;
  int unsigned closed_codewords;
  int unsigned closed_shorts;
  int burst_decoded[$];
  bit close_open;
  longint close_last_word;
  bit start_next;
  // A window started at once by a cut takes the cycle after the cut window's
  // last word and sends every word in the cycle after the one before, as a
  // receiver with words in hand would
  bit chain_fast;
  bit start_now;

  function new(virtual cw_rx_if rx_vif);
    vif = rx_vif;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("receiver: %s", text);
  endfunction

  // Bursts the aligner must have counted by a cycle, and those it may have
  function void expected_counts(longint unsigned at_cycle, output int found_min,
                                output int found_max, output int missing_min,
                                output int missing_max);
    found_min   = 0;
    found_max   = 0;
    missing_min = 0;
    missing_max = 0;
    foreach (burst_arrival[i]) begin
      bit done = burst_arrival[i] + 8000 < at_cycle;
      bit maybe = burst_arrival[i] < at_cycle;
      if (burst_found[i]) begin
        found_min += done;
        found_max += maybe;
      end
      if (burst_missing[i]) begin
        missing_min += done;
        missing_max += maybe;
      end
    end
  endfunction

  // Decoder output counts a cycle must show: codewords of found bursts, and
  // among them the forced uncorrectable ones, with a band for bursts still in
  // flight and for codewords the channel made doubtful
  function void expected_decoder(longint unsigned at_cycle, output int codewords_min,
                                 output int codewords_max, output int failed_min,
                                 output int failed_max);
    codewords_min = 0;
    codewords_max = 0;
    failed_min = 0;
    failed_max = 0;
    foreach (burst_arrival[i]) begin
      cw_line_burst burst = burst_record[i];
      bit done = burst_arrival[i] + burst.bits / 16 + 8000 < at_cycle;
      bit maybe = burst_arrival[i] < at_cycle;
      if (!burst_found[i]) begin
        if (burst.late && maybe) codewords_max += burst.cw_info.size();
        continue;
      end
      if (burst_decoded[i] >= 0) begin
        int shorts = 0;
        foreach (burst.cw_state[c]) shorts += burst.cw_state[c] == burst.CwShort;
        codewords_min += done ? burst_decoded[i] : 0;
        codewords_max += maybe ? burst_decoded[i] : 0;
        failed_min += done ? shorts : 0;
        failed_max += maybe ? shorts : 0;
        continue;
      end
      if (burst_cut[i] >= 0) begin
        codewords_min += done ? burst_cut[i] : 0;
        codewords_max += maybe ? burst_cut[i] + 1 : 0;
        failed_max += maybe ? burst_forced[i] + burst_risky[i] + 1 : 0;
        continue;
      end
      if (done) begin
        codewords_min += burst.cw_info.size();
        failed_min += burst_forced[i];
      end
      if (maybe) begin
        codewords_max += burst.cw_info.size();
        failed_max += burst_forced[i] + burst_risky[i];
      end
    end
  endfunction

  // Reports the allocator may hold for an allocation ID at a cycle: from the
  // last burst surely received, and any burst still arriving
  function void expected_reports(bit [11:0] alloc, longint unsigned at_cycle,
                                 ref longint reports[$]);
    reports.delete();
    foreach (burst_record[i]) begin
      cw_line_burst burst = burst_record[i];
      if (burst.missing || burst.late || burst.lost || burst.uncorrectable) continue;
      if (burst_arrival[i] >= at_cycle) continue;
      foreach (burst.report_allocs[a]) begin
        if (burst.report_allocs[a] != alloc) continue;
        if (burst_arrival[i] + 8000 < at_cycle) reports.delete();
        reports.push_back(burst.reports[a]);
      end
    end
  endfunction

  // Quiet sub-windows as the maps place them. Their commands are checked
  // with the bursts' because they clip the window that follows them.
  function void expect_quiet(longint unsigned frame, int unsigned start, int unsigned length);
    cw_window window = new;
    window.quiet  = 1;
    window.frame  = frame;
    window.start  = start;
    window.length = length;
    quiet_record.push_back(window);
  endfunction

  // The window commands the bursts and quiet sub-windows placed so far call
  // for: for a burst the nominal window from MARGIN, the delimiter, the coded
  // length and ALLOWANCE, for a sub-window itself, each then clipped behind
  // the window before it. Returns the mismatches.
  function int check_windows(int margin, int allowance, output int compared);
    longint first_units[$];
    longint length_units[$];
    longint previous_end = -1;
    longint last_frame = 0;
    int mismatches = 0;
    // windows are due 2,000 cycles ahead, so later ones may not be out yet
    longint horizon = (longint'(cycle) + 2000 - longint'(t0_cycle)) * 1000 / 576
        - longint'(teqd) * CW_US_UNITS_PER_FRAME;
    compared = 0;
    foreach (burst_record[i]) begin
      cw_line_burst burst = burst_record[i];
      int unit_bytes = burst.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
      int delimiter_units = burst.rate ? 2 : 4;
      longint start = longint'(burst.frame) * CW_US_UNITS_PER_FRAME + burst.start
          - margin - delimiter_units;
      longint length = margin + delimiter_units + burst.length / unit_bytes + allowance;
      int at = first_units.size();
      if (burst.discovery || start > horizon) continue;
      while (at > 0 && first_units[at-1] > start) at--;
      first_units.insert(at, start);
      length_units.insert(at, length);
      if (burst.frame > last_frame) last_frame = burst.frame;
    end
    foreach (quiet_record[i]) begin
      longint start = longint'(quiet_record[i].frame) * CW_US_UNITS_PER_FRAME
          + quiet_record[i].start;
      int at = first_units.size();
      if (start > horizon) continue;
      while (at > 0 && first_units[at-1] > start) at--;
      first_units.insert(at, start);
      length_units.insert(at, quiet_record[i].length);
    end
    foreach (first_units[i]) begin
      longint start = first_units[i];
      longint stop = start + length_units[i];
      bit found = 0;
      if (previous_end >= 0 && start < previous_end) begin
        start = previous_end;
        if (stop <= previous_end) stop = previous_end + 1;
      end
      previous_end = stop;
      foreach (issued[w]) begin
        longint issued_start = longint'(issued[w].frame) * CW_US_UNITS_PER_FRAME + issued[w].start;
        if (issued_start == start && issued[w].length == stop - start) found = 1;
      end
      compared++;
      if (!found) begin
        mismatches++;
        if (mismatches <= 5)
          $error(
              "receiver: no window command for units %0d to %0d (frame %0d unit %0d)",
              start,
              stop,
              start / CW_US_UNITS_PER_FRAME,
              start % CW_US_UNITS_PER_FRAME
          );
      end
    end

    // and no command that the bursts do not call for, up to the last map seen
    foreach (issued[w]) begin
      longint issued_start = longint'(issued[w].frame) * CW_US_UNITS_PER_FRAME + issued[w].start;
      bit found = 0;
      if (issued[w].quiet || issued[w].frame > last_frame || first_units.size() == 0) continue;
      if (issued_start > horizon) continue;
      if (issued_start < first_units[0]) continue;
      previous_end = -1;
      foreach (first_units[i]) begin
        longint start = first_units[i];
        longint stop = start + length_units[i];
        if (previous_end >= 0 && start < previous_end) begin
          start = previous_end;
          if (stop <= previous_end) stop = previous_end + 1;
        end
        previous_end = stop;
        if (issued_start == start && issued[w].length == stop - start) found = 1;
      end
      if (!found) begin
        mismatches++;
        if (mismatches <= 5)
          $error(
              "receiver: window command at frame %0d unit %0d length %0d matches no burst",
              issued[w].frame,
              issued[w].start,
              issued[w].length
          );
      end
    end
    return mismatches;
  endfunction

  function void reset();
    issued.delete();
    quiet_record.delete();
    burst_arrival.delete();
    burst_record.delete();
    burst_found.delete();
    burst_missing.delete();
    burst_forced.delete();
    burst_risky.delete();
    burst_cut.delete();
    burst_decoded.delete();
    stop_ps.delete();
    plans.delete();
    close_open = 0;
    start_next = 0;
    start_now = 0;
    windows.delete();
    bursts.delete();
    t0_known = 0;
    have_last_window = 0;
    interval_first.delete();
    interval_end.delete();
    interval_onu.delete();
  endfunction

  function void set_t0(longint unsigned t0);
    t0_cycle = t0;
    t0_known = 1;
  endfunction

  static function int bits_per_unit(bit rate);
    return rate ? 8 * CW_US_BYTES_PER_UNIT_25G : 8 * CW_US_BYTES_PER_UNIT_10G;
  endfunction

  // Line time of a unit in millicycles: 0.576 cycles per unit
  function longint unsigned unit_millicycle(longint unsigned frame, longint unsigned unit);
    return (t0_cycle + (frame + teqd) * CW_FRAME_CYCLES) * 1000 + 576 * unit;
  endfunction

  // A sample from a Gaussian channel, as the decoder reference model draws them
  function u8 channel(u8 sample, ref int flips);
    bit value = sample[3];
    if (soft_channel) begin
      real u1 = (real'($urandom) + 1.0) / 4294967297.0;
      real u2 = real'($urandom) / 4294967296.0;
      real noise = $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
      real y = (value ? -1.0 : 1.0) + sigma * noise;
      int  reliability = $rtoi((y < 0 ? -y : y) / 0.25);
      if (reliability > 7) reliability = 7;
      if ((y < 0) != value) flips++;
      return {4'd0, y < 0, reliability[2:0]};
    end
    return sample;
  endfunction

  real sigma;

  // Hard-decision flips per codeword, in line order, for the NumPy decoder
  int flip_file;

  function void set_channel(real input_ber, bit soft_values);
    real low = 0.0, high = 10.0;
    ber = input_ber;
    soft_channel = soft_values;
    if (ber <= 0.0) begin
      soft_channel = 0;
      return;
    end
    for (int i = 0; i < 100; i++) begin
      real mid = 0.5 * (low + high);
      real tail = 0.5 * erfc(mid / $sqrt(2.0));
      if (tail > ber) low = mid;
      else high = mid;
    end
    sigma = 1.0 / (0.5 * (low + high));
  endfunction

  // Abramowitz and Stegun 7.1.26, close enough to set a noise level
  static function real erfc(real x);
    real t = 1.0 / (1.0 + 0.3275911 * x);
    real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027
        + t * 1.061405429))));
    return poly * $exp(-x * x);
  endfunction

  // An ONU hands over its burst once it has the map. Errors are drawn now,
  // so that the frames of a lost codeword can be marked before they leave.
  function void place(cw_onu onu, cw_line_burst burst, cw_burst_fault fault,
                      longint unsigned cycle);
    int bpu = bits_per_unit(burst.rate);
    bit bad[] = new[burst.cw_info.size()];
    bit doomed[] = new[burst.cw_info.size()];
    longint first_ps, end_ps;
    int fec_first = burst.bits - 8 * burst.length;
    longint unsigned arrival = unit_millicycle(burst.frame, burst.start) / 1000;
    int forced_count = 0;
    int risky_count = 0;
    int cut = -1;
    cw_rx_fault rx_fault;

    if (fault != null) void'($cast(rx_fault, fault));
    if (cycle + onu.distance_cycles + onu.response_cycles > arrival) begin
      late_placements++;
      error($sformatf(
            "ONU %0d had map %0d at cycle %0d, too late for a burst at cycle %0d",
            burst.onu,
            burst.frame,
            cycle,
            arrival
            ));
    end

    // guard and overlap, in picoseconds of line time
    first_ps = burst.abs_first_bit * (burst.rate ? 40 : 100);
    end_ps   = (burst.abs_first_bit + burst.bits) * (burst.rate ? 40 : 100);
    if (!burst.missing && !burst.discovery) check_overlap(burst, first_ps, end_ps);

    // channel errors and soft_channel values, codeword by codeword
    foreach (burst.cw_info[c]) begin
      int  first = fec_first + 8 * burst.cw_first[c];
      int  last = first + 8 * (burst.cw_info[c] + CW_PARITY_BYTES);
      int  flips = 0;
      int  info_flips = 0;
      real cw_ber = ber;
      bit  forced = fault != null && (fault.corrupt_codeword == c
          || (rx_fault != null && c inside {rx_fault.corrupt_more}));
      string positions = "";
      if (forced) cw_ber = fault.corrupt_ber;
      if (soft_channel && !forced) begin
        for (int i = first; i < last; i++) burst.samples[i] = channel(burst.samples[i], flips);
      end else if (cw_ber > 0.0) begin
        for (int i = first; i < last; i++)
        if (real'($urandom) / 4294967296.0 < cw_ber) begin
          burst.samples[i] ^= 8'h08;
          if (flip_file != 0) positions = {positions, $sformatf(" %0d", i - first)};
          flips++;
          if (i < first + 8 * burst.cw_info[c]) info_flips++;
        end
      end
      if (flip_file != 0)
        $fdisplay(flip_file, "%0d%s", burst.cw_info[c], positions);
      burst.cw_errors.push_back(flips);
      burst.cw_info_errors.push_back(info_flips);
      bit_errors += flips;

      // The code is meant for 2.1% with soft values, so a codeword with more
      // than 3% of its bits flipped may be lost.
      bad[c] = forced || flips * 100 > (last - first) * 3;
      doomed[c] = forced;
      if (bad[c]) burst.uncorrectable = 1;
      forced_count += forced;
      risky_count += bad[c] && !forced;
    end
    burst_forced.push_back(forced_count);
    burst_risky.push_back(risky_count);

    // The receiver goes quiet halfway through a codeword, so that and every
    // later codeword of the burst never arrive
    if (rx_fault != null && rx_fault.stop_codeword >= 0 && rx_fault.stop_words < 0
        && rx_fault.stop_codeword < burst.cw_info.size() && !burst.missing) begin
      int c = rx_fault.stop_codeword;
      int stop_bit = fec_first + 8 * (burst.cw_first[c] + (burst.cw_info[c] + CW_PARITY_BYTES) / 2);
      cut = c;
      closed_codewords += bad.size() - c - 1;
      closed_shorts++;
      stop_ps.push_back((burst.abs_first_bit + stop_bit) * (burst.rate ? 40 : 100));
      for (int k = c; k < bad.size(); k++) bad[k] = 1;
      burst.uncorrectable = 1;
    end
    burst_cut.push_back(cut);
    burst_decoded.push_back(-1);
    if (rx_fault != null && !burst.missing
        && (rx_fault.stop_words >= 0 || rx_fault.stop_before_delimiter)) begin
      plan_close(burst, rx_fault, fec_first);
      foreach (bad[c]) begin
        bad[c] = 0;
        doomed[c] = 0;
      end
    end
    onu.mark_risk(burst, bad, doomed);
    if (burst.any_loss()) burst.mark_states();
    burst_arrival.push_back(arrival);
    burst_record.push_back(burst);
    burst_found.push_back(!burst.missing && !burst.late && !burst.lost && !burst.discovery);
    burst_missing.push_back(burst.missing || burst.lost);
    foreach (burst.places[p]) burst.places[p].frame.due_cycle = arrival + burst.bits / 16 + 1000;
    if (!burst.missing) begin
      int at = bursts.size();
      while (at > 0 && bursts[at-1].abs_first_bit * (bursts[at-1].rate ? 40 : 100) > first_ps) at--;
      bursts.insert(at, burst);
    end
    bursts_placed++;
  endfunction

  // A close at a point of the aligner's grid decides every codeword: those
  // before it decode, the one it falls in is short and uncorrectable (its
  // closing word has count 0 even in the last word slot), and those that
  // never started reach the deframer as one rest token.
  function void plan_close(cw_line_burst burst, cw_rx_fault fault, int fec_first);
    cw_close_plan plan = new;
    int count = burst.cw_info.size();
    int k = fault.stop_codeword;
    int words;
    plan.fec_bit = burst.abs_first_bit + fec_first;
    plan.rate = burst.rate;
    plan.codeword = k;
    plan.words = fault.stop_words;
    plan.before_delimiter = fault.stop_before_delimiter;
    plan.cut_by_next = fault.cut_by_next;
    plans.push_back(plan);
    burst.cw_state.delete();
    if (fault.stop_before_delimiter) begin
      burst.lost = 1;
      foreach (burst.cw_info[c]) burst.cw_state.push_back(burst.CwLost);
      return;
    end
    if (k < 0 || k >= count) begin
      error($sformatf("close in codeword %0d of a %0d-codeword burst", k, count));
      return;
    end
    words = (8 * (burst.cw_info[k] + CW_PARITY_BYTES) + 159) / 160;
    if (fault.stop_words >= words)
      error($sformatf("close after %0d of the %0d words of codeword %0d", fault.stop_words, words,
                      k));
    foreach (burst.cw_info[c])
      if (c < k) burst.cw_state.push_back(0);
      else if (c == k && fault.stop_words > 0) burst.cw_state.push_back(burst.CwShort);
      else burst.cw_state.push_back(burst.CwLost);
    burst_decoded[burst_decoded.size()-1] = fault.stop_words > 0 ? k + 1 : k;
    closed_codewords += fault.stop_words > 0 ? count - k - 1 : count - k;
    closed_shorts += fault.stop_words > 0;
    burst.uncorrectable = 1;
  endfunction

  // The close of a stopped window is classified when the next window's first
  // word goes out, or at the end of the run
  function void classify_close(longint unsigned now, bit final_check);
    longint gap;
    if (!close_open) return;
    if (close_last_word < 0) begin
      if (final_check) return;
      closes_cut++;
      close_open = 0;
      return;
    end
    gap = longint'(now) - close_last_word;
    if (gap < window_timeout) closes_cut++;
    else if (gap > window_timeout + 1) closes_timed_out++;
    else if (!final_check) closes_either++;
    else return;
    close_open = 0;
  endfunction

  function cw_close_plan find_plan(longint base_bit, int words, bit rate);
    foreach (plans[i]) begin
      cw_close_plan plan = plans[i];
      if (plan.rate == rate && plan.fec_bit >= base_bit && plan.fec_bit < base_bit + 160 * words)
      begin
        plans.delete(i);
        return plan;
      end
    end
    return null;
  endfunction

  // Bursts on the line, in time order, must keep the guard time between them.
  longint interval_first[$];
  longint interval_end[$];
  int interval_onu[$];

  function void check_overlap(cw_line_burst burst, longint first_ps, longint end_ps);
    int guard_ps = burst.rate ? guard_bits_25g * 40 : guard_bits_10g * 100;
    int at = interval_first.size();
    while (at > 0 && interval_first[at-1] > first_ps) at--;
    if (at > 0 && interval_end[at-1] + guard_ps > first_ps)
      error($sformatf(
            "burst of ONU %0d in frame %0d at unit %0d overlaps ONU %0d's burst",
            burst.onu,
            burst.frame,
            burst.start,
            interval_onu[at-1]
            ));
    if (at < interval_first.size() && end_ps + guard_ps > interval_first[at])
      error($sformatf(
            "burst of ONU %0d in frame %0d at unit %0d overlaps ONU %0d's burst",
            burst.onu,
            burst.frame,
            burst.start,
            interval_onu[at]
            ));
    interval_first.insert(at, first_ps);
    interval_end.insert(at, end_ps);
    interval_onu.insert(at, burst.onu);
    overlap_checks++;
    if (interval_first.size() > 4096) begin
      void'(interval_first.pop_front());
      void'(interval_end.pop_front());
      void'(interval_onu.pop_front());
    end
  endfunction

  function longint unsigned frame_from_low(bit [15:0] low);
    longint unsigned now = 0;
    longint unsigned candidate;
    if (cycle > t0_cycle) now = (cycle - t0_cycle) / CW_FRAME_CYCLES;
    candidate = {now[63:16], low};
    if (candidate + 32768 < now) candidate += 65536;
    else if (candidate > now + 32768 && candidate >= 65536) candidate -= 65536;
    return candidate;
  endfunction

  task monitor_windows();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.win_valid === 1'b1) take_window();
    end
  endtask

  function void take_window();
    cw_window window = new;
    longint end_units, start_units;
    window.quiet = vif.win_quiet;
    window.frame = frame_from_low(vif.win_frame);
    window.start = vif.win_start;
    window.length = vif.win_length;
    window.rate = vif.win_rate;
    window.issue_cycle = cycle;
    windows_seen++;
    if (verbose)
      $display(
          "receiver: cycle %0d window %0d frame %0d (sent %0d) unit %0d length %0d rate %0d quiet %0d",
          cycle,
          windows_seen,
          window.frame,
          vif.win_frame,
          window.start,
          window.length,
          window.rate,
          window.quiet
      );
    if (!t0_known) begin
      error("window command before the first downstream word");
      return;
    end
    if (window.start >= CW_US_UNITS_PER_FRAME) error($sformatf("window start %0d", window.start));
    window.open_millicycle = unit_millicycle(window.frame, window.start);
    if (window.open_millicycle < (cycle + 2000) * 1000)
      error($sformatf(
            "window at frame %0d unit %0d issued only %0d cycles ahead",
            window.frame,
            window.start,
            longint'(window.open_millicycle / 1000) - longint'(cycle)
            ));
    start_units = longint'(window.frame) * CW_US_UNITS_PER_FRAME + window.start;
    end_units   = start_units + window.length;
    if (have_last_window && start_units < last_window_end_units)
      error($sformatf(
            "window at frame %0d unit %0d (length %0d, rate %0d) opens before the previous one ends at unit %0d",
            window.frame,
            window.start,
            window.length,
            window.rate,
            last_window_end_units - longint'(window.frame) * CW_US_UNITS_PER_FRAME
            ));
    have_last_window = 1;
    last_window_end_units = end_units;
    windows.push_back(window);
    issued.push_back(window);
    if (windows.size() > max_outstanding) max_outstanding = windows.size();
    if (windows.size() > 64) error("more than 64 window commands outstanding");
  endfunction

  // Bursts are kept in line-time order and a window reads forward, so the
  // search starts at the first burst that has not ended yet
  int sample_cursor;

  function u8 sample_at(longint abs_bit, bit rate);
    longint at_ps = abs_bit * (rate ? 40 : 100);
    while (sample_cursor < bursts.size()
           && (bursts[sample_cursor].abs_first_bit + bursts[sample_cursor].bits)
           * (bursts[sample_cursor].rate ? 40 : 100) <= at_ps)
      sample_cursor++;
    for (int i = sample_cursor; i < bursts.size(); i++) begin
      cw_line_burst burst = bursts[i];
      int scale = burst.rate ? 40 : 100;
      if (burst.abs_first_bit * scale > at_ps) break;
      if (at_ps < (burst.abs_first_bit + burst.bits) * scale) begin
        if (burst.rate != rate) begin
          error("window rate differs from the burst rate");
          return 0;
        end
        if (burst.discovery)
          for (int j = i + 1; j < bursts.size(); j++)
          if (bursts[j].discovery && abs_bit >= bursts[j].abs_first_bit
              && abs_bit < bursts[j].abs_first_bit + bursts[j].bits) begin
            collided_bits++;
            return u8'($urandom_range(15, 0));
          end
        return burst.samples[abs_bit-burst.abs_first_bit];
      end
    end
    if (!noise_outside) return 0;
    return u8'($urandom_range(15, 0));
  endfunction

  // Words go out at the line rate: word k once its last bit has arrived.
  task deliver();
    vif.rx_valid <= 0;
    vif.rx_start <= 0;
    vif.rx_data  <= '0;
    forever begin
      if (!start_now) @(posedge vif.clk);
      start_now = 0;
      vif.rx_valid <= 0;
      vif.rx_start <= 0;
      if (windows.size() != 0
          && (start_next || (cycle + 1) * 1000 >= windows[0].open_millicycle)) begin
        cw_window window = windows.pop_front();
        int bpu = bits_per_unit(window.rate);
        int words = (window.length * bpu + 159) / 160;
        longint unsigned word_millicycles = window.rate ? 2304 : 5760;
        longint base_bit = (longint'(window.frame) * CW_US_UNITS_PER_FRAME + window.start) * bpu;
        longint unsigned open = window.open_millicycle;
        cw_close_plan plan;
        int stop_after = words - 1;
        longint last_word = -1;
        bit fast = start_next && chain_fast;
        if (start_next && open > cycle * 1000) open = cycle * 1000;
        start_next = 0;
        windows_delivered++;
        drop_old_bursts(base_bit, window.rate);
        sample_cursor = 0;
        plan = find_plan(base_bit, words, window.rate);
        if (plan != null) begin
          stop_after = plan.last_word(base_bit);
          if (stop_after >= words - 1) error("planned close past the window's last word");
        end
        for (int k = 0; k < words; k++) begin
          bit [639:0] data;
          longint unsigned due = open + (k + 1) * word_millicycles;
          if (k > stop_after || stopped_before(base_bit, k, window.rate)) begin
            if (k > stop_after) windows_stopped++;
            close_open = 1;
            close_last_word = last_word;
            start_next = plan != null && plan.cut_by_next;
            start_now = start_next && chain_fast;
            break;
          end
          while (!fast && (cycle + 1) * 1000 < due) begin
            @(posedge vif.clk);
            vif.rx_valid <= 0;
            vif.rx_start <= 0;
          end
          for (int i = 0; i < 160; i++)
          data[4*i+:4] = sample_at(base_bit + 160 * k + i, window.rate);
          if (k == 0) classify_close(cycle, 0);
          vif.rx_valid <= 1;
          vif.rx_start <= k == 0;
          vif.rx_data  <= data;
          last_word = cycle;
          words_delivered++;
          if (k != words - 1) begin
            @(posedge vif.clk);
            vif.rx_valid <= 0;
            vif.rx_start <= 0;
          end
        end
      end
    end
  endtask

  // A stop point inside word k of the window ends the window's words there
  function bit stopped_before(longint base_bit, int k, bit rate);
    int scale = rate ? 40 : 100;
    foreach (stop_ps[i])
    if (stop_ps[i] >= base_bit * scale && stop_ps[i] < (base_bit + 160 * (k + 1)) * scale) begin
      stop_ps.delete(i);
      windows_stopped++;
      return 1;
    end
    return 0;
  endfunction

  function void drop_old_bursts(longint base_bit, bit rate);
    int scale = rate ? 40 : 100;
    while (bursts.size() != 0) begin
      cw_line_burst burst = bursts[0];
      int burst_scale = burst.rate ? 40 : 100;
      if ((burst.abs_first_bit + burst.bits) * burst_scale < base_bit * scale - 1000000) begin
        void'(bursts.pop_front());
        bursts_delivered++;
      end else break;
    end
  endfunction
endclass
