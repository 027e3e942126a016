// Statistics unit rules: configuration port handshake, one bank read at a
// time, bounded read latency and counted event drops
module cw_stat_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       stat_cfg_req,
    input logic       stat_cfg_ack,
    input logic       stat_cfg_error,
    input logic [31:0] stat_cfg_rdata,
    input logic [5:0] bank_read_req,
    input logic [5:0] bank_read_valid
);

  int req_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_cycles <= 0;
    else if (stat_cfg_req && !stat_cfg_ack) req_cycles <= req_cycles + 1;
    else req_cycles <= 0;
  end

  ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) stat_cfg_ack |-> stat_cfg_req)
  else $error("acknowledgment without a request");

  ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_cycles <= 12)
  else $error("request not acknowledged within 12 cycles");

  ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stat_cfg_ack |=> !stat_cfg_ack)
  else $error("acknowledgment longer than one cycle");

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) stat_cfg_ack && stat_cfg_error |-> stat_cfg_rdata == 0)
  else $error("read data with an error answer");

  one_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_read_req))
  else $error("two bank reads requested at once");

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_read_req |-> ##[5:9] |bank_read_valid)
  else $error("bank read not answered within 9 cycles");

endmodule

module cw_stat_bank_checker (
    input logic clk,
    input logic rst_n,
    input logic bank_event_valid,
    input logic bank_init_done,
    input logic queue_in_ready,
    input logic bank_lost,
    input logic read_take,
    input logic queue_pop,
    input logic read_pending,
    input logic ram_write,
    input logic write_s3
);

  lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_lost == $past(bank_event_valid && bank_init_done && !queue_in_ready))
  else $error("event drop not reported, or reported without a drop");

  one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_take && queue_pop))
  else $error("read and event issued in one cycle");

  read_waits_at_most_four :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> ##[0:4] read_take)
  else $error("software read waited more than 4 cycles");

  no_update_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_init_done |-> !write_s3)
  else $error("counter update during clearing");

  write_port_used :
  assert property (@(posedge clk) disable iff (!rst_n) write_s3 |-> ram_write)
  else $error("counter update not written");

endmodule

bind cw_stat cw_stat_checker u_stat_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .stat_cfg_req   (stat_cfg_req),
    .stat_cfg_ack   (stat_cfg_ack),
    .stat_cfg_error (stat_cfg_error),
    .stat_cfg_rdata (stat_cfg_rdata),
    .bank_read_req  (bank_read_req),
    .bank_read_valid(bank_read_valid)
);

bind cw_stat_bank cw_stat_bank_checker u_bank_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_event_valid(bank_event_valid),
    .bank_init_done  (bank_init_done),
    .queue_in_ready  (queue_in_ready),
    .bank_lost       (bank_lost),
    .read_take       (read_take),
    .queue_pop       (queue_pop),
    .read_pending    (read_pending),
    .ram_write       (ram_write),
    .write_s3        (write_s3)
);
