// Aligner registers and burst counters on the configuration port
module cw_usa_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        usa_cfg_req,
    input  wire        usa_cfg_write,
    // byte lanes are ignored and registers are at most 16 bits wide
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [19:0] usa_cfg_addr,
    input  wire [31:0] usa_cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg         usa_cfg_ack,
    output reg  [31:0] usa_cfg_rdata,
    output reg         usa_cfg_error,
    input  wire        usa_count_found,
    input  wire        usa_count_late,
    input  wire [ 1:0] usa_count_missing,
    input  wire        usa_count_discovery,
    input  wire        usa_count_cut_short,
    input  wire        usa_count_timed_out,
    input  wire        usa_count_closed,
    input  wire [ 8:0] usa_closed_cws,
    input  wire        usa_short_lead,
    output reg  [ 6:0] usa_mismatch,
    output reg  [15:0] usa_late_threshold,
    output reg  [ 9:0] usa_margin,
    output reg  [ 9:0] usa_allowance,
    output reg  [ 9:0] usa_window_timeout
);

  `include "cw_params.vh"
  `include "cw_usa.vh"

  reg  [USA_COUNTER_W-1:0] usa_found;
  reg  [USA_COUNTER_W-1:0] usa_late;
  reg  [USA_COUNTER_W-1:0] usa_missing;
  reg  [USA_COUNTER_W-1:0] usa_discovery;
  reg  [USA_COUNTER_W-1:0] usa_short;
  reg  [USA_COUNTER_W-1:0] usa_cut_short;
  reg  [USA_COUNTER_W-1:0] usa_timed_out;
  reg  [USA_COUNTER_W-1:0] usa_closed_cw;
  wire                     usa_access;
  wire                     usa_high_zero;
  wire [              7:0] usa_offset;
  reg  [     CW_REG_W-1:0] usa_read;
  reg                      usa_mapped;
  reg                      usa_writable;

  assign usa_access = usa_cfg_req && !usa_cfg_ack;
  assign usa_high_zero = (usa_cfg_addr[CW_CFG_ADDR_W-1:8] == {(CW_CFG_ADDR_W - 8) {1'b0}});
  assign usa_offset = {usa_cfg_addr[7:2], 2'b00};

  // read decode
  always @* begin
    usa_read = {CW_REG_W{1'b0}};
    usa_mapped = usa_high_zero;
    usa_writable = 1'b0;
    case (usa_offset)
      USA_REG_MISMATCH: begin
        usa_read[USA_MISMATCH_W-1:0] = usa_mismatch;
        usa_writable = 1'b1;
      end
      USA_REG_LATE_THRESHOLD: begin
        usa_read[USA_LATE_THR_W-1:0] = usa_late_threshold;
        usa_writable = 1'b1;
      end
      USA_REG_MARGIN: begin
        usa_read[USA_MARGIN_W-1:0] = usa_margin;
        usa_writable = 1'b1;
      end
      USA_REG_ALLOWANCE: begin
        usa_read[USA_ALLOWANCE_W-1:0] = usa_allowance;
        usa_writable = 1'b1;
      end
      USA_REG_FOUND: usa_read = usa_found;
      USA_REG_LATE: usa_read = usa_late;
      USA_REG_MISSING: usa_read = usa_missing;
      USA_REG_DISCOVERY: usa_read = usa_discovery;
      USA_REG_SHORT_LEAD: usa_read = usa_short;
      USA_REG_CUT_SHORT: usa_read = usa_cut_short;
      USA_REG_WINDOW_TIMEOUT: begin
        usa_read[USA_TIMEOUT_W-1:0] = usa_window_timeout;
        usa_writable = 1'b1;
      end
      USA_REG_TIMED_OUT: usa_read = usa_timed_out;
      USA_REG_CLOSED_CW: usa_read = usa_closed_cw;
      default: usa_mapped = 1'b0;
    endcase
  end

  // access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_cfg_ack <= 1'b0;
      usa_cfg_rdata <= {CW_REG_W{1'b0}};
      usa_cfg_error <= 1'b0;
      usa_mismatch <= USA_MISMATCH_RESET;
      usa_late_threshold <= USA_LATE_THR_RESET;
      usa_margin <= USA_MARGIN_RESET;
      usa_allowance <= USA_ALLOWANCE_RESET;
      usa_window_timeout <= USA_TIMEOUT_RESET;
    end else begin
      usa_cfg_ack   <= usa_access;
      usa_cfg_rdata <= {CW_REG_W{1'b0}};
      usa_cfg_error <= 1'b0;
      if (usa_access) begin
        if (!usa_mapped || (usa_cfg_write && !usa_writable)) begin
          usa_cfg_error <= 1'b1;
        end else if (usa_cfg_write) begin
          case (usa_offset)
            USA_REG_MISMATCH: usa_mismatch <= usa_cfg_wdata[USA_MISMATCH_W-1:0];
            USA_REG_LATE_THRESHOLD: usa_late_threshold <= usa_cfg_wdata[USA_LATE_THR_W-1:0];
            USA_REG_MARGIN: usa_margin <= usa_cfg_wdata[USA_MARGIN_W-1:0];
            USA_REG_ALLOWANCE: usa_allowance <= usa_cfg_wdata[USA_ALLOWANCE_W-1:0];
            USA_REG_WINDOW_TIMEOUT: usa_window_timeout <= usa_cfg_wdata[USA_TIMEOUT_W-1:0];
            default: ;
          endcase
        end else begin
          usa_cfg_rdata <= usa_read;
        end
      end
    end
  end

  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_found <= {USA_COUNTER_W{1'b0}};
      usa_late <= {USA_COUNTER_W{1'b0}};
      usa_missing <= {USA_COUNTER_W{1'b0}};
      usa_discovery <= {USA_COUNTER_W{1'b0}};
      usa_short <= {USA_COUNTER_W{1'b0}};
      usa_cut_short <= {USA_COUNTER_W{1'b0}};
      usa_timed_out <= {USA_COUNTER_W{1'b0}};
      usa_closed_cw <= {USA_COUNTER_W{1'b0}};
    end else begin
      if (usa_count_found) begin
        usa_found <= usa_found + 1'b1;
      end
      if (usa_count_late) begin
        usa_late <= usa_late + 1'b1;
      end
      if (usa_count_missing != 2'd0) begin
        usa_missing <= usa_missing + {{(USA_COUNTER_W - 2) {1'b0}}, usa_count_missing};
      end
      if (usa_count_discovery) begin
        usa_discovery <= usa_discovery + 1'b1;
      end
      if (usa_short_lead) begin
        usa_short <= usa_short + 1'b1;
      end
      if (usa_count_cut_short) begin
        usa_cut_short <= usa_cut_short + 1'b1;
      end
      if (usa_count_timed_out) begin
        usa_timed_out <= usa_timed_out + 1'b1;
      end
      if (usa_count_closed) begin
        usa_closed_cw <= usa_closed_cw + {{(USA_COUNTER_W - 9) {1'b0}}, usa_closed_cws};
      end
    end
  end

endmodule
