// Allocation pipeline of the demand and grant passes. It takes one allocation
// every two cycles from the class engine, registers its table, demand and
// profile reads, and works out the refreshed demand, the assured grant and
// the wanted share. Two wait stages cover the report bank, which takes the
// crossing grants off a report before the refresh sees it.
module cw_bwa_demand #(
    parameter ALLOC_COUNT = 1024,
    parameter ONU_COUNT = 128,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // control and settings of the map
    input wire        dmd_abort,
    input wire        dmd_grant_mode,
    input wire [ 7:0] dmd_age_limit,
    input wire [ 7:0] dmd_poll_period,
    input wire [15:0] dmd_quantum,

    // allocation issued, reads answered in the next cycle
    input wire                dmd_issue,
    input wire [ALLOC_AW-1:0] dmd_alloc,
    input wire [  ONU_AW-1:0] dmd_onu,
    input wire                dmd_new_onu,
    input wire [        13:0] dmd_entry_a0,
    input wire [        31:0] dmd_entry_rates,
    input wire [         7:0] dmd_entry_weight,
    input wire [        63:0] dmd_demand,
    input wire [        21:0] dmd_profile,

    // report less the crossing grants, four cycles after the issue
    input wire [23:0] dmd_report,
    input wire        dmd_fresh,

    // allocations in flight ahead of stage 3
    output wire dmd_busy,

    // stage 3
    output reg                issue_s3,
    output reg [ALLOC_AW-1:0] alloc_s3,
    output reg [  ONU_AW-1:0] onu_s3,
    output reg                new_onu_s3,
    output reg [        23:0] demand_s3,
    output reg [        15:0] credit_s3,
    output reg [         7:0] age_s3,
    output reg [         7:0] poll_s3,
    output reg [        15:0] assured_s3,
    output reg [        15:0] want_s3,
    output reg                polled_s3,
    output reg [        15:0] max_rate_s3,
    output reg [        23:0] credit_gain_s3,
    output reg                rate_s3,
    output reg [        11:0] overhead_s3,
    output reg [        15:0] share_wish_s3
);

  `include "cw_bwa_defs.vh"

  // reads registered as they arrive, then held for the report
  reg                    issue_read;
  reg                    issue_wait;
  reg                    issue_hold;
  reg  [   ALLOC_AW-1:0] alloc_read;
  reg  [     ONU_AW-1:0] onu_read;
  reg                    new_onu_read;
  reg  [   ALLOC_AW-1:0] alloc_r;
  reg  [     ONU_AW-1:0] onu_r;
  reg                    new_onu_r;
  reg  [           13:0] entry_a0_r;
  reg  [           31:0] entry_rates_r;
  reg  [            7:0] entry_weight_r;
  reg  [           63:0] rep_demand_r;
  reg                    profile_rate_r;
  reg  [BWA_P_OVH_W-1:0] profile_overhead_r;

  // stage 2 and its second half
  reg                    issue_s2;
  reg  [   ALLOC_AW-1:0] alloc_s2;
  reg  [     ONU_AW-1:0] onu_s2;
  reg                    new_onu_s2;
  reg  [           13:0] entry_a0_s2;
  reg  [           31:0] entry_rates_s2;
  reg  [            7:0] entry_weight_s2;
  reg  [           63:0] rep_demand_s2;
  reg                    profile_rate_s2;
  reg  [BWA_P_OVH_W-1:0] profile_overhead_s2;
  reg                    issue_s2b;
  reg  [   ALLOC_AW-1:0] alloc_s2b;
  reg  [     ONU_AW-1:0] onu_s2b;
  reg                    new_onu_s2b;
  reg  [            1:0] class_s2b;
  reg  [           23:0] demand_used_s2b;
  reg  [           15:0] credit_held_s2b;
  reg  [            7:0] age_next_s2b;
  reg  [            7:0] poll_next_s2b;
  reg  [           15:0] assured_s2b;
  reg  [           15:0] max_rate_s2b;
  reg  [            7:0] weight_s2b;
  reg                    profile_rate_s2b;
  reg  [BWA_P_OVH_W-1:0] profile_overhead_s2b;
  wire [           23:0] rep_report_s2;
  wire                   rep_fresh_s2;
  wire [            1:0] class_s2;
  wire [           15:0] assured_rate_s2;
  wire [           15:0] max_rate_s2;
  wire                   refresh_s2;
  wire [            7:0] age_next_s2;
  wire [           23:0] demand_next_s2;
  wire [           23:0] demand_held_s2;
  wire [           15:0] credit_held_s2;
  wire [            7:0] poll_held_s2;
  wire [            7:0] age_held_s2;
  wire [            7:0] poll_next_s2;
  wire [           23:0] demand_used_s2;
  wire [           15:0] assured_s2;
  wire [           23:0] rest_s2b;
  wire [           15:0] headroom_s2b;
  wire [           15:0] want_s2b;
  wire                   polled_s2b;
  wire [           15:0] share_wish_s2b;

  // only the class of the entry is read, and the demand table's spare byte
  // is written as 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_entry = ^{entry_a0_s2[13], entry_a0_s2[10:0], rep_demand_s2[63:56]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign dmd_busy = issue_read || issue_wait || issue_hold || issue_s2 || issue_s2b;
  assign rep_report_s2 = dmd_report;
  assign rep_fresh_s2 = dmd_fresh;

  // stage 2: demand refresh, assured grant and wanted share
  assign class_s2 = entry_a0_s2[BWA_A0_CLASS_LO+:2];
  assign assured_rate_s2 = (class_s2 == BWA_CLASS_BEST_EFFORT) ? 16'd0 : entry_rates_s2[15:0];
  assign max_rate_s2 = entry_rates_s2[31:16];
  assign demand_held_s2 = rep_demand_s2[BWA_M_DEMAND_LO+:24];
  assign credit_held_s2 = rep_demand_s2[BWA_M_CREDIT_LO+:16];
  assign age_held_s2 = rep_demand_s2[BWA_M_AGE_LO+:8];
  assign poll_held_s2 = rep_demand_s2[BWA_M_POLL_LO+:8];
  assign refresh_s2 = !dmd_grant_mode && rep_fresh_s2;
  assign age_next_s2 = refresh_s2 ? 8'd0 : dmd_grant_mode ? age_held_s2 :
      (age_held_s2 == 8'hff) ? 8'hff : age_held_s2 + 1'b1;
  assign demand_next_s2 = refresh_s2 ? rep_report_s2 :
      ((dmd_age_limit != 8'd0) && (age_next_s2 >= dmd_age_limit)) ? 24'd0 : demand_held_s2;
  assign demand_used_s2 = dmd_grant_mode ? demand_held_s2 : demand_next_s2;
  assign poll_next_s2 = (dmd_grant_mode || (poll_held_s2 == 8'hff)) ? poll_held_s2 : poll_held_s2 + 1'b1;
  assign assured_s2 = (demand_used_s2 < {8'd0, assured_rate_s2}) ? demand_used_s2[15:0] :
      assured_rate_s2;
  // The wanted share is worked out in a second cycle of stage 2, from the
  // assured grant registered at its end.
  assign rest_s2b = demand_used_s2b - {8'd0, assured_s2b};
  assign headroom_s2b = (max_rate_s2b > assured_s2b) ? max_rate_s2b - assured_s2b : 16'd0;
  assign want_s2b = (class_s2b == BWA_CLASS_ASSURED) ? 16'd0 :
      (rest_s2b < {8'd0, headroom_s2b}) ? rest_s2b[15:0] : headroom_s2b;
  assign polled_s2b = (demand_used_s2b == 24'd0) && (dmd_poll_period != 8'd0) &&
      (poll_next_s2b >= dmd_poll_period);
  assign share_wish_s2b = (want_s2b < credit_held_s2b) ? want_s2b : credit_held_s2b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_read <= 1'b0;
      issue_wait <= 1'b0;
      issue_hold <= 1'b0;
      issue_s2 <= 1'b0;
      issue_s2b <= 1'b0;
      issue_s3 <= 1'b0;
      alloc_read <= {ALLOC_AW{1'b0}};
      onu_read <= {ONU_AW{1'b0}};
      new_onu_read <= 1'b0;
      alloc_r <= {ALLOC_AW{1'b0}};
      onu_r <= {ONU_AW{1'b0}};
      new_onu_r <= 1'b0;
      entry_a0_r <= 14'd0;
      entry_rates_r <= 32'd0;
      entry_weight_r <= 8'd0;
      rep_demand_r <= 64'd0;
      profile_rate_r <= 1'b0;
      profile_overhead_r <= {BWA_P_OVH_W{1'b0}};
      alloc_s2 <= {ALLOC_AW{1'b0}};
      onu_s2 <= {ONU_AW{1'b0}};
      new_onu_s2 <= 1'b0;
      entry_a0_s2 <= 14'd0;
      entry_rates_s2 <= 32'd0;
      entry_weight_s2 <= 8'd0;
      rep_demand_s2 <= 64'd0;
      profile_rate_s2 <= 1'b0;
      profile_overhead_s2 <= {BWA_P_OVH_W{1'b0}};
      alloc_s2b <= {ALLOC_AW{1'b0}};
      onu_s2b <= {ONU_AW{1'b0}};
      new_onu_s2b <= 1'b0;
      class_s2b <= 2'd0;
      demand_used_s2b <= 24'd0;
      credit_held_s2b <= 16'd0;
      age_next_s2b <= 8'd0;
      poll_next_s2b <= 8'd0;
      assured_s2b <= 16'd0;
      max_rate_s2b <= 16'd0;
      weight_s2b <= 8'd0;
      profile_rate_s2b <= 1'b0;
      profile_overhead_s2b <= {BWA_P_OVH_W{1'b0}};
      alloc_s3 <= {ALLOC_AW{1'b0}};
      onu_s3 <= {ONU_AW{1'b0}};
      new_onu_s3 <= 1'b0;
      demand_s3 <= 24'd0;
      credit_s3 <= 16'd0;
      age_s3 <= 8'd0;
      poll_s3 <= 8'd0;
      assured_s3 <= 16'd0;
      want_s3 <= 16'd0;
      polled_s3 <= 1'b0;
      max_rate_s3 <= 16'd0;
      credit_gain_s3 <= 24'd0;
      rate_s3 <= 1'b0;
      overhead_s3 <= 12'd0;
      share_wish_s3 <= 16'd0;
    end else begin
      issue_read <= dmd_issue && !dmd_abort;
      issue_wait <= issue_read && !dmd_abort;
      issue_hold <= issue_wait && !dmd_abort;
      issue_s2 <= issue_hold && !dmd_abort;
      issue_s2b <= issue_s2 && !dmd_abort;
      issue_s3 <= issue_s2b && !dmd_abort;
      if (dmd_issue) begin
        alloc_read   <= dmd_alloc;
        onu_read     <= dmd_onu;
        new_onu_read <= dmd_new_onu;
      end

      // The stage-1 reads are registered as they arrive, because the RAMs'
      // outputs come late in the cycle, and the demand table's read port
      // goes to software in the next cycle.
      if (issue_read) begin
        alloc_r <= alloc_read;
        onu_r <= onu_read;
        new_onu_r <= new_onu_read;
        entry_a0_r <= dmd_entry_a0;
        entry_rates_r <= dmd_entry_rates;
        entry_weight_r <= dmd_entry_weight;
        rep_demand_r <= dmd_demand;
        profile_rate_r <= dmd_profile[BWA_P_RATE];
        profile_overhead_r <= dmd_profile[BWA_P_OVH_LO+:BWA_P_OVH_W];
      end

      // held over the report's last two stages
      if (issue_hold) begin
        alloc_s2 <= alloc_r;
        onu_s2 <= onu_r;
        new_onu_s2 <= new_onu_r;
        entry_a0_s2 <= entry_a0_r;
        entry_rates_s2 <= entry_rates_r;
        entry_weight_s2 <= entry_weight_r;
        rep_demand_s2 <= rep_demand_r;
        profile_rate_s2 <= profile_rate_r;
        profile_overhead_s2 <= profile_overhead_r;
      end

      // first and second half of stage 2
      if (issue_s2) begin
        alloc_s2b <= alloc_s2;
        onu_s2b <= onu_s2;
        new_onu_s2b <= new_onu_s2;
        class_s2b <= class_s2;
        demand_used_s2b <= demand_used_s2;
        credit_held_s2b <= credit_held_s2;
        age_next_s2b <= age_next_s2;
        poll_next_s2b <= poll_next_s2;
        assured_s2b <= assured_s2;
        max_rate_s2b <= max_rate_s2;
        weight_s2b <= entry_weight_s2;
        profile_rate_s2b <= profile_rate_s2;
        profile_overhead_s2b <= profile_overhead_s2;
      end

      // stage 2 to stage 3
      if (issue_s2b) begin
        alloc_s3 <= alloc_s2b;
        onu_s3 <= onu_s2b;
        new_onu_s3 <= new_onu_s2b;
        demand_s3 <= demand_used_s2b;
        credit_s3 <= credit_held_s2b;
        age_s3 <= age_next_s2b;
        poll_s3 <= poll_next_s2b;
        assured_s3 <= assured_s2b;
        want_s3 <= want_s2b;
        polled_s3 <= polled_s2b;
        max_rate_s3 <= max_rate_s2b;
        credit_gain_s3 <= {16'd0, weight_s2b} * {8'd0, dmd_quantum};
        share_wish_s3 <= dmd_grant_mode ? share_wish_s2b : 16'd0;
        if (!dmd_grant_mode && new_onu_s2b) begin
          rate_s3 <= profile_rate_s2b;
          overhead_s3 <= profile_overhead_s2b;
        end
      end
    end
  end

endmodule
