// Small synchronous FIFO in flops, first word visible at the output
module cw_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               fifo_in_valid,
    output wire               fifo_in_ready,
    input  wire [  WIDTH-1:0] fifo_in_data,
    output wire               fifo_out_valid,
    input  wire               fifo_out_ready,
    output wire [  WIDTH-1:0] fifo_out_data,
    output reg  [COUNT_W-1:0] fifo_count
);

  localparam [COUNT_W-1:0] FIFO_FULL = DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] FIFO_LAST = DEPTH[PTR_W-1:0] - 1'b1;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  wire fifo_push;
  wire fifo_pop;

  assign fifo_in_ready = (fifo_count != FIFO_FULL);
  assign fifo_out_valid = (fifo_count != {COUNT_W{1'b0}});
  assign fifo_push = fifo_in_valid && fifo_in_ready;
  assign fifo_pop = fifo_out_valid && fifo_out_ready;
  assign fifo_out_data = fifo_mem[fifo_rd_ptr];

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == FIFO_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == FIFO_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= fifo_in_data;
    end
  end

endmodule
