// Budget of the grant pass and each ONU's word limits. The budget in units is
// set from the free units less the charges, pays for a ranging burst, is
// spent by every share and goes back to its saved value when a burst is
// deferred. Before each ONU's walk, the longest free interval and the budget
// are turned into words at 5 units a word (10 Gb/s) or 2 (25 Gb/s).
module cw_bwa_budget (
    input wire clk,
    input wire rst_n,

    // budget in units
    input  wire        bud_load,
    input  wire [17:0] bud_free,
    input  wire [23:0] bud_charge,
    input  wire        bud_range,
    input  wire [17:0] bud_range_region,
    input  wire        bud_save,
    input  wire        bud_restore,
    input  wire        bud_spend,
    input  wire [15:0] bud_share,
    output reg  [17:0] bud_budget,

    // word limits of the ONU being sized
    input  wire        bud_rate,
    input  wire        bud_limit,
    input  wire [16:0] bud_longest,
    input  wire [11:0] bud_overhead,
    input  wire        bud_fifth,
    output wire [16:0] bud_words_limit,
    output wire [16:0] bud_budget_words
);

  // floor(x / 5) = (x * 838861) >> 22 for x < 2^21
  localparam [19:0] RECIP_5 = 20'd838861;

  reg  [17:0] budget_saved;
  reg  [17:0] limit_units;
  reg  [27:0] limit_part_low;
  reg  [27:0] limit_part_high;
  reg  [27:0] budget_part_low;
  reg  [27:0] budget_part_high;
  wire [17:0] limit_floor;

  // only the quotient bits of the products are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [38:0] budget_fifth = {1'b0, budget_part_high, 10'd0} + {11'd0, budget_part_low};
  wire [38:0] limit_fifth = {1'b0, limit_part_high, 10'd0} + {11'd0, limit_part_low};
  /* verilator lint_on UNUSEDSIGNAL */

  assign limit_floor = {6'd0, bud_overhead} + (bud_rate ? 18'd69 : 18'd169);
  assign bud_budget_words = bud_rate ? bud_budget[17:1] : budget_fifth[38:22];
  assign bud_words_limit = bud_rate ? limit_units[17:1] : limit_fifth[38:22];

  // The budget in units is kept apart from the pass's abort, which comes
  // late in the cycle. An aborted pass may leave it changed, and every grant
  // pass sets it first. It follows each share a cycle late, and nothing
  // reads it before the next allocation reaches stage 3.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bud_budget <= 18'd0;
    end else if (bud_load) begin
      bud_budget <= ({6'd0, bud_free} > bud_charge) ? bud_free - bud_charge[17:0] : 18'd0;
    end else if (bud_range) begin
      bud_budget <= (bud_budget > bud_range_region) ? bud_budget - bud_range_region : 18'd0;
    end else if (bud_restore) begin
      bud_budget <= budget_saved;
    end else if (bud_spend) begin
      bud_budget <= bud_budget - (bud_rate ? {1'b0, bud_share, 1'b0} : {bud_share, 2'b00} + {2'd0, bud_share});
    end
  end

  // Shares are cut so that the burst fits the longest free interval left,
  // and a burst that fits it is never deferred. The products by the
  // reciprocal of 5 are split in two halves of the constant and summed in
  // the next cycle, to keep the multiplier and its final adder apart.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_saved <= 18'd0;
      limit_units <= 18'd0;
      limit_part_low <= 28'd0;
      limit_part_high <= 28'd0;
      budget_part_low <= 28'd0;
      budget_part_high <= 28'd0;
    end else begin
      if (bud_save) begin
        budget_saved <= bud_budget;
      end
      if (bud_limit) begin
        limit_units <= ({1'b0, bud_longest} > limit_floor) ? {1'b0, bud_longest} - limit_floor : 18'd0;
      end
      if (bud_fifth) begin
        limit_part_low <= {10'd0, limit_units} * {18'd0, RECIP_5[9:0]};
        limit_part_high <= {10'd0, limit_units} * {18'd0, RECIP_5[19:10]};
        budget_part_low <= {10'd0, bud_budget} * {18'd0, RECIP_5[9:0]};
        budget_part_high <= {10'd0, bud_budget} * {18'd0, RECIP_5[19:10]};
      end
    end
  end

endmodule
