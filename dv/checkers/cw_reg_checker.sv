// Register unit rules: bounded PREADY, one unit request at a time, quiet ports before ready
module cw_reg_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic [15:0] reg_req_q,
    input logic [19:0] reg_cfg_addr_q,
    input logic [31:0] reg_cfg_wdata_q,
    input logic        reg_cfg_write_q,
    input logic [ 3:0] reg_wait_q,
    input logic        reg_ready_q,
    input logic        sel_ack,
    input logic        cfg_timeout,
    input logic [ 7:0] reg_alarm_q,
    input logic [ 7:0] reg_alarm_mask_q,
    input logic        irq
);

  int   access_cycles;
  logic access_open;

  // cycles spent in the current access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) access_cycles <= 0;
    else if (psel && penable && !pready) access_cycles <= access_cycles + 1;
    else access_cycles <= 0;
  end

  // an access phase is open from its first cycle until its PREADY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) access_open <= 1'b0;
    else if (pready) access_open <= 1'b0;
    else if (psel && penable) access_open <= 1'b1;
  end

  pready_once :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access_open)
  else $error("pready without an open access, or twice for one access");

  request_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_q != 0 |-> access_open)
  else $error("unit request with no APB access open");

  pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  pready_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) access_cycles < 16)
  else $error("pready later than 16 cycles after the access phase began");

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reg_req_q))
  else $error("more than one unit request");

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_req_q != 0) && !sel_ack && !cfg_timeout |=> $stable(
      reg_req_q
  ) && $stable(
      reg_cfg_addr_q
  ) && $stable(
      reg_cfg_wdata_q
  ) && $stable(
      reg_cfg_write_q
  ))
  else $error("unit request changed before its acknowledgment");

  request_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_req_q != 0) && (sel_ack || cfg_timeout) |=> reg_req_q == 0)
  else $error("unit request not withdrawn after ack or timeout");

  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wait_q <= 4'd12)
  else $error("unit wait counter past its limit");

  quiet_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_ready_q |-> reg_req_q == 0)
  else $error("unit request before ready");

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr |-> prdata == 0)
  else $error("error response with nonzero read data");

  irq_matches :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(reg_alarm_q & reg_alarm_mask_q))
  else $error("irq disagrees with the unmasked alarms");

endmodule

bind cw_reg cw_reg_checker u_reg_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .prdata          (prdata),
    .reg_req_q       (reg_req_q),
    .reg_cfg_addr_q  (reg_cfg_addr_q),
    .reg_cfg_wdata_q (reg_cfg_wdata_q),
    .reg_cfg_write_q (reg_cfg_write_q),
    .reg_wait_q      (reg_wait_q),
    .reg_ready_q     (reg_ready_q),
    .sel_ack         (sel_ack),
    .cfg_timeout     (cfg_timeout),
    .reg_alarm_q     (reg_alarm_q),
    .reg_alarm_mask_q(reg_alarm_mask_q),
    .irq             (irq)
);
