// RAM wrappers against plain arrays, over shapes that take every macro, tiles
// of uneven depth, packed words and register arrays

// one two-port shape: random reads and writes, same-address pairs included
module tb_ram_1r1w_case #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 256,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic ram_read = 1'b0;
  logic ram_write = 1'b0;
  logic [ADDR_W-1:0] ram_raddr = '0;
  logic [ADDR_W-1:0] ram_waddr = '0;
  logic [WIDTH-1:0] ram_wdata = '0;
  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic pending = 1'b0;

  cw_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_read (ram_read),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_write(ram_write),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  // Fill a variable 32 bits wider than the word, so that no part-select runs
  // past its top. Verilator leaves the bits of such a select above the word
  // set, and they spill into the next word of a packed macro row.
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    for (int k = 0; k < WIDTH; k += 32) bits[k+:32] = $urandom();
    return bits[WIDTH-1:0];
  endfunction

  initial begin
    checks = 0;
    errors = 0;
    done   = 1'b0;

    // fill
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      ram_write = 1'b1;
      ram_waddr = ADDR_W'(a);
      ram_wdata = random_word();
      model[a]  = ram_wdata;
    end

    // traffic; read data is held between reads
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (pending) begin
        checks++;
        if (ram_rdata !== expected) begin
          errors++;
          if (errors <= 5) $error("%m: read %h, expected %h", ram_rdata, expected);
        end
      end
      ram_read  = $urandom_range(1);
      ram_write = $urandom_range(1);
      ram_raddr = ADDR_W'($urandom_range(DEPTH - 1));
      ram_waddr = ($urandom_range(3) == 0) ? ram_raddr : ADDR_W'($urandom_range(DEPTH - 1));
      ram_wdata = random_word();
      if (ram_read) begin
        expected = model[ram_raddr];
        pending  = 1'b1;
      end
      if (ram_write) model[ram_waddr] = ram_wdata;
    end
    done = 1'b1;
  end
endmodule

// one one-port shape: random reads and writes
module tb_ram_sp_case #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 1024,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic ram_en = 1'b0;
  logic ram_write = 1'b0;
  logic [ADDR_W-1:0] ram_addr = '0;
  logic [WIDTH-1:0] ram_wdata = '0;
  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic pending = 1'b0;

  cw_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_write(ram_write),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Fill a variable 32 bits wider than the word, so that no part-select runs
  // past its top. Verilator leaves the bits of such a select above the word
  // set, and they spill into the next word of a packed macro row.
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    for (int k = 0; k < WIDTH; k += 32) bits[k+:32] = $urandom();
    return bits[WIDTH-1:0];
  endfunction

  initial begin
    checks = 0;
    errors = 0;
    done   = 1'b0;

    // fill
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      ram_en    = 1'b1;
      ram_write = 1'b1;
      ram_addr  = ADDR_W'(a);
      ram_wdata = random_word();
      model[a]  = ram_wdata;
    end

    // traffic; read data is held through writes and idle cycles
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (pending) begin
        checks++;
        if (ram_rdata !== expected) begin
          errors++;
          if (errors <= 5) $error("%m: read %h, expected %h", ram_rdata, expected);
        end
      end
      ram_en    = $urandom_range(1);
      ram_write = $urandom_range(1);
      ram_addr  = ADDR_W'($urandom_range(DEPTH - 1));
      ram_wdata = random_word();
      if (ram_en && !ram_write) begin
        expected = model[ram_addr];
        pending  = 1'b1;
      end
      if (ram_en && ram_write) model[ram_addr] = ram_wdata;
    end
    done = 1'b1;
  end
endmodule

module tb_ram;
  localparam int CASES = 14;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int checks[CASES];
  int errors[CASES];
  logic [CASES-1:0] done;

  // two-port: packed words, many tiles, uneven depth, each macro shape, registers
  tb_ram_1r1w_case #(
      .WIDTH(9),
      .DEPTH(4096)
  ) u_packed (
      .clk(clk),
      .checks(checks[0]),
      .errors(errors[0]),
      .done(done[0])
  );
  tb_ram_1r1w_case #(
      .WIDTH(11),
      .DEPTH(1024)
  ) u_packed_odd (
      .clk(clk),
      .checks(checks[1]),
      .errors(errors[1]),
      .done(done[1])
  );
  tb_ram_1r1w_case #(
      .WIDTH(145),
      .DEPTH(4096)
  ) u_sliced (
      .clk(clk),
      .checks(checks[2]),
      .errors(errors[2]),
      .done(done[2])
  );
  tb_ram_1r1w_case #(
      .WIDTH(256),
      .DEPTH(32)
  ) u_wide (
      .clk(clk),
      .checks(checks[3]),
      .errors(errors[3]),
      .done(done[3])
  );
  tb_ram_1r1w_case #(
      .WIDTH(56),
      .DEPTH(16069)
  ) u_deep (
      .clk(clk),
      .checks(checks[4]),
      .errors(errors[4]),
      .done(done[4])
  );
  tb_ram_1r1w_case #(
      .WIDTH(133),
      .DEPTH(48)
  ) u_two_tiles (
      .clk(clk),
      .checks(checks[5]),
      .errors(errors[5]),
      .done(done[5])
  );
  tb_ram_1r1w_case #(
      .WIDTH(34),
      .DEPTH(1026)
  ) u_uneven (
      .clk(clk),
      .checks(checks[6]),
      .errors(errors[6]),
      .done(done[6])
  );
  tb_ram_1r1w_case #(
      .WIDTH(8),
      .DEPTH(256)
  ) u_registers (
      .clk(clk),
      .checks(checks[7]),
      .errors(errors[7]),
      .done(done[7])
  );
  tb_ram_1r1w_case #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_64x64 (
      .clk(clk),
      .checks(checks[8]),
      .errors(errors[8]),
      .done(done[8])
  );

  // one-port: each macro shape, registers
  tb_ram_sp_case #(
      .WIDTH(8),
      .DEPTH(1024)
  ) u_sp_512x8 (
      .clk(clk),
      .checks(checks[9]),
      .errors(errors[9]),
      .done(done[9])
  );
  tb_ram_sp_case #(
      .WIDTH(512),
      .DEPTH(1024)
  ) u_sp_256x256 (
      .clk(clk),
      .checks(checks[10]),
      .errors(errors[10]),
      .done(done[10])
  );
  tb_ram_sp_case #(
      .WIDTH(130),
      .DEPTH(128)
  ) u_sp_128x64 (
      .clk(clk),
      .checks(checks[11]),
      .errors(errors[11]),
      .done(done[11])
  );
  tb_ram_sp_case #(
      .WIDTH(32),
      .DEPTH(1024)
  ) u_sp_256x32 (
      .clk(clk),
      .checks(checks[12]),
      .errors(errors[12]),
      .done(done[12])
  );
  tb_ram_sp_case #(
      .WIDTH(22),
      .DEPTH(128)
  ) u_sp_registers (
      .clk(clk),
      .checks(checks[13]),
      .errors(errors[13]),
      .done(done[13])
  );

  initial begin
    static int passed = 0;
    static int failed = 0;
    wait (&done);
    for (int k = 0; k < CASES; k++) begin
      if (errors[k] == 0 && checks[k] > 5000) passed++;
      else failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM wrapper mismatches");
    $finish;
  end

  // cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > 60000) $fatal(1, "watchdog: RAM cases did not finish");
  end
endmodule
