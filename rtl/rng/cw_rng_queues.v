// Queues in front of the sequencer: arrival offsets, missing bursts, ONUs
// waiting for ranging, the message engine's events about delay messages, and
// the messages on their way to the engine.
module cw_rng_queues #(
    parameter ONU_COUNT = 128
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rng_enable,
    input  wire         rng_frame_tick,
    input  wire         rng_drift_valid,
    input  wire [  7:0] rng_drift_onu,
    input  wire [ 15:0] rng_drift_offset,
    input  wire         rng_miss_valid,
    input  wire [  7:0] rng_miss_onu,
    input  wire         rng_drift_pop,
    input  wire         rng_miss_pop,
    input  wire         rng_dq_push,
    input  wire [  7:0] rng_dq_push_onu,
    input  wire         rng_dq_pop,
    input  wire         msg_rng_valid,
    input  wire         msg_rng_kind,
    input  wire [  7:0] msg_rng_onu,
    input  wire [  1:0] msg_rng_event,
    input  wire [  3:0] msg_rng_age,
    input  wire         rng_ev_pop,
    input  wire         rng_mq_push,
    input  wire [111:0] rng_mq_push_data,
    input  wire         rng_msg_ready,
    output wire         rng_drift_in,
    output wire         rng_drift_ready,
    output wire         rng_drift_head_valid,
    output wire [ 23:0] rng_drift_head,
    output wire         rng_miss_in,
    output wire         rng_miss_ready,
    output wire         rng_miss_head_valid,
    output wire [  7:0] rng_miss_head,
    output wire         rng_dq_ready,
    output wire         rng_dq_head_valid,
    output wire [  7:0] rng_dq_head,
    output wire         rng_ev_in,
    output wire         rng_ev_ready,
    output wire         rng_ev_head_valid,
    output wire [ 13:0] rng_ev_head,
    output wire         rng_ev_ok,
    output wire         rng_mq_ready,
    output wire [  2:0] rng_mq_count,
    output wire         rng_msg_valid,
    output wire [  7:0] rng_msg_onu,
    output wire [  7:0] rng_msg_type,
    output wire [ 95:0] rng_msg_payload
);

  `include "cw_rng.vh"

  localparam integer ONU_LAST_INT = ONU_COUNT - 1;
  localparam [7:0] ONU_LAST = ONU_LAST_INT[7:0];

  wire                 rng_drift_known;
  wire                 rng_miss_known;
  reg                  rng_ev_token;
  wire [RNG_MSG_W-1:0] rng_mq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          2:0] rng_drift_count;
  wire [          2:0] rng_miss_count;
  wire [          3:0] rng_dq_count;
  wire [          5:0] rng_ev_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // offsets and missing bursts of IDs in this build
  generate
    if (ONU_COUNT >= 256) begin : g_all_ids
      assign rng_drift_known = 1'b1;
      assign rng_miss_known  = 1'b1;
    end else begin : g_some_ids
      assign rng_drift_known = (rng_drift_onu <= ONU_LAST);
      assign rng_miss_known  = (rng_miss_onu <= ONU_LAST);
    end
  endgenerate

  assign rng_drift_in = rng_drift_valid && rng_enable && rng_drift_known;
  assign rng_miss_in  = rng_miss_valid && rng_enable && rng_miss_known;

  cw_fifo #(
      .WIDTH(24),
      .DEPTH(4)
  ) u_drift (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_drift_in),
      .fifo_in_ready (rng_drift_ready),
      .fifo_in_data  ({rng_drift_onu, rng_drift_offset}),
      .fifo_out_valid(rng_drift_head_valid),
      .fifo_out_ready(rng_drift_pop),
      .fifo_out_data (rng_drift_head),
      .fifo_count    (rng_drift_count)
  );

  cw_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_miss (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_miss_in),
      .fifo_in_ready (rng_miss_ready),
      .fifo_in_data  (rng_miss_onu),
      .fifo_out_valid(rng_miss_head_valid),
      .fifo_out_ready(rng_miss_pop),
      .fifo_out_data (rng_miss_head),
      .fifo_count    (rng_miss_count)
  );

  // discovered ONUs waiting for ranging
  cw_fifo #(
      .WIDTH(8),
      .DEPTH(8)
  ) u_discovered (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_dq_push),
      .fifo_in_ready (rng_dq_ready),
      .fifo_in_data  (rng_dq_push_onu),
      .fifo_out_valid(rng_dq_head_valid),
      .fifo_out_ready(rng_dq_pop),
      .fifo_out_data (rng_dq_head),
      .fifo_count    (rng_dq_count)
  );

  // The message engine ends every delay message with one event. At most
  // RNG_DELAYS_MAX ONUs have a delay out, plus the context's replaced delays
  // (one per retry), so 32 entries never fill. First transmissions go
  // straight to the context, and deactivate events to the held IDs, so
  // neither is queued.
  assign rng_ev_in = msg_rng_valid && !msg_rng_kind && (msg_rng_event != RNG_EV_SENT);

  cw_fifo #(
      .WIDTH(RNG_EVENT_W),
      .DEPTH(RNG_EVENTS_MAX)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_ev_in),
      .fifo_in_ready (rng_ev_ready),
      .fifo_in_data  ({msg_rng_onu, msg_rng_event, msg_rng_age}),
      .fifo_out_valid(rng_ev_head_valid),
      .fifo_out_ready(rng_ev_pop),
      .fifo_out_data (rng_ev_head),
      .fifo_count    (rng_ev_count)
  );

  // A failed or refused delay is sent again at once in operation, so at most
  // one such event is taken per frame to keep a full queue from being
  // hammered.
  assign rng_ev_ok = rng_ev_head_valid && (rng_ev_head[5:4] == RNG_EV_ACKED || rng_ev_token);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_ev_token <= 1'b1;
    end else if (rng_frame_tick) begin
      rng_ev_token <= 1'b1;
    end else if (rng_ev_pop && rng_ev_head[5:4] != RNG_EV_ACKED) begin
      rng_ev_token <= 1'b0;
    end
  end

  // messages to the engine
  cw_fifo #(
      .WIDTH(RNG_MSG_W),
      .DEPTH(4)
  ) u_messages (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_mq_push),
      .fifo_in_ready (rng_mq_ready),
      .fifo_in_data  (rng_mq_push_data),
      .fifo_out_valid(rng_msg_valid),
      .fifo_out_ready(rng_msg_ready),
      .fifo_out_data (rng_mq_data),
      .fifo_count    (rng_mq_count)
  );

  assign rng_msg_onu = rng_mq_data[RNG_MSG_W-1-:8];
  assign rng_msg_type = rng_mq_data[RNG_PAYLOAD_W+:8];
  assign rng_msg_payload = rng_mq_data[RNG_PAYLOAD_W-1:0];

endmodule
