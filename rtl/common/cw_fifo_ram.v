// Synchronous FIFO in a two-port RAM with a three-word prefetch buffer, so
// the first word is visible at the output like the flop FIFO. It holds
// DEPTH words in the RAM plus up to four in flight and in the prefetch.
module cw_fifo_ram #(
    parameter WIDTH = 64,
    parameter DEPTH = 1024,
    parameter PTR_W = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 4)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               fifo_in_valid,
    output wire               fifo_in_ready,
    input  wire [  WIDTH-1:0] fifo_in_data,
    output wire               fifo_out_valid,
    input  wire               fifo_out_ready,
    output wire [  WIDTH-1:0] fifo_out_data,
    output wire [COUNT_W-1:0] fifo_count
);

  localparam [COUNT_W-1:0] RAM_FULL = DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] RAM_LAST = DEPTH[PTR_W-1:0] - 1'b1;

  reg  [  PTR_W-1:0] fifo_wr_ptr;
  reg  [  PTR_W-1:0] fifo_rd_ptr;
  reg  [COUNT_W-1:0] fifo_ram_count;
  reg                fifo_read_s1;
  wire               fifo_push;
  wire               fifo_read_s0;
  wire [  WIDTH-1:0] fifo_rdata_s1;
  // The read-ahead rule keeps room for every word in flight, so the
  // prefetch buffer never refuses one.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               fifo_pre_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        1:0] fifo_pre_count;

  assign fifo_in_ready = (fifo_ram_count != RAM_FULL);
  assign fifo_push = fifo_in_valid && fifo_in_ready;

  // read ahead while the prefetch buffer has room for the word in flight
  assign fifo_read_s0 = (fifo_ram_count != {COUNT_W{1'b0}}) &&
      ({1'b0, fifo_pre_count} + {2'b00, fifo_read_s1} < 3'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_ram_count <= {COUNT_W{1'b0}};
      fifo_read_s1 <= 1'b0;
    end else begin
      fifo_read_s1 <= fifo_read_s0;
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == RAM_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_read_s0) begin
        fifo_rd_ptr <= (fifo_rd_ptr == RAM_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_read_s0) begin
        fifo_ram_count <= fifo_ram_count + 1'b1;
      end else if (fifo_read_s0 && !fifo_push) begin
        fifo_ram_count <= fifo_ram_count - 1'b1;
      end
    end
  end

  cw_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_read (fifo_read_s0),
      .ram_raddr(fifo_rd_ptr),
      .ram_rdata(fifo_rdata_s1),
      .ram_write(fifo_push),
      .ram_waddr(fifo_wr_ptr),
      .ram_wdata(fifo_in_data)
  );

  // prefetch buffer
  cw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(3)
  ) u_prefetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fifo_read_s1),
      .fifo_in_ready (fifo_pre_ready),
      .fifo_in_data  (fifo_rdata_s1),
      .fifo_out_valid(fifo_out_valid),
      .fifo_out_ready(fifo_out_ready),
      .fifo_out_data (fifo_out_data),
      .fifo_count    (fifo_pre_count)
  );

  assign fifo_count = fifo_ram_count + {{(COUNT_W - 2) {1'b0}}, fifo_pre_count} +
      {{(COUNT_W - 1) {1'b0}}, fifo_read_s1};

endmodule
