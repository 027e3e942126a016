// TC frame builder testbench
module tb_dsf_build;
  import dsf_tb_pkg::*;

  parameter int ONU_COUNT = 128;
  parameter int ALLOC_COUNT = 1024;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 0;
  logic rst_n = 0;
  always #1.389 clk = ~clk;

  logic dsq_ds_valid;
  logic dsq_ds_ready;
  logic [255:0] dsq_ds_data;
  logic dsq_ds_last;
  logic [11:0] dsq_ds_port;
  logic [13:0] dsq_ds_length;
  logic [7:0] dsq_ds_onu;
  logic dsq_ds_crypt;
  logic dsq_backlog;
  logic bwa_map_valid;
  logic bwa_map_ready;
  logic [63:0] bwa_map_data;
  logic bwa_map_last;
  logic bwa_map_empty;
  logic msg_ds_valid;
  logic msg_ds_ready;
  logic [255:0] msg_ds_data;
  logic [7:0] msg_ds_count;
  logic [ONU_COUNT-1:0] aes_key_slot;
  logic dsf_crypt_enable;
  logic dsf_tc_valid;
  logic dsf_tc_ready;
  logic [255:0] dsf_tc_data;
  logic dsf_tc_first;
  logic dsf_tc_last;
  logic [50:0] dsf_tc_frame;
  logic [3:0] dsf_tc_crypt;
  logic [15:0] dsf_tc_onu;
  logic [1:0] dsf_tc_key;
  logic [2:0] dsf_idle_lanes;

  cw_dsf_build #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dsq_ds_valid    (dsq_ds_valid),
      .dsq_ds_ready    (dsq_ds_ready),
      .dsq_ds_data     (dsq_ds_data),
      .dsq_ds_last     (dsq_ds_last),
      .dsq_ds_port     (dsq_ds_port),
      .dsq_ds_length   (dsq_ds_length),
      .dsq_ds_onu      (dsq_ds_onu),
      .dsq_ds_crypt    (dsq_ds_crypt),
      .dsq_backlog     (dsq_backlog),
      .bwa_map_valid   (bwa_map_valid),
      .bwa_map_ready   (bwa_map_ready),
      .bwa_map_data    (bwa_map_data),
      .bwa_map_last    (bwa_map_last),
      .bwa_map_empty   (bwa_map_empty),
      .msg_ds_valid    (msg_ds_valid),
      .msg_ds_ready    (msg_ds_ready),
      .msg_ds_data     (msg_ds_data),
      .msg_ds_count    (msg_ds_count),
      .aes_key_slot    (aes_key_slot),
      .dsf_crypt_enable(dsf_crypt_enable),
      .dsf_tc_valid    (dsf_tc_valid),
      .dsf_tc_ready    (dsf_tc_ready),
      .dsf_tc_data     (dsf_tc_data),
      .dsf_tc_first    (dsf_tc_first),
      .dsf_tc_last     (dsf_tc_last),
      .dsf_tc_frame    (dsf_tc_frame),
      .dsf_tc_crypt    (dsf_tc_crypt),
      .dsf_tc_onu      (dsf_tc_onu),
      .dsf_tc_key      (dsf_tc_key),
      .dsf_idle_lanes  (dsf_idle_lanes)
  );

  dsf_build_scoreboard scoreboard;
  int tc_frames_wanted;
  int reset_at;
  int frame_count;
  int map_count;
  int cycle;
  int last_progress;
  longint idle_lanes_issued;

  // frame source: bursts of frames, some followed by a quiet spell without backlog
  dsf_frame_item pending[$];
  dsf_frame_item current;
  int beat;
  int quiet_cycles;
  bit idle_seen;

  function automatic dsf_frame_item new_frame();
    dsf_frame_item frame = new();
    frame.onu_count = ONU_COUNT;
    if (!frame.randomize()) $fatal(1, "frame randomize failed");
    frame.index = frame_count++;
    return frame;
  endfunction

  // Directed end of partition: with empty maps, no messages and a constant
  // backlog the lane position is known, so the frames of each TC frame are
  // sized to leave exactly end_lanes lanes. One lane must become the idle end
  // filler. With two or three lanes left the next frame is cut after one or
  // two payload lanes, and its rest opens the next payload partition.
  bit end_fill;
  int end_lanes;

  function automatic void plan_end_fill_frames();
    int carry = 0;
    for (int frame_number = 0; frame_number < tc_frames_wanted; frame_number++) begin
      int left = TC_LANES - 1 - carry;
      carry = 0;
      while (left > end_lanes) begin
        dsf_frame_item frame = new_frame();
        if (left - 1 - (int'(frame.length) + 7) / 8 < 1210) begin
          frame.length = (left - end_lanes - 1 <= 1200) ? 8 * (left - end_lanes - 1) : 4800;
          frame.post_randomize();
        end
        left -= 1 + (int'(frame.length) + 7) / 8;
        pending.push_back(frame);
      end
      if (end_lanes > 1) begin
        dsf_frame_item frame = new_frame();
        carry = 1 + (int'(frame.length) - 8 * (end_lanes - 1) + 7) / 8;
        pending.push_back(frame);
      end
    end
  endfunction

  function automatic logic [255:0] beat_data(dsf_frame_item frame, int number);
    logic [255:0] data;
    for (int index = 0; index < 32; index++) begin
      int offset = 32 * number + index;
      data[8*index+:8] = (offset < frame.length) ? frame.data[offset] : 8'($urandom);
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dsq_ds_valid <= 0;
      dsq_backlog  <= 0;
      current = null;
      beat = 0;
      idle_seen = 0;
      quiet_cycles = 0;
    end else begin
      if (!dsq_ds_valid && !dsq_backlog) idle_seen = 1;
      scoreboard.idle_seen_now = idle_seen;
      if (dsq_ds_valid && dsq_ds_ready) begin
        last_progress = cycle;
        if (beat == (current.length + 31) / 32 - 1) begin
          current = null;
          beat = 0;
        end else beat++;
      end

      // refill after the source has drained
      if (!end_fill && pending.size() == 0 && current == null) begin
        if (quiet_cycles > 0) quiet_cycles--;
        else begin
          automatic int burst = $urandom_range(10, 150);
          repeat (burst) pending.push_back(new_frame());
          quiet_cycles = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 2500) : 0;
        end
      end
      if (current == null && pending.size() > 0 && !(dsq_ds_valid && !dsq_ds_ready)) begin
        if ($urandom_range(0, 3) != 0) begin
          current = pending.pop_front();
          current.idle_before = idle_seen;
          idle_seen = 0;
          scoreboard.frames.push_back(current);
          beat = 0;
        end
      end

      if (dsq_ds_valid && !dsq_ds_ready) begin
        // hold
      end else if (current != null && $urandom_range(0, 9) != 0) begin
        dsq_ds_valid <= 1;
        dsq_ds_data <= beat_data(current, beat);
        dsq_ds_last <= beat == (current.length + 31) / 32 - 1;
        dsq_ds_port <= current.port;
        dsq_ds_length <= 14'(current.length);
        dsq_ds_onu <= current.onu;
        dsq_ds_crypt <= current.crypt;
      end else begin
        dsq_ds_valid <= 0;
        dsq_ds_data  <= {8{$urandom}};
      end
      dsq_backlog <= (current != null) || (pending.size() > 0);
    end
  end

  // Map source. A map chosen for a key switch holds its last beat until the
  // previous TC frame is out, so the builder waits at the frame start and
  // the new slot vector is known to reach exactly that frame's header.
  dsf_map_item map_now;
  int map_beat;
  int map_frame;
  bit map_switch;
  bit full_maps;
  bit key_switches;
  int switches_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      bwa_map_valid <= 0;
      map_now = null;
      map_beat = 0;
      map_count = 0;
      map_switch = 0;
    end else begin
      if (bwa_map_valid && bwa_map_ready) begin
        if (bwa_map_last) map_now = null;
        else map_beat++;
      end
      if (map_now == null && map_count < tc_frames_wanted + 2) begin
        map_now = new();
        map_now.capacity = 2 * ALLOC_COUNT;
        if (end_fill) map_now.entries = new[0];
        else if (!map_now.randomize()) $fatal(1, "map randomize failed");
        if (full_maps) begin
          map_now.size = map_now.capacity;
          map_now.post_randomize();
        end
        map_frame = map_count;
        map_count++;
        map_beat   = 0;
        map_switch = key_switches && map_frame > 0 && $urandom_range(0, 1) == 0;
        scoreboard.maps.push_back(map_now);
      end
      if (bwa_map_valid && !bwa_map_ready) begin
        // hold
      end else if (map_now != null && $urandom_range(
              0, 4
          ) != 0 && !(map_switch && (map_now.size == 0 || map_beat == map_now.size - 1) &&
                      tc_frames_seen < map_frame)) begin
        if (map_switch && (map_now.size == 0 || map_beat == map_now.size - 1)) begin
          automatic logic [ONU_COUNT-1:0] slots;
          for (int index = 0; index < ONU_COUNT; index++) slots[index] = $urandom_range(0, 1);
          aes_key_slot <= slots;
          scoreboard.key_slot_of[map_frame] = 256'(slots);
          map_switch = 0;
          switches_done++;
        end
        bwa_map_valid <= 1;
        bwa_map_empty <= map_now.size == 0;
        bwa_map_last  <= (map_now.size == 0) || (map_beat == map_now.size - 1);
        bwa_map_data  <= (map_now.size == 0) ? 64'd0 : map_now.entries[map_beat];
      end else begin
        bwa_map_valid <= 0;
      end
    end
  end

  // message source
  logic [383:0] msg_queue[$];
  int msg_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_ds_valid <= 0;
      msg_ds_count <= 0;
      msg_beat = 0;
      msg_queue.delete();
    end else begin
      if (msg_ds_valid && msg_ds_ready) begin
        if (msg_beat == 1) begin
          void'(msg_queue.pop_front());
          msg_beat = 0;
        end else msg_beat = 1;
      end
      if (!end_fill && $urandom_range(0, 5000) == 0) begin
        repeat ($urandom_range(
            1, 40
        )) begin
          automatic logic [383:0] message = {12{$urandom}};
          msg_queue.push_back(message);
          scoreboard.messages.push_back(message);
        end
      end
      if (msg_ds_valid && !msg_ds_ready) begin
        // hold
      end else if (msg_queue.size() > 0 && $urandom_range(0, 3) != 0) begin
        msg_ds_valid <= 1;
        msg_ds_data  <= (msg_beat == 0) ? msg_queue[0][255:0] : {128'd0, msg_queue[0][383:256]};
      end else begin
        msg_ds_valid <= 0;
      end
      msg_ds_count <= (msg_queue.size() > 255) ? 8'd255 : 8'(msg_queue.size() - msg_beat);
    end
  end

  // TC stream sink
  logic [63:0] lanes[];
  bit crypt_lane[];
  logic [7:0] block_onu[];
  bit block_key[];
  int word;
  int tc_frames_seen;
  bit saw_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      dsf_tc_ready <= 0;
      word = 0;
      tc_frames_seen = 0;
      idle_lanes_issued = 0;
      last_progress = cycle;
      scoreboard.restart();
      scoreboard.key_slot_of.delete();
      scoreboard.key_slot_of[0] = 256'(aes_key_slot);
    end else begin
      cycle++;
      idle_lanes_issued += dsf_idle_lanes;
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $display("watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
        scoreboard.failed++;
        finish_test();
      end
      if (dsf_tc_valid && dsf_tc_ready) begin
        last_progress = cycle;
        scoreboard.check(dsf_tc_first == (word == 0), $sformatf("first flag at word %0d", word));
        scoreboard.check(dsf_tc_last == (word == TC_WORDS - 1), $sformatf(
                         "last flag at word %0d", word));
        scoreboard.check(dsf_tc_frame == 51'(tc_frames_seen), $sformatf(
                         "frame sideband %0d", dsf_tc_frame));
        for (int lane = 0; lane < 4; lane++) begin
          lanes[4*word+lane] = dsf_tc_data[64*lane+:64];
          crypt_lane[4*word+lane] = dsf_tc_crypt[lane];
        end
        for (int block = 0; block < 2; block++) begin
          block_onu[2*word+block] = dsf_tc_onu[8*block+:8];
          block_key[2*word+block] = dsf_tc_key[block];
        end
        // A change in mid-frame must wait for the next TC frame's header,
        // which cannot have been built before this frame's first word is out.
        if (key_switches && word == 5000) begin
          automatic logic [ONU_COUNT-1:0] slots;
          for (int index = 0; index < ONU_COUNT; index++) slots[index] = $urandom_range(0, 1);
          aes_key_slot <= slots;
          scoreboard.key_slot_of[tc_frames_seen+1] = 256'(slots);
          switches_done++;
        end
        if (word == TC_WORDS - 1) begin
          scoreboard.check_frame(tc_frames_seen, lanes, crypt_lane, block_onu, block_key);
          tc_frames_seen++;
          word = 0;
          $display("TC frame %0d checked at cycle %0d: %0d frames, %0d fragments, %0d idle items",
                   tc_frames_seen - 1, cycle, scoreboard.frames_done, scoreboard.fragments,
                   scoreboard.idle_items);
          if (tc_frames_seen == tc_frames_wanted) finish_test();
        end else word++;
      end
      dsf_tc_ready <= ($urandom_range(0, 99) < 75);
    end
  end

  task automatic finish_test();
    // issue runs at most a few words ahead of the sink
    scoreboard.check(
        idle_lanes_issued * 8 >= scoreboard.idle_bytes &&
                     idle_lanes_issued * 8 <= scoreboard.idle_bytes + 8 * 4 * 8,
        $sformatf(
        "idle statistic %0d bytes, parsed %0d", idle_lanes_issued * 8, scoreboard.idle_bytes));
    $display("%0d frames sent whole or in fragments, %0d idle bytes", scoreboard.frames_done,
             scoreboard.idle_bytes);
    if (end_fill && end_lanes == 1) begin
      scoreboard.check(scoreboard.end_fills == tc_frames_wanted, $sformatf(
                       "%0d end fillers in %0d frames", scoreboard.end_fills, tc_frames_wanted));
    end
    if (end_fill && end_lanes > 1) begin
      scoreboard.check(scoreboard.short_cuts[end_lanes-1] == tc_frames_wanted, $sformatf(
                       "%0d cuts after %0d lanes in %0d frames",
                       scoreboard.short_cuts[end_lanes-1],
                       end_lanes - 1,
                       tc_frames_wanted
                       ));
    end
    $display("%0d key slot switches, %0d fragments, %0d resumed inside a beat, %0d end fillers",
             switches_done, scoreboard.fragments, scoreboard.resumes_inside_beat,
             scoreboard.end_fills);
    $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed);
    if (scoreboard.failed != 0) $fatal(1, "builder test failed");
    $finish;
  endtask

  initial begin
    int crypt_setting;
    int key_switch_setting;
    scoreboard = new();
    lanes = new[TC_LANES];
    crypt_lane = new[TC_LANES];
    block_onu = new[TC_WORDS * 2];
    block_key = new[TC_WORDS * 2];
    if (!$value$plusargs("frames=%d", tc_frames_wanted)) tc_frames_wanted = 3;
    end_fill  = $test$plusargs("end_fill");
    full_maps = $test$plusargs("full_maps");
    if (!$value$plusargs("end_lanes=%d", end_lanes)) end_lanes = 1;
    if (end_fill) plan_end_fill_frames();
    if (!$value$plusargs("crypt=%d", crypt_setting)) crypt_setting = 1;
    dsf_crypt_enable = crypt_setting != 0;
    scoreboard.crypt_enable = dsf_crypt_enable;
    for (int index = 0; index < ONU_COUNT; index++) aes_key_slot[index] = $urandom_range(0, 1);
    if (!$value$plusargs("key_switch=%d", key_switch_setting)) key_switch_setting = 1;
    key_switches = key_switch_setting != 0;
    $display("builder with %0d ONUs, %0d allocation IDs, encryption marking %0s", ONU_COUNT,
             ALLOC_COUNT, dsf_crypt_enable ? "on" : "off");
    repeat (5) @(posedge clk);
    rst_n <= 1;

    // optional reset in mid-traffic; the sources offer again in the first cycle
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      wait (cycle >= reset_at);
      @(posedge clk);
      $display("reset at cycle %0d, TC frame %0d word %0d", cycle, tc_frames_seen, word);
      rst_n <= 0;
      repeat (3) @(posedge clk);
      rst_n <= 1;
    end
  end

endmodule
