// Burst length from information words. The number of codewords and the
// units at 25 Gb/s come from constant reciprocals checked exhaustively over
// the input range (words below 2^17), so there is no divider. The product by
// the reciprocal of 5 is split in two halves over two stages to keep each
// stage within the clock. Latency is seven cycles, one result per cycle.
module cw_bwa_len #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             len_in_valid,
    input  wire [     16:0] len_in_words,
    input  wire             len_in_rate,
    input  wire [TAG_W-1:0] len_in_tag,
    output wire             len_out_valid,
    output wire [     16:0] len_out_words,
    output wire [     20:0] len_out_units,
    output wire [     20:0] len_out_bytes,
    output wire [     20:0] len_out_coded,
    output wire [      9:0] len_out_codewords,
    output wire             len_out_rate,
    output wire [TAG_W-1:0] len_out_tag
);

  // floor(x / 228) = (x * 147169) >> 25 for x < 2^18
  localparam [17:0] LEN_RECIP_CW = 18'd147169;
  localparam LEN_SHIFT_CW = 25;
  // floor(x / 5) = (x * 838861) >> 22 for x < 2^21
  localparam [19:0] LEN_RECIP_5 = 20'd838861;
  localparam LEN_SHIFT_5 = 22;
  localparam [17:0] LEN_CW_ROUND = 18'd227;

  reg     [      6:0] len_valid;
  reg     [     16:0] len_words_s1;
  reg     [     17:0] len_x_s1;
  reg     [     16:0] len_words_s2;
  reg     [      9:0] len_cw_s2;
  reg     [     20:0] len_coded_s3;
  reg     [     20:0] len_y_s4;
  reg     [     30:0] len_low_s5;
  reg     [     29:0] len_high_s5;
  reg     [     19:0] len_half_s5;
  reg     [     20:0] len_units_s6;
  reg     [     20:0] len_bytes_s7;
  reg     [     20:0] len_units_s7;
  reg     [     16:0] len_words_q      [3:7];
  reg     [      9:0] len_cw_q         [3:7];
  reg     [     20:0] len_coded_q      [4:7];
  reg     [      7:1] len_rate;
  reg     [TAG_W-1:0] len_tag          [1:7];
  // the fraction bits of the reciprocal products are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     35:0] len_cw_product;
  wire    [     41:0] len_unit_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     20:0] len_cw_times_336;
  integer             stage;

  assign len_cw_product = len_x_s1 * LEN_RECIP_CW;
  assign len_unit_product = {11'd0, len_low_s5} + {1'b0, len_high_s5, 11'd0};
  assign len_cw_times_336 = {3'b0, len_cw_s2, 8'd0} + {5'b0, len_cw_s2, 6'd0} +
      {7'b0, len_cw_s2, 4'd0};

  // valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_valid <= 7'd0;
    end else begin
      len_valid <= {len_valid[5:0], len_in_valid};
    end
  end

  // arithmetic
  always @(posedge clk) begin
    len_words_s1 <= len_in_words;
    len_x_s1 <= {1'b0, len_in_words} + LEN_CW_ROUND;
    len_words_s2 <= len_words_s1;
    len_cw_s2 <= len_cw_product[LEN_SHIFT_CW+:10];
    len_coded_s3 <= {1'b0, len_words_s2, 3'd0} + len_cw_times_336;
    len_y_s4 <= len_coded_s3 + (len_rate[3] ? 21'd4 : 21'd1);
    len_low_s5 <= len_y_s4[10:0] * LEN_RECIP_5;
    len_high_s5 <= len_y_s4[20:11] * LEN_RECIP_5;
    len_half_s5 <= len_y_s4[20:1];
    len_units_s6 <= len_rate[5] ? {2'b00, len_unit_product[LEN_SHIFT_5+:19]} : {1'b0, len_half_s5};
    len_units_s7 <= len_units_s6;
    len_bytes_s7 <= len_rate[6] ? {len_units_s6[18:0], 2'b00} + len_units_s6 :
        {len_units_s6[19:0], 1'b0};
  end

  // side fields
  always @(posedge clk) begin
    len_rate   <= {len_rate[6:1], len_in_rate};
    len_tag[1] <= len_in_tag;
    for (stage = 2; stage <= 7; stage = stage + 1) begin
      len_tag[stage] <= len_tag[stage-1];
    end
    len_words_q[3] <= len_words_s2;
    len_cw_q[3] <= len_cw_s2;
    for (stage = 4; stage <= 7; stage = stage + 1) begin
      len_words_q[stage] <= len_words_q[stage-1];
      len_cw_q[stage] <= len_cw_q[stage-1];
    end
    len_coded_q[4] <= len_coded_s3;
    for (stage = 5; stage <= 7; stage = stage + 1) begin
      len_coded_q[stage] <= len_coded_q[stage-1];
    end
  end

  assign len_out_valid = len_valid[6];
  assign len_out_words = len_words_q[7];
  assign len_out_units = len_units_s7;
  assign len_out_bytes = len_bytes_s7;
  assign len_out_coded = len_coded_q[7];
  assign len_out_codewords = len_cw_q[7];
  assign len_out_rate = len_rate[7];
  assign len_out_tag = len_tag[7];

endmodule
