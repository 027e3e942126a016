// Cell storage and egress of the upstream deframer: the egress queue, the
// list of freed cells, the cell and link RAMs, and the egress that follows
// each queued frame's chain to the fabric and frees its cells.
module cw_usd_buf #(
    parameter USR_CELLS = 65536,
    parameter CELL_W = $clog2(USR_CELLS),
    parameter FIFO_COUNT_W = $clog2(USR_CELLS + 4)
) (
    clk,
    rst_n,
    egq_push,
    egq_in_data,
    free_valid,
    free_cell_out,
    free_pop,
    free_count,
    cellw_en,
    cellw_bank,
    cellw_addr,
    cellw_data,
    linkw_en,
    linkw_addr,
    linkw_data,
    m_us_tvalid,
    m_us_tready,
    m_us_tdata,
    m_us_tkeep,
    m_us_tlast,
    m_us_tuser
);

  `include "cw_params.vh"
  `include "cw_formats.vh"

  localparam EGQ_W = 2 + CW_PORT_W + CW_FRAME_LEN_W + CELL_W;

  input wire clk;
  input wire rst_n;
  // frames from reassembly
  input wire egq_push;
  input wire [EGQ_W-1:0] egq_in_data;
  // free cells to reassembly
  output wire free_valid;
  output wire [CELL_W-1:0] free_cell_out;
  input wire free_pop;
  output wire [FIFO_COUNT_W-1:0] free_count;
  // cell and link writes
  input wire cellw_en;
  input wire [1:0] cellw_bank;
  input wire [CELL_W:0] cellw_addr;
  input wire [63:0] cellw_data;
  input wire linkw_en;
  input wire [CELL_W-1:0] linkw_addr;
  input wire [CELL_W-1:0] linkw_data;
  // fabric upstream
  output wire m_us_tvalid;
  input wire m_us_tready;
  output wire [CW_WORD_W-1:0] m_us_tdata;
  output wire [CW_WORD_BYTES-1:0] m_us_tkeep;
  output wire m_us_tlast;
  output wire [CW_PORT_W:0] m_us_tuser;

  // egress queue: every queued frame owns at least one cell, so a queue as
  // deep as the buffer never fills
  wire                    egq_valid;
  wire                    egq_ready;
  wire [       EGQ_W-1:0] egq_out_data;
  // occupancy and room are watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIFO_COUNT_W-1:0] egq_count;
  wire                    egq_room;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo_ram #(
      .WIDTH(EGQ_W),
      .DEPTH(USR_CELLS)
  ) u_egq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (egq_push),
      .fifo_in_ready (egq_room),
      .fifo_in_data  (egq_in_data),
      .fifo_out_valid(egq_valid),
      .fifo_out_ready(egq_ready),
      .fifo_out_data (egq_out_data),
      .fifo_count    (egq_count)
  );

  // free list: cells above the watermark have never been used
  wire                    free_push;
  wire [      CELL_W-1:0] free_cell_in;
  // the free list has a slot for every cell, so it is never full
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    free_room;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo_ram #(
      .WIDTH(CELL_W),
      .DEPTH(USR_CELLS)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (free_push),
      .fifo_in_ready (free_room),
      .fifo_in_data  (free_cell_in),
      .fifo_out_valid(free_valid),
      .fifo_out_ready(free_pop),
      .fifo_out_data (free_cell_out),
      .fifo_count    (free_count)
  );

  // cell buffer: one bank per 8-byte lane of a 32-byte half cell
  wire                 cellr_en;
  wire [     CELL_W:0] cellr_addr;
  wire [CW_WORD_W-1:0] cellr_data;
  wire                 linkr_en;
  wire [   CELL_W-1:0] linkr_addr;
  wire [   CELL_W-1:0] linkr_data;

  generate
    genvar bank;
    for (bank = 0; bank < CW_LANE_COUNT; bank = bank + 1) begin : g_bank
      cw_ram_1r1w #(
          .WIDTH(64),
          .DEPTH(2 * USR_CELLS)
      ) u_cells (
          .clk      (clk),
          .ram_read (cellr_en),
          .ram_raddr(cellr_addr),
          .ram_rdata(cellr_data[64*bank+:64]),
          .ram_write(cellw_en && cellw_bank == bank),
          .ram_waddr(cellw_addr),
          .ram_wdata(cellw_data)
      );
    end
  endgenerate

  cw_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(USR_CELLS)
  ) u_links (
      .clk      (clk),
      .ram_read (linkr_en),
      .ram_raddr(linkr_addr),
      .ram_rdata(linkr_data),
      .ram_write(linkw_en),
      .ram_waddr(linkw_addr),
      .ram_wdata(linkw_data)
  );

  // egress
  cw_usd_egr #(
      .USR_CELLS(USR_CELLS)
  ) u_egr (
      .clk        (clk),
      .rst_n      (rst_n),
      .egq_valid  (egq_valid),
      .egq_ready  (egq_ready),
      .egq_data   (egq_out_data),
      .cellr_en   (cellr_en),
      .cellr_addr (cellr_addr),
      .cellr_data (cellr_data),
      .linkr_en   (linkr_en),
      .linkr_addr (linkr_addr),
      .linkr_data (linkr_data),
      .free_push  (free_push),
      .free_cell  (free_cell_in),
      .m_us_tvalid(m_us_tvalid),
      .m_us_tready(m_us_tready),
      .m_us_tdata (m_us_tdata),
      .m_us_tkeep (m_us_tkeep),
      .m_us_tlast (m_us_tlast),
      .m_us_tuser (m_us_tuser)
  );

endmodule
