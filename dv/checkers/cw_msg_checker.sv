// Message engine invariants: handshakes, buffer room, one operation at a
// time, slot ownership and the framer count
module cw_msg_checker #(
    parameter ONU_COUNT = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic         msg_init_done,
    input logic         s_cpu_tvalid,
    input logic         s_cpu_tready,
    input logic [ 64:0] s_cpu_beat,
    input logic         m_cpu_tvalid,
    input logic         m_cpu_tready,
    input logic [ 64:0] m_cpu_beat,
    input logic         msg_ds_valid,
    input logic         msg_ds_ready,
    input logic [255:0] msg_ds_data,
    input logic [  7:0] msg_ds_count,
    input logic         usd_msg_valid,
    input logic         usd_msg_ready,
    input logic         usd_msg_last,
    input logic         rng_msg_valid,
    input logic         rng_msg_ready,
    input logic         ev_push,
    input logic         ev_room,
    input logic         ack_push,
    input logic         ack_room,
    input logic         tx_push,
    input logic         tx_room,
    input logic         stage_push,
    input logic         stage_room,
    input logic         free_pop,
    input logic [  7:0] free_slot,
    input logic         free_push,
    input logic [  7:0] free_push_slot,
    input logic         op_s1,
    input logic         op_s2,
    input logic         op_s3,
    input logic [  8:0] queued_total,
    input logic         msg_rng_valid,
    input logic [  7:0] msg_rng_onu,
    input logic [  1:0] msg_rng_event,
    input logic         msg_rng_kind,
    input logic [  3:0] msg_rng_age,
    input logic         cpu_slot_pop,
    input logic [  8:0] free_count,
    input logic         op_valid,
    input logic [  1:0] op_kind,
    input logic [  8:0] op_queue,
    input logic [  7:0] op_slot,
    input logic         op_noslot,
    input logic         op_bad,
    input logic         op_refused,
    input logic         op_free,
    input logic [  7:0] op_free_slot,
    input logic         op_tx,
    input logic [  7:0] head,
    input logic [  7:0] tail,
    input logic         queue_empty,
    input logic         in_flight,
    input logic [  7:0] msg_timeout,
    input logic [  3:0] msg_retry_limit
);

  cw_stream_checker #(
      .WIDTH(65),
      .NAME ("s_cpu")
  ) u_s_cpu (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_cpu_tvalid),
      .ready(s_cpu_tready),
      .data (s_cpu_beat)
  );

  cw_stream_checker #(
      .WIDTH(65),
      .NAME ("m_cpu")
  ) u_m_cpu (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_cpu_tvalid),
      .ready(m_cpu_tready),
      .data (m_cpu_beat)
  );

  cw_stream_checker #(
      .WIDTH(256),
      .NAME ("msg_ds")
  ) u_msg_ds (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(msg_ds_valid),
      .ready(msg_ds_ready),
      .data (msg_ds_data)
  );

  // ports closed until ready
  closed_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !msg_init_done |-> !s_cpu_tready && !m_cpu_tvalid && !usd_msg_ready && !rng_msg_ready)
  else $error("msg: a port is open before initialization ends");

  // the deframer is never stalled
  upstream_never_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) msg_init_done |-> usd_msg_ready)
  else $error("msg: usd_msg_ready low after initialization");

  // buffers with reserved room
  event_room :
  assert property (@(posedge clk) disable iff (!rst_n) ev_push |-> ev_room)
  else $error("msg: event pushed into a full event buffer");

  ack_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ack_push |-> ack_room)
  else $error("msg: acknowledgment lost, ack buffer full");

  tx_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tx_push |-> tx_room)
  else $error("msg: transmit request into a full request buffer");

  stage_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) stage_push |-> stage_room)
  else $error("msg: staged beat into a full stage buffer");

  // one queue operation at a time
  one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({op_s1, op_s2, op_s3}))
  else $error("msg: queue operations overlap");

  queued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total <= 256)
  else $error("msg: more messages queued than pool slots");

  framer_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) msg_ds_count <= 16)
  else $error("msg: framer count over the stage size");

  // seven-beat transfers to the CPU
  int m_beats;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_beats = 0;
    end else if (m_cpu_tvalid && m_cpu_tready) begin
      m_beats++;
      if (m_cpu_beat[64] != (m_beats == 7)) begin
        $error("msg: m_cpu tlast on beat %0d", m_beats);
      end
      if (m_cpu_beat[64]) m_beats = 0;
    end
  end

  // events to ranging come from queue operations, for known ONUs
  rng_event_from_op :
  assert property (@(posedge clk) disable iff (!rst_n) msg_rng_valid |-> $past(op_s2))
  else $error("msg: ranging event without a queue operation");

  rng_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_rng_valid |-> msg_rng_onu < ONU_COUNT && (msg_rng_event == 2'd1 || msg_rng_age == 4'd0))
  else $error("msg: ranging event for ONU %0d, kind %0d, age %0d", msg_rng_onu, msg_rng_event,
              msg_rng_age);

  // a deactivate is never reported acknowledged
  rng_deactivate_not_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_rng_valid && msg_rng_kind |-> msg_rng_event != 2'd1)
  else $error("msg: acknowledgment reported for a deactivate of ONU %0d", msg_rng_onu);

  // CPU transfers leave the last 16 slots to ranging
  kept_slots :
  assert property (@(posedge clk) disable iff (!rst_n) cpu_slot_pop |-> free_count > 16)
  else $error("msg: CPU transfer took one of the slots kept for ranging");

  // Owner of every slot: free (or on its way back), the ingress, or one
  // queue. A slot is linked only from the ingress, freed only by its holder,
  // and met at a head or tail only by the queue that holds it.
  localparam [1:0] OWNER_FREE = 2'd0;
  localparam [1:0] OWNER_INGRESS = 2'd1;
  localparam [1:0] OWNER_QUEUE = 2'd2;
  localparam [1:0] OP_ENQ = 2'd0;
  localparam [1:0] OP_SWEEP = 2'd3;

  logic [1:0] slot_owner [256];
  logic [8:0] slot_queue [256];
  logic       enq_linked;
  logic       freed_ok;
  logic       linked_ok;
  logic       head_ok;
  logic       tail_ok;

  assign enq_linked = op_valid && op_kind == OP_ENQ && !op_noslot && !op_bad && !op_refused;
  assign freed_ok = (op_kind == OP_ENQ && op_slot == op_free_slot &&
                     slot_owner[op_free_slot] == OWNER_INGRESS) ||
      (slot_owner[op_free_slot] == OWNER_QUEUE && slot_queue[op_free_slot] == op_queue);
  assign linked_ok = slot_owner[op_slot] == OWNER_INGRESS;
  assign head_ok = queue_empty || op_queue > ONU_COUNT ||
      (slot_owner[head] == OWNER_QUEUE && slot_queue[head] == op_queue);
  assign tail_ok = queue_empty || op_queue > ONU_COUNT ||
      (slot_owner[tail] == OWNER_QUEUE && slot_queue[tail] == op_queue);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (slot_owner[index]) slot_owner[index] <= OWNER_FREE;
    end else begin
      if (free_pop) slot_owner[free_slot] <= OWNER_INGRESS;
      if (enq_linked) begin
        slot_owner[op_slot] <= OWNER_QUEUE;
        slot_queue[op_slot] <= op_queue;
      end
      if (op_valid && op_free) slot_owner[op_free_slot] <= OWNER_FREE;
    end
  end

  slot_linked_from_ingress :
  assert property (@(posedge clk) disable iff (!rst_n) enq_linked |-> linked_ok)
  else $error("msg: slot %0d linked into queue %0d without coming from the ingress", op_slot,
              op_queue);

  slot_freed_by_holder :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_free |-> freed_ok)
  else $error("msg: slot %0d freed by queue %0d, which does not hold it", op_free_slot, op_queue);

  slot_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> head_ok)
  else $error("msg: queue %0d meets slot %0d at its head without holding it", op_queue, head);

  slot_tail_held :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> tail_ok)
  else $error("msg: queue %0d meets slot %0d at its tail without holding it", op_queue, tail);

  // A message in flight ends by the (RETRY_LIMIT + 1) x TIMEOUT-th sweep
  // step of its ONU after its first transmission.
  int         visits    [ONU_COUNT + 1];
  logic [7:0] timeout_eff;
  logic       step;
  int         visit_now;

  assign timeout_eff = (msg_timeout == 8'd0) ? 8'd1 : msg_timeout;
  assign step = op_valid && op_kind == OP_SWEEP && op_queue < ONU_COUNT;
  assign visit_now = (step && in_flight) ? visits[op_queue] + 1 : 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (visits[index]) visits[index] <= 0;
    end else if (step && !in_flight && op_tx) begin
      visits[op_queue] <= 0;
    end else if (step && in_flight) begin
      visits[op_queue] <= visit_now;
    end
  end

  flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && in_flight |-> visit_now <= (int'(msg_retry_limit) + 1) * int'(timeout_eff))
  else $error("msg: a message in flight outlived its retries and time-outs");

  // slot ownership: a slot leaves the free list once and comes back once
  bit slot_free[256];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (slot_free[index]) slot_free[index] = 1'b0;
    end else begin
      if (free_pop) begin
        if (!slot_free[free_slot]) $error("msg: slot %0d taken while not free", free_slot);
        slot_free[free_slot] = 1'b0;
      end
      if (free_push) begin
        if (slot_free[free_push_slot]) $error("msg: slot %0d freed twice", free_push_slot);
        slot_free[free_push_slot] = 1'b1;
      end
    end
  end

endmodule

bind cw_msg cw_msg_checker #(
    .ONU_COUNT(ONU_COUNT)
) u_msg_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .msg_init_done (msg_init_done),
    .s_cpu_tvalid  (s_cpu_tvalid),
    .s_cpu_tready  (s_cpu_tready),
    .s_cpu_beat    ({s_cpu_tlast, s_cpu_tdata}),
    .m_cpu_tvalid  (m_cpu_tvalid),
    .m_cpu_tready  (m_cpu_tready),
    .m_cpu_beat    ({m_cpu_tlast, m_cpu_tdata}),
    .msg_ds_valid  (msg_ds_valid),
    .msg_ds_ready  (msg_ds_ready),
    .msg_ds_data   (msg_ds_data),
    .msg_ds_count  (msg_ds_count),
    .usd_msg_valid (usd_msg_valid),
    .usd_msg_ready (usd_msg_ready),
    .usd_msg_last  (usd_msg_last),
    .rng_msg_valid (rng_msg_valid),
    .rng_msg_ready (rng_msg_ready),
    .ev_push       (u_cpu_out.msg_ev_valid),
    .ev_room       (u_cpu_out.ev_in_ready),
    .ack_push      (u_queue.ack_push),
    .ack_room      (u_queue.ack_in_ready),
    .tx_push       (u_egress.msg_tx_valid),
    .tx_room       (u_egress.req_in_ready),
    .stage_push    (u_egress.beat_push),
    .stage_room    (u_egress.stage_in_ready),
    .free_pop      (u_queue.msg_free_pop),
    .free_slot     (u_queue.msg_free_slot),
    .free_push     (u_queue.u_free.free_push),
    .free_push_slot(u_queue.u_free.free_push_slot),
    .op_s1         (u_queue.op_valid_s1),
    .op_s2         (u_queue.op_valid_s2),
    .op_s3         (u_queue.state_write),
    .queued_total  (u_queue.queued_total),
    .msg_rng_valid (msg_rng_valid),
    .msg_rng_onu   (msg_rng_onu),
    .msg_rng_event (msg_rng_event),
    .msg_rng_kind  (msg_rng_kind),
    .msg_rng_age   (msg_rng_age),
    .cpu_slot_pop  (u_ingress.msg_free_pop && u_ingress.ing_take_cpu),
    .free_count    (u_queue.msg_free_count),
    .op_valid      (u_queue.op_valid_s2),
    .op_kind       (u_queue.op_kind_s2),
    .op_queue      (9'(u_queue.op_queue_s2)),
    .op_slot       (u_queue.op_arg_s2[7:0]),
    .op_noslot     (u_queue.op_flags_s2[0]),
    .op_bad        (u_queue.op_flags_s2[1]),
    .op_refused    (u_queue.do_event && u_queue.event_code == 2'd0),
    .op_free       (u_queue.do_free),
    .op_free_slot  (u_queue.free_slot),
    .op_tx         (u_queue.do_tx),
    .head          (u_queue.state_s2[7:0]),
    .tail          (u_queue.state_s2[15:8]),
    .queue_empty   (u_queue.state_s2[20:16] == 5'd0),
    .in_flight     (u_queue.state_s2[21]),
    .msg_timeout   (u_queue.msg_timeout),
    .msg_retry_limit(u_queue.msg_retry_limit)
);
