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
  non_assured_deferred_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) deferred && class_s3 == NonAssured);
  best_effort_deferred_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) deferred && class_s3 == BestEffort);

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
    .issue_s2b      (issue_s2b),
    .class_s2b      (class_s2b),
    .issue_s3       (issue_s3),
    .taken_given_s3 (taken_given_s3),
    .share_alone_s3 (share_alone_s3),
    .structures_open(structures_open),
    .assured_open   (assured_open),
    .assured_s3     (assured_s3),
    .assured_cap    (assured_cap),
    .quiet_in_map   (cls_quiet_count != '0),
    .place_answer   (cls_place_answer),
    .place_placed   (cls_place_placed)
);
