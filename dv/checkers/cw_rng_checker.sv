// Ranging rules: request handshakes, message stream, one job at a time, levels
module cw_rng_checker #(
    parameter int ONU_COUNT = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rng_quiet_req,
    input logic [         17:0] rng_quiet_units,
    input logic                 bwa_quiet_ack,
    input logic                 rng_range_req,
    input logic [          7:0] rng_range_onu,
    input logic                 bwa_range_ack,
    input logic                 rng_msg_valid,
    input logic                 rng_msg_ready,
    input logic [        111:0] rng_msg_bits,
    input logic [ONU_COUNT-1:0] rng_onu_active,
    input logic [ONU_COUNT-1:0] rng_onu_down,
    input logic                 rng_enable,
    input logic                 rng_cfg_req,
    input logic                 rng_cfg_ack,
    input logic                 rng_mq_push,
    input logic                 rng_mq_ready,
    input logic                 rng_dq_push,
    input logic                 rng_dq_ready,
    input logic                 rng_job_active,
    input logic [          2:0] rng_phase,
    input logic                 rng_ram_en,
    input logic                 rng_ram_write,
    input logic                 rng_res_valid,
    input logic                 rng_res_ready,
    input logic [        130:0] rng_res_bits,
    input logic                 rng_init_done,
    input logic                 msg_rng_valid,
    input logic [          1:0] msg_rng_event,
    input logic                 rng_ev_push,
    input logic                 rng_ev_ready,
    input logic [          4:0] rng_delay_count,
    input logic [ONU_COUNT-1:0] rng_delay_out,
    input logic                 rng_res_take,
    input logic                 rng_res_check,
    input logic                 msg_rng_kind,
    input logic [          7:0] msg_rng_onu,
    input logic [ONU_COUNT-1:0] rng_deact_out,
    input logic                 rng_id_given,
    input logic [          7:0] rng_id_given_onu,
    input logic                 rng_ack_ready,
    input logic                 rng_deact_push,
    input logic [          7:0] rng_deact_onu
);

  localparam int ONU_ADDR_W = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;

  // requests are held until their acknowledgment
  quiet_held :
  assert property (@(posedge clk) disable iff (!rst_n) rng_quiet_req && !bwa_quiet_ack |=> rng_quiet_req)
  else $error("quiet request dropped before its acknowledgment");

  quiet_units_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_quiet_req && !bwa_quiet_ack |=> $stable(rng_quiet_units) || !rng_quiet_req)
  else $error("quiet window length changed while requested");

  quiet_falls_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(rng_quiet_req) |-> $past(bwa_quiet_ack))
  else $error("quiet request fell without an acknowledgment");

  range_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_range_req && !bwa_range_ack |=> rng_range_req && $stable(rng_range_onu))
  else $error("ranging request dropped or changed before its acknowledgment");

  range_falls_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(rng_range_req) |-> $past(bwa_range_ack))
  else $error("ranging request fell without an acknowledgment");

  // message stream
  msg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_msg_valid && !rng_msg_ready |=> rng_msg_valid && $stable(rng_msg_bits))
  else $error("message changed before it was taken");

  msg_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rng_mq_push |-> rng_mq_ready)
  else $error("message pushed into a full queue");

  discovered_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rng_dq_push |-> rng_dq_ready)
  else $error("discovered ONU pushed into a full queue");

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_res_valid && !rng_res_ready |=> rng_res_valid && $stable(rng_res_bits))
  else $error("discovery result changed before it was taken");

  // one job at a time, table written only in the write phase
  table_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rng_ram_en && rng_ram_write |-> rng_job_active &&
      rng_phase == 3'd5)
  else $error("ONU table written outside a job's write phase");

  job_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rng_job_active) |-> rng_job_active [* 7] ##1
      !rng_job_active)
  else $error("a job did not take exactly seven cycles");

  // levels
  never_active_and_down :
  assert property (@(posedge clk) disable iff (!rst_n) (rng_onu_active & rng_onu_down) == '0)
  else $error("an ONU is both active and down");

  off_means_active :
  assert property (@(posedge clk) disable iff (!rst_n) !rng_enable |=> &rng_onu_active && rng_onu_down == '0)
  else $error("activation off but an ONU is not active");

  quiet_until_init :
  assert property (@(posedge clk) disable iff (!rst_n) !rng_init_done |-> !rng_msg_valid && !rng_quiet_req &&
      !rng_range_req)
  else $error("output before initialization");

  cfg_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rng_cfg_req) |-> ##[1:12] rng_cfg_ack)
  else $error("configuration access not answered within 12 cycles");

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rng_quiet_req, rng_range_req, rng_msg_valid, rng_onu_active, rng_onu_down, rng_cfg_ack}
  ))
  else $error("unknown control output");

  // events from the message engine about delay messages
  delay_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) rng_ev_push |-> rng_ev_ready)
  else $error("delay event pushed into a full queue");

  delay_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_delay_count <= 16 && rng_delay_count == $countones(rng_delay_out))
  else $error("delay messages out: count %0d, %0d ONUs", rng_delay_count, $countones(rng_delay_out));

  delay_event_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(msg_rng_valid) && (!msg_rng_valid || !$isunknown(msg_rng_event)))
  else $error("unknown delay event");

  // deactivates: one event each, and their IDs are not given out meanwhile
  deact_event_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_rng_valid && msg_rng_kind |-> rng_deact_out[msg_rng_onu[ONU_ADDR_W-1:0]])
  else $error("deactivate event for ONU %0d with no deactivate out", msg_rng_onu);

  deact_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_deact_push |-> !rng_deact_out[rng_deact_onu[ONU_ADDR_W-1:0]])
  else $error("second deactivate for ONU %0d while one is out", rng_deact_onu);

  held_id_not_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_id_given |-> !rng_deact_out[rng_id_given_onu[ONU_ADDR_W-1:0]])
  else $error("ONU ID %0d given out while its deactivate is out", rng_id_given_onu);

  // acknowledged windows wait for their first sub-window
  window_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) bwa_quiet_ack |-> rng_ack_ready)
  else $error("quiet window acknowledged with the window queue full");

  // a response is either taken or its candidate ID marked checked
  response_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rng_res_take && rng_res_check))
  else $error("response taken and checked in one job");

  response_taken_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rng_res_take |-> rng_res_valid)
  else $error("response taken while none is waiting");

