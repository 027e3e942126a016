// Downstream queue manager: stores fabric frames in a shared cell buffer,
// one queue per port ID, and hands whole frames to the framer in the order
// of a hierarchical scheduler. The one-port cell RAM alternates between write
// slots (even cycles, ingress) and read slots (odd cycles, egress). After
// reset the port-ID tables are cleared, one entry per cycle, before the
// fabric port opens.
module cw_dsq #(
    parameter PORT_COUNT  = 4096,
    parameter ONU_COUNT   = 128,
    parameter DSQ_CELLS   = 8192,
    parameter DSQ_RESERVE = 150
) (
    input wire clk,
    input wire rst_n,

    // fabric downstream
    input  wire         s_ds_tvalid,
    output wire         s_ds_tready,
    input  wire [255:0] s_ds_tdata,
    input  wire [ 31:0] s_ds_tkeep,
    input  wire         s_ds_tlast,
    input  wire [ 11:0] s_ds_tuser,

    // frames to the framer
    output wire         dsq_ds_valid,
    input  wire         dsq_ds_ready,
    output wire [255:0] dsq_ds_data,
    output wire         dsq_ds_last,
    output wire [ 11:0] dsq_ds_port,
    output wire [ 13:0] dsq_ds_length,
    output wire [  7:0] dsq_ds_onu,
    output wire         dsq_ds_crypt,
    output wire         dsq_backlog,

    // frame sync, for the shadow table swap
    input wire dsf_sync,

    // drop events to the statistics unit
    output wire        dsq_drop_valid,
    output wire [11:0] dsq_drop_port,

    // configuration
    input  wire        dsq_cfg_req,
    input  wire        dsq_cfg_write,
    input  wire [19:0] dsq_cfg_addr,
    input  wire [31:0] dsq_cfg_wdata,
    output wire        dsq_cfg_ack,
    output wire [31:0] dsq_cfg_rdata,
    output wire        dsq_cfg_error,
    output wire        dsq_init_done
);

  `include "cw_dsq_defs.vh"

  localparam PORT_IDX_W = $clog2(PORT_COUNT);
  localparam ONU_IDX_W = $clog2(ONU_COUNT);
  localparam CELL_W = $clog2(DSQ_CELLS);
  localparam FREE_W = CELL_W + 1;
  localparam ENQ_W = PORT_IDX_W + CELL_W + DSQ_LEN_W + ONU_IDX_W + DSQ_CLASS_W;
  localparam CMD_W = CELL_W + DSQ_LEN_W + PORT_IDX_W + ONU_IDX_W + 1;
  localparam [PORT_IDX_W-1:0] INIT_LAST = PORT_COUNT[PORT_IDX_W-1:0] - 1'b1;

  // slots and clearing
  reg  [              1:0] dsq_phase;
  reg                      dsq_init_busy;
  reg                      dsq_ready;
  reg  [   PORT_IDX_W-1:0] dsq_init_index;
  reg  [DSQ_BACKLOG_W-1:0] dsq_frames;

  // ingress
  wire                     in_lookup_read;
  wire [   PORT_IDX_W-1:0] in_lookup_port;
  wire                     in_lookup_enable;
  wire [             19:0] in_lookup_thresh;
  wire [    ONU_IDX_W-1:0] in_lookup_onu;
  wire [              1:0] in_lookup_class;
  wire [             19:0] in_lookup_bytes;
  wire                     wq_valid;
  wire                     wq_pop;
  wire [       CELL_W-1:0] wq_cell;
  wire [            511:0] wq_data;
  wire                     link_write;
  wire [       CELL_W-1:0] link_cell;
  wire [       CELL_W-1:0] link_next;
  wire                     enq_valid;
  wire                     enq_ready;
  wire [        ENQ_W-1:0] enq_data;
  wire                     dis_valid;
  wire                     dis_full;
  wire [       CELL_W-1:0] dis_cell;
  wire [              7:0] dis_count;
  wire                     ev_drop;
  wire                     ev_length_error;
  wire [   PORT_IDX_W-1:0] ev_port;
  wire                     ev_accept;

  // free cells
  wire [       CELL_W-1:0] fl_alloc_cell;
  wire [              2:0] fl_alloc_count;
  wire [       FREE_W-1:0] fl_free_count;
  wire                     fl_alloc_take;
  wire                     fl_free_valid;
  wire [       CELL_W-1:0] fl_free_cell;

  // scheduler
  wire                     hold;
  wire                     sv_read;
  wire [   PORT_IDX_W-1:0] sv_port;
  wire [             19:0] sv_quantum;
  wire                     sv_crypt;
  wire                     oq_read;
  wire [    ONU_IDX_W-1:0] oq_onu;
  wire [             19:0] oq_quantum;
  wire                     cmd_room;
  wire                     cmd_push;
  wire [        CMD_W-1:0] cmd_data;

  // egress
  wire                     rd_read;
  wire [       CELL_W-1:0] rd_cell;
  wire [            511:0] rd_data;
  wire                     link_read;
  wire [       CELL_W-1:0] link_raddr;
  wire [       CELL_W-1:0] link_rdata;
  wire                     read_slot;
  wire                     frame_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsq_phase <= 2'd0;
      dsq_init_busy <= 1'b1;
      dsq_ready <= 1'b0;
      dsq_init_index <= {PORT_IDX_W{1'b0}};
    end else begin
      dsq_phase <= dsq_phase + 2'd1;
      if (dsq_init_busy) begin
        dsq_init_index <= dsq_init_index + 1'b1;
        if (dsq_init_index == INIT_LAST) begin
          dsq_init_busy <= 1'b0;
        end
      end
      dsq_ready <= !dsq_init_busy;
    end
  end

  assign dsq_init_done = dsq_ready;
  assign read_slot = dsq_phase[0];

  // Frames accepted and not yet sent. A held scheduler reports no backlog,
  // so the framer fills the line with idle rather than starving it.
  assign frame_sent = dsq_ds_valid && dsq_ds_ready && dsq_ds_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsq_frames <= {DSQ_BACKLOG_W{1'b0}};
    end else if (ev_accept && !frame_sent) begin
      dsq_frames <= dsq_frames + 1'b1;
    end else if (frame_sent && !ev_accept) begin
      dsq_frames <= dsq_frames - 1'b1;
    end
  end

  assign dsq_backlog = (dsq_frames != {DSQ_BACKLOG_W{1'b0}}) && !hold;

  cw_dsq_ingress #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT),
      .CELLS     (DSQ_CELLS),
      .RESERVE   (DSQ_RESERVE)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (dsq_ready),
      .s_ds_tvalid     (s_ds_tvalid),
      .s_ds_tready     (s_ds_tready),
      .s_ds_tdata      (s_ds_tdata),
      .s_ds_tkeep      (s_ds_tkeep),
      .s_ds_tlast      (s_ds_tlast),
      .s_ds_tuser      (s_ds_tuser),
      .in_lookup_read  (in_lookup_read),
      .in_lookup_port  (in_lookup_port),
      .in_lookup_enable(in_lookup_enable),
      .in_lookup_thresh(in_lookup_thresh),
      .in_lookup_onu   (in_lookup_onu),
      .in_lookup_class (in_lookup_class),
      .in_lookup_bytes (in_lookup_bytes),
      .fl_alloc_cell   (fl_alloc_cell),
      .fl_alloc_count  (fl_alloc_count),
      .fl_free_count   (fl_free_count),
      .fl_alloc_take   (fl_alloc_take),
      .wq_valid        (wq_valid),
      .wq_pop          (wq_pop),
      .wq_cell         (wq_cell),
      .wq_data         (wq_data),
      .link_write      (link_write),
      .link_cell       (link_cell),
      .link_next       (link_next),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_data        (enq_data),
      .dis_valid       (dis_valid),
      .dis_full        (dis_full),
      .dis_cell        (dis_cell),
      .dis_count       (dis_count),
      .ev_drop         (ev_drop),
      .ev_length_error (ev_length_error),
      .ev_port         (ev_port),
      .ev_accept       (ev_accept)
  );

  assign dsq_drop_valid = ev_drop;
  assign dsq_drop_port  = ev_port;

  cw_dsq_freelist #(
      .CELLS(DSQ_CELLS)
  ) u_freelist (
      .clk           (clk),
      .rst_n         (rst_n),
      .fl_free_valid (fl_free_valid),
      .fl_free_cell  (fl_free_cell),
      .fl_alloc_take (fl_alloc_take),
      .fl_alloc_cell (fl_alloc_cell),
      .fl_alloc_count(fl_alloc_count),
      .fl_free_count (fl_free_count)
  );

  cw_dsq_engine #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT),
      .CELLS     (DSQ_CELLS)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (dsq_phase),
      .init_busy      (dsq_init_busy),
      .init_index     (dsq_init_index),
      .init_done      (dsq_ready),
      .hold           (hold),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_data       (enq_data),
      .in_lookup_read (in_lookup_read),
      .in_lookup_port (in_lookup_port),
      .in_lookup_bytes(in_lookup_bytes),
      .sv_read        (sv_read),
      .sv_port        (sv_port),
      .sv_quantum     (sv_quantum),
      .sv_crypt       (sv_crypt),
      .oq_read        (oq_read),
      .oq_onu         (oq_onu),
      .oq_quantum     (oq_quantum),
      .cmd_room       (cmd_room),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data)
  );

  cw_dsq_reader #(
      .CELLS     (DSQ_CELLS),
      .PORT_IDX_W(PORT_IDX_W),
      .ONU_IDX_W (ONU_IDX_W)
  ) u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_slot    (read_slot),
      .cmd_push     (cmd_push),
      .cmd_data     (cmd_data),
      .cmd_room     (cmd_room),
      .rd_read      (rd_read),
      .rd_cell      (rd_cell),
      .rd_data      (rd_data),
      .link_read    (link_read),
      .link_raddr   (link_raddr),
      .link_rdata   (link_rdata),
      .fl_free_valid(fl_free_valid),
      .fl_free_cell (fl_free_cell),
      .dis_valid    (dis_valid),
      .dis_full     (dis_full),
      .dis_cell     (dis_cell),
      .dis_count    (dis_count),
      .dsq_ds_valid (dsq_ds_valid),
      .dsq_ds_ready (dsq_ds_ready),
      .dsq_ds_data  (dsq_ds_data),
      .dsq_ds_last  (dsq_ds_last),
      .dsq_ds_port  (dsq_ds_port),
      .dsq_ds_length(dsq_ds_length),
      .dsq_ds_onu   (dsq_ds_onu),
      .dsq_ds_crypt (dsq_ds_crypt)
  );

  cw_dsq_cfg #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT),
      .FREE_W    (FREE_W)
  ) u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_busy       (dsq_init_busy),
      .init_index      (dsq_init_index),
      .init_done       (dsq_ready),
      .free_cells      (fl_free_count),
      .dsf_sync        (dsf_sync),
      .cfg_hold        (hold),
      .cfg_req         (dsq_cfg_req),
      .cfg_write       (dsq_cfg_write),
      .cfg_addr        (dsq_cfg_addr),
      .cfg_wdata       (dsq_cfg_wdata),
      .cfg_ack         (dsq_cfg_ack),
      .cfg_rdata       (dsq_cfg_rdata),
      .cfg_error       (dsq_cfg_error),
      .in_lookup_read  (in_lookup_read),
      .in_lookup_port  (in_lookup_port),
      .in_lookup_enable(in_lookup_enable),
      .in_lookup_thresh(in_lookup_thresh),
      .in_lookup_onu   (in_lookup_onu),
      .in_lookup_class (in_lookup_class),
      .sv_read         (sv_read),
      .sv_port         (sv_port),
      .sv_quantum      (sv_quantum),
      .sv_crypt        (sv_crypt),
      .oq_read         (oq_read),
      .oq_onu          (oq_onu),
      .oq_quantum      (oq_quantum),
      .ev_drop         (ev_drop),
      .ev_length_error (ev_length_error),
      .ev_port         (ev_port),
      .ev_accept       (ev_accept)
  );

  // cell buffer: writes in even cycles, reads in odd cycles
  assign wq_pop = !read_slot && wq_valid;

  cw_ram_sp #(
      .WIDTH(DSQ_CELL_DATA_W),
      .DEPTH(DSQ_CELLS)
  ) u_cells (
      .clk      (clk),
      .ram_en   (wq_pop || rd_read),
      .ram_write(wq_pop),
      .ram_addr (wq_pop ? wq_cell : rd_cell),
      .ram_wdata(wq_data),
      .ram_rdata(rd_data)
  );

  // next cell of each frame
  cw_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(DSQ_CELLS)
  ) u_links (
      .clk      (clk),
      .ram_read (link_read),
      .ram_raddr(link_raddr),
      .ram_rdata(link_rdata),
      .ram_write(link_write),
      .ram_waddr(link_cell),
      .ram_wdata(link_next)
  );

endmodule
