// Ready/valid register slice with full throughput
module cw_pipe #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             pipe_in_valid,
    output wire             pipe_in_ready,
    input  wire [WIDTH-1:0] pipe_in_data,
    output wire             pipe_out_valid,
    input  wire             pipe_out_ready,
    output wire [WIDTH-1:0] pipe_out_data
);

  // occupancy is not needed by the slice's users
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] pipe_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pipe_in_valid),
      .fifo_in_ready (pipe_in_ready),
      .fifo_in_data  (pipe_in_data),
      .fifo_out_valid(pipe_out_valid),
      .fifo_out_ready(pipe_out_ready),
      .fifo_out_data (pipe_out_data),
      .fifo_count    (pipe_count)
  );

endmodule
