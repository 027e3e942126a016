// Upstream deframer invariants: cell ownership, per-port order, queue room,
// handshakes, reset
module cw_usd_checker #(
    parameter USR_CELLS = 1024,
    parameter CELL_W = 10,
    parameter EGQ_W = 40
) (
    input logic              clk,
    input logic              rst_n,
    input logic              usd_init_done,
    input logic              dec_out_ready,
    input logic              bwa_rec_ready,
    input logic              m_us_tvalid,
    input logic              m_us_tready,
    input logic              m_us_tlast,
    input logic [     255:0] m_us_tdata,
    input logic [      31:0] m_us_tkeep,
    input logic [      12:0] m_us_tuser,
    input logic              usd_rpt_valid,
    input logic              usd_rpt_ready,
    input logic [      35:0] usd_rpt_data,
    input logic              usd_msg_valid,
    input logic              usd_msg_ready,
    input logic [      72:0] usd_msg_data,
    input logic              cell_take,
    input logic [CELL_W-1:0] cell_taken,
    input logic              cell_frame_start,
    input logic [      11:0] cell_port,
    input logic              egq_valid,
    input logic              egq_ready,
    input logic [EGQ_W-1:0] egq_in_data,
    input logic [EGQ_W-1:0] egq_out_data,
    input logic              free_push,
    input logic [CELL_W-1:0] free_cell_in,
    input logic              egq_push,
    input logic              egq_room,
    input logic              free_room
);

  // cell ownership: a cell is taken only when free and freed only when taken
  bit cell_owned[USR_CELLS];
  int cycles_since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (cell_owned[index]) cell_owned[index] = 1'b0;
      cycles_since_reset = 0;
    end else begin
      cycles_since_reset++;
      if (free_push) begin
        if (!cell_owned[free_cell_in]) $error("cell %0d freed but not allocated", free_cell_in);
        cell_owned[free_cell_in] = 1'b0;
      end
      if (cell_take) begin
        if (cell_owned[cell_taken]) $error("cell %0d allocated twice", cell_taken);
        cell_owned[cell_taken] = 1'b1;
      end
    end
  end

  // per-port-ID order: each frame is numbered per port ID when it takes its
  // first cell, and frames must enter and leave the egress queue in that order
  int unsigned frame_number[USR_CELLS];
  int unsigned next_number[4096];
  int unsigned last_queued[4096];
  int unsigned last_sent[4096];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (next_number[port]) begin
        next_number[port] = 0;
        last_queued[port] = 0;
        last_sent[port] = 0;
      end
    end else begin
      if (cell_take && cell_frame_start) begin
        next_number[cell_port]++;
        frame_number[cell_taken] = next_number[cell_port];
      end
      if (egq_push && !egq_in_data[EGQ_W-1]) begin
        if (frame_number[egq_in_data[CELL_W-1:0]] <= last_queued[egq_in_data[EGQ_W-3-:12]])
          $error("port %0d: frame queued out of order", egq_in_data[EGQ_W-3-:12]);
        last_queued[egq_in_data[EGQ_W-3-:12]] = frame_number[egq_in_data[CELL_W-1:0]];
      end
      if (egq_valid && egq_ready && !egq_out_data[EGQ_W-1]) begin
        if (frame_number[egq_out_data[CELL_W-1:0]] <= last_sent[egq_out_data[EGQ_W-3-:12]])
          $error("port %0d: frame sent out of order", egq_out_data[EGQ_W-3-:12]);
        last_sent[egq_out_data[EGQ_W-3-:12]] = frame_number[egq_out_data[CELL_W-1:0]];
      end
    end
  end

  // queues that must never refuse
  egress_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) egq_push |-> egq_room)
  else $error("egress queue full on push");

  free_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_room)
  else $error("free list full on push");

  // closed ports until initialization ends, within the stated bound
  closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !usd_init_done |-> !dec_out_ready && !bwa_rec_ready && !m_us_tvalid)
  else $error("a port is open before initialization ends");

  init_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cycles_since_reset > 8320 |-> usd_init_done)
  else $error("initialization longer than 8,320 cycles");

  // output handshakes
  fabric_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_us_tvalid && !m_us_tready |=>
      m_us_tvalid && $stable(m_us_tdata) && $stable(m_us_tkeep) && $stable(m_us_tlast) &&
      $stable(m_us_tuser))
  else $error("fabric beat changed while stalled");

  report_held :
  assert property (@(posedge clk) disable iff (!rst_n) usd_rpt_valid && !usd_rpt_ready |=>
      usd_rpt_valid && $stable(usd_rpt_data))
  else $error("report changed while stalled");

  message_held :
  assert property (@(posedge clk) disable iff (!rst_n) usd_msg_valid && !usd_msg_ready |=>
      usd_msg_valid && $stable(usd_msg_data))
  else $error("message beat changed while stalled");

  // keep is contiguous from byte 0 and full except on the last beat
  keep_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_us_tvalid |->
      ((m_us_tkeep + 32'd1) & m_us_tkeep) == 32'd0 && m_us_tkeep[0] &&
      (m_us_tlast || m_us_tkeep == 32'hffff_ffff))
  else $error("bad tkeep %h", m_us_tkeep);

endmodule

bind cw_usd cw_usd_checker #(
    .USR_CELLS(USR_CELLS),
    .CELL_W   (CELL_W),
    .EGQ_W    (EGQ_W)
) u_usd_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .usd_init_done(usd_init_done),
    .dec_out_ready(dec_out_ready),
    .bwa_rec_ready(bwa_rec_ready),
    .m_us_tvalid  (m_us_tvalid),
    .m_us_tready  (m_us_tready),
    .m_us_tlast   (m_us_tlast),
    .m_us_tdata   (m_us_tdata),
    .m_us_tkeep   (m_us_tkeep),
    .m_us_tuser   (m_us_tuser),
    .usd_rpt_valid(usd_rpt_valid),
    .usd_rpt_ready(usd_rpt_ready),
    .usd_rpt_data ({usd_rpt_alloc, usd_rpt_words}),
    .usd_msg_valid(usd_msg_valid),
    .usd_msg_ready(usd_msg_ready),
    .usd_msg_data ({usd_msg_onu, usd_msg_last, usd_msg_data}),
    .cell_take    (cell_take),
    .cell_taken   (cell_taken),
    .cell_frame_start(cell_frame_start),
    .cell_port    (cell_port),
    .egq_valid    (u_buf.egq_valid),
    .egq_ready    (u_buf.egq_ready),
    .egq_in_data  (egq_in_data),
    .egq_out_data (u_buf.egq_out_data),
    .free_push    (u_buf.free_push),
    .free_cell_in (u_buf.free_cell_in),
    .egq_push     (egq_push),
    .egq_room     (u_buf.egq_room),
    .free_room    (u_buf.free_room)
);

// Registered RAM writes of the parser and reassembly: the forwarding they rely on
module cw_usd_write_checker #(
    parameter CW_PORT_W = 12
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 loss_read,
    input logic                 loss_hold,
    input logic [CW_PORT_W-1:0] s2_port,
    input logic [CW_PORT_W-1:0] wb1_port,
    input logic [CW_PORT_W-1:0] wb2_port,
    input logic                 wb1_valid,
    input logic                 wb2_valid,
    input logic                 wb3_valid,
    input logic                 s2_match_wb1,
    input logic                 s2_match_wb2,
    input logic                 s2_match_wb3
);

  loss_hold_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(loss_hold && loss_read))
  else $error("parser read during a register read of the allocation RAM");

  // the port matches taken at S1 equal the compare at S2 wherever they count
  match_wb1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb1_valid |-> s2_match_wb1 == (wb1_port == s2_port))
  else $error("write-back match 1 differs");

  match_wb2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb2_valid |-> s2_match_wb2 == (wb2_port == s2_port))
  else $error("write-back match 2 differs");

  match_wb3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb3_valid |-> s2_match_wb3 == ($past(wb2_port) == s2_port))
  else $error("write-back match 3 differs");

