// AES unit invariants: streams, FIFO room, reassembly holds, key slots
module cw_aes_checker #(
    parameter ONU_COUNT = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 aes_cfg_req,
    input logic                 aes_cfg_ack,
    input logic                 aes_cfg_error,
    input logic [         31:0] aes_cfg_rdata,
    input logic                 dsf_tc_valid,
    input logic                 dsf_tc_ready,
    input logic [        255:0] dsf_tc_data,
    input logic                 dsf_tc_first,
    input logic                 dsf_tc_last,
    input logic                 aes_tc_valid,
    input logic                 aes_tc_ready,
    input logic [        255:0] aes_tc_data,
    input logic                 aes_tc_first,
    input logic                 aes_tc_last,
    input logic                 usd_ev_hold,
    input logic                 aes_dcr_valid,
    input logic [ONU_COUNT-1:0] aes_key_slot,
    input logic                 aes_init_done,
    // internal
    input logic                 ds_fifo_push,
    input logic                 ds_fifo_room,
    input logic                 us_fifo_push,
    input logic                 us_fifo_room,
    input logic                 key_wr_en,
    input logic [          8:0] key_wr_addr,
    input logic [ONU_COUNT-1:0] slot_active,
    input logic [ONU_COUNT-1:0] slot_armed
);

  cw_stream_checker #(
      .WIDTH(258),
      .NAME ("dsf_tc into AES")
  ) u_in_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dsf_tc_valid),
      .ready(dsf_tc_ready),
      .data ({dsf_tc_first, dsf_tc_last, dsf_tc_data})
  );

  cw_stream_checker #(
      .WIDTH(258),
      .NAME ("aes_tc")
  ) u_out_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aes_tc_valid),
      .ready(aes_tc_ready),
      .data ({aes_tc_first, aes_tc_last, aes_tc_data})
  );

  ds_fifo_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) ds_fifo_push |-> ds_fifo_room)
  else $error("downstream word arrived at a full FIFO");

  us_fifo_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) us_fifo_push |-> us_fifo_room)
  else $error("upstream event arrived at a full FIFO");

  no_event_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) usd_ev_hold |=> !aes_dcr_valid)
  else $error("event sent to reassembly in the cycle after its hold");

  closed_until_init :
  assert property (@(posedge clk) disable iff (!rst_n) !aes_init_done |-> !dsf_tc_ready)
  else $error("TC stream open before the key table is cleared");

  ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) aes_cfg_ack |=> !aes_cfg_ack)
  else $error("configuration acknowledgment longer than one cycle");

  ack_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) aes_cfg_ack |-> aes_cfg_req)
  else $error("acknowledgment without a request");

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) aes_cfg_ack && aes_cfg_error |->
      aes_cfg_rdata == 32'd0)
  else $error("error answer with nonzero read data");

  key_write_inactive_slot :
  assert property (@(posedge clk) disable iff (!rst_n) key_wr_en |->
      key_wr_addr[0] != slot_active[key_wr_addr[8:1]])
  else $error("key written into the active slot of ONU %0d", key_wr_addr[8:1]);

  slot_moves_only_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((aes_key_slot ^ slot_active) & ~slot_armed) == '0)
  else $error("a key slot moved without an armed switch");

endmodule
