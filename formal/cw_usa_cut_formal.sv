// Proof of the aligner stream queue: never more than four items waiting, and
// no crowded find while the receiver keeps the rule on windows cut short
module cw_usa_cut_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_valid,
    input logic         rx_start,
    input logic         pend_valid,
    input logic [157:0] pend_ctx,
    input logic         last_word,
    input logic         time_out,
    input logic [159:0] hit,
    input logic [ 16:0] word,
    input logic [ 23:0] pos_base,
    input logic [ 23:0] bits_left,
    input logic [ 15:0] late_threshold
);

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // The correlator is replaced by its window rules, with free hits. An
  // rx_start opens the next commanded window and closes the open one, and a
  // window ends at any word or with a time-out in a cycle without a word.
  logic         active;
  logic [157:0] ctx;

  wire          open = rx_valid && rx_start && pend_valid;
  wire          expire = active && !rx_valid && time_out;
  wire          close = (rx_valid && rx_start && active) || expire;
  wire          take = rx_valid && (open || (active && !rx_start));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else if (rx_valid && rx_start && !pend_valid) active <= 1'b0;
    else if (expire) active <= 1'b0;
    else if (take) active <= !last_word;
  end

  always_ff @(posedge clk) if (open) ctx <= pend_ctx;

  // Windows closed early, less the cycles without a word or a close, never
  // below zero. The receiver keeps this at two or less.
  logic [2:0] cut_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_credit <= 3'd0;
    else if (close) cut_credit <= cut_credit + 3'd1;
    else if (!rx_valid && cut_credit != 3'd0) cut_credit <= cut_credit - 3'd1;
  end

`ifdef RECEIVER_RULE
  always_comb assume (cut_credit <= 3'd2);
`endif

  wire  [157:0] word_ctx = open ? pend_ctx : ctx;

  // decision and cutting
  logic         valid_s5;
  logic         burst_s5;
  logic [  7:0] shift_s5;
  logic [ 57:0] seed_s5;
  logic [ 19:0] len_s5;
  logic [  7:0] cws_s5;
  logic [ 10:0] last_info_s5;
  logic         token_s5;
  logic [ 55:0] tag_s5;
  logic         close_s5;
  logic         close_token_s5;
  logic [ 55:0] close_tag_s5;
  logic         cw_valid;

  cw_usa_track u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .usa_late_threshold (late_threshold),
      .usa_close_s2       (close),
      .usa_expire_s2      (expire),
      .usa_valid_s2       (take),
      .usa_first_s2       (open),
      .usa_last_s2        (take && last_word),
      .usa_word_s2        (word),
      .usa_pos_base_s2    (pos_base),
      .usa_bits_left_s2   (bits_left),
      .usa_data_s2        (640'd0),
      .usa_hit_s2         (hit),
      .usa_ctx_s2         (word_ctx),
      .usa_resume_armed   (),
      .usa_resume_word    (),
      .usa_resume_index   (),
      .usa_valid_s5       (valid_s5),
      .usa_data_s5        (),
      .usa_burst_s5       (burst_s5),
      .usa_shift_s5       (shift_s5),
      .usa_seed_s5        (seed_s5),
      .usa_len_s5         (len_s5),
      .usa_cws_s5         (cws_s5),
      .usa_last_info_s5   (last_info_s5),
      .usa_token_s5       (token_s5),
      .usa_tag_s5         (tag_s5),
      .usa_close_s5       (close_s5),
      .usa_close_token_s5 (close_token_s5),
      .usa_close_tag_s5   (close_tag_s5),
      .usa_drift_valid    (),
      .usa_drift_onu      (),
      .usa_drift_offset   (),
      .usa_count_found    (),
      .usa_count_late     (),
      .usa_count_missing  (),
      .usa_count_discovery(),
      .usa_count_cut_short(),
      .usa_count_timed_out()
  );

  cw_usa_cut u_cut (
      .clk               (clk),
      .rst_n             (rst_n),
      .usa_valid_s5      (valid_s5),
      .usa_data_s5       (640'd0),
      .usa_burst_s5      (burst_s5),
      .usa_shift_s5      (shift_s5),
      .usa_seed_s5       (seed_s5),
      .usa_len_s5        (len_s5),
      .usa_cws_s5        (cws_s5),
      .usa_last_info_s5  (last_info_s5),
      .usa_token_s5      (token_s5),
      .usa_tag_s5        (tag_s5),
      .usa_close_s5      (close_s5),
      .usa_close_token_s5(close_token_s5),
      .usa_close_tag_s5  (close_tag_s5),
      .usa_cw_valid      (cw_valid),
      .usa_cw_data       (),
      .usa_cw_count      (),
      .usa_cw_sop        (),
      .usa_cw_eop        (),
      .usa_cw_tag        (),
      .usa_count_closed  (),
      .usa_closed_cws    ()
  );

  // items of the slot plus those waiting, of which one leaves
  no_overflow :
  assert property (@(posedge clk) !rst_n || start || u_cut.usa_total <= 3'd5);

`ifdef RECEIVER_RULE
  // every burst found is cut, and every response is kept
  no_crowded_find :
  assert property (@(posedge clk) !rst_n || start || !(u_cut.usa_found && u_cut.usa_crowded));
`endif

endmodule
