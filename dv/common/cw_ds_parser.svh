// Downstream line parser of one ONU: PSBd, descrambler, codewords, TC frame

typedef class cw_onu;
typedef class cw_map_check;

class cw_map_entry;
  bit [11:0] alloc;
  bit burst;
  bit msg;
  bit quiet;
  bit ranging;
  int unsigned start;
  int unsigned size;
  bit rate;

  // quiet structures only, 0 elsewhere
  localparam int RateBit = 13;
endclass

// A downstream message as it left on the line
class cw_line_message;
  longint unsigned frame;
  longint unsigned cycle;
  u8 body[CW_MSG_BYTES];
endclass

class cw_ds_parser;
  string name;
  cw_onu owner;
  cw_cw_dump dump;
  bit local_check = 1;
  cw_map_check map_check;
  cw_onu map_listeners[$];

  // ONUs that share this parser's messages as well as its maps, and a log of
  // every message, kept only when a test asks for it
  cw_onu message_listeners[$];
  bit keep_messages;
  cw_line_message line_messages[$];

  // the most recent map, for tests that place responses by it
  cw_map_entry last_map[$];
  longint unsigned last_map_frame;

  // line state
  localparam int FrameBytes = CW_PHY_FRAME_BYTES;
  bit [79:0] sync_window;
  bit locked;
  int payload_offset;
  bit [31:0] pon_id;
  bit [7:0] profile;
  longint unsigned hunted_bytes;
  int position;
  u8 psbd[CW_PSBD_BYTES];
  bit [57:0] scrambler;
  u8 cw_buffer[];
  int cw_fill;
  int cw_index;
  u8 tc[];
  int tc_fill;

  // TC parse state
  bit header_done;
  bit map_done;
  int map_count;
  int msg_count;
  longint unsigned frame_counter;
  longint unsigned expected_counter;
  bit counter_known;
  longint unsigned frame_start_cycle;

  // per-port reassembly
  cw_eth_frame partial[int];

  // results
  int unsigned frames_seen;
  int unsigned errors;
  int unsigned codewords;
  int unsigned codeword_failures;
  int unsigned hec_corrected;
  longint unsigned idle_bytes;
  longint unsigned payload_bytes;
  longint unsigned payload_bytes_frame;
  longint unsigned idle_bytes_frame;
  int unsigned frames_delivered;
  int unsigned messages;

  function new(string parser_name, cw_onu parser_owner);
    name = parser_name;
    owner = parser_owner;
    cw_buffer = new[CW_CW_BYTES];
    tc = new[CW_TC_FRAME_BYTES];
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("%s: %s", name, text);
  endfunction

  // Idle headers of length 0 in the last lane of a TC frame right after the
  // last fragment of a frame, where no fragment could be cut
  int unsigned last_lane_idles;
  longint unsigned last_lane_idle_frame;
  bit previous_last;

  function void reset();
    frames_seen = 0;
    hunted_bytes = 0;
    locked = 0;
    sync_window = '0;
    counter_known = 0;
    partial.delete();
  endfunction

  function void put_word(bit [159:0] word, longint unsigned cycle);
    for (int i = 0; i < CW_SER_BYTES; i++) put_byte(word[8*i+:8], cycle);
  endfunction

  function void put_byte(u8 value, longint unsigned cycle);
    if (!locked) begin
      sync_window = {sync_window[71:0], value};
      hunted_bytes++;
      if (sync_window == CW_PSYNC) begin
        // frame 0 begins with the first word the serializer takes
        if (!counter_known && hunted_bytes != CW_PSYNC_BYTES)
          error($sformatf("first PSBd starts %0d bytes into the line", hunted_bytes - 10));
        locked   = 1;
        position = CW_PSYNC_BYTES;
        for (int i = 0; i < CW_PSYNC_BYTES; i++) psbd[i] = CW_PSYNC[79-8*i-:8];
        frame_start_cycle = cycle;
      end
      return;
    end

    if (position < CW_PSBD_BYTES) begin
      psbd[position] = value;
      if (position < CW_PSYNC_BYTES && value != CW_PSYNC[79-8*position-:8]) begin
        error($sformatf("sync pattern broken at byte %0d after frame %0d", position, frame_counter
              ));
        locked = 0;
        sync_window = '0;
        return;
      end
      position++;
      if (position == CW_PSBD_BYTES) begin_frame(cycle);
      return;
    end

    cw_buffer[cw_fill++] = value ^ cw_util::scramble_byte(scrambler);
    position++;
    if (cw_fill == cw_length(cw_index)) end_codeword(cycle);
    if (position == FrameBytes) begin
      end_frame(cycle);
      position = 0;
    end
  endfunction

  function int cw_length(int index);
    return index < CW_TC_FULL_CWS ? CW_CW_BYTES : CW_SHORT_INFO_BYTES + CW_PARITY_BYTES;
  endfunction

  function void begin_frame(longint unsigned cycle);
    bit [63:0] value[3];
    bit corrected;
    u8 psbd_da[] = new[CW_PSBD_BYTES];
    foreach (psbd[i]) psbd_da[i] = psbd[i];
    for (int i = 0; i < 3; i++) begin
      value[i] = cw_util::get_u64(psbd_da, CW_PSYNC_BYTES + 8 * i);
      if (cw_util::syndrome(value[i]) != 0) error($sformatf("PSBd structure %0d HEC bad", i));
    end
    frame_counter = value[0][63:13];
    if (counter_known && frame_counter != expected_counter)
      error($sformatf("frame counter %0d, expected %0d", frame_counter, expected_counter));
    if (!counter_known && frame_counter != 0)
      error($sformatf("first frame counter %0d, expected 0", frame_counter));
    counter_known = 1;
    expected_counter = frame_counter + 1;
    if (value[1][31:13] != 0) error("PON ID structure reserved bits set");
    pon_id  = value[1][63:32];
    profile = value[2][63:56];
    if (value[2][55:13] != 0) error("operation structure reserved bits set");
    scrambler = {frame_counter[50:0], CW_SCR_DS_FILL};
    cw_fill = 0;
    cw_index = 0;
    tc_fill = 0;
    header_done = 0;
    payload_offset = -1;
    map_done = 0;
    frame_start_cycle = cycle;
  endfunction

  function void end_codeword(longint unsigned cycle);
    int info = cw_index < CW_TC_FULL_CWS ? CW_INFO_BYTES : CW_SHORT_INFO_BYTES;
    codewords++;
    if (dump != null) dump.write(cw_buffer, 0, info, "ds");
    if (local_check && !cw_ldpc::check(cw_buffer, 0, info)) begin
      codeword_failures++;
      error($sformatf("codeword %0d of frame %0d fails the parity check", cw_index, frame_counter));
    end
    for (int i = 0; i < info; i++) tc[tc_fill++] = cw_buffer[i];
    cw_fill = 0;
    cw_index++;
    parse_head(cycle);
    parse_payload(cycle);
  endfunction

  // The map is handed over as soon as its codewords are in, as an ONU would.
  function void parse_head(longint unsigned cycle);
    bit [63:0] value;
    bit corrected;
    if (!header_done && tc_fill >= 8) begin
      value = cw_util::get_u64(tc, 0);
      if (!cw_util::check_struct(value, corrected)) error("TC header HEC bad");
      if (corrected) hec_corrected++;
      map_count = value[CW_TCH_MAP_COUNT_HI:CW_TCH_MAP_COUNT_LO];
      msg_count = value[CW_TCH_MSG_COUNT_HI:CW_TCH_MSG_COUNT_LO];
      if (value[CW_TCH_FRAME_HI:CW_TCH_FRAME_LO] != frame_counter[15:0])
        error($sformatf(
              "TC header frame %0d in PHY frame %0d",
              value[CW_TCH_FRAME_HI:CW_TCH_FRAME_LO],
              frame_counter
              ));
      if (value[26:13] != 0) error("TC header reserved bits set");
      header_done = 1;
    end
    if (header_done && !map_done && tc_fill >= 8 + 8 * map_count) begin
      cw_map_entry map[$];
      for (int i = 0; i < map_count; i++) begin
        cw_map_entry entry = new;
        value = cw_util::get_u64(tc, 8 + 8 * i);
        if (!cw_util::check_struct(value, corrected))
          error($sformatf("map structure %0d HEC bad", i));
        if (corrected) hec_corrected++;
        entry.alloc = value[CW_AS_ALLOC_HI:CW_AS_ALLOC_LO];
        entry.burst = value[CW_AS_BURST];
        entry.msg = value[CW_AS_MSG];
        entry.quiet = value[CW_AS_QUIET];
        entry.ranging = value[CW_AS_RANGING];
        entry.start = value[CW_AS_START_HI:CW_AS_START_LO];
        entry.size = value[CW_AS_SIZE_HI:CW_AS_SIZE_LO];
        entry.rate = value[cw_map_entry::RateBit];
        if (entry.rate && !entry.quiet) error($sformatf("map structure %0d: rate bit set", i));
        map.push_back(entry);
      end
      map_done = 1;
      if (map_check != null) begin
        map_check.take(frame_counter, map);
        map_check.msg_counts.push_back(msg_count);
      end
      last_map = map;
      last_map_frame = frame_counter;
      if (owner != null) owner.take_map(frame_counter, map, cycle);
      foreach (map_listeners[i]) map_listeners[i].take_map(frame_counter, map, cycle);
    end
  endfunction

  // Items are parsed as soon as their bytes are in, so frames reach the
  // scoreboard at about their line time.
  function void parse_payload(longint unsigned cycle);
    if (!map_done) return;
    if (payload_offset < 0) begin
      if (tc_fill < 8 + 8 * map_count + CW_MSG_BYTES * msg_count) return;
      if (owner != null) owner.take_messages(frame_counter, tc, 8 + 8 * map_count, msg_count, cycle);
      foreach (message_listeners[i])
        message_listeners[i].take_messages(frame_counter, tc, 8 + 8 * map_count, msg_count, cycle);
      if (keep_messages)
        for (int m = 0; m < msg_count; m++) begin
          cw_line_message message = new;
          message.frame = frame_counter;
          message.cycle = cycle;
          for (int i = 0; i < CW_MSG_BYTES; i++)
            message.body[i] = tc[8+8*map_count+CW_MSG_BYTES*m+i];
          line_messages.push_back(message);
        end
      payload_offset = 8 + 8 * map_count + CW_MSG_BYTES * msg_count;
      payload_bytes_frame = 0;
      idle_bytes_frame = 0;
    end
    while (payload_offset < CW_TC_FRAME_BYTES && payload_offset + 8 <= tc_fill) begin
      bit [63:0] value = cw_util::get_u64(tc, payload_offset);
      bit corrected;
      int length;
      if (cw_util::check_struct(value, corrected)) length = value[CW_EH_LEN_HI:CW_EH_LEN_LO];
      else length = 0;
      if (payload_offset + 8 + cw_util::round_up8(length) > tc_fill && tc_fill < CW_TC_FRAME_BYTES)
        break;
      payload_offset = parse_encapsulation(payload_offset, cycle);
    end
  endfunction

  function void end_frame(longint unsigned cycle);
    if (cw_index != CW_TC_FULL_CWS + 1 || tc_fill != CW_TC_FRAME_BYTES)
      error($sformatf("frame %0d ended with %0d codewords", frame_counter, cw_index));
    frames_seen++;
    messages += msg_count;
    parse_payload(cycle);
    if (owner != null) owner.frame_done(this, frame_counter, cycle);
  endfunction

  // One encapsulated frame or fragment; returns the next offset
  function int parse_encapsulation(int offset, longint unsigned cycle);
    bit [63:0] value = cw_util::get_u64(tc, offset);
    bit corrected;
    int length;
    bit [11:0] port;
    int room = CW_TC_FRAME_BYTES - offset - 8;
    int clear = 1;
    if (!cw_util::check_struct(value, corrected)) begin
      error($sformatf(
            "encapsulation header HEC bad at TC byte %0d of frame %0d", offset, frame_counter));
      return CW_TC_FRAME_BYTES;
    end
    if (corrected) hec_corrected++;
    length = value[CW_EH_LEN_HI:CW_EH_LEN_LO];
    port   = value[CW_EH_PORT_HI:CW_EH_PORT_LO];
    if (value[32:13] != 0) error("encapsulation reserved bits set");
    if (length > room) begin
      error($sformatf("encapsulation length %0d over the %0d bytes left", length, room));
      return CW_TC_FRAME_BYTES;
    end
    if (value[CW_EH_IDLE]) begin
      if (offset == CW_TC_FRAME_BYTES - 8 && length == 0 && previous_last) begin
        last_lane_idles++;
        last_lane_idle_frame = frame_counter;
      end
      previous_last = 0;
      idle_bytes += length + 8;
      idle_bytes_frame += length + 8;
      if (owner != null) owner.idle_seen(frame_counter, offset, length, cycle);
      return offset + 8 + cw_util::round_up8(length);
    end
    if (room >= 16 && length == 0) error("empty fragment");
    previous_last = value[CW_EH_LAST];
    // The port's own ONU decrypts; others leave the bytes alone
    if (value[CW_EH_KEY_HI:CW_EH_KEY_LO] != CW_KEY_CLEAR) begin
      clear = owner == null ? 0 : owner.ds_decrypt(
          frame_counter, value[CW_EH_KEY_HI:CW_EH_KEY_LO], port, tc, offset + 8,
          offset + 8 + cw_util::round_up8(length));
      if (clear == 0)
        error($sformatf(
              "port %0d sent with key index %0d, no key configured",
              port,
              value[CW_EH_KEY_HI:CW_EH_KEY_LO]
              ));
    end
    payload_bytes += length;
    payload_bytes_frame += length;
    if (clear == 1)
      for (int i = length; i < cw_util::round_up8(length); i++)
      if (tc[offset+8+i] != 0) error("nonzero pad byte");
    take_fragment(port, value[CW_EH_FIRST], value[CW_EH_LAST], offset + 8, length, cycle);
    return offset + 8 + cw_util::round_up8(length);
  endfunction

  function void take_fragment(bit [11:0] port, bit first, bit last, int offset, int length,
                              longint unsigned cycle);
    cw_eth_frame frame;
    int old;
    if (first) begin
      if (partial.exists(port))
        error($sformatf("port %0d: new first fragment on an open frame", port));
      frame = new;
      frame.port = port;
      frame.data = new[0];
      partial[port] = frame;
    end else if (!partial.exists(port)) begin
      error($sformatf("port %0d: continuation without a first fragment", port));
      return;
    end
    frame = partial[port];
    old = frame.data.size();
    frame.data = new[old + length] (frame.data);
    for (int i = 0; i < length; i++) frame.data[old+i] = tc[offset+i];
    if (last) begin
      partial.delete(port);
      frames_delivered++;
      if (owner != null) owner.ds_frame(frame, cycle);
      foreach (map_listeners[i]) map_listeners[i].ds_frame(frame, cycle);
    end
  endfunction
endclass
