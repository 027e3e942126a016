// Allocator rules: guard spacing and codeword sizes in every published map,
// output streams, FIFO room and the commit and deadline bookkeeping
module cw_bwa_publish_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        pub_start,
    input logic        len_valid_s7,
    input logic        burst_s7,
    input logic [109:0] entry_s7,
    input logic [20:0] len_units_s7,
    input logic [20:0] len_bytes_s7,
    input logic [20:0] len_coded_s7,
    input logic [ 9:0] len_codewords_s7,
    input logic        len_rate_s7
);

  logic [31:0] previous_end;
  logic [31:0] region_start;
  logic [31:0] burst_start;
  logic [31:0] last_codeword;
  logic        quiet;
  logic        data_burst;

  assign burst_start = 32'(entry_s7[16:0]);
  assign region_start = burst_start - 32'(entry_s7[55:44]);
  assign last_codeword = 32'(len_bytes_s7) - 32'd2160 * (32'(len_codewords_s7) - 32'd1);
  assign quiet = burst_s7 && entry_s7[58];
  assign data_burst = burst_s7 && !entry_s7[58];

  // end of the previous burst of the map being published
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) previous_end <= 0;
    else if (pub_start) previous_end <= 0;
    else if (len_valid_s7 && data_burst) previous_end <= burst_start + 32'(len_units_s7);
    else if (len_valid_s7 && quiet) previous_end <= burst_start + 32'(entry_s7[42:26]);
  end

  guard_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_valid_s7 && data_burst |-> (burst_start >= 32'(entry_s7[55:44])) && (region_start >= previous_end))
  else $error("burst at unit %0d with overhead %0d starts inside the previous burst, which ends at %0d",
              burst_start, entry_s7[55:44], previous_end);

  quiet_after_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_valid_s7 && quiet |-> (burst_start >= previous_end) && (burst_start + 32'(entry_s7[42:26]) <= 32'd78125))
  else $error("quiet sub-window at unit %0d overlaps the burst before it, which ends at %0d",
              burst_start, previous_end);

  burst_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_valid_s7 && data_burst |-> burst_start + 32'(len_units_s7) <= 32'd78125)
  else $error("burst at unit %0d of %0d units runs past the frame", burst_start, len_units_s7);

  last_codeword_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_valid_s7 && data_burst |-> (len_codewords_s7 != 0) && (last_codeword >= 32'd344)
          && (last_codeword <= 32'd2160))
  else $error("last codeword of %0d bytes in a grant of %0d bytes", last_codeword, len_bytes_s7);

  grant_covers_codewords :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_valid_s7 && data_burst |-> (len_bytes_s7 >= len_coded_s7)
          && (len_bytes_s7 - len_coded_s7 < (len_rate_s7 ? 21'd5 : 21'd2))
          && (len_bytes_s7 == len_units_s7 * (len_rate_s7 ? 21'd5 : 21'd2)))
  else $error("grant %0d bytes does not round %0d coded bytes up to a unit", len_bytes_s7, len_coded_s7);

endmodule

module cw_bwa_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bwa_map_valid,
    input logic        bwa_map_ready,
    input logic [65:0] map_fifo_data,
    input logic        bwa_desc_valid,
    input logic        bwa_desc_ready,
    input logic [80:0] bwa_desc_data,
    input logic        bwa_rec_valid,
    input logic        bwa_rec_ready,
    input logic [55:0] bwa_rec_data,
    input logic        pub_map_valid,
    input logic        map_in_ready,
    input logic        pub_desc_valid,
    input logic        desc_in_ready,
    input logic        pub_rec_valid,
    input logic        rec_in_ready,
    input logic        bwa_deadline_alarm,
    input logic        check_done,
    input logic        cmp_placement_error,
    input logic        cmp_count_error,
    input logic        bank,
    input logic        init_done,
    input logic        pub_busy,
    input logic        usd_rpt_ready,
    input logic        sync_s1,
    input logic [50:0] dsf_sync_frame,
    input logic [ 3:0] map_state,
    input logic [ 1:0] sync_pending,
    input logic [15:0] map_frame,
    input logic [15:0] map_timer,
    input logic        map_expired
);

  localparam logic [3:0] MAP_IDLE = 4'd1;

  cw_stream_checker #(
      .WIDTH(66),
      .NAME ("bwa map")
  ) u_map_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bwa_map_valid),
      .ready(bwa_map_ready),
      .data (map_fifo_data)
  );

  cw_stream_checker #(
      .WIDTH(81),
      .NAME ("bwa descriptors")
  ) u_desc_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bwa_desc_valid),
      .ready(bwa_desc_ready),
      .data (bwa_desc_data)
  );

  cw_stream_checker #(
      .WIDTH(56),
      .NAME ("bwa records")
  ) u_rec_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bwa_rec_valid),
      .ready(bwa_rec_ready),
      .data (bwa_rec_data)
  );

  no_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pub_map_valid || map_in_ready) && (!pub_desc_valid || desc_in_ready) && (!pub_rec_valid || rec_in_ready))
  else $error("publisher pushed into a full output FIFO");

  alarm_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bwa_deadline_alarm |=> !bwa_deadline_alarm)
  else $error("deadline alarm held for more than one cycle");

  refused_keeps_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_done && (cmp_placement_error || cmp_count_error) |=> $stable(bank))
  else $error("a refused table changed the active bank");

  bank_changes_on_check :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(bank) |-> $past(check_done))
  else $error("bank swapped without a finished check");

  quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !bwa_map_valid && !bwa_desc_valid && !bwa_rec_valid && !usd_rpt_ready && !pub_busy)
  else $error("allocator output before initialization ended");

  // a sync that starts a map at once carries the frame before the map's
  frame_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_s1 && (map_state == MAP_IDLE) && (sync_pending == 0) |-> map_frame == $past(dsf_sync_frame[15:0]))
  else $error("sync of frame %0d while the last map was %0d", $past(dsf_sync_frame), $sampled(map_frame));

  // the registered deadline flag follows the timer exactly
  deadline_flag :
  assert property (@(posedge clk) disable iff (!rst_n) map_expired == (map_timer == 16'd36000))
  else $error("deadline flag %0d with the timer at %0d", map_expired, map_timer);

endmodule

// Class engine: a grant never passes the demand, a share never passes the
// credit, and the budget is never overdrawn
module cw_bwa_class_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        grant_mode,
    input logic        issue_s3,
    input logic        structure_s3,
    input logic [23:0] demand_s3,
    input logic [15:0] credit_s3,
    input logic [15:0] share_s3,
    input logic [16:0] grant_s3,
    input logic [17:0] budget,
    input logic        onu_rate
);

  grant_within_demand :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_mode && issue_s3 && structure_s3 |-> (24'(grant_s3) <= demand_s3) && (share_s3 <= credit_s3))
  else $error("grant %0d (share %0d) over demand %0d or credit %0d", grant_s3, share_s3, demand_s3,
              credit_s3);

  budget_not_overdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_mode && issue_s3 && structure_s3 |-> 32'(share_s3) * (onu_rate ? 2 : 5) <= 32'(budget))
  else $error("share %0d overdraws a budget of %0d units", share_s3, budget);

endmodule

// Report banks: a report is only ever lowered by the grants taken off it,
// a report of the newest kept map loses nothing, a stale report refreshes
// nothing, and a slot taken by a new map starts with no grants
module cw_bwa_reports_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        take_s1,
    input logic        take_s3,
    input logic        fresh_s3,
    input logic        stale_s3,
    input logic        rep_fresh,
    input logic [ 2:0] report_after,
    input logic [84:0] masked_s2,
    input logic [23:0] report_s3,
    input logic [23:0] rep_report,
    input logic        rep_keep_start,
    input logic        rep_keep_valid
);

  report_only_lowered :
  assert property (@(posedge clk) disable iff (!rst_n) take_s3 && fresh_s3 |=> rep_report <= $past(report_s3))
  else $error("report %0d raised to %0d", $past(report_s3), rep_report);

  newest_map_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) take_s1 && (report_after == 3'd0) |=> masked_s2 == 85'd0)
  else $error("grants taken off a report of the newest map");

  stale_report_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) take_s3 && stale_s3 |=> !rep_fresh)
  else $error("stale report taken as fresh");

  no_grant_at_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_keep_start && rep_keep_valid))
  else $error("grant kept in the cycle a new map takes its slot");

