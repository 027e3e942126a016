// Reset synchronizer: asynchronous assert, synchronous release
module cw_rst_sync #(
    parameter STAGES = 3
) (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  // The last stage is a flop's output and an asynchronous reset at once,
  // which is what a reset synchronizer is for.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
