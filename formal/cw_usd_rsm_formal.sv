// Proof of reassembly: every frame of a port ID that took a cell leaves once
module cw_usd_rsm_formal #(
    parameter PORT_COUNT  = 2,
    parameter USR_CELLS   = 2,
    parameter WHOLE_FRAME = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ev_valid,
    input logic [ 2:0] ev_kind,
    input logic        ev_port_pick,
    input logic        ev_first,
    input logic        ev_last,
    input logic        ev_fin,
    input logic        ev_bad,
    input logic [15:0] ev_loss,
    input logic [11:0] ev_alloc,
    input logic [13:0] ev_len,
    input logic [ 7:0] ev_onu,
    input logic        frame_tick,
    input logic [ 3:0] age_limit,
    input logic [ 1:0] onu_down,
    input logic        port_cfg_req,
    input logic        port_cfg_addr,
    input logic        free_valid,
    input logic [ 1:0] free_cell,
    input logic        watched
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  localparam CELL_W = $clog2(USR_CELLS);
  localparam EGQ_W = 2 + CW_PORT_W + CW_FRAME_LEN_W + CELL_W;

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // the state RAM is cleared one row per cycle after reset, as the unit does
  logic [1:0] init_count;
  wire        init_clear = init_count != 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_count <= 2'd0;
    else if (init_clear) init_count <= init_count + 2'd1;
  end

  // The parser sends header, lane and cut events only, none while held or
  // before initialization ends. A fragment is its header and then one lane
  // per 8 bytes, the last with fin, or a header with fin alone when it has
  // no bytes. Lost lanes end it early with a cut. Lanes and cuts carry the
  // port of their header. Cells come from the free list as it likes.
  logic                 ev_hold;
  logic                 last_port;
  logic [         10:0] lanes_left;
  wire                  ev_port_bit = (ev_kind == USD_EV_HDR) ? ev_port_pick : last_port;
  wire  [CW_PORT_W-1:0] ev_port = {{(CW_PORT_W - 1) {1'b0}}, ev_port_bit};
  wire  [         13:0] ev_lanes = (ev_len + 14'd7) >> 3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port  <= 1'b0;
      lanes_left <= 11'd0;
    end else if (ev_valid && ev_kind == USD_EV_HDR) begin
      last_port  <= ev_port_pick;
      lanes_left <= ev_lanes[10:0];
    end else if (ev_valid && ev_kind == USD_EV_DATA) begin
      lanes_left <= lanes_left - 11'd1;
    end else if (ev_valid && ev_kind == USD_EV_CUT) begin
      lanes_left <= 11'd0;
    end
  end

  always_comb begin
    if (ev_valid) assume (!ev_hold && !init_clear);
    if (ev_valid) assume (ev_kind == USD_EV_HDR || ev_kind == USD_EV_DATA || ev_kind == USD_EV_CUT);
    if (ev_valid && ev_kind == USD_EV_HDR)
      assume (lanes_left == 11'd0 && ev_len <= CW_FRAME_MAX_BYTES && ev_fin == (ev_len == 14'd0));
    if (ev_valid && ev_kind == USD_EV_DATA)
      assume (lanes_left != 11'd0 && ev_fin == (lanes_left == 11'd1));
    if (ev_valid && ev_kind == USD_EV_CUT) assume (lanes_left != 11'd0);
  end

  logic                 cell_take;
  logic                 cell_frame_start;
  logic [CW_PORT_W-1:0] cell_port;
  logic                 egq_push;
  logic [    EGQ_W-1:0] egq_data;

  // The unit only compares loss counts and allocation IDs with the ones it
  // stored, so one bit of each gives every outcome. ONU IDs 0 to 3 are in
  // and out of the build's two.
  cw_usd_rsm #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (2),
      .USR_CELLS (USR_CELLS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_clear      (init_clear),
      .init_addr       (init_count[0]),
      .rsm_enable      (!init_clear),
      .ev_hold         (ev_hold),
      .ev_valid        (ev_valid),
      .ev_kind         (ev_kind),
      .ev_port         (ev_port),
      .ev_first        (ev_first),
      .ev_last         (ev_last),
      .ev_fin          (ev_fin),
      .ev_bad          (ev_bad),
      .ev_loss         ({15'd0, ev_loss[0]}),
      .ev_alloc        ({11'd0, ev_alloc[0]}),
      .ev_len          (ev_len),
      .ev_data         (64'd0),
      .ev_onu          ({6'd0, ev_onu[1:0]}),
      .frame_tick      (frame_tick),
      .age_limit       (age_limit),
      .onu_down        (onu_down),
      .port_cfg_req    (port_cfg_req),
      .port_cfg_addr   (port_cfg_addr),
      .port_cfg_ack    (),
      .port_cfg_data   (),
      .free_valid      (free_valid),
      .free_cell       (free_cell[CELL_W-1:0]),
      .free_pop        (),
      .free_mark       (),
      .cell_take       (cell_take),
      .cell_taken      (),
      .cell_frame_start(cell_frame_start),
      .cell_port       (cell_port),
      .cellw_en        (),
      .cellw_bank      (),
      .cellw_addr      (),
      .cellw_data      (),
      .linkw_en        (),
      .linkw_addr      (),
      .linkw_data      (),
      .egq_push        (egq_push),
      .rsm_drop        (),
      .egq_data        (egq_data)
  );

  // frames of the watched port ID that took their first cell and have not
  // left the egress queue yet
  logic       watched_port;
  logic [2:0] open_frames;
  logic [1:0] overlap;

  always_ff @(posedge clk) if (start) watched_port <= watched;

  wire frame_starts = cell_take && cell_frame_start && cell_port == {{(CW_PORT_W - 1) {1'b0}}, watched_port};
  wire frame_leaves = egq_push &&
      egq_data[CELL_W+CW_FRAME_LEN_W+:CW_PORT_W] == {{(CW_PORT_W - 1) {1'b0}}, watched_port};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_frames <= 3'd0;
      overlap <= 2'd0;
    end else begin
      open_frames <= open_frames + {2'd0, frame_starts} - {2'd0, frame_leaves};
      overlap <= (open_frames >= 3'd2) ? overlap + ((overlap == 2'd3) ? 2'd0 : 2'd1) : 2'd0;
    end
  end

  // no frame leaves twice, and none leaves that never started
  left_once :
  assert property (@(posedge clk) !rst_n || start || !frame_leaves || open_frames != 3'd0 ||
      frame_starts);

  // a new frame closes the one before it, which leaves within two cycles
  none_lost :
  assert property (@(posedge clk) !rst_n || start || (open_frames <= 3'd2 && overlap < 2'd3));

  generate
    if (WHOLE_FRAME == 0) begin : g_ways
      // the bounded check must reach each way a frame leaves
      leaves_last :
      cover property (@(posedge clk) rst_n && frame_leaves && open_frames == 3'd1);

      leaves_on_new_first :
      cover property (@(posedge clk) rst_n && u_dut.s2_kind == USD_EV_HDR && u_dut.push_n);

      leaves_on_sweep :
      cover property (@(posedge clk) rst_n && u_dut.s2_kind == USD_EV_SWEEP && u_dut.push_n);
    end else begin : g_whole
      // The check's depth must also take a clean frame of the watched port ID
      // that fills every cell of the build. Only that path is searched for,
      // so the parser sends whole fragments of that port and nothing else
      // happens.
      wire [CW_FRAME_LEN_W-1:0] leave_len = egq_data[CELL_W+:CW_FRAME_LEN_W];

      always_comb begin
        assume (!port_cfg_req && !frame_tick && onu_down == 2'd0);
        if (ev_valid) assume (ev_kind != USD_EV_CUT && !ev_bad && ev_first && ev_last);
        if (ev_valid && ev_kind == USD_EV_HDR) assume (ev_port_pick == watched_port);
      end

      whole_frame_leaves :
      cover property (@(posedge clk) rst_n && frame_leaves && egq_data[EGQ_W-1-:2] == 2'b00 &&
          {18'd0, leave_len} == 32'(USD_LANES_PER_CELL * 8 * USR_CELLS));
    end
  endgenerate

endmodule
