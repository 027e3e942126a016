// ONU model: downstream reception and upstream burst building

typedef class cw_rx_model;
typedef class cw_scoreboard;

// Where each frame fragment went inside a burst's information bytes
class cw_fragment_place;
  cw_eth_frame frame;
  int alloc_index;
  int first_byte;
  int end_byte;
endclass

class cw_line_burst;
  int onu;
  longint unsigned frame;
  int unsigned start;
  bit rate;
  bit discovery;
  int length;
  longint abs_first_bit;
  int bits;
  u8 samples[];
  int cw_first[$];
  int cw_info[$];
  int cw_errors[$];
  cw_fragment_place places[$];
  int alloc_start[$];
  int info_bytes;
  longint reports[$];
  bit [11:0] report_allocs[$];
  bit missing;
  bit late;
  bit lost;
  bit uncorrectable;
endclass

// Faults that a test asks for on one burst of one ONU
class cw_burst_fault;
  longint unsigned frame;
  int burst_index;
  bit missing;
  int late_bits;
  int delimiter_errors;
  int corrupt_codeword = -1;
  bit expect_loss;
  bit applied;
  real corrupt_ber = 0.2;
endclass

class cw_alloc_queue;
  bit [11:0] alloc;
  bit no_traffic;
  bit [11:0] ports[$];
  cw_eth_frame frames[$];
  int head_offset;

  function longint backlog_words();
    longint bytes = 0;
    foreach (frames[i]) begin
      int left = frames[i].data.size() - (i == 0 ? head_offset : 0);
      bytes += 8 + cw_util::round_up8(left);
    end
    return bytes / 8;
  endfunction
endclass

