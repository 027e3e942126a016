// Syndrome check testbench: serves output entries from a vector file to
// cw_dec_check as the output RAMs would, and compares ok with NumPy's
module tb_dec_check;

  parameter int DEC_P = 8;

  `include "cw_params.vh"
  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"
  `include "cw_dec_select.vh"

  localparam int Z = LDPC_Z;
  localparam int Places = DEC_BANK_PLACES / DEC_P;
  localparam int Reads = 7 * LDPC_ROW_WEIGHT / DEC_P;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic check_start;
  logic check_read;
  logic [DEC_P*PLACE_W-1:0] check_place;
  logic [DEC_P*Z-1:0] check_data;
  logic check_done;
  logic check_ok;

  cw_dec_check #(
      .DEC_P(DEC_P)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_start(check_start),
      .check_read (check_read),
      .check_place(check_place),
      .check_data (check_data),
      .check_done (check_done),
      .check_ok   (check_ok)
  );

  // the entry being checked, one block column of decisions each
  logic [Z-1:0] columns[LDPC_COLS];

  // each lane reads its own bank, data one cycle after the place
  always @(posedge clk) begin
    for (int lane = 0; lane < DEC_P; lane++) begin
      int place;
      int column;
      place = int'(check_place[lane*PLACE_W+:PLACE_W]);
      column = (place < Places) ? int'(BANK_COL[(lane*Places+place)*LDPC_COL_W+:LDPC_COL_W])
          : DEC_BANK_NONE;
      check_data[lane*Z+:Z] <= (check_read && column < LDPC_COLS) ? columns[column] : 'x;
    end
  end

  initial begin
    string path;
    string name;
    int fd;
    int expected;
    int passed;
    int failed;
    int cycles;
    logic [Z-1:0] value;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    check_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while ($fscanf(
        fd, " E %d %s", expected, name
    ) == 2) begin
      for (int column = 0; column < LDPC_COLS; column++) begin
        if ($fscanf(fd, " %h", value) != 1) $fatal(1, "entry %s is cut short", name);
        columns[column] = value;
      end
      check_start = 1'b1;
      @(negedge clk);
      check_start = 1'b0;
      cycles = 1;
      while (!check_done) begin
        @(negedge clk);
        cycles++;
        if (cycles > Reads + 10) $fatal(1, "entry %s: no result after %0d cycles", name, cycles);
      end
      if (check_ok === expected[0] && cycles == Reads + 3) begin
        passed++;
      end else begin
        failed++;
        $error("entry %s: ok %b after %0d cycles, NumPy syndrome gives ok %0d in %0d", name,
               check_ok, cycles, expected, Reads + 3);
      end
      repeat (2) @(negedge clk);
    end
    $fclose(fd);
    if (passed + failed == 0) $fatal(1, "no entries in %s", path);
    $display("tb_dec_check: P=%0d, %0d entries", DEC_P, passed + failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dec_check failed");
    $finish;
  end

endmodule
