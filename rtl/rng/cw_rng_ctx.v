// Ranging context: the one ONU being ranged, its grant request and timers.
// After a new delay message the context waits for the message engine to put
// it on the line, counts RANGE_DELAY frame syncs from there, asks for the
// grant and counts RANGE_TIMEOUT. It also keeps what the sequencer needs to
// judge the ranging burst: whether the delay has been acknowledged, the frame
// of its last transmission, the frame of the request and the offset
// that caused the last correction.
module cw_rng_ctx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rng_enable,
    input  wire        rng_frame_tick,
    input  wire [ 3:0] rng_delay,
    input  wire [ 7:0] rng_timeout,
    input  wire [ 7:0] rng_frame_count,
    input  wire        msg_rng_valid,
    input  wire [ 7:0] msg_rng_onu,
    input  wire [ 1:0] msg_rng_event,
    input  wire        bwa_range_ack,
    input  wire        rng_ctx_write,
    input  wire        rng_ctx_set,
    input  wire [ 2:0] rng_ctx_next,
    input  wire [ 7:0] rng_ctx_next_onu,
    input  wire        rng_ctx_next_rate,
    input  wire        rng_ctx_start,
    input  wire        rng_ctx_new_delay,
    input  wire        rng_ctx_resend_in,
    input  wire        rng_ctx_abort_in,
    input  wire        rng_ctx_retry,
    input  wire        rng_ctx_store,
    input  wire [15:0] rng_ctx_store_offset,
    input  wire        rng_ctx_ack,
    input  wire [ 7:0] rng_ctx_ack_frame,
    output reg  [ 2:0] rng_ctx,
    output reg  [ 7:0] rng_ctx_onu,
    output reg         rng_range_rate,
    output reg  [ 3:0] rng_ctx_retries,
    output reg         rng_ctx_acked,
    output reg  [ 7:0] rng_ctx_last_sent,
    output reg  [ 7:0] rng_ctx_asked,
    output reg         rng_ctx_held,
    output reg         rng_ctx_resend,
    output reg  [15:0] rng_ctx_offset,
    output wire        rng_range_req,
    output wire [ 7:0] rng_range_onu
);

  `include "cw_rng.vh"

  reg  [7:0] rng_ctx_timer;
  reg        rng_ctx_sent;
  reg        rng_ctx_abort;
  wire       rng_sent_here;

  assign rng_range_req = (rng_ctx == RNG_CTX_REQUEST);
  assign rng_range_onu = rng_ctx_onu;
  assign rng_sent_here = msg_rng_valid && (msg_rng_event == RNG_EV_SENT) &&
      (msg_rng_onu == rng_ctx_onu) && (rng_ctx == RNG_CTX_DELAY) && !rng_ctx_sent;

  // state and timers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_ctx <= RNG_CTX_IDLE;
      rng_ctx_onu <= 8'd0;
      rng_range_rate <= 1'b0;
      rng_ctx_timer <= 8'd0;
      rng_ctx_retries <= 4'd0;
      rng_ctx_abort <= 1'b0;
      rng_ctx_sent <= 1'b0;
      rng_ctx_asked <= 8'd0;
      rng_ctx_resend <= 1'b0;
    end else if (rng_ctx_write && rng_ctx_abort_in) begin
      if (rng_ctx == RNG_CTX_REQUEST) begin
        rng_ctx_abort <= 1'b1;
      end else begin
        rng_ctx <= RNG_CTX_IDLE;
      end
    end else if (rng_ctx_write && rng_ctx_set) begin
      rng_ctx <= rng_ctx_next;
      rng_ctx_onu <= rng_ctx_next_onu;
      rng_ctx_timer <= (rng_ctx_next == RNG_CTX_WAIT) ? rng_timeout : {4'd0, rng_delay};
      rng_ctx_resend <= rng_ctx_resend_in;
      rng_ctx_sent <= !rng_ctx_new_delay;
      if (rng_ctx_start) begin
        rng_range_rate  <= rng_ctx_next_rate;
        rng_ctx_retries <= 4'd0;
      end else if (rng_ctx_retry) begin
        rng_ctx_retries <= rng_ctx_retries + 1'b1;
      end
      if (rng_ctx_next == RNG_CTX_REQUEST) begin
        rng_ctx_asked <= rng_frame_count;
      end
    end else begin
      // the delay's first transmission starts the count to the request
      if (rng_sent_here) begin
        rng_ctx_sent  <= 1'b1;
        rng_ctx_timer <= {4'd0, rng_delay};
      end

      if (rng_enable) begin
        case (rng_ctx)
          RNG_CTX_DELAY: begin
            if (rng_ctx_sent && rng_ctx_timer == 8'd0) begin
              rng_ctx <= RNG_CTX_REQUEST;
              rng_ctx_asked <= rng_frame_count;
            end else if (rng_ctx_sent && rng_frame_tick) begin
              rng_ctx_timer <= rng_ctx_timer - 1'b1;
            end
          end
          RNG_CTX_REQUEST: begin
            if (bwa_range_ack) begin
              rng_ctx <= rng_ctx_abort ? RNG_CTX_IDLE : RNG_CTX_WAIT;
              rng_ctx_abort <= 1'b0;
              rng_ctx_timer <= rng_timeout;
            end
          end
          RNG_CTX_WAIT: begin
            if (rng_ctx_timer == 8'd0) begin
              rng_ctx <= RNG_CTX_TIMEOUT;
            end else if (rng_frame_tick) begin
              rng_ctx_timer <= rng_ctx_timer - 1'b1;
            end
          end
          default: ;
        endcase
      end else if (rng_ctx == RNG_CTX_REQUEST && bwa_range_ack) begin
        rng_ctx <= rng_ctx_abort ? RNG_CTX_IDLE : RNG_CTX_WAIT;
        rng_ctx_abort <= 1'b0;
        rng_ctx_timer <= rng_timeout;
      end
    end
  end

  // acknowledgment and a held offset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_ctx_acked <= 1'b0;
      rng_ctx_last_sent <= 8'd0;
      rng_ctx_held <= 1'b0;
      rng_ctx_offset <= 16'd0;
    end else begin
      if (rng_ctx_write && rng_ctx_ack) begin
        rng_ctx_acked <= 1'b1;
        rng_ctx_last_sent <= rng_ctx_ack_frame;
      end
      if (rng_ctx_write && rng_ctx_set && rng_ctx_new_delay) begin
        rng_ctx_acked <= 1'b0;
      end

      // offset of the last correction, for as long as the ONU is ranged
      if (rng_ctx_write && rng_ctx_store) begin
        rng_ctx_held   <= 1'b1;
        rng_ctx_offset <= rng_ctx_store_offset;
      end else if (rng_ctx_write && ((rng_ctx_set && rng_ctx_start) || rng_ctx_abort_in)) begin
        rng_ctx_held <= 1'b0;
      end
    end
  end

endmodule
