// LDPC encoder testbench
package enc_tb_pkg;

  localparam int INFO_WORDS = 57;
  localparam int SHORT_WORDS = 35;
  localparam int PARITY_WORDS = 11;

  class enc_word;
    logic [255:0] data;
    bit           first;
    bit           last;
    logic [ 50:0] frame;
  endclass

  // one TC frame: full codewords, then a shortened one ending on its last word
  class enc_frame_item;
    rand int unsigned full_count;
    rand int unsigned short_words;
    logic [50:0] frame;
    int unsigned fixed_full;
    enc_word words[$];

    constraint c_size {
      full_count inside {[1 : 4]};
      short_words dist {
        SHORT_WORDS := 6,
        [9 : 57] :/ 4
      };
    }

    function void post_randomize();
      int unsigned total;
      if (fixed_full != 0) begin
        full_count  = fixed_full;
        short_words = SHORT_WORDS;
      end
      total = full_count * INFO_WORDS + short_words;
      words.delete();
      for (int unsigned i = 0; i < total; i++) begin
        enc_word w = new();
        for (int k = 0; k < 8; k++) w.data[32*k+:32] = $urandom();
        w.first = (i == 0);
        w.last  = (i == total - 1);
        w.frame = frame;
        words.push_back(w);
      end
    endfunction
  endclass

  // codeword as seen on the output: information words then parity words
  class enc_codeword;
    enc_word info[$];
    logic [255:0] parity[$];
    bit complete;
    bit ended_frame;
  endclass

endpackage

