// Allocator cover points: grants per class in the grant pass, deferrals at the structure cap, cuts
module cw_bwa_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        grant_mode,
    input logic        issue_s2b,
    input logic [ 1:0] class_s2b,
    input logic        issue_s3,
    input logic        taken_given_s3,
    input logic [15:0] share_alone_s3,
    input logic        structures_open,
    input logic        assured_open,
    input logic [15:0] assured_s3,
    input logic [15:0] assured_cap,
    input logic        quiet_in_map,
    input logic        place_answer,
    input logic        place_placed
);

  localparam logic [1:0] Assured = 2'd1;
  localparam logic [1:0] NonAssured = 2'd2;
  localparam logic [1:0] BestEffort = 2'd3;

  // the class moves with its allocation from s2b to s3
  logic [1:0] class_s3;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) class_s3 <= 2'd0;
    else if (issue_s2b) class_s3 <= class_s2b;
  end

  logic wants, granted, deferred;
  assign wants = issue_s3 && grant_mode && (taken_given_s3 || share_alone_s3 != 16'd0);
  assign granted = wants && structures_open;
  assign deferred = wants && !structures_open;

  assured_granted :
  cover property (@(posedge clk) disable iff (!rst_n) granted && class_s3 == Assured);
  non_assured_granted :
  cover property (@(posedge clk) disable iff (!rst_n) granted && class_s3 == NonAssured);
  best_effort_granted :
  cover property (@(posedge clk) disable iff (!rst_n) granted && class_s3 == BestEffort);
  assured_deferred_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) deferred && class_s3 == Assured);
  // The simulator keeps no cover counts, so the points that a make target
  // checks print their own at the end of the run
  int non_assured_deferred_hits;
  int best_effort_deferred_hits;

  non_assured_deferred_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) deferred && class_s3 == NonAssured)
    non_assured_deferred_hits++;
  best_effort_deferred_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) deferred && class_s3 == BestEffort)
    best_effort_deferred_hits++;

  final begin
    $display("cover %m.non_assured_deferred_at_cap: %0d", non_assured_deferred_hits);
    $display("cover %m.best_effort_deferred_at_cap: %0d", best_effort_deferred_hits);
  end

  // An assured grant cut to the room of a burst whose free interval a quiet
  // window shortened, and a burst that found no interval at all
  assured_cut_in_quiet_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_s3 && grant_mode && assured_open && assured_s3 > assured_cap && quiet_in_map);
  burst_deferred_whole :
  cover property (@(posedge clk) disable iff (!rst_n) place_answer && !place_placed);
endmodule

bind cw_bwa_class cw_bwa_cover u_bwa_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .grant_mode     (grant_mode),
    .issue_s2b      (u_demand.issue_s2b),
    .class_s2b      (u_demand.class_s2b),
    .issue_s3       (issue_s3),
    .taken_given_s3 (taken_given_s3),
    .share_alone_s3 (share_alone_s3),
    .structures_open(u_grant.structures_open),
    .assured_open   (u_grant.assured_open),
    .assured_s3     (assured_s3),
    .assured_cap    (u_grant.assured_cap),
    .quiet_in_map   (cls_quiet_count != '0),
    .place_answer   (cls_place_answer),
    .place_placed   (cls_place_placed)
);

// Allocator cover points at the map start: reports, message-pending flags and
// quiet window requests that meet it, and reports less the grants of later maps
module cw_bwa_map_cover #(
    parameter int ONU_COUNT = 128
) (
    input logic       clk,
    input logic       rst_n,
    input logic       map_start,
    input logic       report,
    input logic       report_less_grants,
    input logic       header,
    input logic       pending,
    input logic [7:0] header_onu,
    input logic       slot_sent,
    input logic [7:0] slot_onu,
    input logic       quiet_running,
    input logic       ranging_quiet,
    input logic       software_quiet
);

  report_at_map_start :
  cover property (@(posedge clk) disable iff (!rst_n) report && map_start);

  // counted for the make target, as above
  int report_before_map_start_hits;
  report_before_map_start :
  cover property (@(posedge clk) disable iff (!rst_n) report ##1 map_start)
    report_before_map_start_hits++;
  final $display("cover %m.report_before_map_start: %0d", report_before_map_start_hits);

  report_less_later_grants :
  cover property (@(posedge clk) disable iff (!rst_n) report_less_grants);

  // slots published since the map started, per ONU
  logic [ONU_COUNT-1:0] slot_in_map;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_in_map <= '0;
    else if (map_start) slot_in_map <= '0;
    else if (slot_sent && slot_onu < ONU_COUNT) slot_in_map[slot_onu] <= 1'b1;
  end

  pending_at_slot_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
      header && pending && slot_sent && header_onu == slot_onu);
  pending_after_slot_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
      header && pending && header_onu < ONU_COUNT && slot_in_map[header_onu]);

  quiet_requests_meet :
  cover property (@(posedge clk) disable iff (!rst_n)
      map_start && !quiet_running && ranging_quiet && software_quiet);
endmodule

bind cw_bwa cw_bwa_map_cover #(
    .ONU_COUNT(ONU_COUNT)
) u_bwa_map_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .map_start         (map_begin),
    .report            (usd_rpt_valid && init_done),
    .report_less_grants(u_reports.take_s3 && u_reports.fresh_s3 && !u_reports.stale_s3 &&
                        (u_reports.pair_low_s3 != '0 || u_reports.pair_high_s3 != '0)),
    .header            (usd_bh_valid),
    .pending           (usd_bh_pending),
    .header_onu        (usd_bh_onu),
    .slot_sent         (pub_msg_sent),
    .slot_onu          (pub_msg_onu),
    .quiet_running     (u_seq.quiet_running),
    .ranging_quiet     (rng_quiet_req),
    .software_quiet    (quiet_sw_request)
);
