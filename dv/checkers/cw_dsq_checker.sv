// Queue manager checks: both streams, free cells, slots and the config port
module cw_dsq_checker #(
    parameter CELLS  = 8192,
    parameter CELL_W = 13,
    parameter FREE_W = 14
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic              s_ds_tvalid,
    input logic              s_ds_tready,
    input logic [      31:0] s_ds_tkeep,
    input logic              s_ds_tlast,
    input logic [      11:0] s_ds_tuser,
    input logic              dsq_ds_valid,
    input logic              dsq_ds_ready,
    input logic [     255:0] dsq_ds_data,
    input logic              dsq_ds_last,
    input logic [      11:0] dsq_ds_port,
    input logic [      13:0] dsq_ds_length,
    input logic [       7:0] dsq_ds_onu,
    input logic              dsq_ds_crypt,
    input logic              dsq_backlog,
    input logic              cfg_req,
    input logic              cfg_write,
    input logic [      19:0] cfg_addr,
    input logic [      31:0] cfg_wdata,
    input logic              cfg_ack,
    input logic              cfg_error,
    input logic              fl_alloc_take,
    input logic [CELL_W-1:0] fl_alloc_cell,
    input logic              fl_free_valid,
    input logic [CELL_W-1:0] fl_free_cell,
    input logic [FREE_W-1:0] fl_free_count,
    input logic [       2:0] fl_alloc_count,
    input logic              cell_write,
    input logic              cell_read,
    input logic              read_slot,
    input logic              cmd_push,
    input logic              cmd_room,
    input logic              frames_held,
    input logic              ingress_busy,
    input logic              walker_busy
);

  localparam INIT_LIMIT = 8320;

  logic [CELLS-1:0] cell_used;
  int unsigned in_use;
  int unsigned since_reset;
  int unsigned req_age;
  logic in_frame_out;
  logic [11:0] frame_port;
  logic [13:0] frame_length;
  logic [7:0] frame_onu;
  logic frame_crypt;

  // fabric side: the rules ingress relies on
  logic in_frame_in;
  logic [11:0] frame_port_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_in   <= 1'b0;
      frame_port_in <= '0;
    end else if (s_ds_tvalid && s_ds_tready) begin
      in_frame_in <= !s_ds_tlast;
      if (!in_frame_in) frame_port_in <= s_ds_tuser;
    end
  end

  in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_ds_tvalid && !s_ds_tready |=> s_ds_tvalid)
  else $error("s_ds_tvalid dropped before tready");

  in_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_ds_tvalid && !s_ds_tready |=> $stable(
      s_ds_tkeep
  ) && $stable(
      s_ds_tlast
  ) && $stable(
      s_ds_tuser
  ))
  else $error("s_ds beat changed while stalled");

  in_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ds_tvalid && !s_ds_tlast |-> s_ds_tkeep == 32'hffff_ffff)
  else $error("s_ds beat before the last is not full");

  in_port_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ds_tvalid && in_frame_in |-> s_ds_tuser == frame_port_in)
  else $error("s_ds_tuser changed inside a frame");

  // closed until initialized
  closed_in :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_ds_tready)
  else $error("s_ds_tready high before initialization");

  closed_out :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !dsq_ds_valid)
  else $error("dsq_ds_valid high before initialization");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (!init_done) since_reset <= since_reset + 1;
  end

  init_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset <= INIT_LIMIT)
  else $error("initialization longer than %0d cycles", INIT_LIMIT);

  // frame stream
  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) dsq_ds_valid && !dsq_ds_ready |=> dsq_ds_valid)
  else $error("dsq_ds_valid dropped while stalled");

  out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dsq_ds_valid && !dsq_ds_ready |=> $stable(
      dsq_ds_data
  ) && $stable(
      dsq_ds_last
  ) && $stable(
      dsq_ds_port
  ) && $stable(
      dsq_ds_length
  ) && $stable(
      dsq_ds_onu
  ) && $stable(
      dsq_ds_crypt
  ))
  else $error("dsq_ds beat changed while stalled");

  // HOLD as last written through the config port
  logic       hold;
  logic [1:0] hold_recent;
  logic       control_write;
  logic       hold_window;

  assign control_write = cfg_req && cfg_write && cfg_addr[19:2] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold        <= 1'b0;
      hold_recent <= '0;
    end else begin
      if (control_write && cfg_ack && !cfg_error) hold <= cfg_wdata[0];
      hold_recent <= {hold_recent[0], hold};
    end
  end

  // Frames already chosen still leave while HOLD is set, with dsq_backlog
  // low. The cycle in which a write takes effect is not specified, so we
  // count HOLD from the request that sets it to two cycles after the ack
  // that clears it.
  assign hold_window = hold || hold_recent != '0 || control_write && cfg_wdata[0];

  out_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) dsq_ds_valid && !hold_window |-> dsq_backlog)
  else $error("frame on dsq_ds without dsq_backlog while HOLD is clear");

  hold_backlog_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && hold_recent == 2'b11 && !(control_write && !cfg_wdata[0]) |-> !dsq_backlog)
  else $error("dsq_backlog high while HOLD is set");

  out_length_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsq_ds_valid |-> dsq_ds_length >= 64 && dsq_ds_length <= 9600)
  else $error("dsq_ds_length %0d outside 64..9600", dsq_ds_length);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_out <= 1'b0;
      frame_port <= '0;
      frame_length <= '0;
      frame_onu <= '0;
      frame_crypt <= 1'b0;
    end else if (dsq_ds_valid && dsq_ds_ready) begin
      in_frame_out <= !dsq_ds_last;
      frame_port <= dsq_ds_port;
      frame_length <= dsq_ds_length;
      frame_onu <= dsq_ds_onu;
      frame_crypt <= dsq_ds_crypt;
    end
  end

  out_side_constant :
  assert property (@(posedge clk) disable iff (!rst_n) dsq_ds_valid && in_frame_out |->
      dsq_ds_port == frame_port && dsq_ds_length == frame_length &&
      dsq_ds_onu == frame_onu && dsq_ds_crypt == frame_crypt)
  else $error("dsq_ds sideband changed inside a frame");

  // free cells: every cell is either free or allocated, never both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_used <= '0;
      in_use <= 0;
    end else begin
      if (fl_alloc_take) cell_used[fl_alloc_cell] <= 1'b1;
      if (fl_free_valid) cell_used[fl_free_cell] <= 1'b0;
      in_use <= in_use + (fl_alloc_take ? 1 : 0) - (fl_free_valid ? 1 : 0);
    end
  end

  taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) fl_alloc_take |-> !cell_used[fl_alloc_cell])
  else $error("cell %0d allocated twice", fl_alloc_cell);

  freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) fl_free_valid |-> cell_used[fl_free_cell])
  else $error("cell %0d freed while free", fl_free_cell);

  not_taken_and_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_alloc_take && fl_free_valid |-> fl_alloc_cell != fl_free_cell)
  else $error("cell %0d allocated and freed in one cycle", fl_free_cell);

  free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fl_free_count <= CELLS)
  else $error("free cell count %0d over %0d", fl_free_count, CELLS);

  free_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) fl_free_count + in_use == CELLS)
  else $error("free cells %0d plus cells in use %0d differ from %0d", fl_free_count, in_use, CELLS);

  // once every accepted frame has left and nothing is in flight, every cell
  // is free again
  drained_all_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frames_held && !ingress_busy && !walker_busy |-> fl_free_count == CELLS)
  else $error("unit drained with %0d of %0d cells free", fl_free_count, CELLS);

  // a free cell reaches the ready buffer within four cycles
  int unsigned starved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starved <= 0;
    else if (fl_alloc_count == 0 && fl_free_count != 0 && !fl_free_valid) starved <= starved + 1;
    else starved <= 0;
  end

  free_cell_ready :
  assert property (@(posedge clk) disable iff (!rst_n) starved < 5)
  else $error("free cells but none ready for %0d cycles", starved);

  // cell RAM slots
  write_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cell_write |-> !read_slot)
  else $error("cell write outside a write slot");

  read_in_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cell_read |-> read_slot)
  else $error("cell read outside a read slot");

  decision_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_room)
  else $error("decision pushed into a full command queue");

  // config port: one-cycle ack within 12 cycles of the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_age <= 0;
    else if (cfg_req && !cfg_ack) req_age <= req_age + 1;
    else req_age <= 0;
  end

  cfg_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_age <= 12)
  else $error("config request waited %0d cycles", req_age);

  cfg_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |=> !cfg_ack)
  else $error("config ack longer than one cycle");

  cfg_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |-> cfg_req)
  else $error("config ack without a request");

