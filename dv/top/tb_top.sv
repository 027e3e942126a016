// Top-level testbench: cw_olt with its agents, models and scoreboard

`timescale 1ns / 1ps

module tb_top #(
    parameter ONU_COUNT = 16,
    parameter ALLOC_COUNT = 128,
    parameter PORT_COUNT = 4096,
    parameter DEC_P = 2,
    parameter DSQ_CELLS = 8192,
    parameter USR_CELLS = 8192
);
  import cw_tb_pkg::*;

  logic clk = 1'b0;
  always #1.389 clk = ~clk;

  cw_axis_if ds_if (.clk(clk));
  cw_axis_if us_if (.clk(clk));
  cw_ser_if ser_if (.clk(clk));
  cw_rx_if rx_if (.clk(clk));
  cw_apb_if apb_if (.clk(clk));
  cw_cpu_if cpu_if (.clk(clk));
  cw_reset_if reset_if (.clk(clk));

  cw_olt #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .PORT_COUNT (PORT_COUNT),
      .DEC_P      (DEC_P),
      .DSQ_CELLS  (DSQ_CELLS),
      .USR_CELLS  (USR_CELLS)
  ) u_olt (
  `include "cw_olt_connect.svh"
  );

  // port rules that hold in every test
  `include "cw_olt_port_checkers.svh"

  // once the first word is out, the serializer never waits for data
  logic ser_started;
  always @(posedge clk or negedge reset_if.rst_n) begin
    if (!reset_if.rst_n) ser_started <= 1'b0;
    else if (ser_if.valid && ser_if.ready) ser_started <= 1'b1;
  end

  ser_never_starved :
  assert property (@(posedge clk) disable iff (!reset_if.rst_n)
      ser_started && ser_if.ready |-> ser_if.valid)
  else $error("serializer ready without valid after the first word");

  apb_ready_bound :
  assert property (@(posedge clk) disable iff (!reset_if.rst_n)
      apb_if.psel && apb_if.penable |-> ##[0:16] apb_if.pready)
  else $error("PREADY later than 16 cycles into the access phase");

  win_fields_known :
  assert property (@(posedge clk) disable iff (!reset_if.rst_n) rx_if.win_valid |-> !$isunknown(
      {rx_if.win_quiet, rx_if.win_frame, rx_if.win_start, rx_if.win_length, rx_if.win_rate}
  ))
  else $error("window command with unknown fields");

  outputs_known :
  assert property (@(posedge clk) disable iff (!reset_if.rst_n) !$isunknown(
      {
        ds_if.tready,
        us_if.tvalid,
        ser_if.valid,
        rx_if.win_valid,
        cpu_if.s_tready,
        cpu_if.m_tvalid,
        apb_if.pready
      }
  ))
  else $error("control output unknown out of reset");

  `include "tests/cw_top_tests.svh"
  `include "tests/cw_ctl_tests.svh"
  `include "tests/cw_usd_top_tests.svh"
  `include "tests/cw_usd_move_tests.svh"
  `include "tests/cw_act_tests.svh"
  `include "tests/cw_grant_tests.svh"
  `include "tests/cw_act25_tests.svh"
  `include "tests/cw_bwa_top_tests.svh"
  `include "tests/cw_bwa_fix_tests.svh"
  `include "tests/cw_usa_top_tests.svh"
  `include "tests/cw_port_reset_tests.svh"
  `include "tests/cw_fix_ctl_tests.svh"
  `include "tests/cw_review_tests.svh"
  `include "tests/cw_meet_tests.svh"
  `include "tests/cw_cover_close_tests.svh"
  `include "tests/cw_ver1_tests.svh"
  `include "tests/cw_ver2_tests.svh"

  // FNV-1a of the test's name, folded with the run's seed
  function automatic int unsigned test_seed(int unsigned run_seed, string name);
    int unsigned hash;
    hash = 32'h811c9dc5;
    foreach (name[i]) hash = (hash ^ {24'd0, name[i]}) * 32'h0100_0193;
    return (hash ^ run_seed) * 32'h0100_0193;
  endfunction

  initial begin
    string name;
    string dump_path;
    int unsigned run_seed;
    cw_env env;
    cw_top_test test;
    // A falling edge just after time 0 lets the asynchronous resets act at
    // once, as they do in silicon, whatever state the run starts from.
    reset_if.rst_n = 1'b1;
    #0.5 reset_if.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    // Every test draws from a stream of its own before the environment is
    // built. A process's generator is otherwise seeded by its place among
    // the module's processes, so a block added later would move the stimulus.
    if (!$value$plusargs("SEED=%d", run_seed) && !$value$plusargs("verilator+seed+%d", run_seed))
      $fatal(1, "no run seed: give +SEED=<n>");
    process::self().srandom(test_seed(run_seed, name));
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "codewords.txt";
    env = new(ds_if, us_if, ser_if, rx_if, apb_if, cpu_if, reset_if, dump_path);
    env.scoreboard.ds_buffer_cells = DSQ_CELLS;
    env.set_build(ONU_COUNT, ALLOC_COUNT);
    test = cw_top_test::create(name, env);
    if (test == null) test = cw_ctl_create(name, env);
    if (test == null) test = cw_usd_create(name, env);
    if (test == null) test = cw_usd_move_create(name, env);
    if (test == null) test = cw_act_create(name, env);
    if (test == null) test = cw_act25_create(name, env);
    if (test == null) test = cw_grant_create(name, env);
    if (test == null) test = cw_bwa_create(name, env);
    if (test == null) test = cw_bwa_fix_create(name, env);
    if (test == null) test = cw_usa_create(name, env);
    if (test == null) test = cw_review_create(name, env);
    if (test == null) test = cw_cov_create(name, env);
    if (test == null) test = cw_port_reset_create(name, env);
    if (test == null) test = cw_fix_ctl_create(name, env);
    if (test == null) test = cw_meet_create(name, env);
    if (test == null) test = cw_cover_close_create(name, env);
    if (test == null) test = cw_ver1_create(name, env);
    if (test == null) test = cw_ver2_create(name, env);
    if (test == null) $fatal(1, "no test named %s", name);
    test.run();
  end

  // cycle watchdog, stretched by tests that run longer
  longint unsigned watchdog_cycles = 40 * CW_FRAME_CYCLES;
  initial begin
    longint unsigned count;
    count = 0;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    forever begin
      @(posedge clk);
      count++;
      if (count > watchdog_cycles) $fatal(1, "watchdog: no end after %0d cycles", count);
    end
  end
endmodule
