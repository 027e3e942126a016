// Per-ONU message queues, acknowledgment and retry. One operation at a time
// reads a queue's state word, then the link of its head slot, decides in the
// third cycle and writes back in the fourth, so operations never overlap and
// need no forwarding. Register resets go first, then acknowledgments, ID
// assignments, enqueues and the per-frame sweep, which alternates between
// the broadcast queue (queue ONU_COUNT) and the next ONU.
module cw_msg_queue #(
    parameter ONU_COUNT = 128,
    parameter EVENT_DEPTH = 512,
    parameter POOL_SLOTS = 256,
    parameter FREE_DELAY = 20,
    parameter QUEUE_W = $clog2(ONU_COUNT + 1),
    parameter EVENT_COUNT_W = $clog2(EVENT_DEPTH + 4)
) (
    input  wire                     clk,
    input  wire                     rst_n,
    output reg                      msg_init_done,
    input  wire [              7:0] msg_timeout,
    input  wire [              3:0] msg_retry_limit,
    input  wire [              3:0] msg_queue_depth,
    input  wire                     msg_reset_valid,
    output wire                     msg_reset_ready,
    input  wire [              7:0] msg_reset_onu,
    input  wire                     dsf_sync,
    input  wire [             31:0] msg_frame,
    input  wire                     msg_enq_valid,
    output wire                     msg_enq_ready,
    input  wire [              7:0] msg_enq_onu,
    input  wire [              7:0] msg_enq_slot,
    input  wire                     msg_enq_noslot,
    input  wire                     msg_enq_bad,
    input  wire                     msg_enq_ranging,
    input  wire                     msg_enq_assign,
    input  wire                     msg_enq_urgent,
    input  wire                     msg_enq_bcast,
    input  wire                     msg_enq_delay,
    input  wire                     msg_enq_deactivate,
    input  wire [              7:0] msg_enq_assign_onu,
    input  wire                     usd_bh_valid,
    input  wire [              7:0] usd_bh_onu,
    input  wire [              7:0] usd_bh_ack,
    input  wire                     usd_bh_ack_valid,
    output wire                     msg_free_valid,
    input  wire                     msg_free_pop,
    output wire [              7:0] msg_free_slot,
    output wire [              8:0] msg_free_count,
    input  wire                     msg_tx_room,
    output reg                      msg_tx_valid,
    output reg  [              7:0] msg_tx_slot,
    output reg  [              7:0] msg_tx_onu,
    output reg  [              7:0] msg_tx_seq,
    output reg  [              7:0] msg_tx_flags,
    input  wire [EVENT_COUNT_W-1:0] msg_ev_count,
    output reg                      msg_ev_valid,
    output reg  [             54:0] msg_ev_data,
    output reg                      msg_rng_valid,
    output reg  [              7:0] msg_rng_onu,
    output reg  [              1:0] msg_rng_event,
    output reg                      msg_rng_kind,
    output reg  [              3:0] msg_rng_age,
    output reg                      msg_room,
    output reg                      msg_cnt_refused,
    output reg                      msg_cnt_failed,
    output reg                      msg_cnt_bad,
    output reg                      msg_cnt_sent,
    output reg                      msg_cnt_acked
);

  `include "cw_msg_defs.vh"

  localparam [QUEUE_W-1:0] QUEUE_BCAST = ONU_COUNT[QUEUE_W-1:0];
  localparam [MSG_STATE_W-1:0] STATE_INIT = {
    {(MSG_STATE_W - 1 - MSG_ST_RESTART) {1'b0}}, 1'b1, {MSG_ST_RESTART{1'b0}}
  };
  localparam SPACE_W = 12;
  localparam [8:0] ONU_LIMIT = ONU_COUNT[8:0];
  localparam INIT_COUNT = (ONU_COUNT > POOL_SLOTS - 1) ? ONU_COUNT : POOL_SLOTS - 1;
  localparam [8:0] INIT_LAST = INIT_COUNT[8:0];
  localparam [SPACE_W-1:0] EVENT_LIMIT = EVENT_DEPTH[SPACE_W-1:0];

  // initialization: clear every queue, fill the free list
  reg  [MSG_SLOT_W:0] init_index;
  wire                init_busy;
  assign init_busy = !msg_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= {(MSG_SLOT_W + 1) {1'b0}};
      msg_init_done <= 1'b0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == INIT_LAST) begin
        msg_init_done <= 1'b1;
      end
    end
  end

  // acknowledgments wait here while another operation runs
  wire        ack_push;
  wire        ack_valid;
  wire        ack_pop;
  wire [16:0] ack_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        ack_in_ready;
  wire [ 2:0] ack_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ack_push = usd_bh_valid && msg_init_done && ({1'b0, usd_bh_onu} < ONU_LIMIT);

  cw_fifo #(
      .WIDTH(17),
      .DEPTH(MSG_ACK_DEPTH)
  ) u_ack_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ack_push),
      .fifo_in_ready (ack_in_ready),
      .fifo_in_data  ({usd_bh_ack_valid, usd_bh_ack, usd_bh_onu}),
      .fifo_out_valid(ack_valid),
      .fifo_out_ready(ack_pop),
      .fifo_out_data (ack_data),
      .fifo_count    (ack_count)
  );

  // sweep
  wire                    sweep_active;
  wire [     QUEUE_W-1:0] sweep_queue;
  wire [             7:0] sweep_frame;

  // serial numbers of broadcasts queued and sent
  reg  [MSG_TICKET_W-1:0] bcast_in;
  reg  [MSG_TICKET_W-1:0] bcast_out;

  // event room: every accepted unicast message owns one future event
  reg  [             8:0] queued_total;
  wire [     SPACE_W-1:0] event_space;
  assign event_space = EVENT_LIMIT - {{(SPACE_W - EVENT_COUNT_W) {1'b0}}, msg_ev_count} -
      {3'd0, queued_total};

  // Room is registered off the ports' ready path, so it asks for one place
  // more than a refusal needs: the space can shrink by one in the meantime.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_room <= 1'b0;
    end else begin
      msg_room <= (event_space >= 3);
    end
  end

  // operation select
  reg                     op_valid_s1;
  reg                     op_valid_s2;
  reg  [             1:0] op_kind_s1;
  reg  [             1:0] op_kind_s2;
  reg  [     QUEUE_W-1:0] op_queue_s1;
  reg  [     QUEUE_W-1:0] op_queue_s2;
  reg  [            15:0] op_arg_s1;
  reg  [            15:0] op_arg_s2;
  reg  [             6:0] op_flags_s1;
  // A sweep may end and the next one start while its last step is decided,
  // so each step carries the frame of its own sweep.
  reg  [             7:0] op_frame_s1;
  reg  [             7:0] op_frame_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [             6:0] op_flags_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                     assign_pending;
  reg  [             7:0] assign_onu;
  reg                     assign_queued;
  reg  [MSG_TICKET_W-1:0] assign_ticket;
  reg                     state_write;

  wire                    op_idle;
  wire                    issue_ack;
  wire                    issue_reset;
  wire                    issue_assign;
  wire                    issue_enq;
  wire                    issue_sweep;
  wire                    issue;
  reg  [             1:0] issue_kind;
  reg  [     QUEUE_W-1:0] issue_queue;
  reg  [            15:0] issue_arg;
  reg  [             6:0] issue_flags;
  wire [     QUEUE_W-1:0] enq_queue;

  // The state write lands one cycle after the decision, so the next
  // operation waits for it rather than forwarding.
  assign op_idle = msg_init_done && !op_valid_s1 && !op_valid_s2 && !state_write;
  // a register write waits for its ack, so ONU resets go first
  assign issue_reset = op_idle && msg_reset_valid;
  assign issue_ack = op_idle && !msg_reset_valid && ack_valid;
  assign issue_assign = op_idle && !msg_reset_valid && !ack_valid && assign_pending;
  assign issue_enq = op_idle && !msg_reset_valid && !ack_valid && !assign_pending && msg_enq_valid;
  assign issue_sweep = op_idle && !msg_reset_valid && !ack_valid && !assign_pending &&
      !msg_enq_valid && sweep_active && msg_tx_room;
  assign issue = issue_ack || issue_assign || issue_reset || issue_enq || issue_sweep;

  assign ack_pop = issue_ack;
  assign msg_reset_ready = issue_reset;
  assign msg_enq_ready = issue_enq;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] enq_onu_wide;
  wire [8:0] ack_onu_wide;
  wire [8:0] reset_onu_wide;
  wire [8:0] assign_onu_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  assign enq_onu_wide = {1'b0, msg_enq_onu};
  assign ack_onu_wide = {1'b0, ack_data[7:0]};
  assign reset_onu_wide = {1'b0, msg_reset_onu};
  assign assign_onu_wide = {1'b0, assign_onu};
  assign enq_queue = msg_enq_bcast ? QUEUE_BCAST : enq_onu_wide[QUEUE_W-1:0];

  always @(*) begin
    issue_kind  = MSG_OP_SWEEP;
    issue_queue = sweep_queue;
    issue_arg   = 16'd0;
    issue_flags = 7'd0;
    if (msg_reset_valid) begin
      issue_kind  = MSG_OP_RESET;
      issue_queue = reset_onu_wide[QUEUE_W-1:0];
    end else if (ack_valid) begin
      issue_kind  = MSG_OP_ACK;
      issue_queue = ack_onu_wide[QUEUE_W-1:0];
      issue_arg   = {8'd0, ack_data[15:8]};
      issue_flags = {6'd0, ack_data[16]};
    end else if (assign_pending) begin
      issue_kind  = MSG_OP_RESET;
      issue_queue = assign_onu_wide[QUEUE_W-1:0];
      issue_flags = 7'b0010000;
    end else if (msg_enq_valid) begin
      issue_kind = MSG_OP_ENQ;
      issue_queue = enq_queue;
      issue_arg = {msg_enq_assign_onu, msg_enq_slot};
      issue_flags = {
        msg_enq_deactivate,
        msg_enq_delay,
        msg_enq_urgent,
        msg_enq_assign,
        msg_enq_ranging,
        msg_enq_bad,
        msg_enq_noslot
      };
    end
  end

  cw_msg_sweep #(
      .ONU_COUNT(ONU_COUNT)
  ) u_sweep (
      .clk          (clk),
      .rst_n        (rst_n),
      .msg_init_done(msg_init_done),
      .dsf_sync     (dsf_sync),
      .msg_frame    (msg_frame[7:0]),
      .issue_sweep  (issue_sweep),
      .sweep_active (sweep_active),
      .sweep_queue  (sweep_queue),
      .sweep_frame  (sweep_frame)
  );

  // state and link RAMs
  wire                   state_read;
  wire [    QUEUE_W-1:0] state_raddr;
  wire [MSG_STATE_W-1:0] state_rdata;
  reg  [    QUEUE_W-1:0] state_waddr;
  reg  [MSG_STATE_W-1:0] state_wdata;
  wire [ MSG_SLOT_W-1:0] link_raddr;
  wire [ MSG_SLOT_W-1:0] link_rdata;
  reg                    link_write;
  reg  [ MSG_SLOT_W-1:0] link_waddr;
  reg  [ MSG_SLOT_W-1:0] link_wdata;
  wire                   init_state_write;

  assign state_read = issue;
  assign state_raddr = issue_queue;
  assign init_state_write = init_busy && (init_index <= ONU_LIMIT);

  cw_ram_1r1w #(
      .WIDTH(MSG_STATE_W),
      .DEPTH(ONU_COUNT + 1)
  ) u_state_ram (
      .clk      (clk),
      .ram_read (state_read),
      .ram_raddr(state_raddr),
      .ram_rdata(state_rdata),
      .ram_write(init_state_write || state_write),
      .ram_waddr(init_state_write ? init_index[QUEUE_W-1:0] : state_waddr),
      .ram_wdata(init_state_write ? STATE_INIT : state_wdata)
  );

  assign link_raddr = state_rdata[MSG_ST_HEAD+:MSG_SLOT_W];

  cw_ram_1r1w #(
      .WIDTH(MSG_SLOT_W),
      .DEPTH(POOL_SLOTS)
  ) u_link_ram (
      .clk      (clk),
      .ram_read (op_valid_s1),
      .ram_raddr(link_raddr),
      .ram_rdata(link_rdata),
      .ram_write(link_write),
      .ram_waddr(link_waddr),
      .ram_wdata(link_wdata)
  );

  // source of each queued message, for the event status
  reg [ POOL_SLOTS-1:0] slot_ranging;
  reg [ POOL_SLOTS-1:0] slot_delay;
  reg [ POOL_SLOTS-1:0] slot_deactivate;
  reg                   head_ranging_s2;
  reg                   head_delay_s2;
  reg                   head_deactivate_s2;
  reg [MSG_STATE_W-1:0] state_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s1 <= issue;
      op_valid_s2 <= op_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      op_kind_s1  <= issue_kind;
      op_queue_s1 <= issue_queue;
      op_arg_s1   <= issue_arg;
      op_flags_s1 <= issue_flags;
      op_frame_s1 <= sweep_frame;
    end
    if (op_valid_s1) begin
      op_kind_s2 <= op_kind_s1;
      op_queue_s2 <= op_queue_s1;
      op_arg_s2 <= op_arg_s1;
      op_flags_s2 <= op_flags_s1;
      op_frame_s2 <= op_frame_s1;
      state_s2 <= state_rdata;
      head_ranging_s2 <= slot_ranging[state_rdata[MSG_ST_HEAD+:MSG_SLOT_W]];
      head_delay_s2 <= slot_delay[state_rdata[MSG_ST_HEAD+:MSG_SLOT_W]];
      head_deactivate_s2 <= slot_deactivate[state_rdata[MSG_ST_HEAD+:MSG_SLOT_W]];
    end
  end

  // decision
  wire [ MSG_STATE_W-1:0] next_state;
  wire                    do_free;
  wire [  MSG_SLOT_W-1:0] free_slot;
  wire                    do_event;
  wire [             1:0] event_code;
  wire [             7:0] event_seq;
  wire [MSG_STATUS_W-1:0] event_status;
  wire                    do_rng;
  wire [             1:0] rng_event;
  wire                    rng_kind;
  wire [             3:0] age;
  wire                    do_tx;
  wire [             7:0] tx_seq;
  wire [             7:0] tx_flags;
  wire                    do_link;
  wire [  MSG_SLOT_W-1:0] link_addr;
  wire [  MSG_SLOT_W-1:0] link_data;
  wire                    do_pop;
  wire                    queued_up;
  wire                    queued_down;
  wire                    flush_more;
  wire                    bcast_queued;
  wire                    do_assign;
  wire [             7:0] op_onu;
  wire                    cnt_refused;
  wire                    cnt_failed;
  wire                    cnt_bad;
  wire                    cnt_sent;
  wire                    cnt_acked;

  cw_msg_decide #(
      .ONU_COUNT(ONU_COUNT)
  ) u_decide (
      .op_kind        (op_kind_s2),
      .op_queue       (op_queue_s2),
      .op_arg         (op_arg_s2[7:0]),
      .op_flags       (op_flags_s2),
      .op_state       (state_s2),
      .link_rdata     (link_rdata),
      .head_ranging   (head_ranging_s2),
      .head_delay     (head_delay_s2),
      .head_deactivate(head_deactivate_s2),
      .sweep_frame    (op_frame_s2),
      .msg_frame      (msg_frame[7:0]),
      .msg_timeout    (msg_timeout),
      .msg_retry_limit(msg_retry_limit),
      .msg_queue_depth(msg_queue_depth),
      .bcast_in       (bcast_in),
      .bcast_out      (bcast_out),
      .assign_queued  (assign_queued),
      .assign_ticket  (assign_ticket),
      .next_state     (next_state),
      .do_free        (do_free),
      .free_slot      (free_slot),
      .do_event       (do_event),
      .event_code     (event_code),
      .event_seq      (event_seq),
      .event_status   (event_status),
      .do_rng         (do_rng),
      .rng_event      (rng_event),
      .rng_kind       (rng_kind),
      .age            (age),
      .do_tx          (do_tx),
      .tx_seq         (tx_seq),
      .tx_flags       (tx_flags),
      .do_link        (do_link),
      .link_addr      (link_addr),
      .link_data      (link_data),
      .do_pop         (do_pop),
      .queued_up      (queued_up),
      .queued_down    (queued_down),
      .flush_more     (flush_more),
      .bcast_queued   (bcast_queued),
      .do_assign      (do_assign),
      .op_onu         (op_onu),
      .cnt_refused    (cnt_refused),
      .cnt_failed     (cnt_failed),
      .cnt_bad        (cnt_bad),
      .cnt_sent       (cnt_sent),
      .cnt_acked      (cnt_acked)
  );

  // slot flags come from the enqueue request
  wire [MSG_SLOT_W-1:0] enq_slot;
  wire                  enq_noslot;
  wire                  enq_bad;
  wire                  enq_ranging;
  wire                  enq_delay;
  wire                  enq_deactivate;
  wire                  enq_taken;

  assign enq_slot = op_arg_s2[MSG_SLOT_W-1:0];
  assign enq_noslot = op_flags_s2[0];
  assign enq_bad = op_flags_s2[1];
  assign enq_ranging = op_flags_s2[2];
  assign enq_delay = op_flags_s2[5];
  assign enq_deactivate = op_flags_s2[6];
  assign enq_taken = op_valid_s2 && (op_kind_s2 == MSG_OP_ENQ) && !enq_bad && !enq_noslot;

  // write back, events, transmit requests and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_write <= 1'b0;
      link_write <= 1'b0;
      msg_ev_valid <= 1'b0;
      msg_tx_valid <= 1'b0;
      msg_rng_valid <= 1'b0;
      queued_total <= 9'd0;
      assign_pending <= 1'b0;
      assign_queued <= 1'b0;
      assign_ticket <= {MSG_TICKET_W{1'b0}};
      bcast_in <= {MSG_TICKET_W{1'b0}};
      bcast_out <= {MSG_TICKET_W{1'b0}};
      msg_cnt_refused <= 1'b0;
      msg_cnt_failed <= 1'b0;
      msg_cnt_bad <= 1'b0;
      msg_cnt_sent <= 1'b0;
      msg_cnt_acked <= 1'b0;
    end else begin
      // A bad transfer to an ONU past the last leaves the state RAM alone,
      // since its queue number lies beyond the RAM.
      state_write <= op_valid_s2 && (op_queue_s2 <= QUEUE_BCAST);
      link_write <= op_valid_s2 && do_link;
      msg_ev_valid <= op_valid_s2 && do_event;
      msg_tx_valid <= op_valid_s2 && do_tx;
      msg_rng_valid <= op_valid_s2 && do_rng;
      queued_total <= queued_total + (op_valid_s2 && queued_up) - (op_valid_s2 && queued_down);
      if (op_valid_s2 && (do_assign || flush_more)) begin
        assign_pending <= 1'b1;
      end else if (issue_assign) begin
        assign_pending <= 1'b0;
      end
      if (op_valid_s2 && do_assign) begin
        assign_queued <= bcast_queued;
        assign_ticket <= bcast_in;
      end
      if (op_valid_s2 && bcast_queued) begin
        bcast_in <= bcast_in + 1'b1;
      end
      if (op_valid_s2 && do_pop && (op_queue_s2 == QUEUE_BCAST)) begin
        bcast_out <= bcast_out + 1'b1;
      end
      msg_cnt_refused <= op_valid_s2 && cnt_refused;
      msg_cnt_failed <= op_valid_s2 && cnt_failed;
      msg_cnt_bad <= op_valid_s2 && cnt_bad;
      msg_cnt_sent <= op_valid_s2 && cnt_sent;
      msg_cnt_acked <= op_valid_s2 && cnt_acked;
    end
  end

  always @(posedge clk) begin
    if (op_valid_s2) begin
      state_waddr <= op_queue_s2;
      state_wdata <= next_state;
      link_waddr <= link_addr;
      link_wdata <= link_data;
      msg_ev_data <= {event_code, op_onu, event_seq, event_status, msg_frame};
      msg_tx_slot <= state_s2[MSG_ST_HEAD+:MSG_SLOT_W];
      msg_tx_onu <= op_onu;
      msg_tx_seq <= tx_seq;
      msg_tx_flags <= tx_flags;
      msg_rng_onu <= op_onu;
      msg_rng_event <= rng_event;
      msg_rng_kind <= rng_kind;
      msg_rng_age <= (rng_event == MSG_RNG_ACKED) ? age : 4'd0;
      if (do_assign) begin
        assign_onu <= op_arg_s2[15:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ranging <= {POOL_SLOTS{1'b0}};
      slot_delay <= {POOL_SLOTS{1'b0}};
      slot_deactivate <= {POOL_SLOTS{1'b0}};
    end else if (enq_taken) begin
      slot_ranging[enq_slot] <= enq_ranging;
      slot_delay[enq_slot] <= enq_delay;
      slot_deactivate[enq_slot] <= enq_deactivate;
    end
  end

  // free slot list
  cw_msg_free #(
      .POOL_SLOTS(POOL_SLOTS),
      .FREE_DELAY(FREE_DELAY)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_busy     (init_busy),
      .init_index    (init_index),
      .free_valid    (op_valid_s2 && do_free),
      .free_slot     (free_slot),
      .msg_free_valid(msg_free_valid),
      .msg_free_pop  (msg_free_pop),
      .msg_free_slot (msg_free_slot),
      .msg_free_count(msg_free_count)
  );

endmodule
