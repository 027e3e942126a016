// Framer testbench: transactions and the reference checks of the line format
package dsf_tb_pkg;

  localparam int TC_LANES = 82448;
  localparam int TC_WORDS = 20612;
  localparam int PHY_FRAME_BYTES = 781250;
  localparam int PSBD_BYTES = 34;
  localparam logic [79:0] SYNC_PATTERN = 80'h5a3c_f0e1_96c3_0f87_a55a;

  // CRC-13 by long division, g(x) = x^13 + x^4 + x^3 + x + 1
  function automatic logic [12:0] hec_remainder(logic [63:0] word);
    logic [63:0] value = word;
    for (int position = 63; position >= 13; position--) begin
      if (value[position]) value ^= 64'h201b << (position - 13);
    end
    return value[12:0];
  endfunction

  function automatic logic [63:0] with_hec(logic [50:0] fields);
    return {fields, hec_remainder({fields, 13'd0})};
  endfunction

  function automatic bit hec_ok(logic [63:0] word);
    return hec_remainder(word) == 13'd0;
  endfunction

  // lane of the bus (byte 0 lowest) to structure (first byte highest)
  function automatic logic [63:0] lane_to_struct(logic [63:0] lane);
    logic [63:0] value;
    for (int index = 0; index < 8; index++) value[8*(7-index)+:8] = lane[8*index+:8];
    return value;
  endfunction

  // Byte-wise scrambler. History bit j is the sequence bit j + 1 steps back,
  // so the next eight bits only need taps 57..50 and 38..31.
  class dsf_scrambler;
    logic [57:0] history;

    function void seed(logic [50:0] frame);
      history = {frame, 7'h7f};
    endfunction

    function logic [7:0] next_byte();
      logic [7:0] stream = 8'((history >> 50) ^ (history >> 31));
      history = {history[49:0], stream};
      return stream;
    endfunction
  endclass

  class dsf_frame_item;
    rand int unsigned length;
    rand bit [11:0] port;
    rand bit [7:0] onu;
    rand bit crypt;
    int onu_count = 128;
    int index;
    bit idle_before;
    byte unsigned data[];

    constraint c_length {
      length dist {
        [  64 :  127] :/ 30,
        [ 128 : 1600] :/ 30,
        [1601 : 9600] :/ 40
      };
    }
    constraint c_onu {onu < onu_count;}

    function void post_randomize();
      data = new[length];
      foreach (data[i]) data[i] = 8'($urandom);
    endfunction
  endclass

  class dsf_map_item;
    rand int unsigned size;
    int capacity = 2048;
    logic [63:0] entries[];

    constraint c_size {
      size dist {
        0 := 10,
        [1 : 40] :/ 70,
        [41 : capacity] :/ 20
      };
      size <= capacity;
    }

    function void post_randomize();
      entries = new[size];
      foreach (entries[i]) entries[i] = with_hec({$urandom, 19'($urandom)});
    endfunction
  endclass

  // Reference of the TC frame, built from the frames, maps and messages that
  // were offered, and compared lane by lane with what the builder produced.
  class dsf_build_scoreboard;
    dsf_frame_item frames[$];
    dsf_map_item maps[$];
    logic [383:0] messages[$];
    bit crypt_enable;
    bit [255:0] key_slot_of[int];
    bit idle_seen_now;
    int passed;
    int failed;
    int frames_done;
    int fragments;
    int idle_items;
    int end_fills;
    int resumes_inside_beat;
    int short_cuts[4];
    longint idle_bytes;

    // the frame being carried over a TC frame boundary
    dsf_frame_item open_frame;
    int open_offset;

    // a reset drops everything offered so far, and frame numbers start again
    function void restart();
      frames.delete();
      maps.delete();
      messages.delete();
      open_frame = null;
      open_offset = 0;
      idle_seen_now = 0;
      idle_bytes = 0;
    endfunction

    // the slot vector a TC frame sampled: the latest switch at or before it
    function bit [255:0] key_slot_for(int frame_number);
      for (int number = frame_number; number >= 0; number--) begin
        if (key_slot_of.exists(number)) return key_slot_of[number];
      end
      return 0;
    endfunction

    function void check(bit condition, string what);
      if (condition) passed++;
      else begin
        failed++;
        if (failed <= 20) $display("MISMATCH %s", what);
      end
    endfunction

    function void check_frame(int frame_number, logic [63:0] lanes[], bit crypt_lane[],
                              logic [7:0] block_onu[], bit block_key[]);
      logic [63:0] header;
      dsf_map_item map;
      int position;
      int map_count;
      int msg_count;
      bit expect_crypt[];
      bit [255:0] key_slot = key_slot_for(frame_number);

      expect_crypt = new[TC_LANES];
      header = lane_to_struct(lanes[0]);
      check(hec_ok(header), $sformatf("frame %0d TC header HEC", frame_number));
      check(header[26:13] == 0, $sformatf("frame %0d TC header reserved", frame_number));
      check(header[42:27] == 16'(frame_number), $sformatf(
            "frame %0d TC header frame %0h", frame_number, header[42:27]));

      // map partition
      map = maps.pop_front();
      map_count = header[63:51];
      check(map_count == map.size, $sformatf(
            "frame %0d map count %0d, expected %0d", frame_number, map_count, map.size));
      position = 1;
      for (int index = 0; index < map.size && index < map_count; index++) begin
        check(lane_to_struct(lanes[position]) == map.entries[index], $sformatf(
              "frame %0d map structure %0d", frame_number, index));
        position++;
      end

      // message partition
      msg_count = header[50:43];
      check(msg_count <= messages.size(), $sformatf(
            "frame %0d msg count %0d, %0d offered", frame_number, msg_count, messages.size()));
      for (int index = 0; index < msg_count && messages.size() > 0; index++) begin
        logic [383:0] message = messages.pop_front();
        for (int lane = 0; lane < 6; lane++) begin
          check(lanes[position] == message[64*lane+:64], $sformatf(
                "frame %0d message %0d lane %0d", frame_number, index, lane));
          position++;
        end
      end

      // payload partition
      while (position < TC_LANES) begin
        int remaining = TC_LANES - position;
        int length;
        logic [63:0] item = lane_to_struct(lanes[position]);
        check(hec_ok(item), $sformatf("frame %0d lane %0d encapsulation HEC", frame_number, position
              ));
        check(item[32:13] == 0, $sformatf("frame %0d lane %0d reserved bits", frame_number, position
              ));
        length = item[63:50];
        if (remaining == 1 || item[33]) begin
          // idle filler
          check(item[33], $sformatf(
                "frame %0d lane %0d: one lane left but not idle", frame_number, position));
          check(length % 8 == 0 && length <= 8 * (remaining - 1), $sformatf(
                "frame %0d lane %0d idle length %0d, %0d lanes left",
                frame_number,
                position,
                length,
                remaining
                ));
          if (remaining == 1) end_fills++;
          if (remaining > 1) begin
            bit allowed = (open_frame == null) &&
                ((frames.size() > 0) ? frames[0].idle_before : idle_seen_now);
            check(allowed, $sformatf(
                  "frame %0d lane %0d idle while a frame was due", frame_number, position));
          end
          idle_items++;
          idle_bytes += 8 + length;
          position++;
          for (int lane = 0; lane < length / 8 && position < TC_LANES; lane++) begin
            check(lanes[position] == 0, $sformatf(
                  "frame %0d lane %0d idle filler not zero", frame_number, position));
            position++;
          end
        end else begin
          dsf_frame_item frame;
          bit first;
          int bytes_left;
          int expected_length;
          bit fits;
          logic [1:0] expected_key;
          if (open_frame != null) begin
            frame = open_frame;
            first = 0;
            if (open_offset % 32 != 0) resumes_inside_beat++;
          end else begin
            if (frames.size() == 0) begin
              check(0, $sformatf(
                    "frame %0d lane %0d frame header with no frame offered", frame_number, position
                    ));
              return;
            end
            frame = frames.pop_front();
            open_offset = 0;
            first = 1;
          end
          bytes_left = frame.length - open_offset;
          fits = bytes_left <= 8 * (remaining - 1);
          expected_length = fits ? bytes_left : 8 * (remaining - 1);
          expected_key = (crypt_enable && frame.crypt) ? {1'b1, key_slot[frame.onu]} : 2'b00;
          check(
              length == expected_length && item[49:38] == frame.port && item[37] == first &&
                item[36] == fits && item[35:34] == expected_key,
              $sformatf(
              "frame %0d lane %0d header of frame %0d: len %0d port %0h first %0b last %0b key %0b, expected %0d %0h %0b %0b %0b",
              frame_number,
              position,
              frame.index,
              length,
              item[49:38],
              item[37],
              item[36],
              item[35:34],
              expected_length,
              frame.port,
              first,
              fits,
              expected_key
              ));
          position++;
          for (int lane = 0; lane < (expected_length + 7) / 8; lane++) begin
            logic [63:0] expected = 0;
            for (int index = 0; index < 8; index++) begin
              int offset = open_offset + 8 * lane + index;
              if (8 * lane + index < expected_length) expected[8*index+:8] = frame.data[offset];
            end
            check(lanes[position] == expected, $sformatf(
                  "frame %0d lane %0d payload of frame %0d lane %0d: %016h, expected %016h",
                  frame_number,
                  position,
                  frame.index,
                  lane,
                  lanes[position],
                  expected
                  ));
            expect_crypt[position] = crypt_enable && frame.crypt;
            if (expect_crypt[position]) begin
              check(
                  block_onu[position/2] == frame.onu && block_key[position/2] ==
                    key_slot[frame.onu],
                  $sformatf("frame %0d lane %0d block sideband", frame_number, position));
            end
            position++;
          end
          if (fits) begin
            open_frame = null;
            frames_done++;
          end else begin
            open_frame = frame;
            open_offset += expected_length;
            fragments++;
            if (expected_length < 32) short_cuts[expected_length/8]++;
          end
        end
      end
      check(position == TC_LANES, $sformatf(
            "frame %0d items overrun the frame end: %0d", frame_number, position));
      for (int lane = 0; lane < TC_LANES; lane++) begin
        if (crypt_lane[lane] != expect_crypt[lane]) begin
          check(0, $sformatf(
                "frame %0d lane %0d crypt mark %0b", frame_number, lane, crypt_lane[lane]));
          break;
        end
      end
      passed++;
    endfunction
  endclass

endpackage
