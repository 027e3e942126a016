// Framer invariants: stream rules, frame lengths, packer and gearbox bounds

module cw_dsf_build_checker #(
    parameter ALLOC_COUNT = 1024
) (
    input logic         clk,
    input logic         rst_n,
    input logic         dsq_ds_valid,
    input logic         dsq_ds_ready,
    input logic         dsq_ds_last,
    input logic [ 13:0] dsq_ds_length,
    input logic         bwa_map_valid,
    input logic         bwa_map_ready,
    input logic         bwa_map_last,
    input logic         msg_ds_valid,
    input logic         msg_ds_ready,
    input logic         dsf_tc_valid,
    input logic         dsf_tc_ready,
    input logic [255:0] dsf_tc_data,
    input logic         dsf_tc_first,
    input logic         dsf_tc_last
);

  localparam int TC_WORDS = 20612;

  cw_stream_checker #(
      .WIDTH(258),
      .NAME ("dsf_tc")
  ) u_tc_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dsf_tc_valid),
      .ready(dsf_tc_ready),
      .data ({dsf_tc_first, dsf_tc_last, dsf_tc_data})
  );

  // beat and word counters
  int frame_beat;
  int map_beats;
  int tc_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_beat <= 0;
      map_beats <= 0;
      tc_word <= 0;
    end else begin
      if (dsq_ds_valid && dsq_ds_ready) frame_beat <= dsq_ds_last ? 0 : frame_beat + 1;
      if (bwa_map_valid && bwa_map_ready) map_beats <= bwa_map_last ? 0 : map_beats + 1;
      if (dsf_tc_valid && dsf_tc_ready) tc_word <= dsf_tc_last ? 0 : tc_word + 1;
    end
  end

  frame_last_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsq_ds_valid && dsq_ds_ready |-> dsq_ds_last == (frame_beat == (dsq_ds_length + 31) / 32 - 1))
  else $error("dsq_ds_last disagrees with dsq_ds_length at beat %0d", frame_beat);

  map_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      bwa_map_valid && bwa_map_ready |-> map_beats < 2 * ALLOC_COUNT)
  else $error("map longer than %0d structures", 2 * ALLOC_COUNT);

  message_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) msg_ds_ready |-> msg_ds_valid)
  else $error("message beat taken without valid");

  tc_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsf_tc_valid && dsf_tc_ready |-> (dsf_tc_last == (tc_word == TC_WORDS - 1)) &&
      (dsf_tc_first == (tc_word == 0)))
  else $error("TC frame first/last at word %0d", tc_word);

endmodule

module cw_dsf_pack_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       dsf_valid_s2,
    input logic       dsf_last_s2,
    input logic [3:0] dsf_total_s2,
    input logic       dsf_push_s2,
    input logic       dsf_out_in_ready
);

  packer_empty_at_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsf_valid_s2 && dsf_last_s2 |-> dsf_total_s2 == 4'd4)
  else $error("lane packer not empty at TC frame end");

  output_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) dsf_push_s2 |-> dsf_out_in_ready)
  else $error("builder output FIFO refused a word");

endmodule

