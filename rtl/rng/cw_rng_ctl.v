// ONU table and the job sequencer that owns it. Commands, arrival offsets,
// missing bursts, snapshots, the ranging context, new discoveries, the lost
// ONU sweep and quiet window requests each become a job; one job runs at a
// time through read, three compute stages and write, so the table never sees
// two updates at once. Messages leave through a four-entry queue.
module cw_rng_ctl #(
    parameter ONU_COUNT = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 rng_enable,
    input  wire                 rng_discovery,
    input  wire [         15:0] rng_quiet_period,
    input  wire [          1:0] rng_quiet_mode,
    input  wire [         17:0] rng_quiet_length,
    input  wire [         15:0] rng_threshold1,
    input  wire [         15:0] rng_threshold2,
    input  wire [          3:0] rng_hold,
    input  wire [          7:0] rng_timeout,
    input  wire [          3:0] rng_retries,
    input  wire [          3:0] rng_delay,
    input  wire [          3:0] rng_lob_count,
    input  wire [          1:0] cfg_teqd,
    input  wire                 rng_frame_tick,
    input  wire                 rng_drift_valid,
    input  wire [          7:0] rng_drift_onu,
    input  wire [         15:0] rng_drift_offset,
    input  wire                 rng_miss_valid,
    input  wire [          7:0] rng_miss_onu,
    input  wire                 rng_res_valid,
    output reg                  rng_res_ready,
    input  wire [         63:0] rng_res_serial,
    input  wire                 rng_res_rate,
    input  wire [         31:0] rng_res_eqd,
    input  wire                 rng_cmd_valid,
    input  wire [          7:0] rng_cmd_onu,
    input  wire [          1:0] rng_cmd_op,
    output reg                  rng_cmd_taken,
    input  wire                 rng_snap_req,
    input  wire [          7:0] rng_snap_onu,
    output reg                  rng_snap_done,
    output reg  [          7:0] rng_snap_done_onu,
    output reg  [          2:0] rng_snap_state,
    output reg                  rng_snap_alarm,
    output reg                  rng_snap_rate,
    output reg  [          3:0] rng_snap_miss,
    output reg  [         63:0] rng_snap_serial,
    output reg  [         31:0] rng_snap_eqd,
    output reg                  rng_quiet_req,
    output reg                  rng_quiet_rate,
    output wire [         17:0] rng_quiet_units,
    input  wire                 bwa_quiet_ack,
    output wire                 rng_range_req,
    output wire [          7:0] rng_range_onu,
    output reg                  rng_range_rate,
    input  wire                 bwa_range_ack,
    output wire                 rng_msg_valid,
    input  wire                 rng_msg_ready,
    output wire [          7:0] rng_msg_onu,
    output wire [          7:0] rng_msg_type,
    output wire [         95:0] rng_msg_payload,
    output reg  [ONU_COUNT-1:0] rng_onu_active,
    output reg  [ONU_COUNT-1:0] rng_onu_down,
    output reg                  rng_lob_alarm,
    output reg                  rng_count_job_drop,
    output reg                  rng_count_responses,
    output reg                  rng_count_ranged,
    output reg                  rng_count_retry,
    output reg                  rng_count_failed,
    output reg                  rng_count_corrections,
    output reg                  rng_count_stopped,
    output reg                  rng_count_lob,
    output reg                  rng_count_quiet,
    output reg                  rng_count_drift_overflow,
    output reg                  rng_count_miss_overflow
);

  `include "cw_params.vh"
  `include "cw_rng.vh"

  localparam ONU_ADDR_W = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;
  localparam GROUP_SIZE = 16;
  localparam GROUPS = ONU_COUNT / GROUP_SIZE;
  localparam integer ONU_LAST_INT = ONU_COUNT - 1;
  localparam [7:0] ONU_LAST = ONU_LAST_INT[7:0];

  // jobs
  localparam JOB_W = 4;
  localparam [JOB_W-1:0] JOB_COMMAND = 4'd0;
  localparam [JOB_W-1:0] JOB_OFFSET = 4'd1;
  localparam [JOB_W-1:0] JOB_MISS = 4'd2;
  localparam [JOB_W-1:0] JOB_SNAPSHOT = 4'd3;
  localparam [JOB_W-1:0] JOB_ASSIGN = 4'd4;
  localparam [JOB_W-1:0] JOB_TIMEOUT = 4'd5;
  localparam [JOB_W-1:0] JOB_DISCOVERY = 4'd6;
  localparam [JOB_W-1:0] JOB_SWEEP = 4'd7;
  localparam [JOB_W-1:0] JOB_QUIET = 4'd8;

  // job phases
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_READ = 3'd0;
  localparam [PHASE_W-1:0] PH_DATA = 3'd1;
  localparam [PHASE_W-1:0] PH_EX1 = 3'd2;
  localparam [PHASE_W-1:0] PH_EX2 = 3'd3;
  localparam [PHASE_W-1:0] PH_EX3 = 3'd4;
  localparam [PHASE_W-1:0] PH_WRITE = 3'd5;
  localparam [PHASE_W-1:0] PH_GAP = 3'd6;

  // ranging context
  localparam CTX_W = 3;
  localparam [CTX_W-1:0] CTX_IDLE = 3'd0;
  localparam [CTX_W-1:0] CTX_DELAY = 3'd1;
  localparam [CTX_W-1:0] CTX_REQUEST = 3'd2;
  localparam [CTX_W-1:0] CTX_WAIT = 3'd3;
  localparam [CTX_W-1:0] CTX_TIMEOUT = 3'd4;

  // ONU state in flops
  reg         [ONU_COUNT*RNG_STATE_W-1:0] rng_state;
  reg         [            ONU_COUNT-1:0] rng_alarm;
  reg         [            ONU_COUNT-1:0] rng_aged;
  wire        [            ONU_COUNT-1:0] rng_free;

  // free ID search
  reg         [               GROUPS-1:0] rng_group_any;
  reg         [             GROUPS*4-1:0] rng_group_first;
  reg                                     rng_free_valid;
  reg         [                      7:0] rng_free_id;
  reg                                     rng_free_found;
  reg         [                      7:0] rng_free_pick;

  // event queues
  wire                                    rng_drift_ready;
  wire                                    rng_drift_head_valid;
  wire        [                     23:0] rng_drift_head;
  wire                                    rng_miss_ready;
  wire                                    rng_miss_head_valid;
  wire        [                      7:0] rng_miss_head;
  wire                                    rng_dq_ready;
  wire                                    rng_dq_head_valid;
  wire        [                      7:0] rng_dq_head;
  reg                                     rng_dq_push;
  wire                                    rng_drift_in;
  wire                                    rng_drift_known;
  wire                                    rng_miss_known;
  wire                                    rng_miss_in;

  // message queue; room for two messages is checked before a job starts
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                    rng_mq_ready;
  wire        [                      2:0] rng_drift_count;
  wire        [                      2:0] rng_miss_count;
  wire        [                      3:0] rng_dq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [                      2:0] rng_mq_count;
  wire        [            RNG_MSG_W-1:0] rng_mq_data;
  reg                                     rng_mq_push;
  reg         [            RNG_MSG_W-1:0] rng_mq_in;
  wire                                    rng_msg_room;

  // sequencer
  reg                                     rng_job_active;
  reg         [              PHASE_W-1:0] rng_phase;
  reg         [                JOB_W-1:0] rng_job;
  reg         [                      7:0] rng_job_onu;
  reg signed  [                     15:0] rng_job_offset;
  reg         [          RNG_STATE_W-1:0] rng_job_state;
  reg                                     rng_job_aged;
  reg         [          RNG_ENTRY_W-1:0] rng_entry;
  wire        [          RNG_ENTRY_W-1:0] rng_ram_rdata;
  wire                                    rng_any;
  wire                                    rng_start;
  reg         [                JOB_W-1:0] rng_select;
  reg         [                      7:0] rng_select_onu;
  reg signed  [                     15:0] rng_select_offset;
  wire                                    rng_can_start;

  // compute stage 1
  reg signed  [            RNG_ACC_W-1:0] rng_x1_acc;
  reg signed  [            RNG_RTT_W-1:0] rng_x1_eqd_less_offset;
  reg                                     rng_x1_hold_active;
  reg                                     rng_x1_offset_small;
  reg         [           RNG_MISS_W-1:0] rng_x1_miss;
  reg                                     rng_x1_lob;
  wire signed [            RNG_ACC_W-1:0] rng_acc_old;
  wire signed [            RNG_ACC_W-1:0] rng_acc_offset;
  wire        [          RNG_STAMP_W-1:0] rng_stamp_age;
  wire        [           RNG_MISS_W-1:0] rng_lob_limit;

  // compute stage 2 and the write it prepares
  wire signed [            RNG_ACC_W-1:0] rng_drift;
  wire signed [            RNG_RTT_W-1:0] rng_eqd_corrected;
  wire                                    rng_over1;
  wire                                    rng_over2;
  reg         [            RNG_EQD_W-1:0] rng_x2_eqd_corrected;
  reg                                     rng_x2_over1;
  reg                                     rng_x2_over2;
  reg                                     rng_x2_stop;
  wire                                    rng_ctx_match;
  reg         [          RNG_ENTRY_W-1:0] rng_w_entry;
  reg                                     rng_w_entry_we;
  reg         [                      7:0] rng_w_onu;
  reg                                     rng_w_state_we;
  reg         [          RNG_STATE_W-1:0] rng_w_state;
  reg                                     rng_w_alarm_we;
  reg                                     rng_w_alarm;
  reg                                     rng_w_aged_we;
  reg                                     rng_w_aged;
  reg                                     rng_w_msg1;
  reg         [            RNG_MSG_W-1:0] rng_w_msg1_data;
  reg                                     rng_w_ctx_we;
  reg         [                CTX_W-1:0] rng_w_ctx;
  reg                                     rng_w_ctx_abort;
  reg                                     rng_w_retry;
  reg                                     rng_w_dq_push;
  reg                                     rng_w_quiet;
  reg                                     rng_w_ranged;
  reg                                     rng_w_failed;
  reg                                     rng_w_corrected;
  reg                                     rng_w_stopped;
  reg                                     rng_w_lob;
  reg                                     rng_w_responses;
  reg                                     rng_w_job_drop;
  reg         [          RNG_ENTRY_W-1:0] rng_n_entry;
  reg                                     rng_n_entry_we;
  reg         [                      7:0] rng_n_onu;
  reg                                     rng_n_state_we;
  reg         [          RNG_STATE_W-1:0] rng_n_state;
  reg                                     rng_n_alarm_we;
  reg                                     rng_n_alarm;
  reg                                     rng_n_aged_we;
  reg                                     rng_n_aged;
  reg                                     rng_n_msg1;
  reg         [            RNG_MSG_W-1:0] rng_n_msg1_data;
  reg                                     rng_n_ctx_we;
  reg         [                CTX_W-1:0] rng_n_ctx;
  reg                                     rng_n_ctx_abort;
  reg                                     rng_n_retry;
  reg                                     rng_n_dq_push;
  reg                                     rng_n_quiet;
  reg                                     rng_n_ranged;
  reg                                     rng_n_failed;
  reg                                     rng_n_corrected;
  reg                                     rng_n_stopped;
  reg                                     rng_n_lob;
  reg                                     rng_n_responses;
  reg                                     rng_n_job_drop;

  // context, timers, frame count
  reg         [                CTX_W-1:0] rng_ctx;
  reg         [                      7:0] rng_ctx_onu;
  reg         [                      7:0] rng_ctx_timer;
  reg         [        RNG_RETRIES_W-1:0] rng_ctx_retries;
  reg                                     rng_ctx_abort;
  reg         [          RNG_STAMP_W-1:0] rng_frame_count;
  reg         [         RNG_PERIOD_W-1:0] rng_quiet_count;
  reg                                     rng_quiet_due;
  reg                                     rng_quiet_wait;
  reg         [                      1:0] rng_quiet_lead;
  reg                                     rng_quiet_next;
  reg         [                      1:0] rng_assign_count;
  wire                                    rng_assign_room;
  reg                                     rng_sweep_due;
  reg         [                      7:0] rng_sweep_onu;
  reg signed  [                     16:0] rng_thr1_low;
  reg signed  [                     16:0] rng_thr2_low;

  // entry fields
  wire        [         RNG_SERIAL_W-1:0] rng_e_serial;
  wire        [            RNG_EQD_W-1:0] rng_e_eqd;
  wire        [           RNG_MISS_W-1:0] rng_e_miss;
  wire                                    rng_e_hold;
  wire        [          RNG_STAMP_W-1:0] rng_e_stamp;

  integer                                 i;

  // byte order of message fields
  function [63:0] swap8;
    input [63:0] value;
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        swap8[8*k+:8] = value[56-8*k+:8];
      end
    end
  endfunction

  function [31:0] swap4;
    input [31:0] value;
    integer k;
    begin
      for (k = 0; k < 4; k = k + 1) begin
        swap4[8*k+:8] = value[24-8*k+:8];
      end
    end
  endfunction

  function [RNG_MSG_W-1:0] message;
    input [7:0] onu;
    input [7:0] kind;
    input [RNG_PAYLOAD_W-1:0] payload;
    begin
      message = {onu, kind, payload};
    end
  endfunction

  function [RNG_ENTRY_W-1:0] entry;
    input [RNG_STAMP_W-1:0] stamp;
    input hold;
    input rate;
    input [RNG_MISS_W-1:0] miss;
    input [RNG_ACC_W-1:0] acc;
    input [RNG_EQD_W-1:0] eqd;
    input [RNG_SERIAL_W-1:0] serial;
    begin
      entry = {stamp, hold, rate, miss, acc, eqd, serial};
    end
  endfunction

  // free vector and two-stage search
  genvar g;
  generate
    for (g = 0; g < ONU_COUNT; g = g + 1) begin : g_free
      assign rng_free[g] = (rng_state[g*RNG_STATE_W+:RNG_STATE_W] == RNG_FREE);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : free_search
    integer grp;
    integer bit_index;
    if (!rst_n) begin
      rng_group_any <= {GROUPS{1'b0}};
      rng_group_first <= {(GROUPS * 4) {1'b0}};
      rng_free_valid <= 1'b0;
      rng_free_id <= 8'd0;
    end else begin
      for (grp = 0; grp < GROUPS; grp = grp + 1) begin
        rng_group_any[grp] <= |rng_free[grp*GROUP_SIZE+:GROUP_SIZE];
        rng_group_first[grp*4+:4] <= 4'd0;
        for (bit_index = GROUP_SIZE - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (rng_free[grp*GROUP_SIZE+bit_index]) begin
            rng_group_first[grp*4+:4] <= bit_index[3:0];
          end
        end
      end
      rng_free_valid <= rng_free_found;
      rng_free_id <= rng_free_pick;
    end
  end

  always @* begin : free_pick
    integer grp;
    rng_free_found = 1'b0;
    rng_free_pick  = 8'd0;
    for (grp = GROUPS - 1; grp >= 0; grp = grp - 1) begin
      if (rng_group_any[grp]) begin
        rng_free_found = 1'b1;
        rng_free_pick  = grp[7:0] * 8'd16 + {4'd0, rng_group_first[grp*4+:4]};
      end
    end
  end

  // event queues
  generate
    if (ONU_COUNT >= 256) begin : g_all_ids
      assign rng_drift_known = 1'b1;
      assign rng_miss_known  = 1'b1;
    end else begin : g_some_ids
      assign rng_drift_known = (rng_drift_onu <= ONU_LAST);
      assign rng_miss_known  = (rng_miss_onu <= ONU_LAST);
    end
  endgenerate

  assign rng_drift_in = rng_drift_valid && rng_enable && rng_drift_known;
  assign rng_miss_in  = rng_miss_valid && rng_enable && rng_miss_known;

  cw_fifo #(
      .WIDTH(24),
      .DEPTH(4)
  ) u_drift (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_drift_in),
      .fifo_in_ready (rng_drift_ready),
      .fifo_in_data  ({rng_drift_onu, rng_drift_offset}),
      .fifo_out_valid(rng_drift_head_valid),
      .fifo_out_ready(rng_start && rng_select == JOB_OFFSET),
      .fifo_out_data (rng_drift_head),
      .fifo_count    (rng_drift_count)
  );

  cw_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_miss (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_miss_in),
      .fifo_in_ready (rng_miss_ready),
      .fifo_in_data  (rng_miss_onu),
      .fifo_out_valid(rng_miss_head_valid),
      .fifo_out_ready(rng_start && rng_select == JOB_MISS),
      .fifo_out_data (rng_miss_head),
      .fifo_count    (rng_miss_count)
  );

  cw_fifo #(
      .WIDTH(8),
      .DEPTH(8)
  ) u_discovered (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_dq_push),
      .fifo_in_ready (rng_dq_ready),
      .fifo_in_data  (rng_w_onu),
      .fifo_out_valid(rng_dq_head_valid),
      .fifo_out_ready(rng_start && rng_select == JOB_ASSIGN),
      .fifo_out_data (rng_dq_head),
      .fifo_count    (rng_dq_count)
  );

  cw_fifo #(
      .WIDTH(RNG_MSG_W),
      .DEPTH(4)
  ) u_messages (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rng_mq_push),
      .fifo_in_ready (rng_mq_ready),
      .fifo_in_data  (rng_mq_in),
      .fifo_out_valid(rng_msg_valid),
      .fifo_out_ready(rng_msg_ready),
      .fifo_out_data (rng_mq_data),
      .fifo_count    (rng_mq_count)
  );

  assign rng_msg_onu = rng_mq_data[RNG_MSG_W-1-:8];
  assign rng_msg_type = rng_mq_data[RNG_PAYLOAD_W+:8];
  assign rng_msg_payload = rng_mq_data[RNG_PAYLOAD_W-1:0];
  assign rng_msg_room = (rng_mq_count <= 3'd3);

  // job selection, highest priority first
  assign rng_can_start = !rng_job_active && rng_msg_room;
  assign rng_any = rng_snap_req || (rng_enable && (rng_cmd_valid || rng_drift_head_valid ||
      rng_miss_head_valid || rng_ctx == CTX_TIMEOUT || (rng_ctx == CTX_IDLE && rng_dq_head_valid) ||
      (rng_res_valid && rng_assign_room) || rng_sweep_due || rng_quiet_due));
  assign rng_start = rng_can_start && rng_any;

  always @* begin
    rng_select = JOB_SNAPSHOT;
    rng_select_onu = rng_snap_onu;
    rng_select_offset = 16'sd0;
    if (rng_enable && rng_cmd_valid) begin
      rng_select = JOB_COMMAND;
      rng_select_onu = rng_cmd_onu;
    end else if (rng_enable && rng_drift_head_valid) begin
      rng_select = JOB_OFFSET;
      rng_select_onu = rng_drift_head[23:16];
      rng_select_offset = rng_drift_head[15:0];
    end else if (rng_enable && rng_miss_head_valid) begin
      rng_select = JOB_MISS;
      rng_select_onu = rng_miss_head;
    end else if (rng_snap_req) begin
      rng_select = JOB_SNAPSHOT;
      rng_select_onu = rng_snap_onu;
    end else if (rng_ctx == CTX_TIMEOUT) begin
      rng_select = JOB_TIMEOUT;
      rng_select_onu = rng_ctx_onu;
    end else if (rng_ctx == CTX_IDLE && rng_dq_head_valid) begin
      rng_select = JOB_ASSIGN;
      rng_select_onu = rng_dq_head;
    end else if (rng_res_valid && rng_assign_room) begin
      rng_select = JOB_DISCOVERY;
      rng_select_onu = 8'd0;
    end else if (rng_sweep_due) begin
      rng_select = JOB_SWEEP;
      rng_select_onu = rng_sweep_onu;
    end else if (rng_quiet_due) begin
      rng_select = JOB_QUIET;
      rng_select_onu = 8'd0;
    end
  end

  // sequencer phases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_job_active <= 1'b0;
      rng_phase <= PH_READ;
      rng_job <= JOB_SNAPSHOT;
      rng_job_onu <= 8'd0;
      rng_job_offset <= 16'sd0;
      rng_job_state <= RNG_FREE;
      rng_job_aged <= 1'b0;
      rng_entry <= {RNG_ENTRY_W{1'b0}};
    end else begin
      if (rng_start) begin
        rng_job_active <= 1'b1;
        rng_phase <= PH_READ;
        rng_job <= rng_select;
        rng_job_onu <= rng_select_onu;
        rng_job_offset <= rng_select_offset;
      end else if (rng_job_active) begin
        rng_phase <= rng_phase + 1'b1;
        if (rng_phase == PH_GAP) begin
          rng_job_active <= 1'b0;
        end
      end
      if (rng_job_active && rng_phase == PH_DATA) begin
        rng_entry <= rng_ram_rdata;
        rng_job_state <= rng_state[rng_job_onu[ONU_ADDR_W-1:0]*RNG_STATE_W+:RNG_STATE_W];
        rng_job_aged <= rng_aged[rng_job_onu[ONU_ADDR_W-1:0]];
      end
    end
  end

  // ONU table
  cw_ram_sp #(
      .WIDTH(RNG_ENTRY_W),
      .DEPTH(ONU_COUNT)
  ) u_table (
      .clk(clk),
      .ram_en   ((rng_job_active && rng_phase == PH_READ) || (rng_job_active && rng_phase == PH_WRITE && rng_w_entry_we)),
      .ram_write(rng_phase == PH_WRITE),
      .ram_addr(rng_phase == PH_WRITE ? rng_w_onu[ONU_ADDR_W-1:0] : rng_job_onu[ONU_ADDR_W-1:0]),
      .ram_wdata(rng_w_entry),
      .ram_rdata(rng_ram_rdata)
  );

  assign rng_e_serial = rng_entry[RNG_E_SERIAL_LO+:RNG_SERIAL_W];
  assign rng_e_eqd = rng_entry[RNG_E_EQD_LO+:RNG_EQD_W];
  assign rng_e_miss = rng_entry[RNG_E_MISS_LO+:RNG_MISS_W];
  assign rng_e_hold = rng_entry[RNG_E_HOLD];
  assign rng_e_stamp = rng_entry[RNG_E_STAMP_LO+:RNG_STAMP_W];
  assign rng_acc_old = rng_entry[RNG_E_ACC_LO+:RNG_ACC_W];
  assign rng_acc_offset = {{(RNG_ACC_W - 16) {rng_job_offset[15]}}, rng_job_offset};
  assign rng_stamp_age = rng_frame_count - rng_e_stamp;
  assign rng_lob_limit = (rng_lob_count == 4'd0) ? 4'd1 : rng_lob_count;

  // thresholds as negative bounds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_thr1_low <= 17'sd0;
      rng_thr2_low <= 17'sd0;
    end else begin
      rng_thr1_low <= -$signed({1'b0, rng_threshold1});
      rng_thr2_low <= -$signed({1'b0, rng_threshold2});
    end
  end

  // compute stage 1: filter, ranging correction, hold, missing count
  // The two wide sums and stage 2 load every cycle rather than on their
  // phase, because the enable decode otherwise lands in front of the carry
  // chains. Their inputs hold still from the data phase to the write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_x1_acc <= {RNG_ACC_W{1'b0}};
      rng_x1_eqd_less_offset <= {RNG_RTT_W{1'b0}};
    end else begin
      rng_x1_acc <= rng_acc_old - (rng_acc_old >>> 3) + rng_acc_offset;
      rng_x1_eqd_less_offset <= $signed(
          {2'b00, rng_e_eqd}
      ) - {{(RNG_RTT_W - 16) {rng_job_offset[15]}}, rng_job_offset};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_x1_hold_active <= 1'b0;
      rng_x1_offset_small <= 1'b0;
      rng_x1_miss <= {RNG_MISS_W{1'b0}};
      rng_x1_lob <= 1'b0;
    end else if (rng_phase == PH_EX1) begin
      rng_x1_hold_active <= rng_e_hold && (rng_stamp_age < {4'd0, rng_hold});
      rng_x1_offset_small <= ($signed(
          {rng_job_offset[15], rng_job_offset}
      ) <= $signed(
          {1'b0, rng_threshold1}
      )) && ($signed(
          {rng_job_offset[15], rng_job_offset}
      ) >= rng_thr1_low);
      rng_x1_miss <= (rng_e_miss == 4'hf) ? 4'hf : rng_e_miss + 1'b1;
      rng_x1_lob <= (rng_e_miss == 4'hf) || (rng_e_miss + 1'b1 >= rng_lob_limit);
    end
  end

  assign rng_drift = rng_x1_acc >>> 3;
  assign rng_eqd_corrected = $signed(
      {2'b00, rng_e_eqd}
  ) - {{(RNG_RTT_W - RNG_ACC_W) {rng_drift[RNG_ACC_W-1]}}, rng_drift};
  assign rng_over2 = (rng_drift > $signed(
      {4'd0, rng_threshold2}
  )) || (rng_drift < $signed(
      {{(RNG_ACC_W - 17) {rng_thr2_low[16]}}, rng_thr2_low}
  ));
  assign rng_over1 = (rng_drift > $signed(
      {4'd0, rng_threshold1}
  )) || (rng_drift < $signed(
      {{(RNG_ACC_W - 17) {rng_thr1_low[16]}}, rng_thr1_low}
  ));

  // compute stage 2: drift against the thresholds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_x2_eqd_corrected <= {RNG_EQD_W{1'b0}};
      rng_x2_over1 <= 1'b0;
      rng_x2_over2 <= 1'b0;
      rng_x2_stop <= 1'b0;
    end else begin
      rng_x2_eqd_corrected <= rng_eqd_corrected[RNG_EQD_W-1:0];
      rng_x2_over1 <= rng_over1;
      rng_x2_over2 <= rng_over2;
      rng_x2_stop <= rng_over2 || (rng_over1 && rng_eqd_corrected[RNG_RTT_W-1]);
    end
  end

  // compute stage 3: decisions
  assign rng_ctx_match = (rng_ctx_onu == rng_job_onu) && (rng_ctx == CTX_WAIT || rng_ctx == CTX_TIMEOUT);

  always @* begin
    rng_n_entry = rng_entry;
    rng_n_entry_we = 1'b0;
    rng_n_onu = rng_job_onu;
    rng_n_state_we = 1'b0;
    rng_n_state = rng_job_state;
    rng_n_alarm_we = 1'b0;
    rng_n_alarm = 1'b0;
    rng_n_aged_we = 1'b0;
    rng_n_aged = 1'b0;
    rng_n_msg1 = 1'b0;
    rng_n_msg1_data = message(rng_job_onu, RNG_MSG_DEACTIVATE, {RNG_PAYLOAD_W{1'b0}});
    rng_n_ctx_we = 1'b0;
    rng_n_ctx = CTX_IDLE;
    rng_n_ctx_abort = 1'b0;
    rng_n_retry = 1'b0;
    rng_n_dq_push = 1'b0;
    rng_n_quiet = 1'b0;
    rng_n_ranged = 1'b0;
    rng_n_failed = 1'b0;
    rng_n_corrected = 1'b0;
    rng_n_stopped = 1'b0;
    rng_n_lob = 1'b0;
    rng_n_responses = 1'b0;
    rng_n_job_drop = 1'b0;
    case (rng_job)
      JOB_COMMAND: begin
        if (rng_cmd_op == RNG_CMD_DISABLE) begin
          if (rng_job_state != RNG_FREE && rng_job_state != RNG_DISABLED) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_DISABLED;
            rng_n_alarm_we = 1'b1;
            rng_n_msg1 = 1'b1;
            rng_n_msg1_data =
                message(CW_ONU_BROADCAST, RNG_MSG_DISABLE, {24'd0, 8'd1, swap8(rng_e_serial)});
            if (rng_ctx != CTX_IDLE && rng_ctx_onu == rng_job_onu) begin
              rng_n_ctx_abort = 1'b1;
            end
          end
        end else if (rng_job_state == RNG_DISABLED) begin
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_FREE;
          rng_n_msg1 = 1'b1;
          rng_n_msg1_data =
              message(CW_ONU_BROADCAST, RNG_MSG_DISABLE, {24'd0, 8'd0, swap8(rng_e_serial)});
        end
      end

      JOB_OFFSET: begin
        if (rng_job_state == RNG_OPERATION) begin
          rng_n_entry_we = 1'b1;
          rng_n_entry[RNG_E_MISS_LO+:RNG_MISS_W] = {RNG_MISS_W{1'b0}};
          // The accumulator stays clear through a hold, so an offset taken
          // then is checked alone against the second threshold and a step
          // just after a correction still stops the ONU.
          if (rng_x1_hold_active) begin
            if (rng_x2_over2) begin
              rng_n_state_we = 1'b1;
              rng_n_state = RNG_LOST;
              rng_n_aged_we = 1'b1;
              rng_n_msg1 = 1'b1;
              rng_n_stopped = 1'b1;
            end
          end else begin
            rng_n_entry[RNG_E_HOLD] = 1'b0;
            if (rng_x2_stop) begin
              rng_n_state_we = 1'b1;
              rng_n_state = RNG_LOST;
              rng_n_aged_we = 1'b1;
              rng_n_msg1 = 1'b1;
              rng_n_stopped = 1'b1;
            end else if (rng_x2_over1) begin
              rng_n_entry[RNG_E_EQD_LO+:RNG_EQD_W] = rng_x2_eqd_corrected;
              rng_n_entry[RNG_E_ACC_LO+:RNG_ACC_W] = {RNG_ACC_W{1'b0}};
              rng_n_entry[RNG_E_HOLD] = 1'b1;
              rng_n_entry[RNG_E_STAMP_LO+:RNG_STAMP_W] = rng_frame_count;
              rng_n_msg1 = 1'b1;
              rng_n_msg1_data =
                  message(rng_job_onu, RNG_MSG_EQD, {64'd0, swap4(rng_x2_eqd_corrected)});
              rng_n_corrected = 1'b1;
            end else begin
              rng_n_entry[RNG_E_ACC_LO+:RNG_ACC_W] = rng_x1_acc;
            end
          end
        end else if (rng_job_state == RNG_RANGING && rng_ctx_match) begin
          rng_n_ctx_we = 1'b1;
          if (rng_x1_offset_small) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_OPERATION;
            rng_n_entry_we = 1'b1;
            rng_n_entry[RNG_E_ACC_LO+:RNG_ACC_W] = {RNG_ACC_W{1'b0}};
            rng_n_entry[RNG_E_MISS_LO+:RNG_MISS_W] = {RNG_MISS_W{1'b0}};
            rng_n_entry[RNG_E_HOLD] = 1'b0;
            rng_n_ranged = 1'b1;
          end else if (rng_x1_eqd_less_offset[RNG_RTT_W-1] || rng_ctx_retries >= rng_retries) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_FREE;
            rng_n_msg1 = 1'b1;
            rng_n_failed = 1'b1;
          end else begin
            rng_n_entry_we = 1'b1;
            rng_n_entry[RNG_E_EQD_LO+:RNG_EQD_W] = rng_x1_eqd_less_offset[RNG_EQD_W-1:0];
            rng_n_msg1 = 1'b1;
            rng_n_msg1_data = message(rng_job_onu, RNG_MSG_EQD,
                                      {64'd0, swap4(rng_x1_eqd_less_offset[RNG_EQD_W-1:0])});
            rng_n_ctx = CTX_DELAY;
            rng_n_retry = 1'b1;
          end
        end
      end

      JOB_MISS: begin
        if (rng_job_state == RNG_OPERATION) begin
          rng_n_entry_we = 1'b1;
          rng_n_entry[RNG_E_MISS_LO+:RNG_MISS_W] = rng_x1_miss;
          if (rng_x1_lob) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_LOST;
            rng_n_alarm_we = 1'b1;
            rng_n_alarm = 1'b1;
            rng_n_aged_we = 1'b1;
            rng_n_msg1 = 1'b1;
            rng_n_lob = 1'b1;
          end
        end
      end

      JOB_ASSIGN: begin
        if (rng_job_state == RNG_DISCOVERED) begin
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_RANGING;
          rng_n_msg1 = 1'b1;
          rng_n_msg1_data = message(rng_job_onu, RNG_MSG_EQD, {64'd0, swap4(rng_e_eqd)});
          rng_n_ctx_we = 1'b1;
          rng_n_ctx = CTX_DELAY;
        end
      end

      JOB_TIMEOUT: begin
        rng_n_ctx_we = 1'b1;
        if (rng_ctx_retries < rng_retries) begin
          rng_n_ctx   = CTX_REQUEST;
          rng_n_retry = 1'b1;
        end else begin
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_FREE;
          rng_n_msg1 = 1'b1;
          rng_n_failed = 1'b1;
        end
      end

      JOB_DISCOVERY: begin
        if (rng_free_valid && rng_dq_ready) begin
          rng_n_onu = rng_free_id;
          rng_n_entry_we = 1'b1;
          rng_n_entry = entry(
            {RNG_STAMP_W{1'b0}},
            1'b0,
            rng_res_rate,
            {RNG_MISS_W{1'b0}},
            {RNG_ACC_W{1'b0}},
            rng_res_eqd,
            rng_res_serial
          );
          rng_n_state_we = 1'b1;
          rng_n_state = RNG_DISCOVERED;
          rng_n_msg1 = 1'b1;
          rng_n_msg1_data = message(CW_ONU_BROADCAST, RNG_MSG_ASSIGN,
                                    {24'd0, rng_free_id, swap8(rng_res_serial)});
          rng_n_dq_push = 1'b1;
          rng_n_responses = 1'b1;
        end else begin
          rng_n_job_drop = 1'b1;
        end
      end

      JOB_SWEEP: begin
        if (rng_job_state == RNG_LOST) begin
          rng_n_aged_we = 1'b1;
          rng_n_aged = !rng_job_aged;
          if (rng_job_aged) begin
            rng_n_state_we = 1'b1;
            rng_n_state = RNG_FREE;
            rng_n_alarm_we = 1'b1;
          end
        end
      end

      JOB_QUIET: begin
        rng_n_msg1 = 1'b1;
        rng_n_msg1_data = message(CW_ONU_BROADCAST, RNG_MSG_PARAMS, {88'd0, 6'd0, cfg_teqd});
        rng_n_quiet = 1'b1;
      end

      default: ;
    endcase
  end

  // decisions registered for the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_w_entry <= {RNG_ENTRY_W{1'b0}};
      rng_w_entry_we <= 1'b0;
      rng_w_onu <= 8'd0;
      rng_w_state_we <= 1'b0;
      rng_w_state <= RNG_FREE;
      rng_w_alarm_we <= 1'b0;
      rng_w_alarm <= 1'b0;
      rng_w_aged_we <= 1'b0;
      rng_w_aged <= 1'b0;
      rng_w_msg1 <= 1'b0;
      rng_w_msg1_data <= {RNG_MSG_W{1'b0}};
      rng_w_ctx_we <= 1'b0;
      rng_w_ctx <= CTX_IDLE;
      rng_w_ctx_abort <= 1'b0;
      rng_w_retry <= 1'b0;
      rng_w_dq_push <= 1'b0;
      rng_w_quiet <= 1'b0;
      rng_w_ranged <= 1'b0;
      rng_w_failed <= 1'b0;
      rng_w_corrected <= 1'b0;
      rng_w_stopped <= 1'b0;
      rng_w_lob <= 1'b0;
      rng_w_responses <= 1'b0;
      rng_w_job_drop <= 1'b0;
    end else if (rng_job_active && rng_phase == PH_EX3) begin
      rng_w_entry <= rng_n_entry;
      rng_w_entry_we <= rng_n_entry_we;
      rng_w_onu <= rng_n_onu;
      rng_w_state_we <= rng_n_state_we;
      rng_w_state <= rng_n_state;
      rng_w_alarm_we <= rng_n_alarm_we;
      rng_w_alarm <= rng_n_alarm;
      rng_w_aged_we <= rng_n_aged_we;
      rng_w_aged <= rng_n_aged;
      rng_w_msg1 <= rng_n_msg1;
      rng_w_msg1_data <= rng_n_msg1_data;
      rng_w_ctx_we <= rng_n_ctx_we;
      rng_w_ctx <= rng_n_ctx;
      rng_w_ctx_abort <= rng_n_ctx_abort;
      rng_w_retry <= rng_n_retry;
      rng_w_dq_push <= rng_n_dq_push;
      rng_w_quiet <= rng_n_quiet;
      rng_w_ranged <= rng_n_ranged;
      rng_w_failed <= rng_n_failed;
      rng_w_corrected <= rng_n_corrected;
      rng_w_stopped <= rng_n_stopped;
      rng_w_lob <= rng_n_lob;
      rng_w_responses <= rng_n_responses;
      rng_w_job_drop <= rng_n_job_drop;
    end else if (rng_phase != PH_WRITE) begin
      rng_w_entry_we <= 1'b0;
      rng_w_state_we <= 1'b0;
      rng_w_alarm_we <= 1'b0;
      rng_w_aged_we <= 1'b0;
      rng_w_msg1 <= 1'b0;
      rng_w_ctx_we <= 1'b0;
      rng_w_ctx_abort <= 1'b0;
      rng_w_retry <= 1'b0;
      rng_w_dq_push <= 1'b0;
      rng_w_quiet <= 1'b0;
      rng_w_ranged <= 1'b0;
      rng_w_failed <= 1'b0;
      rng_w_corrected <= 1'b0;
      rng_w_stopped <= 1'b0;
      rng_w_lob <= 1'b0;
      rng_w_responses <= 1'b0;
      rng_w_job_drop <= 1'b0;
    end
  end

  // per-ONU flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_state <= {(ONU_COUNT * RNG_STATE_W) {1'b0}};
      rng_alarm <= {ONU_COUNT{1'b0}};
      rng_aged  <= {ONU_COUNT{1'b0}};
    end else if (rng_job_active && rng_phase == PH_WRITE) begin
      if (rng_w_state_we) begin
        rng_state[rng_w_onu[ONU_ADDR_W-1:0]*RNG_STATE_W+:RNG_STATE_W] <= rng_w_state;
      end
      if (rng_w_alarm_we) begin
        rng_alarm[rng_w_onu[ONU_ADDR_W-1:0]] <= rng_w_alarm;
      end
      if (rng_w_aged_we) begin
        rng_aged[rng_w_onu[ONU_ADDR_W-1:0]] <= rng_w_aged;
      end
    end
  end

  // message pushes and handshakes
  always @* begin
    rng_mq_push = 1'b0;
    rng_mq_in   = rng_w_msg1_data;
    if (rng_job_active && rng_phase == PH_WRITE && rng_w_msg1) begin
      rng_mq_push = 1'b1;
    end
    rng_dq_push = rng_job_active && rng_phase == PH_WRITE && rng_w_dq_push;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_res_ready <= 1'b0;
      rng_cmd_taken <= 1'b0;
      rng_snap_done <= 1'b0;
      rng_snap_done_onu <= 8'd0;
      rng_snap_state <= RNG_FREE;
      rng_snap_alarm <= 1'b0;
      rng_snap_rate <= 1'b0;
      rng_snap_miss <= 4'd0;
      rng_snap_serial <= 64'd0;
      rng_snap_eqd <= 32'd0;
      rng_count_job_drop <= 1'b0;
      rng_count_responses <= 1'b0;
      rng_count_ranged <= 1'b0;
      rng_count_retry <= 1'b0;
      rng_count_failed <= 1'b0;
      rng_count_corrections <= 1'b0;
      rng_count_stopped <= 1'b0;
      rng_count_lob <= 1'b0;
      rng_count_drift_overflow <= 1'b0;
      rng_count_miss_overflow <= 1'b0;
    end else begin
      rng_res_ready <= rng_job_active && rng_phase == PH_EX2 && rng_job == JOB_DISCOVERY;
      rng_cmd_taken <= rng_job_active && rng_phase == PH_EX2 && rng_job == JOB_COMMAND;
      rng_snap_done <= rng_job_active && rng_phase == PH_EX2 && rng_job == JOB_SNAPSHOT;
      rng_snap_done_onu <= rng_job_onu;
      rng_snap_state <= rng_job_state;
      rng_snap_alarm <= rng_alarm[rng_job_onu[ONU_ADDR_W-1:0]];
      if (rng_job_state == RNG_FREE) begin
        rng_snap_rate <= 1'b0;
        rng_snap_miss <= 4'd0;
        rng_snap_serial <= 64'd0;
        rng_snap_eqd <= 32'd0;
      end else begin
        rng_snap_rate <= rng_entry[RNG_E_RATE];
        rng_snap_miss <= rng_e_miss;
        rng_snap_serial <= rng_e_serial;
        rng_snap_eqd <= rng_e_eqd;
      end
      rng_count_job_drop <= rng_phase == PH_WRITE && rng_w_job_drop;
      rng_count_responses <= rng_phase == PH_WRITE && rng_w_responses;
      rng_count_ranged <= rng_phase == PH_WRITE && rng_w_ranged;
      rng_count_retry <= rng_phase == PH_WRITE && rng_w_retry;
      rng_count_failed <= rng_phase == PH_WRITE && rng_w_failed;
      rng_count_corrections <= rng_phase == PH_WRITE && rng_w_corrected;
      rng_count_stopped <= rng_phase == PH_WRITE && rng_w_stopped;
      rng_count_lob <= rng_phase == PH_WRITE && rng_w_lob;
      rng_count_drift_overflow <= rng_drift_in && !rng_drift_ready;
      rng_count_miss_overflow <= rng_miss_in && !rng_miss_ready;
    end
  end

  // ranging context
  assign rng_range_req = (rng_ctx == CTX_REQUEST);
  assign rng_range_onu = rng_ctx_onu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_ctx <= CTX_IDLE;
      rng_ctx_onu <= 8'd0;
      rng_range_rate <= 1'b0;
      rng_ctx_timer <= 8'd0;
      rng_ctx_retries <= {RNG_RETRIES_W{1'b0}};
      rng_ctx_abort <= 1'b0;
    end else if (rng_job_active && rng_phase == PH_WRITE && (rng_w_ctx_we || rng_w_ctx_abort)) begin
      if (rng_w_ctx_abort) begin
        if (rng_ctx == CTX_REQUEST) begin
          rng_ctx_abort <= 1'b1;
        end else begin
          rng_ctx <= CTX_IDLE;
        end
      end else begin
        rng_ctx <= rng_w_ctx;
        rng_ctx_onu <= rng_w_onu;
        if (rng_job == JOB_ASSIGN) begin
          rng_range_rate <= rng_entry[RNG_E_RATE];
        end
        rng_ctx_timer <= {4'd0, rng_delay};
        if (rng_job == JOB_ASSIGN) begin
          rng_ctx_retries <= {RNG_RETRIES_W{1'b0}};
        end else if (rng_w_retry) begin
          rng_ctx_retries <= rng_ctx_retries + 1'b1;
        end
      end
    end else if (rng_enable) begin
      case (rng_ctx)
        CTX_DELAY: begin
          if (rng_ctx_timer == 8'd0) begin
            rng_ctx <= CTX_REQUEST;
          end else if (rng_frame_tick) begin
            rng_ctx_timer <= rng_ctx_timer - 1'b1;
          end
        end
        CTX_REQUEST: begin
          if (bwa_range_ack) begin
            rng_ctx <= rng_ctx_abort ? CTX_IDLE : CTX_WAIT;
            rng_ctx_abort <= 1'b0;
            rng_ctx_timer <= rng_timeout;
          end
        end
        CTX_WAIT: begin
          if (rng_ctx_timer == 8'd0) begin
            rng_ctx <= CTX_TIMEOUT;
          end else if (rng_frame_tick) begin
            rng_ctx_timer <= rng_ctx_timer - 1'b1;
          end
        end
        default: ;
      endcase
    end else if (rng_ctx == CTX_REQUEST && bwa_range_ack) begin
      rng_ctx <= rng_ctx_abort ? CTX_IDLE : CTX_WAIT;
      rng_ctx_abort <= 1'b0;
      rng_ctx_timer <= rng_timeout;
    end
  end

  // The message engine keeps only a few broadcasts between two sweeps, so
  // at most two assign messages are handed over per frame.
  assign rng_assign_room = (rng_assign_count < RNG_ASSIGNS_PER_FRAME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_assign_count <= 2'd0;
    end else if (rng_frame_tick) begin
      rng_assign_count <= 2'd0;
    end else if (rng_dq_push) begin
      rng_assign_count <= rng_assign_count + 1'b1;
    end
  end

  // frame count, sweep and quiet windows
  assign rng_quiet_units = rng_quiet_length;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_frame_count <= {RNG_STAMP_W{1'b0}};
      rng_sweep_due   <= 1'b0;
      rng_sweep_onu   <= 8'd0;
      rng_quiet_count <= {RNG_PERIOD_W{1'b0}};
      rng_quiet_due   <= 1'b0;
      rng_quiet_wait  <= 1'b0;
      rng_quiet_lead  <= 2'd0;
      rng_quiet_req   <= 1'b0;
      rng_quiet_rate  <= 1'b0;
      rng_quiet_next  <= 1'b0;
      rng_count_quiet <= 1'b0;
    end else begin
      rng_count_quiet <= rng_quiet_req && bwa_quiet_ack;
      if (rng_frame_tick) begin
        rng_frame_count <= rng_frame_count + 1'b1;
      end

      if (rng_start && rng_select == JOB_SWEEP) begin
        rng_sweep_due <= 1'b0;
      end else if (rng_frame_tick && rng_enable) begin
        rng_sweep_due <= 1'b1;
      end
      if (rng_job_active && rng_phase == PH_WRITE && rng_job == JOB_SWEEP) begin
        rng_sweep_onu <= (rng_sweep_onu == ONU_LAST) ? 8'd0 : rng_sweep_onu + 1'b1;
      end

      if (!(rng_enable && rng_discovery)) begin
        rng_quiet_count <= {RNG_PERIOD_W{1'b0}};
      end else if (rng_frame_tick) begin
        if (rng_quiet_count == {RNG_PERIOD_W{1'b0}}) begin
          rng_quiet_count <= ((rng_quiet_period < RNG_PERIOD_MIN) ? RNG_PERIOD_MIN : rng_quiet_period) - 1'b1;
          if (!rng_quiet_req && !rng_quiet_wait && !(rng_job_active && rng_job == JOB_QUIET)) begin
            rng_quiet_due <= 1'b1;
          end
        end else begin
          rng_quiet_count <= rng_quiet_count - 1'b1;
        end
      end
      if (rng_start && rng_select == JOB_QUIET) begin
        rng_quiet_due <= 1'b0;
      end

      // The request waits three frame syncs after the parameters message, so
      // that the message is on the line ahead of the window's first map.
      if (rng_job_active && rng_phase == PH_WRITE && rng_w_quiet) begin
        rng_quiet_wait <= 1'b1;
        rng_quiet_lead <= RNG_QUIET_LEAD;
      end else if (!(rng_enable && rng_discovery)) begin
        rng_quiet_wait <= 1'b0;
      end else if (rng_quiet_wait && rng_frame_tick) begin
        rng_quiet_lead <= rng_quiet_lead - 1'b1;
        if (rng_quiet_lead == 2'd1) begin
          rng_quiet_wait <= 1'b0;
          rng_quiet_req  <= 1'b1;
          rng_quiet_rate <= rng_quiet_mode[1] ? rng_quiet_next : rng_quiet_mode[0];
          rng_quiet_next <= rng_quiet_mode[1] && !rng_quiet_next;
        end
      end
      if (bwa_quiet_ack) begin
        rng_quiet_req <= 1'b0;
      end
    end
  end

  // output levels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_onu_active <= {ONU_COUNT{1'b1}};
      rng_onu_down   <= {ONU_COUNT{1'b0}};
      rng_lob_alarm  <= 1'b0;
    end else begin
      for (i = 0; i < ONU_COUNT; i = i + 1) begin
        rng_onu_active[i] <= !rng_enable || (rng_state[i*RNG_STATE_W+:RNG_STATE_W] == RNG_OPERATION);
        rng_onu_down[i] <= rng_enable && (rng_state[i*RNG_STATE_W+:RNG_STATE_W] == RNG_LOST ||
            rng_state[i*RNG_STATE_W+:RNG_STATE_W] == RNG_DISABLED);
      end
      rng_lob_alarm <= |rng_alarm;
    end
  end

endmodule