endmodule

bind cw_rng cw_rng_checker #(
    .ONU_COUNT(ONU_COUNT)
) u_rng_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rng_quiet_req  (rng_quiet_req),
    .rng_quiet_units(rng_quiet_units),
    .bwa_quiet_ack  (bwa_quiet_ack),
    .rng_range_req  (rng_range_req),
    .rng_range_onu  (rng_range_onu),
    .bwa_range_ack  (bwa_range_ack),
    .rng_msg_valid  (rng_msg_valid),
    .rng_msg_ready  (rng_msg_ready),
    .rng_msg_bits   ({rng_msg_onu, rng_msg_type, rng_msg_payload}),
    .rng_onu_active (rng_onu_active),
    .rng_onu_down   (rng_onu_down),
    .rng_enable     (rng_enable),
    .rng_cfg_req    (rng_cfg_req),
    .rng_cfg_ack    (rng_cfg_ack),
    .rng_mq_push    (u_ctl.rng_mq_push),
    .rng_mq_ready   (u_ctl.rng_mq_ready),
    .rng_dq_push    (u_ctl.rng_write && u_ctl.rng_w_dq_push),
    .rng_dq_ready   (u_ctl.rng_dq_ready),
    .rng_job_active (u_ctl.rng_job_active),
    .rng_phase      (u_ctl.rng_phase),
    .rng_ram_en     (u_ctl.u_table.ram_en),
    .rng_ram_write  (u_ctl.u_table.ram_write),
    .rng_res_valid  (rng_res_valid),
    .rng_res_ready  (rng_res_ready),
    .rng_res_bits   ({rng_res_serial, rng_res_rate, rng_res_eqd, 34'd0}),
    .rng_init_done  (rng_init_done),
    .msg_rng_valid  (msg_rng_valid),
    .msg_rng_event  (msg_rng_event),
    .rng_ev_push    (u_ctl.rng_ev_in),
    .rng_ev_ready   (u_ctl.rng_ev_ready),
    .rng_delay_count(u_ctl.rng_delay_count),
    .rng_delay_out  (u_ctl.rng_delay_out),
    .rng_res_take   (u_ctl.rng_write && u_ctl.rng_w_take),
    .rng_res_check  (u_ctl.rng_write && u_ctl.rng_w_check),
    .msg_rng_kind   (msg_rng_kind),
    .msg_rng_onu    (msg_rng_onu),
    .rng_deact_out  (u_ctl.rng_deact_out),
    .rng_id_given   (u_ctl.rng_write && u_ctl.rng_w_fold),
    .rng_id_given_onu(u_ctl.rng_w_onu),
    .rng_ack_ready  (u_disc.rng_ack_ready),
    .rng_deact_push (u_ctl.rng_deact_push),
    .rng_deact_onu  (u_ctl.rng_w_onu)
);
