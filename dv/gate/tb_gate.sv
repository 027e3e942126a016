// Gate-level run of the synthesized block from unknown state: reset with
// every control output known, then frames both ways through the top-level
// agents and scoreboard

`timescale 1ns / 1ps

module tb_gate;
  import cw_tb_pkg::*;

  // release build of make pnr
  localparam ONU_COUNT = 128;
  localparam ALLOC_COUNT = 1024;
  localparam DSQ_CELLS = 1024;

  logic clk = 1'b0;
  always #1.389 clk = ~clk;

  cw_axis_if ds_if (.clk(clk));
  cw_axis_if us_if (.clk(clk));
  cw_ser_if ser_if (.clk(clk));
  cw_rx_if rx_if (.clk(clk));
  cw_apb_if apb_if (.clk(clk));
  cw_cpu_if cpu_if (.clk(clk));
  cw_reset_if reset_if (.clk(clk));

  cw_olt u_olt (
  `include "cw_olt_connect.svh"
  );

  // The netlist has no parameters. A check of this bench on the RTL
  // (+define+RTL) sets those of the release build.
`ifdef RTL
  defparam u_olt.DEC_P = 2, u_olt.DSQ_CELLS = DSQ_CELLS, u_olt.USR_CELLS = 1024;
`endif

  `include "cw_olt_port_checkers.svh"

  // control outputs, from the eighth cycle of reset on
  wire [8:0] controls = {
    ds_if.tready,
    us_if.tvalid,
    ser_if.valid,
    rx_if.win_valid,
    apb_if.pready,
    apb_if.pslverr,
    cpu_if.s_tready,
    cpu_if.m_tvalid,
    apb_if.irq
  };
  longint cycle = 0;
  int unknown_cycles = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > 8 && $isunknown(controls)) begin
      unknown_cycles++;
      if (unknown_cycles <= 5) $error("cycle %0d: control outputs unknown: %b", cycle, controls);
    end
  end

  // serializer words with unknown bits once it has started
  int unknown_words = 0;
  always @(posedge clk) begin
    if (reset_if.rst_n === 1'b1 && ser_if.valid === 1'b1 && ser_if.ready === 1'b1
        && $isunknown(ser_if.data))
      unknown_words++;
  end

  // The first landing's configuration of the top-level traffic test, with
  // fewer frames: one 10 Gb/s ONU with two fixed allocations and four
  // downstream port IDs
  class cw_gate_test;
    cw_env env;
    cw_map_check map_check = new;
    int ds_frames = 16;
    int us_frames = 2;
    int run_frames = 2;
    int drain_frames = 1;
    bit [11:0] ds_ports[$];

    function new(cw_env test_env);
      env = test_env;
      void'($value$plusargs("RUN_FRAMES=%d", run_frames));
      void'($value$plusargs("DRAIN_FRAMES=%d", drain_frames));
    endfunction

    function void setup();
      cw_onu_setup   onu = new;
      cw_grant_setup grant;
      onu.onu_id = 5;
      onu.rate = CW_RATE_10G;
      onu.allocs = '{12'h040, 12'h041};
      onu.us_ports = '{12'h300, 12'h301};
      onu.ds_ports = '{12'h010, 12'h011, 12'h012, 12'h013};
      ds_ports = onu.ds_ports;
      void'(env.add_onu(onu));
      grant = new;
      grant.alloc = 12'h040;
      grant.onu_id = onu.onu_id;
      grant.size = 1000;
      env.grants.push_back(grant);
      grant = new;
      grant.alloc = 12'h041;
      grant.onu_id = onu.onu_id;
      grant.size = 120;
      grant.bursts = 2;
      env.grants.push_back(grant);
      map_check.add_onu(onu.onu_id, onu.rate,
                        onu.guard_units + (onu.preamble_bytes + 8 + CW_US_BYTES_PER_UNIT_10G - 1)
                        / CW_US_BYTES_PER_UNIT_10G, 0);
      map_check.commit(env.grants);
      map_check.structure_cap = 2 * ALLOC_COUNT;
      env.onus[0].parser.map_check = map_check;
    endfunction

    function void queue_traffic();
      for (int i = 0; i < ds_frames; i++) begin
        cw_eth_frame frame = new;
        frame.id = i;
        frame.min_length = 64;
        frame.max_length = 1600;
        if (!frame.randomize() with {port inside {ds_ports};}) $fatal(1, "randomize failed");
        env.source.pending.push_back(frame);
      end
      foreach (env.onus[0].allocs[a]) begin
        cw_alloc_queue queue = env.onus[0].allocs[a];
        for (int i = 0; i < us_frames; i++) begin
          cw_eth_frame frame = new;
          frame.id = 100000 + 1000 * a + i;
          frame.min_length = 64;
          frame.max_length = 400;
          if (!frame.randomize() with {port == queue.ports[0];}) $fatal(1, "randomize failed");
          queue.frames.push_back(frame);
        end
      end
    endfunction

    function bit us_idle();
      foreach (env.onus[0].allocs[a]) if (env.onus[0].allocs[a].frames.size() != 0) return 0;
      return 1;
    endfunction

    // progress every 5,000 cycles, since a gate-level frame takes long
    task wait_frames(int count);
      for (int i = 0; i < count * CW_FRAME_CYCLES; i++) begin
        @(posedge clk);
        if (env.cycle % 5000 == 0)
          $display("progress: cycle %0d, downstream %0d of %0d delivered, upstream %0d of %0d, %0d failed",
                   env.cycle, env.scoreboard.ds_delivered, env.scoreboard.ds_accepted_frames,
                   env.scoreboard.us_delivered, env.scoreboard.us_sent_frames,
                   env.failed + env.scoreboard.failed);
      end
    endtask

    // decoder counters against the codewords the ONU put on the line
    task check_decoder();
      bit [31:0] value[6];
      bit slverr;
      int codewords_min, codewords_max, failed_min, failed_max;
      env.rx.expected_decoder(env.cycle, codewords_min, codewords_max, failed_min, failed_max);
      for (int i = 0; i < 6; i++) begin
        env.regs.read(CW_UNIT_DEC, 20'h010 + 4 * i, value[i], slverr);
        env.check(!slverr, $sformatf("decoder register 0x%03h refused", 16 + 4 * i));
      end
      $display("decoder: %0d codewords, %0d corrected bits, %0d uncorrectable, %0d dropped",
               value[0], value[1], value[2], value[5]);
      env.check(value[0] >= codewords_min && value[0] <= codewords_max, $sformatf(
                "decoder CODEWORDS %0d, expected %0d to %0d", value[0], codewords_min, codewords_max));
      env.check(value[2] >= failed_min && value[2] <= failed_max, $sformatf(
                "decoder UNCORRECTABLE %0d, expected %0d to %0d", value[2], failed_min, failed_max));
      env.check(value[5] == 0, $sformatf("decoder DROPPED %0d", value[5]));
    endtask

    task run();
      bit ready;
      int waited = 0;
      setup();
      env.start_agents();
      env.reset_and_wait(ready);
      $display("ready: %0d cycles after release", env.ready_cycle - env.release_cycle);
      if (!ready) begin
        env.final_report(env.cycle);
        $fatal(1, "gate-level run failed: the block never became ready");
      end
      env.configure();
      if (env.failed != 0) begin
        env.final_report(env.cycle);
        $fatal(1, "gate-level run failed: the block could not be configured");
      end
      $display("configured: cycle %0d", env.cycle);

      queue_traffic();
      wait_frames(run_frames);
      while ((env.source.pending.size() != 0 || !us_idle()) && waited < 6) begin
        wait_frames(1);
        waited++;
      end
      wait_frames(drain_frames);
      $display("drained: cycle %0d", env.cycle);

      env.close_scoreboard(env.cycle - (drain_frames - 1) * CW_FRAME_CYCLES);
      env.check(env.scoreboard.ds_accepted_frames == ds_frames
                && env.scoreboard.ds_delivered == ds_frames, $sformatf(
                "downstream: %0d of %0d frames accepted, %0d delivered",
                env.scoreboard.ds_accepted_frames, ds_frames, env.scoreboard.ds_delivered));
      env.check(env.scoreboard.us_sent_frames == 2 * us_frames
                && env.scoreboard.us_delivered == 2 * us_frames, $sformatf(
                "upstream: %0d of %0d frames sent, %0d delivered",
                env.scoreboard.us_sent_frames, 2 * us_frames, env.scoreboard.us_delivered));
      env.check(env.onus[0].parser.codeword_failures == 0, "downstream parity check in the model");
      env.check_registers();
      check_decoder();
      map_check.final_check();
      env.passed += map_check.passed;
      env.failed += map_check.failed;
      env.check(unknown_cycles == 0, $sformatf(
                "control outputs unknown in %0d cycles", unknown_cycles));
      env.check(unknown_words == 0, $sformatf(
                "%0d serializer words with unknown bits", unknown_words));
      $display("control: outputs known from cycle 8 on: %0s", unknown_cycles == 0 ? "yes" : "no");
      $display("serializer: %0d words taken", env.ser.words);
      env.final_report(env.cycle);
      if (env.failed != 0) $fatal(1, "gate-level run failed");
      $finish;
    endtask
  endclass

  initial begin
    string dump_path;
    cw_env env;
    cw_gate_test test;
    // a falling edge just after time 0 lets the asynchronous resets act
    reset_if.rst_n = 1'b1;
    #0.5 reset_if.rst_n = 1'b0;
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "codewords.txt";
    env = new(ds_if, us_if, ser_if, rx_if, apb_if, cpu_if, reset_if, dump_path);
    env.scoreboard.ds_buffer_cells = DSQ_CELLS;
    env.set_build(ONU_COUNT, ALLOC_COUNT);
    test = new(env);
    test.run();
  end

  // cycle watchdog
  initial begin
    repeat (16 * CW_FRAME_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: gate-level run did not end");
  end

endmodule
