// Bandwidth allocator. A commit written before a frame sync is checked after
// that sync, and a table whose fixed bursts fit becomes active with its fixed
// schedule, gap list and dynamic list. Each sync then builds the next map:
// message slots, the demand pass, the grant pass that places one dynamic
// burst per ONU in the gaps, and publication of fixed and dynamic bursts in
// line-time order. A map that is not ready by its deadline goes out with the
// fixed schedule alone and raises the deadline alarm.
module cw_bwa #(
    parameter ONU_COUNT   = 128,
    parameter ALLOC_COUNT = 1024
) (
    input wire clk,
    input wire rst_n,

    // configuration port
    input  wire        bwa_cfg_req,
    input  wire        bwa_cfg_write,
    input  wire [19:0] bwa_cfg_addr,
    input  wire [31:0] bwa_cfg_wdata,
    output wire        bwa_cfg_ack,
    output wire [31:0] bwa_cfg_rdata,
    output wire        bwa_cfg_error,
    output wire        bwa_init_done,

    // frame sync
    input wire        dsf_sync,
    input wire [50:0] dsf_sync_frame,

    // map stream to the framer
    output wire        bwa_map_valid,
    input  wire        bwa_map_ready,
    output wire [63:0] bwa_map_data,
    output wire        bwa_map_last,
    output wire        bwa_map_empty,

    // burst descriptors to the aligner
    output wire        bwa_desc_valid,
    input  wire        bwa_desc_ready,
    output wire [80:0] bwa_desc_data,

    // allocation records to the deframer
    output wire        bwa_rec_valid,
    input  wire        bwa_rec_ready,
    output wire [55:0] bwa_rec_data,

    // queue-status reports from the deframer
    input  wire        usd_rpt_valid,
    output wire        usd_rpt_ready,
    input  wire [11:0] usd_rpt_alloc,
    input  wire [23:0] usd_rpt_words,
    input  wire [15:0] usd_rpt_seq,

    // message-pending flags from burst headers
    input wire       usd_bh_valid,
    input wire [7:0] usd_bh_onu,
    input wire       usd_bh_pending,

    // ranging: quiet windows, ranging bursts and ONU activity
    input  wire                 rng_quiet_req,
    input  wire [         17:0] rng_quiet_units,
    input  wire                 rng_quiet_rate,
    output wire                 bwa_quiet_ack,
    output wire [         15:0] bwa_quiet_frame,
    output wire [         16:0] bwa_quiet_start,
    input  wire                 rng_range_req,
    input  wire [          7:0] rng_range_onu,
    input  wire                 rng_range_rate,
    output wire                 bwa_range_ack,
    input  wire [ONU_COUNT-1:0] rng_onu_active,

    output wire bwa_deadline_alarm
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_bwa_defs.vh"

  localparam ALLOC_AW = $clog2(ALLOC_COUNT);
  localparam ONU_AW = $clog2(ONU_COUNT);
  localparam INIT_AW = (ALLOC_AW > ONU_AW) ? ALLOC_AW : ONU_AW;
  localparam INIT_COUNT = (ALLOC_COUNT > ONU_COUNT) ? ALLOC_COUNT : ONU_COUNT;
  localparam SCHED_DEPTH = 2 * ALLOC_COUNT + BWA_MAX_BURSTS * ONU_COUNT;
  localparam SCHED_AW = $clog2(SCHED_DEPTH + 1);
  localparam SCHED_RAM_AW = $clog2(SCHED_DEPTH);
  localparam GAP_DEPTH = 8 * ONU_COUNT + 2;
  localparam GAP_AW = $clog2(GAP_DEPTH);
  localparam DYN_DEPTH = 17 * ONU_COUNT + 4;
  localparam DYN_AW = $clog2(DYN_DEPTH);
  localparam SLOT_W = 2 * ALLOC_AW + 2;
  localparam LIST_W = ALLOC_AW + ONU_AW;

  // five maximum maps plus slack
  localparam MAP_DEPTH = 256;
  localparam DESC_ENTRIES = 5 * (17 * ONU_COUNT + 2) + 64;
  localparam REC_ENTRIES = 5 * (2 * ALLOC_COUNT + 9 * ONU_COUNT + 1) + 64;
  localparam MAP_COUNT_W = $clog2(MAP_DEPTH + 4);
  localparam DESC_COUNT_W = $clog2(DESC_ENTRIES + 4);
  localparam REC_COUNT_W = $clog2(REC_ENTRIES + 4);
  // entries the publisher can have in flight when it stops issuing
  localparam PUB_SLACK = 16;

  // Depths and limits are sized to the counters they are compared with, and
  // every value fits, so the narrowing below loses nothing.
  /* verilator lint_off WIDTHTRUNC */
  localparam [DESC_COUNT_W-1:0] DESC_DEPTH = DESC_ENTRIES;
  localparam [REC_COUNT_W-1:0] REC_DEPTH = REC_ENTRIES;
  localparam [MAP_COUNT_W-1:0] MAP_ROOM = MAP_DEPTH - PUB_SLACK;
  localparam [DESC_COUNT_W-1:0] DESC_ROOM = DESC_ENTRIES - PUB_SLACK;
  localparam [REC_COUNT_W-1:0] REC_ROOM = REC_ENTRIES - PUB_SLACK;
  localparam [INIT_AW:0] INIT_END = INIT_COUNT;
  localparam [INIT_AW:0] REPORT_LIMIT = ALLOC_COUNT;
  localparam [INIT_AW:0] INIT_ONU_END = ONU_COUNT;
  localparam [ALLOC_AW+1:0] STRUCTURE_CAP = 2 * ALLOC_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  // map sequencing
  wire init_done;
  wire [INIT_AW:0] init_addr;
  wire bank;
  wire map_begin;
  wire [15:0] map_frame;
  wire map_fallback;
  wire commit_pending;
  wire [6:0] seq_status;
  wire [31:0] reg_map_cycles;
  wire [31:0] reg_misses;
  wire [31:0] reg_stale_reports;
  wire [31:0] reg_check_cycles;
  wire [31:0] reg_dynamic;
  wire seq_quiet_busy;
  wire seq_quiet_taken;
  wire seq_quiet_missed;
  wire [SCHED_AW-1:0] sched_length;
  wire [15:0] sched_bursts;
  wire [ALLOC_AW+3:0] sched_structures;
  wire [GAP_AW-1:0] gap_count;
  wire [ALLOC_AW:0] list_length;
  wire [ONU_COUNT-1:0] has_fixed;
  wire init_gap;
  wire init_slots;

  // settings and requests sampled at the map start
  wire [15:0] reg_quantum;
  wire [7:0] reg_age_limit;
  wire [7:0] reg_poll_period;
  wire [16:0] reg_quiet_start;
  wire reg_quiet_rate;
  wire [17:0] reg_quiet_units;
  wire [11:0] reg_range_overhead;
  wire quiet_sw_request;
  wire [ONU_COUNT-1:0] onu_active;
  wire [ONU_AW-1:0] first_onu;
  wire range_request;
  wire [7:0] range_onu;
  wire range_rate;
  wire [15:0] map_quantum;
  wire [7:0] map_age_limit;
  wire [7:0] map_poll_period;
  wire map_quiet_rate;
  wire [11:0] map_range_overhead;
  wire window_valid;
  wire [16:0] window_start;
  wire [17:0] window_end;
  wire pl_prepare;

  // message pass
  wire msg_issue;
  wire [ONU_AW-1:0] msg_addr;
  wire [ONU_COUNT-1:0] msg_flags;

  // configuration access
  wire [11:0] cfg_alloc_id;
  wire [13:0] cfg_index;
  wire cfg_demand_read;
  wire cfg_commit;
  wire sw_alloc_en;
  wire sw_onu_en;

  // tables
  wire tbl_alloc_en;
  wire tbl_alloc_write;
  wire [ALLOC_AW-1:0] tbl_alloc_addr;
  wire [13:0] tbl_alloc_a0;
  wire [16:0] tbl_alloc_size;
  wire [31:0] tbl_alloc_rates;
  wire [7:0] tbl_alloc_weight;
  wire tbl_onu_en;
  wire tbl_onu_write;
  wire [ONU_AW-1:0] tbl_onu_addr;
  wire [21:0] tbl_onu_rdata;
  wire [21:0] tbl_act_rdata;
  wire [13:0] tbl_aact_a0;
  wire [31:0] tbl_aact_rates;
  wire [7:0] tbl_aact_weight;

  // reports and demand
  wire rep_read;
  wire [ALLOC_AW-1:0] rep_read_alloc;
  wire [63:0] rep_demand;
  wire [23:0] rep_report;
  wire rep_fresh;
  wire rep_stale;
  wire rep_write;
  wire [ALLOC_AW-1:0] rep_write_alloc;
  wire [63:0] rep_write_data;

  // check, dynamic list and schedule
  wire cmp_start;
  wire cmp_abort;
  wire cmp_busy;
  wire cmp_done;
  wire cmp_placement_error;
  wire cmp_count_error;
  wire [SCHED_AW-1:0] cmp_length;
  wire [15:0] cmp_bursts;
  wire [ALLOC_AW+3:0] cmp_structures;
  wire cmp_alloc_en;
  wire [ALLOC_AW-1:0] cmp_alloc_addr;
  wire cmp_onu_en;
  wire [ONU_AW-1:0] cmp_onu_addr;
  wire cmp_sched_write;
  // The schedule addresses are counts that can reach SCHED_DEPTH, so their top
  // bit is never an address bit when SCHED_DEPTH is a power of two.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCHED_AW-1:0] cmp_sched_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [56:0] cmp_sched_wdata;
  wire [56:0] sched_rdata[0:1];
  wire cmp_gap_write;
  wire [GAP_AW-1:0] cmp_gap_addr;
  wire [33:0] cmp_gap_wdata;
  wire [GAP_AW-1:0] cmp_gaps;
  wire [33:0] gap_rdata[0:1];
  wire cmp_gather_valid;
  wire [ALLOC_AW-1:0] cmp_gather_alloc;
  wire [ONU_AW-1:0] cmp_gather_onu;
  wire cmp_gather_fixed;
  wire cmp_gather_end;
  wire ord_done;
  wire ord_list_write;
  wire [ALLOC_AW-1:0] ord_list_addr;
  wire [LIST_W-1:0] ord_list_wdata;
  wire ord_onu_write;
  wire [ONU_AW-1:0] ord_onu_addr;
  wire [SLOT_W-1:0] ord_onu_wdata;
  wire [ONU_COUNT-1:0] ord_has_fixed;
  wire [ALLOC_AW:0] ord_length;
  wire [LIST_W-1:0] list_rdata[0:1];
  wire [SLOT_W-1:0] slot_rdata[0:1];

  // class engine and placement
  wire cls_demand_done;
  wire cls_grant_done;
  wire cls_range_placed;
  wire [15:0] cls_placed_count;
  wire [15:0] cls_deferred_count;
  wire [ALLOC_AW:0] cls_grants;
  wire cls_list_read;
  wire [ALLOC_AW-1:0] cls_list_addr;
  wire cls_slot_read;
  wire [ONU_AW-1:0] cls_slot_addr;
  wire cls_profile_read;
  wire [ONU_AW-1:0] cls_profile_addr;
  wire cls_entry_read;
  wire [ALLOC_AW-1:0] cls_entry_addr;
  wire cls_rep_read;
  wire [ALLOC_AW-1:0] cls_rep_alloc;
  wire cls_rep_write;
  wire [ALLOC_AW-1:0] cls_rep_write_alloc;
  wire [63:0] cls_rep_write_data;
  wire cls_grant_write;
  wire [ALLOC_AW-1:0] cls_grant_addr;
  wire [76:0] cls_grant_wdata;
  wire cls_place_request;
  wire [17:0] cls_place_region;
  wire [11:0] cls_place_overhead;
  wire [69:0] cls_place_entry;
  wire cls_place_flush;
  wire cls_abort;
  wire pl_prepared;
  wire [17:0] pl_free;
  wire pl_gap_read;
  wire [GAP_AW-1:0] pl_gap_addr;
  wire pl_answer;
  wire pl_placed;
  wire pl_flushed;
  wire pl_dyn_write;
  wire [DYN_AW-1:0] pl_dyn_addr;
  wire [69:0] pl_dyn_wdata;
  wire [DYN_AW:0] pl_dyn_count;
  wire pl_quiet_seen;
  wire [GAP_AW-1:0] pl_quiet_count;
  wire [GAP_AW-1:0] cls_quiet_limit;
  wire cls_place_query;
  wire pl_longest_valid;
  wire [16:0] pl_longest;
  wire [16:0] pl_quiet_first;
  wire demand_go;
  wire grant_go;

  // merge, publication and output FIFOs
  wire pub_start;
  wire pub_busy;
  wire pub_done;
  wire pub_room;
  wire mg_sched_read;
  // like the check's, the publication's schedule address can be one bit
  // wider than the RAM's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCHED_AW-1:0] mg_sched_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mg_dyn_read;
  wire [DYN_AW-1:0] mg_dyn_addr;
  wire [69:0] dyn_rdata;
  wire mg_grant_read;
  wire [ALLOC_AW-1:0] mg_grant_addr;
  wire [76:0] grant_rdata;
  wire mg_valid;
  wire mg_ready;
  wire [BWA_E_W-1:0] mg_entry;
  wire pub_msg_sent;
  wire [7:0] pub_msg_onu;
  wire pub_wb_valid;
  wire [ALLOC_AW-1:0] pub_wb_alloc;
  wire [63:0] pub_wb_data;
  wire [16:0] pub_wb_size;
  wire [15:0] pub_next_seq;
  wire pub_map_valid;
  wire [65:0] pub_map_data;
  wire pub_desc_valid;
  wire [80:0] pub_desc_data;
  wire pub_rec_valid;
  wire [55:0] pub_rec_data;
  wire [65:0] map_fifo_data;
  wire [MAP_COUNT_W-1:0] map_count;
  wire [DESC_COUNT_W-1:0] desc_count;
  wire [REC_COUNT_W-1:0] rec_count;

  // The FIFOs' ready outputs are not needed because the publisher only
  // issues while each has room for everything in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  wire map_in_ready;
  wire desc_in_ready;
  wire rec_in_ready;
  // Maps are numbered locally in frame order from map 0. The bound checker
  // compares the numbers with the framer's.
  wire unused_frame = ^dsf_sync_frame;
  // The message pass reads only the period of the active profiles, and the
  // publisher's busy flag is watched by the bound checker.
  wire unused_profile = ^{tbl_act_rdata[21:20], tbl_act_rdata[11:0], pub_busy, cmp_busy};
  wire unused_count = ^{pl_dyn_count[DYN_AW], cls_grants, cmp_alloc_en, pub_msg_onu};
  // the windows' indices are wider than the smaller builds' tables
  wire unused_index = ^{cfg_alloc_id, cfg_index};
  /* verilator lint_on UNUSEDSIGNAL */

  assign bwa_init_done = init_done;
  assign usd_rpt_ready = init_done;

  // before the first commit the frame is one gap and no ONU has a list
  assign init_gap = !init_done && (init_addr == {(INIT_AW + 1) {1'b0}});
  assign init_slots = !init_done && (init_addr < INIT_ONU_END);

  // map sequencing and the message pass
  cw_bwa_seq #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .SCHED_AW   (SCHED_AW),
      .GAP_AW     (GAP_AW)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dsf_sync            (dsf_sync),
      .rng_quiet_req       (rng_quiet_req),
      .rng_quiet_units     (rng_quiet_units),
      .rng_quiet_rate      (rng_quiet_rate),
      .bwa_quiet_ack       (bwa_quiet_ack),
      .bwa_quiet_frame     (bwa_quiet_frame),
      .bwa_quiet_start     (bwa_quiet_start),
      .rng_range_req       (rng_range_req),
      .rng_range_onu       (rng_range_onu),
      .rng_range_rate      (rng_range_rate),
      .bwa_range_ack       (bwa_range_ack),
      .rng_onu_active      (rng_onu_active),
      .usd_bh_valid        (usd_bh_valid),
      .usd_bh_onu          (usd_bh_onu),
      .usd_bh_pending      (usd_bh_pending),
      .bwa_deadline_alarm  (bwa_deadline_alarm),
      .reg_quantum         (reg_quantum),
      .reg_age_limit       (reg_age_limit),
      .reg_poll_period     (reg_poll_period),
      .reg_quiet_start     (reg_quiet_start),
      .reg_quiet_rate      (reg_quiet_rate),
      .reg_quiet_units     (reg_quiet_units),
      .reg_range_overhead  (reg_range_overhead),
      .quiet_sw_request    (quiet_sw_request),
      .cfg_commit          (cfg_commit),
      .commit_pending      (commit_pending),
      .seq_status          (seq_status),
      .reg_map_cycles      (reg_map_cycles),
      .reg_misses          (reg_misses),
      .reg_stale_reports   (reg_stale_reports),
      .reg_check_cycles    (reg_check_cycles),
      .reg_dynamic         (reg_dynamic),
      .seq_quiet_busy      (seq_quiet_busy),
      .seq_quiet_taken     (seq_quiet_taken),
      .seq_quiet_missed    (seq_quiet_missed),
      .init_done           (init_done),
      .init_addr           (init_addr),
      .bank                (bank),
      .seq_sched_length    (sched_length),
      .seq_sched_bursts    (sched_bursts),
      .seq_sched_structures(sched_structures),
      .seq_gap_count       (gap_count),
      .seq_list_length     (list_length),
      .seq_has_fixed       (has_fixed),
      .cmp_start           (cmp_start),
      .cmp_abort           (cmp_abort),
      .cmp_done            (cmp_done),
      .cmp_placement_error (cmp_placement_error),
      .cmp_count_error     (cmp_count_error),
      .cmp_length          (cmp_length),
      .cmp_bursts          (cmp_bursts),
      .cmp_structures      (cmp_structures),
      .cmp_gaps            (cmp_gaps),
      .ord_done            (ord_done),
      .ord_length          (ord_length),
      .ord_has_fixed       (ord_has_fixed),
      .msg_issue           (msg_issue),
      .msg_addr            (msg_addr),
      .msg_period_s1       (tbl_act_rdata[BWA_P_PERIOD_LO+:8]),
      .msg_flags           (msg_flags),
      .map_begin           (map_begin),
      .map_frame           (map_frame),
      .map_fallback        (map_fallback),
      .first_onu           (first_onu),
      .onu_active          (onu_active),
      .range_request       (range_request),
      .range_onu           (range_onu),
      .range_rate          (range_rate),
      .map_quantum         (map_quantum),
      .map_age_limit       (map_age_limit),
      .map_poll_period     (map_poll_period),
      .map_quiet_rate      (map_quiet_rate),
      .map_range_overhead  (map_range_overhead),
      .window_valid        (window_valid),
      .window_start        (window_start),
      .window_end          (window_end),
      .pl_prepare          (pl_prepare),
      .pl_prepared         (pl_prepared),
      .pl_quiet_seen       (pl_quiet_seen),
      .pl_quiet_first      (pl_quiet_first),
      .demand_go           (demand_go),
      .grant_go            (grant_go),
      .cls_abort           (cls_abort),
      .cls_demand_done     (cls_demand_done),
      .cls_grant_done      (cls_grant_done),
      .cls_range_placed    (cls_range_placed),
      .cls_placed_count    (cls_placed_count),
      .cls_deferred_count  (cls_deferred_count),
      .rep_stale           (rep_stale),
      .pub_start           (pub_start),
      .pub_done            (pub_done),
      .pub_msg_sent        (pub_msg_sent),
      .pub_msg_onu         (pub_msg_onu[ONU_AW-1:0])
  );

  // configuration port
  cw_bwa_regs #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .bwa_cfg_req(bwa_cfg_req),
      .bwa_cfg_write(bwa_cfg_write),
      .bwa_cfg_addr(bwa_cfg_addr),
      .bwa_cfg_wdata(bwa_cfg_wdata),
      .bwa_cfg_ack(bwa_cfg_ack),
      .bwa_cfg_rdata(bwa_cfg_rdata),
      .bwa_cfg_error(bwa_cfg_error),
      .reg_init_done(init_done),
      .reg_commit_pending(commit_pending),
      .reg_status(seq_status),
      .reg_map_cycles(reg_map_cycles),
      .reg_misses(reg_misses),
      .reg_stale_reports(reg_stale_reports),
      .reg_structures(sched_structures),
      .reg_bursts(sched_bursts),
      .reg_check_cycles(reg_check_cycles),
      .reg_dynamic(reg_dynamic),
      .reg_quiet_busy(seq_quiet_busy),
      .reg_quiet_taken(seq_quiet_taken),
      .reg_quiet_missed(seq_quiet_missed),
      .reg_quantum(reg_quantum),
      .reg_age_limit(reg_age_limit),
      .reg_poll_period(reg_poll_period),
      .reg_quiet_start(reg_quiet_start),
      .reg_quiet_rate(reg_quiet_rate),
      .reg_quiet_units(reg_quiet_units),
      .reg_range_overhead(reg_range_overhead),
      .quiet_sw_request(quiet_sw_request),
      .cfg_commit(cfg_commit),
      .cfg_alloc_id(cfg_alloc_id),
      .cfg_index(cfg_index),
      .sw_alloc_en(sw_alloc_en),
      .sw_onu_en(sw_onu_en),
      .tbl_alloc_a0(tbl_alloc_a0),
      .tbl_alloc_size(tbl_alloc_size),
      .tbl_alloc_rates(tbl_alloc_rates),
      .tbl_alloc_weight(tbl_alloc_weight),
      .tbl_onu_rdata(tbl_onu_rdata),
      .reg_demand_busy(cls_rep_read),
      .cfg_demand_read(cfg_demand_read),
      .reg_demand(rep_demand[BWA_M_DEMAND_LO+:24])
  );

  // tables: the check owns the shadow bank while a commit is pending
  assign tbl_alloc_en = cmp_busy ? cmp_alloc_en : sw_alloc_en;
  assign tbl_alloc_write = !cmp_busy && bwa_cfg_write;
  assign tbl_alloc_addr = cmp_busy ? cmp_alloc_addr : cfg_alloc_id[ALLOC_AW-1:0];
  assign tbl_onu_en = cmp_busy ? cmp_onu_en : sw_onu_en;
  assign tbl_onu_write = !cmp_busy && bwa_cfg_write;
  assign tbl_onu_addr = cmp_busy ? cmp_onu_addr : cfg_index[ONU_AW-1:0];

  cw_bwa_tables #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_bank(bank),
      .tbl_init_valid(!init_done && (init_addr != INIT_END)),
      .tbl_init_addr(init_addr[INIT_AW-1:0]),
      .tbl_alloc_en(tbl_alloc_en),
      .tbl_alloc_write(tbl_alloc_write),
      .tbl_alloc_word(bwa_cfg_addr[3:2]),
      .tbl_alloc_addr(tbl_alloc_addr),
      .tbl_alloc_wdata(bwa_cfg_wdata),
      .tbl_alloc_a0(tbl_alloc_a0),
      .tbl_alloc_size(tbl_alloc_size),
      .tbl_alloc_rates(tbl_alloc_rates),
      .tbl_alloc_weight(tbl_alloc_weight),
      .tbl_onu_en(tbl_onu_en),
      .tbl_onu_write(tbl_onu_write),
      .tbl_onu_addr(tbl_onu_addr),
      .tbl_onu_wdata({
        bwa_cfg_wdata[31], bwa_cfg_wdata[24], bwa_cfg_wdata[23:16], bwa_cfg_wdata[BWA_P_OVH_W-1:0]
      }),
      .tbl_onu_rdata(tbl_onu_rdata),
      .tbl_act_en(msg_issue || cls_profile_read),
      .tbl_act_addr(msg_issue ? msg_addr : cls_profile_addr),
      .tbl_act_rdata(tbl_act_rdata),
      .tbl_aact_en(cls_entry_read),
      .tbl_aact_addr(cls_entry_addr),
      .tbl_aact_a0(tbl_aact_a0),
      .tbl_aact_rates(tbl_aact_rates),
      .tbl_aact_weight(tbl_aact_weight)
  );

  // report banks and demand table
  assign rep_read = cls_rep_read || cfg_demand_read;
  assign rep_read_alloc = cls_rep_read ? cls_rep_alloc : cfg_index[ALLOC_AW-1:0];
  assign rep_write = cls_rep_write || pub_wb_valid;
  assign rep_write_alloc = cls_rep_write ? cls_rep_write_alloc : pub_wb_alloc;
  assign rep_write_data = cls_rep_write ? cls_rep_write_data : pub_wb_data;

  cw_bwa_reports #(
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_reports (
      .clk            (clk),
      .rst_n          (rst_n),
      .rep_init_valid (!init_done && (init_addr < REPORT_LIMIT)),
      .rep_init_addr  (init_addr[ALLOC_AW-1:0]),
      .rep_epoch_flip (map_begin),
      .rep_valid      (usd_rpt_valid && init_done),
      .rep_alloc      (usd_rpt_alloc),
      .rep_words      (usd_rpt_words),
      .rep_seq        (usd_rpt_seq),
      .rep_keep_start (pub_start),
      .rep_keep_first (pub_next_seq),
      .rep_keep_valid (pub_wb_valid),
      .rep_keep_alloc (pub_wb_alloc),
      .rep_keep_size  (pub_wb_size),
      .rep_read       (rep_read),
      .rep_read_alloc (rep_read_alloc),
      .rep_report_read(cls_rep_read),
      .rep_demand     (rep_demand),
      .rep_report     (rep_report),
      .rep_fresh      (rep_fresh),
      .rep_stale      (rep_stale),
      .rep_write      (rep_write),
      .rep_write_alloc(rep_write_alloc),
      .rep_write_data (rep_write_data)
  );

  // commit check into the shadow schedule, gap list and dynamic list
  cw_bwa_compile #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .SCHED_DEPTH(SCHED_DEPTH),
      .SCHED_AW   (SCHED_AW),
      .GAP_AW     (GAP_AW)
  ) u_compile (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmp_start          (cmp_start),
      .cmp_abort          (cmp_abort),
      .cmp_busy           (cmp_busy),
      .cmp_done           (cmp_done),
      .cmp_placement_error(cmp_placement_error),
      .cmp_count_error    (cmp_count_error),
      .cmp_length         (cmp_length),
      .cmp_bursts         (cmp_bursts),
      .cmp_structures     (cmp_structures),
      .cmp_alloc_en       (cmp_alloc_en),
      .cmp_alloc_addr     (cmp_alloc_addr),
      .cmp_alloc_a0       (tbl_alloc_a0),
      .cmp_alloc_size     (tbl_alloc_size),
      .cmp_onu_en         (cmp_onu_en),
      .cmp_onu_addr       (cmp_onu_addr),
      .cmp_onu_rdata      (tbl_onu_rdata),
      .cmp_sched_write    (cmp_sched_write),
      .cmp_sched_addr     (cmp_sched_addr),
      .cmp_sched_wdata    (cmp_sched_wdata),
      .cmp_gap_write      (cmp_gap_write),
      .cmp_gap_addr       (cmp_gap_addr),
      .cmp_gap_wdata      (cmp_gap_wdata),
      .cmp_gaps           (cmp_gaps),
      .cmp_gather_valid   (cmp_gather_valid),
      .cmp_gather_alloc   (cmp_gather_alloc),
      .cmp_gather_onu     (cmp_gather_onu),
      .cmp_gather_fixed   (cmp_gather_fixed),
      .cmp_gather_end     (cmp_gather_end)
  );

  cw_bwa_order #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .ord_start       (cmp_start),
      .ord_abort       (cmp_abort),
      .ord_done        (ord_done),
      .ord_gather_valid(cmp_gather_valid),
      .ord_gather_alloc(cmp_gather_alloc),
      .ord_gather_onu  (cmp_gather_onu),
      .ord_gather_fixed(cmp_gather_fixed),
      .ord_gather_end  (cmp_gather_end),
      .ord_list_write  (ord_list_write),
      .ord_list_addr   (ord_list_addr),
      .ord_list_wdata  (ord_list_wdata),
      .ord_onu_write   (ord_onu_write),
      .ord_onu_addr    (ord_onu_addr),
      .ord_onu_wdata   (ord_onu_wdata),
      .ord_has_fixed   (ord_has_fixed),
      .ord_length      (ord_length)
  );

  // banked lists: the check writes the shadow bank, the map reads the active one
  genvar list_bank;
  generate
    for (list_bank = 0; list_bank < 2; list_bank = list_bank + 1) begin : g_bank
      cw_ram_1r1w #(
          .WIDTH(BWA_S_W),
          .DEPTH(SCHED_DEPTH)
      ) u_sched (
          .clk      (clk),
          .ram_read (mg_sched_read && (bank == list_bank)),
          .ram_raddr(mg_sched_addr[SCHED_RAM_AW-1:0]),
          .ram_rdata(sched_rdata[list_bank]),
          .ram_write(cmp_sched_write && (bank != list_bank)),
          .ram_waddr(cmp_sched_addr[SCHED_RAM_AW-1:0]),
          .ram_wdata(cmp_sched_wdata)
      );

      cw_ram_1r1w #(
          .WIDTH(34),
          .DEPTH(GAP_DEPTH)
      ) u_gaps (
          .clk      (clk),
          .ram_read (pl_gap_read && (bank == list_bank)),
          .ram_raddr(pl_gap_addr),
          .ram_rdata(gap_rdata[list_bank]),
          .ram_write(init_gap || (cmp_gap_write && (bank != list_bank))),
          .ram_waddr(init_gap ? {GAP_AW{1'b0}} : cmp_gap_addr),
          .ram_wdata(init_gap ? {17'd0, BWA_FRAME_UNITS[16:0]} : cmp_gap_wdata)
      );

      cw_ram_1r1w #(
          .WIDTH(LIST_W),
          .DEPTH(ALLOC_COUNT)
      ) u_list (
          .clk      (clk),
          .ram_read (cls_list_read && (bank == list_bank)),
          .ram_raddr(cls_list_addr),
          .ram_rdata(list_rdata[list_bank]),
          .ram_write(ord_list_write && (bank != list_bank)),
          .ram_waddr(ord_list_addr),
          .ram_wdata(ord_list_wdata)
      );

      cw_ram_1r1w #(
          .WIDTH(SLOT_W),
          .DEPTH(ONU_COUNT)
      ) u_slots (
          .clk      (clk),
          .ram_read (cls_slot_read && (bank == list_bank)),
          .ram_raddr(cls_slot_addr),
          .ram_rdata(slot_rdata[list_bank]),
          .ram_write(init_slots || (ord_onu_write && (bank != list_bank))),
          .ram_waddr(init_slots ? init_addr[ONU_AW-1:0] : ord_onu_addr),
          .ram_wdata(init_slots ? {SLOT_W{1'b0}} : ord_onu_wdata)
      );
    end
  endgenerate

  // free time and placement
  cw_bwa_place #(
      .ONU_COUNT(ONU_COUNT),
      .GAP_AW   (GAP_AW),
      .DYN_AW   (DYN_AW)
  ) u_place (
      .clk             (clk),
      .rst_n           (rst_n),
      .pl_prepare      (pl_prepare),
      .pl_gaps         (gap_count),
      .pl_window_valid (window_valid),
      .pl_window_start (window_start),
      .pl_window_end   (window_end),
      .pl_window_rate  (map_quiet_rate),
      .pl_prepared     (pl_prepared),
      .pl_free         (pl_free),
      .pl_quiet_count  (pl_quiet_count),
      .pl_gap_read     (pl_gap_read),
      .pl_gap_addr     (pl_gap_addr),
      .pl_gap_rdata    (gap_rdata[bank]),
      .pl_begin        (grant_go),
      .pl_request      (cls_place_request),
      .pl_region       (cls_place_region),
      .pl_overhead     (cls_place_overhead),
      .pl_entry        (cls_place_entry),
      .pl_answer       (pl_answer),
      .pl_placed       (pl_placed),
      .pl_flush        (cls_place_flush),
      .pl_flushed      (pl_flushed),
      .pl_abort        (cls_abort),
      .pl_query        (cls_place_query),
      .pl_longest_valid(pl_longest_valid),
      .pl_longest      (pl_longest),
      .pl_quiet_limit  (cls_quiet_limit),
      .pl_dyn_write    (pl_dyn_write),
      .pl_dyn_addr     (pl_dyn_addr),
      .pl_dyn_wdata    (pl_dyn_wdata),
      .pl_dyn_count    (pl_dyn_count),
      .pl_quiet_seen   (pl_quiet_seen),
      .pl_quiet_first  (pl_quiet_first)
  );

  cw_ram_1r1w #(
      .WIDTH(BWA_D_W),
      .DEPTH(DYN_DEPTH)
  ) u_dyn (
      .clk      (clk),
      .ram_read (mg_dyn_read),
      .ram_raddr(mg_dyn_addr),
      .ram_rdata(dyn_rdata),
      .ram_write(pl_dyn_write),
      .ram_waddr(pl_dyn_addr),
      .ram_wdata(pl_dyn_wdata)
  );

  // demand and grant passes
  cw_bwa_class #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .GAP_AW     (GAP_AW)
  ) u_class (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cls_demand_start       (demand_go),
      .cls_demand_done        (cls_demand_done),
      .cls_grant_start        (grant_go),
      .cls_grant_done         (cls_grant_done),
      .cls_abort              (cls_abort),
      .cls_quantum            (map_quantum),
      .cls_age_limit          (map_age_limit),
      .cls_poll_period        (map_poll_period),
      .cls_first_onu          (first_onu),
      .cls_active             (onu_active),
      .cls_msg_flags          (msg_flags),
      .cls_has_fixed          (has_fixed),
      .cls_length             (list_length),
      .cls_structure_room     (STRUCTURE_CAP - sched_structures[ALLOC_AW+1:0]),
      .cls_quiet_count        (pl_quiet_count),
      .cls_quiet_limit        (cls_quiet_limit),
      .cls_free               (pl_free),
      .cls_range_request      (range_request),
      .cls_range_onu          (range_onu),
      .cls_range_rate         (range_rate),
      .cls_range_overhead     (map_range_overhead),
      .cls_range_placed       (cls_range_placed),
      .cls_placed_count       (cls_placed_count),
      .cls_deferred_count     (cls_deferred_count),
      .cls_grants             (cls_grants),
      .cls_list_read          (cls_list_read),
      .cls_list_addr          (cls_list_addr),
      .cls_list_rdata         (list_rdata[bank]),
      .cls_slot_read          (cls_slot_read),
      .cls_slot_addr          (cls_slot_addr),
      .cls_slot_rdata         (slot_rdata[bank]),
      .cls_profile_read       (cls_profile_read),
      .cls_profile_addr       (cls_profile_addr),
      .cls_profile_rdata      (tbl_act_rdata),
      .cls_entry_read         (cls_entry_read),
      .cls_entry_addr         (cls_entry_addr),
      .cls_entry_a0           (tbl_aact_a0),
      .cls_entry_rates        (tbl_aact_rates),
      .cls_entry_weight       (tbl_aact_weight),
      .cls_rep_read           (cls_rep_read),
      .cls_rep_alloc          (cls_rep_alloc),
      .cls_rep_demand         (rep_demand),
      .cls_rep_report         (rep_report),
      .cls_rep_fresh          (rep_fresh),
      .cls_rep_write          (cls_rep_write),
      .cls_rep_write_alloc    (cls_rep_write_alloc),
      .cls_rep_write_data     (cls_rep_write_data),
      .cls_grant_write        (cls_grant_write),
      .cls_grant_addr         (cls_grant_addr),
      .cls_grant_wdata        (cls_grant_wdata),
      .cls_place_request      (cls_place_request),
      .cls_place_region       (cls_place_region),
      .cls_place_overhead     (cls_place_overhead),
      .cls_place_entry        (cls_place_entry),
      .cls_place_answer       (pl_answer),
      .cls_place_placed       (pl_placed),
      .cls_place_flush        (cls_place_flush),
      .cls_place_flushed      (pl_flushed),
      .cls_place_query        (cls_place_query),
      .cls_place_longest_valid(pl_longest_valid),
      .cls_place_longest      (pl_longest)
  );

  cw_ram_1r1w #(
      .WIDTH(BWA_G_W),
      .DEPTH(ALLOC_COUNT)
  ) u_grants (
      .clk      (clk),
      .ram_read (mg_grant_read),
      .ram_raddr(mg_grant_addr),
      .ram_rdata(grant_rdata),
      .ram_write(cls_grant_write),
      .ram_waddr(cls_grant_addr),
      .ram_wdata(cls_grant_wdata)
  );

  // merge and publication
  assign pub_room = (map_count <= MAP_ROOM) && (desc_count <= DESC_ROOM) && (rec_count <= REC_ROOM);

  cw_bwa_merge #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .SCHED_AW   (SCHED_AW),
      .DYN_AW     (DYN_AW)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .mg_start       (pub_start),
      .mg_fixed_length(sched_length),
      .mg_dyn_length  (map_fallback ? {(DYN_AW + 1) {1'b0}} : pl_dyn_count),
      .mg_active      (onu_active),
      .mg_sched_read  (mg_sched_read),
      .mg_sched_addr  (mg_sched_addr),
      .mg_sched_rdata (sched_rdata[bank]),
      .mg_dyn_read    (mg_dyn_read),
      .mg_dyn_addr    (mg_dyn_addr),
      .mg_dyn_rdata   (dyn_rdata),
      .mg_grant_read  (mg_grant_read),
      .mg_grant_addr  (mg_grant_addr),
      .mg_grant_rdata (grant_rdata),
      .mg_valid       (mg_valid),
      .mg_ready       (mg_ready),
      .mg_entry       (mg_entry)
  );

  cw_bwa_publish #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_publish (
      .clk           (clk),
      .rst_n         (rst_n),
      .pub_start     (pub_start),
      .pub_fallback  (map_fallback),
      .pub_frame     (map_frame),
      .pub_msg_flags (msg_flags),
      .pub_room      (pub_room),
      .pub_busy      (pub_busy),
      .pub_done      (pub_done),
      .pub_in_valid  (mg_valid),
      .pub_in_ready  (mg_ready),
      .pub_in_entry  (mg_entry),
      .pub_map_valid (pub_map_valid),
      .pub_map_data  (pub_map_data),
      .pub_desc_valid(pub_desc_valid),
      .pub_desc_data (pub_desc_data),
      .pub_rec_valid (pub_rec_valid),
      .pub_rec_data  (pub_rec_data),
      .pub_msg_sent  (pub_msg_sent),
      .pub_msg_onu   (pub_msg_onu),
      .pub_wb_valid  (pub_wb_valid),
      .pub_wb_alloc  (pub_wb_alloc),
      .pub_wb_data   (pub_wb_data),
      .pub_wb_size   (pub_wb_size),
      .pub_next_seq  (pub_next_seq)
  );

  cw_fifo_ram #(
      .WIDTH(66),
      .DEPTH(MAP_DEPTH)
  ) u_map_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pub_map_valid),
      .fifo_in_ready (map_in_ready),
      .fifo_in_data  (pub_map_data),
      .fifo_out_valid(bwa_map_valid),
      .fifo_out_ready(bwa_map_ready),
      .fifo_out_data (map_fifo_data),
      .fifo_count    (map_count)
  );

  assign bwa_map_data  = map_fifo_data[63:0];
  assign bwa_map_last  = map_fifo_data[64];
  assign bwa_map_empty = map_fifo_data[65];

  cw_fifo_ram #(
      .WIDTH(CW_DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pub_desc_valid),
      .fifo_in_ready (desc_in_ready),
      .fifo_in_data  (pub_desc_data),
      .fifo_out_valid(bwa_desc_valid),
      .fifo_out_ready(bwa_desc_ready),
      .fifo_out_data (bwa_desc_data),
      .fifo_count    (desc_count)
  );

  cw_fifo_ram #(
      .WIDTH(CW_REC_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pub_rec_valid),
      .fifo_in_ready (rec_in_ready),
      .fifo_in_data  (pub_rec_data),
      .fifo_out_valid(bwa_rec_valid),
      .fifo_out_ready(bwa_rec_ready),
      .fifo_out_data (bwa_rec_data),
      .fifo_count    (rec_count)
  );

endmodule
