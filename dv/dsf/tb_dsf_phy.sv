// PHY stage and register testbench
module tb_dsf_phy;
  import dsf_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 5000;
  localparam int FULL_CODEWORDS = 361;
  localparam int FULL_WORDS = 68;
  localparam int SHORT_WORDS = 46;
  localparam int ENCODER_PACE = 124;

  logic clk = 0;
  logic rst_n = 0;
  always #1.389 clk = ~clk;

  logic enc_valid;
  logic enc_ready;
  logic [255:0] enc_data;
  logic [5:0] enc_bytes;
  logic enc_cw_last;
  logic enc_frame_first;
  logic enc_frame_last;
  logic [50:0] enc_frame;
  logic [31:0] dsf_pon_id;
  logic [7:0] dsf_profile;
  logic ser_valid;
  logic ser_ready;
  logic [159:0] ser_data;
  logic dsf_sync;
  logic [50:0] dsf_sync_frame;
  logic dsf_underrun;
  logic cfg_req;
  logic cfg_write;
  logic [19:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_error;
  logic [2:0] idle_lanes;

  cw_dsf_phy dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_valid      (enc_valid),
      .enc_ready      (enc_ready),
      .enc_data       (enc_data),
      .enc_bytes      (enc_bytes),
      .enc_cw_last    (enc_cw_last),
      .enc_frame_first(enc_frame_first),
      .enc_frame_last (enc_frame_last),
      .enc_frame      (enc_frame),
      .dsf_pon_id     (dsf_pon_id),
      .dsf_profile    (dsf_profile),
      .ser_valid      (ser_valid),
      .ser_ready      (ser_ready),
      .ser_data       (ser_data),
      .dsf_sync       (dsf_sync),
      .dsf_sync_frame (dsf_sync_frame),
      .dsf_underrun   (dsf_underrun)
  );

  cw_dsf_regs regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .dsf_cfg_req   (cfg_req),
      .dsf_cfg_write (cfg_write),
      .dsf_cfg_addr  (cfg_addr),
      .dsf_cfg_wdata (cfg_wdata),
      .dsf_cfg_ack   (cfg_ack),
      .dsf_cfg_rdata (cfg_rdata),
      .dsf_cfg_error (cfg_error),
      .dsf_sync      (dsf_sync),
      .dsf_idle_lanes(idle_lanes),
      .dsf_underrun  (dsf_underrun),
      .dsf_pon_id    (dsf_pon_id),
      .dsf_profile   (dsf_profile)
  );

  int passed;
  int failed;
  int frames_wanted;
  int reset_at;
  int ready_mode;
  int source_mode;
  bit short_frames;
  bit traffic_on;
  bit ready_off;
  bit line_finished;
  event line_done;
  logic [31:0] pon_id_value;
  logic [7:0] profile_value;
  int cycle;
  int last_progress;
  longint idle_sum;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("MISMATCH %s", what);
    end
  endfunction

  // Coded stream model: 361 full codewords and a shortened one per frame. In
  // the short frame run a frame has one to three codewords of one to eight
  // words instead, so that frame starts fall at every even byte of a
  // serializer word and at every gearbox fill; the PHY frames by
  // enc_frame_first alone, so it sees nothing else unusual.
  byte unsigned expected[$];
  int source_frame;
  int source_codeword;
  int source_word;
  int pace_wait;
  int plan_words[$];
  int plan_codewords;
  int frame_length[$];

  function automatic int codeword_words(int codeword);
    if (short_frames) return plan_words[codeword];
    return (codeword == FULL_CODEWORDS) ? SHORT_WORDS : FULL_WORDS;
  endfunction

  function automatic int last_codeword();
    return short_frames ? plan_codewords - 1 : FULL_CODEWORDS;
  endfunction

  function automatic void plan_frame();
    int length = PSBD_BYTES;
    if (!short_frames) begin
      frame_length.push_back(PHY_FRAME_BYTES);
      return;
    end
    plan_words.delete();
    plan_codewords = $urandom_range(1, 3);
    for (int codeword = 0; codeword < plan_codewords; codeword++) begin
      plan_words.push_back($urandom_range(1, 8));
      length += 32 * plan_words[codeword] - 16;
    end
    frame_length.push_back(length);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_valid <= 0;
      source_frame = 0;
      source_codeword = 0;
      source_word = 0;
      pace_wait = 0;
      frame_length.delete();
      plan_frame();
    end else begin
      if (pace_wait > 0) pace_wait--;
      if (enc_valid && enc_ready) begin
        for (int index = 0; index < enc_bytes; index++) expected.push_back(enc_data[8*index+:8]);
        if (source_word == codeword_words(source_codeword) - 1) begin
          source_word = 0;
          if (source_codeword == last_codeword()) begin
            source_codeword = 0;
            source_frame++;
            plan_frame();
          end else source_codeword++;
        end else begin
          if (source_word == 0 && source_mode == 1) pace_wait = ENCODER_PACE - 1;
          source_word++;
        end
      end
      if (enc_valid && !enc_ready) begin
        // hold
      end else if (traffic_on && source_frame <= frames_wanted + (short_frames ? 40 : 0) &&
                   ((source_mode == 1) ? (source_word != 0 || pace_wait == 0) :
                    ($urandom_range(
              0, 9
          ) != 0))) begin
        enc_valid <= 1;
        enc_data <= {8{$urandom}};
        enc_bytes <= (source_word == codeword_words(source_codeword) - 1) ? 6'd16 : 6'd32;
        enc_cw_last <= source_word == codeword_words(source_codeword) - 1;
        enc_frame_first <= source_codeword == 0 && source_word == 0;
        enc_frame_last <= source_codeword == last_codeword() && source_word == codeword_words(
            source_codeword
        ) - 1;
        enc_frame <= 51'(source_frame);
      end else begin
        enc_valid <= 0;
      end
    end
  end

  // serializer ready: 625 in 720, regular or in bursts with gaps up to 64,
  // or every other cycle for the short frame run
  int ready_phase;
  int gap_left;
  int run_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      ser_ready <= 0;
      ready_phase = 0;
      gap_left = 0;
      run_left = 0;
    end else if (ready_off) begin
      ser_ready <= 0;
    end else if (ready_mode == 0) begin
      ser_ready <= ((ready_phase + 1) * 625 / 720) != (ready_phase * 625 / 720);
      ready_phase = (ready_phase + 1) % 720;
    end else if (ready_mode == 2) begin
      // Every other cycle, slower than the line, so the output FIFO stays
      // full and the gearbox rests one cycle after each word it writes.
      ser_ready <= ready_phase == 0;
      ready_phase = 1 - ready_phase;
    end else begin
      if (run_left > 0) begin
        ser_ready <= 1;
        run_left--;
      end else if (gap_left > 0) begin
        ser_ready <= 0;
        gap_left--;
      end else begin
        gap_left = $urandom_range(1, 64);
        run_left = (gap_left * 625 + $urandom_range(0, 94)) / 95;
        ser_ready <= 0;
        gap_left--;
      end
    end
  end

  // line monitor: PSBd fields, descrambled payload, sync pulses, valid rule
  dsf_scrambler scrambler;
  byte unsigned psbd[PSBD_BYTES];
  int line_frame;
  int frame_position;
  int syncs_seen;
  bit line_started;
  longint payload_errors;
  bit [19:0] start_bytes_seen;

  function automatic logic [63:0] psbd_struct(int offset);
    logic [63:0] value;
    for (int index = 0; index < 8; index++) value[63-8*index-:8] = psbd[offset+index];
    return value;
  endfunction

  function automatic void check_psbd();
    logic [79:0] sync_bytes;
    logic [63:0] counter = psbd_struct(10);
    logic [63:0] pon = psbd_struct(18);
    logic [63:0] operation = psbd_struct(26);
    for (int index = 0; index < 10; index++) sync_bytes[79-8*index-:8] = psbd[index];
    check(sync_bytes == SYNC_PATTERN, $sformatf("frame %0d sync pattern %h", line_frame, sync_bytes
          ));
    check(hec_ok(counter) && counter[63:13] == 51'(line_frame), $sformatf(
          "frame %0d counter structure %h", line_frame, counter));
    check(hec_ok(pon) && pon[63:32] == pon_id_value && pon[31:13] == 0, $sformatf(
          "frame %0d PON ID structure %h", line_frame, pon));
    check(hec_ok(operation) && operation[63:56] == profile_value && operation[55:13] == 0,
          $sformatf("frame %0d operation structure %h", line_frame, operation));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      line_started = 0;
      line_frame = 0;
      frame_position = 0;
      payload_errors = 0;
      syncs_seen = 0;
      idle_sum = 0;
      start_bytes_seen = 0;
      expected.delete();
    end else begin
      cycle++;
      idle_sum += idle_lanes;
      if (line_started && !line_finished && ser_ready && !ser_valid) begin
        check(0, $sformatf("ser_valid low with ser_ready high at cycle %0d", cycle));
      end
      if (traffic_on && !line_finished && cycle - last_progress > WATCHDOG_CYCLES) begin
        $display("watchdog: no serializer word for %0d cycles", WATCHDOG_CYCLES);
        failed++;
        finish_test();
      end
      if (ser_valid && ser_ready) begin
        automatic bit starts_frame = 0;
        last_progress = cycle;
        line_started  = 1;
        for (int index = 0; index < 20; index++) begin
          automatic byte unsigned line_byte = ser_data[8*index+:8];
          if (frame_position == 0) begin
            starts_frame = 1;
            start_bytes_seen[index] = 1;
            // Short frames are shorter than the output FIFO, so the frame
            // number register has moved on by the time their PSBd leaves. It
            // is checked on full-length frames only.
            if (!short_frames) begin
              check(dsf_sync_frame == 51'(line_frame), $sformatf(
                    "sync frame %0d, expected %0d", dsf_sync_frame, line_frame));
              check(index == ((line_frame % 2) ? 10 : 0), $sformatf(
                    "frame %0d starts at byte %0d of its word", line_frame, index));
            end
          end
          if (frame_position < PSBD_BYTES) begin
            psbd[frame_position] = line_byte;
            if (frame_position == PSBD_BYTES - 1) begin
              check_psbd();
              scrambler.seed(51'(line_frame));
            end
          end else if (expected.size() == 0) begin
            check(0, $sformatf(
                  "frame %0d byte %0d sent before it was coded", line_frame, frame_position));
          end else begin
            automatic byte unsigned want = expected.pop_front();
            automatic byte unsigned got = line_byte ^ scrambler.next_byte();
            if (got != want) begin
              payload_errors++;
              check(0, $sformatf(
                    "frame %0d byte %0d: %02h, expected %02h", line_frame, frame_position, got, want
                    ));
            end
          end
          frame_position++;
          if (frame_length.size() == 0) begin
            check(0, $sformatf("frame %0d on the line before it was sent", line_frame));
          end else if (frame_position == frame_length[0]) begin
            void'(frame_length.pop_front());
            check(payload_errors == 0, $sformatf("frame %0d payload", line_frame));
            if (!short_frames) $display("line frame %0d checked at cycle %0d", line_frame, cycle);
            payload_errors = 0;
            frame_position = 0;
            line_frame++;
          end
        end
        check(dsf_sync == starts_frame, $sformatf("dsf_sync %0b at cycle %0d", dsf_sync, cycle));
        if (dsf_sync) syncs_seen++;
        if (line_frame == frames_wanted && !line_finished) begin
          line_finished = 1;
          ->line_done;
        end
      end else begin
        check(!dsf_sync, $sformatf("dsf_sync without transfer at cycle %0d", cycle));
      end
    end
  end


  // configuration port
  task automatic cfg_access(input bit write, input logic [19:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int wait_cycles = 0;
    cfg_req   <= 1;
    cfg_write <= write;
    cfg_addr  <= address;
    cfg_wdata <= data;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!cfg_ack && wait_cycles < 20);
    check(cfg_ack && wait_cycles <= 12, $sformatf("cfg ack after %0d cycles", wait_cycles));
    read_data = cfg_rdata;
    error = cfg_error;
    cfg_req <= 0;
    @(posedge clk);
  endtask

  task automatic finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "PHY test failed");
    $finish;
  endtask

  // Registers before traffic. The first access starts in the first cycle
  // after reset.
  task automatic program_registers();
    logic [31:0] value;
    logic error;
    pon_id_value  = $urandom;
    profile_value = 8'($urandom);
    cfg_access(1, 20'h0, pon_id_value, value, error);
    check(!error, "PON_ID write");
    cfg_access(1, 20'h4, {$urandom, profile_value}, value, error);
    check(!error, "PROFILE write");
    cfg_access(0, 20'h0, 0, value, error);
    check(!error && value == pon_id_value, $sformatf("PON_ID read %h", value));
    cfg_access(0, 20'h4, 0, value, error);
    check(!error && value == {24'd0, profile_value}, $sformatf("PROFILE read %h", value));
    cfg_access(1, 20'h8, 1, value, error);
    check(error, "FRAMES write refused");
    cfg_access(0, 20'h40, 0, value, error);
    check(error && value == 0, "unmapped address refused");
    traffic_on = 1;
    last_progress = cycle;
  endtask

  initial begin
    logic [31:0] value;
    logic error;
    scrambler = new();
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = 2;
    if (!$value$plusargs("ready=%d", ready_mode)) ready_mode = 0;
    if (!$value$plusargs("source=%d", source_mode)) source_mode = 0;
    short_frames = $test$plusargs("short_frames");
    cfg_req = 0;
    idle_lanes = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;

    program_registers();
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      wait (cycle >= reset_at);
      @(posedge clk);
      $display("reset at cycle %0d, line frame %0d byte %0d", cycle, line_frame, frame_position);
      traffic_on = 0;
      rst_n <= 0;
      repeat (3) @(posedge clk);
      rst_n <= 1;
      program_registers();
    end

    fork
      begin
        @(line_done);
      end
      begin
        forever begin
          @(posedge clk);
          idle_lanes <= 3'($urandom_range(0, 4));
        end
      end
    join_any
    disable fork;
    idle_lanes <= 0;
    repeat (2) @(posedge clk);

    // statistics after traffic
    cfg_access(0, 20'h8, 0, value, error);
    check(!error && value == syncs_seen, $sformatf("FRAMES %0d, seen %0d", value, syncs_seen));
    cfg_access(0, 20'hc, 0, value, error);
    check(!error && value == 32'(idle_sum * 8), $sformatf(
          "IDLE_BYTES %0d, expected %0d", value, idle_sum * 8));
    cfg_access(0, 20'h10, 0, value, error);
    check(!error && value == 0, $sformatf("STATUS %h, underrun set", value));

    // Every even byte of a word must have started a frame, and a PSBd must
    // have entered the gearbox at byte 20, where its marker waits one word.
    if (short_frames) begin
      check(start_bytes_seen == 20'h55555, $sformatf(
            "frame start bytes seen %05h, every even byte expected", start_bytes_seen));
      check(dut.u_dsf_phy_checker.psbd_at_byte_20 > 0, "no PSBd entered the gearbox at byte 20");
      $display("frame starts at word bytes %05h, %0d PSBd at gearbox byte 20", start_bytes_seen,
               dut.u_dsf_phy_checker.psbd_at_byte_20);
    end

    // Starve the PHY on purpose to see the sticky flag set and clear. The
    // checker's valid rule is switched off for this part only.
    $assertoff(0, dut.u_dsf_phy_checker.valid_whenever_ready);
    traffic_on = 0;
    repeat (600) @(posedge clk);
    cfg_access(0, 20'h10, 0, value, error);
    check(!error && value == 1, $sformatf("STATUS %h after starving, underrun expected", value));
    ready_off = 1;
    repeat (2) @(posedge clk);
    cfg_access(1, 20'h10, 1, value, error);
    check(!error, "STATUS clear");
    cfg_access(0, 20'h10, 0, value, error);
    check(!error && value == 0, $sformatf("STATUS %h after clear", value));
    $display("ready pattern %0d, source %0d, %0d frames on the line", ready_mode, source_mode,
             line_frame);
    finish_test();
  end

endmodule
