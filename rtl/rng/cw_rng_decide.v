// Third compute stage of the sequencer: what each job does to the ONU's
// entry, state, the ranging context and the message it sends. Purely
// combinational; the sequencer registers the result for its write phase.
module cw_rng_decide (
    input  wire [  3:0] rng_job,
    input  wire [  7:0] rng_job_onu,
    input  wire [  2:0] rng_job_state,
    input  wire         rng_job_aged,
    input  wire         rng_job_cand,
    input  wire [  1:0] rng_job_event,
    input  wire [  3:0] rng_job_age,
    input  wire [ 15:0] rng_job_offset,
    input  wire         rng_job_delay_out,
    input  wire         rng_job_deact_out,
    input  wire         rng_job_stale,
    input  wire [129:0] rng_entry,
    input  wire         rng_x1_hold_active,
    input  wire         rng_x1_offset_small,
    input  wire [ 33:0] rng_x1_eqd_less_offset,
    input  wire [ 19:0] rng_x1_acc,
    input  wire [  3:0] rng_x1_miss,
    input  wire         rng_x1_lob,
    input  wire         rng_x1_serial_eq,
    input  wire [ 31:0] rng_x2_eqd_corrected,
    input  wire         rng_x2_over1,
    input  wire         rng_x2_over2,
    input  wire         rng_x2_stop,
    input  wire [  1:0] rng_cmd_op,
    input  wire [  2:0] rng_ctx,
    input  wire [  7:0] rng_ctx_onu,
    input  wire [  3:0] rng_ctx_retries,
    input  wire         rng_ctx_acked,
    input  wire [  7:0] rng_ctx_last_sent,
    input  wire [  7:0] rng_ctx_asked,
    input  wire         rng_ctx_held,
    input  wire [ 15:0] rng_ctx_offset,
    input  wire         rng_ctx_resend,
    input  wire [  3:0] rng_retries,
    input  wire [  3:0] rng_delay,
    input  wire [  7:0] rng_frame_count,
    input  wire [  1:0] cfg_teqd,
    input  wire [ 63:0] rng_res_serial,
    input  wire         rng_res_rate,
    input  wire [ 31:0] rng_res_eqd,
    input  wire         rng_free_valid,
    input  wire [  7:0] rng_free_id,
    input  wire         rng_dq_ready,
    input  wire         rng_delays_room,
    output reg  [129:0] rng_n_entry,
    output reg          rng_n_entry_we,
    output reg  [  7:0] rng_n_onu,
    output reg          rng_n_state_we,
    output reg  [  2:0] rng_n_state,
    output reg          rng_n_alarm_we,
    output reg          rng_n_alarm,
    output reg          rng_n_aged_we,
    output reg          rng_n_aged,
    output reg          rng_n_msg,
    output reg  [111:0] rng_n_msg_data,
    output wire         rng_n_delay,
    output reg          rng_n_delay_clear,
    output reg          rng_n_stale_take,
    output reg          rng_n_also,
    output reg          rng_n_ctx_set,
    output reg  [  2:0] rng_n_ctx,
    output reg          rng_n_ctx_start,
    output reg          rng_n_ctx_new_delay,
    output reg          rng_n_ctx_resend,
    output reg          rng_n_ctx_abort,
    output reg          rng_n_retry,
    output reg          rng_n_ctx_store,
    output reg          rng_n_ctx_ack,
    output reg  [  7:0] rng_n_ctx_ack_frame,
    output reg          rng_n_dq_push,
    output reg          rng_n_quiet,
    output reg          rng_n_assign,
    output reg          rng_n_take,
    output reg          rng_n_check,
    output reg          rng_n_fold,
    output reg          rng_n_ranged,
    output reg          rng_n_failed,
    output reg          rng_n_corrected,
    output reg          rng_n_stopped,
    output reg          rng_n_lob,
    output reg          rng_n_responses,
    output reg          rng_n_job_drop,
    output reg          rng_n_known
);

  `include "cw_params.vh"
  `include "cw_rng.vh"

  localparam [3:0] JOB_COMMAND = 4'd0;
  localparam [3:0] JOB_OFFSET = 4'd1;
  localparam [3:0] JOB_MISS = 4'd2;
  localparam [3:0] JOB_ASSIGN = 4'd4;
  localparam [3:0] JOB_TIMEOUT = 4'd5;
  localparam [3:0] JOB_DISCOVERY = 4'd6;
  localparam [3:0] JOB_SWEEP = 4'd7;
  localparam [3:0] JOB_QUIET = 4'd8;
  localparam [3:0] JOB_EVENT = 4'd9;

  wire        [RNG_SERIAL_W-1:0] rng_e_serial;
  wire        [   RNG_EQD_W-1:0] rng_e_eqd;
  wire                           rng_ctx_match;
  wire                           rng_ctx_here;
  wire        [             7:0] rng_event_frame;
  wire        [             7:0] rng_asked_after;
  wire                           rng_burst_ok;
  wire signed [            16:0] rng_offset_now;
  wire signed [            16:0] rng_offset_moved;
  wire        [            16:0] rng_size_now;
  wire        [            16:0] rng_size_moved;
  wire                           rng_old_delay;

  assign rng_e_serial = rng_entry[RNG_E_SERIAL_LO+:RNG_SERIAL_W];
  assign rng_e_eqd = rng_entry[RNG_E_EQD_LO+:RNG_EQD_W];
  assign rng_ctx_here = (rng_ctx_onu == rng_job_onu) && (rng_ctx != RNG_CTX_IDLE) &&
      (rng_job_state == RNG_RANGING);
  assign rng_ctx_match = rng_ctx_here && (rng_ctx == RNG_CTX_WAIT || rng_ctx == RNG_CTX_TIMEOUT);

  // A ranging burst counts only when its grant was asked for RANGE_DELAY
  // frames or more after the delay's last transmission.
  assign rng_event_frame = rng_frame_count - {4'd0, rng_job_age};
  assign rng_asked_after = rng_ctx_asked - rng_ctx_last_sent;
  assign rng_burst_ok = !rng_asked_after[7] && (rng_asked_after >= {4'd0, rng_delay});

  // Without an acknowledgment, a burst after a correction is taken to have
  // come under the older delay when its offset lies nearer the offset that
  // caused the correction than zero. Late bursts carry no header, so this is
  // the only way to judge them.
  assign rng_offset_now = {rng_job_offset[15], rng_job_offset};
  assign rng_offset_moved = rng_offset_now - {rng_ctx_offset[15], rng_ctx_offset};
  assign rng_size_now = rng_offset_now[16] ? -rng_offset_now : rng_offset_now;
  assign rng_size_moved = rng_offset_moved[16] ? -rng_offset_moved : rng_offset_moved;
  assign rng_old_delay = rng_ctx_held && !rng_ctx_acked && (rng_size_moved <= rng_size_now);

  assign rng_n_delay = rng_n_msg && (rng_n_msg_data[RNG_PAYLOAD_W+:8] == RNG_MSG_EQD);

  function [RNG_MSG_W-1:0] message;
    input [7:0] onu;
    input [7:0] kind;
    input [RNG_PAYLOAD_W-1:0] payload;
    begin
      message = {onu, kind, payload};
    end
  endfunction

  function [63:0] swap8;
    input [63:0] value;
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        swap8[8*k+:8] = value[56-8*k+:8];
      end
    end
  endfunction

  function [31:0] swap4;
    input [31:0] value;
    integer k;
    begin
      for (k = 0; k < 4; k = k + 1) begin
        swap4[8*k+:8] = value[24-8*k+:8];
      end
    end
  endfunction

  always @* begin
    rng_n_entry = rng_entry;
    rng_n_entry_we = 1'b0;
    rng_n_onu = rng_job_onu;
    rng_n_state_we = 1'b0;
    rng_n_state = rng_job_state;
    rng_n_alarm_we = 1'b0;
    rng_n_alarm = 1'b0;
    rng_n_aged_we = 1'b0;
    rng_n_aged = 1'b0;
    rng_n_msg = 1'b0;
    rng_n_msg_data = message(rng_job_onu, RNG_MSG_DEACTIVATE, {RNG_PAYLOAD_W{1'b0}});
    rng_n_delay_clear = 1'b0;
    rng_n_stale_take = 1'b0;
    rng_n_also = 1'b0;
    rng_n_ctx_set = 1'b0;
    rng_n_ctx = RNG_CTX_IDLE;
    rng_n_ctx_start = 1'b0;
    rng_n_ctx_new_delay = 1'b0;
    rng_n_ctx_resend = 1'b0;
    rng_n_ctx_abort = 1'b0;
    rng_n_retry = 1'b0;
    rng_n_ctx_store = 1'b0;
    rng_n_ctx_ack = 1'b0;
    rng_n_ctx_ack_frame = rng_event_frame;
    rng_n_dq_push = 1'b0;
    rng_n_quiet = 1'b0;
    rng_n_assign = 1'b0;
    rng_n_take = 1'b0;
    rng_n_check = 1'b0;
    rng_n_fold = 1'b0;
    rng_n_ranged = 1'b0;
    rng_n_failed = 1'b0;
    rng_n_corrected = 1'b0;
    rng_n_stopped = 1'b0;
    rng_n_lob = 1'b0;
    rng_n_responses = 1'b0;
    rng_n_job_drop = 1'b0;
    rng_n_known = 1'b0;

    case (rng_job)
      JOB_COMMAND: begin
        if (rng_cmd_op == RNG_CMD_DISABLE) begin
          if (rng_job_state != RNG_FREE && rng_job_state != RNG_DISABLED) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_DISABLED;
            rng_n_alarm_we = 1'b1;
            rng_n_msg = 1'b1;
            rng_n_msg_data =
                message(CW_ONU_BROADCAST, RNG_MSG_DISABLE, {24'd0, 8'd1, swap8(rng_e_serial)});
            // The broadcast can be refused for its queue's depth, and the
            // deactivate behind it cannot, so the ONU never keeps the ID. A
            // lost ID may have its deactivate out already, which does the same.
            rng_n_also = !rng_job_deact_out;
            if (rng_ctx != RNG_CTX_IDLE && rng_ctx_onu == rng_job_onu) begin
              rng_n_ctx_abort = 1'b1;
            end
          end
        end else if (rng_job_state == RNG_DISABLED) begin
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_FREE;
          rng_n_msg = 1'b1;
          rng_n_msg_data =
              message(CW_ONU_BROADCAST, RNG_MSG_DISABLE, {24'd0, 8'd0, swap8(rng_e_serial)});
        end
      end

      JOB_OFFSET, JOB_EVENT: begin
        if (rng_job == JOB_EVENT && !rng_job_stale) begin
          rng_n_delay_clear = rng_job_delay_out;
        end

        if (rng_job == JOB_EVENT && rng_job_stale) begin
          // the end of a delay that a newer one replaced
          rng_n_stale_take = 1'b1;
        end else if (rng_job == JOB_OFFSET && rng_job_state == RNG_OPERATION) begin
          rng_n_entry_we = 1'b1;
          rng_n_entry[RNG_E_MISS_LO+:RNG_MISS_W] = {RNG_MISS_W{1'b0}};
          // The accumulator stays clear through a hold, so an offset taken
          // then is checked alone against the second threshold and a step
          // just after a correction still stops the ONU.
          if (rng_x1_hold_active) begin
            if (rng_x2_over2) begin
              rng_n_state_we = 1'b1;
              rng_n_state = RNG_LOST;
              rng_n_aged_we = 1'b1;
              rng_n_msg = 1'b1;
              rng_n_stopped = 1'b1;
            end
          end else begin
            rng_n_entry[RNG_E_HOLD] = 1'b0;
            if (rng_x2_stop) begin
              rng_n_state_we = 1'b1;
              rng_n_state = RNG_LOST;
              rng_n_aged_we = 1'b1;
              rng_n_msg = 1'b1;
              rng_n_stopped = 1'b1;
            end else if (rng_x2_over1 && rng_delays_room) begin
              rng_n_entry[RNG_E_EQD_LO+:RNG_EQD_W] = rng_x2_eqd_corrected;
              rng_n_entry[RNG_E_ACC_LO+:RNG_ACC_W] = {RNG_ACC_W{1'b0}};
              rng_n_entry[RNG_E_HOLD] = 1'b1;
              rng_n_entry[RNG_E_STAMP_LO+:RNG_STAMP_W] = rng_frame_count;
              rng_n_msg = 1'b1;
              rng_n_msg_data =
                  message(rng_job_onu, RNG_MSG_EQD, {64'd0, swap4(rng_x2_eqd_corrected)});
              rng_n_corrected = 1'b1;
            end else begin
              rng_n_entry[RNG_E_ACC_LO+:RNG_ACC_W] = rng_x1_acc;
            end
          end
        end else if (rng_job == JOB_EVENT && rng_job_delay_out &&
                     rng_job_state == RNG_OPERATION) begin
          // the hold runs from the last transmission of an acknowledged delay
          rng_n_entry_we = 1'b1;
          rng_n_entry[RNG_E_HOLD] = 1'b1;
          if (rng_job_event == RNG_EV_ACKED) begin
            rng_n_entry[RNG_E_STAMP_LO+:RNG_STAMP_W] = rng_event_frame;
          end else begin
            rng_n_entry[RNG_E_STAMP_LO+:RNG_STAMP_W] = rng_frame_count;
            rng_n_msg = 1'b1;
            rng_n_msg_data = message(rng_job_onu, RNG_MSG_EQD, {64'd0, swap4(rng_e_eqd)});
          end
        end else if (rng_job == JOB_EVENT && rng_job_delay_out && rng_ctx_here &&
                     rng_job_event != RNG_EV_ACKED) begin
          // A lost or refused delay is sent again after RANGE_TIMEOUT, which
          // gives a full queue time to drain.
          rng_n_ctx_set = 1'b1;
          rng_n_ctx = RNG_CTX_WAIT;
          rng_n_ctx_resend = 1'b1;
        end else if (rng_job == JOB_EVENT && rng_job_delay_out && rng_ctx_here) begin
          // the acknowledgment brings the frame of the last transmission
          rng_n_ctx_ack = 1'b1;
        end

        // ranging burst judged
        if (rng_job == JOB_OFFSET && rng_ctx_match && !rng_old_delay) begin
          rng_n_ctx_set = 1'b1;
          if (rng_ctx_acked && !rng_burst_ok) begin
            if (rng_ctx_retries >= rng_retries) begin
              rng_n_state_we = 1'b1;
              rng_n_state = RNG_FREE;
              rng_n_msg = 1'b1;
              rng_n_failed = 1'b1;
            end else begin
              rng_n_ctx   = RNG_CTX_DELAY;
              rng_n_retry = 1'b1;
            end
          end else if (rng_x1_offset_small) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_OPERATION;
            rng_n_entry_we = 1'b1;
            rng_n_entry[RNG_E_ACC_LO+:RNG_ACC_W] = {RNG_ACC_W{1'b0}};
            rng_n_entry[RNG_E_MISS_LO+:RNG_MISS_W] = {RNG_MISS_W{1'b0}};
            rng_n_entry[RNG_E_HOLD] = 1'b0;
            rng_n_ranged = 1'b1;
          end else if (rng_x1_eqd_less_offset[RNG_RTT_W-1] || rng_ctx_retries >= rng_retries) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_FREE;
            rng_n_msg = 1'b1;
            rng_n_failed = 1'b1;
          end else begin
            rng_n_entry_we = 1'b1;
            rng_n_entry[RNG_E_EQD_LO+:RNG_EQD_W] = rng_x1_eqd_less_offset[RNG_EQD_W-1:0];
            rng_n_msg = 1'b1;
            rng_n_msg_data = message(rng_job_onu, RNG_MSG_EQD,
                                     {64'd0, swap4(rng_x1_eqd_less_offset[RNG_EQD_W-1:0])});
            rng_n_ctx = RNG_CTX_DELAY;
            rng_n_ctx_new_delay = 1'b1;
            rng_n_ctx_store = 1'b1;
            rng_n_retry = 1'b1;
          end
        end
      end

      JOB_MISS: begin
        if (rng_job_state == RNG_OPERATION) begin
          rng_n_entry_we = 1'b1;
          rng_n_entry[RNG_E_MISS_LO+:RNG_MISS_W] = rng_x1_miss;
          if (rng_x1_lob) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_LOST;
            rng_n_alarm_we = 1'b1;
            rng_n_alarm = 1'b1;
            rng_n_aged_we = 1'b1;
            rng_n_msg = 1'b1;
            rng_n_lob = 1'b1;
          end
        end
      end

      JOB_ASSIGN: begin
        if (rng_job_state == RNG_DISCOVERED) begin
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_RANGING;
          rng_n_msg = 1'b1;
          rng_n_msg_data = message(rng_job_onu, RNG_MSG_EQD, {64'd0, swap4(rng_e_eqd)});
          rng_n_ctx_set = 1'b1;
          rng_n_ctx = RNG_CTX_DELAY;
          rng_n_ctx_start = 1'b1;
          rng_n_ctx_new_delay = 1'b1;
        end
      end

      JOB_TIMEOUT: begin
        rng_n_ctx_set = 1'b1;
        if (rng_ctx_retries < rng_retries && rng_ctx_resend) begin
          rng_n_msg = 1'b1;
          rng_n_msg_data = message(rng_job_onu, RNG_MSG_EQD, {64'd0, swap4(rng_e_eqd)});
          rng_n_ctx = RNG_CTX_DELAY;
          rng_n_ctx_new_delay = 1'b1;
          rng_n_retry = 1'b1;
        end else if (rng_ctx_retries < rng_retries) begin
          rng_n_ctx   = RNG_CTX_REQUEST;
          rng_n_retry = 1'b1;
        end else begin
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_FREE;
          rng_n_msg = 1'b1;
          rng_n_failed = 1'b1;
        end
      end

      JOB_DISCOVERY: begin
        if (rng_job_cand && rng_job_state != RNG_FREE && rng_x1_serial_eq) begin
          // an ONU already known is never given a second ID
          rng_n_take  = 1'b1;
          rng_n_known = 1'b1;
          case (rng_job_state)
            RNG_DISCOVERED, RNG_RANGING: begin
              rng_n_msg = 1'b1;
              rng_n_msg_data = message(CW_ONU_BROADCAST, RNG_MSG_ASSIGN,
                                       {24'd0, rng_job_onu, swap8(rng_res_serial)});
              rng_n_assign = 1'b1;
            end
            RNG_OPERATION: begin
              rng_n_state_we = 1'b1;
              rng_n_state = RNG_LOST;
              rng_n_aged_we = 1'b1;
              rng_n_msg = 1'b1;
            end
            RNG_DISABLED: begin
              rng_n_msg = 1'b1;
              rng_n_msg_data =
                  message(CW_ONU_BROADCAST, RNG_MSG_DISABLE, {24'd0, 8'd1, swap8(rng_res_serial)});
              rng_n_assign = 1'b1;
            end
            default: ;
          endcase
        end else if (rng_job_cand) begin
          rng_n_check = 1'b1;
        end else if (rng_free_valid && rng_dq_ready) begin
          rng_n_take = 1'b1;
          rng_n_onu = rng_free_id;
          rng_n_entry_we = 1'b1;
          rng_n_entry = {
            {RNG_STAMP_W{1'b0}},
            1'b0,
            rng_res_rate,
            {RNG_MISS_W{1'b0}},
            {RNG_ACC_W{1'b0}},
            rng_res_eqd,
            rng_res_serial
          };
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_DISCOVERED;
          rng_n_msg = 1'b1;
          rng_n_msg_data = message(CW_ONU_BROADCAST, RNG_MSG_ASSIGN,
                                   {24'd0, rng_free_id, swap8(rng_res_serial)});
          rng_n_dq_push = 1'b1;
          rng_n_assign = 1'b1;
          rng_n_fold = 1'b1;
          rng_n_responses = 1'b1;
        end else begin
          rng_n_take = 1'b1;
          rng_n_job_drop = 1'b1;
        end
      end

      JOB_SWEEP: begin
        if (rng_job_state == RNG_LOST) begin
          rng_n_aged_we = 1'b1;
          rng_n_aged = !rng_job_aged;
          if (rng_job_aged) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_FREE;
            rng_n_alarm_we = 1'b1;
          end
        end
      end

      JOB_QUIET: begin
        rng_n_msg = 1'b1;
        rng_n_msg_data = message(CW_ONU_BROADCAST, RNG_MSG_PARAMS, {88'd0, 6'd0, cfg_teqd});
        rng_n_quiet = 1'b1;
      end

      default: ;
    endcase
  end

endmodule