endmodule

bind cw_bwa_reports cw_bwa_reports_checker u_reports_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .take_s1       (take_s1),
    .take_s3       (take_s3),
    .fresh_s3      (fresh_s3),
    .stale_s3      (stale_s3),
    .rep_fresh     (rep_fresh),
    .report_after  (report_after),
    .masked_s2     ({masked_s2[4], masked_s2[3], masked_s2[2], masked_s2[1], masked_s2[0]}),
    .report_s3     (report_s3),
    .rep_report    (rep_report),
    .rep_keep_start(rep_keep_start),
    .rep_keep_valid(rep_keep_valid)
);

bind cw_bwa_class cw_bwa_class_checker u_class_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant_mode  (grant_mode),
    .issue_s3    (issue_s3),
    .structure_s3(structure_s3),
    .demand_s3   (demand_s3),
    .credit_s3   (credit_s3),
    .share_s3    (u_grant.share_s3),
    .grant_s3    (u_grant.grant_s3),
    .budget      (budget),
    .onu_rate    (onu_rate)
);

bind cw_bwa_publish cw_bwa_publish_checker u_publish_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pub_start       (pub_start),
    .len_valid_s7    (len_valid_s7),
    .burst_s7        (burst_s7),
    .entry_s7        (entry_s7),
    .len_units_s7    (len_units_s7),
    .len_bytes_s7    (len_bytes_s7),
    .len_coded_s7    (len_coded_s7),
    .len_codewords_s7(len_codewords_s7),
    .len_rate_s7     (len_rate_s7)
);

