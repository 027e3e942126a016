// Decision of one queue operation: from the state word and the head's link
// it gives the new state word, the slot to free or link, and the event,
// ranging report and transmit request that the operation makes.
module cw_msg_decide #(
    parameter ONU_COUNT = 128,
    parameter QUEUE_W   = $clog2(ONU_COUNT + 1)
) (
    input  wire [        1:0] op_kind,
    input  wire [QUEUE_W-1:0] op_queue,
    input  wire [        7:0] op_arg,
    input  wire [        6:0] op_flags,
    input  wire [       63:0] op_state,
    input  wire [        7:0] link_rdata,
    input  wire               head_ranging,
    input  wire               head_delay,
    input  wire               head_deactivate,
    input  wire [        7:0] sweep_frame,
    input  wire [        7:0] msg_frame,
    input  wire [        7:0] msg_timeout,
    input  wire [        3:0] msg_retry_limit,
    input  wire [        3:0] msg_queue_depth,
    input  wire [        9:0] bcast_in,
    input  wire [        9:0] bcast_out,
    input  wire               assign_queued,
    input  wire [        9:0] assign_ticket,
    output reg  [       63:0] next_state,
    output reg                do_free,
    output reg  [        7:0] free_slot,
    output reg                do_event,
    output reg  [        1:0] event_code,
    output reg  [        7:0] event_seq,
    output reg  [        4:0] event_status,
    output reg                do_rng,
    output reg  [        1:0] rng_event,
    output reg                rng_kind,
    output wire [        3:0] age,
    output reg                do_tx,
    output reg  [        7:0] tx_seq,
    output reg  [        7:0] tx_flags,
    output reg                do_link,
    output reg  [        7:0] link_addr,
    output reg  [        7:0] link_data,
    output reg                do_pop,
    output reg                queued_up,
    output reg                queued_down,
    output reg                flush_more,
    output reg                bcast_queued,
    output reg                do_assign,
    output wire [        7:0] op_onu,
    output reg                cnt_refused,
    output reg                cnt_failed,
    output reg                cnt_bad,
    output reg                cnt_sent,
    output reg                cnt_acked
);

  `include "cw_msg_defs.vh"

  localparam [QUEUE_W-1:0] QUEUE_BCAST = ONU_COUNT[QUEUE_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [             8:0] op_queue_wide;
  /* verilator lint_on UNUSEDSIGNAL */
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
  wire [ MSG_COUNT_W-1:0] depth_limit;
  wire                    st_wait;
  wire [MSG_TICKET_W-1:0] st_ticket;
  wire                    assign_waits;
  wire [  MSG_SLOT_W-1:0] enq_slot;

  assign st_head = op_state[MSG_ST_HEAD+:MSG_SLOT_W];
  assign st_tail = op_state[MSG_ST_TAIL+:MSG_SLOT_W];
  assign st_count = op_state[MSG_ST_COUNT+:MSG_COUNT_W];
  assign st_flight = op_state[MSG_ST_FLIGHT];
  assign st_fseq = op_state[MSG_ST_FSEQ+:8];
  assign st_frestart = op_state[MSG_ST_FRESTART];
  assign st_retries = op_state[MSG_ST_RETRIES+:MSG_RETRY_W];
  assign st_stamp = op_state[MSG_ST_STAMP+:8];
  assign st_nseq = op_state[MSG_ST_NSEQ+:8];
  assign st_restart = op_state[MSG_ST_RESTART];
  assign st_held = op_state[MSG_ST_HELD];
  assign st_wait = op_state[MSG_ST_WAIT];
  assign st_ticket = op_state[MSG_ST_TICKET+:MSG_TICKET_W];
  // the ONU's ID assignment is still in the broadcast queue
  assign assign_waits = st_wait && ((st_ticket - bcast_out) < (bcast_in - bcast_out));

  assign op_queue_wide = {{(9 - QUEUE_W) {1'b0}}, op_queue};
  assign op_onu = (op_queue == QUEUE_BCAST) ? MSG_ONU_ALL : op_queue_wide[7:0];
  assign elapsed = sweep_frame - st_stamp;
  assign timeout_eff = (msg_timeout == 8'd0) ? 8'd1 : msg_timeout;
  assign depth_eff = (msg_queue_depth == 4'd0) ? 4'd1 : msg_queue_depth;
  assign depth_limit = {1'b0, depth_eff} + {4'd0, enq_ranging};
  assign {enq_deactivate, enq_delay, enq_urgent, enq_assign, enq_ranging, enq_bad, enq_noslot} =
      op_flags;
  // frame syncs since the sweep of the last transmission, for ranging
  assign age_full = msg_frame[7:0] - st_stamp;
  assign age = (age_full > 8'd15) ? 4'd15 : age_full[3:0];
  assign enq_slot = op_arg;


  always @(*) begin
    next_state = op_state;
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

    case (op_kind)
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
          event_status[MSG_STATUS_BCAST] = (op_queue == QUEUE_BCAST);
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
            event_status[MSG_STATUS_RANGING] = head_ranging;
            event_status[MSG_STATUS_SUPERSEDED] = 1'b1;
            cnt_failed = 1'b1;
            do_rng = head_delay;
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
          queued_up = (op_queue != QUEUE_BCAST);
          bcast_queued = (op_queue == QUEUE_BCAST);
        end
      end

      MSG_OP_ACK: begin
        if (st_flight && op_flags[0] && (op_arg == st_fseq)) begin
          do_pop = 1'b1;
          do_event = 1'b1;
          event_code = MSG_EV_ACKED;
          event_seq = st_fseq;
          event_status[MSG_STATUS_RANGING] = head_ranging;
          cnt_acked = 1'b1;
          do_rng = head_delay;
          rng_event = MSG_RNG_ACKED;
        end
      end

      MSG_OP_RESET: begin
        if (st_flight) begin
          do_pop = 1'b1;
          do_event = 1'b1;
          event_code = MSG_EV_FAILED;
          event_seq = st_fseq;
          event_status[MSG_STATUS_RANGING] = head_ranging;
          event_status[MSG_STATUS_RESET] = 1'b1;
          cnt_failed = 1'b1;
          do_rng = head_delay;
          rng_event = MSG_RNG_FAILED;
        end else if (op_flags[4] && (st_count != {MSG_COUNT_W{1'b0}})) begin
          // an ID assignment also gives up the messages still queued
          do_pop = 1'b1;
          do_event = 1'b1;
          event_code = MSG_EV_FAILED;
          event_status[MSG_STATUS_RANGING] = head_ranging;
          event_status[MSG_STATUS_RESET] = 1'b1;
          event_status[MSG_STATUS_UNSENT] = 1'b1;
          cnt_failed = 1'b1;
          do_rng = head_delay || head_deactivate;
          rng_event = MSG_RNG_FAILED;
          rng_kind = head_deactivate;
        end
        flush_more = op_flags[4] && (st_count > {{(MSG_COUNT_W - 1) {1'b0}}, 1'b1});
        next_state[MSG_ST_HELD] = 1'b0;
        next_state[MSG_ST_RESTART] = 1'b1;

        // The sweep passes over the ONU until its assignment has been sent,
        // so that its next message cannot leave ahead of the assignment.
        if (op_flags[4]) begin
          next_state[MSG_ST_WAIT] = assign_queued;
          next_state[MSG_ST_TICKET+:MSG_TICKET_W] = assign_ticket;
        end
      end

      default: begin
        next_state[MSG_ST_WAIT] = 1'b0;
        if (op_queue == QUEUE_BCAST) begin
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
              event_status[MSG_STATUS_RANGING] = head_ranging;
              cnt_failed = 1'b1;
              next_state[MSG_ST_HELD] = 1'b1;
              do_rng = head_delay;
              rng_event = MSG_RNG_FAILED;
            end
          end
        end else if (st_count != {MSG_COUNT_W{1'b0}}) begin
          do_tx = 1'b1;
          tx_seq = st_nseq;
          tx_flags = {7'd0, st_restart};
          cnt_sent = 1'b1;
          do_rng = head_delay || head_deactivate;
          rng_event = MSG_RNG_SENT;
          rng_kind = head_deactivate;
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
      queued_down = (op_queue != QUEUE_BCAST);
    end
  end

endmodule