module cw_dsf_phy_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         enc_valid,
    input logic         enc_ready,
    input logic [255:0] enc_data,
    input logic [  5:0] enc_bytes,
    input logic         enc_cw_last,
    input logic         enc_frame_first,
    input logic         ser_valid,
    input logic         ser_ready,
    input logic [159:0] ser_data,
    input logic         dsf_sync,
    input logic [  5:0] dsf_gear_count,
    input logic         dsf_accept_s1,
    input logic         dsf_chunk_psbd_s1,
    input logic [  5:0] dsf_fill_s1,
    input logic         dsf_mark_valid
);

  cw_stream_checker #(
      .WIDTH(256 + 6 + 2),
      .NAME ("enc")
  ) u_enc_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(enc_valid),
      .ready(enc_ready),
      .data ({enc_frame_first, enc_cw_last, enc_bytes, enc_data})
  );

  cw_stream_checker #(
      .WIDTH(160),
      .NAME ("ser")
  ) u_ser_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ser_valid),
      .ready(ser_ready),
      .data (ser_data)
  );

  logic sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent <= 1'b0;
    else if (ser_valid && ser_ready) sent <= 1'b1;
  end

  valid_whenever_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sent && ser_ready |-> ser_valid)
  else $error("ser_valid low while ser_ready high after the first word");

  coded_word_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_valid |-> (enc_bytes == 6'd32 && !enc_cw_last) || (enc_bytes == 6'd16 && enc_cw_last))
  else $error("coded word with %0d bytes", enc_bytes);

  sync_on_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) dsf_sync |-> ser_valid && ser_ready)
  else $error("dsf_sync without a serializer transfer");

  gearbox_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dsf_gear_count <= 6'd52)
  else $error("gearbox holds %0d bytes", dsf_gear_count);

  // PSBd entering at gearbox byte 20, so its marker passes one word first
  int psbd_at_byte_20;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) psbd_at_byte_20 <= 0;
    else if (dsf_accept_s1 && dsf_chunk_psbd_s1 && dsf_fill_s1 == 6'd20)
      psbd_at_byte_20 <= psbd_at_byte_20 + 1;
  end

  // The gearbox follows one PSBd marker at a time, so the previous frame's
  // first byte must have left the gearbox before the next PSBd enters.
  one_marker_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsf_accept_s1 && dsf_chunk_psbd_s1 |-> !dsf_mark_valid)
  else $error("PSBd entered the gearbox while the previous one was still marked");

  psbd_at_gear_byte_20 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dsf_accept_s1 && dsf_chunk_psbd_s1 && dsf_fill_s1 == 6'd20);

endmodule

bind cw_dsf_build cw_dsf_build_checker #(
    .ALLOC_COUNT(ALLOC_COUNT)
) u_dsf_build_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dsq_ds_valid (dsq_ds_valid),
    .dsq_ds_ready (dsq_ds_ready),
    .dsq_ds_last  (dsq_ds_last),
    .dsq_ds_length(dsq_ds_length),
    .bwa_map_valid(bwa_map_valid),
    .bwa_map_ready(bwa_map_ready),
    .bwa_map_last (bwa_map_last),
    .msg_ds_valid (msg_ds_valid),
    .msg_ds_ready (msg_ds_ready),
    .dsf_tc_valid (dsf_tc_valid),
    .dsf_tc_ready (dsf_tc_ready),
    .dsf_tc_data  (dsf_tc_data),
    .dsf_tc_first (dsf_tc_first),
    .dsf_tc_last  (dsf_tc_last)
);

bind cw_dsf_pack cw_dsf_pack_checker u_dsf_pack_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .dsf_valid_s2    (dsf_valid_s2),
    .dsf_last_s2     (dsf_last_s2),
    .dsf_total_s2    (dsf_total_s2),
    .dsf_push_s2     (dsf_push_s2),
    .dsf_out_in_ready(dsf_out_in_ready)
);

bind cw_dsf_phy cw_dsf_phy_checker u_dsf_phy_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .enc_valid        (enc_valid),
    .enc_ready        (enc_ready),
    .enc_data         (enc_data),
    .enc_bytes        (enc_bytes),
    .enc_cw_last      (enc_cw_last),
    .enc_frame_first  (enc_frame_first),
    .ser_valid        (ser_valid),
    .ser_ready        (ser_ready),
    .ser_data         (ser_data),
    .dsf_sync         (dsf_sync),
    .dsf_gear_count   (dsf_gear_count),
    .dsf_accept_s1    (dsf_accept_s1),
    .dsf_chunk_psbd_s1(dsf_chunk_psbd_s1),
    .dsf_fill_s1      (dsf_fill_s1),
    .dsf_mark_valid   (dsf_mark_valid)
);