bind cw_bwa cw_bwa_checker u_bwa_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .bwa_map_valid      (bwa_map_valid),
    .bwa_map_ready      (bwa_map_ready),
    .map_fifo_data      (map_fifo_data),
    .bwa_desc_valid     (bwa_desc_valid),
    .bwa_desc_ready     (bwa_desc_ready),
    .bwa_desc_data      (bwa_desc_data),
    .bwa_rec_valid      (bwa_rec_valid),
    .bwa_rec_ready      (bwa_rec_ready),
    .bwa_rec_data       (bwa_rec_data),
    .pub_map_valid      (pub_map_valid),
    .map_in_ready       (map_in_ready),
    .pub_desc_valid     (pub_desc_valid),
    .desc_in_ready      (desc_in_ready),
    .pub_rec_valid      (pub_rec_valid),
    .rec_in_ready       (rec_in_ready),
    .bwa_deadline_alarm (bwa_deadline_alarm),
    .check_done         ((u_seq.map_state == 4'd3) && u_seq.check_finished),
    .cmp_placement_error(cmp_placement_error),
    .cmp_count_error    (cmp_count_error),
    .bank               (bank),
    .init_done          (init_done),
    .pub_busy           (pub_busy),
    .usd_rpt_ready      (usd_rpt_ready),
    .sync_s1            (u_seq.sync_s1),
    .dsf_sync_frame     (dsf_sync_frame),
    .map_state          (u_seq.map_state),
    .sync_pending       (u_seq.sync_pending),
    .map_frame          (map_frame),
    .map_timer          (u_seq.map_timer),
    .map_expired        (u_seq.map_expired)
);

// The compile pass reads pick_any only in CMP_WAIT and CMP_ENTRY while the
// head advance is ready, which must come after its first pick since reset.
module cw_bwa_compile_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] cmp_state,
    input logic [1:0] adv_state
);

  localparam logic [3:0] CMP_WAIT = 4'd8;
  localparam logic [3:0] CMP_ENTRY = 4'd12;
  localparam logic [1:0] ADV_READY = 2'd0;
  localparam logic [1:0] ADV_PICK = 2'd2;

  logic picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) picked <= 1'b0;
    else if (adv_state == ADV_PICK) picked <= 1'b1;
  end

  pick_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmp_state == CMP_WAIT || cmp_state == CMP_ENTRY) && adv_state == ADV_READY |-> picked)
  else $error("compile state %0d reached before the first pick", cmp_state);

endmodule

bind cw_bwa_compile cw_bwa_compile_checker u_compile_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmp_state(cmp_state),
    .adv_state(adv_state)
);

// The commit check leaves every map room for its ranging structure, all of
// its quiet sub-windows and one dynamic structure, so the cap never cuts them
module cw_bwa_room_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] cls_state,
    input logic [31:0] quiet_count_wide,
    input logic [31:0] room_wide
);

  localparam logic [4:0] ST_ROOM = 5'd13;

  room_for_quiet_and_ranging :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_state == ST_ROOM |-> quiet_count_wide < room_wide)
  else $error("%0d sub-windows against a room of %0d after ranging", quiet_count_wide, room_wide);

endmodule

bind cw_bwa_class cw_bwa_room_checker u_room_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cls_state       (cls_state),
    .quiet_count_wide(quiet_count_wide),
    .room_wide       (room_wide)
);
