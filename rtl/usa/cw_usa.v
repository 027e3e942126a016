// Upstream burst aligner. Burst descriptors become receiver window commands,
// and the receiver's words are searched for the delimiter of each window.
// Found bursts are realigned, descrambled and cut into codewords for the
// decoder; late and missing bursts leave an empty token in their place.
// SYNC_LAG is the number of cycles by which dsf_sync reaches the unit after
// the serializer takes the frame's first PSBd word, so that the time base
// still starts at that word (T0).
module cw_usa #(
    parameter SYNC_LAG = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         bwa_desc_valid,
    output wire         bwa_desc_ready,
    input  wire [ 80:0] bwa_desc_data,
    input  wire         dsf_sync,
    input  wire [ 50:0] dsf_sync_frame,
    input  wire [  1:0] cfg_teqd,
    output wire         win_valid,
    output wire         win_quiet,
    output wire [ 15:0] win_frame,
    output wire [ 16:0] win_start,
    output wire [ 17:0] win_length,
    output wire         win_rate,
    input  wire         rx_valid,
    input  wire         rx_start,
    input  wire [639:0] rx_data,
    output wire         usa_cw_valid,
    output wire [639:0] usa_cw_data,
    output wire [  7:0] usa_cw_count,
    output wire         usa_cw_sop,
    output wire         usa_cw_eop,
    output wire [ 55:0] usa_cw_tag,
    output wire         usa_drift_valid,
    output wire [  7:0] usa_drift_onu,
    output wire [ 15:0] usa_drift_offset,
    input  wire         usa_cfg_req,
    input  wire         usa_cfg_write,
    input  wire [ 19:0] usa_cfg_addr,
    input  wire [ 31:0] usa_cfg_wdata,
    output wire         usa_cfg_ack,
    output wire [ 31:0] usa_cfg_rdata,
    output wire         usa_cfg_error,
    output reg          usa_init_done
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usa.vh"

  // nothing is kept in RAM across a reset, so the unit is ready at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_init_done <= 1'b0;
    end else begin
      usa_init_done <= 1'b1;
    end
  end

  wire [ USA_MISMATCH_W-1:0] usa_mismatch;
  wire [ USA_LATE_THR_W-1:0] usa_late_threshold;
  wire [   USA_MARGIN_W-1:0] usa_margin;
  wire [USA_ALLOWANCE_W-1:0] usa_allowance;
  wire                       usa_pend_valid;
  wire                       usa_pend_pop;
  wire [      USA_CTX_W-1:0] usa_pend_ctx;
  wire                       usa_short_lead;
  wire                       usa_resume_armed;
  wire [ USA_WORD_IDX_W-1:0] usa_resume_word;
  wire [    USA_SHIFT_W-1:0] usa_resume_index;
  wire                       usa_close_s2;
  wire                       usa_expire_s2;
  wire                       usa_count_timed_out;
  wire [                9:0] usa_window_timeout;
  wire                       usa_valid_s2;
  wire                       usa_first_s2;
  wire                       usa_last_s2;
  wire [ USA_WORD_IDX_W-1:0] usa_word_s2;
  wire [     USA_BITS_W-1:0] usa_pos_base_s2;
  wire [     USA_BITS_W-1:0] usa_bits_left_s2;
  wire [        CW_RX_W-1:0] usa_data_s2;
  wire [USA_SEARCH_SPAN-1:0] usa_hit_s2;
  wire [      USA_CTX_W-1:0] usa_ctx_s2;
  wire                       usa_valid_s5;
  wire [        CW_RX_W-1:0] usa_data_s5;
  wire                       usa_burst_s5;
  wire [    USA_SHIFT_W-1:0] usa_shift_s5;
  wire [       CW_SCR_W-1:0] usa_seed_s5;
  wire [               19:0] usa_len_s5;
  wire [                7:0] usa_cws_s5;
  wire [  CW_INFO_LEN_W-1:0] usa_last_info_s5;
  wire                       usa_token_s5;
  wire [       CW_TAG_W-1:0] usa_tag_s5;
  wire                       usa_close_s5;
  wire                       usa_close_token_s5;
  wire [       CW_TAG_W-1:0] usa_close_tag_s5;
  wire                       usa_count_found;
  wire                       usa_count_late;
  wire [                1:0] usa_count_missing;
  wire                       usa_count_discovery;
  wire                       usa_count_cut_short;
  wire                       usa_count_closed;
  wire [                8:0] usa_closed_cws;

  cw_usa_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .usa_cfg_req        (usa_cfg_req),
      .usa_cfg_write      (usa_cfg_write),
      .usa_cfg_addr       (usa_cfg_addr),
      .usa_cfg_wdata      (usa_cfg_wdata),
      .usa_cfg_ack        (usa_cfg_ack),
      .usa_cfg_rdata      (usa_cfg_rdata),
      .usa_cfg_error      (usa_cfg_error),
      .usa_count_found    (usa_count_found),
      .usa_count_late     (usa_count_late),
      .usa_count_missing  (usa_count_missing),
      .usa_count_discovery(usa_count_discovery),
      .usa_count_cut_short(usa_count_cut_short),
      .usa_count_timed_out(usa_count_timed_out),
      .usa_count_closed   (usa_count_closed),
      .usa_closed_cws     (usa_closed_cws),
      .usa_short_lead     (usa_short_lead),
      .usa_mismatch       (usa_mismatch),
      .usa_late_threshold (usa_late_threshold),
      .usa_margin         (usa_margin),
      .usa_allowance      (usa_allowance),
      .usa_window_timeout (usa_window_timeout)
  );

  cw_usa_cmd #(
      .SYNC_LAG(SYNC_LAG)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .usa_enable    (usa_init_done),
      .bwa_desc_valid(bwa_desc_valid),
      .bwa_desc_ready(bwa_desc_ready),
      .bwa_desc_data (bwa_desc_data),
      .dsf_sync      (dsf_sync),
      .dsf_sync_frame(dsf_sync_frame),
      .cfg_teqd      (cfg_teqd),
      .usa_margin    (usa_margin),
      .usa_allowance (usa_allowance),
      .win_valid     (win_valid),
      .win_quiet     (win_quiet),
      .win_frame     (win_frame),
      .win_start     (win_start),
      .win_length    (win_length),
      .win_rate      (win_rate),
      .usa_pend_valid(usa_pend_valid),
      .usa_pend_pop  (usa_pend_pop),
      .usa_pend_ctx  (usa_pend_ctx),
      .usa_short_lead(usa_short_lead)
  );

  cw_usa_corr u_corr (
      .clk               (clk),
      .rst_n             (rst_n),
      .usa_enable        (usa_init_done),
      .rx_valid          (rx_valid),
      .rx_start          (rx_start),
      .rx_data           (rx_data),
      .usa_pend_valid    (usa_pend_valid),
      .usa_pend_pop      (usa_pend_pop),
      .usa_pend_ctx      (usa_pend_ctx),
      .usa_mismatch      (usa_mismatch),
      .usa_window_timeout(usa_window_timeout),
      .usa_resume_armed  (usa_resume_armed),
      .usa_resume_word   (usa_resume_word),
      .usa_resume_index  (usa_resume_index),
      .usa_close_s2      (usa_close_s2),
      .usa_expire_s2     (usa_expire_s2),
      .usa_valid_s2      (usa_valid_s2),
      .usa_first_s2      (usa_first_s2),
      .usa_last_s2       (usa_last_s2),
      .usa_word_s2       (usa_word_s2),
      .usa_pos_base_s2   (usa_pos_base_s2),
      .usa_bits_left_s2  (usa_bits_left_s2),
      .usa_data_s2       (usa_data_s2),
      .usa_hit_s2        (usa_hit_s2),
      .usa_ctx_s2        (usa_ctx_s2)
  );

  cw_usa_track u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .usa_late_threshold (usa_late_threshold),
      .usa_close_s2       (usa_close_s2),
      .usa_expire_s2      (usa_expire_s2),
      .usa_valid_s2       (usa_valid_s2),
      .usa_first_s2       (usa_first_s2),
      .usa_last_s2        (usa_last_s2),
      .usa_word_s2        (usa_word_s2),
      .usa_pos_base_s2    (usa_pos_base_s2),
      .usa_bits_left_s2   (usa_bits_left_s2),
      .usa_data_s2        (usa_data_s2),
      .usa_hit_s2         (usa_hit_s2),
      .usa_ctx_s2         (usa_ctx_s2),
      .usa_resume_armed   (usa_resume_armed),
      .usa_resume_word    (usa_resume_word),
      .usa_resume_index   (usa_resume_index),
      .usa_valid_s5       (usa_valid_s5),
      .usa_data_s5        (usa_data_s5),
      .usa_burst_s5       (usa_burst_s5),
      .usa_shift_s5       (usa_shift_s5),
      .usa_seed_s5        (usa_seed_s5),
      .usa_len_s5         (usa_len_s5),
      .usa_cws_s5         (usa_cws_s5),
      .usa_last_info_s5   (usa_last_info_s5),
      .usa_token_s5       (usa_token_s5),
      .usa_tag_s5         (usa_tag_s5),
      .usa_close_s5       (usa_close_s5),
      .usa_close_token_s5 (usa_close_token_s5),
      .usa_close_tag_s5   (usa_close_tag_s5),
      .usa_drift_valid    (usa_drift_valid),
      .usa_drift_onu      (usa_drift_onu),
      .usa_drift_offset   (usa_drift_offset),
      .usa_count_found    (usa_count_found),
      .usa_count_late     (usa_count_late),
      .usa_count_missing  (usa_count_missing),
      .usa_count_discovery(usa_count_discovery),
      .usa_count_cut_short(usa_count_cut_short),
      .usa_count_timed_out(usa_count_timed_out)
  );

  cw_usa_cut u_cut (
      .clk               (clk),
      .rst_n             (rst_n),
      .usa_valid_s5      (usa_valid_s5),
      .usa_data_s5       (usa_data_s5),
      .usa_burst_s5      (usa_burst_s5),
      .usa_shift_s5      (usa_shift_s5),
      .usa_seed_s5       (usa_seed_s5),
      .usa_len_s5        (usa_len_s5),
      .usa_cws_s5        (usa_cws_s5),
      .usa_last_info_s5  (usa_last_info_s5),
      .usa_token_s5      (usa_token_s5),
      .usa_tag_s5        (usa_tag_s5),
      .usa_close_s5      (usa_close_s5),
      .usa_close_token_s5(usa_close_token_s5),
      .usa_close_tag_s5  (usa_close_tag_s5),
      .usa_cw_valid      (usa_cw_valid),
      .usa_cw_data       (usa_cw_data),
      .usa_cw_count      (usa_cw_count),
      .usa_cw_sop        (usa_cw_sop),
      .usa_cw_eop        (usa_cw_eop),
      .usa_cw_tag        (usa_cw_tag),
      .usa_count_closed  (usa_count_closed),
      .usa_closed_cws    (usa_closed_cws)
  );

endmodule
