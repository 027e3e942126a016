// Framer registers behind the configuration port
module cw_dsf_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dsf_cfg_req,
    input  wire        dsf_cfg_write,
    input  wire [19:0] dsf_cfg_addr,
    input  wire [31:0] dsf_cfg_wdata,
    output reg         dsf_cfg_ack,
    output reg  [31:0] dsf_cfg_rdata,
    output reg         dsf_cfg_error,
    input  wire        dsf_sync,
    input  wire [ 2:0] dsf_idle_lanes,
    input  wire        dsf_underrun,
    output reg  [31:0] dsf_pon_id,
    output reg  [ 7:0] dsf_profile
);

  `include "cw_params.vh"
  `include "cw_dsf_defs.vh"

  reg  [CW_REG_W-1:0] dsf_frames;
  reg  [CW_REG_W-1:0] dsf_idle_bytes;
  reg                 dsf_underrun_flag;
  wire                dsf_access;
  wire                dsf_clear_underrun;

  assign dsf_access = dsf_cfg_req && !dsf_cfg_ack;
  assign dsf_clear_underrun = dsf_access && dsf_cfg_write && (dsf_cfg_addr == DSF_REG_STATUS) &&
      dsf_cfg_wdata[0];

  // counters and sticky flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_frames <= {CW_REG_W{1'b0}};
      dsf_idle_bytes <= {CW_REG_W{1'b0}};
      dsf_underrun_flag <= 1'b0;
    end else begin
      if (dsf_sync) begin
        dsf_frames <= dsf_frames + 1'b1;
      end
      dsf_idle_bytes <= dsf_idle_bytes + {{(CW_REG_W - 6) {1'b0}}, dsf_idle_lanes, 3'b000};
      if (dsf_underrun) begin
        dsf_underrun_flag <= 1'b1;
      end else if (dsf_clear_underrun) begin
        dsf_underrun_flag <= 1'b0;
      end
    end
  end

  // register access, answered in the cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_cfg_ack <= 1'b0;
      dsf_cfg_rdata <= {CW_REG_W{1'b0}};
      dsf_cfg_error <= 1'b0;
      dsf_pon_id <= {CW_REG_W{1'b0}};
      dsf_profile <= 8'd0;
    end else begin
      dsf_cfg_ack   <= dsf_access;
      dsf_cfg_rdata <= {CW_REG_W{1'b0}};
      dsf_cfg_error <= 1'b0;
      if (dsf_access) begin
        case (dsf_cfg_addr)
          DSF_REG_PON_ID: begin
            if (dsf_cfg_write) begin
              dsf_pon_id <= dsf_cfg_wdata;
            end else begin
              dsf_cfg_rdata <= dsf_pon_id;
            end
          end
          DSF_REG_PROFILE: begin
            if (dsf_cfg_write) begin
              dsf_profile <= dsf_cfg_wdata[7:0];
            end else begin
              dsf_cfg_rdata <= {24'd0, dsf_profile};
            end
          end
          DSF_REG_FRAMES: begin
            dsf_cfg_error <= dsf_cfg_write;
            dsf_cfg_rdata <= dsf_cfg_write ? {CW_REG_W{1'b0}} : dsf_frames;
          end
          DSF_REG_IDLE_BYTES: begin
            dsf_cfg_error <= dsf_cfg_write;
            dsf_cfg_rdata <= dsf_cfg_write ? {CW_REG_W{1'b0}} : dsf_idle_bytes;
          end
          DSF_REG_STATUS: begin
            dsf_cfg_rdata <= dsf_cfg_write ? {CW_REG_W{1'b0}} : {31'd0, dsf_underrun_flag};
          end
          default: begin
            dsf_cfg_error <= 1'b1;
          end
        endcase
      end
    end
  end

endmodule