endmodule

bind cw_usd cw_usd_write_checker u_write_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .loss_read   (u_parse.loss_read),
    .loss_hold   (u_parse.loss_hold),
    .s2_port     (u_rsm.s2_port),
    .wb1_port    (u_rsm.wb1_port),
    .wb2_port    (u_rsm.wb2_port),
    .wb1_valid   (u_rsm.wb1_valid),
    .wb2_valid   (u_rsm.wb2_valid),
    .wb3_valid   (u_rsm.wb3_valid),
    .s2_match_wb1(u_rsm.s2_match_wb1),
    .s2_match_wb2(u_rsm.s2_match_wb2),
    .s2_match_wb3(u_rsm.s2_match_wb3)
);

// Dropped items of the decoded stream
module cw_usd_drop_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        dec_out_valid,
    input logic        dec_out_ready,
    input logic        dec_out_sop,
    input logic [21:0] dec_out_result,
    input logic        usd_disc_valid,
    input logic        tok_valid,
    input logic [ 1:0] tok_kind,
    input logic [55:0] tok_tag,
    input logic [ 1:0] mode,
    input logic        bst_active,
    input logic        bst_ending,
    input logic        lost_busy,
    input logic [15:0] bst_seq,
    input logic [16:0] bst_lane
);

  // A run begins where the walk stopped, so a burst still being walked when
  // its dropped item comes is the run's oldest, F (the tag's offset field).
  // The other case is burst S itself, entered by the item a cycle before.
  dropped_run_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid && tok_kind == 2'd3 && mode == 2'd0 && bst_active && !bst_ending && !lost_busy
      |-> bst_seq == tok_tag[15:0] || (bst_seq == tok_tag[55:40] && bst_lane == 17'd0))
  else $error("dropped run from %0d while burst %0d is walked", tok_tag[15:0], bst_seq);

  // the offset field of a dropped item is no arrival offset
  dropped_not_discovered :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_out_valid && dec_out_ready && dec_out_sop && dec_out_result[21] |=> !usd_disc_valid)
  else $error("a dropped item reached the discovery path");

