// Self-test of the shared RTL: HEC generator and checker, flop and RAM FIFOs,
// skid buffer
module tb_common;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = ~clk;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // HEC
  logic [50:0] hec_fields;
  logic [63:0] hec_struct;
  logic [63:0] hec_received;
  logic [63:0] hec_fixed;
  logic hec_ok, hec_corrected, hec_bad;

  cw_hec_gen u_gen (
      .hec_fields(hec_fields),
      .hec_struct(hec_struct)
  );

  cw_hec_check u_check (
      .hec_in       (hec_received),
      .hec_out      (hec_fixed),
      .hec_ok       (hec_ok),
      .hec_corrected(hec_corrected),
      .hec_bad      (hec_bad)
  );

  task automatic run_hec(input string path);
    int fd;
    logic [63:0] fields, word, received;
    int ok, corrected;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      failed++;
      $error("cannot open %s", path);
      return;
    end
    while ($fscanf(fd, "%h %h %h %d %d %s", fields, word, received, ok, corrected, kind) == 6) begin
      hec_fields = fields[50:0];
      hec_received = received;
      #1;
      check(hec_struct == word, $sformatf("HEC of %h: %h, expected %h", fields, hec_struct, word));
      check(hec_ok == ok[0], $sformatf("ok flag of %h", received));
      if (kind == "s" || kind == "c") begin
        check(hec_fixed == word && !hec_bad, $sformatf("correction of %h", received));
        check(hec_corrected == corrected[0], $sformatf("corrected flag of %h", received));
      end else begin
        check(hec_fixed != word, $sformatf("double error %h taken as the sent word", received));
      end
    end
    $fclose(fd);
  endtask

  // FIFOs under random push and pop
  localparam WIDTH = 16;
  logic in_valid, out_ready;
  logic [WIDTH-1:0] in_data;
  logic flop_in_ready, flop_out_valid, ram_in_ready, ram_out_valid;
  logic skid_in_ready, skid_out_valid;
  logic [WIDTH-1:0] flop_out_data, ram_out_data, skid_out_data;
  logic [3:0] flop_count;
  logic [5:0] ram_count;

  cw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(5)
  ) u_flop (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (in_valid),
      .fifo_in_ready (flop_in_ready),
      .fifo_in_data  (in_data),
      .fifo_out_valid(flop_out_valid),
      .fifo_out_ready(out_ready),
      .fifo_out_data (flop_out_data),
      .fifo_count    (flop_count[2:0])
  );

  cw_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(16)
  ) u_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (in_valid),
      .fifo_in_ready (ram_in_ready),
      .fifo_in_data  (in_data),
      .fifo_out_valid(ram_out_valid),
      .fifo_out_ready(out_ready),
      .fifo_out_data (ram_out_data),
      .fifo_count    (ram_count[4:0])
  );

  // The skid buffer's outputs are registers: ready may only change at a clock
  // edge, and it holds at most two words.
  cw_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (in_valid),
      .skid_in_ready (skid_in_ready),
      .skid_in_data  (in_data),
      .skid_out_valid(skid_out_valid),
      .skid_out_ready(out_ready),
      .skid_out_data (skid_out_data)
  );

  logic [WIDTH-1:0] flop_model[$];
  logic [WIDTH-1:0] ram_model[$];
  logic [WIDTH-1:0] skid_model[$];
  int flop_pops;
  int ram_pops;
  int skid_pops;
  int skid_full_cycles;

  // both FIFOs see the same stimulus and are checked every cycle
  task automatic run_fifo(input int cycles, input int push_pct, input int pop_pct);
    logic [WIDTH-1:0] expected;
    flop_pops = 0;
    ram_pops  = 0;
    skid_pops = 0;
    @(posedge clk);
    #0.1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      in_valid  = ($urandom_range(99) < push_pct);
      in_data   = $urandom;
      out_ready = ($urandom_range(99) < pop_pct);
      @(negedge clk);
      if (flop_out_valid && out_ready) begin
        expected = (flop_model.size() != 0) ? flop_model.pop_front() : 'x;
        check(flop_out_data === expected, "flop FIFO data out of order");
        flop_pops++;
      end
      if (ram_out_valid && out_ready) begin
        expected = (ram_model.size() != 0) ? ram_model.pop_front() : 'x;
        check(ram_out_data === expected, "RAM FIFO data out of order");
        ram_pops++;
      end
      check(skid_out_valid === (skid_model.size() != 0), "skid buffer valid differs from its words");
      check(skid_in_ready === (skid_model.size() < 2), "skid buffer ready differs from its room");
      if (skid_model.size() == 2) skid_full_cycles++;
      if (skid_out_valid && out_ready) begin
        expected = (skid_model.size() != 0) ? skid_model.pop_front() : 'x;
        check(skid_out_data === expected, "skid buffer data out of order");
        skid_pops++;
      end
      if (in_valid && flop_in_ready) flop_model.push_back(in_data);
      if (in_valid && ram_in_ready) ram_model.push_back(in_data);
      if (in_valid && skid_in_ready) skid_model.push_back(in_data);
      @(posedge clk);
      #0.1;
    end
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (push_pct > 0 && pop_pct > 0) begin
      check(flop_pops > cycles / 10, $sformatf("flop FIFO moved too little data (%0d pops)", flop_pops));
      check(ram_pops > cycles / 10, $sformatf("RAM FIFO moved too little data (%0d pops)", ram_pops));
      check(skid_pops > cycles / 10, $sformatf("skid buffer moved too little data (%0d pops)", skid_pops));
    end
  endtask

  task automatic pulse_reset();
    rst_n = 1'b0;
    flop_model.delete();
    ram_model.delete();
    skid_model.delete();
    repeat (2) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  initial begin
    string path;
    flop_count[3] = 1'b0;
    ram_count[5]  = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    if (!$value$plusargs("hec=%s", path)) path = "hec.txt";
    run_hec(path);
    repeat (3) @(posedge clk);
    pulse_reset();
    run_fifo(4000, 60, 60);
    run_fifo(4000, 70, 50);
    pulse_reset();
    run_fifo(4000, 40, 90);
    run_fifo(4000, 100, 100);
    run_fifo(2000, 100, 0);
    run_fifo(2000, 0, 100);
    check(flop_model.size() == 0 && !flop_out_valid, "flop FIFO not empty after draining");
    check(ram_model.size() == 0 && !ram_out_valid, "RAM FIFO not empty after draining");
    check(skid_model.size() == 0 && !skid_out_valid, "skid buffer not empty after draining");
    check(skid_full_cycles > 0, "skid buffer never held two words");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common RTL self-test failed");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog: common RTL self-test stalled");
  end

endmodule
