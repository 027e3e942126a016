// Map sequencing. After reset the tables are cleared, and from then on each
// frame sync starts a map: the commit check when one is armed, the message
// pass, the demand pass and the grant pass, then publication. Activity,
// ranging and quiet requests and the class settings are sampled at the map
// start, and a map still being built at its deadline is cut short and
// published as a fallback map.
module cw_bwa_seq #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT),
    parameter INIT_AW = (ALLOC_AW > ONU_AW) ? ALLOC_AW : ONU_AW,
    parameter SCHED_AW = 12,
    parameter GAP_AW = $clog2(8 * ONU_COUNT + 2)
) (
    input wire clk,
    input wire rst_n,

    // frame sync and the requests of ranging and the deframer
    input  wire                 dsf_sync,
    input  wire                 rng_quiet_req,
    input  wire [         17:0] rng_quiet_units,
    input  wire                 rng_quiet_rate,
    output reg                  bwa_quiet_ack,
    output reg  [         15:0] bwa_quiet_frame,
    output reg  [         16:0] bwa_quiet_start,
    input  wire                 rng_range_req,
    input  wire [          7:0] rng_range_onu,
    input  wire                 rng_range_rate,
    output reg                  bwa_range_ack,
    input  wire [ONU_COUNT-1:0] rng_onu_active,
    input  wire                 usd_bh_valid,
    input  wire [          7:0] usd_bh_onu,
    input  wire                 usd_bh_pending,
    output reg                  bwa_deadline_alarm,

    // registers
    input  wire [15:0] reg_quantum,
    input  wire [ 7:0] reg_age_limit,
    input  wire [ 7:0] reg_poll_period,
    input  wire [16:0] reg_quiet_start,
    input  wire        reg_quiet_rate,
    input  wire [17:0] reg_quiet_units,
    input  wire [11:0] reg_range_overhead,
    input  wire        quiet_sw_request,
    input  wire        cfg_commit,
    output reg         commit_pending,
    output wire [ 6:0] seq_status,
    output reg  [31:0] reg_map_cycles,
    output reg  [31:0] reg_misses,
    output reg  [31:0] reg_stale_reports,
    output reg  [31:0] reg_check_cycles,
    output reg  [31:0] reg_dynamic,
    output wire        seq_quiet_busy,
    output wire        seq_quiet_taken,
    output reg         seq_quiet_missed,

    // initialization and the active bank
    output reg                  init_done,
    output reg  [    INIT_AW:0] init_addr,
    output reg                  bank,
    output wire [ SCHED_AW-1:0] seq_sched_length,
    output wire [         15:0] seq_sched_bursts,
    output wire [ ALLOC_AW+3:0] seq_sched_structures,
    output wire [   GAP_AW-1:0] seq_gap_count,
    output wire [   ALLOC_AW:0] seq_list_length,
    output wire [ONU_COUNT-1:0] seq_has_fixed,

    // commit check and list sort
    output wire                 cmp_start,
    output wire                 cmp_abort,
    input  wire                 cmp_done,
    input  wire                 cmp_placement_error,
    input  wire                 cmp_count_error,
    input  wire [ SCHED_AW-1:0] cmp_length,
    input  wire [         15:0] cmp_bursts,
    input  wire [ ALLOC_AW+3:0] cmp_structures,
    input  wire [   GAP_AW-1:0] cmp_gaps,
    input  wire                 ord_done,
    input  wire [   ALLOC_AW:0] ord_length,
    input  wire [ONU_COUNT-1:0] ord_has_fixed,

    // message pass reads of the active profiles, data in the next cycle
    output wire                 msg_issue,
    output wire [   ONU_AW-1:0] msg_addr,
    input  wire [          7:0] msg_period_s1,
    output reg  [ONU_COUNT-1:0] msg_flags,

    // settings of the map being built
    output wire                 map_begin,
    output reg  [         15:0] map_frame,
    output reg                  map_fallback,
    output reg  [   ONU_AW-1:0] first_onu,
    output reg  [ONU_COUNT-1:0] onu_active,
    output reg                  range_request,
    output reg  [          7:0] range_onu,
    output reg                  range_rate,
    output reg  [         15:0] map_quantum,
    output reg  [          7:0] map_age_limit,
    output reg  [          7:0] map_poll_period,
    output reg                  map_quiet_rate,
    output reg  [         11:0] map_range_overhead,
    output reg                  window_valid,
    output reg  [         16:0] window_start,
    output reg  [         17:0] window_end,

    // demand and grant passes, placement and publication
    output wire              pl_prepare,
    input  wire              pl_prepared,
    input  wire              pl_quiet_seen,
    input  wire [      16:0] pl_quiet_first,
    output reg               demand_go,
    output reg               grant_go,
    output wire              cls_abort,
    input  wire              cls_demand_done,
    input  wire              cls_grant_done,
    input  wire              cls_range_placed,
    input  wire [      15:0] cls_placed_count,
    input  wire [      15:0] cls_deferred_count,
    input  wire              rep_stale,
    output wire              pub_start,
    input  wire              pub_done,
    input  wire              pub_msg_sent,
    input  wire [ONU_AW-1:0] pub_msg_onu
);

  `include "cw_bwa_defs.vh"

  localparam INIT_COUNT = (ALLOC_COUNT > ONU_COUNT) ? ALLOC_COUNT : ONU_COUNT;

  // the limits fit their widths, so the narrowing below loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [INIT_AW:0] INIT_END = INIT_COUNT;
  localparam [ONU_AW:0] ONU_END = ONU_COUNT;
  localparam [14:0] ONU_LIMIT = ONU_COUNT;
  localparam [ONU_AW-1:0] ONU_LAST = ONU_COUNT - 1;
  /* verilator lint_on WIDTHTRUNC */

  localparam [3:0] MAP_INIT = 4'd0;
  localparam [3:0] MAP_IDLE = 4'd1;
  localparam [3:0] MAP_START = 4'd2;
  localparam [3:0] MAP_CHECK = 4'd3;
  localparam [3:0] MAP_MSG = 4'd4;
  localparam [3:0] MAP_PUBLISH = 4'd5;
  localparam [3:0] MAP_DEMAND = 4'd6;
  localparam [3:0] MAP_GRANT = 4'd7;

  // map sequencing
  reg [3:0] map_state;
  reg sync_s1;
  reg [1:0] sync_pending;
  reg [15:0] map_timer;
  reg map_expired;
  reg [31:0] map_cycles;
  reg [31:0] check_timer;
  reg commit_armed;
  reg status_refused;
  reg status_placement;
  reg status_count;
  reg status_range_none;
  reg [2:0] range_misses;
  reg [SCHED_AW-1:0] sched_length[0:1];
  reg [15:0] sched_bursts[0:1];
  reg [ALLOC_AW+3:0] sched_structures[0:1];
  reg [GAP_AW-1:0] gap_count[0:1];
  reg [ALLOC_AW:0] list_length[0:1];
  reg [ONU_COUNT-1:0] has_fixed[0:1];
  reg check_seen;
  reg order_seen;
  reg check_refused;
  reg check_placement;
  reg check_count;
  wire check_finished;
  wire deadline_hit;
  wire building;

  // quiet window
  reg quiet_running;
  reg [17:0] quiet_left;
  wire [17:0] quiet_request_units;
  reg [17:0] quiet_units;
  reg quiet_taking;
  reg quiet_ack_pending;
  reg quiet_software;
  reg prepare_started;
  wire [18:0] quiet_end_sum;

  // message pass
  reg [ONU_AW:0] msg_index;
  reg msg_valid_s1;
  reg [ONU_AW-1:0] msg_onu_s1;
  reg [ONU_COUNT-1:0] msg_pending;
  reg [7:0] msg_count[0:ONU_COUNT-1];
  reg [7:0] msg_next[0:ONU_COUNT-1];
  reg prepared;
  reg demand_seen;
  wire demand_finished;
  wire msg_done;
  reg pub_go;

  integer onu;

  assign seq_status = {
    status_range_none,
    map_fallback,
    status_count,
    status_placement,
    status_refused,
    commit_pending,
    bank
  };
  assign seq_quiet_busy = quiet_running || window_valid;
  assign seq_quiet_taken = (map_state == MAP_START) && !quiet_running && !rng_quiet_req;
  assign seq_sched_length = sched_length[bank];
  assign seq_sched_bursts = sched_bursts[bank];
  assign seq_sched_structures = sched_structures[bank];
  assign seq_gap_count = gap_count[bank];
  assign seq_list_length = list_length[bank];
  assign seq_has_fixed = has_fixed[bank];
  assign pl_prepare = (map_state == MAP_MSG) && !prepare_started && !quiet_taking;
  assign msg_addr = msg_index[ONU_AW-1:0];


  assign deadline_hit = map_expired || sync_s1 || (sync_pending != 2'd0);
  assign map_begin = (map_state == MAP_START);
  assign building = (map_state == MAP_CHECK) || (map_state == MAP_MSG) ||
      (map_state == MAP_DEMAND) || (map_state == MAP_GRANT);
  assign check_finished = (check_seen || cmp_done) && (order_seen || ord_done || check_refused ||
      (cmp_done && (cmp_placement_error || cmp_count_error)));
  assign msg_done = (msg_index == ONU_END) && !msg_valid_s1;
  assign demand_finished = demand_seen || cls_demand_done;

  // quiet window of the map being started
  assign quiet_request_units = rng_quiet_req ? rng_quiet_units : reg_quiet_units;
  assign quiet_end_sum = {2'b00, reg_quiet_start} + {1'b0, quiet_units};


  // map sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_state <= MAP_INIT;
      init_addr <= {(INIT_AW + 1) {1'b0}};
      init_done <= 1'b0;
      bank <= 1'b0;
      sync_s1 <= 1'b0;
      sync_pending <= 2'd0;
      map_frame <= 16'd0;
      map_timer <= 16'd0;
      map_expired <= 1'b0;
      map_cycles <= 32'd0;
      check_timer <= 32'd0;
      map_fallback <= 1'b0;
      commit_pending <= 1'b0;
      commit_armed <= 1'b0;
      status_refused <= 1'b0;
      status_placement <= 1'b0;
      status_count <= 1'b0;
      status_range_none <= 1'b0;
      range_misses <= 3'd0;
      reg_map_cycles <= 32'd0;
      reg_misses <= 32'd0;
      reg_stale_reports <= 32'd0;
      reg_check_cycles <= 32'd0;
      reg_dynamic <= 32'd0;
      for (onu = 0; onu < 2; onu = onu + 1) begin
        sched_length[onu] <= {SCHED_AW{1'b0}};
        sched_bursts[onu] <= 16'd0;
        sched_structures[onu] <= {(ALLOC_AW + 4) {1'b0}};
        gap_count[onu] <= {{(GAP_AW - 1) {1'b0}}, 1'b1};
        list_length[onu] <= {(ALLOC_AW + 1) {1'b0}};
        has_fixed[onu] <= {ONU_COUNT{1'b0}};
      end
      check_seen <= 1'b0;
      order_seen <= 1'b0;
      check_refused <= 1'b0;
      check_placement <= 1'b0;
      check_count <= 1'b0;
      demand_go <= 1'b0;
      grant_go <= 1'b0;
      onu_active <= {ONU_COUNT{1'b0}};
      first_onu <= {ONU_AW{1'b0}};
      range_request <= 1'b0;
      range_onu <= 8'd0;
      range_rate <= 1'b0;
      map_quantum <= 16'd0;
      map_age_limit <= 8'd0;
      map_poll_period <= 8'd0;
      map_quiet_rate <= 1'b0;
      map_range_overhead <= 12'd0;
      quiet_running <= 1'b0;
      quiet_left <= 18'd0;
      window_valid <= 1'b0;
      window_start <= 17'd0;
      window_end <= 18'd0;
      quiet_units <= 18'd0;
      quiet_taking <= 1'b0;
      quiet_ack_pending <= 1'b0;
      quiet_software <= 1'b0;
      seq_quiet_missed <= 1'b0;
      bwa_quiet_ack <= 1'b0;
      bwa_quiet_frame <= 16'd0;
      bwa_quiet_start <= 17'd0;
      bwa_range_ack <= 1'b0;
      bwa_deadline_alarm <= 1'b0;
    end else begin
      bwa_deadline_alarm <= 1'b0;
      bwa_quiet_ack <= 1'b0;
      bwa_range_ack <= 1'b0;
      demand_go <= 1'b0;
      grant_go <= 1'b0;
      map_cycles <= map_cycles + 1'b1;
      // the timer's compare is registered, a cycle ahead of the count
      map_expired <= (map_timer == BWA_DEADLINE - 16'd1) || (map_timer == BWA_DEADLINE);
      if (map_timer != BWA_DEADLINE) begin
        map_timer <= map_timer + 1'b1;
      end

      // A window taken at the map start is worked out in the next cycle,
      // away from the request ports, and the prepare pass waits for it.
      if (quiet_taking) begin
        quiet_taking <= 1'b0;
        window_valid <= (quiet_units != 18'd0);
        window_end <= quiet_end_sum[18:0] > {1'b0, BWA_FRAME_UNITS} ? BWA_FRAME_UNITS :
            quiet_end_sum[17:0];
        quiet_left <= quiet_end_sum[18:0] > {1'b0, BWA_FRAME_UNITS} ?
            quiet_end_sum[17:0] - BWA_FRAME_UNITS : 18'd0;
        quiet_running <= quiet_end_sum[18:0] > {1'b0, BWA_FRAME_UNITS};
      end

      // The sync is registered before the map sequencing and the deadline
      // see it, because it comes late in the cycle from the serializer's
      // handshake. Only the commit arming below takes it directly.
      sync_s1 <= init_done && dsf_sync;

      // syncs wait here while a map is in progress
      if (sync_s1 && !map_begin && (sync_pending != 2'd3)) begin
        sync_pending <= sync_pending + 1'b1;
      end else if (!sync_s1 && map_begin && (sync_pending != 2'd0)) begin
        sync_pending <= sync_pending - 1'b1;
      end

      // A sync arms a commit written before it. One written in the sync
      // cycle waits for the next sync.
      if (init_done && dsf_sync && commit_pending) begin
        commit_armed <= 1'b1;
      end

      // a commit written now is seen by the next map start
      if (cfg_commit && !commit_pending) begin
        commit_pending <= 1'b1;
        status_refused <= 1'b0;
        status_placement <= 1'b0;
        status_count <= 1'b0;
        status_range_none <= 1'b0;
      end

      // the check and the list sort finish in either order
      if (cmp_done) begin
        check_seen <= 1'b1;
        check_refused <= cmp_placement_error || cmp_count_error;
        check_placement <= cmp_placement_error;
        check_count <= cmp_count_error;
      end
      if (ord_done) begin
        order_seen <= 1'b1;
      end

      // stale reports are counted once, as the demand pass reads them
      if (rep_stale && (map_state == MAP_DEMAND)) begin
        reg_stale_reports <= reg_stale_reports + 1'b1;
      end

      if (building && deadline_hit) begin
        map_fallback <= 1'b1;
        bwa_deadline_alarm <= 1'b1;
        reg_misses <= reg_misses + 1'b1;
        map_state <= MAP_PUBLISH;
      end else begin
        case (map_state)
          MAP_INIT: begin
            if (init_addr == INIT_END) begin
              init_done <= 1'b1;
              map_state <= MAP_START;
            end else begin
              init_addr <= init_addr + 1'b1;
            end
          end

          MAP_IDLE: begin
            if (sync_s1 || (sync_pending != 2'd0)) begin
              map_frame <= map_frame + 1'b1;
              first_onu <= (first_onu == ONU_LAST) ? {ONU_AW{1'b0}} : first_onu + 1'b1;
              map_state <= MAP_START;
            end
          end

          // sample activity and requests, take a quiet window
          MAP_START: begin
            map_timer <= 16'd1;
            map_expired <= 1'b0;
            map_cycles <= 32'd2;
            map_fallback <= 1'b0;
            check_timer <= 32'd0;
            check_seen <= 1'b0;
            order_seen <= 1'b0;
            check_refused <= 1'b0;
            onu_active <= rng_onu_active;
            range_request <= rng_range_req;
            range_onu <= rng_range_onu;
            range_rate <= rng_range_rate;
            map_quantum <= reg_quantum;
            map_age_limit <= reg_age_limit;
            map_poll_period <= reg_poll_period;
            map_range_overhead <= reg_range_overhead;
            if (quiet_running) begin
              window_valid <= 1'b1;
              window_start <= 17'd0;
              window_end <= (quiet_left > BWA_FRAME_UNITS) ? BWA_FRAME_UNITS : quiet_left;
              quiet_left <= (quiet_left > BWA_FRAME_UNITS) ? quiet_left - BWA_FRAME_UNITS : 18'd0;
              quiet_running <= (quiet_left > BWA_FRAME_UNITS);
            end else if (rng_quiet_req || quiet_sw_request) begin
              quiet_ack_pending <= 1'b1;
              quiet_software <= !rng_quiet_req;
              quiet_taking <= 1'b1;
              map_quiet_rate <= rng_quiet_req ? rng_quiet_rate : reg_quiet_rate;
              quiet_units <= (quiet_request_units > BWA_QUIET_MAX) ? BWA_QUIET_MAX : quiet_request_units;
              window_valid <= 1'b0;
              window_start <= reg_quiet_start;
            end else begin
              window_valid <= 1'b0;
            end
            map_state <= commit_armed ? MAP_CHECK : MAP_MSG;
          end

          MAP_CHECK: begin
            check_timer <= check_timer + 1'b1;
            if (check_finished) begin
              commit_pending   <= 1'b0;
              commit_armed     <= 1'b0;
              reg_check_cycles <= check_timer;
              if (check_refused || (cmp_done && (cmp_placement_error || cmp_count_error))) begin
                status_refused <= 1'b1;
                status_placement <= cmp_done ? cmp_placement_error : check_placement;
                status_count <= cmp_done ? cmp_count_error : check_count;
              end else begin
                bank <= !bank;
                sched_length[!bank] <= cmp_length;
                sched_bursts[!bank] <= cmp_bursts;
                sched_structures[!bank] <= cmp_structures;
                gap_count[!bank] <= cmp_gaps;
                list_length[!bank] <= ord_length;
                has_fixed[!bank] <= ord_has_fixed;
              end
              map_state <= MAP_MSG;
            end
          end

          MAP_MSG: begin
            if (msg_done) begin
              demand_go <= 1'b1;
              map_state <= MAP_DEMAND;
            end
          end

          // the free intervals are worked out alongside
          MAP_DEMAND: begin
            if (demand_finished && (prepared || pl_prepared)) begin
              grant_go  <= 1'b1;
              map_state <= MAP_GRANT;
            end
          end

          // The window is acknowledged with its first sub-window, which is
          // where the ONUs take it to start.
          MAP_GRANT: begin
            if (cls_grant_done) begin
              // A ranging request that finds no room in eight maps is
              // answered without a burst, so that ranging can time it out.
              bwa_range_ack <= range_request && (cls_range_placed || (range_misses == 3'd7));
              range_misses  <= (range_request && !cls_range_placed) ? range_misses + 1'b1 : 3'd0;
              if (range_request && !cls_range_placed && (range_misses == 3'd7)) begin
                status_range_none <= 1'b1;
              end
              if (quiet_ack_pending && pl_quiet_seen) begin
                quiet_ack_pending <= 1'b0;
                bwa_quiet_ack <= 1'b1;
                bwa_quiet_frame <= map_frame;
                bwa_quiet_start <= pl_quiet_first;
                if (quiet_software) begin
                  seq_quiet_missed <= 1'b0;
                end
              end
              reg_dynamic <= {cls_deferred_count, cls_placed_count};
              map_state   <= MAP_PUBLISH;
            end
          end

          // A software window whose last map passes without a sub-window
          // is marked in QUIET, because software has no other way to learn
          // that nothing was placed. Ranging's request is simply taken again.
          MAP_PUBLISH: begin
            if (pub_done) begin
              reg_map_cycles <= map_cycles;
              map_state <= MAP_IDLE;
              if (window_valid && !quiet_running && quiet_ack_pending) begin
                quiet_ack_pending <= 1'b0;
                if (quiet_software) begin
                  seq_quiet_missed <= 1'b1;
                end
              end
            end
          end

          default: map_state <= MAP_IDLE;
        endcase
      end
    end
  end

  assign cmp_start = (map_state == MAP_START) && commit_armed;
  assign cmp_abort = (map_state == MAP_CHECK) && deadline_hit;
  assign cls_abort = building && deadline_hit;

  // the publisher and the merger start as the state enters MAP_PUBLISH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_go <= 1'b0;
    end else begin
      pub_go <= (building && deadline_hit) || ((map_state == MAP_GRANT) && cls_grant_done);
    end
  end
  assign pub_start = pub_go;

  // message pass: which ONUs get a message slot in this map
  assign msg_issue = (map_state == MAP_MSG) && (msg_index != ONU_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_index <= {(ONU_AW + 1) {1'b0}};
      msg_valid_s1 <= 1'b0;
      msg_onu_s1 <= {ONU_AW{1'b0}};
      msg_flags <= {ONU_COUNT{1'b0}};
      msg_pending <= {ONU_COUNT{1'b0}};
      prepared <= 1'b0;
      prepare_started <= 1'b0;
      demand_seen <= 1'b0;
      for (onu = 0; onu < ONU_COUNT; onu = onu + 1) begin
        msg_count[onu] <= 8'd0;
        msg_next[onu]  <= 8'd0;
      end
    end else begin
      msg_valid_s1 <= msg_issue && !deadline_hit;
      msg_onu_s1   <= msg_index[ONU_AW-1:0];
      if ((map_state == MAP_MSG) && !quiet_taking) begin
        prepare_started <= 1'b1;
      end
      if (map_state == MAP_START) begin
        msg_index <= {(ONU_AW + 1) {1'b0}};
        prepared <= 1'b0;
        prepare_started <= 1'b0;
      end else if (msg_issue) begin
        msg_index <= msg_index + 1'b1;
      end
      if (pl_prepared) begin
        prepared <= 1'b1;
      end
      if (map_state == MAP_START) begin
        demand_seen <= 1'b0;
      end else if (cls_demand_done) begin
        demand_seen <= 1'b1;
      end
      if (msg_valid_s1) begin
        msg_flags[msg_onu_s1] <= ((msg_period_s1 != 8'd0) && (msg_count[msg_onu_s1] == 8'd0)) ||
            msg_pending[msg_onu_s1];
        if (msg_period_s1 == 8'd0) begin
          msg_next[msg_onu_s1] <= 8'd0;
        end else if (msg_count[msg_onu_s1] == 8'd0) begin
          msg_next[msg_onu_s1] <= msg_period_s1 - 1'b1;
        end else begin
          msg_next[msg_onu_s1] <= msg_count[msg_onu_s1] - 1'b1;
        end
      end
      // counts advance only with a map that carried its message slots
      if (pub_done && !map_fallback) begin
        for (onu = 0; onu < ONU_COUNT; onu = onu + 1) begin
          msg_count[onu] <= msg_next[onu];
        end
      end

      // a slot sent clears the flag, unless a header sets it again now
      if (pub_msg_sent) begin
        msg_pending[pub_msg_onu] <= 1'b0;
      end
      if (usd_bh_valid && usd_bh_pending && ({7'd0, usd_bh_onu} < ONU_LIMIT)) begin
        msg_pending[usd_bh_onu[ONU_AW-1:0]] <= 1'b1;
      end
    end
  end

endmodule
