// AES unit testbench. Expected keystreams come from vector files written by
// aes_vectors.py with the cryptography package; register and key-slot
// behavior is predicted by aes_reg_model.
`timescale 1ns / 1ps

module tb_aes;
  import aes_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int DESC_SEQ_LO = 65;

  logic clk = 1'b0;
  always #1.389 clk = ~clk;

  aes_tb_if vif (.clk(clk));

  cw_aes #(
      .ONU_COUNT(ONU_COUNT),
      .EVENT_W  (64)
  ) dut (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .aes_cfg_req     (vif.cfg_req),
      .aes_cfg_write   (vif.cfg_write),
      .aes_cfg_addr    (vif.cfg_addr),
      .aes_cfg_wdata   (vif.cfg_wdata),
      .aes_cfg_ack     (vif.cfg_ack),
      .aes_cfg_rdata   (vif.cfg_rdata),
      .aes_cfg_error   (vif.cfg_error),
      .aes_init_done   (vif.init_done),
      .cfg_teqd        (vif.cfg_teqd),
      .dsf_sync        (vif.dsf_sync),
      .dsf_sync_frame  (vif.dsf_sync_frame),
      .dsf_build_frame (vif.dsf_build_frame),
      .aes_key_slot    (vif.aes_key_slot),
      .dsf_crypt_enable(vif.dsf_crypt_enable),
      .dsf_tc_valid    (vif.dsf_tc_valid),
      .dsf_tc_ready    (vif.dsf_tc_ready),
      .dsf_tc_data     (vif.dsf_tc_data),
      .dsf_tc_first    (vif.dsf_tc_first),
      .dsf_tc_last     (vif.dsf_tc_last),
      .dsf_tc_frame    (vif.dsf_tc_frame),
      .dsf_tc_crypt    (vif.dsf_tc_crypt),
      .dsf_tc_onu      (vif.dsf_tc_onu),
      .dsf_tc_key      (vif.dsf_tc_key),
      .aes_tc_valid    (vif.aes_tc_valid),
      .aes_tc_ready    (vif.aes_tc_ready),
      .aes_tc_data     (vif.aes_tc_data),
      .aes_tc_first    (vif.aes_tc_first),
      .aes_tc_last     (vif.aes_tc_last),
      .aes_tc_frame    (vif.aes_tc_frame),
      .bwa_desc_valid  (vif.bwa_desc_valid),
      .bwa_desc_ready  (vif.bwa_desc_ready),
      .bwa_desc_data   (vif.bwa_desc_data),
      .usd_dcr_valid   (vif.usd_dcr_valid),
      .usd_dcr_payload (vif.usd_dcr_payload),
      .usd_dcr_key     (vif.usd_dcr_key),
      .usd_dcr_onu     (vif.usd_dcr_onu),
      .usd_dcr_lane    (vif.usd_dcr_lane),
      .usd_dcr_seq     (vif.usd_dcr_seq),
      .usd_dcr_data    (vif.usd_dcr_data),
      .usd_dcr_bad     (vif.usd_dcr_bad),
      .usd_dcr_event   (vif.usd_dcr_event),
      .aes_dcr_hold    (vif.aes_dcr_hold),
      .usd_ev_hold     (vif.usd_ev_hold),
      .aes_dcr_valid   (vif.aes_dcr_valid),
      .aes_dcr_data    (vif.aes_dcr_data),
      .aes_dcr_bad     (vif.aes_dcr_bad),
      .aes_dcr_event   (vif.aes_dcr_event)
  );

  bind cw_aes cw_aes_checker #(
      .ONU_COUNT(ONU_COUNT)
  ) u_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .aes_cfg_req  (aes_cfg_req),
      .aes_cfg_ack  (aes_cfg_ack),
      .aes_cfg_error(aes_cfg_error),
      .aes_cfg_rdata(aes_cfg_rdata),
      .dsf_tc_valid (dsf_tc_valid),
      .dsf_tc_ready (dsf_tc_ready),
      .dsf_tc_data  (dsf_tc_data),
      .dsf_tc_first (dsf_tc_first),
      .dsf_tc_last  (dsf_tc_last),
      .aes_tc_valid (aes_tc_valid),
      .aes_tc_ready (aes_tc_ready),
      .aes_tc_data  (aes_tc_data),
      .aes_tc_first (aes_tc_first),
      .aes_tc_last  (aes_tc_last),
      .usd_ev_hold  (usd_ev_hold),
      .aes_dcr_valid(aes_dcr_valid),
      .aes_key_slot (aes_key_slot),
      .aes_init_done(aes_init_done),
      .ds_fifo_push (u_ds.pipe_valid),
      .ds_fifo_room (u_ds.fifo_room),
      .us_fifo_push (u_us.pipe_valid),
      .us_fifo_room (u_us.fifo_room),
      .key_wr_en    (u_regs.key_wr_en),
      .key_wr_addr  ({1'b0, u_regs.key_wr_addr}),
      .slot_active  (u_regs.slot_active),
      .slot_armed   (u_regs.slot_armed)
  );

  aes_scoreboard scoreboard = new();
  aes_reg_model model = new();
  aes_cfg_agent cfg;
  string vector_dir;
  longint cycle;
  longint last_progress;
  int teqd;
  int unmatched_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (vif.cfg_ack || (vif.aes_tc_valid && vif.aes_tc_ready) || vif.aes_dcr_valid ||
        (vif.dsf_tc_valid && vif.dsf_tc_ready) || vif.usd_dcr_valid)
      last_progress <= cycle;
  end

  // cycle watchdog
  initial begin
    cycle = 0;
    last_progress = 0;
    forever begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $display("watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
        $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed + 1);
        $fatal(1, "AES testbench stuck");
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // one register access checked against the model
  task automatic reg_write(bit [19:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    bit expected = model.write(addr, data);
    cfg.access(1, addr, data, rdata, error);
    scoreboard.check(error == expected, $sformatf(
                     "write 0x%05x = 0x%08x: error %0d, expected %0d", addr, data, error, expected));
    idle(3);
  endtask

  task automatic reg_read(bit [19:0] addr);
    bit [31:0] rdata;
    bit [31:0] expected_data;
    bit error;
    bit expected = model.read(addr, unmatched_seen, expected_data);
    cfg.access(0, addr, 0, rdata, error);
    scoreboard.check(error == expected && rdata == expected_data, $sformatf(
                     "read 0x%05x: 0x%08x error %0d, expected 0x%08x error %0d", addr, rdata,
                     error, expected_data, expected));
    idle(3);
  endtask

  task automatic write_key(int onu, bit slot, bit [127:0] key);
    for (int word = 0; word < 4; word++) reg_write(REG_KEY0 + 4 * word, key[127-32*word-:32]);
    reg_write(REG_KEY_WRITE, {slot, 8'(onu)});
  endtask

  // The framer starts the frame in vif.dsf_build_frame; the slot vector it
  // takes is the one of the cycle before.
  task automatic frame_start();
    bit [ONU_COUNT-1:0] expected = model.slots_for(vif.dsf_build_frame[31:0]);
    scoreboard.check(vif.aes_key_slot == expected, $sformatf(
                     "frame %0d starts with slots %h, expected %h", vif.dsf_build_frame,
                     vif.aes_key_slot, expected));
    model.frame_start(vif.dsf_build_frame[31:0], teqd);
    vif.dsf_build_frame = vif.dsf_build_frame + 1;
    idle(4);
  endtask

  task automatic frame_sync();
    vif.dsf_sync = 1;
    @(negedge clk);
    vif.dsf_sync = 0;
    model.sync();
    idle(3);
  endtask

  task automatic apply_reset(bit mid_traffic);
    vif.rst_n = 0;
    idle(mid_traffic ? 3 : 5);
    if (mid_traffic) begin
      scoreboard.check(!vif.aes_tc_valid && !vif.dsf_tc_ready && !vif.aes_dcr_valid,
                       "ports open during reset");
    end
    vif.rst_n = 1;
    model.reset();
    unmatched_seen = 0;
    while (!vif.init_done) begin
      scoreboard.check(!vif.dsf_tc_ready && !vif.aes_tc_valid, "TC stream open before init");
      @(negedge clk);
    end
  endtask

  // key load through the switch: new keys into slot 1, switch, wait out the
  // lock, then slot 0
  bit [127:0] vector_key0[int];
  bit [127:0] vector_key1[int];
  int vector_onus[$];

  task automatic load_keys();
    int fd = $fopen({vector_dir, "/keys.txt"}, "r");
    int onu;
    int slot;
    bit [127:0] key;
    string line;
    if (fd == 0) $fatal(1, "no keys.txt in %s", vector_dir);
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%h %d %h", onu, slot, key) != 3) $fatal(1, "bad key line: %s", line);
      if (slot == 0) vector_key0[onu] = key;
      else vector_key1[onu] = key;
      if (slot == 0) vector_onus.push_back(onu);
    end
    $fclose(fd);

    foreach (vector_onus[i]) write_key(vector_onus[i], 1, vector_key1[vector_onus[i]]);
    reg_write(REG_SWITCH_FRAME, vif.dsf_build_frame[31:0] + 1);
    foreach (vector_onus[i]) reg_write(REG_SWITCH_ARM, vector_onus[i]);
    reg_read(REG_STATUS);
    reg_write(REG_SWITCH_FRAME, 0);
    frame_start();
    reg_read(REG_ONU_STATE + 4 * vector_onus[0]);
    frame_start();
    reg_read(REG_ONU_STATE + 4 * vector_onus[0]);
    write_key(vector_onus[0], 0, vector_key0[vector_onus[0]]);
    for (int sync = 0; sync < teqd + LOCK_EXTRA; sync++) begin
      reg_read(REG_ONU_STATE + 4 * vector_onus[0]);
      write_key(vector_onus[0], 0, vector_key0[vector_onus[0]]);
      frame_sync();
    end
    foreach (vector_onus[i]) begin
      reg_read(REG_ONU_STATE + 4 * vector_onus[i]);
      write_key(vector_onus[i], 0, vector_key0[vector_onus[i]]);
    end
    foreach (vector_onus[i]) begin
      scoreboard.check(model.keys[vector_onus[i]][0] == vector_key0[vector_onus[i]] &&
                       model.keys[vector_onus[i]][1] == vector_key1[vector_onus[i]],
                       $sformatf("keys of ONU %0d not loaded", vector_onus[i]));
    end
  endtask

  // downstream words
  typedef struct {
    bit first;
    bit last;
    bit [50:0] frame;
    bit [255:0] data;
  } ds_word_t;

  ds_word_t ds_expected[$];
  int ds_out_words;
  longint ds_out_cycle[$];
  int ds_full_rate_from;
  bit ds_check;
  int ds_ready_percent;
  bit [256:0] ds_counters[bit [255:0]];
  int ds_counter_blocks;

  task automatic run_downstream(string file, int valid_percent, bit switch_to_full_rate);
    int fd = $fopen({vector_dir, "/", file}, "r");
    string line;
    int lines_total = 0;
    int number = 0;
    bit first, last;
    bit [50:0] frame;
    bit [3:0] crypt;
    bit [7:0] onu0, onu1;
    bit key0, key1;
    bit [255:0] data, expected;
    if (fd == 0) $fatal(1, "no %s in %s", file, vector_dir);
    while ($fgets(line, fd)) lines_total++;
    $rewind(fd);
    ds_full_rate_from = switch_to_full_rate ? ds_out_words + lines_total / 2 : -1;
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%d %d %h %h %h %h %d %d %h %h", first, last, frame, crypt, onu0, onu1,
                  key0, key1, data, expected) != 10)
        $fatal(1, "bad downstream line: %s", line);
      ds_expected.push_back('{first, last, frame, expected});
      if (switch_to_full_rate && number >= lines_total / 2) begin
        ds_ready_percent = 100;
      end else begin
        while ($urandom_range(99) >= valid_percent) begin
          vif.dsf_tc_valid = 0;
          @(negedge clk);
        end
      end
      vif.dsf_tc_valid = 1;
      vif.dsf_tc_first = first;
      vif.dsf_tc_last = last;
      vif.dsf_tc_frame = frame;
      vif.dsf_tc_crypt = crypt;
      vif.dsf_tc_onu = {onu1, onu0};
      vif.dsf_tc_key = {key1, key0};
      vif.dsf_tc_data = data;
      do @(negedge clk); while (!ds_taken);
      number++;
    end
    vif.dsf_tc_valid = 0;
    $fclose(fd);
    while (ds_expected.size() != 0) @(negedge clk);
  endtask

  // handshakes seen at the falling edge, before the drivers move
  bit ds_taken;
  always @(posedge clk) ds_taken <= vif.dsf_tc_valid && vif.dsf_tc_ready;

  always @(negedge clk) begin
    vif.aes_tc_ready = $urandom_range(99) < ds_ready_percent;
    if (vif.rst_n && vif.aes_tc_valid && vif.aes_tc_ready && ds_check) begin
      if (ds_expected.size() == 0) begin
        scoreboard.check(0, "unexpected TC word from the AES unit");
      end else begin
        ds_word_t want;
        want = ds_expected.pop_front();
        scoreboard.check(vif.aes_tc_data == want.data && vif.aes_tc_first == want.first &&
                         vif.aes_tc_last == want.last && vif.aes_tc_frame == want.frame,
                         $sformatf("TC word %0d: %h, expected %h", ds_out_words,
                         vif.aes_tc_data, want.data));
        if (ds_full_rate_from >= 0 && ds_out_words > ds_full_rate_from)
          scoreboard.check(cycle == ds_out_cycle[$] + 1, $sformatf(
                           "bubble before TC word %0d at full rate", ds_out_words));
        ds_out_cycle.push_back(cycle);
        ds_out_words++;
      end
    end
  end

  // every downstream keystream block is used once
  always @(negedge clk) begin
    if (vif.rst_n && dut.u_ds.ds_valid_s2 && ds_check) begin
      for (int block = 0; block < 2; block++) begin
        bit [3:0] crypt;
        bit [255:0] index;
        crypt = dut.u_ds.ds_side_s2[dut.u_ds.SIDE_W-1-:4];
        index = block == 0 ? {dut.u_ds.ds_key0_s2, dut.u_ds.ds_ctr0_s2} :
            {dut.u_ds.ds_key1_s2, dut.u_ds.ds_ctr1_s2};
        if (crypt[2*block+:2] != 0) begin
          scoreboard.check(!ds_counters.exists(index), $sformatf(
                           "downstream counter block %h repeats under one key", index[127:0]));
          ds_counters[index] = 1;
          ds_counter_blocks++;
        end
      end
    end
  end

  // upstream events
  typedef struct {
    bit [63:0] data;
    bit bad;
    bit [63:0] event_bits;
  } us_event_t;

  us_event_t us_expected[$];
  int us_out_events;
  bit us_hold_seen;
  bit [1:0] us_ev_hold_history;
  int us_hold_percent;
  bit [256:0] us_counters[bit [256:0]];
  int us_counter_lanes;
  int us_multiburst;
  bit us_full_rate;
  int us_full_rate_holds;

  // back to back, without reassembly holds, the parser must never be held
  always @(negedge clk) begin
    if (vif.rst_n && us_full_rate && vif.aes_dcr_hold) us_full_rate_holds++;
  end

  always @(negedge clk) begin
    if (vif.rst_n && vif.aes_dcr_valid) begin
      if (us_expected.size() == 0) begin
        scoreboard.check(0, "unexpected event from the AES unit");
      end else begin
        us_event_t want;
        want = us_expected.pop_front();
        scoreboard.check(vif.aes_dcr_data == want.data && vif.aes_dcr_bad == want.bad &&
                         vif.aes_dcr_event == want.event_bits, $sformatf(
                         "event %0d: data %h bad %0d, expected %h bad %0d", us_out_events,
                         vif.aes_dcr_data, vif.aes_dcr_bad, want.data, want.bad));
        us_out_events++;
      end
    end
    us_hold_seen <= vif.aes_dcr_hold;
    vif.usd_ev_hold <= !vif.usd_ev_hold && $urandom_range(99) < us_hold_percent;
  end

  // every upstream keystream half is used once
  always @(negedge clk) begin
    localparam int SIDE_W = 64 + 64 + 4;
    if (vif.rst_n && dut.u_us.ev_valid_e2 && dut.u_us.ev_side_e2[SIDE_W-1]) begin
      bit [256:0] index;
      index = {dut.u_us.ev_key_e2, dut.u_us.ev_ctr_e2, dut.u_us.ev_side_e2[SIDE_W-3]};
      scoreboard.check(!us_counters.exists(index), $sformatf(
                       "upstream counter block %h repeats under one key", index[128:1]));
      us_counters[index] = 1;
      us_counter_lanes++;
    end
  end

  task automatic run_upstream(string file);
    int fd = $fopen({vector_dir, "/", file}, "r");
    string line;
    string kind;
    bit [50:0] sync_frame;
    bit [15:0] seq, frame16;
    bit [16:0] start, lane;
    int desc_kind;
    bit payload, bad, out_bad;
    bit [1:0] key;
    bit [7:0] onu;
    bit [63:0] data, out_data, event_bits;
    int expected_unmatched = -1;
    bit last_was_desc = 0;
    int events_total = 0;
    int events_sent = 0;
    if (fd == 0) $fatal(1, "no %s in %s", file, vector_dir);
    while ($fgets(line, fd)) if (line.substr(0, 1) == "E ") events_total++;
    $rewind(fd);
    us_full_rate = 1;
    us_hold_percent = 0;
    while ($fgets(line, fd)) begin
      void'($sscanf(line, "%s", kind));
      if (us_full_rate && events_sent >= events_total * 2 / 5) begin
        us_full_rate = 0;
        us_hold_percent = 20;
      end
      if (kind == "S") begin
        void'($sscanf(line, "%s %h", kind, sync_frame));
        vif.dsf_sync_frame = sync_frame;
        idle(3);
      end else if (kind == "D") begin
        void'($sscanf(line, "%s %h %h %h %d", kind, seq, frame16, start, desc_kind));
        // a descriptor offered but not taken must not count
        vif.bwa_desc_data = {seq, frame16, start, 20'd0, 8'd0, 1'b0, 1'b0, 2'(desc_kind)};
        vif.bwa_desc_valid = 1;
        vif.bwa_desc_ready = $urandom_range(3) != 0;
        if (!vif.bwa_desc_ready) begin
          vif.bwa_desc_data[DESC_SEQ_LO+:16] = seq + 16'd77;
          @(negedge clk);
          vif.bwa_desc_data = {seq, frame16, start, 20'd0, 8'd0, 1'b0, 1'b0, 2'(desc_kind)};
          vif.bwa_desc_ready = 1;
        end
        @(negedge clk);
        vif.bwa_desc_valid = 0;
        vif.bwa_desc_ready = 0;
        last_was_desc = 1;
      end else if (kind == "E") begin
        if ($sscanf(line, "%s %d %d %h %h %h %h %d %h %h %d", kind, payload, key, onu, lane, seq,
                    data, bad, event_bits, out_data, out_bad) != 11)
          $fatal(1, "bad event line: %s", line);
        if (last_was_desc) idle(3);
        last_was_desc = 0;
        us_expected.push_back('{out_data, out_bad, event_bits});
        events_sent++;
        while (us_hold_seen || (!us_full_rate && $urandom_range(99) < 15)) begin
          vif.usd_dcr_valid = 0;
          @(negedge clk);
        end
        vif.usd_dcr_valid = 1;
        vif.usd_dcr_payload = payload;
        vif.usd_dcr_key = key;
        vif.usd_dcr_onu = onu;
        vif.usd_dcr_lane = lane;
        vif.usd_dcr_seq = seq;
        vif.usd_dcr_data = data;
        vif.usd_dcr_bad = bad;
        vif.usd_dcr_event = event_bits;
        @(negedge clk);
        vif.usd_dcr_valid = 0;
        vif.usd_dcr_data = 'x;
      end else if (kind == "U") begin
        void'($sscanf(line, "%s %d", kind, expected_unmatched));
      end else if (kind == "M") begin
        void'($sscanf(line, "%s %d", kind, us_multiburst));
      end
    end
    $fclose(fd);
    while (us_expected.size() != 0) @(negedge clk);
    idle(4);
    scoreboard.check(expected_unmatched > 0, "upstream vectors hold no unmatched burst");
    scoreboard.check(us_multiburst > 0, "upstream vectors hold no second burst of an ONU in a frame");
    scoreboard.check(us_full_rate_holds == 0, $sformatf(
                     "parser held %0d times at full rate without reassembly holds",
                     us_full_rate_holds));
    unmatched_seen = expected_unmatched;
    reg_read(REG_US_UNMATCHED);
  endtask

  // random register operations, frame starts and syncs against the model
  task automatic random_registers(int operations);
    for (int op = 0; op < operations; op++) begin
      int choice = $urandom_range(99);
      int onu = $urandom_range(ONU_COUNT + 8);
      if (choice < 12) begin
        reg_write(REG_KEY0 + 4 * $urandom_range(3), $urandom);
      end else if (choice < 35) begin
        reg_write(REG_KEY_WRITE, {$urandom_range(1), 8'(onu)});
      end else if (choice < 48) begin
        reg_write(REG_SWITCH_ARM, onu);
      end else if (choice < 56) begin
        reg_write(REG_SWITCH_FRAME, vif.dsf_build_frame[31:0] + $urandom_range(3));
      end else if (choice < 68) begin
        reg_read(REG_ONU_STATE + 4 * onu);
      end else if (choice < 72) begin
        case ($urandom_range(5))
          0: reg_read(REG_STATUS);
          1: reg_write(REG_STATUS, 1);
          2: reg_read(REG_SWITCH_FRAME);
          3: reg_write(REG_US_UNMATCHED, 0);
          4: reg_read(20'h00040);
          default: reg_write(REG_ONU_STATE + 4 * onu, 1);
        endcase
      end else if (choice < 86) begin
        frame_start();
      end else begin
        if ($urandom_range(3) == 0) begin
          teqd = $urandom_range(3);
          vif.cfg_teqd = teqd;
        end
        frame_sync();
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "+vectors=DIR missing");
    $display("tb_aes: %0d ONUs, key table of %0d entries", ONU_COUNT, $size(dut.u_regs.slot_active) * 2);
    cfg = new(vif);
    teqd = 3;
    vif.rst_n = 0;
    vif.cfg_req = 0;
    vif.cfg_write = 0;
    vif.cfg_addr = 0;
    vif.cfg_wdata = 0;
    vif.cfg_teqd = 2'(teqd);
    vif.dsf_sync = 0;
    vif.dsf_sync_frame = 0;
    vif.dsf_build_frame = 51'h7_1234_5678_9abc;
    vif.dsf_tc_valid = 0;
    vif.bwa_desc_valid = 0;
    vif.bwa_desc_ready = 0;
    vif.bwa_desc_data = 0;
    vif.usd_dcr_valid = 0;
    vif.usd_ev_hold = 0;
    ds_ready_percent = 70;
    us_hold_percent = 20;
    ds_check = 1;

    // reset, then an access in the first cycle after initialization
    apply_reset(0);
    reg_read(REG_ONU_STATE + 4 * 5);
    reg_write(REG_CONTROL, 1);
    scoreboard.check(vif.dsf_crypt_enable, "DS_ENABLE does not reach the framer");
    reg_read(REG_CONTROL);

    // keys through the switch flow, then traffic under them
    load_keys();
    run_downstream("ds.txt", 80, 1);
    $display("tb_aes: downstream %0d words, %0d keystream blocks checked unique", ds_out_words,
             ds_counter_blocks);
    run_upstream("us.txt");
    $display("tb_aes: upstream %0d events, %0d keystream halves checked unique, %0d bursts share an ONU and frame",
             us_out_events, us_counter_lanes, us_multiburst);
    scoreboard.check(ds_counter_blocks > 100 && us_counter_lanes > 100,
                     "too few encrypted blocks to judge counter uniqueness");

    // switch, lock and register rules
    random_registers(400);

    // reset in mid-traffic, then the cleared key table
    ds_check = 0;
    vif.dsf_tc_valid = 1;
    vif.dsf_tc_crypt = 4'hf;
    idle(20);
    vif.dsf_tc_valid = 0;
    apply_reset(1);
    idle(60);
    ds_check = 1;
    ds_expected.delete();
    reg_read(REG_ONU_STATE + 4 * vector_onus[0]);
    reg_write(REG_KEY_WRITE, {1'b0, 8'(vector_onus[0])});
    ds_full_rate_from = -1;
    ds_ready_percent = 60;
    run_downstream("ds_zero.txt", 60, 0);
    $display("tb_aes: %0d TC words in all, the last 80 under the cleared key table", ds_out_words);
    scoreboard.check(ds_out_words == 480, "TC words lost around the reset");

    scoreboard.check(cfg.timeouts == 0, "configuration port timed out");
    $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed);
    if (scoreboard.failed != 0) $fatal(1, "AES testbench failed");
    $finish;
  end

endmodule