endmodule

// Ingress queues are never pushed while full, since tready accounts for them
module cw_dsq_ingress_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cell_push,
    input logic       cell_room,
    input logic       enq_push,
    input logic       enq_room,
    input logic       dis_push,
    input logic       dis_full,
    input logic [2:0] alloc_count,
    input logic       alloc_take
);

  cell_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cell_push |-> cell_room)
  else $error("cell write queue overflow");

  enqueue_room :
  assert property (@(posedge clk) disable iff (!rst_n) enq_push |-> enq_room)
  else $error("enqueue queue overflow");

  discard_room :
  assert property (@(posedge clk) disable iff (!rst_n) dis_push |-> !dis_full)
  else $error("chain walker request overflow");

  alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_count != 0)
  else $error("cell taken while none was ready");

endmodule

bind cw_dsq cw_dsq_checker #(
    .CELLS (DSQ_CELLS),
    .CELL_W(CELL_W),
    .FREE_W(FREE_W)
) u_dsq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (dsq_init_done),
    .s_ds_tvalid   (s_ds_tvalid),
    .s_ds_tready   (s_ds_tready),
    .s_ds_tkeep    (s_ds_tkeep),
    .s_ds_tlast    (s_ds_tlast),
    .s_ds_tuser    (s_ds_tuser),
    .dsq_ds_valid  (dsq_ds_valid),
    .dsq_ds_ready  (dsq_ds_ready),
    .dsq_ds_data   (dsq_ds_data),
    .dsq_ds_last   (dsq_ds_last),
    .dsq_ds_port   (dsq_ds_port),
    .dsq_ds_length (dsq_ds_length),
    .dsq_ds_onu    (dsq_ds_onu),
    .dsq_ds_crypt  (dsq_ds_crypt),
    .dsq_backlog   (dsq_backlog),
    .cfg_req       (dsq_cfg_req),
    .cfg_write     (dsq_cfg_write),
    .cfg_addr      (dsq_cfg_addr),
    .cfg_wdata     (dsq_cfg_wdata),
    .cfg_ack       (dsq_cfg_ack),
    .cfg_error     (dsq_cfg_error),
    .fl_alloc_take (fl_alloc_take),
    .fl_alloc_cell (fl_alloc_cell),
    .fl_free_valid (fl_free_valid),
    .fl_free_cell  (fl_free_cell),
    .fl_free_count (fl_free_count),
    .fl_alloc_count(fl_alloc_count),
    .cell_write    (wq_pop),
    .cell_read     (rd_read),
    .read_slot     (read_slot),
    .cmd_push      (cmd_push),
    .cmd_room      (cmd_room),
    .frames_held   (dsq_frames != '0),
    .ingress_busy  (u_ingress.in_frame || u_ingress.in_valid_s1),
    .walker_busy   (u_reader.wk_req || u_reader.wk_busy)
);

