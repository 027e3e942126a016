// Free cells: a watermark hands out cells that were never used since reset,
// and a RAM FIFO holds cells that came back. A small buffer in front keeps
// the next cells ready for ingress, which may take one in every cycle.
module cw_dsq_freelist #(
    parameter CELLS  = 8192,
    parameter CELL_W = $clog2(CELLS),
    parameter FREE_W = CELL_W + 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              fl_free_valid,
    input  wire [CELL_W-1:0] fl_free_cell,
    input  wire              fl_alloc_take,
    output wire [CELL_W-1:0] fl_alloc_cell,
    output wire [       2:0] fl_alloc_count,
    output reg  [FREE_W-1:0] fl_free_count
);

  localparam [FREE_W-1:0] CELL_LIMIT = CELLS[FREE_W-1:0];
  localparam RETURN_COUNT_W = $clog2(CELLS + 4);

  reg  [        FREE_W-1:0] fl_watermark;
  wire                      fl_fresh;
  wire                      fl_return_valid;
  wire                      fl_return_take;
  wire [        CELL_W-1:0] fl_return_cell;
  wire                      fl_buffer_ready;
  wire                      fl_buffer_push;
  wire [        CELL_W-1:0] fl_buffer_cell;
  // a returned cell never finds the FIFO full: it holds at most every cell
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      fl_return_ready;
  wire [RETURN_COUNT_W-1:0] fl_return_count;
  wire                      fl_alloc_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fl_fresh = fl_watermark < CELL_LIMIT;
  assign fl_buffer_push = fl_buffer_ready && (fl_return_valid || fl_fresh);
  assign fl_return_take = fl_buffer_ready && fl_return_valid;
  assign fl_buffer_cell = fl_return_valid ? fl_return_cell : fl_watermark[CELL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_watermark  <= {FREE_W{1'b0}};
      fl_free_count <= CELL_LIMIT;
    end else begin
      if (fl_buffer_push && !fl_return_valid) begin
        fl_watermark <= fl_watermark + 1'b1;
      end
      if (fl_free_valid && !fl_alloc_take) begin
        fl_free_count <= fl_free_count + 1'b1;
      end else if (fl_alloc_take && !fl_free_valid) begin
        fl_free_count <= fl_free_count - 1'b1;
      end
    end
  end

  // returned cells
  cw_fifo_ram #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS)
  ) u_returned (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fl_free_valid),
      .fifo_in_ready (fl_return_ready),
      .fifo_in_data  (fl_free_cell),
      .fifo_out_valid(fl_return_valid),
      .fifo_out_ready(fl_return_take),
      .fifo_out_data (fl_return_cell),
      .fifo_count    (fl_return_count)
  );

  // cells ready for ingress
  cw_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(4)
  ) u_ready (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fl_buffer_push),
      .fifo_in_ready (fl_buffer_ready),
      .fifo_in_data  (fl_buffer_cell),
      .fifo_out_valid(fl_alloc_valid),
      .fifo_out_ready(fl_alloc_take),
      .fifo_out_data (fl_alloc_cell),
      .fifo_count    (fl_alloc_count)
  );

endmodule
