// Aligner rules: descriptor handshake, window order, codeword stream framing
module cw_usa_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        usa_init_done,
    input logic        bwa_desc_valid,
    input logic        bwa_desc_ready,
    input logic [80:0] bwa_desc_data,
    input logic        win_valid,
    input logic [15:0] win_frame,
    input logic [16:0] win_start,
    input logic [17:0] win_length,
    input logic        rx_valid,
    input logic        rx_start,
    input logic        usa_cw_valid,
    input logic [ 7:0] usa_cw_count,
    input logic        usa_cw_sop,
    input logic        usa_cw_eop,
    input logic [55:0] usa_cw_tag,
    input logic        pend_push,
    input logic        pend_in_ready,
    input logic [ 2:0] queue_total,
    input logic        window_close,
    input logic        crowded_find
);

  localparam longint UNITS_PER_FRAME = 78125;
  localparam int TAG_EMPTY = 29;
  localparam int TAG_LAST = 30;
  localparam int TAG_FIRST = 31;
  localparam int TAG_STATUS_LO = 16;
  localparam int STATUS_MISSING = 2;
  localparam int QUEUE_DEPTH = 4;
  // a burst lies within one upstream frame: 390,625 bytes at 25 Gb/s and
  // 156,250 at 10 Gb/s, so 181 and 73 codewords
  localparam int MOST_REST_25G = 181;
  localparam int MOST_REST_10G = 73;
  localparam int CW_BYTES = 2160;
  localparam int TAG_INFO_LO = 18;
  localparam int PARITY_BYTES = 336;
  localparam int FULL_WORDS = 108;

  // descriptor handshake
  desc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bwa_desc_valid && !bwa_desc_ready |=> bwa_desc_valid)
  else $error("descriptor valid dropped before ready");

  desc_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwa_desc_valid && !bwa_desc_ready |=> $stable(
      bwa_desc_data
  ))
  else $error("descriptor changed while waiting");

  desc_closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !usa_init_done |-> !bwa_desc_ready)
  else $error("descriptor taken before initialization");

  // window commands: line-time order, no overlap, at most 64 outstanding;
  // frame numbers are 16 bits, so the distance is taken modulo 2^16 frames
  bit     [15:0] last_frame;
  longint        last_start;
  longint        last_length;
  bit            win_seen;
  int            outstanding;
  longint        win_distance;

  assign win_distance = longint'(shortint'(win_frame - last_frame)) * UNITS_PER_FRAME +
      longint'(win_start) - last_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_seen <= 1'b0;
      last_frame <= '0;
      last_start <= 0;
      last_length <= 0;
      outstanding <= 0;
    end else begin
      if (win_valid) begin
        win_seen <= 1'b1;
        last_frame <= win_frame;
        last_start <= longint'(win_start);
        last_length <= longint'(win_length);
      end
      outstanding <= outstanding + (win_valid ? 1 : 0) -
          ((rx_valid && rx_start && usa_init_done && outstanding > 0) ? 1 : 0);
    end
  end

  win_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid && win_seen |-> win_distance >= last_length)
  else
    $error(
        "window at frame %0d unit %0d begins %0d units after the previous start, inside it",
        win_frame,
        win_start,
        win_distance
    );

  win_closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !usa_init_done |-> !win_valid)
  else $error("window command before initialization");

  win_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 64)
  else $error("%0d window commands outstanding", outstanding);

  // codeword stream
  bit        in_cw;
  int        words;
  bit [55:0] cw_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cw  <= 1'b0;
      words  <= 0;
      cw_tag <= '0;
    end else if (usa_cw_valid) begin
      if (usa_cw_sop) begin
        cw_tag <= usa_cw_tag;
        words  <= 1;
      end else begin
        words <= words + 1;
      end
      in_cw <= !usa_cw_eop;
    end
  end

  sop_outside_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) usa_cw_valid && usa_cw_sop |-> !in_cw)
  else $error("sop inside a codeword");

  word_inside_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) usa_cw_valid && !usa_cw_sop |-> in_cw)
  else $error("codeword word without sop");

  full_words_before_eop :
  assert property (@(posedge clk) disable iff (!rst_n) usa_cw_valid && !usa_cw_eop |-> usa_cw_count == 8'd160)
  else $error("short word inside a codeword");

  // an empty token's count is codewords, and token_count bounds it
  eop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      usa_cw_valid && usa_cw_eop && !(usa_cw_sop && usa_cw_tag[TAG_EMPTY]) |->
      usa_cw_count <= 8'd160 && (usa_cw_count != 8'd0 || !usa_cw_sop))
  else $error("bad count %0d on the last word", $sampled(usa_cw_count));

  // rate and codeword count of every accepted descriptor, by sequence number
  bit        burst_rate     [65536];
  int        burst_codewords[65536];
  bit [15:0] token_seq;
  int        most_rest;

  always_ff @(posedge clk) begin
    if (bwa_desc_valid && bwa_desc_ready) begin
      burst_rate[bwa_desc_data[80:65]] <= bwa_desc_data[3];
      burst_codewords[bwa_desc_data[80:65]] <=
          (int'(bwa_desc_data[31:12]) + CW_BYTES - 1) / CW_BYTES;
    end
  end

  assign token_seq = usa_cw_tag[55:40];
  assign most_rest = burst_rate[token_seq] ? MOST_REST_25G : MOST_REST_10G;

  // A burst token has count 0. A rest token counts the r codewords of its
  // burst that never started, and its tag has first clear, last set, status
  // missing and offset 0.
  token_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      usa_cw_valid && usa_cw_sop && usa_cw_tag[TAG_EMPTY] |->
      usa_cw_count == 8'd0 && usa_cw_tag[TAG_FIRST] && usa_cw_tag[TAG_LAST] ||
      usa_cw_count >= 8'd1 && usa_cw_count <= most_rest &&
      usa_cw_count <= burst_codewords[token_seq] && !usa_cw_tag[TAG_FIRST] &&
      usa_cw_tag[TAG_LAST] && usa_cw_tag[TAG_STATUS_LO+:2] == STATUS_MISSING &&
      usa_cw_tag[15:0] == 16'd0)
  else $error("bad empty token, count %0d tag %h", $sampled(usa_cw_count), $sampled(usa_cw_tag));

  // a codeword has the words of its coded length, unless a window closed
  // early ended it with a word of zero samples
  int cw_words;

  assign cw_words = ((int'(cw_tag[TAG_INFO_LO+:11]) + PARITY_BYTES) * 8 + 159) / 160;

  codeword_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      usa_cw_valid && usa_cw_eop && !usa_cw_sop |->
      usa_cw_count != 8'd0 && words + 1 == cw_words ||
      usa_cw_count == 8'd0 && words + 1 <= cw_words)
  else $error("codeword of %0d words, %0d expected", words + 1, cw_words);

  codeword_length_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      usa_cw_valid && !usa_cw_sop |-> words + 1 <= FULL_WORDS)
  else $error("codeword longer than %0d words", FULL_WORDS);

  empty_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      usa_cw_valid && usa_cw_sop && usa_cw_tag[TAG_EMPTY] |-> usa_cw_eop)
  else $error("empty token longer than one word");

  // the issue rule keeps the pending window FIFO from refusing a command
  pend_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> pend_in_ready)
  else $error("window command lost at a full pending FIFO");

  // a slot's items and those waiting never exceed the queue and the output
  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_total <= QUEUE_DEPTH + 1)
  else $error("%0d codeword stream items for %0d places", queue_total, QUEUE_DEPTH + 1);

  // Windows closed early, less the cycles with neither a word nor a close.
  // While this has stayed at two or less since reset, every burst found is
  // cut and every response kept.
  int  close_credit;
  bit  rule_broken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_credit <= 0;
      rule_broken  <= 1'b0;
    end else if (window_close) begin
      close_credit <= close_credit + 1;
      if (close_credit + 1 > 2) rule_broken <= 1'b1;
    end else if (!rx_valid && close_credit > 0) begin
      close_credit <= close_credit - 1;
    end
  end

  no_crowded_find :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_broken |-> !crowded_find)
  else $error("burst found while crowded, although the receiver kept the close rule");

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {usa_cw_valid, win_valid, bwa_desc_ready}
  ))
  else $error("unknown control output");

endmodule

bind cw_usa cw_usa_checker u_usa_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .usa_init_done   (usa_init_done),
    .bwa_desc_valid  (bwa_desc_valid),
    .bwa_desc_ready  (bwa_desc_ready),
    .bwa_desc_data   (bwa_desc_data),
    .win_valid       (win_valid),
    .win_frame       (win_frame),
    .win_start       (win_start),
    .win_length      (win_length),
    .rx_valid        (rx_valid),
    .rx_start        (rx_start),
    .usa_cw_valid    (usa_cw_valid),
    .usa_cw_count    (usa_cw_count),
    .usa_cw_sop      (usa_cw_sop),
    .usa_cw_eop      (usa_cw_eop),
    .usa_cw_tag      (usa_cw_tag),
    .pend_push       (u_cmd.usa_issue),
    .pend_in_ready   (u_cmd.usa_pend_in_ready),
    .queue_total     (u_cut.usa_total),
    .window_close    (u_corr.usa_close),
    .crowded_find    (u_cut.usa_found && u_cut.usa_crowded)
);
