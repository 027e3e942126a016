// Proof of the message queues: slot ownership, kept slots and the end of a
// message in flight, on a build of one ONU and a pool of four slots
module cw_msg_formal #(
    parameter ONU_COUNT  = 1,
    parameter POOL_SLOTS = 4,
    parameter KEPT_SLOTS = 1,
    parameter FREE_DELAY = 2
) (
    input logic        clk,
    input logic        s_cpu_tvalid,
    input logic [ 1:0] cpu_onu,
    input logic        cpu_type_bad,
    input logic        cpu_onu_255,
    input logic        cpu_byte_zero,
    input logic        s_cpu_tlast,
    input logic        rng_msg_valid,
    input logic [ 1:0] rng_onu,
    input logic [ 2:0] rng_kind,
    input logic [ 1:0] rng_assign_onu,
    input logic [ 7:0] msg_timeout,
    input logic [ 3:0] msg_retry_limit,
    input logic [ 3:0] msg_queue_depth,
    input logic        msg_reset_valid,
    input logic [ 1:0] reset_onu,
    input logic        dsf_sync,
    input logic        usd_bh_valid,
    input logic [ 1:0] bh_onu,
    input logic [ 2:0] bh_ack,
    input logic        usd_bh_ack_valid,
    input logic        msg_tx_room,
    input logic [ 4:0] msg_ev_count,
    input logic [ 1:0] watch_slot,
    input logic        watch_onu
);

  `include "cw_msg_defs.vh"

  localparam QUEUE_W = $clog2(ONU_COUNT + 1);
  localparam [QUEUE_W-1:0] QUEUE_BCAST = ONU_COUNT[QUEUE_W-1:0];

  // Only the fields that the queues look at are free: ONU numbers (3 stands
  // for 0xFF), the header type, header bit 32, message byte 1, the ranging
  // type and the ONU of an assignment. Everything else is zero.
  logic [63:0] s_cpu_tdata;
  logic [ 7:0] rng_msg_onu;
  logic [ 7:0] rng_msg_type;
  logic [95:0] rng_msg_payload;
  logic [ 7:0] msg_reset_onu;
  logic [ 7:0] usd_bh_onu;
  logic [ 7:0] usd_bh_ack;

  function automatic logic [7:0] onu_of(input logic [1:0] value);
    return (value == 2'd3) ? 8'hff : {6'd0, value};
  endfunction

  assign s_cpu_tdata = {
    cpu_type_bad ? 8'h02 : 8'h01,
    onu_of(cpu_onu),
    15'd0,
    cpu_onu_255,
    16'd0,
    cpu_byte_zero ? 8'h00 : 8'h30,
    8'd0
  };
  assign rng_msg_onu = onu_of(rng_onu);
  assign rng_msg_type = 8'h40 + {5'd0, rng_kind};
  assign rng_msg_payload = {24'd0, onu_of(rng_assign_onu), 64'd0};
  assign msg_reset_onu = {6'd0, reset_onu};
  assign usd_bh_onu = {6'd0, bh_onu};
  assign usd_bh_ack = {5'd0, bh_ack};

  // reset in the first cycle only
  logic start = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) start <= 1'b0;

  assign rst_n = !start;

  // frame numbers move on by one at each sync, as the framer's do
  logic [31:0] frame;
  logic [31:0] msg_frame;

  always_ff @(posedge clk) begin
    if (start) frame <= 32'd0;
    else if (dsf_sync) frame <= frame + 32'd1;
  end

  assign msg_frame = dsf_sync ? frame + 32'd1 : frame;

  // design
  logic        s_cpu_tready;
  logic        rng_msg_ready;
  logic        msg_init_done;
  logic        msg_room;
  logic        msg_free_valid;
  logic        msg_free_pop;
  logic [ 7:0] msg_free_slot;
  logic [ 8:0] msg_free_count;
  logic        msg_enq_valid;
  logic        msg_enq_ready;
  logic [ 7:0] msg_enq_onu;
  logic [ 7:0] msg_enq_slot;
  logic        msg_enq_noslot;
  logic        msg_enq_bad;
  logic        msg_enq_ranging;
  logic        msg_enq_assign;
  logic        msg_enq_urgent;
  logic        msg_enq_bcast;
  logic        msg_enq_delay;
  logic        msg_enq_deactivate;
  logic [ 7:0] msg_enq_assign_onu;
  logic        msg_reset_ready;
  logic        msg_tx_valid;
  logic [ 7:0] msg_tx_slot;
  logic [ 7:0] msg_tx_onu;
  logic [ 7:0] msg_tx_seq;
  logic [ 7:0] msg_tx_flags;
  logic        msg_ev_valid;
  logic [54:0] msg_ev_data;
  logic        msg_rng_valid;
  logic [ 7:0] msg_rng_onu;
  logic [ 1:0] msg_rng_event;
  logic        msg_rng_kind;
  logic [ 3:0] msg_rng_age;
  logic        msg_cnt_refused;
  logic        msg_cnt_failed;
  logic        msg_cnt_bad;
  logic        msg_cnt_sent;
  logic        msg_cnt_acked;
  logic        msg_pool_write;
  logic [10:0] msg_pool_waddr;
  logic [63:0] msg_pool_wdata;

  cw_msg_ingress #(
      .ONU_COUNT (ONU_COUNT),
      .KEPT_SLOTS(KEPT_SLOTS)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .msg_ready         (msg_init_done),
      .msg_room          (msg_room),
      .s_cpu_tvalid      (s_cpu_tvalid),
      .s_cpu_tready      (s_cpu_tready),
      .s_cpu_tdata       (s_cpu_tdata),
      .s_cpu_tlast       (s_cpu_tlast),
      .rng_msg_valid     (rng_msg_valid),
      .rng_msg_ready     (rng_msg_ready),
      .rng_msg_onu       (rng_msg_onu),
      .rng_msg_type      (rng_msg_type),
      .rng_msg_payload   (rng_msg_payload),
      .msg_free_valid    (msg_free_valid),
      .msg_free_count    (msg_free_count),
      .msg_free_pop      (msg_free_pop),
      .msg_free_slot     (msg_free_slot),
      .msg_pool_write    (msg_pool_write),
      .msg_pool_waddr    (msg_pool_waddr),
      .msg_pool_wdata    (msg_pool_wdata),
      .msg_enq_valid     (msg_enq_valid),
      .msg_enq_ready     (msg_enq_ready),
      .msg_enq_onu       (msg_enq_onu),
      .msg_enq_slot      (msg_enq_slot),
      .msg_enq_noslot    (msg_enq_noslot),
      .msg_enq_bad       (msg_enq_bad),
      .msg_enq_ranging   (msg_enq_ranging),
      .msg_enq_assign    (msg_enq_assign),
      .msg_enq_urgent    (msg_enq_urgent),
      .msg_enq_bcast     (msg_enq_bcast),
      .msg_enq_delay     (msg_enq_delay),
      .msg_enq_deactivate(msg_enq_deactivate),
      .msg_enq_assign_onu(msg_enq_assign_onu)
  );

  // A freed slot waits FREE_DELAY cycles before it can be taken again,
  // which guards the egress's read. The egress is not in the harness, so two
  // cycles do instead of 20 and slots come back within the depth.
  cw_msg_queue #(
      .ONU_COUNT  (ONU_COUNT),
      .EVENT_DEPTH(16),
      .POOL_SLOTS (POOL_SLOTS),
      .FREE_DELAY (FREE_DELAY)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .msg_init_done     (msg_init_done),
      .msg_timeout       (msg_timeout),
      .msg_retry_limit   (msg_retry_limit),
      .msg_queue_depth   (msg_queue_depth),
      .msg_reset_valid   (msg_reset_valid),
      .msg_reset_ready   (msg_reset_ready),
      .msg_reset_onu     (msg_reset_onu),
      .dsf_sync          (dsf_sync),
      .msg_frame         (msg_frame),
      .msg_enq_valid     (msg_enq_valid),
      .msg_enq_ready     (msg_enq_ready),
      .msg_enq_onu       (msg_enq_onu),
      .msg_enq_slot      (msg_enq_slot),
      .msg_enq_noslot    (msg_enq_noslot),
      .msg_enq_bad       (msg_enq_bad),
      .msg_enq_ranging   (msg_enq_ranging),
      .msg_enq_assign    (msg_enq_assign),
      .msg_enq_urgent    (msg_enq_urgent),
      .msg_enq_bcast     (msg_enq_bcast),
      .msg_enq_delay     (msg_enq_delay),
      .msg_enq_deactivate(msg_enq_deactivate),
      .msg_enq_assign_onu(msg_enq_assign_onu),
      .usd_bh_valid      (usd_bh_valid),
      .usd_bh_onu        (usd_bh_onu),
      .usd_bh_ack        (usd_bh_ack),
      .usd_bh_ack_valid  (usd_bh_ack_valid),
      .msg_free_valid    (msg_free_valid),
      .msg_free_pop      (msg_free_pop),
      .msg_free_slot     (msg_free_slot),
      .msg_free_count    (msg_free_count),
      .msg_tx_room       (msg_tx_room),
      .msg_tx_valid      (msg_tx_valid),
      .msg_tx_slot       (msg_tx_slot),
      .msg_tx_onu        (msg_tx_onu),
      .msg_tx_seq        (msg_tx_seq),
      .msg_tx_flags      (msg_tx_flags),
      .msg_ev_count      (msg_ev_count),
      .msg_ev_valid      (msg_ev_valid),
      .msg_ev_data       (msg_ev_data),
      .msg_rng_valid     (msg_rng_valid),
      .msg_rng_onu       (msg_rng_onu),
      .msg_rng_event     (msg_rng_event),
      .msg_rng_kind      (msg_rng_kind),
      .msg_rng_age       (msg_rng_age),
      .msg_room          (msg_room),
      .msg_cnt_refused   (msg_cnt_refused),
      .msg_cnt_failed    (msg_cnt_failed),
      .msg_cnt_bad       (msg_cnt_bad),
      .msg_cnt_sent      (msg_cnt_sent),
      .msg_cnt_acked     (msg_cnt_acked)
  );

  // The neighbours keep their handshakes: valid and its fields hold until
  // ready, register resets name a real ONU, the acknowledgment buffer is
  // never pushed when full, and the configuration stays fixed and small, so
  // that the retry bound fits the depth of the proof.
  logic [ 7:0] watched_slot;
  logic [ 7:0] watched_onu;
  logic        cpu_held;
  logic [ 5:0] cpu_beat_held;
  logic        rng_held;
  logic [ 6:0] rng_fields_held;
  logic        reset_held;
  logic [ 1:0] reset_onu_held;
  logic [15:0] config_held;

  always_ff @(posedge clk) begin
    if (start) begin
      watched_slot <= {6'd0, watch_slot};
      watched_onu <= {7'd0, watch_onu};
      config_held <= {msg_timeout, msg_retry_limit, msg_queue_depth};
    end
    cpu_held <= s_cpu_tvalid && !s_cpu_tready;
    cpu_beat_held <= {s_cpu_tlast, cpu_onu, cpu_type_bad, cpu_onu_255, cpu_byte_zero};
    rng_held <= rng_msg_valid && !rng_msg_ready;
    rng_fields_held <= {rng_onu, rng_kind, rng_assign_onu};
    reset_held <= msg_reset_valid && !msg_reset_ready;
    reset_onu_held <= reset_onu;
  end

  always_comb begin
    assume (msg_timeout >= 8'd1 && msg_timeout <= 8'd2 && msg_retry_limit <= 4'd1);
    assume (msg_queue_depth >= 4'd1 && msg_queue_depth <= 4'd3);
    assume (msg_ev_count <= 5'd16);
    if (!start) assume ({msg_timeout, msg_retry_limit, msg_queue_depth} == config_held);
    if (cpu_held)
      assume (s_cpu_tvalid &&
              {s_cpu_tlast, cpu_onu, cpu_type_bad, cpu_onu_255, cpu_byte_zero} == cpu_beat_held);
    if (rng_held) assume (rng_msg_valid && {rng_onu, rng_kind, rng_assign_onu} == rng_fields_held);
    if (reset_held) assume (msg_reset_valid && reset_onu == reset_onu_held);
    if (msg_reset_valid) assume (msg_reset_onu < ONU_COUNT);
    if (usd_bh_valid) assume (u_queue.ack_in_ready);
  end

  // Owner of the watched slot: the free list, the ingress, one queue, or on
  // its way back to the free list after a queue or the ingress let it go.
  localparam [1:0] OWNER_FREE = 2'd0;
  localparam [1:0] OWNER_INGRESS = 2'd1;
  localparam [1:0] OWNER_QUEUE = 2'd2;
  localparam [1:0] OWNER_RETURNING = 2'd3;

  logic [        1:0] owner;
  logic [QUEUE_W-1:0] owner_queue;
  logic               op_s2;
  logic               op_enq;
  logic               op_sweep;
  logic [QUEUE_W-1:0] op_queue;
  logic [        7:0] enq_slot;
  logic               enq_linked;
  logic               state_count;
  logic [        7:0] state_head;
  logic [        7:0] state_tail;
  logic               state_flight;
  logic               watched_taken;
  logic               watched_pushed;
  logic               watched_freed;
  logic               watched_linked;

  assign op_s2 = u_queue.op_valid_s2;
  assign op_enq = op_s2 && u_queue.op_kind_s2 == MSG_OP_ENQ;
  assign op_sweep = op_s2 && u_queue.op_kind_s2 == MSG_OP_SWEEP;
  assign op_queue = u_queue.op_queue_s2;
  assign enq_slot = u_queue.op_arg_s2[7:0];
  assign enq_linked = op_enq && !u_queue.op_flags_s2[0] && !u_queue.op_flags_s2[1] &&
      !(u_queue.do_event && u_queue.event_code == MSG_EV_REFUSED);
  assign state_count = u_queue.state_s2[MSG_ST_COUNT+:MSG_COUNT_W] != '0;
  assign state_head = u_queue.state_s2[MSG_ST_HEAD+:MSG_SLOT_W];
  assign state_tail = u_queue.state_s2[MSG_ST_TAIL+:MSG_SLOT_W];
  assign state_flight = u_queue.state_s2[MSG_ST_FLIGHT];
  assign watched_taken = msg_free_pop && msg_free_slot == watched_slot;
  assign watched_pushed = u_queue.u_free.free_push && u_queue.u_free.free_push_slot == watched_slot;
  assign watched_freed = op_s2 && u_queue.do_free && u_queue.free_slot == watched_slot;
  assign watched_linked = enq_linked && enq_slot == watched_slot;

  always_ff @(posedge clk) begin
    if (start) begin
      owner <= OWNER_RETURNING;
      owner_queue <= '0;
    end else begin
      if (watched_pushed) owner <= OWNER_FREE;
      if (watched_taken) owner <= OWNER_INGRESS;
      if (watched_linked) begin
        owner <= OWNER_QUEUE;
        owner_queue <= op_queue;
      end
      if (watched_freed) owner <= OWNER_RETURNING;
    end
  end

`ifdef CHECK_OWNERSHIP
  // a slot leaves the free list only while it is free, and comes back once
  taken_when_free :
  assert property (@(posedge clk) start || !watched_taken || owner == OWNER_FREE);

  pushed_when_returning :
  assert property (@(posedge clk) start || !watched_pushed || owner == OWNER_RETURNING);

  // a slot is linked only from the ingress, and freed only by its holder
  linked_from_ingress :
  assert property (@(posedge clk) start || !watched_linked || owner == OWNER_INGRESS);

  freed_by_holder :
  assert property (@(posedge clk)
      start || !watched_freed || (op_enq && enq_slot == watched_slot && owner == OWNER_INGRESS) ||
      (owner == OWNER_QUEUE && owner_queue == op_queue));

  // every queue that meets the slot at its head or tail holds it
  head_held :
  assert property (@(posedge clk)
      start || !op_s2 || op_queue > QUEUE_BCAST || !state_count || state_head != watched_slot ||
      (owner == OWNER_QUEUE && owner_queue == op_queue));

  tail_held :
  assert property (@(posedge clk)
      start || !op_s2 || op_queue > QUEUE_BCAST || !state_count || state_tail != watched_slot ||
      (owner == OWNER_QUEUE && owner_queue == op_queue));
`endif

`ifdef CHECK_KEPT
  // CPU transfers never take one of the kept slots
  kept_slots :
  assert property (@(posedge clk)
      start || !(u_ingress.ing_take_cpu && msg_free_pop) || msg_free_count > KEPT_SLOTS);
`endif

  // A message in flight ends (acknowledged, failed, superseded or reset) by
  // the (RETRY_LIMIT + 1) x TIMEOUT-th sweep step of its ONU after its first
  // transmission.
  logic [3:0] visits;
  logic       watched_step;

  assign watched_step = op_sweep && op_queue == watched_onu[QUEUE_W-1:0];

  always_ff @(posedge clk) begin
    if (start) visits <= 4'd0;
    else if (watched_step && !state_flight && u_queue.do_tx) visits <= 4'd0;
    else if (watched_step && state_flight) visits <= visits + 4'd1;
  end

  // The bound is taken from the configuration latched in the first cycle.
  logic [7:0] bound;

  assign bound = ({4'd0, config_held[7:4]} + 8'd1) * config_held[15:8];

`ifdef CHECK_BOUND
  flight_bounded :
  assert property (@(posedge clk)
      start || !(watched_step && state_flight) || {4'd0, visits} + 8'd1 <= bound);
`endif

endmodule