endmodule

bind cw_usd cw_usd_drop_checker u_drop_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .dec_out_valid (dec_out_valid),
    .dec_out_ready (dec_out_ready),
    .dec_out_sop   (dec_out_sop),
    .dec_out_result(dec_out_result),
    .usd_disc_valid(usd_disc_valid),
    .tok_valid     (u_parse.u_walk.tok_valid),
    .tok_kind      (u_parse.u_walk.tok_kind),
    .tok_tag       (u_parse.u_walk.tok_tag),
    .mode          (u_parse.u_walk.mode),
    .bst_active    (u_parse.u_walk.bst_active),
    .bst_ending    (u_parse.u_walk.bst_ending),
    .lost_busy     (u_parse.u_walk.lost_busy),
    .bst_seq       (u_parse.u_walk.bst_seq),
    .bst_lane      (u_parse.u_walk.bst_lane)
);

// Record table and the skip of lost lanes
module cw_usd_skip_checker #(
    parameter PTR_W = 12,
    parameter TABLE_DEPTH = 2048,
    parameter SKIP_BOUND = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             parse_enable,
    input logic             rec_valid,
    input logic             rec_ready,
    input logic             rec_last,
    input logic             rec_pending,
    input logic             loss_read,
    input logic [     10:0] loss_raddr,
    input logic             tab_write,
    input logic [PTR_W-1:0] tab_wr_ptr,
    input logic             tab_alloc,
    input logic [     10:0] tab_alloc_id,
    input logic             lost_write,
    input logic [     10:0] lost_write_alloc,
    input logic             skip,
    input logic             skip_ready,
    input logic             bend_valid,
    input logic [PTR_W-1:0] bend_ptr,
    input logic [PTR_W-1:0] head_ptr,
    input logic             tok_valid,
    input logic             tok_ready,
    input logic [      1:0] tok_kind,
    input logic [     15:0] tok_seq,
    input logic             bst_active,
    input logic             bst_ending,
    input logic [     15:0] bst_seq,
    input logic             ev_hold,
    input logic             loss_hold
);

  int unsigned rest_wait;
  int unsigned rest_wait_max;
  int unsigned skips;
  int unsigned skips_wrapped;

  // what the testbench reports: skips, skips over the table's end, longest wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skips <= 0;
      skips_wrapped <= 0;
      rest_wait_max <= 0;
    end else begin
      if (skip && skip_ready) begin
        skips <= skips + 1;
        if (head_ptr[PTR_W-2:0] > bend_ptr[PTR_W-2:0]) skips_wrapped <= skips_wrapped + 1;
      end
      if (rest_wait > rest_wait_max) rest_wait_max <= rest_wait;
    end
  end

  // A rest token of the walked burst waits at most SKIP_BOUND cycles. Cycles
  // in which the skip waits for the table, a cut event waits for reassembly
  // or a register read holds the loss RAM are not counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rest_wait <= 0;
    else if (!(tok_valid && tok_kind == 2'd1 && bst_active && !bst_ending && bst_seq == tok_seq)
             || tok_ready)
      rest_wait <= 0;
    else if (parse_enable && skip_ready && !ev_hold && !loss_hold) rest_wait <= rest_wait + 1;
  end

  rest_token_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rest_wait <= SKIP_BOUND)
  else $error("a rest token waited %0d cycles", $sampled(rest_wait));

  // taking a burst's last record pops exactly its entry of the burst-end FIFO
  burst_end_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_ready && rec_last |-> bend_valid && bend_ptr == head_ptr)
  else $error("burst end %0d popped at head %0d", bend_ptr, head_ptr);

  // a skip never goes back, and never meets a record take
  logic [PTR_W-1:0] skip_span;
  assign skip_span = bend_ptr - head_ptr;

  skip_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip && skip_ready |-> !(rec_valid && rec_ready) && skip_span < TABLE_DEPTH)
  else $error("skip to %0d from head %0d", $sampled(bend_ptr), $sampled(head_ptr));

  // Skipped records still to be counted, per allocation ID, from a copy of
  // the table's allocation IDs. A row read by the walk must have none.
  logic [11:0] table_alloc[TABLE_DEPTH];
  int unsigned uncounted[int];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) uncounted.delete();
    else begin
      if (skip && skip_ready)
        for (logic [PTR_W-1:0] p = head_ptr; p != bend_ptr + 1'b1; p++)
        if (!table_alloc[p%TABLE_DEPTH][11]) uncounted[table_alloc[p%TABLE_DEPTH]]++;
      if (lost_write) begin
        if (uncounted.exists(lost_write_alloc) && uncounted[lost_write_alloc] != 0)
          uncounted[lost_write_alloc]--;
        else $error("allocation %0d counted without a skipped record", lost_write_alloc);
      end
    end
  end

  always_ff @(posedge clk)
    if (tab_write) table_alloc[tab_wr_ptr%TABLE_DEPTH] <= {!tab_alloc, 1'b0, tab_alloc_id};

  pending_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_read |-> !uncounted.exists(loss_raddr) || uncounted[loss_raddr] == 0)
  else $error("loss row %0d read while %0d skipped records of it wait to be counted",
              $sampled(loss_raddr), uncounted[$sampled(loss_raddr)]);

  // cycles in which the walk waited for the count, for the testbench
  int unsigned hold_cycles;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) hold_cycles <= 0;
    else if (rec_valid && rec_pending) hold_cycles <= hold_cycles + 1;

