// Self-test of the top-level environment: agents against the line model

module tb_loop;
  import cw_tb_pkg::*;

  logic clk = 1'b0;
  always #1.389 clk = ~clk;

  cw_ser_if ser_if (.clk(clk));
  cw_rx_if rx_if (.clk(clk));

  localparam int Teqd = 1;
  localparam int Frames = 6;

  class loop_test;
    cw_ds_builder builder;
    cw_ser_model ser;
    cw_onu onu;
    cw_rx_model rx;
    cw_us_receiver line;
    cw_scoreboard scoreboard;
    cw_cw_dump dump;
    cw_grant grants[$];
    int unsigned passed;
    int unsigned failed;

    function void check(bit condition, string text);
      if (condition) passed++;
      else begin
        failed++;
        $error("loop: %s", text);
      end
    endfunction

    function new(string dump_path);
      cw_grant grant;
      scoreboard = new;
      builder = new(ser_if);
      ser = new(ser_if);
      ser.bursty = 1;
      rx = new(rx_if);
      rx.teqd = Teqd;
      line = new(rx_if);
      line.scoreboard = scoreboard;
      dump = new(dump_path);
      onu = new("onu0", 3, 1'b0);
      onu.parser.dump = dump;
      onu.dump = dump;
      onu.rx = rx;
      onu.scoreboard = scoreboard;
      onu.add_alloc(12'h100, 12'h200);
      onu.own_port(12'h010);
      onu.own_port(12'h011);
      ser.listeners.push_back(onu.parser);
      scoreboard.idle_watcher = 3;

      // two one-allocation bursts per frame, the second the smallest one
      grant = new;
      grant.alloc = 12'h100;
      grant.start = 10000;
      grant.size = 400;
      grants.push_back(grant);
      grant = new;
      grant.alloc = 12'h100;
      grant.start = 40000;
      grant.size = 0;
      grants.push_back(grant);
      builder.grants = grants;
    endfunction

    function void add_faults();
      cw_burst_fault fault;
      fault = new;
      fault.frame = 2;
      fault.burst_index = 0;
      fault.missing = 1;
      onu.faults.push_back(fault);
      fault = new;
      fault.frame = 3;
      fault.burst_index = 0;
      fault.delimiter_errors = 6;
      onu.faults.push_back(fault);
      fault = new;
      fault.frame = 4;
      fault.burst_index = 0;
      fault.corrupt_codeword = 1;
      onu.faults.push_back(fault);
    endfunction

    function void add_traffic();
      for (int i = 0; i < 120; i++) begin
        cw_eth_frame frame = new;
        frame.id = i;
        if (!frame.randomize() with {port inside {12'h010, 12'h011};})
          $fatal(1, "randomize failed");
        builder.frames.push_back(frame);
        scoreboard.ds_accepted(frame, 0);
      end
      for (int i = 0; i < 40; i++) begin
        cw_eth_frame frame = new;
        frame.id = 1000 + i;
        frame.max_length = 1500;
        if (!frame.randomize() with {port == 12'h200;}) $fatal(1, "randomize failed");
        onu.allocs[12'h100].frames.push_back(frame);
      end
    endfunction

    task windows();
      wait (ser.started);
      rx.set_t0(ser.t0_cycle);
      for (int frame = 0; frame < Frames - Teqd; frame++)
        foreach (grants[g]) begin
          longint unsigned open = rx.unit_millicycle(frame, grants[g].start) / 1000;
          while (rx.cycle + 4000 < open) @(posedge clk);
          line.issue(frame, grants[g]);
        end
    endtask

    // HEC and single-error correction against vectors from an independent script
    function void check_hec(string path);
      int fd = $fopen(path, "r");
      int count = 0;
      bit [50:0] fields;
      bit [63:0] word, received;
      int ok, corrected_flag;
      string kind;
      if (fd == 0) begin
        check(0, $sformatf("no HEC vectors in %s", path));
        return;
      end
      while ($fscanf(
          fd, "%h %h %h %d %d %s", fields, word, received, ok, corrected_flag, kind
      ) == 6) begin
        bit [63:0] value = received;
        bit corrected;
        bit good = cw_util::check_struct(value, corrected);
        check(cw_util::make_struct(fields) == word, $sformatf("HEC of %013h", fields));
        if (kind == "c") check(good && !corrected && value == word, "clean structure");
        else if (kind == "s") check(good && corrected && value == word, "single error corrected");
        else check(!good || value != word, "double error taken for the sent word");
        count++;
      end
      $fclose(fd);
      check(count > 100, $sformatf("only %0d HEC vectors", count));
    endfunction

    task run();
      string hec_path;
      if ($value$plusargs("HEC=%s", hec_path)) check_hec(hec_path);
      else check(0, "no +HEC vector file");
      add_faults();
      add_traffic();
      fork
        builder.run();
        ser.run();
        rx.monitor_windows();
        rx.deliver();
        line.run();
        windows();
      join_none
      while (rx.cycle < longint'(Frames) * CW_FRAME_CYCLES + 2000) @(posedge clk);
      dump.close();
      scoreboard.final_check(rx.cycle - 10000);
      scoreboard.report();
      check(onu.errors == 0, "ONU model errors");
      check(onu.parser.errors == 0, "downstream parser errors");
      check(onu.parser.codeword_failures == 0, "downstream codewords fail the parity check");
      check(onu.parser.frames_seen >= Frames - 1, "downstream frames parsed");
      check(rx.errors == 0, "receiver model errors");
      check(line.errors == 0, "line model errors");
      check(line.bursts_missing == 1, $sformatf(
            "%0d bursts missing, expected 1", line.bursts_missing));
      check(line.bursts_found == 2 * (Frames - Teqd) - 1, $sformatf(
            "%0d bursts found", line.bursts_found));
      check(line.codewords_bad == 1, $sformatf("%0d bad codewords, expected 1", line.codewords_bad
            ));
      check(scoreboard.ds_delivered > 100, $sformatf(
            "only %0d downstream frames", scoreboard.ds_delivered));
      check(scoreboard.us_delivered >= 8, $sformatf(
            "only %0d upstream frames", scoreboard.us_delivered));
      check(scoreboard.us_errored + scoreboard.us_lost >= 1, "no frame lost to the faults");
      $display("loop: %0d codewords dumped, %0d downstream frames, %0d bursts, %0d windows",
               dump.count, onu.parser.frames_seen, onu.bursts_sent, rx.windows_delivered);
      passed += scoreboard.passed;
      failed += scoreboard.failed;
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "loop self-test failed");
      $finish;
    endtask
  endclass

  initial begin
    string dump_path;
    loop_test test;
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "codewords.txt";
    test = new(dump_path);
    test.run();
  end

  // cycle watchdog
  initial begin
    repeat (8 * CW_FRAME_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: loop self-test stalled");
  end
endmodule
