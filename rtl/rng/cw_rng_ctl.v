// ONU table and the job sequencer that owns it. Commands, arrival offsets,
// missing bursts, the message engine's events about delay messages,
// snapshots, the ranging context, new discoveries, the lost ONU sweep and
// quiet window requests each become a job. One job runs at a time through
// read, three compute stages and write, so the table never sees two updates
// at once, and every job sends at most one message through a four-entry
// queue.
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
    output wire                 rng_quiet_req,
    output wire                 rng_quiet_rate,
    output wire [         17:0] rng_quiet_units,
    input  wire                 bwa_quiet_ack,
    output wire                 rng_range_req,
    output wire [          7:0] rng_range_onu,
    output wire                 rng_range_rate,
    input  wire                 bwa_range_ack,
    output wire                 rng_msg_valid,
    input  wire                 rng_msg_ready,
    output wire [          7:0] rng_msg_onu,
    output wire [          7:0] rng_msg_type,
    output wire [         95:0] rng_msg_payload,
    input  wire                 msg_rng_valid,
    input  wire                 msg_rng_kind,
    input  wire [          7:0] msg_rng_onu,
    input  wire [          1:0] msg_rng_event,
    input  wire [          3:0] msg_rng_age,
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
    output wire                 rng_count_quiet,
    output reg                  rng_count_known,
    output reg                  rng_count_drift_overflow,
    output reg                  rng_count_miss_overflow
);

  `include "cw_params.vh"
  `include "cw_rng.vh"

  localparam ONU_ADDR_W = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;
  localparam [4:0] DELAYS_MAX = RNG_DELAYS_MAX[4:0];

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
  localparam [JOB_W-1:0] JOB_EVENT = 4'd9;

  // job phases
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_READ = 3'd0;
  localparam [PHASE_W-1:0] PH_DATA = 3'd1;
  localparam [PHASE_W-1:0] PH_EX1 = 3'd2;
  localparam [PHASE_W-1:0] PH_EX2 = 3'd3;
  localparam [PHASE_W-1:0] PH_EX3 = 3'd4;
  localparam [PHASE_W-1:0] PH_WRITE = 3'd5;
  localparam [PHASE_W-1:0] PH_GAP = 3'd6;

  // decision fields, in the order they are registered for the write
  localparam W_BITS = 30;

  // ONU state in flops
  reg        [ONU_COUNT*RNG_STATE_W-1:0] rng_state;
  reg        [            ONU_COUNT-1:0] rng_alarm;
  reg        [            ONU_COUNT-1:0] rng_aged;
  reg        [            ONU_COUNT-1:0] rng_delay_out;
  reg        [                      4:0] rng_delay_count;
  wire       [            ONU_COUNT-1:0] rng_free;

  // searches
  wire                                   rng_free_valid;
  wire       [                      7:0] rng_free_id;
  wire                                   rng_cand_valid;
  wire       [                      7:0] rng_cand_id;
  wire                                   rng_look_ready;

  // queues
  wire                                   rng_drift_ready;
  wire                                   rng_drift_head_valid;
  wire       [                     23:0] rng_drift_head;
  wire                                   rng_miss_ready;
  wire                                   rng_miss_head_valid;
  wire       [                      7:0] rng_miss_head;
  wire                                   rng_dq_ready;
  wire                                   rng_dq_head_valid;
  wire       [                      7:0] rng_dq_head;
  wire       [          RNG_EVENT_W-1:0] rng_ev_head;
  wire                                   rng_ev_ok;
  wire                                   rng_drift_in;
  wire                                   rng_miss_in;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                   rng_ev_head_valid;
  wire                                   rng_ev_in;
  wire                                   rng_mq_ready;
  wire                                   rng_ev_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // message queue; room for a job's messages is checked before it starts
  wire       [                      2:0] rng_mq_count;
  wire                                   rng_mq_push;
  wire       [            RNG_MSG_W-1:0] rng_mq_push_data;
  wire                                   rng_msg_room;
  wire                                   rng_also_push;
  wire                                   rng_deact_push;

  // IDs whose deactivate has not gone out yet
  reg        [            ONU_COUNT-1:0] rng_deact_out;

  // sequencer
  reg                                    rng_job_active;
  reg        [              PHASE_W-1:0] rng_phase;
  reg        [                JOB_W-1:0] rng_job;
  reg        [                      7:0] rng_job_onu;
  reg signed [                     15:0] rng_job_offset;
  reg        [                      1:0] rng_job_event;
  reg        [                      3:0] rng_job_age;
  reg                                    rng_job_cand;
  reg        [          RNG_STATE_W-1:0] rng_job_state;
  reg                                    rng_job_aged;
  reg                                    rng_job_delay_out;
  reg                                    rng_job_deact_out;
  reg        [          RNG_ENTRY_W-1:0] rng_entry;
  wire       [          RNG_ENTRY_W-1:0] rng_ram_rdata;
  wire                                   rng_any;
  wire                                   rng_start;
  reg        [                JOB_W-1:0] rng_select;
  reg        [                      7:0] rng_select_onu;
  reg signed [                     15:0] rng_select_offset;
  wire                                   rng_can_start;
  wire                                   rng_assign_ok;
  wire                                   rng_discovery_ok;
  wire                                   rng_discovery_wait;
  wire                                   rng_write;

  // compute stages 1 and 2
  wire       [            RNG_ACC_W-1:0] rng_x1_acc;
  wire       [            RNG_RTT_W-1:0] rng_x1_eqd_less_offset;
  wire                                   rng_x1_hold_active;
  wire                                   rng_x1_offset_small;
  wire       [           RNG_MISS_W-1:0] rng_x1_miss;
  wire                                   rng_x1_lob;
  wire                                   rng_x1_serial_eq;
  wire       [            RNG_EQD_W-1:0] rng_x2_eqd_corrected;
  wire                                   rng_x2_over1;
  wire                                   rng_x2_over2;
  wire                                   rng_x2_stop;

  // decision and its registered copy
  wire       [          RNG_ENTRY_W-1:0] rng_n_entry;
  wire       [                      7:0] rng_n_onu;
  wire       [          RNG_STATE_W-1:0] rng_n_state;
  wire       [            RNG_MSG_W-1:0] rng_n_msg_data;
  wire       [            RNG_CTX_W-1:0] rng_n_ctx;
  wire       [                      7:0] rng_n_ctx_ack_frame;
  wire                                   rng_n_resend;
  reg                                    rng_w_resend;
  wire                                   rng_n_stale;
  reg                                    rng_w_stale;
  wire                                   rng_n_also;
  reg                                    rng_w_also;
  reg        [                      3:0] rng_ctx_stale;
  wire       [               W_BITS-1:0] rng_n_bits;
  reg        [          RNG_ENTRY_W-1:0] rng_w_entry;
  reg        [                      7:0] rng_w_onu;
  reg        [          RNG_STATE_W-1:0] rng_w_state;
  reg        [            RNG_MSG_W-1:0] rng_w_msg_data;
  reg        [            RNG_CTX_W-1:0] rng_w_ctx;
  reg        [                      7:0] rng_w_ctx_ack_frame;
  reg        [               W_BITS-1:0] rng_w_bits;

  // context and frame-counted work
  wire       [            RNG_CTX_W-1:0] rng_ctx;
  wire       [                      7:0] rng_ctx_onu;
  wire       [                      3:0] rng_ctx_retries;
  wire                                   rng_ctx_acked;
  wire       [                      7:0] rng_ctx_last_sent;
  wire       [                      7:0] rng_ctx_asked;
  wire                                   rng_ctx_held;
  wire                                   rng_ctx_resend;
  wire       [                     15:0] rng_ctx_offset;
  wire       [          RNG_STAMP_W-1:0] rng_frame_count;
  wire                                   rng_sweep_due;
  wire       [                      7:0] rng_sweep_onu;
  wire                                   rng_quiet_due;
  wire                                   rng_assign_room;

  // entry fields
  wire       [         RNG_SERIAL_W-1:0] rng_e_serial;
  wire       [            RNG_EQD_W-1:0] rng_e_eqd;
  wire       [           RNG_MISS_W-1:0] rng_e_miss;

  integer                                i;

  // decision flags by name
  wire rng_w_entry_we, rng_w_state_we, rng_w_alarm_we, rng_w_alarm, rng_w_aged_we, rng_w_aged, rng_w_msg, rng_w_delay;
  wire rng_w_delay_clear, rng_w_ctx_set, rng_w_ctx_start, rng_w_ctx_new_delay, rng_w_ctx_abort, rng_w_retry;
  wire rng_w_ctx_store, rng_w_ctx_ack, rng_w_dq_push, rng_w_quiet, rng_w_assign, rng_w_take, rng_w_check, rng_w_fold;
  wire rng_w_ranged, rng_w_failed, rng_w_corrected, rng_w_stopped, rng_w_lob, rng_w_responses, rng_w_job_drop, rng_w_known;

  assign {rng_w_entry_we, rng_w_state_we, rng_w_alarm_we, rng_w_alarm, rng_w_aged_we, rng_w_aged, rng_w_msg, rng_w_delay,
          rng_w_delay_clear, rng_w_ctx_set, rng_w_ctx_start, rng_w_ctx_new_delay, rng_w_ctx_abort, rng_w_retry,
          rng_w_ctx_store, rng_w_ctx_ack, rng_w_dq_push, rng_w_quiet, rng_w_assign, rng_w_take, rng_w_check, rng_w_fold,
          rng_w_ranged, rng_w_failed, rng_w_corrected, rng_w_stopped, rng_w_lob, rng_w_responses, rng_w_job_drop, rng_w_known} =
      rng_w_bits;

  // free vector
  genvar g;
  generate
    for (g = 0; g < ONU_COUNT; g = g + 1) begin : g_free
      assign rng_free[g] = (rng_state[g*RNG_STATE_W+:RNG_STATE_W] == RNG_FREE);
    end
  endgenerate

  cw_rng_look #(
      .ONU_COUNT(ONU_COUNT)
  ) u_look (
      .clk            (clk),
      .rst_n          (rst_n),
      .rng_free       (rng_free),
      .rng_held       (rng_deact_out),
      .rng_res_valid  (rng_res_valid),
      .rng_res_serial (rng_res_serial),
      .rng_res_done   (rng_res_ready),
      .rng_table_write(rng_write && rng_w_state_we),
      .rng_fold_write (rng_write && rng_w_fold),
      .rng_fold_onu   (rng_w_onu),
      .rng_check_write(rng_write && rng_w_check),
      .rng_check_onu  (rng_w_onu),
      .rng_free_valid (rng_free_valid),
      .rng_free_id    (rng_free_id),
      .rng_cand_valid (rng_cand_valid),
      .rng_cand_id    (rng_cand_id),
      .rng_look_ready (rng_look_ready)
  );

  // queues
  cw_rng_queues #(
      .ONU_COUNT(ONU_COUNT)
  ) u_queues (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rng_enable          (rng_enable),
      .rng_frame_tick      (rng_frame_tick),
      .rng_drift_valid     (rng_drift_valid),
      .rng_drift_onu       (rng_drift_onu),
      .rng_drift_offset    (rng_drift_offset),
      .rng_miss_valid      (rng_miss_valid),
      .rng_miss_onu        (rng_miss_onu),
      .rng_drift_pop       (rng_start && rng_select == JOB_OFFSET),
      .rng_miss_pop        (rng_start && rng_select == JOB_MISS),
      .rng_dq_push         (rng_write && rng_w_dq_push),
      .rng_dq_push_onu     (rng_w_onu),
      .rng_dq_pop          (rng_start && rng_select == JOB_ASSIGN),
      .msg_rng_valid       (msg_rng_valid),
      .msg_rng_kind        (msg_rng_kind),
      .msg_rng_onu         (msg_rng_onu),
      .msg_rng_event       (msg_rng_event),
      .msg_rng_age         (msg_rng_age),
      .rng_ev_pop          (rng_start && rng_select == JOB_EVENT),
      .rng_mq_push         (rng_mq_push),
      .rng_mq_push_data    (rng_mq_push_data),
      .rng_msg_ready       (rng_msg_ready),
      .rng_drift_in        (rng_drift_in),
      .rng_drift_ready     (rng_drift_ready),
      .rng_drift_head_valid(rng_drift_head_valid),
      .rng_drift_head      (rng_drift_head),
      .rng_miss_in         (rng_miss_in),
      .rng_miss_ready      (rng_miss_ready),
      .rng_miss_head_valid (rng_miss_head_valid),
      .rng_miss_head       (rng_miss_head),
      .rng_dq_ready        (rng_dq_ready),
      .rng_dq_head_valid   (rng_dq_head_valid),
      .rng_dq_head         (rng_dq_head),
      .rng_ev_in           (rng_ev_in),
      .rng_ev_ready        (rng_ev_ready),
      .rng_ev_head_valid   (rng_ev_head_valid),
      .rng_ev_head         (rng_ev_head),
      .rng_ev_ok           (rng_ev_ok),
      .rng_mq_ready        (rng_mq_ready),
      .rng_mq_count        (rng_mq_count),
      .rng_msg_valid       (rng_msg_valid),
      .rng_msg_onu         (rng_msg_onu),
      .rng_msg_type        (rng_msg_type),
      .rng_msg_payload     (rng_msg_payload)
  );

  // A disable command also sends the ONU a deactivate, right behind the
  // disable in the gap cycle, so its job needs room for two messages.
  assign rng_mq_push = (rng_write && rng_w_msg) || rng_also_push;
  assign rng_mq_push_data = rng_also_push ? {rng_w_onu, RNG_MSG_DEACTIVATE, {RNG_PAYLOAD_W{1'b0}}} :
      rng_w_msg_data;
  assign rng_also_push = rng_job_active && rng_phase == PH_GAP && rng_w_also;
  assign rng_msg_room = (rng_enable && rng_cmd_valid) ? (rng_mq_count <= 3'd2) : (rng_mq_count <= 3'd3);

  // job selection, highest priority first
  // A new context waits until no older delay of its ONU is out, and a
  // response waits for the look-up to settle.
  assign rng_assign_ok = rng_ctx == RNG_CTX_IDLE && rng_dq_head_valid &&
      !rng_delay_out[rng_dq_head[ONU_ADDR_W-1:0]] && (rng_delay_count < DELAYS_MAX);
  assign rng_discovery_ok = rng_res_valid && rng_assign_room && rng_look_ready;
  // the jobs below discovery also wait while its look-up settles
  assign rng_discovery_wait = rng_res_valid && rng_assign_room && !rng_look_ready;
  // A snapshot sends nothing, so it alone may start while the message queue is
  // full, which lasts while the message engine waits for a free pool slot.
  assign rng_can_start = !rng_job_active;
  assign rng_any = rng_snap_req || (rng_msg_room && rng_enable && (rng_cmd_valid || rng_drift_head_valid ||
      rng_miss_head_valid || rng_ev_ok || rng_ctx == RNG_CTX_TIMEOUT || rng_assign_ok ||
      rng_discovery_ok || (!rng_discovery_wait && (rng_sweep_due || rng_quiet_due))));
  assign rng_start = rng_can_start && rng_any;

  always @* begin
    rng_select = JOB_SNAPSHOT;
    rng_select_onu = rng_snap_onu;
    rng_select_offset = 16'sd0;
    if (!rng_msg_room) begin
      rng_select = JOB_SNAPSHOT;
    end else if (rng_enable && rng_cmd_valid) begin
      rng_select = JOB_COMMAND;
      rng_select_onu = rng_cmd_onu;
    end else if (rng_enable && rng_drift_head_valid) begin
      rng_select = JOB_OFFSET;
      rng_select_onu = rng_drift_head[23:16];
      rng_select_offset = rng_drift_head[15:0];
    end else if (rng_enable && rng_miss_head_valid) begin
      rng_select = JOB_MISS;
      rng_select_onu = rng_miss_head;
    end else if (rng_enable && rng_ev_ok) begin
      rng_select = JOB_EVENT;
      rng_select_onu = rng_ev_head[RNG_EVENT_W-1-:8];
    end else if (rng_snap_req) begin
      rng_select = JOB_SNAPSHOT;
      rng_select_onu = rng_snap_onu;
    end else if (rng_ctx == RNG_CTX_TIMEOUT) begin
      rng_select = JOB_TIMEOUT;
      rng_select_onu = rng_ctx_onu;
    end else if (rng_assign_ok) begin
      rng_select = JOB_ASSIGN;
      rng_select_onu = rng_dq_head;
    end else if (rng_discovery_ok) begin
      rng_select = JOB_DISCOVERY;
      rng_select_onu = rng_cand_valid ? rng_cand_id : 8'd0;
    end else if (rng_sweep_due) begin
      rng_select = JOB_SWEEP;
      rng_select_onu = rng_sweep_onu;
    end else if (rng_quiet_due) begin
      rng_select = JOB_QUIET;
      rng_select_onu = 8'd0;
    end
  end

  // sequencer phases
  assign rng_write = rng_job_active && rng_phase == PH_WRITE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_job_active <= 1'b0;
      rng_phase <= PH_READ;
      rng_job <= JOB_SNAPSHOT;
      rng_job_onu <= 8'd0;
      rng_job_offset <= 16'sd0;
      rng_job_event <= RNG_EV_SENT;
      rng_job_age <= 4'd0;
      rng_job_cand <= 1'b0;
      rng_job_state <= RNG_FREE;
      rng_job_aged <= 1'b0;
      rng_job_delay_out <= 1'b0;
      rng_job_deact_out <= 1'b0;
      rng_entry <= {RNG_ENTRY_W{1'b0}};
    end else begin
      if (rng_start) begin
        rng_job_active <= 1'b1;
        rng_phase <= PH_READ;
        rng_job <= rng_select;
        rng_job_onu <= rng_select_onu;
        rng_job_offset <= rng_select_offset;
        rng_job_event <= rng_ev_head[5:4];
        rng_job_age <= rng_ev_head[3:0];
        rng_job_cand <= rng_cand_valid;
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
        rng_job_delay_out <= rng_delay_out[rng_job_onu[ONU_ADDR_W-1:0]];
        rng_job_deact_out <= rng_deact_out[rng_job_onu[ONU_ADDR_W-1:0]];
      end
    end
  end

  // ONU table
  cw_ram_sp #(
      .WIDTH(RNG_ENTRY_W),
      .DEPTH(ONU_COUNT)
  ) u_table (
      .clk(clk),
      .ram_en((rng_job_active && rng_phase == PH_READ) || (rng_write && rng_w_entry_we)),
      .ram_write(rng_phase == PH_WRITE),
      .ram_addr(rng_phase == PH_WRITE ? rng_w_onu[ONU_ADDR_W-1:0] : rng_job_onu[ONU_ADDR_W-1:0]),
      .ram_wdata(rng_w_entry),
      .ram_rdata(rng_ram_rdata)
  );

  assign rng_e_serial = rng_entry[RNG_E_SERIAL_LO+:RNG_SERIAL_W];
  assign rng_e_eqd = rng_entry[RNG_E_EQD_LO+:RNG_EQD_W];
  assign rng_e_miss = rng_entry[RNG_E_MISS_LO+:RNG_MISS_W];

  // compute stages 1 and 2
  cw_rng_filter u_filter (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rng_ex1               (rng_phase == PH_EX1),
      .rng_entry             (rng_entry),
      .rng_job_offset        (rng_job_offset),
      .rng_job_delay_out     (rng_job_delay_out),
      .rng_res_serial        (rng_res_serial),
      .rng_frame_count       (rng_frame_count),
      .rng_threshold1        (rng_threshold1),
      .rng_threshold2        (rng_threshold2),
      .rng_hold              (rng_hold),
      .rng_lob_count         (rng_lob_count),
      .rng_x1_acc            (rng_x1_acc),
      .rng_x1_eqd_less_offset(rng_x1_eqd_less_offset),
      .rng_x1_hold_active    (rng_x1_hold_active),
      .rng_x1_offset_small   (rng_x1_offset_small),
      .rng_x1_miss           (rng_x1_miss),
      .rng_x1_lob            (rng_x1_lob),
      .rng_x1_serial_eq      (rng_x1_serial_eq),
      .rng_x2_eqd_corrected  (rng_x2_eqd_corrected),
      .rng_x2_over1          (rng_x2_over1),
      .rng_x2_over2          (rng_x2_over2),
      .rng_x2_stop           (rng_x2_stop)
  );

  // compute stage 3: decisions
  cw_rng_decide u_decide (
      .rng_job               (rng_job),
      .rng_job_onu           (rng_job_onu),
      .rng_job_state         (rng_job_state),
      .rng_job_aged          (rng_job_aged),
      .rng_job_cand          (rng_job_cand),
      .rng_job_event         (rng_job_event),
      .rng_job_age           (rng_job_age),
      .rng_job_offset        (rng_job_offset),
      .rng_job_delay_out     (rng_job_delay_out),
      .rng_job_deact_out     (rng_job_deact_out),
      .rng_job_stale         ((rng_ctx_stale != 4'd0) && (rng_ctx_onu == rng_job_onu)),
      .rng_entry             (rng_entry),
      .rng_x1_hold_active    (rng_x1_hold_active),
      .rng_x1_offset_small   (rng_x1_offset_small),
      .rng_x1_eqd_less_offset(rng_x1_eqd_less_offset),
      .rng_x1_acc            (rng_x1_acc),
      .rng_x1_miss           (rng_x1_miss),
      .rng_x1_lob            (rng_x1_lob),
      .rng_x1_serial_eq      (rng_x1_serial_eq),
      .rng_x2_eqd_corrected  (rng_x2_eqd_corrected),
      .rng_x2_over1          (rng_x2_over1),
      .rng_x2_over2          (rng_x2_over2),
      .rng_x2_stop           (rng_x2_stop),
      .rng_cmd_op            (rng_cmd_op),
      .rng_ctx               (rng_ctx),
      .rng_ctx_onu           (rng_ctx_onu),
      .rng_ctx_retries       (rng_ctx_retries),
      .rng_ctx_acked         (rng_ctx_acked),
      .rng_ctx_last_sent     (rng_ctx_last_sent),
      .rng_ctx_asked         (rng_ctx_asked),
      .rng_ctx_held          (rng_ctx_held),
      .rng_ctx_offset        (rng_ctx_offset),
      .rng_ctx_resend        (rng_ctx_resend),
      .rng_retries           (rng_retries),
      .rng_delay             (rng_delay),
      .rng_frame_count       (rng_frame_count),
      .cfg_teqd              (cfg_teqd),
      .rng_res_serial        (rng_res_serial),
      .rng_res_rate          (rng_res_rate),
      .rng_res_eqd           (rng_res_eqd),
      .rng_free_valid        (rng_free_valid),
      .rng_free_id           (rng_free_id),
      .rng_dq_ready          (rng_dq_ready),
      .rng_delays_room       (rng_delay_count < DELAYS_MAX - 5'd1),
      .rng_n_entry           (rng_n_entry),
      .rng_n_entry_we        (rng_n_bits[29]),
      .rng_n_onu             (rng_n_onu),
      .rng_n_state_we        (rng_n_bits[28]),
      .rng_n_state           (rng_n_state),
      .rng_n_alarm_we        (rng_n_bits[27]),
      .rng_n_alarm           (rng_n_bits[26]),
      .rng_n_aged_we         (rng_n_bits[25]),
      .rng_n_aged            (rng_n_bits[24]),
      .rng_n_msg             (rng_n_bits[23]),
      .rng_n_msg_data        (rng_n_msg_data),
      .rng_n_delay           (rng_n_bits[22]),
      .rng_n_delay_clear     (rng_n_bits[21]),
      .rng_n_stale_take      (rng_n_stale),
      .rng_n_also            (rng_n_also),
      .rng_n_ctx_set         (rng_n_bits[20]),
      .rng_n_ctx             (rng_n_ctx),
      .rng_n_ctx_start       (rng_n_bits[19]),
      .rng_n_ctx_new_delay   (rng_n_bits[18]),
      .rng_n_ctx_resend      (rng_n_resend),
      .rng_n_ctx_abort       (rng_n_bits[17]),
      .rng_n_retry           (rng_n_bits[16]),
      .rng_n_ctx_store       (rng_n_bits[15]),
      .rng_n_ctx_ack         (rng_n_bits[14]),
      .rng_n_ctx_ack_frame   (rng_n_ctx_ack_frame),
      .rng_n_dq_push         (rng_n_bits[13]),
      .rng_n_quiet           (rng_n_bits[12]),
      .rng_n_assign          (rng_n_bits[11]),
      .rng_n_take            (rng_n_bits[10]),
      .rng_n_check           (rng_n_bits[9]),
      .rng_n_fold            (rng_n_bits[8]),
      .rng_n_ranged          (rng_n_bits[7]),
      .rng_n_failed          (rng_n_bits[6]),
      .rng_n_corrected       (rng_n_bits[5]),
      .rng_n_stopped         (rng_n_bits[4]),
      .rng_n_lob             (rng_n_bits[3]),
      .rng_n_responses       (rng_n_bits[2]),
      .rng_n_job_drop        (rng_n_bits[1]),
      .rng_n_known           (rng_n_bits[0])
  );

  // decisions registered for the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_w_entry <= {RNG_ENTRY_W{1'b0}};
      rng_w_onu <= 8'd0;
      rng_w_state <= RNG_FREE;
      rng_w_msg_data <= {RNG_MSG_W{1'b0}};
      rng_w_ctx <= RNG_CTX_IDLE;
      rng_w_ctx_ack_frame <= 8'd0;
      rng_w_resend <= 1'b0;
      rng_w_stale <= 1'b0;
      rng_w_also <= 1'b0;
      rng_w_bits <= {W_BITS{1'b0}};
    end else if (rng_job_active && rng_phase == PH_EX3) begin
      rng_w_resend <= rng_n_resend;
      rng_w_stale <= rng_n_stale;
      rng_w_also <= rng_n_also;
      rng_w_entry <= rng_n_entry;
      rng_w_onu <= rng_n_onu;
      rng_w_state <= rng_n_state;
      rng_w_msg_data <= rng_n_msg_data;
      rng_w_ctx <= rng_n_ctx;
      rng_w_ctx_ack_frame <= rng_n_ctx_ack_frame;
      rng_w_bits <= rng_n_bits;
    end else if (rng_phase != PH_WRITE) begin
      rng_w_bits <= {W_BITS{1'b0}};
    end
  end

  // per-ONU flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_state <= {(ONU_COUNT * RNG_STATE_W) {1'b0}};
      rng_alarm <= {ONU_COUNT{1'b0}};
      rng_aged  <= {ONU_COUNT{1'b0}};
    end else if (rng_write) begin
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

  // Delay messages out, one bit per ONU. A correction in ranging can replace
  // a delay that is still out; the engine then ends the older one first, and
  // that event is only counted off.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_delay_out   <= {ONU_COUNT{1'b0}};
      rng_delay_count <= 5'd0;
      rng_ctx_stale   <= 4'd0;
    end else if (rng_write) begin
      if (rng_w_delay || rng_w_delay_clear) begin
        rng_delay_out[rng_w_onu[ONU_ADDR_W-1:0]] <= rng_w_delay;
      end
      if (rng_w_delay && !rng_job_delay_out) begin
        rng_delay_count <= rng_delay_count + 1'b1;
      end else if (rng_w_delay_clear && !rng_w_delay) begin
        rng_delay_count <= rng_delay_count - 1'b1;
      end
      if (rng_w_delay && rng_job_delay_out && rng_job != JOB_EVENT) begin
        rng_ctx_stale <= rng_ctx_stale + 1'b1;
      end else if (rng_w_stale) begin
        rng_ctx_stale <= rng_ctx_stale - 1'b1;
      end
    end
  end

  // An ID is not given out again while its deactivate waits, in ranging's
  // queue or in the message engine, because the ONU that held it still
  // answers to it. The engine reports the deactivate's first transmission,
  // or its end without one, and that releases the ID.
  assign rng_deact_push = (rng_write && rng_w_msg && rng_w_msg_data[RNG_PAYLOAD_W+:8] == RNG_MSG_DEACTIVATE) ||
      rng_also_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_deact_out <= {ONU_COUNT{1'b0}};
    end else begin
      if (msg_rng_valid && msg_rng_kind) begin
        rng_deact_out[msg_rng_onu[ONU_ADDR_W-1:0]] <= 1'b0;
      end
      if (rng_deact_push) begin
        rng_deact_out[rng_w_onu[ONU_ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  // handshakes and counters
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
      rng_count_known <= 1'b0;
      rng_count_drift_overflow <= 1'b0;
      rng_count_miss_overflow <= 1'b0;
    end else begin
      rng_res_ready <= rng_write && rng_w_take;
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
      rng_count_job_drop <= rng_write && rng_w_job_drop;
      rng_count_responses <= rng_write && rng_w_responses;
      rng_count_ranged <= rng_write && rng_w_ranged;
      rng_count_retry <= rng_write && rng_w_retry;
      rng_count_failed <= rng_write && rng_w_failed;
      rng_count_corrections <= rng_write && rng_w_corrected;
      rng_count_stopped <= rng_write && rng_w_stopped;
      rng_count_lob <= rng_write && rng_w_lob;
      rng_count_known <= rng_write && rng_w_known;
      rng_count_drift_overflow <= rng_drift_in && !rng_drift_ready;
      rng_count_miss_overflow <= rng_miss_in && !rng_miss_ready;
    end
  end

  // ranging context
  cw_rng_ctx u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rng_enable          (rng_enable),
      .rng_frame_tick      (rng_frame_tick),
      .rng_delay           (rng_delay),
      .rng_timeout         (rng_timeout),
      .rng_frame_count     (rng_frame_count),
      .msg_rng_valid       (msg_rng_valid && !msg_rng_kind),
      .msg_rng_onu         (msg_rng_onu),
      .msg_rng_event       (msg_rng_event),
      .bwa_range_ack       (bwa_range_ack),
      .rng_ctx_write       (rng_write),
      .rng_ctx_set         (rng_w_ctx_set),
      .rng_ctx_next        (rng_w_ctx),
      .rng_ctx_next_onu    (rng_w_onu),
      .rng_ctx_next_rate   (rng_entry[RNG_E_RATE]),
      .rng_ctx_start       (rng_w_ctx_start),
      .rng_ctx_new_delay   (rng_w_ctx_new_delay),
      .rng_ctx_resend_in   (rng_w_resend),
      .rng_ctx_abort_in    (rng_w_ctx_abort),
      .rng_ctx_retry       (rng_w_retry),
      .rng_ctx_store       (rng_w_ctx_store),
      .rng_ctx_store_offset(rng_job_offset),
      .rng_ctx_ack         (rng_w_ctx_ack),
      .rng_ctx_ack_frame   (rng_w_ctx_ack_frame),
      .rng_ctx             (rng_ctx),
      .rng_ctx_onu         (rng_ctx_onu),
      .rng_range_rate      (rng_range_rate),
      .rng_ctx_retries     (rng_ctx_retries),
      .rng_ctx_acked       (rng_ctx_acked),
      .rng_ctx_last_sent   (rng_ctx_last_sent),
      .rng_ctx_asked       (rng_ctx_asked),
      .rng_ctx_held        (rng_ctx_held),
      .rng_ctx_resend      (rng_ctx_resend),
      .rng_ctx_offset      (rng_ctx_offset),
      .rng_range_req       (rng_range_req),
      .rng_range_onu       (rng_range_onu)
  );

  // frame count, sweep and quiet windows
  cw_rng_quiet #(
      .ONU_COUNT(ONU_COUNT)
  ) u_quiet (
      .clk             (clk),
      .rst_n           (rst_n),
      .rng_enable      (rng_enable),
      .rng_discovery   (rng_discovery),
      .rng_quiet_period(rng_quiet_period),
      .rng_quiet_mode  (rng_quiet_mode),
      .rng_quiet_length(rng_quiet_length),
      .rng_frame_tick  (rng_frame_tick),
      .bwa_quiet_ack   (bwa_quiet_ack),
      .rng_sweep_start (rng_start && rng_select == JOB_SWEEP),
      .rng_sweep_done  (rng_write && rng_job == JOB_SWEEP),
      .rng_quiet_start (rng_start && rng_select == JOB_QUIET),
      .rng_quiet_busy  (rng_job_active && rng_job == JOB_QUIET),
      .rng_quiet_sent  (rng_write && rng_w_quiet),
      .rng_assign_sent (rng_write && rng_w_assign),
      .rng_frame_count (rng_frame_count),
      .rng_sweep_due   (rng_sweep_due),
      .rng_sweep_onu   (rng_sweep_onu),
      .rng_quiet_due   (rng_quiet_due),
      .rng_quiet_req   (rng_quiet_req),
      .rng_quiet_rate  (rng_quiet_rate),
      .rng_quiet_units (rng_quiet_units),
      .rng_count_quiet (rng_count_quiet),
      .rng_assign_room (rng_assign_room)
  );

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
