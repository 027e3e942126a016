// Bandwidth allocator, fixed-grant path. A commit written before a frame
// sync is checked after that sync, and a table whose fixed bursts fit becomes
// the active schedule, every burst of the frame in line-time order. Each sync
// then publishes the next frame's map, descriptors and records from that
// schedule, with message slots added. A map that is not ready by its
// deadline goes out without message slots and raises the deadline alarm.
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
    output reg         bwa_cfg_ack,
    output reg  [31:0] bwa_cfg_rdata,
    output reg         bwa_cfg_error,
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

    output reg bwa_deadline_alarm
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

  // five maximum maps plus slack
  localparam MAP_DEPTH = 256;
  localparam DESC_ENTRIES = 5 * BWA_MAX_BURSTS * ONU_COUNT + 64;
  localparam REC_ENTRIES = 5 * SCHED_DEPTH + 64;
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
  localparam [ONU_AW:0] ONU_END = ONU_COUNT;
  localparam [14:0] ALLOC_LIMIT = ALLOC_COUNT;
  localparam [14:0] ONU_LIMIT = ONU_COUNT;
  localparam [INIT_AW:0] REPORT_LIMIT = ALLOC_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  localparam [2:0] MAP_INIT = 3'd0;
  localparam [2:0] MAP_IDLE = 3'd1;
  localparam [2:0] MAP_START = 3'd2;
  localparam [2:0] MAP_CHECK = 3'd3;
  localparam [2:0] MAP_MSG = 3'd4;
  localparam [2:0] MAP_PUBLISH = 3'd5;

  localparam [1:0] CFG_IDLE = 2'd0;
  localparam [1:0] CFG_DATA = 2'd1;

  // map sequencing
  reg [2:0] map_state;
  reg [INIT_AW:0] init_addr;
  reg init_done;
  reg bank;
  reg [1:0] sync_pending;
  reg [15:0] map_frame;
  reg [15:0] map_timer;
  reg [31:0] map_cycles;
  reg [31:0] check_timer;
  reg map_fallback;
  reg commit_pending;
  reg commit_armed;
  reg status_refused;
  reg status_placement;
  reg status_count;
  reg [31:0] reg_map_cycles;
  reg [31:0] reg_misses;
  reg [31:0] reg_check_cycles;
  reg [SCHED_AW-1:0] sched_length[0:1];
  reg [15:0] sched_bursts[0:1];
  reg [ALLOC_AW+3:0] sched_structures[0:1];
  wire deadline_hit;
  wire map_begin;

  // message pass
  reg [ONU_AW:0] msg_index;
  reg msg_valid_s1;
  reg [ONU_AW-1:0] msg_onu_s1;
  reg [ONU_COUNT-1:0] msg_flags;
  reg [7:0] msg_count[0:ONU_COUNT-1];
  reg [7:0] msg_next[0:ONU_COUNT-1];
  wire msg_issue;
  wire [7:0] msg_period_s1;

  // configuration access
  reg [1:0] cfg_state;
  reg [3:0] cfg_window_q;
  reg [1:0] cfg_word_q;
  wire cfg_start;
  wire [3:0] cfg_window;
  wire [11:0] cfg_alloc_id;
  wire [13:0] cfg_index;
  wire cfg_alloc_ok;
  wire cfg_onu_ok;
  wire cfg_report_ok;
  reg sw_alloc_en;
  reg sw_onu_en;
  reg sw_report_read;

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
  wire [23:0] report_rdata;
  wire report_write;
  wire [ALLOC_AW-1:0] report_waddr;
  wire [23:0] report_wdata;

  // check and schedule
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

  // publication and output FIFOs
  reg pub_go;
  wire pub_start;
  wire pub_busy;
  wire pub_done;
  wire pub_room;
  wire pub_sched_read;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCHED_AW-1:0] pub_sched_addr;
  /* verilator lint_on UNUSEDSIGNAL */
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
  // The message pass reads only the period of the active profiles, and
  // the publisher's busy flag is watched by the bound checker.
  wire unused_profile = ^{tbl_act_rdata[21:20], tbl_act_rdata[11:0], pub_busy};
  /* verilator lint_on UNUSEDSIGNAL */

  integer onu;

  assign bwa_init_done = init_done;
  assign usd_rpt_ready = init_done;
  assign deadline_hit = (map_timer == BWA_DEADLINE) || dsf_sync || (sync_pending != 2'd0);
  assign map_begin = (map_state == MAP_START);

  // map sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_state <= MAP_INIT;
      init_addr <= {(INIT_AW + 1) {1'b0}};
      init_done <= 1'b0;
      bank <= 1'b0;
      sync_pending <= 2'd0;
      map_frame <= 16'd0;
      map_timer <= 16'd0;
      map_cycles <= 32'd0;
      check_timer <= 32'd0;
      map_fallback <= 1'b0;
      commit_pending <= 1'b0;
      commit_armed <= 1'b0;
      status_refused <= 1'b0;
      status_placement <= 1'b0;
      status_count <= 1'b0;
      reg_map_cycles <= 32'd0;
      reg_misses <= 32'd0;
      reg_check_cycles <= 32'd0;
      sched_length[0] <= {SCHED_AW{1'b0}};
      sched_length[1] <= {SCHED_AW{1'b0}};
      sched_bursts[0] <= 16'd0;
      sched_bursts[1] <= 16'd0;
      sched_structures[0] <= {(ALLOC_AW + 4) {1'b0}};
      sched_structures[1] <= {(ALLOC_AW + 4) {1'b0}};
      bwa_deadline_alarm <= 1'b0;
    end else begin
      bwa_deadline_alarm <= 1'b0;
      map_cycles <= map_cycles + 1'b1;
      if (map_timer != BWA_DEADLINE) begin
        map_timer <= map_timer + 1'b1;
      end

      // syncs wait here while a map is in progress
      if (init_done && dsf_sync && !map_begin && (sync_pending != 2'd3)) begin
        sync_pending <= sync_pending + 1'b1;
      end else if (!dsf_sync && map_begin && (sync_pending != 2'd0)) begin
        sync_pending <= sync_pending - 1'b1;
      end

      // A sync arms a commit written before it. One written in the sync
      // cycle waits for the next sync.
      if (init_done && dsf_sync && commit_pending) begin
        commit_armed <= 1'b1;
      end

      // a commit written now is seen by the next map start
      if ((cfg_start && bwa_cfg_write && (cfg_window == BWA_WIN_REGS) &&
           (bwa_cfg_addr == BWA_REG_COMMIT) && bwa_cfg_wdata[0]) && !commit_pending) begin
        commit_pending <= 1'b1;
        status_refused <= 1'b0;
        status_placement <= 1'b0;
        status_count <= 1'b0;
      end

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
          if (dsf_sync || (sync_pending != 2'd0)) begin
            map_frame <= map_frame + 1'b1;
            map_state <= MAP_START;
          end
        end

        MAP_START: begin
          map_timer <= 16'd0;
          map_cycles <= 32'd1;
          map_fallback <= 1'b0;
          check_timer <= 32'd0;
          map_state <= commit_armed ? MAP_CHECK : MAP_MSG;
        end

        MAP_CHECK: begin
          check_timer <= check_timer + 1'b1;
          if (deadline_hit) begin
            map_fallback <= 1'b1;
            bwa_deadline_alarm <= 1'b1;
            reg_misses <= reg_misses + 1'b1;
            map_state <= MAP_PUBLISH;
          end else if (cmp_done) begin
            commit_pending   <= 1'b0;
            commit_armed     <= 1'b0;
            reg_check_cycles <= check_timer;
            if (cmp_placement_error || cmp_count_error) begin
              status_refused <= 1'b1;
              status_placement <= cmp_placement_error;
              status_count <= cmp_count_error;
            end else begin
              bank <= !bank;
              sched_length[!bank] <= cmp_length;
              sched_bursts[!bank] <= cmp_bursts;
              sched_structures[!bank] <= cmp_structures;
            end
            map_state <= MAP_MSG;
          end
        end

        MAP_MSG: begin
          if (deadline_hit) begin
            map_fallback <= 1'b1;
            bwa_deadline_alarm <= 1'b1;
            reg_misses <= reg_misses + 1'b1;
            map_state <= MAP_PUBLISH;
          end else if ((msg_index == ONU_END) && !msg_valid_s1) begin
            map_state <= MAP_PUBLISH;
          end
        end

        MAP_PUBLISH: begin
          if (pub_done) begin
            reg_map_cycles <= map_cycles;
            map_state <= MAP_IDLE;
          end
        end

        default: map_state <= MAP_IDLE;
      endcase
    end
  end

  assign cmp_start = (map_state == MAP_START) && commit_armed;
  assign cmp_abort = (map_state == MAP_CHECK) && deadline_hit;

  // the publisher starts in the cycle the state enters MAP_PUBLISH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_go <= 1'b0;
    end else begin
      pub_go <= ((map_state == MAP_CHECK) || (map_state == MAP_MSG)) &&
          (deadline_hit || ((map_state == MAP_MSG) && (msg_index == ONU_END) && !msg_valid_s1));
    end
  end
  assign pub_start = pub_go;

  // message pass: which ONUs get a message slot in this map
  assign msg_issue = (map_state == MAP_MSG) && (msg_index != ONU_END) && !deadline_hit;
  assign msg_period_s1 = tbl_act_rdata[BWA_P_PERIOD_LO+:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_index <= {(ONU_AW + 1) {1'b0}};
      msg_valid_s1 <= 1'b0;
      msg_onu_s1 <= {ONU_AW{1'b0}};
      msg_flags <= {ONU_COUNT{1'b0}};
      for (onu = 0; onu < ONU_COUNT; onu = onu + 1) begin
        msg_count[onu] <= 8'd0;
        msg_next[onu]  <= 8'd0;
      end
    end else begin
      msg_valid_s1 <= msg_issue;
      msg_onu_s1   <= msg_index[ONU_AW-1:0];
      if (map_state == MAP_START) begin
        msg_index <= {(ONU_AW + 1) {1'b0}};
      end else if (msg_issue) begin
        msg_index <= msg_index + 1'b1;
      end
      if (msg_valid_s1) begin
        msg_flags[msg_onu_s1] <= (msg_period_s1 != 8'd0) && (msg_count[msg_onu_s1] == 8'd0);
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
    end
  end

  // configuration decode
  assign cfg_start = bwa_cfg_req && !bwa_cfg_ack && (cfg_state == CFG_IDLE) && init_done;
  assign cfg_window = bwa_cfg_addr[19:16];
  assign cfg_alloc_id = bwa_cfg_addr[15:4];
  assign cfg_index = bwa_cfg_addr[15:2];
  assign cfg_alloc_ok = (cfg_window == BWA_WIN_ALLOC) && ({3'd0, cfg_alloc_id} < ALLOC_LIMIT) &&
      !commit_pending;
  assign cfg_onu_ok = (cfg_window == BWA_WIN_ONU) && ({1'b0, cfg_index} < ONU_LIMIT) && !commit_pending;
  assign cfg_report_ok = (cfg_window == BWA_WIN_REPORT) && ({1'b0, cfg_index} < ALLOC_LIMIT) &&
      !bwa_cfg_write;

  always @(*) begin
    sw_alloc_en = cfg_start && cfg_alloc_ok;
    sw_onu_en = cfg_start && cfg_onu_ok;
    sw_report_read = cfg_start && cfg_report_ok;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state <= CFG_IDLE;
      cfg_window_q <= 4'd0;
      cfg_word_q <= 2'd0;
      bwa_cfg_ack <= 1'b0;
      bwa_cfg_rdata <= 32'd0;
      bwa_cfg_error <= 1'b0;
    end else begin
      bwa_cfg_ack   <= 1'b0;
      bwa_cfg_error <= 1'b0;
      bwa_cfg_rdata <= 32'd0;
      case (cfg_state)
        CFG_IDLE: begin
          if (cfg_start) begin
            cfg_window_q <= cfg_window;
            cfg_word_q   <= bwa_cfg_addr[3:2];
            if ((cfg_alloc_ok || cfg_onu_ok) && bwa_cfg_write) begin
              bwa_cfg_ack <= 1'b1;
            end else if (cfg_alloc_ok || cfg_onu_ok || cfg_report_ok) begin
              cfg_state <= CFG_DATA;
            end else if (cfg_window == BWA_WIN_REGS) begin
              bwa_cfg_ack <= 1'b1;
              case (bwa_cfg_addr)
                BWA_REG_COMMIT: begin
                  bwa_cfg_rdata <= {31'd0, commit_pending};
                end
                BWA_REG_STATUS: begin
                  bwa_cfg_error <= bwa_cfg_write;
                  bwa_cfg_rdata <= {
                    26'd0,
                    map_fallback,
                    status_count,
                    status_placement,
                    status_refused,
                    commit_pending,
                    bank
                  };
                end
                BWA_REG_MAP_CYCLES: begin
                  bwa_cfg_error <= bwa_cfg_write;
                  bwa_cfg_rdata <= reg_map_cycles;
                end
                BWA_REG_MISSES: begin
                  bwa_cfg_error <= bwa_cfg_write;
                  bwa_cfg_rdata <= reg_misses;
                end
                BWA_REG_STRUCTURES: begin
                  bwa_cfg_error <= bwa_cfg_write;
                  bwa_cfg_rdata <= {{(28 - ALLOC_AW) {1'b0}}, sched_structures[bank]};
                end
                BWA_REG_BURSTS: begin
                  bwa_cfg_error <= bwa_cfg_write;
                  bwa_cfg_rdata <= {16'd0, sched_bursts[bank]};
                end
                BWA_REG_CHECK_CYCLES: begin
                  bwa_cfg_error <= bwa_cfg_write;
                  bwa_cfg_rdata <= reg_check_cycles;
                end
                default: bwa_cfg_error <= 1'b1;
              endcase
              if (bwa_cfg_write && (bwa_cfg_addr != BWA_REG_COMMIT)) begin
                bwa_cfg_rdata <= 32'd0;
              end
            end else begin
              bwa_cfg_ack   <= 1'b1;
              bwa_cfg_error <= 1'b1;
            end
          end
        end

        default: begin
          bwa_cfg_ack <= 1'b1;
          cfg_state   <= CFG_IDLE;
          if (cfg_window_q == BWA_WIN_ALLOC) begin
            case (cfg_word_q)
              2'd0: begin
                bwa_cfg_rdata <= {
                  tbl_alloc_a0[BWA_A0_EN],
                  1'b0,
                  tbl_alloc_a0[BWA_A0_CLASS_LO+:2],
                  1'b0,
                  tbl_alloc_a0[BWA_A0_KM1_LO+:3],
                  16'd0,
                  tbl_alloc_a0[BWA_A0_ONU_LO+:8]
                };
              end
              2'd1: bwa_cfg_rdata <= {15'd0, tbl_alloc_size};
              2'd2: bwa_cfg_rdata <= tbl_alloc_rates;
              default: bwa_cfg_rdata <= {24'd0, tbl_alloc_weight};
            endcase
          end else if (cfg_window_q == BWA_WIN_ONU) begin
            bwa_cfg_rdata <= {
              tbl_onu_rdata[BWA_P_EN],
              6'd0,
              tbl_onu_rdata[BWA_P_RATE],
              tbl_onu_rdata[BWA_P_PERIOD_LO+:8],
              4'd0,
              tbl_onu_rdata[BWA_P_OVH_LO+:BWA_P_OVH_W]
            };
          end else begin
            bwa_cfg_rdata <= {8'd0, report_rdata};
          end
        end
      endcase
    end
  end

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
      .tbl_act_en(msg_issue),
      .tbl_act_addr(msg_index[ONU_AW-1:0]),
      .tbl_act_rdata(tbl_act_rdata)
  );

  // latest report per allocation ID, kept for the later classes
  assign report_write = !init_done || (usd_rpt_valid && ({3'd0, usd_rpt_alloc} < ALLOC_LIMIT));
  assign report_waddr = !init_done ? init_addr[ALLOC_AW-1:0] : usd_rpt_alloc[ALLOC_AW-1:0];
  assign report_wdata = !init_done ? 24'd0 : usd_rpt_words;

  cw_ram_1r1w #(
      .WIDTH(CW_REPORT_W),
      .DEPTH(ALLOC_COUNT)
  ) u_reports (
      .clk      (clk),
      .ram_read (sw_report_read),
      .ram_raddr(cfg_index[ALLOC_AW-1:0]),
      .ram_rdata(report_rdata),
      .ram_write(report_write && ((init_addr < REPORT_LIMIT) || init_done)),
      .ram_waddr(report_waddr),
      .ram_wdata(report_wdata)
  );

  // commit check into the shadow schedule
  cw_bwa_compile #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .SCHED_DEPTH(SCHED_DEPTH),
      .SCHED_AW   (SCHED_AW)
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
      .cmp_sched_wdata    (cmp_sched_wdata)
  );

  // schedule banks: the check writes the shadow one, publication reads the active one
  genvar sched_bank;
  generate
    for (sched_bank = 0; sched_bank < 2; sched_bank = sched_bank + 1) begin : g_sched
      cw_ram_1r1w #(
          .WIDTH(BWA_S_W),
          .DEPTH(SCHED_DEPTH)
      ) u_sched (
          .clk      (clk),
          .ram_read (pub_sched_read && (bank == sched_bank)),
          .ram_raddr(pub_sched_addr[SCHED_RAM_AW-1:0]),
          .ram_rdata(sched_rdata[sched_bank]),
          .ram_write(cmp_sched_write && (bank != sched_bank)),
          .ram_waddr(cmp_sched_addr[SCHED_RAM_AW-1:0]),
          .ram_wdata(cmp_sched_wdata)
      );
    end
  endgenerate

  // publication
  assign pub_room = (map_count <= MAP_ROOM) && (desc_count <= DESC_ROOM) && (rec_count <= REC_ROOM);

  cw_bwa_publish #(
      .ONU_COUNT(ONU_COUNT),
      .SCHED_AW (SCHED_AW)
  ) u_publish (
      .clk            (clk),
      .rst_n          (rst_n),
      .pub_start      (pub_start),
      .pub_fallback   (map_fallback),
      .pub_frame      (map_frame),
      .pub_length     (sched_length[bank]),
      .pub_msg_flags  (msg_flags),
      .pub_room       (pub_room),
      .pub_busy       (pub_busy),
      .pub_done       (pub_done),
      .pub_sched_read (pub_sched_read),
      .pub_sched_addr (pub_sched_addr),
      .pub_sched_rdata(sched_rdata[bank]),
      .pub_map_valid  (pub_map_valid),
      .pub_map_data   (pub_map_data),
      .pub_desc_valid (pub_desc_valid),
      .pub_desc_data  (pub_desc_data),
      .pub_rec_valid  (pub_rec_valid),
      .pub_rec_data   (pub_rec_data)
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
