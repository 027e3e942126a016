// Message sweep: started by each frame sync, or at the end of the previous
// sweep when a sync came during it. It alternates a broadcast step with a
// step for the next ONU, from a start that moves on by one at each sync.
module cw_msg_sweep #(
    parameter ONU_COUNT = 128,
    parameter QUEUE_W   = $clog2(ONU_COUNT + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               msg_init_done,
    input  wire               dsf_sync,
    input  wire [        7:0] msg_frame,
    input  wire               issue_sweep,
    output reg                sweep_active,
    output wire [QUEUE_W-1:0] sweep_queue,
    output reg  [        7:0] sweep_frame
);

  localparam [QUEUE_W-1:0] QUEUE_BCAST = ONU_COUNT[QUEUE_W-1:0];
  localparam [QUEUE_W-1:0] QUEUE_LAST = ONU_COUNT[QUEUE_W-1:0] - 1'b1;

  reg  [QUEUE_W-1:0] sweep_rotate;
  reg  [QUEUE_W-1:0] sweep_next_start;
  reg  [        7:0] sweep_next_frame;
  reg                sweep_pending;
  reg                sweep_bcast;
  reg  [QUEUE_W-1:0] sweep_onu;
  reg  [QUEUE_W-1:0] sweep_left;
  wire               sweep_sync;

  assign sweep_sync  = dsf_sync && msg_init_done;
  assign sweep_queue = sweep_bcast ? QUEUE_BCAST : sweep_onu;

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
      if (sweep_sync) begin
        sweep_pending <= 1'b1;
        sweep_next_start <= sweep_rotate;
        sweep_next_frame <= msg_frame;
        sweep_rotate <= (sweep_rotate == QUEUE_LAST) ? {QUEUE_W{1'b0}} : sweep_rotate + 1'b1;
      end

      if (!sweep_active && sweep_pending && !sweep_sync) begin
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

endmodule
