// Frame-counted work of the sequencer: the frame count, the lost-ONU sweep,
// the quiet window requests and the budget of assign messages per frame.
module cw_rng_quiet #(
    parameter ONU_COUNT = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rng_enable,
    input  wire        rng_discovery,
    input  wire [15:0] rng_quiet_period,
    input  wire [ 1:0] rng_quiet_mode,
    input  wire [17:0] rng_quiet_length,
    input  wire        rng_frame_tick,
    input  wire        bwa_quiet_ack,
    input  wire        rng_sweep_start,
    input  wire        rng_sweep_done,
    input  wire        rng_quiet_start,
    input  wire        rng_quiet_busy,
    input  wire        rng_quiet_sent,
    input  wire        rng_assign_sent,
    output reg  [ 7:0] rng_frame_count,
    output reg         rng_sweep_due,
    output reg  [ 7:0] rng_sweep_onu,
    output reg         rng_quiet_due,
    output reg         rng_quiet_req,
    output reg         rng_quiet_rate,
    output wire [17:0] rng_quiet_units,
    output reg         rng_count_quiet,
    output wire        rng_assign_room
);

  `include "cw_rng.vh"

  localparam integer ONU_LAST_INT = ONU_COUNT - 1;
  localparam [7:0] ONU_LAST = ONU_LAST_INT[7:0];

  reg [RNG_PERIOD_W-1:0] rng_quiet_count;
  reg                    rng_quiet_wait;
  reg [             1:0] rng_quiet_lead;
  reg                    rng_quiet_next;
  reg [             1:0] rng_assign_count;

  // The message engine keeps only a few broadcasts between two sweeps, so
  // at most two assign messages are handed over per frame.
  assign rng_assign_room = (rng_assign_count < RNG_ASSIGNS_PER_FRAME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_assign_count <= 2'd0;
    end else if (rng_frame_tick) begin
      rng_assign_count <= 2'd0;
    end else if (rng_assign_sent) begin
      rng_assign_count <= rng_assign_count + 1'b1;
    end
  end

  assign rng_quiet_units = rng_quiet_length;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_frame_count <= 8'd0;
      rng_sweep_due   <= 1'b0;
      rng_sweep_onu   <= 8'd0;
      rng_quiet_count <= {RNG_PERIOD_W{1'b0}};
      rng_quiet_due   <= 1'b0;
      rng_quiet_wait  <= 1'b0;
      rng_quiet_lead  <= 2'd0;
      rng_quiet_req   <= 1'b0;
      rng_quiet_rate  <= 1'b0;
      rng_quiet_next  <= 1'b0;
      rng_count_quiet <= 1'b0;
    end else begin
      rng_count_quiet <= rng_quiet_req && bwa_quiet_ack;
      if (rng_frame_tick) begin
        rng_frame_count <= rng_frame_count + 1'b1;
      end

      // sweep
      if (rng_sweep_start) begin
        rng_sweep_due <= 1'b0;
      end else if (rng_frame_tick && rng_enable) begin
        rng_sweep_due <= 1'b1;
      end
      if (rng_sweep_done) begin
        rng_sweep_onu <= (rng_sweep_onu == ONU_LAST) ? 8'd0 : rng_sweep_onu + 1'b1;
      end

      // quiet period
      if (!(rng_enable && rng_discovery)) begin
        rng_quiet_count <= {RNG_PERIOD_W{1'b0}};
      end else if (rng_frame_tick) begin
        if (rng_quiet_count == {RNG_PERIOD_W{1'b0}}) begin
          rng_quiet_count <= ((rng_quiet_period < RNG_PERIOD_MIN) ? RNG_PERIOD_MIN : rng_quiet_period) - 1'b1;
          if (!rng_quiet_req && !rng_quiet_wait && !rng_quiet_busy) begin
            rng_quiet_due <= 1'b1;
          end
        end else begin
          rng_quiet_count <= rng_quiet_count - 1'b1;
        end
      end
      if (rng_quiet_start) begin
        rng_quiet_due <= 1'b0;
      end

      // The request waits three frame syncs after the parameters message, so
      // that the message is on the line ahead of the window's first map.
      if (rng_quiet_sent) begin
        rng_quiet_wait <= 1'b1;
        rng_quiet_lead <= RNG_QUIET_LEAD;
      end else if (!(rng_enable && rng_discovery)) begin
        rng_quiet_wait <= 1'b0;
      end else if (rng_quiet_wait && rng_frame_tick) begin
        rng_quiet_lead <= rng_quiet_lead - 1'b1;
        if (rng_quiet_lead == 2'd1) begin
          rng_quiet_wait <= 1'b0;
          rng_quiet_req  <= 1'b1;
          rng_quiet_rate <= rng_quiet_mode[1] ? rng_quiet_next : rng_quiet_mode[0];
          rng_quiet_next <= rng_quiet_mode[1] && !rng_quiet_next;
        end
      end
      if (bwa_quiet_ack) begin
        rng_quiet_req <= 1'b0;
      end
    end
  end

endmodule
