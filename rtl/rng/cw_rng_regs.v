// Ranging registers, command and snapshot handshakes, and counters
module cw_rng_regs #(
    parameter ONU_COUNT = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] cfg_teqd,
    input  wire        rng_cfg_req,
    input  wire        rng_cfg_write,
    // byte lanes are ignored and registers are at most 18 bits wide
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [19:0] rng_cfg_addr,
    input  wire [31:0] rng_cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg         rng_cfg_ack,
    output reg  [31:0] rng_cfg_rdata,
    output reg         rng_cfg_error,
    output wire        rng_enable,
    output reg         rng_discovery,
    output reg  [15:0] rng_quiet_period,
    output reg  [ 1:0] rng_quiet_mode,
    output reg  [17:0] rng_quiet_length,
    output reg  [15:0] rng_threshold1,
    output reg  [15:0] rng_threshold2,
    output reg  [ 3:0] rng_hold,
    output reg  [ 7:0] rng_timeout,
    output reg  [ 3:0] rng_retries,
    output reg  [ 3:0] rng_delay,
    output reg  [ 3:0] rng_lob_count,
    output reg         rng_cmd_valid,
    output reg  [ 7:0] rng_cmd_onu,
    output reg  [ 1:0] rng_cmd_op,
    input  wire        rng_cmd_taken,
    output reg         rng_snap_req,
    output reg  [ 7:0] rng_snap_onu,
    input  wire        rng_snap_done,
    input  wire [ 7:0] rng_snap_done_onu,
    input  wire [ 2:0] rng_snap_state,
    input  wire        rng_snap_alarm,
    input  wire        rng_snap_rate,
    input  wire [ 3:0] rng_snap_miss,
    input  wire [63:0] rng_snap_serial,
    input  wire [31:0] rng_snap_eqd,
    input  wire        rng_count_responses,
    input  wire        rng_count_full,
    input  wire        rng_count_stale,
    input  wire        rng_count_job_drop,
    input  wire        rng_count_range_error,
    input  wire        rng_count_ranged,
    input  wire        rng_count_retry,
    input  wire        rng_count_failed,
    input  wire        rng_count_corrections,
    input  wire        rng_count_stopped,
    input  wire        rng_count_lob,
    input  wire        rng_count_quiet,
    input  wire        rng_count_known,
    input  wire        rng_count_drift_overflow,
    input  wire        rng_count_miss_overflow
);

  `include "cw_params.vh"
  `include "cw_rng.vh"

  reg  [RNG_COUNTER_W-1:0] rng_responses;
  reg  [RNG_COUNTER_W-1:0] rng_dropped;
  reg  [RNG_COUNTER_W-1:0] rng_range_error;
  reg  [RNG_COUNTER_W-1:0] rng_ranged;
  reg  [RNG_COUNTER_W-1:0] rng_retry;
  reg  [RNG_COUNTER_W-1:0] rng_failed;
  reg  [RNG_COUNTER_W-1:0] rng_corrections;
  reg  [RNG_COUNTER_W-1:0] rng_stopped;
  reg  [RNG_COUNTER_W-1:0] rng_lob;
  reg  [RNG_COUNTER_W-1:0] rng_quiet;
  reg  [RNG_COUNTER_W-1:0] rng_overflow;
  reg  [RNG_COUNTER_W-1:0] rng_known;
  reg                      rng_enable_bit;
  reg                      rng_snap_ready;
  reg  [              2:0] rng_snap_state_q;
  reg                      rng_snap_alarm_q;
  reg                      rng_snap_rate_q;
  reg  [              3:0] rng_snap_miss_q;
  reg  [             63:0] rng_snap_serial_q;
  reg  [             31:0] rng_snap_eqd_q;
  wire                     rng_access;
  wire                     rng_high_zero;
  wire [              7:0] rng_offset;
  reg  [     CW_REG_W-1:0] rng_read;
  reg                      rng_mapped;
  reg                      rng_writable;
  wire                     rng_cmd_ok;
  wire                     rng_cmd_known;
  wire                     rng_snap_match;

  assign rng_access = rng_cfg_req && !rng_cfg_ack;
  assign rng_high_zero = (rng_cfg_addr[CW_CFG_ADDR_W-1:8] == {(CW_CFG_ADDR_W - 8) {1'b0}});
  assign rng_offset = {rng_cfg_addr[7:2], 2'b00};
  assign rng_snap_match = rng_snap_done && (rng_snap_done_onu == rng_snap_onu);
  generate
    if (ONU_COUNT >= 256) begin : g_all_ids
      assign rng_cmd_known = 1'b1;
    end else begin : g_some_ids
      assign rng_cmd_known = ({24'd0, rng_cfg_wdata[7:0]} < ONU_COUNT);
    end
  endgenerate

  assign rng_cmd_ok = !rng_cmd_valid && rng_cmd_known &&
      ((rng_cfg_wdata[9:8] == RNG_CMD_DISABLE) || (rng_cfg_wdata[9:8] == RNG_CMD_ENABLE));

  // Teqd 0 set later through the global register freezes activation as if
  // ENABLE were clear
  assign rng_enable = rng_enable_bit && (cfg_teqd != 2'd0);

  // read decode
  always @* begin
    rng_read = {CW_REG_W{1'b0}};
    rng_mapped = rng_high_zero;
    rng_writable = 1'b0;
    case (rng_offset)
      RNG_REG_CONTROL: begin
        rng_read[1:0] = {rng_discovery, rng_enable_bit};
        rng_writable  = 1'b1;
      end
      RNG_REG_QUIET_PERIOD: begin
        rng_read[RNG_PERIOD_W-1:0] = rng_quiet_period;
        rng_writable = 1'b1;
      end
      RNG_REG_QUIET_UNITS: begin
        rng_read[17:0] = rng_quiet_length;
        rng_writable   = 1'b1;
      end
      RNG_REG_DRIFT_THRESHOLD1: begin
        rng_read[RNG_THR_W-1:0] = rng_threshold1;
        rng_writable = 1'b1;
      end
      RNG_REG_DRIFT_THRESHOLD2: begin
        rng_read[RNG_THR_W-1:0] = rng_threshold2;
        rng_writable = 1'b1;
      end
      RNG_REG_DRIFT_HOLD: begin
        rng_read[RNG_HOLD_W-1:0] = rng_hold;
        rng_writable = 1'b1;
      end
      RNG_REG_RANGE_TIMEOUT: begin
        rng_read[RNG_TIMEOUT_W-1:0] = rng_timeout;
        rng_writable = 1'b1;
      end
      RNG_REG_RANGE_RETRIES: begin
        rng_read[RNG_RETRIES_W-1:0] = rng_retries;
        rng_writable = 1'b1;
      end
      RNG_REG_RANGE_DELAY: begin
        rng_read[RNG_DELAY_W-1:0] = rng_delay;
        rng_writable = 1'b1;
      end
      RNG_REG_LOB_COUNT: begin
        rng_read[RNG_LOB_W-1:0] = rng_lob_count;
        rng_writable = 1'b1;
      end
      RNG_REG_ONU_SELECT: begin
        rng_read[7:0] = rng_snap_onu;
        rng_writable  = 1'b1;
      end
      RNG_REG_ONU_STATUS: begin
        rng_read[31] = rng_snap_ready;
        rng_read[11:8] = rng_snap_miss_q;
        rng_read[5] = rng_snap_rate_q;
        rng_read[4] = rng_snap_alarm_q;
        rng_read[2:0] = rng_snap_state_q;
      end
      RNG_REG_ONU_SERIAL_HI: rng_read = rng_snap_serial_q[63:32];
      RNG_REG_ONU_SERIAL_LO: rng_read = rng_snap_serial_q[31:0];
      RNG_REG_ONU_EQD: rng_read = rng_snap_eqd_q;
      RNG_REG_ONU_COMMAND: rng_writable = 1'b1;
      RNG_REG_COMMAND_STATUS: rng_read[0] = rng_cmd_valid;
      RNG_REG_QUIET_RATE: begin
        rng_read[1:0] = rng_quiet_mode;
        rng_writable  = 1'b1;
      end
      RNG_REG_RESPONSES: rng_read = rng_responses;
      RNG_REG_DROPPED: rng_read = rng_dropped;
      RNG_REG_RANGE_ERROR: rng_read = rng_range_error;
      RNG_REG_RANGED: rng_read = rng_ranged;
      RNG_REG_RANGE_RETRY: rng_read = rng_retry;
      RNG_REG_RANGE_FAILED: rng_read = rng_failed;
      RNG_REG_CORRECTIONS: rng_read = rng_corrections;
      RNG_REG_STOPPED: rng_read = rng_stopped;
      RNG_REG_LOSS_OF_BURST: rng_read = rng_lob;
      RNG_REG_QUIET_WINDOWS: rng_read = rng_quiet;
      RNG_REG_EVENT_OVERFLOW: rng_read = rng_overflow;
      RNG_REG_KNOWN: rng_read = rng_known;
      default: rng_mapped = 1'b0;
    endcase
  end

  // access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_cfg_ack <= 1'b0;
      rng_cfg_rdata <= {CW_REG_W{1'b0}};
      rng_cfg_error <= 1'b0;
      rng_enable_bit <= 1'b0;
      rng_discovery <= 1'b0;
      rng_quiet_period <= RNG_PERIOD_RESET;
      rng_quiet_mode <= RNG_RATE_10G;
      rng_quiet_length <= RNG_QUIET_UNITS_RESET;
      rng_threshold1 <= RNG_THR1_RESET;
      rng_threshold2 <= RNG_THR2_RESET;
      rng_hold <= RNG_HOLD_RESET;
      rng_timeout <= RNG_TIMEOUT_RESET;
      rng_retries <= RNG_RETRIES_RESET;
      rng_delay <= RNG_DELAY_RESET;
      rng_lob_count <= RNG_LOB_RESET;
      rng_cmd_valid <= 1'b0;
      rng_cmd_onu <= 8'd0;
      rng_cmd_op <= 2'd0;
      rng_snap_req <= 1'b0;
      rng_snap_onu <= 8'd0;
    end else begin
      rng_cfg_ack   <= rng_access;
      rng_cfg_rdata <= {CW_REG_W{1'b0}};
      rng_cfg_error <= 1'b0;
      if (rng_cmd_taken) begin
        rng_cmd_valid <= 1'b0;
      end
      if (rng_snap_match) begin
        rng_snap_req <= 1'b0;
      end
      if (rng_access) begin
        if (!rng_mapped || (rng_cfg_write && !rng_writable)) begin
          rng_cfg_error <= 1'b1;
        end else if (rng_cfg_write) begin
          case (rng_offset)
            // activation cannot work at Teqd 0, so ENABLE is refused there
            RNG_REG_CONTROL: begin
              if (rng_cfg_wdata[0] && (cfg_teqd == 2'd0)) begin
                rng_cfg_error <= 1'b1;
              end else begin
                rng_enable_bit <= rng_cfg_wdata[0];
                rng_discovery <= rng_cfg_wdata[1];
              end
            end
            RNG_REG_QUIET_PERIOD: rng_quiet_period <= rng_cfg_wdata[RNG_PERIOD_W-1:0];
            RNG_REG_QUIET_RATE: rng_quiet_mode <= rng_cfg_wdata[1:0];
            RNG_REG_QUIET_UNITS: rng_quiet_length <= rng_cfg_wdata[17:0];
            RNG_REG_DRIFT_THRESHOLD1: rng_threshold1 <= rng_cfg_wdata[RNG_THR_W-1:0];
            RNG_REG_DRIFT_THRESHOLD2: rng_threshold2 <= rng_cfg_wdata[RNG_THR_W-1:0];
            RNG_REG_DRIFT_HOLD: rng_hold <= rng_cfg_wdata[RNG_HOLD_W-1:0];
            RNG_REG_RANGE_TIMEOUT: rng_timeout <= rng_cfg_wdata[RNG_TIMEOUT_W-1:0];
            RNG_REG_RANGE_RETRIES: rng_retries <= rng_cfg_wdata[RNG_RETRIES_W-1:0];
            RNG_REG_RANGE_DELAY: rng_delay <= rng_cfg_wdata[RNG_DELAY_W-1:0];
            RNG_REG_LOB_COUNT: rng_lob_count <= rng_cfg_wdata[RNG_LOB_W-1:0];
            RNG_REG_ONU_SELECT: begin
              rng_snap_onu <= rng_cfg_wdata[7:0];
              rng_snap_req <= 1'b1;
            end
            RNG_REG_ONU_COMMAND: begin
              if (rng_cmd_ok) begin
                rng_cmd_valid <= 1'b1;
                rng_cmd_onu <= rng_cfg_wdata[7:0];
                rng_cmd_op <= rng_cfg_wdata[9:8];
              end else begin
                rng_cfg_error <= 1'b1;
              end
            end
            default: ;
          endcase
        end else begin
          rng_cfg_rdata <= rng_read;
        end
      end
    end
  end

  // snapshot copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_snap_ready <= 1'b0;
      rng_snap_state_q <= 3'd0;
      rng_snap_alarm_q <= 1'b0;
      rng_snap_rate_q <= 1'b0;
      rng_snap_miss_q <= 4'd0;
      rng_snap_serial_q <= 64'd0;
      rng_snap_eqd_q <= 32'd0;
    end else if (rng_access && rng_cfg_write && rng_mapped && rng_offset == RNG_REG_ONU_SELECT) begin
      rng_snap_ready <= 1'b0;
      rng_snap_state_q <= 3'd0;
      rng_snap_alarm_q <= 1'b0;
      rng_snap_rate_q <= 1'b0;
      rng_snap_miss_q <= 4'd0;
      rng_snap_serial_q <= 64'd0;
      rng_snap_eqd_q <= 32'd0;
    end else if (rng_snap_match && rng_snap_req) begin
      rng_snap_ready <= 1'b1;
      rng_snap_state_q <= rng_snap_state;
      rng_snap_alarm_q <= rng_snap_alarm;
      rng_snap_rate_q <= rng_snap_rate;
      rng_snap_miss_q <= rng_snap_miss;
      rng_snap_serial_q <= rng_snap_serial;
      rng_snap_eqd_q <= rng_snap_eqd;
    end
  end

  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_responses <= {RNG_COUNTER_W{1'b0}};
      rng_dropped <= {RNG_COUNTER_W{1'b0}};
      rng_range_error <= {RNG_COUNTER_W{1'b0}};
      rng_ranged <= {RNG_COUNTER_W{1'b0}};
      rng_retry <= {RNG_COUNTER_W{1'b0}};
      rng_failed <= {RNG_COUNTER_W{1'b0}};
      rng_corrections <= {RNG_COUNTER_W{1'b0}};
      rng_stopped <= {RNG_COUNTER_W{1'b0}};
      rng_lob <= {RNG_COUNTER_W{1'b0}};
      rng_quiet <= {RNG_COUNTER_W{1'b0}};
      rng_overflow <= {RNG_COUNTER_W{1'b0}};
      rng_known <= {RNG_COUNTER_W{1'b0}};
    end else begin
      if (rng_count_responses) begin
        rng_responses <= rng_responses + 1'b1;
      end
      rng_dropped <= rng_dropped + {{(RNG_COUNTER_W - 1) {1'b0}}, rng_count_full} +
          {{(RNG_COUNTER_W - 1) {1'b0}}, rng_count_stale} +
          {{(RNG_COUNTER_W - 1) {1'b0}}, rng_count_job_drop};
      if (rng_count_range_error) begin
        rng_range_error <= rng_range_error + 1'b1;
      end
      if (rng_count_ranged) begin
        rng_ranged <= rng_ranged + 1'b1;
      end
      if (rng_count_retry) begin
        rng_retry <= rng_retry + 1'b1;
      end
      if (rng_count_failed) begin
        rng_failed <= rng_failed + 1'b1;
      end
      if (rng_count_corrections) begin
        rng_corrections <= rng_corrections + 1'b1;
      end
      if (rng_count_stopped) begin
        rng_stopped <= rng_stopped + 1'b1;
      end
      if (rng_count_lob) begin
        rng_lob <= rng_lob + 1'b1;
      end
      if (rng_count_quiet) begin
        rng_quiet <= rng_quiet + 1'b1;
      end
      if (rng_count_known) begin
        rng_known <= rng_known + 1'b1;
      end
      rng_overflow <= rng_overflow + {{(RNG_COUNTER_W - 2) {1'b0}},
          {rng_count_drift_overflow & rng_count_miss_overflow,
           rng_count_drift_overflow ^ rng_count_miss_overflow}};
    end
  end

endmodule
