// Ranging and activation: discovery, round-trip time, equalization delay,
// drift tracking and the ONU state machine. The discovery pipeline turns
// responses into delays, and the sequencer in cw_rng_ctl carries out every
// change of the ONU table one job at a time.
module cw_rng #(
    parameter ONU_COUNT = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [          1:0] cfg_teqd,
    input  wire                 dsf_sync,
    input  wire                 bwa_desc_valid,
    input  wire                 bwa_desc_ready,
    input  wire [         80:0] bwa_desc_data,
    output wire                 rng_quiet_req,
    output wire [         17:0] rng_quiet_units,
    output wire                 rng_quiet_rate,
    input  wire                 bwa_quiet_ack,
    input  wire [         15:0] bwa_quiet_frame,
    input  wire [         16:0] bwa_quiet_start,
    output wire                 rng_range_req,
    output wire [          7:0] rng_range_onu,
    output wire                 rng_range_rate,
    input  wire                 bwa_range_ack,
    output wire [ONU_COUNT-1:0] rng_onu_active,
    output wire [ONU_COUNT-1:0] rng_onu_down,
    input  wire                 usa_drift_valid,
    input  wire [          7:0] usa_drift_onu,
    input  wire [         15:0] usa_drift_offset,
    input  wire                 usa_cw_valid,
    input  wire                 usa_cw_sop,
    input  wire [         55:0] usa_cw_tag,
    input  wire                 usd_disc_valid,
    input  wire [         15:0] usd_disc_seq,
    input  wire [         23:0] usd_disc_position,
    input  wire [         63:0] usd_disc_serial,
    input  wire [         31:0] usd_disc_delay,
    input  wire                 usd_disc_rate,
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
    output wire                 rng_lob_alarm,
    input  wire                 rng_cfg_req,
    input  wire                 rng_cfg_write,
    input  wire [         19:0] rng_cfg_addr,
    input  wire [         31:0] rng_cfg_wdata,
    output wire                 rng_cfg_ack,
    output wire [         31:0] rng_cfg_rdata,
    output wire                 rng_cfg_error,
    output wire                 rng_init_done
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_rng.vh"


  wire        rng_enable;
  wire        rng_discovery;
  wire [15:0] rng_quiet_period;
  wire [ 1:0] rng_quiet_mode;
  wire [17:0] rng_quiet_length;
  wire [15:0] rng_threshold1;
  wire [15:0] rng_threshold2;
  wire [ 3:0] rng_hold;
  wire [ 7:0] rng_timeout;
  wire [ 3:0] rng_retries;
  wire [ 3:0] rng_delay;
  wire [ 3:0] rng_lob_count;
  wire        rng_cmd_valid;
  wire [ 7:0] rng_cmd_onu;
  wire [ 1:0] rng_cmd_op;
  wire        rng_cmd_taken;
  wire        rng_snap_req;
  wire [ 7:0] rng_snap_onu;
  wire        rng_snap_done;
  wire [ 7:0] rng_snap_done_onu;
  wire [ 2:0] rng_snap_state;
  wire        rng_snap_alarm;
  wire        rng_snap_rate;
  wire [ 3:0] rng_snap_miss;
  wire [63:0] rng_snap_serial;
  wire [31:0] rng_snap_eqd;
  wire        rng_res_valid;
  wire        rng_res_ready;
  wire [63:0] rng_res_serial;
  wire        rng_res_rate;
  wire [31:0] rng_res_eqd;
  wire        rng_count_full;
  wire        rng_count_stale;
  wire        rng_count_range_error;
  wire        rng_count_job_drop;
  wire        rng_count_responses;
  wire        rng_count_ranged;
  wire        rng_count_retry;
  wire        rng_count_failed;
  wire        rng_count_corrections;
  wire        rng_count_stopped;
  wire        rng_count_lob;
  wire        rng_count_quiet;
  wire        rng_count_known;
  wire        rng_count_drift_overflow;
  wire        rng_count_miss_overflow;
  reg         rng_miss_valid;
  reg  [ 7:0] rng_miss_onu;
  reg         rng_drift_valid;
  reg  [ 7:0] rng_drift_onu;
  reg  [15:0] rng_drift_offset;
  reg         rng_tick;

  // events from the aligner, registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_miss_valid <= 1'b0;
      rng_miss_onu <= 8'd0;
      rng_drift_valid <= 1'b0;
      rng_drift_onu <= 8'd0;
      rng_drift_offset <= 16'd0;
      rng_tick <= 1'b0;
    end else begin
      rng_miss_valid <= usa_cw_valid && usa_cw_sop && usa_cw_tag[CW_TAG_EMPTY] && usa_cw_tag[CW_TAG_FIRST] &&
          (usa_cw_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] == CW_STATUS_MISSING);
      rng_miss_onu <= usa_cw_tag[CW_TAG_ONU_LO+:CW_ONU_W];
      rng_drift_valid <= usa_drift_valid;
      rng_drift_onu <= usa_drift_onu;
      rng_drift_offset <= usa_drift_offset;
      rng_tick <= dsf_sync;
    end
  end

  cw_rng_regs #(
      .ONU_COUNT(ONU_COUNT)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_teqd                (cfg_teqd),
      .rng_cfg_req             (rng_cfg_req),
      .rng_cfg_write           (rng_cfg_write),
      .rng_cfg_addr            (rng_cfg_addr),
      .rng_cfg_wdata           (rng_cfg_wdata),
      .rng_cfg_ack             (rng_cfg_ack),
      .rng_cfg_rdata           (rng_cfg_rdata),
      .rng_cfg_error           (rng_cfg_error),
      .rng_enable              (rng_enable),
      .rng_discovery           (rng_discovery),
      .rng_quiet_period        (rng_quiet_period),
      .rng_quiet_mode          (rng_quiet_mode),
      .rng_quiet_length        (rng_quiet_length),
      .rng_threshold1          (rng_threshold1),
      .rng_threshold2          (rng_threshold2),
      .rng_hold                (rng_hold),
      .rng_timeout             (rng_timeout),
      .rng_retries             (rng_retries),
      .rng_delay               (rng_delay),
      .rng_lob_count           (rng_lob_count),
      .rng_cmd_valid           (rng_cmd_valid),
      .rng_cmd_onu             (rng_cmd_onu),
      .rng_cmd_op              (rng_cmd_op),
      .rng_cmd_taken           (rng_cmd_taken),
      .rng_snap_req            (rng_snap_req),
      .rng_snap_onu            (rng_snap_onu),
      .rng_snap_done           (rng_snap_done),
      .rng_snap_done_onu       (rng_snap_done_onu),
      .rng_snap_state          (rng_snap_state),
      .rng_snap_alarm          (rng_snap_alarm),
      .rng_snap_rate           (rng_snap_rate),
      .rng_snap_miss           (rng_snap_miss),
      .rng_snap_serial         (rng_snap_serial),
      .rng_snap_eqd            (rng_snap_eqd),
      .rng_count_responses     (rng_count_responses),
      .rng_count_full          (rng_count_full),
      .rng_count_stale         (rng_count_stale),
      .rng_count_job_drop      (rng_count_job_drop),
      .rng_count_range_error   (rng_count_range_error),
      .rng_count_ranged        (rng_count_ranged),
      .rng_count_retry         (rng_count_retry),
      .rng_count_failed        (rng_count_failed),
      .rng_count_corrections   (rng_count_corrections),
      .rng_count_stopped       (rng_count_stopped),
      .rng_count_lob           (rng_count_lob),
      .rng_count_quiet         (rng_count_quiet),
      .rng_count_known         (rng_count_known),
      .rng_count_drift_overflow(rng_count_drift_overflow),
      .rng_count_miss_overflow (rng_count_miss_overflow)
  );

  cw_rng_disc u_disc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rng_enable           (rng_enable),
      .cfg_teqd             (cfg_teqd),
      .bwa_desc_valid       (bwa_desc_valid),
      .bwa_desc_ready       (bwa_desc_ready),
      .bwa_desc_data        (bwa_desc_data),
      .bwa_quiet_ack        (bwa_quiet_ack),
      .bwa_quiet_frame      (bwa_quiet_frame),
      .bwa_quiet_start      (bwa_quiet_start),
      .usd_disc_valid       (usd_disc_valid),
      .usd_disc_seq         (usd_disc_seq),
      .usd_disc_position    (usd_disc_position),
      .usd_disc_serial      (usd_disc_serial),
      .usd_disc_delay       (usd_disc_delay),
      .usd_disc_rate        (usd_disc_rate),
      .rng_res_valid        (rng_res_valid),
      .rng_res_ready        (rng_res_ready),
      .rng_res_serial       (rng_res_serial),
      .rng_res_rate         (rng_res_rate),
      .rng_res_eqd          (rng_res_eqd),
      .rng_count_full       (rng_count_full),
      .rng_count_stale      (rng_count_stale),
      .rng_count_range_error(rng_count_range_error),
      .rng_init_done        (rng_init_done)
  );

  cw_rng_ctl #(
      .ONU_COUNT(ONU_COUNT)
  ) u_ctl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rng_enable              (rng_enable),
      .rng_discovery           (rng_discovery),
      .rng_quiet_period        (rng_quiet_period),
      .rng_quiet_mode          (rng_quiet_mode),
      .rng_quiet_length        (rng_quiet_length),
      .rng_threshold1          (rng_threshold1),
      .rng_threshold2          (rng_threshold2),
      .rng_hold                (rng_hold),
      .rng_timeout             (rng_timeout),
      .rng_retries             (rng_retries),
      .rng_delay               (rng_delay),
      .rng_lob_count           (rng_lob_count),
      .cfg_teqd                (cfg_teqd),
      .rng_frame_tick          (rng_tick),
      .rng_drift_valid         (rng_drift_valid),
      .rng_drift_onu           (rng_drift_onu),
      .rng_drift_offset        (rng_drift_offset),
      .rng_miss_valid          (rng_miss_valid),
      .rng_miss_onu            (rng_miss_onu),
      .rng_res_valid           (rng_res_valid),
      .rng_res_ready           (rng_res_ready),
      .rng_res_serial          (rng_res_serial),
      .rng_res_rate            (rng_res_rate),
      .rng_res_eqd             (rng_res_eqd),
      .rng_cmd_valid           (rng_cmd_valid),
      .rng_cmd_onu             (rng_cmd_onu),
      .rng_cmd_op              (rng_cmd_op),
      .rng_cmd_taken           (rng_cmd_taken),
      .rng_snap_req            (rng_snap_req),
      .rng_snap_onu            (rng_snap_onu),
      .rng_snap_done           (rng_snap_done),
      .rng_snap_done_onu       (rng_snap_done_onu),
      .rng_snap_state          (rng_snap_state),
      .rng_snap_alarm          (rng_snap_alarm),
      .rng_snap_rate           (rng_snap_rate),
      .rng_snap_miss           (rng_snap_miss),
      .rng_snap_serial         (rng_snap_serial),
      .rng_snap_eqd            (rng_snap_eqd),
      .rng_quiet_req           (rng_quiet_req),
      .rng_quiet_units         (rng_quiet_units),
      .rng_quiet_rate          (rng_quiet_rate),
      .bwa_quiet_ack           (bwa_quiet_ack),
      .rng_range_req           (rng_range_req),
      .rng_range_onu           (rng_range_onu),
      .rng_range_rate          (rng_range_rate),
      .bwa_range_ack           (bwa_range_ack),
      .rng_msg_valid           (rng_msg_valid),
      .rng_msg_ready           (rng_msg_ready),
      .rng_msg_onu             (rng_msg_onu),
      .rng_msg_type            (rng_msg_type),
      .rng_msg_payload         (rng_msg_payload),
      .msg_rng_valid           (msg_rng_valid),
      .msg_rng_kind            (msg_rng_kind),
      .msg_rng_onu             (msg_rng_onu),
      .msg_rng_event           (msg_rng_event),
      .msg_rng_age             (msg_rng_age),
      .rng_onu_active          (rng_onu_active),
      .rng_onu_down            (rng_onu_down),
      .rng_lob_alarm           (rng_lob_alarm),
      .rng_count_job_drop      (rng_count_job_drop),
      .rng_count_responses     (rng_count_responses),
      .rng_count_ranged        (rng_count_ranged),
      .rng_count_retry         (rng_count_retry),
      .rng_count_failed        (rng_count_failed),
      .rng_count_corrections   (rng_count_corrections),
      .rng_count_stopped       (rng_count_stopped),
      .rng_count_lob           (rng_count_lob),
      .rng_count_quiet         (rng_count_quiet),
      .rng_count_known         (rng_count_known),
      .rng_count_drift_overflow(rng_count_drift_overflow),
      .rng_count_miss_overflow (rng_count_miss_overflow)
  );

endmodule
