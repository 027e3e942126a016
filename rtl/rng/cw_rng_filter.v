// First two compute stages of the sequencer: the drift filter, the ranging
// correction, the hold and the missing burst count, then the drift against
// both thresholds and the corrected delay.
module cw_rng_filter (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rng_ex1,
    input  wire [129:0] rng_entry,
    input  wire [ 15:0] rng_job_offset,
    input  wire         rng_job_delay_out,
    input  wire [ 63:0] rng_res_serial,
    input  wire [  7:0] rng_frame_count,
    input  wire [ 15:0] rng_threshold1,
    input  wire [ 15:0] rng_threshold2,
    input  wire [  3:0] rng_hold,
    input  wire [  3:0] rng_lob_count,
    output reg  [ 19:0] rng_x1_acc,
    output reg  [ 33:0] rng_x1_eqd_less_offset,
    output reg          rng_x1_hold_active,
    output reg          rng_x1_offset_small,
    output reg  [  3:0] rng_x1_miss,
    output reg          rng_x1_lob,
    output reg          rng_x1_serial_eq,
    output reg  [ 31:0] rng_x2_eqd_corrected,
    output reg          rng_x2_over1,
    output reg          rng_x2_over2,
    output reg          rng_x2_stop
);

  `include "cw_rng.vh"

  wire signed [   RNG_ACC_W-1:0] rng_acc_old;
  wire signed [   RNG_ACC_W-1:0] rng_acc_offset;
  wire signed [   RNG_ACC_W-1:0] rng_acc_now;
  wire signed [            15:0] rng_offset;
  wire        [RNG_SERIAL_W-1:0] rng_e_serial;
  wire        [   RNG_EQD_W-1:0] rng_e_eqd;
  wire        [  RNG_MISS_W-1:0] rng_e_miss;
  wire                           rng_e_hold;
  wire        [ RNG_STAMP_W-1:0] rng_e_stamp;
  wire        [ RNG_STAMP_W-1:0] rng_stamp_age;
  wire        [  RNG_MISS_W-1:0] rng_lob_limit;
  reg signed  [            16:0] rng_thr1_low;
  reg signed  [            16:0] rng_thr2_low;
  wire signed [   RNG_ACC_W-1:0] rng_drift;
  wire signed [   RNG_RTT_W-1:0] rng_eqd_corrected;
  wire                           rng_over1;
  wire                           rng_over2;

  assign rng_e_serial = rng_entry[RNG_E_SERIAL_LO+:RNG_SERIAL_W];
  assign rng_e_eqd = rng_entry[RNG_E_EQD_LO+:RNG_EQD_W];
  assign rng_e_miss = rng_entry[RNG_E_MISS_LO+:RNG_MISS_W];
  assign rng_e_hold = rng_entry[RNG_E_HOLD];
  assign rng_e_stamp = rng_entry[RNG_E_STAMP_LO+:RNG_STAMP_W];
  assign rng_acc_old = rng_entry[RNG_E_ACC_LO+:RNG_ACC_W];
  assign rng_offset = rng_job_offset;
  assign rng_acc_offset = {{(RNG_ACC_W - 16) {rng_offset[15]}}, rng_offset};
  assign rng_stamp_age = rng_frame_count - rng_e_stamp;
  assign rng_lob_limit = (rng_lob_count == 4'd0) ? 4'd1 : rng_lob_count;

  // thresholds as negative bounds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_thr1_low <= 17'sd0;
      rng_thr2_low <= 17'sd0;
    end else begin
      rng_thr1_low <= -$signed({1'b0, rng_threshold1});
      rng_thr2_low <= -$signed({1'b0, rng_threshold2});
    end
  end

  // compute stage 1: filter, ranging correction, hold, missing count
  // The two wide sums and stage 2 load every cycle rather than on their
  // phase, because the enable decode otherwise lands in front of the carry
  // chains. Their inputs hold still from the data phase to the write.
  assign rng_acc_now = rng_acc_old - (rng_acc_old >>> 3) + rng_acc_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_x1_acc <= {RNG_ACC_W{1'b0}};
      rng_x1_eqd_less_offset <= {RNG_RTT_W{1'b0}};
    end else begin
      rng_x1_acc <= rng_acc_now;
      rng_x1_eqd_less_offset <= $signed(
          {2'b00, rng_e_eqd}
      ) - {{(RNG_RTT_W - 16) {rng_offset[15]}}, rng_offset};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_x1_hold_active <= 1'b0;
      rng_x1_offset_small <= 1'b0;
      rng_x1_miss <= {RNG_MISS_W{1'b0}};
      rng_x1_lob <= 1'b0;
      rng_x1_serial_eq <= 1'b0;
    end else if (rng_ex1) begin
      // a correction holds offsets until its delay is acknowledged and
      // DRIFT_HOLD frames have passed since its last transmission
      rng_x1_hold_active <= rng_job_delay_out || (rng_e_hold && (rng_stamp_age < {4'd0, rng_hold}));
      rng_x1_serial_eq <= (rng_e_serial == rng_res_serial);
      rng_x1_offset_small <= ($signed(
          {rng_offset[15], rng_offset}
      ) <= $signed(
          {1'b0, rng_threshold1}
      )) && ($signed(
          {rng_offset[15], rng_offset}
      ) >= rng_thr1_low);
      rng_x1_miss <= (rng_e_miss == 4'hf) ? 4'hf : rng_e_miss + 1'b1;
      rng_x1_lob <= (rng_e_miss == 4'hf) || (rng_e_miss + 1'b1 >= rng_lob_limit);
    end
  end

  // compute stage 2: drift against the thresholds
  assign rng_drift = $signed(rng_x1_acc) >>> 3;
  assign rng_eqd_corrected = $signed(
      {2'b00, rng_e_eqd}
  ) - {{(RNG_RTT_W - RNG_ACC_W) {rng_drift[RNG_ACC_W-1]}}, rng_drift};
  assign rng_over2 = (rng_drift > $signed(
      {4'd0, rng_threshold2}
  )) || (rng_drift < $signed(
      {{(RNG_ACC_W - 17) {rng_thr2_low[16]}}, rng_thr2_low}
  ));
  assign rng_over1 = (rng_drift > $signed(
      {4'd0, rng_threshold1}
  )) || (rng_drift < $signed(
      {{(RNG_ACC_W - 17) {rng_thr1_low[16]}}, rng_thr1_low}
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_x2_eqd_corrected <= {RNG_EQD_W{1'b0}};
      rng_x2_over1 <= 1'b0;
      rng_x2_over2 <= 1'b0;
      rng_x2_stop <= 1'b0;
    end else begin
      rng_x2_eqd_corrected <= rng_eqd_corrected[RNG_EQD_W-1:0];
      rng_x2_over1 <= rng_over1;
      rng_x2_over2 <= rng_over2;
      rng_x2_stop <= rng_over2 || (rng_over1 && rng_eqd_corrected[RNG_RTT_W-1]);
    end
  end

endmodule