module tb_enc;
  import enc_tb_pkg::*;

  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  logic           tc_valid = 1'b0;
  logic           tc_ready;
  logic   [255:0] tc_data = '0;
  logic           tc_first = 1'b0;
  logic           tc_last = 1'b0;
  logic   [ 50:0] tc_frame = '0;
  logic           enc_valid;
  logic           enc_ready = 1'b0;
  logic   [255:0] enc_data;
  logic   [  5:0] enc_bytes;
  logic           enc_cw_last;
  logic           enc_frame_first;
  logic           enc_frame_last;
  logic   [ 50:0] enc_frame;
  logic           enc_cfg_req = 1'b0;
  logic           enc_cfg_write = 1'b0;
  logic   [ 19:0] enc_cfg_addr = '0;
  logic   [ 31:0] enc_cfg_wdata = '0;
  logic           enc_cfg_ack;
  logic   [ 31:0] enc_cfg_rdata;
  logic           enc_cfg_error;

  int             passed = 0;
  int             failed = 0;
  int             gap_pct = 0;
  int             stall_pct = 0;
  longint         cycle = 0;
  longint         last_progress = 0;
  int             out_fd;
  int             sent_fd;
  int             codewords_seen = 0;
  int             codewords_sent = 0;
  int             shortened_sent = 0;
  longint         cw_end_cycle       [$];

  always #1 clk = ~clk;

  cw_enc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tc_valid       (tc_valid),
      .tc_ready       (tc_ready),
      .tc_data        (tc_data),
      .tc_first       (tc_first),
      .tc_last        (tc_last),
      .tc_frame       (tc_frame),
      .enc_valid      (enc_valid),
      .enc_ready      (enc_ready),
      .enc_data       (enc_data),
      .enc_bytes      (enc_bytes),
      .enc_cw_last    (enc_cw_last),
      .enc_frame_first(enc_frame_first),
      .enc_frame_last (enc_frame_last),
      .enc_frame      (enc_frame),
      .enc_cfg_req    (enc_cfg_req),
      .enc_cfg_write  (enc_cfg_write),
      .enc_cfg_addr   (enc_cfg_addr),
      .enc_cfg_wdata  (enc_cfg_wdata),
      .enc_cfg_ack    (enc_cfg_ack),
      .enc_cfg_rdata  (enc_cfg_rdata),
      .enc_cfg_error  (enc_cfg_error)
  );

  function automatic void check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // input monitor: accepted words grouped into codewords by the stated rule
  enc_codeword expected[$];
  enc_codeword in_cw;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      expected.delete();
      in_cw = null;
    end else if (tc_valid && tc_ready) begin
      enc_word w;
      w = new();
      w.data = tc_data;
      w.first = tc_first;
      w.last = tc_last;
      w.frame = tc_frame;
      if (in_cw == null) begin
        in_cw = new();
        expected.push_back(in_cw);
      end
      in_cw.info.push_back(w);
      if (tc_last || in_cw.info.size() == INFO_WORDS) begin
        in_cw.complete = 1'b1;
        in_cw.ended_frame = tc_last;
        in_cw = null;
      end
    end
  end

  // output monitor and scoreboard
  enc_codeword out_cw;
  int out_index = 0;

  task automatic write_codeword(input enc_codeword sent, input enc_codeword got);
    $fwrite(sent_fd, "%0d %0d ", sent.info.size(), sent.info[0].frame);
    foreach (sent.info[i])
      for (int k = 0; k < 32; k++) $fwrite(sent_fd, "%02x", sent.info[i].data[8*k+:8]);
    $fwrite(sent_fd, "\n");
    $fwrite(out_fd, "%0d %0d ", got.info.size(), got.info[0].frame);
    foreach (got.info[i])
      for (int k = 0; k < 32; k++) $fwrite(out_fd, "%02x", got.info[i].data[8*k+:8]);
    foreach (got.parity[i]) begin
      for (int k = 0; k < ((i == PARITY_WORDS - 1) ? 16 : 32); k++) begin
        $fwrite(out_fd, "%02x", got.parity[i][8*k+:8]);
      end
    end
    $fwrite(out_fd, "\n");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      out_cw = null;
      out_index = 0;
    end else if (enc_valid && enc_ready) begin
      enc_codeword sent;
      last_progress = cycle;
      if (out_cw == null) out_cw = new();
      sent = (expected.size() != 0) ? expected[0] : null;
      if (sent == null) begin
        check(0, "output word with no codeword sent");
      end else if (!sent.complete || out_index < sent.info.size()) begin
        enc_word w;
        w = new();
        w.data = enc_data;
        w.first = enc_frame_first;
        w.frame = enc_frame;
        out_cw.info.push_back(w);
        check(enc_data == sent.info[out_index].data, $sformatf(
              "codeword %0d info word %0d data", codewords_seen, out_index));
        check(enc_bytes == 6'd32 && !enc_cw_last && !enc_frame_last, $sformatf(
              "codeword %0d info word %0d flags", codewords_seen, out_index));
        check(enc_frame_first == sent.info[out_index].first, $sformatf(
              "codeword %0d info word %0d frame_first", codewords_seen, out_index));
        check(enc_frame == sent.info[out_index].frame, $sformatf(
              "codeword %0d info word %0d frame counter", codewords_seen, out_index));
        out_index++;
      end else begin
        int p;
        bit tail;
        p = out_index - sent.info.size();
        tail = (p == PARITY_WORDS - 1);
        out_cw.parity.push_back(enc_data);
        check(!$isunknown(tail ? enc_data[127:0] : enc_data), $sformatf(
              "codeword %0d parity word %0d unknown bits", codewords_seen, p));
        check(enc_bytes == (tail ? 6'd16 : 6'd32) && enc_cw_last == tail && !enc_frame_first,
              $sformatf("codeword %0d parity word %0d flags", codewords_seen, p));
        check(enc_frame_last == (tail && sent.ended_frame), $sformatf(
              "codeword %0d parity word %0d frame_last", codewords_seen, p));
        check(enc_frame == sent.info[sent.info.size()-1].frame, $sformatf(
              "codeword %0d parity word %0d frame counter", codewords_seen, p));
        out_index++;
        if (tail) begin
          write_codeword(sent, out_cw);
          void'(expected.pop_front());
          out_cw = null;
          out_index = 0;
          codewords_seen++;
          cw_end_cycle.push_back(cycle);
        end
      end
    end
  end

  // output backpressure
  always @(posedge clk) begin
    enc_ready <= ($urandom_range(99) >= stall_pct);
  end

  // driver: drives on the falling edge, learns of each transfer from the monitor
  bit in_took = 1'b0;

  always @(posedge clk) in_took = tc_valid && tc_ready;

  task automatic send_frame(input enc_frame_item item);
    foreach (item.words[i]) begin
      if (gap_pct != 0 && $urandom_range(99) < gap_pct) begin
        tc_valid = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
      end
      tc_valid = 1'b1;
      tc_data  = item.words[i].data;
      tc_first = item.words[i].first;
      tc_last  = item.words[i].last;
      tc_frame = item.words[i].frame;
      @(negedge clk);
      while (!in_took) @(negedge clk);
    end
    tc_valid = 1'b0;
  endtask

  task automatic send_frames(input int count, input int fixed_full, inout logic [50:0] frame);
    for (int f = 0; f < count; f++) begin
      enc_frame_item item = new();
      item.frame = frame;
      item.fixed_full = fixed_full;
      if (!item.randomize()) $fatal(1, "frame randomization failed");
      send_frame(item);
      codewords_sent += item.full_count + 1;
      if (item.short_words < INFO_WORDS) shortened_sent++;
      frame++;
    end
  endtask

  // one configuration port access, held until its acknowledgment
  task automatic cfg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles = 0;
    @(negedge clk);
    enc_cfg_req   = 1'b1;
    enc_cfg_write = write;
    enc_cfg_addr  = addr;
    enc_cfg_wdata = wdata;
    @(negedge clk);
    while (enc_cfg_ack !== 1'b1 && wait_cycles < 12) begin
      wait_cycles++;
      @(negedge clk);
    end
    check(enc_cfg_ack === 1'b1, $sformatf("no acknowledgment for address 0x%05h", addr));
    rdata = enc_cfg_rdata;
    error = enc_cfg_error;
    enc_cfg_req = 1'b0;
  endtask

  // CODEWORDS and SHORTENED against the codewords the testbench completed,
  // each read low word first
  task automatic check_counters(input longint codewords, input longint shortened);
    logic [31:0] low, high;
    bit error_low, error_high;
    cfg_access(0, 20'h00000, '0, low, error_low);
    cfg_access(0, 20'h00004, '0, high, error_high);
    check(!error_low && !error_high && {high, low} == codewords, $sformatf(
          "CODEWORDS 0x%08h_%08h, expected %0d", high, low, codewords));
    cfg_access(0, 20'h00008, '0, low, error_low);
    cfg_access(0, 20'h0000C, '0, high, error_high);
    check(!error_low && !error_high && {high, low} == shortened, $sformatf(
          "SHORTENED 0x%08h_%08h, expected %0d", high, low, shortened));
  endtask

  task automatic drain();
    while (codewords_seen < codewords_sent) @(negedge clk);
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > 20000) $fatal(1, "watchdog: no encoder output for 20000 cycles");
  end

  initial begin
    string out_path, sent_path;
    logic [50:0] frame;
    enc_frame_item cut;
    int start;
    int base_seen;
    longint count_base;
    longint short_base;
    int full_frame;
    longint first_end, last_end;
    real per_cw;

    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("out=%s", out_path)) out_path = "enc_out.txt";
    if (!$value$plusargs("sent=%s", sent_path)) sent_path = "enc_sent.txt";
    if (!$value$plusargs("full_frame=%d", full_frame)) full_frame = 1;
    out_fd  = $fopen(out_path, "w");
    sent_fd = $fopen(sent_path, "w");
    if (out_fd == 0 || sent_fd == 0) $fatal(1, "cannot open the dump files");
    frame = 51'h7_0000_0000_0000;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // random gaps and backpressure
    gap_pct = 30;
    stall_pct = 40;
    send_frames(12, 0, frame);
    drain();
    $display("random phase: %0d codewords", codewords_seen);

    // input gaps only, so codewords often end with the FIFO empty
    start     = codewords_seen;
    stall_pct = 0;
    send_frames(6, 0, frame);
    drain();
    $display("input gaps only: %0d codewords", codewords_seen - start);
    check_counters(codewords_sent, shortened_sent);
    begin
      logic [31:0] value;
      bit error;
      cfg_access(1, 20'h00000, 32'h1, value, error);
      check(error, "a write to CODEWORDS answered without an error");
      cfg_access(0, 20'h00010, '0, value, error);
      check(error && value == 0, "an unmapped read answered without an error");
    end
    check_counters(codewords_sent, shortened_sent);
    gap_pct   = 30;
    stall_pct = 40;

    // reset in mid-frame, then traffic from the first cycle after it
    fork
      begin
        cut = new();
        cut.frame = frame;
        if (!cut.randomize()) $fatal(1, "frame randomization failed");
        send_frame(cut);
      end
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n    = 1'b0;
    tc_valid = 1'b0;
    repeat (3) @(negedge clk);
    codewords_sent = codewords_seen;
    rst_n = 1'b1;
    base_seen = codewords_seen;
    shortened_sent = 0;
    frame++;
    start = codewords_seen;
    send_frames(2, 0, frame);
    drain();
    check(codewords_seen > start, "no codeword after reset");
    $display("after reset: %0d codewords", codewords_seen - start);
    check_counters(codewords_seen - base_seen, shortened_sent);

    // Counters are set just below 2^32 so that the full-rate run carries
    // them into the high word while the first low read is taken.
    @(negedge clk);
    u_dut.u_regs.enc_codewords = 64'h0000_0000_FFFF_FFF8;
    u_dut.u_regs.enc_shortened = 64'h0000_0000_FFFF_FFFF;
    count_base = 64'h0000_0000_FFFF_FFF8 - (codewords_seen - base_seen);
    short_base = 64'h0000_0000_FFFF_FFFF - shortened_sent;

    // full rate, no backpressure: steady-state cycles per codeword
    gap_pct   = 0;
    stall_pct = 0;
    start     = codewords_seen;
    send_frames(1, (full_frame != 0) ? 361 : 12, frame);
    drain();
    first_end = cw_end_cycle[start+2];
    last_end  = cw_end_cycle[codewords_seen-2];
    per_cw    = real'(last_end - first_end) / real'(codewords_seen - 2 - (start + 2));
    $display("full rate: %0d codewords, %0.2f cycles per full codeword", codewords_seen - start,
             per_cw);
    check(per_cw <= 124.0, $sformatf("%0.2f cycles per codeword, over 124", per_cw));
    check_counters(count_base + (codewords_seen - base_seen), short_base + shortened_sent);

    $fclose(out_fd);
    $fclose(sent_fd);
    $display("codewords dumped: %0d", codewords_seen);
    failed += u_dut.u_enc_checker.errors;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "encoder test failed");
    $finish;
  end

endmodule
