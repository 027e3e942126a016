// Gate-level run of the synthesized block from unknown state: reset, every
// control output known, ready, and the first frames on the line
module tb_gate;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  logic s_ds_tvalid = 1'b0;
  logic s_ds_tready;
  logic [255:0] s_ds_tdata = '0;
  logic [31:0] s_ds_tkeep = '0;
  logic s_ds_tlast = 1'b0;
  logic [11:0] s_ds_tuser = '0;
  logic m_us_tvalid;
  logic m_us_tready = 1'b1;
  logic [255:0] m_us_tdata;
  logic [31:0] m_us_tkeep;
  logic m_us_tlast;
  logic [12:0] m_us_tuser;
  logic ser_valid;
  logic ser_ready = 1'b0;
  logic [159:0] ser_data;
  logic rx_valid = 1'b0;
  logic rx_start = 1'b0;
  logic [639:0] rx_data = '0;
  logic win_valid, win_quiet, win_rate;
  logic [15:0] win_frame;
  logic [16:0] win_start;
  logic [17:0] win_length;
  logic [23:0] paddr = '0;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = 4'hf;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready, pslverr;
  logic s_cpu_tready, m_cpu_tvalid, m_cpu_tlast;
  logic [63:0] m_cpu_tdata;
  logic irq;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  cw_olt u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_ds_tvalid (s_ds_tvalid),
      .s_ds_tready (s_ds_tready),
      .s_ds_tdata  (s_ds_tdata),
      .s_ds_tkeep  (s_ds_tkeep),
      .s_ds_tlast  (s_ds_tlast),
      .s_ds_tuser  (s_ds_tuser),
      .m_us_tvalid (m_us_tvalid),
      .m_us_tready (m_us_tready),
      .m_us_tdata  (m_us_tdata),
      .m_us_tkeep  (m_us_tkeep),
      .m_us_tlast  (m_us_tlast),
      .m_us_tuser  (m_us_tuser),
      .ser_valid   (ser_valid),
      .ser_ready   (ser_ready),
      .ser_data    (ser_data),
      .rx_valid    (rx_valid),
      .rx_start    (rx_start),
      .rx_data     (rx_data),
      .win_valid   (win_valid),
      .win_quiet   (win_quiet),
      .win_frame   (win_frame),
      .win_start   (win_start),
      .win_length  (win_length),
      .win_rate    (win_rate),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .s_cpu_tvalid(1'b0),
      .s_cpu_tready(s_cpu_tready),
      .s_cpu_tdata (64'd0),
      .s_cpu_tlast (1'b0),
      .m_cpu_tvalid(m_cpu_tvalid),
      .m_cpu_tready(1'b1),
      .m_cpu_tdata (m_cpu_tdata),
      .m_cpu_tlast (m_cpu_tlast),
      .irq         (irq)
  );

  // The netlist has no parameters. A check of this bench on the RTL
  // (+define+RTL) sets those of the release build.
`ifdef RTL
  defparam u_dut.DEC_P = 2, u_dut.DSQ_CELLS = 1024, u_dut.USR_CELLS = 1024;
`endif

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // control outputs
  wire [8:0] controls = {
    s_ds_tready, m_us_tvalid, ser_valid, win_valid, pready, pslverr, s_cpu_tready, m_cpu_tvalid, irq
  };
  int unknown_cycles = 0;
  logic checking = 1'b0;
  always @(posedge clk) begin
    if (checking && $isunknown(controls)) begin
      unknown_cycles++;
      if (unknown_cycles <= 5) $error("cycle %0d: control outputs unknown: %b", cycle, controls);
    end
  end

  task automatic apb_read(input logic [23:0] address, output logic [31:0] data, output logic error);
    @(posedge clk);
    paddr  <= address;
    pwrite <= 1'b0;
    psel   <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    data  = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // serializer takes 625 words in every 720 cycles
  int ser_phase = 0;
  always @(posedge clk) begin
    ser_phase <= (ser_phase == 719) ? 0 : ser_phase + 1;
    ser_ready <= (ser_phase % 720) < 625;
  end

  // line bytes, from the first word on
  localparam [79:0] PSYNC = 80'h5a3c_f0e1_96c3_0f87_a55a;
  int words_taken = 0;
  int unknown_words = 0;
  byte line_head[$];
  always @(posedge clk) begin
    if (checking && ser_valid === 1'b1 && ser_ready) begin
      words_taken++;
      if ($isunknown(ser_data)) unknown_words++;
      for (int k = 0; k < 20; k++) begin
        if (line_head.size() < 10) line_head.push_back(ser_data[8*k+:8]);
      end
    end
  end

  initial begin
    logic [31:0] data;
    logic error;
    logic [79:0] head;

    // reset from unknown state
    repeat (8) @(posedge clk);
    checking = 1'b1;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;

    apb_read(24'h000004, data, error);
    do apb_read(24'h000004, data, error); while (data[0] !== 1'b1);
    $display("ready after %0d cycles", cycle);
    check(cycle < 8400, $sformatf("ready took %0d cycles", cycle));
    apb_read(24'h000000, data, error);
    check(error === 1'b0 && data === 32'h4357_0100, $sformatf("ID read %h, error %b", data, error));

    repeat (20000) @(posedge clk);
    check(line_head.size() == 10, "fewer than 10 line bytes");
    for (int k = 0; k < 10; k++) head = {head[71:0], line_head[k]};
    check(head === PSYNC, $sformatf("first line bytes %h are not the sync pattern", head));
    check(words_taken > 15000, $sformatf("only %0d serializer words", words_taken));
    check(unknown_words == 0, $sformatf("%0d serializer words with unknown bits", unknown_words));
    check(unknown_cycles == 0, $sformatf("control outputs unknown in %0d cycles", unknown_cycles));
    $display("control outputs known from cycle 8 on: %0s", unknown_cycles == 0 ? "yes" : "no");
    $display("serializer words %0d", words_taken);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gate-level run failed");
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 40000) $fatal(1, "watchdog: gate-level run stalled");
  end

endmodule