class cw_onu;
  string name;
  int onu_id;
  bit rate;
  int preamble_bytes = 16;
  int distance_cycles = 1000;
  int response_cycles = 500;
  real drift_bits_per_frame = 0.0;
  int offset_bits = 0;
  cw_alloc_queue allocs[int];
  cw_ds_parser parser;
  cw_rx_model rx;
  cw_scoreboard scoreboard;
  cw_cw_dump dump;
  cw_burst_fault faults[$];
  bit port_owned[int];
  longint unsigned map_frames;
  int unsigned bursts_sent;
  bit granted;
  int shortest_burst;
  bit verbose;
  longint unsigned first_frame;
  int unsigned errors;
  int burst_in_frame;
  longint unsigned last_frame;
  bit started;

  function new(string onu_name, int id, bit onu_rate);
    name   = onu_name;
    onu_id = id;
    rate   = onu_rate;
    parser = new({onu_name, ".ds"}, this);
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("%s: %s", name, text);
  endfunction

  function void add_alloc(bit [11:0] alloc, bit [11:0] port);
    if (!allocs.exists(alloc)) begin
      allocs[alloc] = new;
      allocs[alloc].alloc = alloc;
    end
    allocs[alloc].ports.push_back(port);
  endfunction

  function void own_port(int port);
    port_owned[port] = 1;
  endfunction

  function void reset();
    parser.reset();
    granted = 0;
    foreach (allocs[a]) begin
      allocs[a].frames.delete();
      allocs[a].head_offset = 0;
    end
    started = 0;
  endfunction

  function int bytes_per_unit();
    return rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
  endfunction

  // downstream side
  function void ds_frame(cw_eth_frame frame, longint unsigned cycle);
    if (scoreboard != null && port_owned.exists(frame.port)) scoreboard.ds_received(frame, cycle);
  endfunction

  function void idle_seen(longint unsigned frame, int offset, int length, longint unsigned cycle);
    if (scoreboard != null && onu_id == scoreboard.idle_watcher)
      scoreboard.ds_idle(frame, offset, length, cycle);
  endfunction

  function void frame_done(cw_ds_parser source, longint unsigned frame, longint unsigned cycle);
    if (scoreboard != null && onu_id == scoreboard.idle_watcher)
      scoreboard.ds_frame_done(frame, source.payload_bytes_frame, source.idle_bytes_frame,
                               source.map_count, cycle);
  endfunction

  // upstream side: one burst per burst group of our allocations
  function void take_map(longint unsigned frame, cw_map_entry map[$], longint unsigned cycle);
    cw_map_entry group[$];
    int index = 0;
    map_frames++;
    if (verbose && map_frames < 8) begin
      $display("%s: map %0d with %0d structures", name, frame, map.size());
      foreach (map[i])
      $display(
          "  alloc %0d burst %0d msg %0d quiet %0d start %0d size %0d",
          map[i].alloc,
          map[i].burst,
          map[i].msg,
          map[i].quiet,
          map[i].start,
          map[i].size
      );
    end
    for (int i = 0; i <= map.size(); i++) begin
      if (i == map.size() || map[i].burst || map[i].quiet) begin
        if (group.size() != 0 && allocs.exists(group[0].alloc)) begin
          build_burst(frame, group, index, cycle);
          index++;
        end
        group.delete();
      end
      if (i < map.size() && !map[i].quiet) begin
        if (!map[i].burst && group.size() == 0)
          error($sformatf("map %0d entry %0d: allocation without a burst start", frame, i));
        group.push_back(map[i]);
      end
    end
  endfunction

  // Frames with a fragment in an allocation that a lost codeword touches
  // A fragment inside a codeword that is sure to fail dooms its frame: it
  // must arrive errored or not at all.
  function void mark_risk(cw_line_burst burst, bit bad[], bit forced[]);
    bit all = burst.missing || burst.late || burst.lost || bad[0];
    foreach (burst.places[p]) begin
      int g = burst.places[p].alloc_index;
      int first = burst.alloc_start[g];
      int last = g + 1 < burst.alloc_start.size() ? burst.alloc_start[g+1] : burst.info_bytes;
      bit hit = all;
      foreach (bad[c]) begin
        int cw_first = c * CW_INFO_BYTES;
        int cw_last = cw_first + burst.cw_info[c];
        if (bad[c] && cw_first < last && first < cw_last) hit = 1;
      end
      if (hit) burst.places[p].frame.at_risk = 1;
      foreach (forced[c]) begin
        int cw_first = c * CW_INFO_BYTES;
        int cw_last = cw_first + burst.cw_info[c];
        if (forced[c] && cw_first < burst.places[p].end_byte
            && burst.places[p].first_byte < cw_last)
          burst.places[p].frame.doomed = 1;
      end
    end
  endfunction

  // Fault frames count from the first frame in which this ONU was granted
  function cw_burst_fault find_fault(longint unsigned frame, int index);
    if (!granted) begin
      granted = 1;
      first_frame = frame;
    end
    foreach (faults[i])
    if (faults[i].frame == frame - first_frame && faults[i].burst_index == index) begin
      faults[i].applied = 1;
      return faults[i];
    end
    return null;
  endfunction

  // Fill an allocation with fragments of its queue, then idle filler
  function void fill(cw_alloc_queue queue, int room, ref u8_q info, ref cw_fragment_place places[$],
                     input int alloc_index);
    while (room >= 16 && queue.frames.size() != 0) begin
      cw_eth_frame frame = queue.frames[0];
      int left = frame.data.size() - queue.head_offset;
      int take = left < room - 8 ? left : room - 8;
      bit first = queue.head_offset == 0;
      bit last = take == left;
      cw_fragment_place place = new;
      bit [50:0] fields = {take[13:0], frame.port, first, last, CW_KEY_CLEAR, 1'b0, 20'd0};
      cw_util::push_u64(info, cw_util::make_struct(fields));
      for (int i = 0; i < take; i++) info.push_back(frame.data[queue.head_offset+i]);
      for (int i = take; i < cw_util::round_up8(take); i++) info.push_back(0);
      room -= 8 + cw_util::round_up8(take);
      place.frame = frame;
      place.alloc_index = alloc_index;
      place.end_byte = info.size();
      place.first_byte = place.end_byte - 8 - cw_util::round_up8(take);
      places.push_back(place);
      queue.head_offset += take;
      if (last) begin
        queue.frames.pop_front();
        queue.head_offset = 0;
        if (scoreboard != null) scoreboard.us_sent(frame);
      end
    end
    if (room >= 8) begin
      int length = room - 8;
      bit [50:0] fields = {length[13:0], 12'd0, 1'b0, 1'b0, CW_KEY_CLEAR, 1'b1, 20'd0};
      cw_util::push_u64(info, cw_util::make_struct(fields));
      for (int i = 0; i < length; i++) info.push_back(0);
    end
  endfunction

  function void build_burst(longint unsigned frame, cw_map_entry group[$], int index,
                            longint unsigned cycle);
    u8_q info;
    u8 fec[];
    u8 parity[];
    u8 info_da[];
    int alloc_start[$];
    int bytes, codewords, coded, length, pad, at, unit_bytes;
    cw_line_burst burst = new;
    cw_burst_fault fault = find_fault(frame, index);
    bit [57:0] scrambler;
    bit [50:0] fields;

    // burst header and message slot
    fields = {onu_id[7:0], 8'd0, 1'b0, 1'b0, 33'd0};
    cw_util::push_u64(info, cw_util::make_struct(fields));
    if (group[0].msg) begin
      info.push_back(onu_id[7:0]);
      repeat (CW_MSG_BYTES - 1) info.push_back(0);
    end

    // allocations in map order
    foreach (group[g]) begin
      cw_alloc_queue queue;
      int header_at = info.size();
      longint report;
      if (!allocs.exists(group[g].alloc)) begin
        error($sformatf(
              "burst of frame %0d holds allocation %0d of another ONU", frame, group[g].alloc));
        return;
      end
      queue = allocs[group[g].alloc];
      alloc_start.push_back(header_at);
      repeat (8) info.push_back(0);
      fill(queue, 8 * group[g].size, info, burst.places, g);
      report = queue.backlog_words();
      if (report > 24'hffffff) report = 24'hffffff;
      fields = {group[g].alloc, report[23:0], 15'd0};
      burst.reports.push_back(report);
      burst.report_allocs.push_back(group[g].alloc);
      begin
        bit [63:0] header = cw_util::make_struct(fields);
        for (int i = 0; i < 8; i++) info[header_at+i] = header[63-8*i-:8];
      end
    end

    // pad to a whole unit
    unit_bytes = bytes_per_unit();
    bytes = info.size();
    codewords = (bytes + CW_INFO_BYTES - 1) / CW_INFO_BYTES;
    coded = bytes + CW_PARITY_BYTES * codewords;
    length = (coded + unit_bytes - 1) / unit_bytes * unit_bytes;
    pad = length - coded;
    repeat (pad) info.push_back(0);

    // codewords, scrambled
    info_da = new[info.size()];
    foreach (info[i]) info_da[i] = info[i];
    fec = new[length];
    at = 0;
    scrambler = {frame[23:0], group[0].start[16:0], CW_SCR_US_FILL};
    for (int c = 0; c < codewords; c++) begin
      int first = c * CW_INFO_BYTES;
      int k = c < codewords - 1 ? CW_INFO_BYTES : info.size() - first;
      cw_ldpc::parity(info_da, first, k, parity);
      burst.cw_first.push_back(at);
      burst.cw_info.push_back(k);
      for (int i = 0; i < k; i++) fec[at+i] = info_da[first+i];
      for (int i = 0; i < CW_PARITY_BYTES; i++) fec[at+k+i] = parity[i];
      if (dump != null) dump.write(fec, at, k, "us");
      at += k + CW_PARITY_BYTES;
    end
    if (at != length) error($sformatf("burst length %0d, codewords %0d bytes", length, at));
    foreach (fec[i]) fec[i] ^= cw_util::scramble_byte(scrambler);

    burst.onu = onu_id;
    burst.frame = frame;
    burst.start = group[0].start;
    burst.rate = rate;
    burst.length = length;
    burst.bits = 8 * (preamble_bytes + 8 + length);
    burst.samples = new[burst.bits];
    begin
      u8 line[] = new[preamble_bytes + 8 + length];
      for (int i = 0; i < preamble_bytes; i++) line[i] = CW_PREAMBLE_BYTE;
      for (int i = 0; i < 8; i++) line[preamble_bytes+i] = CW_DELIM_DATA[63-8*i-:8];
      for (int i = 0; i < length; i++) line[preamble_bytes+8+i] = fec[i];
      for (int i = 0; i < burst.bits; i++) burst.samples[i] = line[i/8][7-i%8] ? 8'h0f : 8'h07;
      if (fault != null) begin
        for (int e = 0; e < fault.delimiter_errors; e++) begin
          int bit_index = 8 * preamble_bytes + (e * 23 + 5) % 64;
          burst.samples[bit_index] ^= 8'h08;
        end
      end
    end

    offset_bits = $rtoi(drift_bits_per_frame * real'(frame));
    burst.abs_first_bit = (longint'(frame) * CW_US_UNITS_PER_FRAME + group[0].start)
        * 8 * unit_bytes - 8 * (preamble_bytes + 8) + offset_bits;
    if (fault != null) begin
      burst.missing = fault.missing;
      burst.abs_first_bit += fault.late_bits;
      burst.late = fault.late_bits != 0;
      burst.lost = fault.expect_loss;
    end
    burst.alloc_start = alloc_start;
    burst.info_bytes  = info.size();
    if (rx != null) rx.place(this, burst, fault, cycle);
    bursts_sent++;
    if (shortest_burst == 0 || length < shortest_burst) shortest_burst = length;
  endfunction
endclass
