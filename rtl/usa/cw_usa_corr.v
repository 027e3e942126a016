// Delimiter correlator. Every receiver word is placed after the previous word
// of its window, and the 64-bit delimiter is compared with the hard decisions
// at the 160 positions that end in the new word. Mismatches are counted in
// two stages (four 16-bit partial counts, then their sum) and every position
// within the mismatch threshold becomes a hit. An rx_start inside a window
// closes that window, and the close travels down with the slot it came in.
// A window whose words stop for the time-out is closed the same way, in an
// idle slot, with its own flag so that it is counted apart.
module cw_usa_corr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         usa_enable,
    input  wire         rx_valid,
    input  wire         rx_start,
    input  wire [639:0] rx_data,
    input  wire         usa_pend_valid,
    output wire         usa_pend_pop,
    input  wire [157:0] usa_pend_ctx,
    input  wire [  6:0] usa_mismatch,
    input  wire [  9:0] usa_window_timeout,
    input  wire         usa_resume_armed,
    input  wire [ 16:0] usa_resume_word,
    input  wire [  7:0] usa_resume_index,
    output reg          usa_close_s2,
    output reg          usa_expire_s2,
    output reg          usa_valid_s2,
    output reg          usa_first_s2,
    output reg          usa_last_s2,
    output reg  [ 16:0] usa_word_s2,
    output reg  [ 23:0] usa_pos_base_s2,
    output reg  [ 23:0] usa_bits_left_s2,
    output reg  [639:0] usa_data_s2,
    output reg  [159:0] usa_hit_s2,
    output reg  [157:0] usa_ctx_s2
);

  `include "cw_params.vh"
  `include "cw_usa.vh"

  // window tracking
  reg                       usa_active;
  reg  [USA_WORD_IDX_W-1:0] usa_word;
  reg  [    USA_BITS_W-1:0] usa_bits_left;
  reg  [    USA_BITS_W-1:0] usa_pos_base;
  reg  [ CW_RX_SAMPLES-1:0] usa_last_hard;
  wire                      usa_open;
  wire                      usa_close;
  wire                      usa_take;
  wire [    USA_BITS_W-1:0] usa_bits_now;
  wire [USA_WORD_IDX_W-1:0] usa_word_now;
  wire [    USA_BITS_W-1:0] usa_pos_now;
  wire                      usa_last_now;
  wire [ CW_RX_SAMPLES-1:0] usa_hard_in;
  reg  [ USA_TIMEOUT_W-1:0] usa_idle;
  wire                      usa_expire;

  assign usa_open = usa_enable && rx_valid && rx_start && usa_pend_valid;
  assign usa_pend_pop = usa_open;
  assign usa_expire = usa_enable && usa_active && !rx_valid && (usa_window_timeout != {USA_TIMEOUT_W{1'b0}}) &&
      (usa_idle >= usa_window_timeout);
  assign usa_close = (usa_enable && rx_valid && rx_start && usa_active) || usa_expire;
  assign usa_take = usa_enable && rx_valid && (usa_open || (usa_active && !rx_start));
  assign usa_bits_now = usa_open ? usa_pend_ctx[USA_CTX_WBITS_LO+:USA_BITS_W] : usa_bits_left;
  assign usa_word_now = usa_open ? {USA_WORD_IDX_W{1'b0}} : usa_word;
  assign usa_pos_now = usa_open ? -USA_DELIM_SKEW : usa_pos_base;
  assign usa_last_now = (usa_bits_now <= USA_WORD_BITS);

  genvar sample;
  generate
    for (sample = 0; sample < CW_RX_SAMPLES; sample = sample + 1) begin : g_hard
      assign usa_hard_in[sample] = rx_data[CW_SAMPLE_W*sample+CW_SAMPLE_W-1];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_active <= 1'b0;
      usa_word <= {USA_WORD_IDX_W{1'b0}};
      usa_bits_left <= {USA_BITS_W{1'b0}};
      usa_pos_base <= {USA_BITS_W{1'b0}};
    end else if (usa_enable && rx_valid && rx_start && !usa_pend_valid) begin
      // a window that was never commanded is ignored
      usa_active <= 1'b0;
    end else if (usa_expire) begin
      usa_active <= 1'b0;
    end else if (usa_take) begin
      usa_active <= !usa_last_now;
      usa_word <= usa_word_now + 1'b1;
      usa_bits_left <= usa_bits_now - USA_WORD_BITS;
      usa_pos_base <= usa_pos_now + USA_WORD_BITS;
    end
  end

  always @(posedge clk) begin
    if (usa_take) begin
      usa_last_hard <= usa_hard_in;
    end
  end

  // cycles since the open window's last word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_idle <= {USA_TIMEOUT_W{1'b0}};
    end else if (usa_take || !usa_active) begin
      usa_idle <= {USA_TIMEOUT_W{1'b0}};
    end else if (!rx_valid && usa_idle != {USA_TIMEOUT_W{1'b1}}) begin
      usa_idle <= usa_idle + 1'b1;
    end
  end

  // s0: input word
  reg                      usa_close_s0;
  reg                      usa_expire_s0;
  reg                      usa_valid_s0;
  reg                      usa_first_s0;
  reg                      usa_last_s0;
  reg [USA_WORD_IDX_W-1:0] usa_word_s0;
  reg [    USA_BITS_W-1:0] usa_pos_base_s0;
  reg [    USA_BITS_W-1:0] usa_bits_left_s0;
  reg [       CW_RX_W-1:0] usa_data_s0;
  reg [ CW_RX_SAMPLES-1:0] usa_hard_s0;
  reg [ CW_RX_SAMPLES-1:0] usa_prev_s0;
  reg [     USA_CTX_W-1:0] usa_ctx_s0;
  reg [     USA_CTX_W-1:0] usa_ctx_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_close_s0  <= 1'b0;
      usa_expire_s0 <= 1'b0;
      usa_valid_s0  <= 1'b0;
      usa_first_s0  <= 1'b0;
      usa_last_s0   <= 1'b0;
    end else begin
      usa_close_s0  <= usa_close;
      usa_expire_s0 <= usa_expire;
      usa_valid_s0  <= usa_take;
      usa_first_s0  <= usa_open;
      usa_last_s0   <= usa_take && usa_last_now;
    end
  end

  always @(posedge clk) begin
    if (usa_open) begin
      usa_ctx_hold <= usa_pend_ctx;
    end
    usa_ctx_s0 <= usa_open ? usa_pend_ctx : usa_ctx_hold;
    usa_word_s0 <= usa_word_now;
    usa_pos_base_s0 <= usa_pos_now;
    usa_bits_left_s0 <= usa_bits_now;
    usa_data_s0 <= rx_data;
    usa_hard_s0 <= usa_hard_in;
    usa_prev_s0 <= usa_open ? {CW_RX_SAMPLES{1'b0}} : usa_last_hard;
  end

  // s1: partial mismatch counts
  wire [                                    63:0] usa_pattern_s0;
  wire [                     2*CW_RX_SAMPLES-1:0] usa_pair_s0;
  reg  [USA_SEARCH_SPAN*USA_PARTS*USA_PART_W-1:0] usa_part_s1;
  reg                                             usa_close_s1;
  reg                                             usa_expire_s1;
  reg                                             usa_valid_s1;
  reg                                             usa_first_s1;
  reg                                             usa_last_s1;
  reg  [                      USA_WORD_IDX_W-1:0] usa_word_s1;
  reg  [                          USA_BITS_W-1:0] usa_pos_base_s1;
  reg  [                          USA_BITS_W-1:0] usa_bits_left_s1;
  reg  [                             CW_RX_W-1:0] usa_data_s1;
  reg  [                           USA_CTX_W-1:0] usa_ctx_s1;

  assign usa_pattern_s0 = usa_ctx_s0[USA_CTX_QUIET] ? CW_DELIM_DISCOVERY : CW_DELIM_DATA;
  assign usa_pair_s0 = {usa_hard_s0, usa_prev_s0};

  integer position;
  integer part;
  integer bit_index;
  reg [USA_PART_W-1:0] usa_sum;
  reg [USA_SEARCH_SPAN*USA_PARTS*USA_PART_W-1:0] usa_part_s0;

  // The delimiter starting at pair bit 97 + position ends in the new word.
  // Line order is sample order, and the delimiter goes out bit 63 first.
  always @* begin
    usa_part_s0 = {(USA_SEARCH_SPAN * USA_PARTS * USA_PART_W) {1'b0}};
    for (position = 0; position < USA_SEARCH_SPAN; position = position + 1) begin
      for (part = 0; part < USA_PARTS; part = part + 1) begin
        usa_sum = {USA_PART_W{1'b0}};
        for (bit_index = 0; bit_index < USA_PART_BITS; bit_index = bit_index + 1) begin
          usa_sum = usa_sum + {{(USA_PART_W - 1) {1'b0}},
                               usa_pair_s0[CW_RX_SAMPLES-USA_DELIM_SKEW+position+
                                           USA_PART_BITS*part+bit_index] ^
                               usa_pattern_s0[63-USA_PART_BITS*part-bit_index]};
        end
        usa_part_s0[(position*USA_PARTS+part)*USA_PART_W+:USA_PART_W] = usa_sum;
      end
    end
  end

  always @(posedge clk) begin
    usa_part_s1 <= usa_part_s0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_close_s1  <= 1'b0;
      usa_expire_s1 <= 1'b0;
      usa_valid_s1  <= 1'b0;
      usa_first_s1  <= 1'b0;
      usa_last_s1   <= 1'b0;
    end else begin
      usa_close_s1  <= usa_close_s0;
      usa_expire_s1 <= usa_expire_s0;
      usa_valid_s1  <= usa_valid_s0;
      usa_first_s1  <= usa_first_s0;
      usa_last_s1   <= usa_last_s0;
    end
  end

  always @(posedge clk) begin
    usa_word_s1 <= usa_word_s0;
    usa_pos_base_s1 <= usa_pos_base_s0;
    usa_bits_left_s1 <= usa_bits_left_s0;
    usa_data_s1 <= usa_data_s0;
    usa_ctx_s1 <= usa_ctx_s0;
  end

  // s2: hits within the threshold, positions before the window or inside the
  // previous discovery response removed
  reg [USA_COUNT_W-1:0] usa_count;
  wire usa_resume_here_s1;

  assign usa_resume_here_s1 = usa_ctx_s1[USA_CTX_QUIET] && usa_resume_armed &&
      (usa_word_s1 == usa_resume_word);

  reg [USA_SEARCH_SPAN-1:0] usa_hit_s1;

  always @* begin
    for (position = 0; position < USA_SEARCH_SPAN; position = position + 1) begin
      usa_count = {USA_COUNT_W{1'b0}};
      for (part = 0; part < USA_PARTS; part = part + 1) begin
        usa_count = usa_count + {{(USA_COUNT_W - USA_PART_W) {1'b0}},
                                 usa_part_s1[(position*USA_PARTS+part)*USA_PART_W+:USA_PART_W]};
      end
      usa_hit_s1[position] = (usa_count <= usa_mismatch) &&
          !(usa_first_s1 && position < USA_FIRST_LOW) &&
          !(usa_resume_here_s1 && position < usa_resume_index);
    end
  end

  always @(posedge clk) begin
    usa_hit_s2 <= usa_hit_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_close_s2  <= 1'b0;
      usa_expire_s2 <= 1'b0;
      usa_valid_s2  <= 1'b0;
      usa_first_s2  <= 1'b0;
      usa_last_s2   <= 1'b0;
    end else begin
      usa_close_s2  <= usa_close_s1;
      usa_expire_s2 <= usa_expire_s1;
      usa_valid_s2  <= usa_valid_s1;
      usa_first_s2  <= usa_first_s1;
      usa_last_s2   <= usa_last_s1;
    end
  end

  always @(posedge clk) begin
    usa_word_s2 <= usa_word_s1;
    usa_pos_base_s2 <= usa_pos_base_s1;
    usa_bits_left_s2 <= usa_bits_left_s1;
    usa_data_s2 <= usa_data_s1;
    usa_ctx_s2 <= usa_ctx_s1;
  end

endmodule
