// Class engine: the demand pass and the grant pass over the dynamic list.
// The demand pass takes in the reports of the last epoch, ages demand, adds
// credit and charges every ONU's assured-only burst to the budget. The grant
// pass visits the ONUs from a rotating start, or from the first allocation
// that the last map deferred at the structure cap, sizes each ONU's dynamic
// burst from its assured grants and its shares of the budget, and hands the
// burst to placement. A deferred burst rolls back its grants, budget and count.
// Both passes take one allocation every two cycles, which leaves every other
// read of the demand table to software.
module cw_bwa_class #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT),
    parameter GAP_AW = $clog2(8 * ONU_COUNT + 2)
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire cls_demand_start,
    output reg  cls_demand_done,
    input  wire cls_grant_start,
    output reg  cls_grant_done,
    input  wire cls_abort,

    // settings of the map
    input  wire [         15:0] cls_quantum,
    input  wire [          7:0] cls_age_limit,
    input  wire [          7:0] cls_poll_period,
    input  wire [   ONU_AW-1:0] cls_first_onu,
    input  wire [ONU_COUNT-1:0] cls_active,
    input  wire [ONU_COUNT-1:0] cls_msg_flags,
    input  wire [ONU_COUNT-1:0] cls_has_fixed,
    input  wire [   ALLOC_AW:0] cls_length,
    input  wire [ ALLOC_AW+1:0] cls_structure_room,
    input  wire [   GAP_AW-1:0] cls_quiet_count,
    output reg  [   GAP_AW-1:0] cls_quiet_limit,
    input  wire [         17:0] cls_free,
    input  wire                 cls_range_request,
    input  wire [          7:0] cls_range_onu,
    input  wire                 cls_range_rate,
    input  wire [         11:0] cls_range_overhead,
    output reg                  cls_range_placed,
    output reg  [         15:0] cls_placed_count,
    output reg  [         15:0] cls_deferred_count,
    output reg  [   ALLOC_AW:0] cls_grants,

    // dynamic list and ONU slots of the active bank, data in the next cycle
    output reg                        cls_list_read,
    output reg  [       ALLOC_AW-1:0] cls_list_addr,
    input  wire [ALLOC_AW+ONU_AW-1:0] cls_list_rdata,
    output reg                        cls_slot_read,
    output reg  [         ONU_AW-1:0] cls_slot_addr,
    input  wire [     2*ALLOC_AW+1:0] cls_slot_rdata,

    // active profiles and allocation entries
    output reg                 cls_profile_read,
    output reg  [  ONU_AW-1:0] cls_profile_addr,
    input  wire [        21:0] cls_profile_rdata,
    output reg                 cls_entry_read,
    output wire [ALLOC_AW-1:0] cls_entry_addr,
    input  wire [        13:0] cls_entry_a0,
    input  wire [        31:0] cls_entry_rates,
    input  wire [         7:0] cls_entry_weight,

    // demand table and reports
    output wire                cls_rep_read,
    output wire [ALLOC_AW-1:0] cls_rep_alloc,
    input  wire [        63:0] cls_rep_demand,
    input  wire [        23:0] cls_rep_report,
    input  wire                cls_rep_fresh,
    output reg                 cls_rep_write,
    output reg  [ALLOC_AW-1:0] cls_rep_write_alloc,
    output reg  [        63:0] cls_rep_write_data,

    // grant list
    output reg                cls_grant_write,
    output reg [ALLOC_AW-1:0] cls_grant_addr,
    output reg [        76:0] cls_grant_wdata,

    // placement
    output reg         cls_place_request,
    output reg  [17:0] cls_place_region,
    output reg  [11:0] cls_place_overhead,
    output reg  [69:0] cls_place_entry,
    input  wire        cls_place_answer,
    input  wire        cls_place_placed,
    output reg         cls_place_flush,
    input  wire        cls_place_flushed,
    output reg         cls_place_query,
    input  wire        cls_place_longest_valid,
    input  wire [16:0] cls_place_longest
);

  `include "cw_bwa_defs.vh"

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_DEMAND = 5'd1;
  localparam [4:0] ST_DEMAND_DRAIN = 5'd2;
  localparam [4:0] ST_RANGE_READ = 5'd3;
  localparam [4:0] ST_RANGE_PLACE = 5'd4;
  localparam [4:0] ST_ONU_READ = 5'd5;
  localparam [4:0] ST_ONU_CHECK = 5'd6;
  localparam [4:0] ST_WALK = 5'd7;
  localparam [4:0] ST_CLOSE = 5'd8;
  localparam [4:0] ST_LENGTH = 5'd9;
  localparam [4:0] ST_PLACE = 5'd10;
  localparam [4:0] ST_FLUSH = 5'd11;
  localparam [4:0] ST_RANGE_WAIT = 5'd12;
  localparam [4:0] ST_ROOM = 5'd13;
  localparam [4:0] ST_ONU_LIMIT = 5'd14;
  localparam [4:0] ST_ONU_ROOM = 5'd15;
  localparam [4:0] ST_ONU_WORDS = 5'd16;
  localparam [4:0] ST_ONU_FIFTH = 5'd17;

  // the ONU count fits the counter, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [ONU_AW:0] ONU_END = ONU_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  reg  [            4:0] cls_state;
  reg                    grant_mode;

  // issue and the two pipeline stages behind it
  reg  [     ALLOC_AW:0] walk_index;
  reg  [     ALLOC_AW:0] walk_end;
  reg                    walk_slot;
  reg                    issue_s1;
  wire [   ALLOC_AW-1:0] alloc_s1;
  wire [     ONU_AW-1:0] onu_s1;
  // RAM outputs of the allocation, registered as they arrive
  wire                   walk_issue;
  wire                   new_onu_s1;

  // allocation pipeline, stage 3
  wire                   demand_busy;
  wire                   issue_s3;
  wire [   ALLOC_AW-1:0] alloc_s3;
  wire [     ONU_AW-1:0] onu_s3;
  wire                   new_onu_s3;
  wire [           23:0] demand_s3;
  wire [           15:0] credit_s3;
  wire [            7:0] age_s3;
  wire [            7:0] poll_s3;
  wire [           15:0] assured_s3;
  wire [           15:0] want_s3;
  wire                   polled_s3;
  wire [           15:0] max_rate_s3;
  wire [           23:0] credit_gain_s3;
  wire                   rate_s3;
  wire [           11:0] overhead_s3;
  wire [           15:0] share_wish_s3;

  // demand-pass values
  wire [           24:0] credit_sum_s3;
  wire [           15:0] credit_new_s3;

  // grant-pass values
  reg  [           16:0] share_room;
  reg  [   ALLOC_AW+1:0] structure_room;
  reg                    range_reserved;
  reg  [           16:0] assured_room;
  reg  [           16:0] words_limit_q;
  reg  [           16:0] walk_words;
  wire [           15:0] assured_given_s3;
  wire                   write_s4;
  wire [   ALLOC_AW-1:0] addr_s4;
  wire [           16:0] grant_s4;
  wire [           15:0] share_s4;
  wire [           76:0] grant_wdata_s4;
  wire                   taken_given_s3;
  wire [   ALLOC_AW+1:0] room_after_range;
  wire [           31:0] quiet_count_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           31:0] room_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [           16:0] assured_words;
  wire [           16:0] words_limit;
  wire [           16:0] assured_words_rdata;
  wire [           16:0] budget_words;
  wire [           15:0] share_taken_s3;
  wire [           15:0] share_alone_s3;
  wire [           16:0] room_taken_s3;
  wire [           16:0] room_alone_s3;
  wire                   structure_s3;
  wire                   capped_s3;
  wire                   skip_s3;

  // first allocation deferred at the cap, in this map and in the last one
  reg                    capped_seen;
  reg  [     ONU_AW-1:0] capped_onu;
  reg  [   ALLOC_AW-1:0] capped_alloc;
  reg                    resume_valid;
  reg  [     ONU_AW-1:0] resume_onu;
  reg  [   ALLOC_AW-1:0] resume_alloc;
  reg                    resume_map;
  reg                    resume_skip;

  // ONU being summed or sized
  reg  [     ONU_AW-1:0] onu_cur;
  reg                    onu_cur_valid;
  reg                    onu_rate;
  reg  [           11:0] onu_overhead;
  reg                    onu_slot;
  reg  [           17:0] onu_words;
  reg  [     ALLOC_AW:0] onu_structures;
  reg  [   ALLOC_AW-1:0] onu_first_alloc;
  reg  [           23:0] onu_first_demand;
  reg  [           15:0] onu_first_credit;
  reg  [            7:0] onu_first_age;
  reg                    onu_first_taken;
  reg                    onu_due;
  reg  [       ONU_AW:0] onu_visited;
  reg  [     ONU_AW-1:0] onu_next;

  // budget, structure count and roll-back points
  wire [           17:0] budget;
  reg  [     ALLOC_AW:0] grant_ptr;
  reg  [     ALLOC_AW:0] grant_saved;
  reg  [   ALLOC_AW+1:0] structures;
  reg  [   ALLOC_AW+1:0] structures_saved;
  reg  [           23:0] charge;

  // burst length
  reg                    len_valid;
  reg  [           16:0] len_words;
  reg                    len_rate;
  reg  [           11:0] len_overhead;
  wire                   len_done;
  wire [           20:0] len_units;
  wire [           11:0] len_tag_overhead;
  // only the unit count is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           16:0] len_unused_words;
  wire [           20:0] len_unused_bytes;
  wire [           20:0] len_unused_coded;
  wire [            9:0] len_unused_codewords;
  wire                   len_unused_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [            3:0] len_flight;
  wire [           17:0] region_sum;
  wire [           17:0] range_region;
  wire [           24:0] charge_sum;
  wire [  ALLOC_AW+12:0] structures_wide;

  // assured-only burst of the ONU being summed in the demand pass
  wire                   charge_busy;
  wire                   charge_len_valid;
  wire [           16:0] charge_len_words;
  wire                   charge_len_rate;
  wire [           11:0] charge_len_overhead;

  assign walk_issue = ((cls_state == ST_DEMAND) || (cls_state == ST_WALK)) &&
      (walk_index != walk_end) && !walk_slot && !cls_abort;
  assign alloc_s1 = cls_list_rdata[ALLOC_AW-1:0];
  assign onu_s1 = cls_list_rdata[ALLOC_AW+:ONU_AW];
  assign new_onu_s1 = !onu_cur_valid || (onu_s1 != onu_cur);

  // table, profile, demand and report reads of stage 1
  assign cls_entry_addr = alloc_s1;
  assign cls_rep_read = issue_s1;
  assign cls_rep_alloc = alloc_s1;

  always @(*) begin
    cls_list_read = walk_issue;
    cls_list_addr = walk_index[ALLOC_AW-1:0];
    cls_entry_read = issue_s1;
    cls_slot_read = (cls_state == ST_ONU_READ);
    cls_slot_addr = onu_next;
    cls_profile_read = 1'b0;
    cls_profile_addr = onu_s1;
    if (cls_state == ST_ONU_READ) begin
      cls_profile_read = 1'b1;
      cls_profile_addr = onu_next;
    end else if (issue_s1 && !grant_mode && new_onu_s1) begin
      cls_profile_read = 1'b1;
    end
  end

  // The burst entry holds only the low bits of the structure count, and the
  // budget in units is watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_count = ^{structures_wide, budget};
  /* verilator lint_on UNUSEDSIGNAL */
  // The gap count and the structure room differ in width between builds,
  // so both are compared at a common width.
  assign quiet_count_wide = {{(32 - GAP_AW) {1'b0}}, cls_quiet_count};
  assign room_wide = {{(30 - ALLOC_AW) {1'b0}}, room_after_range};
  // the resumed ONU leaves out its allocations ahead of the resume point
  assign skip_s3 = resume_skip && (alloc_s3 < resume_alloc);

  assign room_after_range = (cls_range_request && (structure_room != {(ALLOC_AW + 2) {1'b0}})) ?
      structure_room - 1'b1 : structure_room;

  // stage 3: credit and the grant's fate
  assign credit_sum_s3 = {9'd0, credit_s3} + {1'b0, credit_gain_s3};
  assign credit_new_s3 = ((want_s3 == 16'd0) || !cls_active[onu_s3]) ? 16'd0 :
      (credit_sum_s3 > {9'd0, max_rate_s3}) ? max_rate_s3 : credit_sum_s3[15:0];
  assign charge_sum = {7'd0, region_sum} + {1'b0, charge};
  assign structures_wide = {12'd0, onu_structures};
  assign range_region = {6'd0, cls_range_overhead} +
      (cls_range_rate ? BWA_RANGING_UNITS_25G : BWA_RANGING_UNITS_10G);
  assign region_sum = (len_units[20:17] != 4'd0) ? 18'h3ffff :
      {1'b0, len_units[16:0]} + {6'd0, len_tag_overhead};

  cw_bwa_len #(
      .TAG_W(12)
  ) u_len (
      .clk              (clk),
      .rst_n            (rst_n),
      .len_in_valid     (len_valid),
      .len_in_words     (len_words),
      .len_in_rate      (len_rate),
      .len_in_tag       (len_overhead),
      .len_out_valid    (len_done),
      .len_out_words    (len_unused_words),
      .len_out_units    (len_units),
      .len_out_bytes    (len_unused_bytes),
      .len_out_coded    (len_unused_coded),
      .len_out_codewords(len_unused_codewords),
      .len_out_rate     (len_unused_rate),
      .len_out_tag      (len_tag_overhead)
  );

  cw_bwa_demand #(
      .ALLOC_COUNT(ALLOC_COUNT),
      .ONU_COUNT  (ONU_COUNT)
  ) u_demand (
      .clk             (clk),
      .rst_n           (rst_n),
      .dmd_abort       (cls_abort),
      .dmd_grant_mode  (grant_mode),
      .dmd_age_limit   (cls_age_limit),
      .dmd_poll_period (cls_poll_period),
      .dmd_quantum     (cls_quantum),
      .dmd_issue       (issue_s1),
      .dmd_alloc       (alloc_s1),
      .dmd_onu         (onu_s1),
      .dmd_new_onu     (new_onu_s1),
      .dmd_entry_a0    (cls_entry_a0),
      .dmd_entry_rates (cls_entry_rates),
      .dmd_entry_weight(cls_entry_weight),
      .dmd_demand      (cls_rep_demand),
      .dmd_profile     (cls_profile_rdata),
      .dmd_report      (cls_rep_report),
      .dmd_fresh       (cls_rep_fresh),
      .dmd_busy        (demand_busy),
      .issue_s3        (issue_s3),
      .alloc_s3        (alloc_s3),
      .onu_s3          (onu_s3),
      .new_onu_s3      (new_onu_s3),
      .demand_s3       (demand_s3),
      .credit_s3       (credit_s3),
      .age_s3          (age_s3),
      .poll_s3         (poll_s3),
      .assured_s3      (assured_s3),
      .want_s3         (want_s3),
      .polled_s3       (polled_s3),
      .max_rate_s3     (max_rate_s3),
      .credit_gain_s3  (credit_gain_s3),
      .rate_s3         (rate_s3),
      .overhead_s3     (overhead_s3),
      .share_wish_s3   (share_wish_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_state <= ST_IDLE;
      grant_mode <= 1'b0;
      cls_demand_done <= 1'b0;
      cls_grant_done <= 1'b0;
      cls_range_placed <= 1'b0;
      cls_placed_count <= 16'd0;
      cls_deferred_count <= 16'd0;
      cls_grants <= {(ALLOC_AW + 1) {1'b0}};
      cls_rep_write <= 1'b0;
      cls_rep_write_alloc <= {ALLOC_AW{1'b0}};
      cls_rep_write_data <= 64'd0;
      cls_grant_write <= 1'b0;
      cls_grant_addr <= {ALLOC_AW{1'b0}};
      cls_grant_wdata <= 77'd0;
      cls_place_request <= 1'b0;
      cls_place_region <= 18'd0;
      cls_place_overhead <= 12'd0;
      cls_place_entry <= 70'd0;
      cls_place_flush <= 1'b0;
      walk_index <= {(ALLOC_AW + 1) {1'b0}};
      walk_end <= {(ALLOC_AW + 1) {1'b0}};
      walk_slot <= 1'b0;
      issue_s1 <= 1'b0;
      share_room <= 17'd0;
      structure_room <= {(ALLOC_AW + 2) {1'b0}};
      range_reserved <= 1'b0;
      assured_room <= 17'd0;
      words_limit_q <= 17'd0;
      walk_words <= 17'd0;
      assured_words <= 17'd0;
      cls_quiet_limit <= {GAP_AW{1'b0}};
      cls_place_query <= 1'b0;
      onu_cur <= {ONU_AW{1'b0}};
      onu_cur_valid <= 1'b0;
      onu_rate <= 1'b0;
      onu_overhead <= 12'd0;
      onu_slot <= 1'b0;
      onu_words <= 18'd0;
      onu_structures <= {(ALLOC_AW + 1) {1'b0}};
      onu_first_alloc <= {ALLOC_AW{1'b0}};
      onu_first_demand <= 24'd0;
      onu_first_credit <= 16'd0;
      onu_first_age <= 8'd0;
      onu_first_taken <= 1'b0;
      onu_due <= 1'b0;
      onu_visited <= {(ONU_AW + 1) {1'b0}};
      onu_next <= {ONU_AW{1'b0}};
      grant_ptr <= {(ALLOC_AW + 1) {1'b0}};
      grant_saved <= {(ALLOC_AW + 1) {1'b0}};
      structures <= {(ALLOC_AW + 2) {1'b0}};
      structures_saved <= {(ALLOC_AW + 2) {1'b0}};
      charge <= 24'd0;
      len_valid <= 1'b0;
      len_words <= 17'd0;
      len_rate <= 1'b0;
      len_overhead <= 12'd0;
      len_flight <= 4'd0;
      capped_seen <= 1'b0;
      capped_onu <= {ONU_AW{1'b0}};
      capped_alloc <= {ALLOC_AW{1'b0}};
      resume_valid <= 1'b0;
      resume_onu <= {ONU_AW{1'b0}};
      resume_alloc <= {ALLOC_AW{1'b0}};
      resume_map <= 1'b0;
      resume_skip <= 1'b0;
    end else begin
      cls_demand_done <= 1'b0;
      cls_grant_done <= 1'b0;
      cls_rep_write <= 1'b0;
      cls_grant_write <= 1'b0;
      cls_place_request <= 1'b0;
      cls_place_flush <= 1'b0;
      cls_place_query <= 1'b0;
      len_valid <= 1'b0;
      len_flight <= len_flight + {3'd0, len_valid} - {3'd0, len_done};

      // issue every other cycle
      issue_s1 <= walk_issue;
      walk_slot <= walk_issue;
      if (walk_issue) begin
        walk_index <= walk_index + 1'b1;
      end
      if (issue_s1) begin
        onu_cur       <= onu_s1;
        onu_cur_valid <= 1'b1;
      end
      if (cls_abort) begin
        cls_state <= ST_IDLE;
        issue_s1  <= 1'b0;
      end else begin
        case (cls_state)
          ST_IDLE: begin
            if (cls_demand_start) begin
              grant_mode <= 1'b0;
              walk_index <= {(ALLOC_AW + 1) {1'b0}};
              walk_end <= cls_length;
              onu_cur_valid <= 1'b0;
              onu_words <= 18'd0;
              onu_structures <= {(ALLOC_AW + 1) {1'b0}};
              charge <= 24'd0;
              cls_state <= ST_DEMAND;
            end else if (cls_grant_start) begin
              grant_mode <= 1'b1;
              grant_ptr <= {(ALLOC_AW + 1) {1'b0}};
              structures <= {(ALLOC_AW + 2) {1'b0}};
              cls_placed_count <= 16'd0;
              cls_deferred_count <= 16'd0;
              cls_range_placed <= 1'b0;
              onu_visited <= {(ONU_AW + 1) {1'b0}};
              onu_next <= resume_valid ? resume_onu : cls_first_onu;
              resume_map <= resume_valid;
              capped_seen <= 1'b0;
              structure_room <= cls_structure_room;
              cls_state <= ST_ROOM;
            end
          end

          // demand pass
          ST_DEMAND: begin
            if ((walk_index == walk_end) && !walk_slot) begin
              cls_state <= ST_DEMAND_DRAIN;
            end
          end

          ST_DEMAND_DRAIN: begin
            if (!issue_s1 && !demand_busy && !issue_s3 && !charge_busy && (len_flight == 4'd0) &&
                !len_valid) begin
              cls_demand_done <= 1'b1;
              cls_state <= ST_IDLE;
            end
          end

          // ranging burst first
          ST_RANGE_READ: cls_state <= range_reserved ? ST_RANGE_PLACE : ST_ONU_READ;

          ST_RANGE_PLACE: begin
            cls_place_request <= 1'b1;
            cls_place_region <= range_region;
            cls_place_overhead <= cls_range_overhead;
            cls_place_entry <= {
              cls_range_overhead,
              1'b0,
              1'b1,
              1'b0,
              {BWA_D_COUNT_W{1'b0}},
              17'd1,
              cls_range_rate,
              cls_range_onu,
              17'd0
            };
            cls_state <= ST_RANGE_WAIT;
          end

          ST_RANGE_WAIT: begin
            if (cls_place_answer) begin
              cls_range_placed <= cls_place_placed;
              if (!cls_place_placed) begin
                structure_room <= structure_room + 1'b1;
              end
              cls_state <= ST_ONU_READ;
            end
          end

          // The ranging structure and then the map's quiet sub-windows take
          // their room ahead of the grants. An unused ranging room returns.
          ST_ROOM: begin
            range_reserved <= cls_range_request && (structure_room != {(ALLOC_AW + 2) {1'b0}});
            if (quiet_count_wide < room_wide) begin
              cls_quiet_limit <= cls_quiet_count;
              structure_room  <= room_after_range - quiet_count_wide[ALLOC_AW+1:0];
            end else begin
              cls_quiet_limit <= room_wide[GAP_AW-1:0];
              structure_room  <= {(ALLOC_AW + 2) {1'b0}};
            end
            cls_state <= cls_range_request ? ST_RANGE_READ : ST_ONU_READ;
          end

          // grant pass, one ONU at a time from the rotating start
          ST_ONU_READ: begin
            if (onu_visited == ONU_END) begin
              cls_place_flush <= 1'b1;
              cls_state <= ST_FLUSH;
            end else begin
              cls_state <= ST_ONU_CHECK;
            end
          end

          ST_ONU_CHECK: begin
            onu_visited <= onu_visited + 1'b1;
            onu_next <= ({1'b0, onu_next} == ONU_END - 1'b1) ? {ONU_AW{1'b0}} : onu_next + 1'b1;
            onu_cur <= onu_next;
            onu_cur_valid <= 1'b1;
            onu_rate <= cls_profile_rdata[BWA_P_RATE];
            onu_overhead <= cls_profile_rdata[BWA_P_OVH_LO+:BWA_P_OVH_W];
            onu_slot <= cls_msg_flags[onu_next] && !cls_has_fixed[onu_next];
            onu_words <= 18'd0;
            onu_structures <= {(ALLOC_AW + 1) {1'b0}};
            onu_first_taken <= 1'b0;
            onu_due <= 1'b0;
            resume_skip <= resume_map && (onu_visited == {(ONU_AW + 1) {1'b0}});
            grant_saved <= grant_ptr;
            structures_saved <= structures;
            walk_index <= cls_slot_rdata[2*ALLOC_AW+1-:ALLOC_AW+1];
            walk_end <= cls_slot_rdata[2*ALLOC_AW+1-:ALLOC_AW+1] + cls_slot_rdata[ALLOC_AW:0];
            assured_words <= assured_words_rdata;
            if (!cls_active[onu_next] || (cls_slot_rdata[ALLOC_AW:0] == {(ALLOC_AW + 1) {1'b0}})) begin
              cls_state <= ST_ONU_READ;
            end else begin
              cls_place_query <= 1'b1;
              cls_state <= ST_ONU_LIMIT;
            end
          end

          // word limit and budget in words, in the budget unit
          ST_ONU_LIMIT: begin
            if (cls_place_longest_valid) begin
              cls_state <= ST_ONU_FIFTH;
            end
          end

          ST_ONU_FIFTH: cls_state <= ST_ONU_WORDS;

          // The budget in words is taken once per ONU; shares then spend it
          // word for word, since every word of the ONU costs the same units.
          ST_ONU_WORDS: begin
            words_limit_q <= words_limit;
            walk_words <= budget_words;
            cls_state <= ST_ONU_ROOM;
          end

          ST_ONU_ROOM: begin
            share_room <= (words_limit_q > assured_words) ? words_limit_q - assured_words : 17'd0;
            assured_room <= (words_limit_q > (onu_slot ? 17'd7 : 17'd1)) ?
                words_limit_q - (onu_slot ? 17'd7 : 17'd1) : 17'd0;
            cls_state <= ST_WALK;
          end

          ST_WALK: begin
            if ((walk_index == walk_end) && !walk_slot && !issue_s1 && !demand_busy && !issue_s3 &&
                !write_s4) begin
              cls_state <= ST_CLOSE;
            end
          end

          // a slot with nothing granted still needs a burst
          ST_CLOSE: begin
            if ((onu_structures == {(ALLOC_AW + 1) {1'b0}}) && onu_slot &&
                (structures < structure_room)) begin
              cls_grant_write <= 1'b1;
              cls_grant_addr <= grant_ptr[ALLOC_AW-1:0];
              cls_grant_wdata <= {
                onu_first_age,
                onu_first_credit,
                onu_first_demand,
                17'd0,
                {(12 - ALLOC_AW) {1'b0}},
                onu_first_alloc
              };
              grant_ptr <= grant_ptr + 1'b1;
              structures <= structures + 1'b1;
              onu_structures <= {{ALLOC_AW{1'b0}}, 1'b1};
              onu_words <= onu_words + 18'd1;
              cls_state <= ST_LENGTH;
            end else if (onu_structures == {(ALLOC_AW + 1) {1'b0}}) begin
              // A burst that was due but got no structure, for want of
              // words under the limit or at the cap, found no room too.
              if (onu_due || onu_slot) begin
                cls_deferred_count <= cls_deferred_count + 1'b1;
              end
              cls_state <= ST_ONU_READ;
            end else begin
              cls_state <= ST_LENGTH;
            end
          end

          ST_LENGTH: begin
            if (len_done) begin
              cls_place_request <= 1'b1;
              cls_place_region <= region_sum;
              cls_place_overhead <= onu_overhead;
              cls_place_entry <= {
                onu_overhead,
                1'b0,
                1'b0,
                onu_slot,
                structures_wide[BWA_D_COUNT_W-1:0],
                len_words,
                onu_rate,
                {(8 - ONU_AW) {1'b0}},
                onu_cur,
                17'd0
              };
              cls_state <= ST_PLACE;
            end else if (!len_valid && (len_flight == 4'd0)) begin
              len_valid <= 1'b1;
              len_rate <= onu_rate;
              len_overhead <= onu_overhead;
              len_words <= (onu_words + (onu_slot ? 18'd7 : 18'd1) > {1'b0, BWA_WORDS_MAX}) ?
                  BWA_WORDS_MAX : onu_words[16:0] + (onu_slot ? 17'd7 : 17'd1);
            end
          end

          ST_PLACE: begin
            if (cls_place_answer) begin
              if (cls_place_placed) begin
                cls_placed_count <= cls_placed_count + 1'b1;
              end else begin
                cls_deferred_count <= cls_deferred_count + 1'b1;
                grant_ptr <= grant_saved;
                structures <= structures_saved;
              end
              cls_state <= ST_ONU_READ;
            end
          end

          ST_FLUSH: begin
            if (cls_place_flushed) begin
              resume_valid <= capped_seen;
              resume_onu <= capped_onu;
              resume_alloc <= capped_alloc;
              cls_grants <= grant_ptr;
              cls_grant_done <= 1'b1;
              cls_state <= ST_IDLE;
            end
          end

          default: cls_state <= ST_IDLE;
        endcase
      end

      // stage 3, demand pass: write back
      if (issue_s3 && !grant_mode) begin
        cls_rep_write <= 1'b1;
        cls_rep_write_alloc <= alloc_s3;
        cls_rep_write_data <= {8'd0, poll_s3, age_s3, credit_new_s3, demand_s3};
      end

      // demand pass: an ONU's assured-only burst to the length unit
      if (charge_len_valid) begin
        len_valid <= 1'b1;
        len_rate <= charge_len_rate;
        len_overhead <= charge_len_overhead;
        len_words <= charge_len_words;
      end
      if (len_done && !grant_mode) begin
        charge <= charge_sum[24] ? 24'hffffff : charge_sum[23:0];
      end

      if (write_s4) begin
        cls_grant_write <= 1'b1;
        cls_grant_addr <= addr_s4;
        cls_grant_wdata <= grant_wdata_s4;
        onu_words <= (onu_words + {1'b0, grant_s4} + 18'd1 > {1'b0, BWA_WORDS_MAX}) ?
            {1'b0, BWA_WORDS_MAX} : onu_words + {1'b0, grant_s4} + 18'd1;
      end

      // stage 3, grant pass: keep the grant and spend the budget
      if (issue_s3 && grant_mode) begin
        if (!onu_first_taken) begin
          onu_first_taken <= 1'b1;
          onu_first_alloc <= alloc_s3;
          onu_first_demand <= demand_s3;
          onu_first_credit <= credit_s3;
          onu_first_age <= age_s3;
        end
        if (((assured_s3 != 16'd0) || polled_s3) && !skip_s3) begin
          onu_due <= 1'b1;
        end
        if (capped_s3 && !capped_seen) begin
          capped_seen  <= 1'b1;
          capped_onu   <= onu_s3;
          capped_alloc <= alloc_s3;
        end
        if (structure_s3) begin
          grant_ptr <= grant_ptr + 1'b1;
          structures <= structures + 1'b1;
          onu_structures <= onu_structures + 1'b1;
          share_room <= taken_given_s3 ? room_taken_s3 : room_alone_s3;
          if (taken_given_s3) begin
            assured_room <= assured_room - {1'b0, assured_given_s3} - 17'd1;
          end
          walk_words <= walk_words - {1'b0, taken_given_s3 ? share_taken_s3 : share_alone_s3};
        end
      end
    end
  end

  cw_bwa_budget u_budget (
      .clk             (clk),
      .rst_n           (rst_n),
      .bud_load        ((cls_state == ST_IDLE) && !cls_demand_start && cls_grant_start),
      .bud_free        (cls_free),
      .bud_charge      (charge),
      .bud_range       (cls_state == ST_RANGE_PLACE),
      .bud_range_region(range_region),
      .bud_save        ((cls_state == ST_ONU_CHECK) && !cls_abort),
      .bud_restore     ((cls_state == ST_PLACE) && cls_place_answer && !cls_place_placed),
      .bud_spend       (write_s4),
      .bud_share       (share_s4),
      .bud_budget      (budget),
      .bud_rate        (onu_rate),
      .bud_limit       ((cls_state == ST_ONU_LIMIT) && cls_place_longest_valid && !cls_abort),
      .bud_longest     (cls_place_longest),
      .bud_overhead    (onu_overhead),
      .bud_fifth       ((cls_state == ST_ONU_FIFTH) && !cls_abort),
      .bud_words_limit (words_limit),
      .bud_budget_words(budget_words)
  );

  cw_bwa_grant #(
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_grant (
      .clk               (clk),
      .rst_n             (rst_n),
      .gnt_abort         (cls_abort),
      .gnt_grant_mode    (grant_mode),
      .gnt_walk_words    (walk_words),
      .gnt_share_room    (share_room),
      .gnt_assured_room  (assured_room),
      .gnt_structures    (structures),
      .gnt_structure_room(structure_room),
      .gnt_grant_ptr     (grant_ptr[ALLOC_AW-1:0]),
      .gnt_skip          (skip_s3),
      .issue_s3          (issue_s3),
      .alloc_s3          (alloc_s3),
      .demand_s3         (demand_s3),
      .credit_s3         (credit_s3),
      .age_s3            (age_s3),
      .assured_s3        (assured_s3),
      .polled_s3         (polled_s3),
      .share_wish_s3     (share_wish_s3),
      .assured_given_s3  (assured_given_s3),
      .taken_given_s3    (taken_given_s3),
      .share_taken_s3    (share_taken_s3),
      .share_alone_s3    (share_alone_s3),
      .room_taken_s3     (room_taken_s3),
      .room_alone_s3     (room_alone_s3),
      .structure_s3      (structure_s3),
      .capped_s3         (capped_s3),
      .write_s4          (write_s4),
      .addr_s4           (addr_s4),
      .grant_s4          (grant_s4),
      .share_s4          (share_s4),
      .grant_wdata_s4    (grant_wdata_s4)
  );

  cw_bwa_charge #(
      .ONU_COUNT(ONU_COUNT)
  ) u_charge (
      .clk             (clk),
      .rst_n           (rst_n),
      .chg_start       (cls_demand_start),
      .chg_grant_mode  (grant_mode),
      .chg_drained     ((cls_state == ST_DEMAND_DRAIN) && !issue_s1 && !demand_busy && !issue_s3),
      .chg_busy        (charge_busy),
      .chg_active      (cls_active),
      .chg_msg_flags   (cls_msg_flags),
      .chg_has_fixed   (cls_has_fixed),
      .issue_s3        (issue_s3),
      .new_onu_s3      (new_onu_s3),
      .onu_s3          (onu_s3),
      .rate_s3         (rate_s3),
      .overhead_s3     (overhead_s3),
      .assured_s3      (assured_s3),
      .polled_s3       (polled_s3),
      .chg_len_valid   (charge_len_valid),
      .chg_len_words   (charge_len_words),
      .chg_len_rate    (charge_len_rate),
      .chg_len_overhead(charge_len_overhead),
      .chg_read        (cls_state == ST_ONU_READ),
      .chg_read_onu    (onu_next),
      .chg_words       (assured_words_rdata)
  );

endmodule
