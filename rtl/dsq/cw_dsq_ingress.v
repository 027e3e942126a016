// Queue manager ingress: takes fabric frames, decides at the first beat
// whether a frame is kept, packs beat pairs into 64-byte cells and links
// them. A kept frame of legal length is handed to the scheduler at its last
// beat. Every drop is counted at the last beat: a length error if the frame is
// outside 64 to 9,600 bytes, otherwise an admission drop.
module cw_dsq_ingress #(
    parameter PORT_COUNT = 4096,
    parameter ONU_COUNT = 128,
    parameter CELLS = 8192,
    parameter RESERVE = 150,
    parameter PORT_IDX_W = $clog2(PORT_COUNT),
    parameter ONU_IDX_W = $clog2(ONU_COUNT),
    parameter CELL_W = $clog2(CELLS),
    parameter FREE_W = CELL_W + 1,
    parameter ENQ_W = PORT_IDX_W + CELL_W + 14 + ONU_IDX_W + 2
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // fabric
    input  wire         s_ds_tvalid,
    output wire         s_ds_tready,
    input  wire [255:0] s_ds_tdata,
    input  wire [ 31:0] s_ds_tkeep,
    input  wire         s_ds_tlast,
    input  wire [ 11:0] s_ds_tuser,

    // port lookup, data one cycle after the read
    output wire                  in_lookup_read,
    output wire [PORT_IDX_W-1:0] in_lookup_port,
    input  wire                  in_lookup_enable,
    input  wire [          19:0] in_lookup_thresh,
    input  wire [ ONU_IDX_W-1:0] in_lookup_onu,
    input  wire [           1:0] in_lookup_class,
    input  wire [          19:0] in_lookup_bytes,

    // free cells
    input  wire [CELL_W-1:0] fl_alloc_cell,
    input  wire [       2:0] fl_alloc_count,
    input  wire [FREE_W-1:0] fl_free_count,
    output wire              fl_alloc_take,

    // cell writes, drained in write slots
    output wire              wq_valid,
    input  wire              wq_pop,
    output wire [CELL_W-1:0] wq_cell,
    output wire [     511:0] wq_data,

    // cell links
    output wire              link_write,
    output wire [CELL_W-1:0] link_cell,
    output wire [CELL_W-1:0] link_next,

    // finished frames to the scheduler
    output wire             enq_valid,
    input  wire             enq_ready,
    output wire [ENQ_W-1:0] enq_data,

    // cells of an over-long frame to give back
    output wire              dis_valid,
    input  wire              dis_full,
    output wire [CELL_W-1:0] dis_cell,
    output wire [       7:0] dis_count,

    // frame events
    output wire                  ev_drop,
    output wire                  ev_length_error,
    output wire [PORT_IDX_W-1:0] ev_port,
    output wire                  ev_accept
);

  `include "cw_params.vh"
  `include "cw_dsq_defs.vh"

  localparam ENQ_DEPTH = 4;
  localparam [2:0] ENQ_ROOM = ENQ_DEPTH - 2;
  localparam [DSQ_LEN_W-1:0] LEN_MIN = CW_FRAME_MIN_BYTES;
  localparam [DSQ_LEN_W-1:0] LEN_MAX = CW_FRAME_MAX_BYTES;
  localparam [FREE_W-1:0] RESERVE_CELLS = RESERVE[FREE_W-1:0];
  localparam [DSQ_CELL_COUNT_W-1:0] NO_CELLS = 0;

  // bus stage
  reg                            in_frame;
  reg                            in_runt_gap;
  wire                           in_take_s0;
  wire                           in_first_s0;
  reg     [   CW_BYTE_CNT_W-1:0] in_bytes_s0;
  reg     [       CW_WORD_W-1:0] in_data_s0;
  wire                           in_ready_s0;
  wire                           in_alloc_ok;
  wire    [                 1:0] wq_count;
  wire    [                 2:0] enq_count;
  integer                        lane;

  // beat stage
  reg                            in_valid_s1;
  reg                            in_first_s1;
  reg                            in_last_s1;
  reg     [   CW_BYTE_CNT_W-1:0] in_bytes_s1;
  reg     [       CW_WORD_W-1:0] in_data_s1;
  reg     [      PORT_IDX_W-1:0] in_port_s1;

  // frame state
  reg                            fr_accept;
  reg                            fr_over;
  reg                            fr_half;
  reg     [       DSQ_LEN_W-1:0] fr_len;
  reg     [       DSQ_LEN_W-1:0] fr_room;
  reg     [DSQ_CELL_COUNT_W-1:0] fr_cells;
  reg     [          CELL_W-1:0] fr_first;
  reg     [          CELL_W-1:0] fr_prev;
  reg     [      PORT_IDX_W-1:0] fr_port;
  reg     [       ONU_IDX_W-1:0] fr_onu;
  reg     [                 1:0] fr_class;
  reg     [       CW_WORD_W-1:0] fr_half_data;

  wire                           in_admit_s1;
  wire                           in_accept_s1;
  wire    [       DSQ_LEN_W-1:0] in_len_prior_s1;
  wire    [       DSQ_LEN_W-1:0] in_len_s1;
  wire    [       DSQ_LEN_W-1:0] in_room_prior_s1;
  wire    [                 6:0] in_short_sum_s1;
  wire                           in_over_s1;
  wire                           in_store_s1;
  wire                           in_half_s1;
  wire                           in_runt_s1;
  wire                           in_complete_s1;
  wire                           in_hold_s1;
  wire    [DSQ_CELL_COUNT_W-1:0] in_cells_s1;
  wire    [          CELL_W-1:0] in_first_cell_s1;
  wire    [      PORT_IDX_W-1:0] in_port_eff_s1;
  wire    [       ONU_IDX_W-1:0] in_onu_s1;
  wire    [                 1:0] in_class_s1;
  wire                           in_end_s1;
  wire                           in_bad_len_s1;
  // the cell count never exceeds the depth, so the top bit is spare
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           wq_ready;
  wire                           enq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // bus handshake
  assign in_alloc_ok = (fl_alloc_count >= 3'd2) || !in_frame ||
      (!(in_valid_s1 && in_first_s1) && !(fr_accept && !fr_over));
  assign in_ready_s0 = init_done && !in_runt_gap && (wq_count <= 2'd1) &&
      (enq_count <= ENQ_ROOM) && !dis_full && in_alloc_ok;
  assign s_ds_tready = in_ready_s0;
  assign in_take_s0 = s_ds_tvalid && in_ready_s0;
  assign in_first_s0 = !in_frame;
  assign in_lookup_read = in_take_s0 && in_first_s0;
  assign in_lookup_port = s_ds_tuser[PORT_IDX_W-1:0];

  // byte count and masked data
  always @* begin
    in_bytes_s0 = {CW_BYTE_CNT_W{1'b0}};
    for (lane = 0; lane < CW_WORD_BYTES; lane = lane + 1) begin
      in_bytes_s0 = in_bytes_s0 + {{(CW_BYTE_CNT_W - 1) {1'b0}}, s_ds_tkeep[lane]};
      in_data_s0[8*lane+:8] = s_ds_tkeep[lane] ? s_ds_tdata[8*lane+:8] : 8'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      in_runt_gap <= 1'b0;
      in_valid_s1 <= 1'b0;
      in_first_s1 <= 1'b0;
      in_last_s1 <= 1'b0;
      in_bytes_s1 <= {CW_BYTE_CNT_W{1'b0}};
      in_port_s1 <= {PORT_IDX_W{1'b0}};
    end else begin
      // a one-beat frame leaves a gap, so headers and counters see one frame per two cycles
      in_runt_gap <= in_take_s0 && in_first_s0 && s_ds_tlast;
      in_valid_s1 <= in_take_s0;
      if (in_take_s0) begin
        in_frame <= !s_ds_tlast;
        in_first_s1 <= in_first_s0;
        in_last_s1 <= s_ds_tlast;
        in_bytes_s1 <= in_bytes_s0;
        in_port_s1 <= s_ds_tuser[PORT_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (in_take_s0) begin
      in_data_s1 <= in_data_s0;
    end
  end

  // admission at the first beat
  // The first beat never completes a cell (a one-beat frame is a runt), so
  // the admission result only has to reach fr_accept, and every later step
  // of the frame reads that register.
  assign in_admit_s1 = in_lookup_enable && (in_lookup_bytes < in_lookup_thresh) &&
      (fl_free_count > RESERVE_CELLS);
  assign in_accept_s1 = !in_first_s1 && fr_accept;
  assign in_port_eff_s1 = in_first_s1 ? in_port_s1 : fr_port;
  assign in_onu_s1 = in_first_s1 ? in_lookup_onu : fr_onu;
  assign in_class_s1 = in_first_s1 ? in_lookup_class : fr_class;

  // length
  // Over-length and runt checks use the room left and the low length bits,
  // so neither waits for the full length sum.
  assign in_len_prior_s1 = in_first_s1 ? {DSQ_LEN_W{1'b0}} : fr_len;
  assign in_len_s1 = in_len_prior_s1 + {{(DSQ_LEN_W - CW_BYTE_CNT_W) {1'b0}}, in_bytes_s1};
  assign in_room_prior_s1 = in_first_s1 ? LEN_MAX : fr_room;
  assign in_over_s1 = !in_first_s1 &&
      (fr_over || ({{(DSQ_LEN_W - CW_BYTE_CNT_W) {1'b0}}, in_bytes_s1} > fr_room));
  assign in_short_sum_s1 = {1'b0, fr_len[5:0]} + {1'b0, in_bytes_s1};
  assign in_runt_s1 = in_last_s1 && (in_first_s1 ||
      ((fr_len < LEN_MIN) && (in_short_sum_s1 < LEN_MIN[6:0])));

  // cell packing
  assign in_store_s1 = in_valid_s1 && in_accept_s1 && !in_over_s1;
  assign in_half_s1 = !in_first_s1 && fr_half;
  assign in_complete_s1 = in_store_s1 && (in_half_s1 || in_last_s1) && !in_runt_s1;
  assign in_hold_s1 = in_valid_s1 && !in_half_s1 && !in_last_s1;
  assign in_cells_s1 = (in_first_s1 ? NO_CELLS : fr_cells) +
      {{(DSQ_CELL_COUNT_W - 1) {1'b0}}, in_complete_s1};
  assign in_first_cell_s1 = (in_first_s1 || fr_cells == NO_CELLS) ? fl_alloc_cell : fr_first;

  assign fl_alloc_take = in_complete_s1;
  assign link_write = in_complete_s1 && (fr_cells != NO_CELLS);
  assign link_cell = fr_prev;
  assign link_next = fl_alloc_cell;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_accept <= 1'b0;
      fr_over <= 1'b0;
      fr_half <= 1'b0;
      fr_len <= {DSQ_LEN_W{1'b0}};
      fr_room <= {DSQ_LEN_W{1'b0}};
      fr_cells <= NO_CELLS;
      fr_first <= {CELL_W{1'b0}};
      fr_prev <= {CELL_W{1'b0}};
      fr_port <= {PORT_IDX_W{1'b0}};
      fr_onu <= {ONU_IDX_W{1'b0}};
      fr_class <= 2'd0;
    end else if (in_valid_s1) begin
      fr_accept <= in_first_s1 ? in_admit_s1 : fr_accept;
      fr_over <= in_over_s1;
      fr_half <= in_hold_s1 || (in_half_s1 && !in_store_s1);
      fr_len <= in_over_s1 ? fr_len : in_len_s1;
      fr_room <= in_room_prior_s1 - {{(DSQ_LEN_W - CW_BYTE_CNT_W) {1'b0}}, in_bytes_s1};
      fr_cells <= in_cells_s1;
      fr_port <= in_port_eff_s1;
      fr_onu <= in_onu_s1;
      fr_class <= in_class_s1;
      if (in_complete_s1) begin
        fr_prev  <= fl_alloc_cell;
        fr_first <= in_first_cell_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_hold_s1) begin
      fr_half_data <= in_data_s1;
    end
  end

  // end of frame
  assign in_end_s1 = in_valid_s1 && in_last_s1;
  assign in_bad_len_s1 = in_over_s1 || in_runt_s1;
  assign ev_length_error = in_end_s1 && in_bad_len_s1;
  assign ev_drop = in_end_s1 && !in_bad_len_s1 && !in_accept_s1;
  assign ev_accept = in_end_s1 && !in_bad_len_s1 && in_accept_s1;
  assign ev_port = in_port_eff_s1;

  // Over-long frames were kept up to their limit and give their cells back.
  // An over-long beat is never a first beat and completes no cell.
  assign dis_valid = in_end_s1 && in_over_s1 && (fr_cells != NO_CELLS);
  assign dis_cell = fr_first;
  assign dis_count = fr_cells;

  cw_fifo #(
      .WIDTH(CELL_W + 512),
      .DEPTH(3)
  ) u_cell_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(in_complete_s1),
      .fifo_in_ready(wq_ready),
      .fifo_in_data({
        fl_alloc_cell,
        in_half_s1 ? in_data_s1 : {CW_WORD_W{1'b0}},
        in_half_s1 ? fr_half_data : in_data_s1
      }),
      .fifo_out_valid(wq_valid),
      .fifo_out_ready(wq_pop),
      .fifo_out_data({wq_cell, wq_data}),
      .fifo_count(wq_count)
  );

  cw_fifo #(
      .WIDTH(ENQ_W),
      .DEPTH(ENQ_DEPTH)
  ) u_enqueue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ev_accept),
      .fifo_in_ready (enq_in_ready),
      .fifo_in_data  ({fr_port, in_first_cell_s1, in_len_s1, fr_onu, fr_class}),
      .fifo_out_valid(enq_valid),
      .fifo_out_ready(enq_ready),
      .fifo_out_data (enq_data),
      .fifo_count    (enq_count)
  );

endmodule
