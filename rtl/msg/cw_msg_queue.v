// Per-ONU message queues, acknowledgment and retry. One operation at a time
// reads a queue's state word, then the link of its head slot, decides in the
// third cycle and writes back in the fourth, so operations never overlap and
// need no forwarding. Register resets go first, then acknowledgments, ID
// assignments, enqueues and the per-frame sweep, which alternates between
// the broadcast queue (queue ONU_COUNT) and the next ONU.
module cw_msg_queue #(
    parameter ONU_COUNT = 128,
    parameter EVENT_DEPTH = 512,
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
  localparam [QUEUE_W-1:0] QUEUE_LAST = ONU_COUNT[QUEUE_W-1:0] - 1'b1;
  localparam [MSG_STATE_W-1:0] STATE_INIT = {
    {(MSG_STATE_W - 1 - MSG_ST_RESTART) {1'b0}}, 1'b1, {MSG_ST_RESTART{1'b0}}
  };
  localparam SPACE_W = 12;
  localparam [8:0] ONU_LIMIT = ONU_COUNT[8:0];
  localparam INIT_COUNT = (ONU_COUNT > MSG_POOL_SLOTS - 1) ? ONU_COUNT : MSG_POOL_SLOTS - 1;
  localparam [8:0] INIT_LAST = INIT_COUNT[8:0];
  localparam [8:0] POOL_LIMIT = MSG_POOL_SLOTS[8:0];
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

  // sweep: a broadcast step before every ONU, from a start that moves by
  // one each frame
  reg  [QUEUE_W-1:0] sweep_rotate;
  reg  [QUEUE_W-1:0] sweep_next_start;
  reg  [        7:0] sweep_next_frame;
  reg                sweep_pending;
  reg                sweep_active;
  reg                sweep_bcast;
  reg  [QUEUE_W-1:0] sweep_onu;
  reg  [QUEUE_W-1:0] sweep_left;
  reg  [        7:0] sweep_frame;
  wire [QUEUE_W-1:0] sweep_queue;

  assign sweep_queue = sweep_bcast ? QUEUE_BCAST : sweep_onu;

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
  wire [8:0] op_queue_wide;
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

  // sweep control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_rotate <= {QUEUE_W{1'b0}};
      sweep_next_start <= {QUEUE_W{1'b0}};
      sweep_next_frame <= 8'd0;
      sweep_pending <= 1'b0;
      sweep_active <= 1'b0;
      sweep_bcast <= 1'b0;
      sweep_onu <= {QUEUE_W{1'b0}};
      sweep_left <= {QUEUE_W{1'b0}};
      sweep_frame <= 8'd0;
    end else begin
      if (dsf_sync && msg_init_done) begin
        sweep_pending <= 1'b1;
        sweep_next_start <= sweep_rotate;
        sweep_next_frame <= msg_frame[7:0];
        sweep_rotate <= (sweep_rotate == QUEUE_LAST) ? {QUEUE_W{1'b0}} : sweep_rotate + 1'b1;
      end

      if (!sweep_active && sweep_pending && !(dsf_sync && msg_init_done)) begin
        sweep_pending <= 1'b0;
        sweep_active <= 1'b1;
        sweep_bcast <= 1'b1;
        sweep_onu <= sweep_next_start;
        sweep_left <= ONU_COUNT[QUEUE_W-1:0];
        sweep_frame <= sweep_next_frame;
      end else if (issue_sweep && sweep_bcast) begin
        sweep_bcast <= 1'b0;
      end else if (issue_sweep) begin
        sweep_bcast <= 1'b1;
        sweep_onu   <= (sweep_onu == QUEUE_LAST) ? {QUEUE_W{1'b0}} : sweep_onu + 1'b1;
        sweep_left  <= sweep_left - 1'b1;
        if (sweep_left == {{(QUEUE_W - 1) {1'b0}}, 1'b1}) begin
          sweep_active <= 1'b0;
        end
      end
    end
  end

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
      .DEPTH(MSG_POOL_SLOTS)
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
  reg [MSG_POOL_SLOTS-1:0] slot_ranging;
  reg [MSG_POOL_SLOTS-1:0] slot_delay;
  reg [MSG_POOL_SLOTS-1:0] slot_deactivate;
  reg                      head_ranging_s2;
  reg                      head_delay_s2;
  reg                      head_deactivate_s2;
  reg [   MSG_STATE_W-1:0] state_s2;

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
    end
    if (op_valid_s1) begin
      op_kind_s2 <= op_kind_s1;
      op_queue_s2 <= op_queue_s1;
      op_arg_s2 <= op_arg_s1;
      op_flags_s2 <= op_flags_s1;
      state_s2 <= state_rdata;
      head_ranging_s2 <= slot_ranging[state_rdata[MSG_ST_HEAD+:MSG_SLOT_W]];
      head_delay_s2 <= slot_delay[state_rdata[MSG_ST_HEAD+:MSG_SLOT_W]];
      head_deactivate_s2 <= slot_deactivate[state_rdata[MSG_ST_HEAD+:MSG_SLOT_W]];
    end
  end

  // decision
  wire [  MSG_SLOT_W-1:0] st_head;
  wire [  MSG_SLOT_W-1:0] st_tail;
  wire [ MSG_COUNT_W-1:0] st_count;
  wire                    st_flight;
  wire [             7:0] st_fseq;
  wire                    st_frestart;
  wire [ MSG_RETRY_W-1:0] st_retries;
  wire [             7:0] st_stamp;
  wire [             7:0] st_nseq;
  wire                    st_restart;
  wire                    st_held;
  wire [             7:0] op_onu;
  wire [             7:0] elapsed;
  wire [             7:0] timeout_eff;
  wire [             3:0] depth_eff;
  wire                    enq_noslot;
  wire                    enq_bad;
  wire                    enq_ranging;
  wire                    enq_assign;
  wire                    enq_urgent;
  wire                    enq_delay;
  wire                    enq_deactivate;
  wire [             7:0] age_full;
  wire [             3:0] age;
  wire [ MSG_COUNT_W-1:0] depth_limit;
  wire                    st_wait;
  wire [MSG_TICKET_W-1:0] st_ticket;
  wire                    assign_waits;
  wire [  MSG_SLOT_W-1:0] enq_slot;

  assign st_head = state_s2[MSG_ST_HEAD+:MSG_SLOT_W];
  assign st_tail = state_s2[MSG_ST_TAIL+:MSG_SLOT_W];
  assign st_count = state_s2[MSG_ST_COUNT+:MSG_COUNT_W];
  assign st_flight = state_s2[MSG_ST_FLIGHT];
  assign st_fseq = state_s2[MSG_ST_FSEQ+:8];
  assign st_frestart = state_s2[MSG_ST_FRESTART];
  assign st_retries = state_s2[MSG_ST_RETRIES+:MSG_RETRY_W];
  assign st_stamp = state_s2[MSG_ST_STAMP+:8];
  assign st_nseq = state_s2[MSG_ST_NSEQ+:8];
  assign st_restart = state_s2[MSG_ST_RESTART];
  assign st_held = state_s2[MSG_ST_HELD];
  assign st_wait = state_s2[MSG_ST_WAIT];
  assign st_ticket = state_s2[MSG_ST_TICKET+:MSG_TICKET_W];
  // the ONU's ID assignment is still in the broadcast queue
  assign assign_waits = st_wait && ((st_ticket - bcast_out) < (bcast_in - bcast_out));

  assign op_queue_wide = {{(9 - QUEUE_W) {1'b0}}, op_queue_s2};
  assign op_onu = (op_queue_s2 == QUEUE_BCAST) ? MSG_ONU_ALL : op_queue_wide[7:0];
  assign elapsed = sweep_frame - st_stamp;
  assign timeout_eff = (msg_timeout == 8'd0) ? 8'd1 : msg_timeout;
  assign depth_eff = (msg_queue_depth == 4'd0) ? 4'd1 : msg_queue_depth;
  assign depth_limit = {1'b0, depth_eff} + {4'd0, enq_ranging};
  assign {enq_deactivate, enq_delay, enq_urgent, enq_assign, enq_ranging, enq_bad, enq_noslot} =
      op_flags_s2;
  // frame syncs since the sweep of the last transmission, for ranging
  assign age_full = msg_frame[7:0] - st_stamp;
  assign age = (age_full > 8'd15) ? 4'd15 : age_full[3:0];
  assign enq_slot = op_arg_s2[7:0];

  reg [ MSG_STATE_W-1:0] next_state;
  reg                    do_free;
  reg [  MSG_SLOT_W-1:0] free_slot;
  reg                    do_event;
  reg [             1:0] event_code;
  reg [             7:0] event_seq;
  reg [MSG_STATUS_W-1:0] event_status;
  reg                    do_rng;
  reg [             1:0] rng_event;
  reg                    rng_kind;
  reg                    do_tx;
  reg [             7:0] tx_seq;
  reg [             7:0] tx_flags;
  reg                    do_link;
  reg [  MSG_SLOT_W-1:0] link_addr;
  reg [  MSG_SLOT_W-1:0] link_data;
  reg                    do_pop;
  reg                    queued_up;
  reg                    queued_down;
  reg                    flush_more;
  reg                    cnt_refused;
  reg                    cnt_failed;
  reg                    cnt_bad;
  reg                    cnt_sent;
  reg                    cnt_acked;
  reg                    do_assign;
  reg                    bcast_queued;

  always @(*) begin
    next_state = state_s2;
    do_free = 1'b0;
    free_slot = st_head;
    do_event = 1'b0;
    event_code = MSG_EV_REFUSED;
    event_seq = 8'd0;
    event_status = {MSG_STATUS_W{1'b0}};
    do_rng = 1'b0;
    rng_event = MSG_RNG_REFUSED;
    rng_kind = 1'b0;
    do_tx = 1'b0;
    tx_seq = st_fseq;
    tx_flags = {7'd0, st_frestart};
    do_link = 1'b0;
    link_addr = st_tail;
    link_data = enq_slot;
    do_pop = 1'b0;
    queued_up = 1'b0;
    queued_down = 1'b0;
    flush_more = 1'b0;
    cnt_refused = 1'b0;
    cnt_failed = 1'b0;
    cnt_bad = 1'b0;
    cnt_sent = 1'b0;
    cnt_acked = 1'b0;
    do_assign = 1'b0;
    bcast_queued = 1'b0;

    case (op_kind_s2)
      MSG_OP_ENQ: begin
        do_assign = enq_assign;
        if (enq_bad) begin
          do_free   = !enq_noslot;
          free_slot = enq_slot;
          cnt_bad   = 1'b1;
        end else if (enq_noslot || (!enq_urgent && (st_count >= depth_limit))) begin
          do_free = !enq_noslot;
          free_slot = enq_slot;
          do_event = 1'b1;
          event_code = MSG_EV_REFUSED;
          event_status[MSG_STATUS_RANGING] = enq_ranging;
          event_status[MSG_STATUS_BCAST] = (op_queue_s2 == QUEUE_BCAST);
          cnt_refused = 1'b1;
          do_rng = enq_delay || enq_deactivate;
          rng_event = MSG_RNG_REFUSED;
          rng_kind = enq_deactivate;
        end else if (enq_urgent) begin
          // A delay or deactivate from ranging goes to the head of the
          // queue and supersedes a message in flight, which may never be
          // acknowledged once the ONU is late or stopped.
          do_link = (st_count != {MSG_COUNT_W{1'b0}});
          link_addr = enq_slot;
          link_data = st_flight ? link_rdata : st_head;
          next_state[MSG_ST_HEAD+:MSG_SLOT_W] = enq_slot;
          if ((st_count == {MSG_COUNT_W{1'b0}}) ||
              (st_flight && (st_count == {{(MSG_COUNT_W - 1) {1'b0}}, 1'b1}))) begin
            next_state[MSG_ST_TAIL+:MSG_SLOT_W] = enq_slot;
            do_link = 1'b0;
          end
          next_state[MSG_ST_HELD] = 1'b0;
          next_state[MSG_ST_FLIGHT] = 1'b0;
          queued_up = 1'b1;
          if (st_flight) begin
            do_free = 1'b1;
            free_slot = st_head;
            do_event = 1'b1;
            event_code = MSG_EV_FAILED;
            event_seq = st_fseq;
            event_status[MSG_STATUS_RANGING] = head_ranging_s2;
            event_status[MSG_STATUS_SUPERSEDED] = 1'b1;
            cnt_failed = 1'b1;
            do_rng = head_delay_s2;
            rng_event = MSG_RNG_FAILED;
            queued_down = 1'b1;
            next_state[MSG_ST_RESTART] = 1'b1;
          end else begin
            next_state[MSG_ST_COUNT+:MSG_COUNT_W] = st_count + 1'b1;
            if (st_held) begin
              next_state[MSG_ST_RESTART] = 1'b1;
            end
          end
        end else begin
          do_link = (st_count != {MSG_COUNT_W{1'b0}});
          if (st_count == {MSG_COUNT_W{1'b0}}) begin
            next_state[MSG_ST_HEAD+:MSG_SLOT_W] = enq_slot;
          end
          next_state[MSG_ST_TAIL+:MSG_SLOT_W] = enq_slot;
          next_state[MSG_ST_COUNT+:MSG_COUNT_W] = st_count + 1'b1;
          queued_up = (op_queue_s2 != QUEUE_BCAST);
          bcast_queued = (op_queue_s2 == QUEUE_BCAST);
        end
      end

      MSG_OP_ACK: begin
        if (st_flight && op_flags_s2[0] && (op_arg_s2[7:0] == st_fseq)) begin
          do_pop = 1'b1;
          do_event = 1'b1;
          event_code = MSG_EV_ACKED;
          event_seq = st_fseq;
          event_status[MSG_STATUS_RANGING] = head_ranging_s2;
          cnt_acked = 1'b1;
          do_rng = head_delay_s2;
          rng_event = MSG_RNG_ACKED;
        end
      end

      MSG_OP_RESET: begin
        if (st_flight) begin
          do_pop = 1'b1;
          do_event = 1'b1;
          event_code = MSG_EV_FAILED;
          event_seq = st_fseq;
          event_status[MSG_STATUS_RANGING] = head_ranging_s2;
          event_status[MSG_STATUS_RESET] = 1'b1;
          cnt_failed = 1'b1;
          do_rng = head_delay_s2;
          rng_event = MSG_RNG_FAILED;
        end else if (op_flags_s2[4] && (st_count != {MSG_COUNT_W{1'b0}})) begin
          // an ID assignment also gives up the messages still queued
          do_pop = 1'b1;
          do_event = 1'b1;
          event_code = MSG_EV_FAILED;
          event_status[MSG_STATUS_RANGING] = head_ranging_s2;
          event_status[MSG_STATUS_RESET] = 1'b1;
          event_status[MSG_STATUS_UNSENT] = 1'b1;
          cnt_failed = 1'b1;
          do_rng = head_delay_s2 || head_deactivate_s2;
          rng_event = MSG_RNG_FAILED;
          rng_kind = head_deactivate_s2;
        end
        flush_more = op_flags_s2[4] && (st_count > {{(MSG_COUNT_W - 1) {1'b0}}, 1'b1});
        next_state[MSG_ST_HELD] = 1'b0;
        next_state[MSG_ST_RESTART] = 1'b1;

        // The sweep passes over the ONU until its assignment has been sent,
        // so that its next message cannot leave ahead of the assignment.
        if (op_flags_s2[4]) begin
          next_state[MSG_ST_WAIT] = assign_queued;
          next_state[MSG_ST_TICKET+:MSG_TICKET_W] = assign_ticket;
        end
      end

      default: begin
        next_state[MSG_ST_WAIT] = 1'b0;
        if (op_queue_s2 == QUEUE_BCAST) begin
          // broadcast: sent once, slot freed after the read
          if (st_count != {MSG_COUNT_W{1'b0}}) begin
            do_tx = 1'b1;
            tx_seq = 8'd0;
            tx_flags = 8'd0;
            tx_flags[MSG_FLAG_BCAST] = 1'b1;
            do_pop = 1'b1;
            cnt_sent = 1'b1;
          end
        end else if (st_held || assign_waits) begin
          next_state[MSG_ST_WAIT] = st_wait;
          do_tx = 1'b0;
        end else if (st_flight) begin
          if (elapsed >= timeout_eff) begin
            if (st_retries < msg_retry_limit) begin
              do_tx = 1'b1;
              cnt_sent = 1'b1;
              next_state[MSG_ST_RETRIES+:MSG_RETRY_W] = st_retries + 1'b1;
              next_state[MSG_ST_STAMP+:8] = sweep_frame;
            end else begin
              do_pop = 1'b1;
              do_event = 1'b1;
              event_code = MSG_EV_FAILED;
              event_seq = st_fseq;
              event_status[MSG_STATUS_RANGING] = head_ranging_s2;
              cnt_failed = 1'b1;
              next_state[MSG_ST_HELD] = 1'b1;
              do_rng = head_delay_s2;
              rng_event = MSG_RNG_FAILED;
            end
          end
        end else if (st_count != {MSG_COUNT_W{1'b0}}) begin
          do_tx = 1'b1;
          tx_seq = st_nseq;
          tx_flags = {7'd0, st_restart};
          cnt_sent = 1'b1;
          do_rng = head_delay_s2 || head_deactivate_s2;
          rng_event = MSG_RNG_SENT;
          rng_kind = head_deactivate_s2;
          next_state[MSG_ST_FLIGHT] = 1'b1;
          next_state[MSG_ST_FSEQ+:8] = st_nseq;
          next_state[MSG_ST_FRESTART] = st_restart;
          next_state[MSG_ST_RESTART] = 1'b0;
          next_state[MSG_ST_RETRIES+:MSG_RETRY_W] = {MSG_RETRY_W{1'b0}};
          next_state[MSG_ST_STAMP+:8] = sweep_frame;
          next_state[MSG_ST_NSEQ+:8] = st_nseq + 1'b1;
        end
      end
    endcase

    // a popped head frees its slot and ends any flight
    if (do_pop) begin
      do_free = 1'b1;
      free_slot = st_head;
      next_state[MSG_ST_HEAD+:MSG_SLOT_W] = link_rdata;
      next_state[MSG_ST_COUNT+:MSG_COUNT_W] = st_count - 1'b1;
      next_state[MSG_ST_FLIGHT] = 1'b0;
      queued_down = (op_queue_s2 != QUEUE_BCAST);
    end
  end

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
      state_write <= op_valid_s2;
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
      msg_tx_slot <= st_head;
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
      slot_ranging <= {MSG_POOL_SLOTS{1'b0}};
      slot_delay <= {MSG_POOL_SLOTS{1'b0}};
      slot_deactivate <= {MSG_POOL_SLOTS{1'b0}};
    end else if (op_valid_s2 && (op_kind_s2 == MSG_OP_ENQ) && !enq_bad && !enq_noslot) begin
      slot_ranging[enq_slot] <= enq_ranging;
      slot_delay[enq_slot] <= enq_delay;
      slot_deactivate[enq_slot] <= enq_deactivate;
    end
  end

  // Freed slots wait MSG_FREE_DELAY cycles before reuse, longer than the
  // egress takes to read a message already requested, so a slot freed by an
  // acknowledgment is never rewritten under a retransmission's read.
  reg     [MSG_FREE_DELAY-1:0] free_delay_valid;
  reg     [    MSG_SLOT_W-1:0] free_delay_slot  [0:MSG_FREE_DELAY-1];
  integer                      stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_delay_valid <= {MSG_FREE_DELAY{1'b0}};
    end else begin
      free_delay_valid <= {free_delay_valid[MSG_FREE_DELAY-2:0], op_valid_s2 && do_free};
    end
  end

  always @(posedge clk) begin
    free_delay_slot[0] <= free_slot;
    for (stage = 1; stage < MSG_FREE_DELAY; stage = stage + 1) begin
      free_delay_slot[stage] <= free_delay_slot[stage-1];
    end
  end

  // free slot list
  wire       free_push;
  wire [7:0] free_push_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire       free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] free_fifo_count;

  assign free_push = (init_busy && (init_index < POOL_LIMIT)) || free_delay_valid[MSG_FREE_DELAY-1];
  assign free_push_slot = init_busy ? init_index[MSG_SLOT_W-1:0] :
      free_delay_slot[MSG_FREE_DELAY-1];

  cw_fifo_ram #(
      .WIDTH  (MSG_SLOT_W),
      .DEPTH  (MSG_POOL_SLOTS),
      .COUNT_W(9)
  ) u_free_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (free_push),
      .fifo_in_ready (free_in_ready),
      .fifo_in_data  (free_push_slot),
      .fifo_out_valid(msg_free_valid),
      .fifo_out_ready(msg_free_pop),
      .fifo_out_data (msg_free_slot),
      .fifo_count    (free_fifo_count)
  );

  assign msg_free_count = free_fifo_count;

endmodule
