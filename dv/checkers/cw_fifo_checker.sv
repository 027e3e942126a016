// FIFO bookkeeping: count tracks pushes and pops and stays in range
module cw_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fifo_in_valid,
    input logic               fifo_in_ready,
    input logic               fifo_out_valid,
    input logic               fifo_out_ready,
    input logic [COUNT_W-1:0] fifo_count
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DEPTH)
  else $error("fifo count %0d over depth %0d", fifo_count, DEPTH);

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> fifo_count == $past(fifo_count)
          + ($past(fifo_in_valid && fifo_in_ready) ? 1 : 0)
          - ($past(fifo_out_valid && fifo_out_ready) ? 1 : 0))
  else $error("fifo count does not track pushes and pops");

  empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_count == 0) == !fifo_out_valid)
  else $error("fifo valid disagrees with count");

endmodule

bind cw_fifo cw_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_in_valid (fifo_in_valid),
    .fifo_in_ready (fifo_in_ready),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_count    (fifo_count)
);