bind cw_dsq_ingress cw_dsq_ingress_checker u_ingress_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cell_push  (in_complete_s1),
    .cell_room  (wq_ready),
    .enq_push   (ev_accept),
    .enq_room   (enq_in_ready),
    .dis_push   (dis_valid),
    .dis_full   (dis_full),
    .alloc_count(fl_alloc_count),
    .alloc_take (fl_alloc_take)
);

// Scheduler invariants: every ONU in the ring has a backlogged class, no
// class is backlogged while the ring is empty, and every decision finds a
// frame of legal length in its queue.
module cw_dsq_engine_checker #(
    parameter ONU_COUNT = 128,
    parameter ONU_IDX_W = 7,
    parameter BYTES_W = 20,
    parameter LEN_W = 14
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          3:0] masks       [ONU_COUNT],
    input logic [ONU_IDX_W-1:0] onu_head,
    input logic                 onu_any,
    input logic                 dec_valid_s2,
    input logic [  BYTES_W-1:0] dec_bytes_s2,
    input logic [    LEN_W-1:0] dec_len_s2
);

  logic any_backlogged;

  always_comb begin
    any_backlogged = 1'b0;
    for (int onu = 0; onu < ONU_COUNT; onu++) any_backlogged |= (masks[onu] != 4'd0);
  end

  head_backlogged :
  assert property (@(posedge clk) disable iff (!rst_n) onu_any |-> masks[onu_head] != 4'd0)
  else $error("head ONU of the ring has no backlogged class");

  idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !onu_any |-> !any_backlogged)
  else $error("class backlogged while the ONU ring is empty");

  decision_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_s2 |-> dec_len_s2 >= 64 && dec_len_s2 <= 9600 && dec_bytes_s2 >= BYTES_W'(dec_len_s2))
  else
    $error(
        "decision on a queue without a frame: %0d bytes, head frame %0d", dec_bytes_s2, dec_len_s2
    );

endmodule

// Queues whose producers do not look at the ready signal, because their
// room is kept by other means, are never pushed while full.
module cw_dsq_queue_checker (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic room
);

  push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room)
  else $error("%m: pushed while full");

endmodule

bind cw_dsq_engine cw_dsq_engine_checker #(
    .ONU_COUNT(ONU_COUNT),
    .ONU_IDX_W(ONU_IDX_W),
    .BYTES_W  (DSQ_BYTES_W),
    .LEN_W    (DSQ_LEN_W)
) u_engine_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .masks       (sch_mask),
    .onu_head    (sch_onu_head),
    .onu_any     (sch_onu_any),
    .dec_valid_s2(dec_valid_s2),
    .dec_bytes_s2(dec_bytes_s2),
    .dec_len_s2  (dec_len_s2)
);

bind cw_dsq_reader cw_dsq_queue_checker u_cell_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (rd_valid_s1),
    .room (out_cell_ready)
);

bind cw_dsq_freelist cw_dsq_queue_checker u_returned_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (fl_free_valid),
    .room (fl_return_ready)
);
