// Assured-only bursts of the demand pass. The words of each ONU's burst
// without shares (its assured grants, polls and message slot) are summed as
// the ONU's allocations leave stage 3, and the burst is handed to the length
// unit when the next ONU starts or the pass drains, so that its region can be
// charged to the budget. The words are kept per ONU for the grant pass.
module cw_bwa_charge #(
    parameter ONU_COUNT = 128,
    parameter ONU_AW = $clog2(ONU_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire chg_start,
    input  wire chg_grant_mode,
    input  wire chg_drained,
    output wire chg_busy,

    // ONU state of the map
    input wire [ONU_COUNT-1:0] chg_active,
    input wire [ONU_COUNT-1:0] chg_msg_flags,
    input wire [ONU_COUNT-1:0] chg_has_fixed,

    // allocation at stage 3
    input wire              issue_s3,
    input wire              new_onu_s3,
    input wire [ONU_AW-1:0] onu_s3,
    input wire              rate_s3,
    input wire [      11:0] overhead_s3,
    input wire [      15:0] assured_s3,
    input wire              polled_s3,

    // burst to the length unit
    output wire        chg_len_valid,
    output wire [16:0] chg_len_words,
    output wire        chg_len_rate,
    output wire [11:0] chg_len_overhead,

    // burst words for the grant pass, data in the next cycle
    input  wire              chg_read,
    input  wire [ONU_AW-1:0] chg_read_onu,
    output wire [      16:0] chg_words
);

  `include "cw_bwa_defs.vh"

  reg               sum_valid;
  reg  [ONU_AW-1:0] sum_onu;
  reg               sum_rate;
  reg  [      11:0] sum_overhead;
  reg               sum_any;
  reg  [      17:0] sum_words;
  wire              sum_slot;
  wire [      17:0] sum_total;
  wire [      16:0] sum_length;
  wire              sum_closing;
  wire              assured_taken_s3;
  reg               assured_write;
  reg  [ONU_AW-1:0] assured_waddr;
  reg  [      16:0] assured_wdata;

  assign assured_taken_s3 = (assured_s3 != 16'd0) || polled_s3;
  assign sum_slot = chg_msg_flags[sum_onu] && !chg_has_fixed[sum_onu];
  assign sum_total = sum_words + (sum_slot ? (sum_any ? 18'd7 : 18'd8) : 18'd1);
  assign sum_length = (sum_total > {1'b0, BWA_WORDS_MAX}) ? BWA_WORDS_MAX : sum_total[16:0];
  assign sum_closing = sum_valid && !chg_grant_mode && ((issue_s3 && new_onu_s3) || chg_drained);
  assign chg_busy = sum_valid;

  // The previous ONU's burst is charged when the next ONU starts, or
  // once the pass has drained.
  assign chg_len_valid = sum_closing && chg_active[sum_onu] && (sum_any || sum_slot);
  assign chg_len_words = sum_length;
  assign chg_len_rate = sum_rate;
  assign chg_len_overhead = sum_overhead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_onu <= {ONU_AW{1'b0}};
      sum_rate <= 1'b0;
      sum_overhead <= 12'd0;
      sum_any <= 1'b0;
      sum_words <= 18'd0;
    end else begin
      if (issue_s3 && !chg_grant_mode) begin
        if (new_onu_s3) begin
          sum_valid <= 1'b1;
          sum_onu <= onu_s3;
          sum_rate <= rate_s3;
          sum_overhead <= overhead_s3;
          sum_any <= assured_taken_s3;
          sum_words <= assured_taken_s3 ? {2'd0, assured_s3} + 18'd1 : 18'd0;
        end else if (assured_taken_s3) begin
          sum_any <= 1'b1;
          sum_words <= (sum_words + {2'd0, assured_s3} + 18'd1 > {1'b0, BWA_WORDS_MAX}) ?
              {1'b0, BWA_WORDS_MAX} : sum_words + {2'd0, assured_s3} + 18'd1;
        end
      end
      if (sum_closing && !(issue_s3 && new_onu_s3)) begin
        sum_valid <= 1'b0;
      end
      if (chg_start) begin
        sum_valid <= 1'b0;
      end
    end
  end

  // The assured-only burst length is written a cycle after the demand pass
  // closes the ONU, to keep the slot lookup and the sum off the RAM's input
  // setup. The grant pass reads it many cycles later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assured_write <= 1'b0;
      assured_waddr <= {ONU_AW{1'b0}};
      assured_wdata <= 17'd0;
    end else begin
      assured_write <= sum_closing;
      assured_waddr <= sum_onu;
      assured_wdata <= sum_length;
    end
  end

  cw_ram_1r1w #(
      .WIDTH(17),
      .DEPTH(ONU_COUNT)
  ) u_assured (
      .clk      (clk),
      .ram_read (chg_read),
      .ram_raddr(chg_read_onu),
      .ram_rdata(chg_words),
      .ram_write(assured_write),
      .ram_waddr(assured_waddr),
      .ram_wdata(assured_wdata)
  );

endmodule
