// Burst decision. The first hit of a word is picked, turned into a position in
// the window and an offset from the expected delimiter, and judged against the
// window's state: a data window takes its first hit and stops, a quiet window
// takes one discovery response per hit and searches on after it. Late and
// missing bursts become empty tokens in the word slot where they are decided.
// A window closed early by the receiver still searching for its burst gets
// a missing token in the slot of the close.
module cw_usa_track (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 15:0] usa_late_threshold,
    input  wire         usa_close_s2,
    input  wire         usa_expire_s2,
    input  wire         usa_valid_s2,
    input  wire         usa_first_s2,
    input  wire         usa_last_s2,
    input  wire [ 16:0] usa_word_s2,
    input  wire [ 23:0] usa_pos_base_s2,
    input  wire [ 23:0] usa_bits_left_s2,
    input  wire [639:0] usa_data_s2,
    input  wire [159:0] usa_hit_s2,
    input  wire [157:0] usa_ctx_s2,
    output reg          usa_resume_armed,
    output reg  [ 16:0] usa_resume_word,
    output reg  [  7:0] usa_resume_index,
    output reg          usa_valid_s5,
    output reg  [639:0] usa_data_s5,
    output reg          usa_burst_s5,
    output reg  [  7:0] usa_shift_s5,
    output reg  [ 57:0] usa_seed_s5,
    output reg  [ 19:0] usa_len_s5,
    output reg  [  7:0] usa_cws_s5,
    output reg  [ 10:0] usa_last_info_s5,
    output reg          usa_token_s5,
    output reg  [ 55:0] usa_tag_s5,
    output reg          usa_close_s5,
    output reg          usa_close_token_s5,
    output reg  [ 55:0] usa_close_tag_s5,
    output reg          usa_drift_valid,
    output reg  [  7:0] usa_drift_onu,
    output reg  [ 15:0] usa_drift_offset,
    output reg          usa_count_found,
    output reg          usa_count_late,
    output reg  [  1:0] usa_count_missing,
    output reg          usa_count_discovery,
    output reg          usa_count_cut_short,
    output reg          usa_count_timed_out
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usa.vh"

  // s3: first hit, in groups of 16 positions
  localparam GROUPS = USA_SEARCH_SPAN / 16;

  reg     [GROUPS-1:0] usa_group_any;
  reg     [       3:0] usa_group_index [0:GROUPS-1];
  reg     [       3:0] usa_first_group;
  reg                  usa_any;
  integer              group;
  integer              member;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      usa_group_any[group]   = |usa_hit_s2[16*group+:16];
      usa_group_index[group] = 4'd0;
      for (member = 15; member >= 0; member = member - 1) begin
        if (usa_hit_s2[16*group+member]) begin
          usa_group_index[group] = member[3:0];
        end
      end
    end
    usa_first_group = 4'd0;
    usa_any = 1'b0;
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (usa_group_any[group]) begin
        usa_first_group = group[3:0];
        usa_any = 1'b1;
      end
    end
  end

  // Codewords in the burst, ceil(L / 2,160), as floor((L + 2,159) / 16)
  // divided by 135 through a constant reciprocal. The count is worked out on
  // every word, so it is ready in s5 even for a burst found in its first word.

  // only bits 20:4 of the sum and 29:22 of the product are needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] usa_cws_num_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign usa_cws_num_s2 = {1'b0, usa_ctx_s2[USA_CTX_LEN_LO+:CW_CODED_LEN_W]} + USA_CW_ROUND;

  reg                      usa_close_s3;
  reg                      usa_expire_s3;
  reg                      usa_valid_s3;
  reg                      usa_first_s3;
  reg                      usa_last_s3;
  reg                      usa_hit_s3;
  reg [   USA_SHIFT_W-1:0] usa_index_s3;
  reg [USA_WORD_IDX_W-1:0] usa_word_s3;
  reg [    USA_BITS_W-1:0] usa_off_base_s3;
  reg                      usa_fit_s3;
  reg [       CW_RX_W-1:0] usa_data_s3;
  reg [     USA_CTX_W-1:0] usa_ctx_s3;
  reg [              16:0] usa_cws_num_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_close_s3 <= 1'b0;
      usa_expire_s3 <= 1'b0;
      usa_valid_s3 <= 1'b0;
      usa_first_s3 <= 1'b0;
      usa_last_s3 <= 1'b0;
      usa_hit_s3 <= 1'b0;
    end else begin
      usa_close_s3 <= usa_close_s2;
      usa_expire_s3 <= usa_expire_s2;
      usa_valid_s3 <= usa_valid_s2;
      usa_first_s3 <= usa_first_s2;
      usa_last_s3 <= usa_last_s2;
      usa_hit_s3 <= usa_valid_s2 && usa_any;
    end
  end

  always @(posedge clk) begin
    usa_index_s3 <= {usa_first_group, usa_group_index[usa_first_group]};
    usa_word_s3 <= usa_word_s2;
    usa_off_base_s3 <= usa_pos_base_s2 - usa_ctx_s2[USA_CTX_EXP_LO+:USA_CTX_EXP_W];
    // the burst and one word more must still lie inside the window
    usa_fit_s3 <= usa_bits_left_s2 > usa_ctx_s2[USA_CTX_OUT_LO+:USA_BITS_W];
    usa_data_s3 <= usa_data_s2;
    usa_ctx_s3 <= usa_ctx_s2;
    usa_cws_num_s3 <= usa_cws_num_s2[20:4];
  end

  // s4: position and offset of the hit
  reg                      usa_close_s4;
  reg                      usa_expire_s4;
  reg                      usa_valid_s4;
  reg                      usa_first_s4;
  reg                      usa_last_s4;
  reg                      usa_hit_s4;
  reg [   USA_SHIFT_W-1:0] usa_index_s4;
  reg [USA_WORD_IDX_W-1:0] usa_word_s4;
  reg [    USA_BITS_W-1:0] usa_offset_s4;
  reg                      usa_fit_s4;
  reg [       CW_RX_W-1:0] usa_data_s4;
  reg [     USA_CTX_W-1:0] usa_ctx_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [              31:0] usa_cws_prod_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_close_s4 <= 1'b0;
      usa_expire_s4 <= 1'b0;
      usa_valid_s4 <= 1'b0;
      usa_first_s4 <= 1'b0;
      usa_last_s4 <= 1'b0;
      usa_hit_s4 <= 1'b0;
    end else begin
      usa_close_s4 <= usa_close_s3;
      usa_expire_s4 <= usa_expire_s3;
      usa_valid_s4 <= usa_valid_s3;
      usa_first_s4 <= usa_first_s3;
      usa_last_s4 <= usa_last_s3;
      usa_hit_s4 <= usa_hit_s3;
    end
  end

  always @(posedge clk) begin
    usa_index_s4 <= usa_index_s3;
    usa_word_s4 <= usa_word_s3;
    usa_offset_s4 <= usa_off_base_s3 + {{(USA_BITS_W - USA_SHIFT_W) {1'b0}}, usa_index_s3};
    usa_fit_s4 <= usa_fit_s3;
    usa_data_s4 <= usa_data_s3;
    usa_ctx_s4 <= usa_ctx_s3;
    usa_cws_prod_s4 <= {15'd0, usa_cws_num_s3} * {17'd0, USA_RECIP_135};
  end

  // s5: window state
  wire                      usa_quiet_s4;
  wire [      CW_SEQ_W-1:0] usa_seq_s4;
  wire [      CW_ONU_W-1:0] usa_onu_s4;
  wire                      usa_late_s4;
  wire [   CW_OFFSET_W-1:0] usa_offset_sat_s4;
  wire                      usa_searching_now;
  wire                      usa_armed_now;
  wire                      usa_take_hit;
  wire [      CW_SCR_W-1:0] usa_seed_s4;
  wire [USA_WORD_IDX_W-1:0] usa_resume_word_s4;
  wire                      usa_close_token_s4;
  wire [               7:0] usa_cws_s4;
  wire [ CW_INFO_LEN_W-1:0] usa_last_info_s4;
  reg                       usa_searching;
  reg  [     USA_CTX_W-1:0] usa_ctx_prev;

  assign usa_quiet_s4 = usa_ctx_s4[USA_CTX_QUIET];
  assign usa_seq_s4 = usa_ctx_s4[USA_CTX_SEQ_LO+:CW_SEQ_W];
  assign usa_onu_s4 = usa_ctx_s4[USA_CTX_ONU_LO+:CW_ONU_W];
  assign usa_late_s4 = $signed(
      usa_offset_s4
  ) > $signed(
      {{(USA_BITS_W - USA_LATE_THR_W) {1'b0}}, usa_late_threshold}
  );
  assign usa_offset_sat_s4 = ($signed(
      usa_offset_s4
  ) > $signed(
      24'sd32767
  )) ? 16'h7fff : ($signed(
      usa_offset_s4
  ) < $signed(
      -24'sd32768
  )) ? 16'h8000 : usa_offset_s4[CW_OFFSET_W-1:0];
  assign usa_searching_now = usa_first_s4 || usa_searching;
  assign usa_armed_now = !usa_first_s4 && usa_resume_armed;
  assign usa_take_hit = usa_valid_s4 && usa_hit_s4 && usa_searching_now &&
      !(usa_quiet_s4 && usa_armed_now && (usa_word_s4 < usa_resume_word));
  // Discovery responses use frame 0 and start 0, because an ONU cannot know
  // which sub-window its response will land in.
  assign usa_seed_s4 = usa_quiet_s4 ? {24'd0, {CW_UNIT_W{1'b0}}, CW_SCR_US_FILL} : {
    usa_ctx_s4[USA_CTX_FRAME_LO+:24], usa_ctx_s4[USA_CTX_START_LO+:CW_UNIT_W], CW_SCR_US_FILL
  };
  assign usa_resume_word_s4 = usa_word_s4 + USA_DR_WORDS;
  assign usa_cws_s4 = usa_cws_prod_s4[USA_RECIP_135_SHIFT+:8];
  // The last codeword has L - 2,160 (n - 1) bytes, so its information length
  // is L + 1,824 - 2,160 n. Only 11 bits are kept, and 2,160 n is then 112 n.
  assign usa_last_info_s4 = usa_ctx_s4[USA_CTX_LEN_LO+:CW_INFO_LEN_W] + USA_INFO_FULL -
      ({usa_cws_s4[4:0], 6'd0} + {usa_cws_s4[5:0], 5'd0} + {usa_cws_s4[6:0], 4'd0});
  assign usa_close_token_s4 = usa_close_s4 && usa_searching && !usa_ctx_prev[USA_CTX_QUIET];

  // the window that a close ends is the one of the last word seen
  always @(posedge clk) begin
    if (usa_valid_s4) begin
      usa_ctx_prev <= usa_ctx_s4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_searching <= 1'b0;
      usa_resume_armed <= 1'b0;
      usa_resume_word <= {USA_WORD_IDX_W{1'b0}};
      usa_resume_index <= {USA_SHIFT_W{1'b0}};
      usa_valid_s5 <= 1'b0;
      usa_burst_s5 <= 1'b0;
      usa_token_s5 <= 1'b0;
      usa_drift_valid <= 1'b0;
      usa_count_found <= 1'b0;
      usa_count_late <= 1'b0;
      usa_count_missing <= 2'd0;
      usa_count_discovery <= 1'b0;
      usa_close_s5 <= 1'b0;
      usa_close_token_s5 <= 1'b0;
      usa_count_cut_short <= 1'b0;
      usa_count_timed_out <= 1'b0;
    end else begin
      usa_valid_s5 <= usa_valid_s4;
      usa_burst_s5 <= 1'b0;
      usa_token_s5 <= 1'b0;
      usa_drift_valid <= 1'b0;
      usa_count_found <= 1'b0;
      usa_count_late <= 1'b0;
      usa_count_discovery <= 1'b0;
      usa_close_s5 <= usa_close_s4;
      usa_close_token_s5 <= usa_close_token_s4;
      usa_count_cut_short <= usa_close_s4 && !usa_expire_s4;
      usa_count_timed_out <= usa_expire_s4;
      // A clipped window can be a single word, which decides a missing burst
      // in the slot where it closes the window before it, so two can count.
      usa_count_missing <= {1'b0, usa_close_token_s4};
      if (usa_close_s4) begin
        usa_searching <= 1'b0;
      end
      if (usa_valid_s4) begin
        if (usa_first_s4) begin
          usa_searching <= 1'b1;
          usa_resume_armed <= 1'b0;
        end
        if (usa_quiet_s4) begin
          if (usa_take_hit && usa_fit_s4) begin
            usa_burst_s5 <= 1'b1;
            usa_count_discovery <= 1'b1;
            usa_resume_armed <= 1'b1;
            usa_resume_word <= usa_resume_word_s4;
            usa_resume_index <= (usa_index_s4 >= USA_DR_GUARD_INDEX) ?
                usa_index_s4 - USA_DR_GUARD_INDEX : {USA_SHIFT_W{1'b0}};
          end
          // a response that no longer fits ends the search
          if ((usa_take_hit && !usa_fit_s4) || usa_last_s4) begin
            usa_searching <= 1'b0;
          end
        end else if (usa_take_hit) begin
          usa_searching   <= 1'b0;
          usa_drift_valid <= 1'b1;
          if (usa_late_s4 || !usa_fit_s4) begin
            usa_token_s5   <= 1'b1;
            usa_count_late <= 1'b1;
          end else begin
            usa_burst_s5 <= 1'b1;
            usa_count_found <= 1'b1;
          end
        end else if (usa_last_s4 && usa_searching_now) begin
          usa_searching <= 1'b0;
          usa_token_s5 <= 1'b1;
          usa_count_missing <= {1'b0, usa_close_token_s4} + 2'd1;
        end
      end
    end
  end

  // event fields
  always @(posedge clk) begin
    usa_close_tag_s5 <= {CW_TAG_W{1'b0}};
    usa_close_tag_s5[CW_TAG_SEQ_LO+:CW_SEQ_W] <= usa_ctx_prev[USA_CTX_SEQ_LO+:CW_SEQ_W];
    usa_close_tag_s5[CW_TAG_ONU_LO+:CW_ONU_W] <= usa_ctx_prev[USA_CTX_ONU_LO+:CW_ONU_W];
    usa_close_tag_s5[CW_TAG_STATUS_LO+:CW_STATUS_W] <= CW_STATUS_MISSING;

    usa_data_s5 <= usa_data_s4;
    usa_shift_s5 <= usa_index_s4 + 1'b1;
    usa_seed_s5 <= usa_seed_s4;
    usa_len_s5 <= usa_ctx_s4[USA_CTX_LEN_LO+:20];
    usa_cws_s5 <= usa_cws_s4;
    usa_last_info_s5 <= usa_last_info_s4;
    usa_drift_onu <= usa_onu_s4;
    usa_drift_offset <= usa_offset_sat_s4;
    usa_tag_s5 <= {CW_TAG_W{1'b0}};
    usa_tag_s5[CW_TAG_SEQ_LO+:CW_SEQ_W] <= usa_seq_s4;
    if (usa_quiet_s4) begin
      // A discovery position needs 24 bits, so the onu field carries its top.
      // The expected field of a quiet window is minus its clip, so the offset
      // is the position from the window's nominal start.
      usa_tag_s5[CW_TAG_ONU_LO+:CW_ONU_W] <= usa_offset_s4[23:16];
      usa_tag_s5[CW_TAG_OFFSET_LO+:CW_OFFSET_W] <= usa_offset_s4[15:0];
      usa_tag_s5[CW_TAG_STATUS_LO+:CW_STATUS_W] <= CW_STATUS_DISCOVERY;
    end else begin
      usa_tag_s5[CW_TAG_ONU_LO+:CW_ONU_W] <= usa_onu_s4;
      if (usa_take_hit) begin
        usa_tag_s5[CW_TAG_OFFSET_LO+:CW_OFFSET_W] <= usa_offset_sat_s4;
      end
      usa_tag_s5[CW_TAG_STATUS_LO+:CW_STATUS_W] <= !usa_take_hit ? CW_STATUS_MISSING :
          (usa_late_s4 || !usa_fit_s4) ? CW_STATUS_LATE : CW_STATUS_NORMAL;
    end
  end

endmodule
