// LDPC encoder: handshakes on both streams, parity slot and output sequence rules
module cw_enc_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tc_valid,
    input logic         tc_ready,
    input logic [255:0] tc_data,
    input logic         tc_first,
    input logic         tc_last,
    input logic [ 50:0] tc_frame,
    input logic         enc_valid,
    input logic         enc_ready,
    input logic [255:0] enc_data,
    input logic [  5:0] enc_bytes,
    input logic         enc_cw_last,
    input logic         enc_frame_first,
    input logic         enc_frame_last,
    input logic [ 50:0] enc_frame,
    input logic [  5:0] enc_word_count,
    input logic         enc_in_take,
    input logic         enc_parity_valid,
    input logic         enc_par_full,
    input logic         enc_out_parity,
    input logic         enc_out_take,
    input logic         enc_out_tail,
    input logic [  3:0] enc_fifo_count,
    input logic [  3:0] enc_vis_count,
    input logic         rgp_flush,
    input logic         rgp_in_last
);

  // failures, read by the testbench for its summary
  int unsigned errors = 0;

  // handshakes
  in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tc_valid && !tc_ready |=> tc_valid)
  else begin
    errors++;
    $error("enc: input valid dropped before ready");
  end

  in_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tc_valid && !tc_ready |=> $stable(
      {tc_data, tc_first, tc_last, tc_frame}
  ))
  else begin
    errors++;
    $error("enc: input changed while stalled");
  end

  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid && !enc_ready |=> enc_valid)
  else begin
    errors++;
    $error("enc: output valid dropped before ready");
  end

  out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid && !enc_ready |=> $stable(
      {enc_data, enc_bytes, enc_cw_last, enc_frame_first, enc_frame_last, enc_frame}
  ))
  else begin
    errors++;
    $error("enc: output changed while stalled");
  end

  out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({enc_valid, tc_ready}))
  else begin
    errors++;
    $error("enc: valid or ready unknown");
  end

  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tc_ready && !enc_valid)
  else begin
    errors++;
    $error("enc: port open during reset");
  end

  // input rule the encoder relies on
  codeword_long_enough :
  assert property (@(posedge clk) disable iff (!rst_n) enc_in_take && tc_last |-> enc_word_count >= 6'd8)
  else begin
    errors++;
    $error("enc: codeword of %0d words, under the 9-word minimum", enc_word_count + 1);
  end

  // parity slot and output sequence
  parity_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_parity |-> enc_par_full)
  else begin
    errors++;
    $error("enc: output waits for parity");
  end

  parity_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) enc_parity_valid |-> !enc_par_full)
  else begin
    errors++;
    $error("enc: parity slot overwritten before it was sent");
  end

  tail_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rgp_flush |-> !(enc_in_take && rgp_in_last))
  else begin
    errors++;
    $error("enc: two columns in one cycle");
  end

  visible_within_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) enc_vis_count <= enc_fifo_count)
  else begin
    errors++;
    $error("enc: more visible words than stored");
  end

  tail_word_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_valid |-> (enc_cw_last ? enc_bytes == 6'd16 : enc_bytes == 6'd32))
  else begin
    errors++;
    $error("enc: byte count %0d with cw_last %0b", enc_bytes, enc_cw_last);
  end

  frame_last_on_cw_last :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid && enc_frame_last |-> enc_cw_last)
  else begin
    errors++;
    $error("enc: frame_last away from a codeword's last word");
  end

  parity_then_info :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_take && enc_out_tail |=> !enc_out_parity)
  else begin
    errors++;
    $error("enc: parity sequence did not end after its last word");
  end

endmodule

bind cw_enc cw_enc_checker u_enc_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tc_valid        (tc_valid),
    .tc_ready        (tc_ready),
    .tc_data         (tc_data),
    .tc_first        (tc_first),
    .tc_last         (tc_last),
    .tc_frame        (tc_frame),
    .enc_valid       (enc_valid),
    .enc_ready       (enc_ready),
    .enc_data        (enc_data),
    .enc_bytes       (enc_bytes),
    .enc_cw_last     (enc_cw_last),
    .enc_frame_first (enc_frame_first),
    .enc_frame_last  (enc_frame_last),
    .enc_frame       (enc_frame),
    .enc_word_count  (enc_word_count),
    .enc_in_take     (enc_in_take),
    .enc_parity_valid(enc_parity_valid),
    .enc_par_full    (enc_par_full),
    .enc_out_parity  (enc_out_parity),
    .enc_out_take    (enc_out_take),
    .enc_out_tail    (enc_out_tail),
    .enc_fifo_count  (enc_fifo_count),
    .enc_vis_count   (enc_vis_count),
    .rgp_flush       (u_regroup.rgp_flush),
    .rgp_in_last     (u_regroup.rgp_in_last)
);
