// Proof of the APB side of the register unit: one PREADY per access, in time
module cw_reg_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [11:1] unit_ack,
    input logic [11:1] unit_error,
    input logic [11:1] unit_init,
    input logic [31:0] unit_rdata,
    input logic        dsf_sync,
    input logic [ 7:0] alarms
);

  localparam PREADY_LIMIT = 16;

  logic        pready;
  logic        pslverr;
  logic [31:0] prdata;
  logic        dsq_cfg_req;
  logic        dsf_cfg_req;
  logic        enc_cfg_req;
  logic        usa_cfg_req;
  logic        dec_cfg_req;
  logic        usd_cfg_req;
  logic        bwa_cfg_req;
  logic        rng_cfg_req;
  logic        msg_cfg_req;
  logic        aes_cfg_req;
  logic        stat_cfg_req;
  logic [11:1] unit_req;

  assign unit_req = {
    stat_cfg_req,
    aes_cfg_req,
    msg_cfg_req,
    rng_cfg_req,
    bwa_cfg_req,
    usd_cfg_req,
    dec_cfg_req,
    usa_cfg_req,
    enc_cfg_req,
    dsf_cfg_req,
    dsq_cfg_req
  };

  // the top's unit set, in which unit 3 is absent
  cw_reg #(
      .UNITS_PRESENT(16'h0ff6)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (3'd0),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .cfg_teqd          (),
      .cfg_hard          (),
      .dsf_sync          (dsf_sync),
      .dsf_sync_frame    (51'd0),
      .irq               (),
      .stat_los_alarm    (alarms[0]),
      .rng_lob_alarm     (alarms[1]),
      .bwa_deadline_alarm(alarms[2]),
      .dsq_overflow_alarm(alarms[3]),
      .usd_overflow_alarm(alarms[4]),
      .dec_overflow_alarm(alarms[5]),
      .stat_lost_alarm   (alarms[6]),
      .dsq_cfg_req       (dsq_cfg_req),
      .dsq_cfg_write     (),
      .dsq_cfg_addr      (),
      .dsq_cfg_wdata     (),
      .dsq_cfg_ack       (unit_ack[1]),
      .dsq_cfg_rdata     (unit_rdata),
      .dsq_cfg_error     (unit_error[1]),
      .dsq_init_done     (unit_init[1]),
      .dsf_cfg_req       (dsf_cfg_req),
      .dsf_cfg_write     (),
      .dsf_cfg_addr      (),
      .dsf_cfg_wdata     (),
      .dsf_cfg_ack       (unit_ack[2]),
      .dsf_cfg_rdata     (unit_rdata),
      .dsf_cfg_error     (unit_error[2]),
      .dsf_init_done     (unit_init[2]),
      .enc_cfg_req       (enc_cfg_req),
      .enc_cfg_write     (),
      .enc_cfg_addr      (),
      .enc_cfg_wdata     (),
      .enc_cfg_ack       (unit_ack[3]),
      .enc_cfg_rdata     (unit_rdata),
      .enc_cfg_error     (unit_error[3]),
      .enc_init_done     (unit_init[3]),
      .usa_cfg_req       (usa_cfg_req),
      .usa_cfg_write     (),
      .usa_cfg_addr      (),
      .usa_cfg_wdata     (),
      .usa_cfg_ack       (unit_ack[4]),
      .usa_cfg_rdata     (unit_rdata),
      .usa_cfg_error     (unit_error[4]),
      .usa_init_done     (unit_init[4]),
      .dec_cfg_req       (dec_cfg_req),
      .dec_cfg_write     (),
      .dec_cfg_addr      (),
      .dec_cfg_wdata     (),
      .dec_cfg_ack       (unit_ack[5]),
      .dec_cfg_rdata     (unit_rdata),
      .dec_cfg_error     (unit_error[5]),
      .dec_init_done     (unit_init[5]),
      .usd_cfg_req       (usd_cfg_req),
      .usd_cfg_write     (),
      .usd_cfg_addr      (),
      .usd_cfg_wdata     (),
      .usd_cfg_ack       (unit_ack[6]),
      .usd_cfg_rdata     (unit_rdata),
      .usd_cfg_error     (unit_error[6]),
      .usd_init_done     (unit_init[6]),
      .bwa_cfg_req       (bwa_cfg_req),
      .bwa_cfg_write     (),
      .bwa_cfg_addr      (),
      .bwa_cfg_wdata     (),
      .bwa_cfg_ack       (unit_ack[7]),
      .bwa_cfg_rdata     (unit_rdata),
      .bwa_cfg_error     (unit_error[7]),
      .bwa_init_done     (unit_init[7]),
      .rng_cfg_req       (rng_cfg_req),
      .rng_cfg_write     (),
      .rng_cfg_addr      (),
      .rng_cfg_wdata     (),
      .rng_cfg_ack       (unit_ack[8]),
      .rng_cfg_rdata     (unit_rdata),
      .rng_cfg_error     (unit_error[8]),
      .rng_init_done     (unit_init[8]),
      .msg_cfg_req       (msg_cfg_req),
      .msg_cfg_write     (),
      .msg_cfg_addr      (),
      .msg_cfg_wdata     (),
      .msg_cfg_ack       (unit_ack[9]),
      .msg_cfg_rdata     (unit_rdata),
      .msg_cfg_error     (unit_error[9]),
      .msg_init_done     (unit_init[9]),
      .aes_cfg_req       (aes_cfg_req),
      .aes_cfg_write     (),
      .aes_cfg_addr      (),
      .aes_cfg_wdata     (),
      .aes_cfg_ack       (unit_ack[10]),
      .aes_cfg_rdata     (unit_rdata),
      .aes_cfg_error     (unit_error[10]),
      .aes_init_done     (unit_init[10]),
      .stat_cfg_req      (stat_cfg_req),
      .stat_cfg_write    (),
      .stat_cfg_addr     (),
      .stat_cfg_wdata    (),
      .stat_cfg_ack      (unit_ack[11]),
      .stat_cfg_rdata    (unit_rdata),
      .stat_cfg_error    (unit_error[11]),
      .stat_init_done    (unit_init[11])
  );

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // APB4 master: setup then access, held until PREADY, then a new setup or idle
  logic        last_setup;
  logic        last_waiting;
  logic        last_done;
  logic [23:0] last_paddr;
  logic        last_pwrite;
  logic [31:0] last_pwdata;
  logic [ 3:0] last_pstrb;

  always_ff @(posedge clk) begin
    last_setup   <= rst_n && psel && !penable;
    last_waiting <= rst_n && psel && penable && !pready;
    last_done    <= rst_n && psel && penable && pready;
    last_paddr   <= paddr;
    last_pwrite  <= pwrite;
    last_pwdata  <= pwdata;
    last_pstrb   <= pstrb;
  end

  wire held = (paddr == last_paddr) && (pwrite == last_pwrite) && (pwdata == last_pwdata) &&
      (pstrb == last_pstrb);

  always_comb begin
    if (penable) assume (psel);
    if (!start && rst_n && (last_setup || last_waiting)) assume (psel && penable && held);
    if (!start && rst_n && penable) assume (last_setup || last_waiting);
    if (!start && rst_n && last_done) assume (!penable);
  end

  // open access and the cycles it has waited
  logic       open;
  logic [4:0] waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open   <= 1'b0;
      waited <= 5'd0;
    end else if (psel && penable && !open && !pready) begin
      open   <= 1'b1;
      waited <= 5'd1;
    end else if (pready) begin
      open   <= 1'b0;
      waited <= 5'd0;
    end else if (open) begin
      waited <= waited + ((waited == 5'd31) ? 5'd0 : 5'd1);
    end
  end

  ready_in_access :
  assert property (@(posedge clk) !rst_n || start || !pready || (psel && penable));

  ready_once :
  assert property (@(posedge clk) !rst_n || start || !pready || open);

  ready_bounded :
  assert property (@(posedge clk) !rst_n || start || waited < PREADY_LIMIT);

  one_request :
  assert property (@(posedge clk) !rst_n || start || (unit_req & (unit_req - 11'd1)) == 11'd0);

  request_in_access :
  assert property (@(posedge clk) !rst_n || start || unit_req == 11'd0 || open);

  error_reads_zero :
  assert property (@(posedge clk) !rst_n || start || !pslverr || (pready && prdata == 32'd0));

endmodule
