// ONU model: downstream reception and upstream burst building

`include "cw_aes.svh"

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
  bit ranging;
  int offset_bits;
  int cw_info_errors[$];
  int alloc_end[$];

  // What became of each codeword on its way to the deframer, when a test
  // knows it exactly: 0 decoded, CwShort uncorrectable, CwLost no lanes
  localparam int CwShort = 1;
  localparam int CwLost = 2;
  int cw_state[$];

  function bit any_loss();
    foreach (cw_state[c]) if (cw_state[c] != 0) return 1;
    return 0;
  endfunction

  function int cw_end(int c);
    return c * CW_INFO_BYTES + cw_info[c];
  endfunction

  // First byte, from first on, of a codeword in the given state or worse
  function int first_at(int first, int last, int state);
    foreach (cw_state[c])
    if (cw_state[c] >= state && cw_end(c) > first && c * CW_INFO_BYTES < last)
      return c * CW_INFO_BYTES > first ? c * CW_INFO_BYTES : first;
    return -1;
  endfunction

  // A fragment with a byte in a lost or uncorrectable codeword dooms its
  // frame, and so does one that the deframer skips because lanes before it
  // in the same allocation were lost
  function void mark_states();
    foreach (places[p]) begin
      cw_fragment_place place = places[p];
      int g = place.alloc_index;
      int lost = first_at(alloc_start[g], alloc_end[g], CwLost);
      if (first_at(place.first_byte, place.end_byte, CwShort) >= 0
          || lost >= 0 && place.end_byte > lost) begin
        place.frame.at_risk = 1;
        place.frame.doomed  = 1;
      end
    end
  endfunction
endclass

// A downstream message as an ONU takes it from the message partition
class cw_ds_message;
  longint unsigned frame;
  longint unsigned cycle;
  u8 body[CW_MSG_BYTES];

  function bit [7:0] onu();
    return body[CW_MSG_ONU_BYTE];
  endfunction

  function bit [7:0] kind();
    return body[CW_MSG_TYPE_BYTE];
  endfunction

  function bit [7:0] seq();
    return body[CW_MSG_SEQ_BYTE];
  endfunction

  // flag bit 1 marks a message for every ONU
  function bit broadcast();
    return body[CW_MSG_FLAGS_BYTE][1];
  endfunction

  function bit [63:0] field64(int first);
    bit [63:0] value = '0;
    for (int i = 0; i < 8; i++) value = {value[55:0], body[first+i]};
    return value;
  endfunction

  function bit [31:0] field32(int first);
    bit [31:0] value = '0;
    for (int i = 0; i < 4; i++) value = {value[23:0], body[first+i]};
    return value;
  endfunction
endclass

// An upstream message the ONU put in a message slot
class cw_up_message;
  u8 body[CW_MSG_BYTES];
  longint unsigned frame;
  int onu;
  bit lost;
  bit sent;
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

  // A burst header that the OLT must not take: header_errors bits flipped
  // past what the HEC corrects, or another ONU's ID under a good HEC
  int header_errors;
  int header_onu = -1;

  // The ONU keeps its frames back and fills the burst's allocations with
  // idle encapsulation, which lets a test choose where a frame is cut
  bit hold_payload;

  function bit bad_header();
    return header_errors != 0 || header_onu >= 0;
  endfunction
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

  // bursts this ONU put on the line: delimiter errors (the aligner's
  // MISMATCH is 8 after reset) and pad bytes at each rate
  int cover_delimiter_errors;
  int cover_pad;
  // the simulator keeps no covergroup counts, so the limit bin is counted here
  int delimiter_limit_bursts;
  covergroup burst_cover;
    delimiter: coverpoint cover_delimiter_errors {
      bins clean = {0}; bins few = {[1 : 7]}; bins limit = {8}; bins over = {[9 : $]};
    }
    pad: coverpoint cover_pad {bins bytes[] = {[0 : 4]};}
    line_rate: coverpoint rate;
    pad_by_rate: cross pad, line_rate;
  endgroup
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

  // messages
  cw_ds_message messages[$];
  int drop_messages;
  int drop_acks;
  int unsigned messages_dropped;
  int unsigned duplicates;
  int unsigned ignored;
  int unsigned acks_dropped;
  bit [7:0] ack_seq;
  bit ack_valid;
  cw_up_message up_queue[$];
  cw_up_message up_sent[$];

  // activation: an ONU without an ONU ID answers quiet windows
  localparam int Unassigned = 255;
  localparam bit [7:0] MsgParameters = 8'h40;
  localparam bit [7:0] MsgAssign = 8'h41;
  localparam bit [7:0] MsgEqd = 8'h42;
  localparam bit [7:0] MsgDeactivate = 8'h43;
  localparam bit [7:0] MsgDisable = 8'h44;
  bit activation;
  bit [63:0] serial;
  longint rtt_bits;
  int teqd = -1;
  bit disabled;
  longint unsigned quiet_ignore_until;
  bit quiet_seen;
  int forced_delay = -1;
  int max_delay_bits = 20000;
  int unsigned responses_sent;
  int response_delays[$];
  longint response_round_trips[$];
  bit parameters_seen;
  longint unsigned parameters_frame;
  bit window_seen;
  longint unsigned window_frame;
  longint unsigned last_quiet_map;
  int unsigned windows;
  int unsigned windows_unannounced;
  int unsigned ranging_bursts;
  longint eqd_bits[$];
  longint unsigned eqd_from[$];
  int unsigned eqd_messages;
  int unsigned deactivations;
  int unsigned assignments;
  int drop_assigns;
  int assign_ids[$];

  // A cut feeder: the ONU neither hears the line nor sends anything
  bit dark;

  // Unicast messages of this type are lost, others still arrive
  int drop_type = -1;

  // Bits into the window's first upstream frame where the next response's
  // delimiter should land; the delay is drawn to fit, once
  longint forced_position = -1;

  // what an ONU ID brings with it: allocation and port IDs at these bases
  int id_alloc_base = -1;
  int id_us_port_base;
  int id_ds_port_base;

  // a step of the round trip from an upstream frame on, applied after its map
  longint step_bits;
  int late_threshold_bits = 64;
  longint unsigned step_frame = '1;

  // encryption
  cw_keystream keystream;
  cw_aes::block_t keys[2];
  bit key_set[2];
  bit crypt_port[int];
  bit us_slot;
  longint unsigned us_switch_frame = '1;
  int unsigned ds_decrypted;
  int unsigned us_encrypted;
  bit [1:0] ds_key_seen[longint unsigned];
  bit [1:0] us_key_used[longint unsigned];
  int crypt_first[$];
  int crypt_last[$];
  longint unsigned burst_frame;
  bit [1:0] ds_continued[longint unsigned];
  int unsigned us_continued_at_switch;
  int unsigned ds_port_frames[int];
  longint unsigned ds_port_bytes[int];

  function new(string onu_name, int id, bit onu_rate);
    name   = onu_name;
    onu_id = id;
    rate   = onu_rate;
    parser = new({onu_name, ".ds"}, this);
    burst_cover = new;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("%s: %s", name, text);
  endfunction

  // The allocation an ONU ID brought goes with the ID, so that the ONU never
  // answers grants meant for the next holder of that ID.
  function void forget_id_alloc();
    if (id_alloc_base >= 0 && onu_id != Unassigned) allocs.delete(id_alloc_base + onu_id);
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
    messages.delete();
    up_queue.delete();
    ack_valid = 0;
    if (activation) begin
      onu_id = Unassigned;
      teqd = -1;
      parameters_seen = 0;
      window_seen = 0;
      eqd_bits.delete();
      eqd_from.delete();
    end
  endfunction

  function int bytes_per_unit();
    return rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
  endfunction

  // downstream side
  function void ds_frame(cw_eth_frame frame, longint unsigned cycle);
    if (scoreboard != null && port_owned.exists(frame.port)) scoreboard.ds_received(frame, cycle);
    if (port_owned.exists(frame.port)) begin
      ds_port_frames[frame.port]++;
      ds_port_bytes[frame.port] += frame.data.size();
    end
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
    if (dark) return;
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
    quiet_seen = 0;
    foreach (map[i])
    if (map[i].quiet) begin
      note_window(frame);
      break;
    end
    for (int i = 0; i <= map.size(); i++) begin
      if (i == map.size() || map[i].burst || map[i].quiet) begin
        if (group.size() != 0 && granted_to_us(group[0])) begin
          build_burst(frame, group, index, cycle);
          index++;
        end
        group.delete();
      end
      if (i < map.size() && map[i].quiet) take_quiet(frame, map[i], cycle);
      if (i < map.size() && !map[i].quiet) begin
        if (!map[i].burst && group.size() == 0)
          error($sformatf("map %0d entry %0d: allocation without a burst start", frame, i));
        group.push_back(map[i]);
      end
    end
  endfunction

  // A ranging grant names the ONU in its allocation field, and an ONU
  // without its delay yet leaves it unanswered
  function bit granted_to_us(cw_map_entry entry);
    if (activation && (onu_id == Unassigned || disabled)) return 0;
    if (entry.ranging) return activation && entry.alloc == onu_id && eqd_bits.size() != 0;
    return allocs.exists(entry.alloc);
  endfunction

  function int bits_per_unit();
    return 8 * bytes_per_unit();
  endfunction

  // Equalization delay in force for an upstream frame
  function longint eqd_at(longint unsigned frame);
    longint value = -1;
    foreach (eqd_from[i]) if (eqd_from[i] <= frame) value = eqd_bits[i];
    return value;
  endfunction

  // Change of the round trip by this upstream frame: drift and step
  function longint round_trip_change(longint unsigned frame);
    longint change = $rtoi(drift_bits_per_frame * real'(frame));
    if (frame >= step_frame) change += step_bits;
    return change;
  endfunction

  // Round trip of an activated ONU in an upstream frame
  function longint round_trip(longint unsigned frame);
    return rtt_bits + round_trip_change(frame);
  endfunction

  // Where a burst of this upstream frame lands, in bits after its nominal
  // place. An activated ONU lands by its own round trip and delay.
  function int arrival_offset(longint unsigned frame);
    longint offset = round_trip_change(frame);
    if (activation) begin
      longint eqd = eqd_at(frame);
      if (eqd < 0) eqd = longint'(teqd) * CW_US_UNITS_PER_FRAME * bits_per_unit();
      offset += rtt_bits + eqd - longint'(teqd) * CW_US_UNITS_PER_FRAME * bits_per_unit();
    end
    return int'(offset);
  endfunction

  // downstream messages for us or for all ONUs
  function void take_messages(longint unsigned frame, const ref u8 tc[], input int offset,
                              input int count, input longint unsigned cycle);
    if (dark) return;
    for (int m = 0; m < count; m++) begin
      cw_ds_message message = new;
      message.frame = frame;
      message.cycle = cycle;
      for (int i = 0; i < CW_MSG_BYTES; i++) message.body[i] = tc[offset+CW_MSG_BYTES*m+i];
      if (message.kind() == 0) error($sformatf("idle message sent downstream in frame %0d", frame));
      if (!message.broadcast() && (message.onu() != onu_id || onu_id == Unassigned)) continue;
      if (disabled && message.kind() != MsgDisable) continue;
      if (drop_type >= 0 && !message.broadcast() && message.kind() == drop_type) begin
        messages_dropped++;
        continue;
      end
      if (drop_messages > 0 && !message.broadcast()) begin
        drop_messages--;
        messages_dropped++;
        continue;
      end
      if (!message.broadcast() && !take_sequence(message)) continue;
      messages.push_back(message);
      if (activation) take_ranging(message);
    end
  endfunction

  // Sequence rules of a unicast message; returns 1 when it is delivered
  function bit take_sequence(cw_ds_message message);
    bit restart = message.body[CW_MSG_FLAGS_BYTE][0];
    bit [7:0] seq = message.seq();
    if (message.body[CW_MSG_FLAGS_BYTE][7:1] != 0)
      error($sformatf("message flags 0x%02h", message.body[CW_MSG_FLAGS_BYTE]));
    if (restart && !ack_valid || restart && seq != ack_seq) begin
      ack_seq = seq;
      ack_valid = 1;
      return 1;
    end
    if (!ack_valid) begin
      ignored++;
      return 0;
    end
    if (seq == ack_seq) begin
      duplicates++;
      return 0;
    end
    if (seq == ack_seq + 8'd1) begin
      ack_seq = seq;
      return 1;
    end
    error($sformatf("message sequence %0d after %0d", seq, ack_seq));
    return 0;
  endfunction

  function void take_ranging(cw_ds_message message);
    case (message.kind())
      MsgParameters: begin
        teqd = message.body[4];
        parameters_seen = 1;
        parameters_frame = message.frame;
      end
      MsgAssign:
      if (message.field64(4) == serial && onu_id == Unassigned && drop_assigns > 0) begin
        assign_ids.push_back(message.body[12]);
        drop_assigns--;
      end else if (message.field64(4) == serial && onu_id == Unassigned) begin
        assign_ids.push_back(message.body[12]);
        onu_id = message.body[12];
        assignments++;
        ack_valid = 0;
        if (id_alloc_base >= 0) begin
          add_alloc(id_alloc_base + onu_id, id_us_port_base + onu_id);
          own_port(id_ds_port_base + onu_id);
        end
        if (verbose) $display("%s: assigned ONU ID %0d in frame %0d", name, onu_id, message.frame);
      end
      MsgEqd: begin
        eqd_bits.push_back(message.field32(4));
        eqd_from.push_back(message.frame + 1);
        eqd_messages++;
        if (verbose)
          $display("%s: delay %0d bits from upstream frame %0d (round trip %0d)", name,
                   message.field32(4), message.frame + 1, rtt_bits);
      end
      MsgDeactivate: begin
        if (verbose) $display("%s: deactivated in frame %0d", name, message.frame);
        forget_id_alloc();
        onu_id = Unassigned;
        ack_valid = 0;
        eqd_bits.delete();
        eqd_from.delete();
        deactivations++;
      end
      MsgDisable:
      if (message.field64(4) == serial) begin
        disabled = message.body[12] == 1;
        if (disabled) begin
          forget_id_alloc();
          onu_id = Unassigned;
          eqd_bits.delete();
          eqd_from.delete();
        end
      end
      default: ;
    endcase
  endfunction

  // A window opens with a map that has quiet structures after more than
  // three maps without. Each ranging window needs its own parameters message
  // on the line after the previous window and before its first map.
  function void note_window(longint unsigned frame);
    if (!window_seen || frame > last_quiet_map + 3) begin
      windows++;
      if (!parameters_seen || parameters_frame >= frame
          || window_seen && parameters_frame <= window_frame)
        windows_unannounced++;
      window_seen  = 1;
      window_frame = frame;
    end
    last_quiet_map = frame;
  endfunction

  // The first quiet structure of our rate in a map opens a window; we answer
  // once and then leave the next three maps alone.
  function void take_quiet(longint unsigned frame, cw_map_entry entry, longint unsigned cycle);
    bit first = !quiet_seen;
    if (entry.rate != rate) return;
    quiet_seen = 1;
    if (!first || !activation || onu_id != Unassigned || disabled || teqd < 0) return;
    if (responses_sent != 0 && frame <= quiet_ignore_until) return;
    quiet_ignore_until = frame + 3;
    send_response(frame, entry.start, cycle);
  endfunction

  // One shortened codeword of 32 information bytes with the discovery
  // delimiter, its first bit D + RTT bits after the window's first unit,
  // where RTT is the round trip of that frame, drift included.
  // The scrambler starts from frame 0 and unit 0, since the ONU cannot know
  // which sub-window the response will land in.
  function void send_response(longint unsigned frame, int unsigned start, longint unsigned cycle);
    cw_line_burst burst = new;
    u8 info[] = new[32];
    u8 parity[];
    u8 line[];
    bit [57:0] scrambler = {24'd0, 17'd0, CW_SCR_US_FILL};
    int delay = forced_delay >= 0 ? forced_delay : $urandom_range(max_delay_bits, 0);
    int coded = 32 + CW_PARITY_BYTES;
    longint trip = round_trip(frame);
    if (forced_position >= 0) delay = int'(forced_position - longint'(start) * bits_per_unit() - trip);
    forced_position = -1;
    forced_delay = -1;
    foreach (info[i]) info[i] = 0;
    for (int i = 0; i < 8; i++) info[i] = serial[63-8*i-:8];
    for (int i = 0; i < 4; i++) info[8+i] = delay[31-8*i-:8];
    info[12] = rate;
    cw_ldpc::parity(info, 0, 32, parity);
    line = new[preamble_bytes + 8 + coded];
    for (int i = 0; i < preamble_bytes; i++) line[i] = CW_PREAMBLE_BYTE;
    for (int i = 0; i < 8; i++) line[preamble_bytes+i] = CW_DELIM_DISCOVERY[63-8*i-:8];
    begin
      u8 fec[] = new[coded];
      for (int i = 0; i < 32; i++) fec[i] = info[i];
      for (int i = 0; i < CW_PARITY_BYTES; i++) fec[32+i] = parity[i];
      if (dump != null) dump.write(fec, 0, 32, "us");
      foreach (fec[i]) line[preamble_bytes+8+i] = fec[i] ^ cw_util::scramble_byte(scrambler);
    end
    burst.onu = onu_id;
    burst.frame = frame;
    burst.start = start;
    burst.rate = rate;
    burst.discovery = 1;
    burst.length = coded;
    burst.bits = 8 * line.size();
    burst.samples = new[burst.bits];
    for (int i = 0; i < burst.bits; i++) burst.samples[i] = line[i/8][7-i%8] ? 8'h0f : 8'h07;
    burst.cw_first.push_back(0);
    burst.cw_info.push_back(32);
    burst.offset_bits = delay + int'(trip);
    burst.abs_first_bit = (longint'(frame) * CW_US_UNITS_PER_FRAME + longint'(start))
        * bits_per_unit() + delay + trip - 8 * preamble_bytes;
    burst.info_bytes = 32;
    responses_sent++;
    response_delays.push_back(delay);
    response_round_trips.push_back(trip);
    if (verbose)
      $display("%s: response to the quiet window at frame %0d unit %0d, delay %0d bits", name,
               frame, start, delay);
    if (rx != null) rx.place(this, burst, null, cycle);
  endfunction

  // Payload of our own port IDs under a key: the ONU holds the same slots
  // as the block
  function int ds_decrypt(longint unsigned frame, bit [1:0] key, bit [11:0] port, ref u8 tc[],
                          input int first, input int last);
    bit [63:0] header = cw_util::get_u64(tc, first - 8);
    if (!port_owned.exists(port)) return 2;
    ds_key_seen[frame] = key;
    if (first == 16 + 8 * parser.map_count + CW_MSG_BYTES * parser.msg_count
        && !header[CW_EH_FIRST])
      ds_continued[frame] = key;
    if (!key_set[key[0]] || keystream == null) return 0;
    keystream.apply("ds", keys[key[0]], 0, frame, 0, tc, first, last, 0, $sformatf("ds/%0d", frame
                    ));
    ds_decrypted++;
    return 1;
  endfunction

  function bit [1:0] us_key(longint unsigned frame);
    bit slot = frame >= us_switch_frame ? !us_slot : us_slot;
    return slot ? CW_KEY_SLOT1 : CW_KEY_SLOT0;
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

  // A burst header, with flips bit errors that the HEC cannot correct. Two
  // flipped bits can look like a third single-bit error, so pairs are tried
  // until the receiver's check rejects the header.
  function bit [63:0] header_struct(bit [50:0] fields, int flips);
    bit [63:0] value = cw_util::make_struct(fields);
    bit [63:0] flipped;
    bit corrected;
    if (flips == 0) return value;
    for (int shift = 0; shift < 64; shift++) begin
      flipped = value;
      for (int e = 0; e < flips; e++) flipped[(20 + shift + 17 * e) % 64] ^= 1'b1;
      begin
        bit [63:0] checked = flipped;
        if (!cw_util::check_struct(checked, corrected)) return flipped;
      end
    end
    error($sformatf("no pattern of %0d bit errors defeats the burst header HEC", flips));
    return value;
  endfunction

  // Fill an allocation with fragments of its queue, then idle filler
  function void fill(cw_alloc_queue queue, int room, ref u8_q info, ref cw_fragment_place places[$],
                     input int alloc_index, input bit hold = 0);
    while (!hold && room >= 16 && queue.frames.size() != 0) begin
      cw_eth_frame frame = queue.frames[0];
      int left = frame.data.size() - queue.head_offset;
      int take = left < room - 8 ? left : room - 8;
      bit first = queue.head_offset == 0;
      bit last = take == left;
      cw_fragment_place place = new;
      bit [1:0] key = CW_KEY_CLEAR;
      bit [50:0] fields;
      if (crypt_port.exists(frame.port)) begin
        key = us_key(burst_frame);
        if (!key_set[key[0]]) key = CW_KEY_CLEAR;
      end
      fields = {take[13:0], frame.port, first, last, key, 1'b0, 20'd0};
      cw_util::push_u64(info, cw_util::make_struct(fields));
      if (key != CW_KEY_CLEAR) begin
        if (!first && burst_frame == us_switch_frame) us_continued_at_switch++;
        crypt_first.push_back(info.size());
        crypt_last.push_back(info.size() + cw_util::round_up8(take));
        us_key_used[burst_frame] = key;
      end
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
    cw_up_message up_message;
    bit send_ack = ack_valid;

    // burst header and message slot
    if (send_ack && drop_acks > 0) begin
      drop_acks--;
      acks_dropped++;
      send_ack = 0;
    end
    fields = {onu_id[7:0], ack_seq, send_ack, up_queue.size() != 0, 33'd0};
    if (fault != null && fault.header_onu >= 0) fields[50:43] = fault.header_onu;
    cw_util::push_u64(info, header_struct(fields, fault != null ? fault.header_errors : 0));
    if (group[0].msg) begin
      if (up_queue.size() != 0) begin
        up_message = up_queue.pop_front();
        up_message.body[CW_MSG_ONU_BYTE] = onu_id[7:0];
        up_message.frame = frame;
        up_message.onu = onu_id;
        up_message.sent = 1;
        foreach (up_message.body[i]) info.push_back(up_message.body[i]);
        up_sent.push_back(up_message);
      end else begin
        info.push_back(onu_id[7:0]);
        repeat (CW_MSG_BYTES - 1) info.push_back(0);
      end
    end
    burst.ranging = group[0].ranging;
    if (burst.ranging) begin
      ranging_bursts++;
      if (verbose)
        $display("%s: ranging burst in frame %0d at unit %0d, %0d bits off", name, frame,
                 group[0].start, arrival_offset(frame));
    end
    burst_frame = frame;
    crypt_first.delete();
    crypt_last.delete();

    // allocations in map order; a ranging burst has none
    foreach (group[g]) begin
      cw_alloc_queue queue;
      int header_at = info.size();
      longint report;
      if (burst.ranging) break;
      if (!allocs.exists(group[g].alloc)) begin
        error($sformatf(
              "burst of frame %0d holds allocation %0d of another ONU", frame, group[g].alloc));
        return;
      end
      queue = allocs[group[g].alloc];
      alloc_start.push_back(header_at);
      repeat (8) info.push_back(0);
      fill(queue, 8 * group[g].size, info, burst.places, g, fault != null && fault.hold_payload);
      burst.alloc_end.push_back(info.size());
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
    cover_pad = pad;

    // codewords, scrambled
    info_da = new[info.size()];
    foreach (info[i]) info_da[i] = info[i];
    foreach (crypt_first[i]) begin
      keystream.apply("us", keys[us_key(frame) == CW_KEY_SLOT1], 1, frame, group[0].start, info_da,
                      crypt_first[i], crypt_last[i], 0, $sformatf(
                      "us/%0d/%0d/%0d", onu_id, frame, group[0].start));
      us_encrypted++;
    end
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
      cover_delimiter_errors = 0;
      if (fault != null) begin
        for (int e = 0; e < fault.delimiter_errors; e++) begin
          int bit_index = 8 * preamble_bytes + (e * 23 + 5) % 64;
          burst.samples[bit_index] ^= 8'h08;
        end
        cover_delimiter_errors = fault.delimiter_errors;
      end
      burst_cover.sample();
      if (cover_delimiter_errors == 8) delimiter_limit_bursts++;
    end

    // A burst past the aligner's late threshold may be lost or errored
    offset_bits = arrival_offset(frame);
    burst.offset_bits = offset_bits;
    if (offset_bits > late_threshold_bits || offset_bits < -late_threshold_bits) burst.late = 1;
    burst.abs_first_bit = (longint'(frame) * CW_US_UNITS_PER_FRAME + longint'(group[0].start))
        * 8 * unit_bytes - 8 * (preamble_bytes + 8) + longint'(offset_bits);
    if (fault != null) begin
      burst.missing = fault.missing;
      burst.abs_first_bit += fault.late_bits;
      burst.late = fault.late_bits != 0;
      burst.lost = fault.expect_loss;
    end
    burst.alloc_start = alloc_start;
    burst.info_bytes  = info.size();
    if (rx != null) rx.place(this, burst, fault, cycle);
    if (up_message != null)
      up_message.lost = burst.missing || burst.late || burst.lost || burst.uncorrectable
          || fault != null && fault.bad_header();
    bursts_sent++;
    if (shortest_burst == 0 || length < shortest_burst) shortest_burst = length;
  endfunction
endclass