endmodule

bind cw_usd cw_usd_skip_checker #(
    .PTR_W      ($clog2(2 * ALLOC_COUNT) + 1),
    .TABLE_DEPTH(2 * ALLOC_COUNT)
) u_skip_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .parse_enable(usd_init_done),
    .rec_valid   (u_parse.rec_valid),
    .rec_ready   (u_parse.rec_ready),
    .rec_last    (u_parse.rec_data[1]),
    .rec_pending (u_parse.rec_pending),
    .loss_read   (u_parse.loss_read),
    .loss_raddr  (11'(u_parse.loss_raddr)),
    .tab_write   (u_parse.u_rtab.tab_write),
    .tab_wr_ptr  (u_parse.u_rtab.tab_wr_ptr),
    .tab_alloc   (u_parse.u_rtab.eng_wdata[$bits(u_parse.u_rtab.eng_wdata)-1]),
    .tab_alloc_id(11'(u_parse.u_rtab.eng_wdata[$clog2(ALLOC_COUNT)-1:0])),
    .lost_write  (u_parse.u_loss.lost_write),
    .lost_write_alloc(11'(u_parse.u_loss.lost_s2_addr)),
    .skip        (u_parse.skip),
    .skip_ready  (u_parse.skip_ready),
    .bend_valid  (u_parse.u_rtab.bend_valid),
    .bend_ptr    (u_parse.u_rtab.bend_ptr),
    .head_ptr    (u_parse.u_rtab.tab_head_ptr),
    .tok_valid   (u_parse.u_walk.tok_valid),
    .tok_ready   (u_parse.u_walk.tok_ready),
    .tok_kind    (u_parse.u_walk.tok_kind),
    .tok_seq     (u_parse.u_walk.tok_tag[55:40]),
    .bst_active  (u_parse.u_walk.bst_active),
    .bst_ending  (u_parse.u_walk.bst_ending),
    .bst_seq     (u_parse.u_walk.bst_seq),
    .ev_hold     (u_parse.u_walk.ev_hold),
    .loss_hold   (u_parse.loss_hold)
);

// Reassembly: every frame of a port ID that took a cell leaves the egress
// queue once, a new frame closes the one before it within two cycles, and
// the sweep closes only frames past the age limit or of an ONU that is down
module cw_usd_rsm_checker #(
    parameter CELL_W    = 16,
    parameter EGQ_W     = 58,
    parameter ONU_COUNT = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cell_take,
    input logic                 cell_frame_start,
    input logic [         11:0] cell_port,
    input logic                 egq_push,
    input logic [    EGQ_W-1:0] egq_data,
    input logic [          2:0] s2_kind,
    input logic                 s2_first,
    input logic [         11:0] s2_port,
    input logic [          7:0] s2_onu,
    input logic                 wr_en,
    input logic                 frame_tick,
    input logic [          3:0] age_limit,
    input logic [ONU_COUNT-1:0] onu_down
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  localparam int PORT_LO = CELL_W + 14;

  int open_frames[int];
  int overlap[int];
  logic left_once;
  logic none_lost;

  // frame syncs since reset, and the count and ONU at each first fragment
  int syncs;
  int start_sync[int];
  int start_onu[int];
  logic closed_old;

  always @(posedge clk) begin
    int onu;
    if (!rst_n) begin
      syncs = 0;
      start_sync.delete();
      start_onu.delete();
      closed_old <= 1'b1;
    end else begin
      closed_old <= 1'b1;
      if (s2_kind == USD_EV_SWEEP && wr_en && start_sync.exists(int'(s2_port))) begin
        onu = start_onu[int'(s2_port)];
        closed_old <= (onu < ONU_COUNT && onu_down[onu]) ||
            (age_limit != 4'd0 && syncs - start_sync[int'(s2_port)] > int'(age_limit));
      end
      if (s2_kind == USD_EV_HDR && s2_first) begin
        start_sync[int'(s2_port)] = syncs;
        start_onu[int'(s2_port)] = int'(s2_onu);
      end
      if (frame_tick) syncs++;
    end
  end

  frame_closed_old :
  assert property (@(posedge clk) disable iff (!rst_n) closed_old)
  else $error("the sweep closed a frame open for no more than AGE_LIMIT syncs");

  // The verdicts are registered, so each assertion judges the cycle before,
  // which keeps the model out of combinational logic.
  always @(posedge clk) begin
    int leave_port;
    bit start_here;
    if (!rst_n) begin
      open_frames.delete();
      overlap.delete();
      left_once <= 1'b1;
      none_lost <= 1'b1;
    end else begin
      leave_port = int'(egq_data[PORT_LO+:12]);
      start_here = cell_take && cell_frame_start;
      left_once <= !egq_push || (open_frames.exists(
          leave_port
      ) && open_frames[leave_port] > 0) || (start_here && int'(cell_port) == leave_port);
      if (start_here) begin
        if (!open_frames.exists(int'(cell_port))) open_frames[int'(cell_port)] = 0;
        open_frames[int'(cell_port)]++;
      end
      if (egq_push) begin
        if (!open_frames.exists(leave_port)) open_frames[leave_port] = 0;
        open_frames[leave_port]--;
      end
      none_lost <= 1'b1;
      foreach (open_frames[port]) begin
        if (!overlap.exists(port)) overlap[port] = 0;
        overlap[port] = (open_frames[port] >= 2) ? overlap[port] + 1 : 0;
        if (open_frames[port] > 2 || overlap[port] >= 3) none_lost <= 1'b0;
      end
    end
  end

  frame_left_once :
  assert property (@(posedge clk) disable iff (!rst_n) left_once)
  else $error("a frame left reassembly that was not open");

  frame_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) none_lost)
  else $error("a frame was left open behind a newer one of its port ID");

endmodule

bind cw_usd_rsm cw_usd_rsm_checker #(
    .CELL_W   (CELL_W),
    .EGQ_W    (EGQ_W),
    .ONU_COUNT(ONU_COUNT)
) u_rsm_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cell_take       (cell_take),
    .cell_frame_start(cell_frame_start),
    .cell_port       (cell_port),
    .egq_push        (egq_push),
    .egq_data        (egq_data),
    .s2_kind         (s2_kind),
    .s2_first        (s2_first),
    .s2_port         (s2_port),
    .s2_onu          (s2_onu),
    .wr_en           (wr_en),
    .frame_tick      (frame_tick),
    .age_limit       (age_limit),
    .onu_down        (onu_down)
);
