// Configuration port of the allocator: register decode and storage, and
// the table, profile and demand windows. Table accesses go to the shadow
// bank, and demand reads wait for a cycle that the class engine leaves free.
module cw_bwa_regs #(
    parameter ONU_COUNT   = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW    = $clog2(ALLOC_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // configuration port
    input  wire        bwa_cfg_req,
    input  wire        bwa_cfg_write,
    input  wire [19:0] bwa_cfg_addr,
    // table words are written from the port directly
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] bwa_cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg         bwa_cfg_ack,
    output reg  [31:0] bwa_cfg_rdata,
    output reg         bwa_cfg_error,

    // state shown in the registers
    input wire                reg_init_done,
    input wire                reg_commit_pending,
    input wire [         6:0] reg_status,
    input wire [        31:0] reg_map_cycles,
    input wire [        31:0] reg_misses,
    input wire [        31:0] reg_stale_reports,
    input wire [ALLOC_AW+3:0] reg_structures,
    input wire [        15:0] reg_bursts,
    input wire [        31:0] reg_check_cycles,
    input wire [        31:0] reg_dynamic,
    input wire                reg_quiet_busy,
    input wire                reg_quiet_taken,
    input wire                reg_quiet_missed,

    // settings
    output reg [15:0] reg_quantum,
    output reg [ 7:0] reg_age_limit,
    output reg [ 7:0] reg_poll_period,
    output reg [16:0] reg_quiet_start,
    output reg        reg_quiet_rate,
    output reg [17:0] reg_quiet_units,
    output reg [11:0] reg_range_overhead,
    output reg        quiet_sw_request,

    // table, profile and demand windows
    output wire        cfg_commit,
    output wire [11:0] cfg_alloc_id,
    output wire [13:0] cfg_index,
    output reg         sw_alloc_en,
    output reg         sw_onu_en,
    input  wire [13:0] tbl_alloc_a0,
    input  wire [16:0] tbl_alloc_size,
    input  wire [31:0] tbl_alloc_rates,
    input  wire [ 7:0] tbl_alloc_weight,
    input  wire [21:0] tbl_onu_rdata,
    input  wire        reg_demand_busy,
    output wire        cfg_demand_read,
    input  wire [23:0] reg_demand
);

  `include "cw_bwa_defs.vh"

  // the table sizes fit the index widths, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [14:0] ALLOC_LIMIT = ALLOC_COUNT;
  localparam [14:0] ONU_LIMIT = ONU_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  localparam [1:0] CFG_IDLE = 2'd0;
  localparam [1:0] CFG_DATA = 2'd1;
  localparam [1:0] CFG_DEMAND = 2'd2;
  localparam [1:0] CFG_DEMAND_DATA = 2'd3;

  reg [1:0] cfg_state;
  reg [3:0] cfg_window_q;
  reg [1:0] cfg_word_q;
  reg [31:0] cfg_reg_rdata;
  reg cfg_reg_error;
  wire [3:0] cfg_window;
  wire cfg_start;
  wire cfg_alloc_ok;
  wire cfg_onu_ok;
  wire cfg_demand_ok;

  // configuration decode
  assign cfg_start = bwa_cfg_req && !bwa_cfg_ack && (cfg_state == CFG_IDLE) && reg_init_done;
  assign cfg_window = bwa_cfg_addr[19:16];
  assign cfg_commit = cfg_start && bwa_cfg_write && (cfg_window == BWA_WIN_REGS) &&
      (bwa_cfg_addr == BWA_REG_COMMIT) && bwa_cfg_wdata[0];
  assign cfg_alloc_id = bwa_cfg_addr[15:4];
  assign cfg_index = bwa_cfg_addr[15:2];
  assign cfg_alloc_ok = (cfg_window == BWA_WIN_ALLOC) && ({3'd0, cfg_alloc_id} < ALLOC_LIMIT) &&
      !reg_commit_pending;
  assign cfg_onu_ok = (cfg_window == BWA_WIN_ONU) && ({1'b0, cfg_index} < ONU_LIMIT) && !reg_commit_pending;
  assign cfg_demand_ok = (cfg_window == BWA_WIN_REPORT) && ({1'b0, cfg_index} < ALLOC_LIMIT) &&
      !bwa_cfg_write;
  assign cfg_demand_read = (cfg_state == CFG_DEMAND) && !reg_demand_busy;

  always @(*) begin
    sw_alloc_en = cfg_start && cfg_alloc_ok;
    sw_onu_en   = cfg_start && cfg_onu_ok;
  end

  // register reads and the errors of writes to read-only registers
  always @(*) begin
    cfg_reg_rdata = 32'd0;
    cfg_reg_error = bwa_cfg_write;
    case (bwa_cfg_addr)
      BWA_REG_COMMIT: begin
        cfg_reg_rdata = {31'd0, reg_commit_pending};
        cfg_reg_error = 1'b0;
      end
      BWA_REG_STATUS: begin
        cfg_reg_rdata = {25'd0, reg_status};
      end
      BWA_REG_MAP_CYCLES: cfg_reg_rdata = reg_map_cycles;
      BWA_REG_MISSES: cfg_reg_rdata = reg_misses;
      BWA_REG_STALE_REPORTS: cfg_reg_rdata = reg_stale_reports;
      BWA_REG_STRUCTURES: cfg_reg_rdata = {{(28 - ALLOC_AW) {1'b0}}, reg_structures};
      BWA_REG_BURSTS: cfg_reg_rdata = {16'd0, reg_bursts};
      BWA_REG_CHECK_CYCLES: cfg_reg_rdata = reg_check_cycles;
      BWA_REG_QUANTUM: begin
        cfg_reg_rdata = {16'd0, reg_quantum};
        cfg_reg_error = 1'b0;
      end
      BWA_REG_AGEING: begin
        cfg_reg_rdata = {16'd0, reg_poll_period, reg_age_limit};
        cfg_reg_error = 1'b0;
      end
      BWA_REG_QUIET: begin
        cfg_reg_rdata = {
          quiet_sw_request, reg_quiet_busy, reg_quiet_missed, 11'd0, reg_quiet_units
        };
        cfg_reg_error = 1'b0;
      end
      BWA_REG_QUIET_START: begin
        cfg_reg_rdata = {7'd0, reg_quiet_rate, 7'd0, reg_quiet_start};
        cfg_reg_error = 1'b0;
      end
      BWA_REG_DYNAMIC: cfg_reg_rdata = reg_dynamic;
      BWA_REG_RANGE_OVERHEAD: begin
        cfg_reg_rdata = {20'd0, reg_range_overhead};
        cfg_reg_error = 1'b0;
      end
      default: cfg_reg_error = 1'b1;
    endcase
    if (bwa_cfg_write) begin
      cfg_reg_rdata = 32'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state <= CFG_IDLE;
      cfg_window_q <= 4'd0;
      cfg_word_q <= 2'd0;
      bwa_cfg_ack <= 1'b0;
      bwa_cfg_rdata <= 32'd0;
      bwa_cfg_error <= 1'b0;
      reg_quantum <= 16'd0;
      reg_age_limit <= 8'd0;
      reg_poll_period <= 8'd0;
      reg_quiet_start <= 17'd0;
      reg_quiet_rate <= 1'b0;
      reg_quiet_units <= 18'd0;
      reg_range_overhead <= BWA_RANGE_OVERHEAD_RESET;
      quiet_sw_request <= 1'b0;
    end else begin
      bwa_cfg_ack   <= 1'b0;
      bwa_cfg_error <= 1'b0;
      bwa_cfg_rdata <= 32'd0;

      if (reg_quiet_taken) begin
        quiet_sw_request <= 1'b0;
      end

      case (cfg_state)
        CFG_IDLE: begin
          if (cfg_start) begin
            cfg_window_q <= cfg_window;
            cfg_word_q   <= bwa_cfg_addr[3:2];
            if ((cfg_alloc_ok || cfg_onu_ok) && bwa_cfg_write) begin
              bwa_cfg_ack <= 1'b1;
            end else if (cfg_alloc_ok || cfg_onu_ok) begin
              cfg_state <= CFG_DATA;
            end else if (cfg_demand_ok) begin
              cfg_state <= CFG_DEMAND;
            end else if (cfg_window == BWA_WIN_REGS) begin
              bwa_cfg_ack   <= 1'b1;
              bwa_cfg_rdata <= cfg_reg_rdata;
              bwa_cfg_error <= cfg_reg_error;
              if (bwa_cfg_write) begin
                case (bwa_cfg_addr)
                  BWA_REG_QUANTUM: reg_quantum <= bwa_cfg_wdata[15:0];
                  BWA_REG_AGEING: begin
                    reg_age_limit   <= bwa_cfg_wdata[7:0];
                    reg_poll_period <= bwa_cfg_wdata[15:8];
                  end
                  BWA_REG_QUIET: begin
                    if (bwa_cfg_wdata[31] && !quiet_sw_request) begin
                      quiet_sw_request <= 1'b1;
                      reg_quiet_units  <= bwa_cfg_wdata[17:0];
                    end
                  end
                  BWA_REG_RANGE_OVERHEAD: reg_range_overhead <= bwa_cfg_wdata[11:0];
                  BWA_REG_QUIET_START: begin
                    reg_quiet_start <= bwa_cfg_wdata[16:0];
                    reg_quiet_rate  <= bwa_cfg_wdata[24];
                  end
                  default: ;
                endcase
              end
            end else begin
              bwa_cfg_ack   <= 1'b1;
              bwa_cfg_error <= 1'b1;
            end
          end
        end

        // demand reads wait for a cycle the passes leave free
        CFG_DEMAND: begin
          if (cfg_demand_read) begin
            cfg_state <= CFG_DEMAND_DATA;
          end
        end

        CFG_DEMAND_DATA: begin
          bwa_cfg_ack <= 1'b1;
          bwa_cfg_rdata <= {8'd0, reg_demand};
          cfg_state <= CFG_IDLE;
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
          end else begin
            bwa_cfg_rdata <= {
              tbl_onu_rdata[BWA_P_EN],
              6'd0,
              tbl_onu_rdata[BWA_P_RATE],
              tbl_onu_rdata[BWA_P_PERIOD_LO+:8],
              4'd0,
              tbl_onu_rdata[BWA_P_OVH_LO+:BWA_P_OVH_W]
            };
          end
        end
      endcase
    end
  end

endmodule
