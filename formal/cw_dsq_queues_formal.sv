// Proof of the queue manager cells: none taken twice, freed twice or lost
module cw_dsq_queues_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tvalid,
    input logic        s_tlast,
    input logic [ 4:0] s_tbytes,
    input logic        s_tport,
    input logic        o_ready,
    input logic        sync,
    input logic        cfg_req,
    input logic        cfg_write,
    input logic [19:0] cfg_addr,
    input logic [31:0] cfg_wdata,
    input logic [ 2:0] watch_cell
);

  localparam CELLS = 8;

  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // fabric and register rules
  logic s_tready;
  logic cfg_ack;
  logic held_valid;
  logic [7:0] held_beat;
  logic held_req;
  logic [52:0] held_cfg;
  logic in_frame;
  logic held_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_req <= 1'b0;
      in_frame <= 1'b0;
    end else begin
      held_valid <= s_tvalid && !s_tready;
      held_req <= cfg_req && !cfg_ack;
      if (s_tvalid && s_tready) in_frame <= !s_tlast;
    end
  end

  always_ff @(posedge clk) begin
    held_beat <= {s_tlast, s_tbytes, s_tport, 1'b0};
    held_cfg <= {cfg_write, cfg_addr, cfg_wdata};
    if (s_tvalid && s_tready && !in_frame) held_port <= s_tport;
  end

  always_comb begin
    if (held_valid) assume (s_tvalid && {s_tlast, s_tbytes, s_tport, 1'b0} == held_beat);
    if (held_req) assume (cfg_req && {cfg_write, cfg_addr, cfg_wdata} == held_cfg);
    if (s_tvalid && in_frame) assume (s_tport == held_port);
  end

  wire [31:0] keep = (!s_tlast || s_tbytes == 5'd0) ? 32'hffff_ffff : ((32'd1 << s_tbytes) - 32'd1);

  cw_dsq #(
      .PORT_COUNT (2),
      .ONU_COUNT  (2),
      .DSQ_CELLS  (CELLS),
      .DSQ_RESERVE(1)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ds_tvalid   (s_tvalid),
      .s_ds_tready   (s_tready),
      .s_ds_tdata    (256'd0),
      .s_ds_tkeep    (keep),
      .s_ds_tlast    (s_tlast),
      .s_ds_tuser    ({11'd0, s_tport}),
      .dsq_ds_valid  (),
      .dsq_ds_ready  (o_ready),
      .dsq_ds_data   (),
      .dsq_ds_last   (),
      .dsq_ds_port   (),
      .dsq_ds_length (),
      .dsq_ds_onu    (),
      .dsq_ds_crypt  (),
      .dsq_backlog   (),
      .dsf_sync      (sync),
      .dsq_drop_valid(),
      .dsq_drop_port (),
      .dsq_cfg_req   (cfg_req),
      .dsq_cfg_write (cfg_write),
      .dsq_cfg_addr  (cfg_addr),
      .dsq_cfg_wdata (cfg_wdata),
      .dsq_cfg_ack   (cfg_ack),
      .dsq_cfg_rdata (),
      .dsq_cfg_error (),
      .dsq_init_done ()
  );

  // one watched cell
  logic [2:0] watched;
  logic held;

  always_ff @(posedge clk) if (start) watched <= watch_cell;

  wire take = u_dut.fl_alloc_take && u_dut.fl_alloc_cell == watched;
  wire give = u_dut.fl_free_valid && u_dut.fl_free_cell == watched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 1'b0;
    else if (take) held <= 1'b1;
    else if (give) held <= 1'b0;
  end

  taken_once :
  assert property (@(posedge clk) !rst_n || start || !take || !held);

  freed_once :
  assert property (@(posedge clk) !rst_n || start || !give || held);

  // once every accepted frame has left and nothing is in flight, every cell
  // is free again
  wire drained = u_dut.dsq_frames == 0 && !u_dut.u_ingress.in_frame &&
      !u_dut.u_ingress.in_valid_s1 && !u_dut.u_reader.wk_req && !u_dut.u_reader.wk_busy;

  none_lost :
  assert property (@(posedge clk) !rst_n || start || !drained || u_dut.fl_free_count == CELLS);

  // the bounded check must see a frame go through and its cell come back
  logic sent_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_any <= 1'b0;
    else if (u_dut.frame_sent) sent_any <= 1'b1;
  end

  frame_through :
  cover property (@(posedge clk) rst_n && sent_any && drained && held == 1'b0 && u_dut.fl_free_count == CELLS);

endmodule
