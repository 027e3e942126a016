// Register unit: APB4 slave that serves the global registers itself and
// forwards every other unit's accesses over that unit's configuration port,
// one access at a time. A unit that does not acknowledge within ACK_LIMIT
// cycles gets its request withdrawn, and the access ends with PSLVERR and a
// count. The top sets ACK_LIMIT to 13, since its register on the request adds
// a cycle to the units' 12.
// Until every present unit reports init_done, only STATUS can be read.
module cw_reg #(
    // bit n set: unit n has a configuration port (bit 0, the global unit, is ignored)
    parameter [15:0] UNITS_PRESENT = 16'h00fe,
    // cycles from the request's rise to the acknowledgment at most
    parameter ACK_LIMIT = 12
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire [23:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // global configuration and status
    output wire [ 1:0] cfg_teqd,
    output wire        cfg_hard,
    input  wire        dsf_sync,
    input  wire [50:0] dsf_sync_frame,
    output wire        irq,

    // alarm inputs, a pulse or level sets the sticky bit
    input wire stat_los_alarm,
    input wire rng_lob_alarm,
    input wire bwa_deadline_alarm,
    input wire dsq_overflow_alarm,
    input wire usd_overflow_alarm,
    input wire dec_overflow_alarm,
    input wire stat_lost_alarm,

    // unit 1
    output wire        dsq_cfg_req,
    output wire        dsq_cfg_write,
    output wire [19:0] dsq_cfg_addr,
    output wire [31:0] dsq_cfg_wdata,
    input  wire        dsq_cfg_ack,
    input  wire [31:0] dsq_cfg_rdata,
    input  wire        dsq_cfg_error,
    input  wire        dsq_init_done,
    // unit 2
    output wire        dsf_cfg_req,
    output wire        dsf_cfg_write,
    output wire [19:0] dsf_cfg_addr,
    output wire [31:0] dsf_cfg_wdata,
    input  wire        dsf_cfg_ack,
    input  wire [31:0] dsf_cfg_rdata,
    input  wire        dsf_cfg_error,
    input  wire        dsf_init_done,
    // unit 3
    output wire        enc_cfg_req,
    output wire        enc_cfg_write,
    output wire [19:0] enc_cfg_addr,
    output wire [31:0] enc_cfg_wdata,
    input  wire        enc_cfg_ack,
    input  wire [31:0] enc_cfg_rdata,
    input  wire        enc_cfg_error,
    input  wire        enc_init_done,
    // unit 4
    output wire        usa_cfg_req,
    output wire        usa_cfg_write,
    output wire [19:0] usa_cfg_addr,
    output wire [31:0] usa_cfg_wdata,
    input  wire        usa_cfg_ack,
    input  wire [31:0] usa_cfg_rdata,
    input  wire        usa_cfg_error,
    input  wire        usa_init_done,
    // unit 5
    output wire        dec_cfg_req,
    output wire        dec_cfg_write,
    output wire [19:0] dec_cfg_addr,
    output wire [31:0] dec_cfg_wdata,
    input  wire        dec_cfg_ack,
    input  wire [31:0] dec_cfg_rdata,
    input  wire        dec_cfg_error,
    input  wire        dec_init_done,
    // unit 6
    output wire        usd_cfg_req,
    output wire        usd_cfg_write,
    output wire [19:0] usd_cfg_addr,
    output wire [31:0] usd_cfg_wdata,
    input  wire        usd_cfg_ack,
    input  wire [31:0] usd_cfg_rdata,
    input  wire        usd_cfg_error,
    input  wire        usd_init_done,
    // unit 7
    output wire        bwa_cfg_req,
    output wire        bwa_cfg_write,
    output wire [19:0] bwa_cfg_addr,
    output wire [31:0] bwa_cfg_wdata,
    input  wire        bwa_cfg_ack,
    input  wire [31:0] bwa_cfg_rdata,
    input  wire        bwa_cfg_error,
    input  wire        bwa_init_done,
    // unit 8
    output wire        rng_cfg_req,
    output wire        rng_cfg_write,
    output wire [19:0] rng_cfg_addr,
    output wire [31:0] rng_cfg_wdata,
    input  wire        rng_cfg_ack,
    input  wire [31:0] rng_cfg_rdata,
    input  wire        rng_cfg_error,
    input  wire        rng_init_done,
    // unit 9
    output wire        msg_cfg_req,
    output wire        msg_cfg_write,
    output wire [19:0] msg_cfg_addr,
    output wire [31:0] msg_cfg_wdata,
    input  wire        msg_cfg_ack,
    input  wire [31:0] msg_cfg_rdata,
    input  wire        msg_cfg_error,
    input  wire        msg_init_done,
    // unit 10
    output wire        aes_cfg_req,
    output wire        aes_cfg_write,
    output wire [19:0] aes_cfg_addr,
    output wire [31:0] aes_cfg_wdata,
    input  wire        aes_cfg_ack,
    input  wire [31:0] aes_cfg_rdata,
    input  wire        aes_cfg_error,
    input  wire        aes_init_done,
    // unit 11
    output wire        stat_cfg_req,
    output wire        stat_cfg_write,
    output wire [19:0] stat_cfg_addr,
    output wire [31:0] stat_cfg_wdata,
    input  wire        stat_cfg_ack,
    input  wire [31:0] stat_cfg_rdata,
    input  wire        stat_cfg_error,
    input  wire        stat_init_done
);

  `include "cw_params.vh"

  // global register offsets, word index paddr[19:2]
  localparam [17:0] REG_ID = 18'h00000;
  localparam [17:0] REG_STATUS = 18'h00001;
  localparam [17:0] REG_CONTROL = 18'h00002;
  localparam [17:0] REG_FRAME = 18'h00003;
  localparam [17:0] REG_CFG_TIMEOUTS = 18'h00004;
  localparam [17:0] REG_ALARM = 18'h00008;
  localparam [17:0] REG_ALARM_MASK = 18'h00009;
  localparam [17:0] REG_ALARM_STATUS = 18'h0000a;

  localparam [CW_REG_W-1:0] REG_ID_VALUE = 32'h4357_0100;
  localparam ALARM_COUNT = 8;
  localparam CONTROL_HARD_BIT = 8;

  // a unit must acknowledge within this many cycles after its request rises
  localparam [3:0] REG_ACK_LIMIT = ACK_LIMIT[3:0];

  localparam [1:0] REG_IDLE = 2'd0;
  localparam [1:0] REG_WAIT = 2'd1;

  wire [15:0] unit_ack;
  wire [15:0] unit_error;
  wire [15:0] unit_init;
  wire [16*CW_REG_W-1:0] unit_rdata;

  reg [1:0] reg_state;
  reg [15:0] reg_req_q;
  reg reg_cfg_write_q;
  reg [CW_CFG_ADDR_W-1:0] reg_cfg_addr_q;
  reg [CW_REG_W-1:0] reg_cfg_wdata_q;
  reg [3:0] reg_unit_q;
  reg [3:0] reg_wait_q;
  reg reg_ready_q;
  reg reg_pready_q;
  reg reg_pslverr_q;
  reg [CW_REG_W-1:0] reg_prdata_q;

  reg [1:0] reg_teqd_q;
  reg reg_hard_q;
  reg [CW_REG_W-1:0] reg_frame_q;
  reg [CW_REG_W-1:0] reg_timeouts_q;
  reg [ALARM_COUNT-1:0] reg_alarm_q;
  reg [ALARM_COUNT-1:0] reg_alarm_mask_q;
  reg [ALARM_COUNT-1:0] reg_alarm_status_q;

  wire apb_access;
  wire [3:0] apb_unit;
  wire [17:0] apb_word;
  wire apb_status_read;
  wire apb_bad_strobe;
  wire apb_unit_present;

  reg global_error;
  reg [CW_REG_W-1:0] global_rdata;
  wire [ALARM_COUNT-1:0] alarm_set;
  wire [ALARM_COUNT-1:0] alarm_clear;
  wire global_write;
  wire sel_ack;
  wire sel_error;
  wire [CW_REG_W-1:0] sel_rdata;
  wire cfg_timeout;

  // Protection, the ignored address bits, the frame counter's high bits and
  // the request bits of units that do not exist are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{pprot, paddr[1:0], dsf_sync_frame[50:32], reg_req_q[15:12], reg_req_q[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // unit port vectors
  assign dsq_cfg_req = reg_req_q[1];
  assign dsq_cfg_write = reg_cfg_write_q;
  assign dsq_cfg_addr = reg_cfg_addr_q;
  assign dsq_cfg_wdata = reg_cfg_wdata_q;

  assign dsf_cfg_req = reg_req_q[2];
  assign dsf_cfg_write = reg_cfg_write_q;
  assign dsf_cfg_addr = reg_cfg_addr_q;
  assign dsf_cfg_wdata = reg_cfg_wdata_q;

  assign enc_cfg_req = reg_req_q[3];
  assign enc_cfg_write = reg_cfg_write_q;
  assign enc_cfg_addr = reg_cfg_addr_q;
  assign enc_cfg_wdata = reg_cfg_wdata_q;

  assign usa_cfg_req = reg_req_q[4];
  assign usa_cfg_write = reg_cfg_write_q;
  assign usa_cfg_addr = reg_cfg_addr_q;
  assign usa_cfg_wdata = reg_cfg_wdata_q;

  assign dec_cfg_req = reg_req_q[5];
  assign dec_cfg_write = reg_cfg_write_q;
  assign dec_cfg_addr = reg_cfg_addr_q;
  assign dec_cfg_wdata = reg_cfg_wdata_q;

  assign usd_cfg_req = reg_req_q[6];
  assign usd_cfg_write = reg_cfg_write_q;
  assign usd_cfg_addr = reg_cfg_addr_q;
  assign usd_cfg_wdata = reg_cfg_wdata_q;

  assign bwa_cfg_req = reg_req_q[7];
  assign bwa_cfg_write = reg_cfg_write_q;
  assign bwa_cfg_addr = reg_cfg_addr_q;
  assign bwa_cfg_wdata = reg_cfg_wdata_q;

  assign rng_cfg_req = reg_req_q[8];
  assign rng_cfg_write = reg_cfg_write_q;
  assign rng_cfg_addr = reg_cfg_addr_q;
  assign rng_cfg_wdata = reg_cfg_wdata_q;

  assign msg_cfg_req = reg_req_q[9];
  assign msg_cfg_write = reg_cfg_write_q;
  assign msg_cfg_addr = reg_cfg_addr_q;
  assign msg_cfg_wdata = reg_cfg_wdata_q;

  assign aes_cfg_req = reg_req_q[10];
  assign aes_cfg_write = reg_cfg_write_q;
  assign aes_cfg_addr = reg_cfg_addr_q;
  assign aes_cfg_wdata = reg_cfg_wdata_q;

  assign stat_cfg_req = reg_req_q[11];
  assign stat_cfg_write = reg_cfg_write_q;
  assign stat_cfg_addr = reg_cfg_addr_q;
  assign stat_cfg_wdata = reg_cfg_wdata_q;

  assign unit_ack = {
    4'b0000,
    stat_cfg_ack,
    aes_cfg_ack,
    msg_cfg_ack,
    rng_cfg_ack,
    bwa_cfg_ack,
    usd_cfg_ack,
    dec_cfg_ack,
    usa_cfg_ack,
    enc_cfg_ack,
    dsf_cfg_ack,
    dsq_cfg_ack,
    1'b0
  };
  assign unit_error = {
    4'b0000,
    stat_cfg_error,
    aes_cfg_error,
    msg_cfg_error,
    rng_cfg_error,
    bwa_cfg_error,
    usd_cfg_error,
    dec_cfg_error,
    usa_cfg_error,
    enc_cfg_error,
    dsf_cfg_error,
    dsq_cfg_error,
    1'b0
  };
  assign unit_init = {
    4'b0000,
    stat_init_done,
    aes_init_done,
    msg_init_done,
    rng_init_done,
    bwa_init_done,
    usd_init_done,
    dec_init_done,
    usa_init_done,
    enc_init_done,
    dsf_init_done,
    dsq_init_done,
    1'b1
  };
  assign unit_rdata = {
    {(4 * CW_REG_W) {1'b0}},
    stat_cfg_rdata,
    aes_cfg_rdata,
    msg_cfg_rdata,
    rng_cfg_rdata,
    bwa_cfg_rdata,
    usd_cfg_rdata,
    dec_cfg_rdata,
    usa_cfg_rdata,
    enc_cfg_rdata,
    dsf_cfg_rdata,
    dsq_cfg_rdata,
    {CW_REG_W{1'b0}}
  };

  // access decode
  assign apb_access = psel && penable && !reg_pready_q;
  assign apb_unit = paddr[CW_APB_ADDR_W-1:CW_CFG_ADDR_W];
  assign apb_word = paddr[CW_CFG_ADDR_W-1:2];
  assign apb_status_read = (apb_unit == CW_UNIT_GLOBAL) && (apb_word == REG_STATUS) && !pwrite;
  assign apb_bad_strobe = pwrite && (pstrb != 4'hf);
  assign apb_unit_present = UNITS_PRESENT[apb_unit] && (apb_unit != CW_UNIT_GLOBAL);

  // global register read and write decode
  always @(*) begin
    global_error = 1'b0;
    global_rdata = {CW_REG_W{1'b0}};
    case (apb_word)
      REG_ID: begin
        global_rdata = REG_ID_VALUE;
        global_error = pwrite;
      end
      REG_STATUS: begin
        global_rdata = {{(CW_REG_W - 1) {1'b0}}, reg_ready_q};
        global_error = pwrite;
      end
      REG_CONTROL: begin
        global_rdata[1:0] = reg_teqd_q;
        global_rdata[CONTROL_HARD_BIT] = reg_hard_q;
      end
      REG_FRAME: begin
        global_rdata = reg_frame_q;
        global_error = pwrite;
      end
      REG_CFG_TIMEOUTS: begin
        global_rdata = reg_timeouts_q;
        global_error = pwrite;
      end
      REG_ALARM: global_rdata[ALARM_COUNT-1:0] = reg_alarm_q;
      REG_ALARM_MASK: global_rdata[ALARM_COUNT-1:0] = reg_alarm_mask_q;
      REG_ALARM_STATUS: begin
        global_rdata[ALARM_COUNT-1:0] = reg_alarm_status_q;
        global_error = pwrite;
      end
      default: global_error = 1'b1;
    endcase
  end

  assign global_write = (reg_state == REG_IDLE) && apb_access && reg_ready_q && pwrite &&
      !apb_bad_strobe && (apb_unit == CW_UNIT_GLOBAL) && !global_error;

  // selected unit's answer
  assign sel_ack = unit_ack[reg_unit_q];
  assign sel_error = unit_error[reg_unit_q];
  assign sel_rdata = unit_rdata[reg_unit_q*CW_REG_W+:CW_REG_W];
  assign cfg_timeout = (reg_state == REG_WAIT) && !sel_ack && (reg_wait_q == REG_ACK_LIMIT);

  // access sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_state <= REG_IDLE;
      reg_req_q <= 16'h0000;
      reg_cfg_write_q <= 1'b0;
      reg_cfg_addr_q <= {CW_CFG_ADDR_W{1'b0}};
      reg_cfg_wdata_q <= {CW_REG_W{1'b0}};
      reg_unit_q <= 4'd0;
      reg_wait_q <= 4'd0;
      reg_pready_q <= 1'b0;
      reg_pslverr_q <= 1'b0;
      reg_prdata_q <= {CW_REG_W{1'b0}};
      reg_timeouts_q <= {CW_REG_W{1'b0}};
    end else begin
      reg_pready_q  <= 1'b0;
      reg_pslverr_q <= 1'b0;
      reg_prdata_q  <= {CW_REG_W{1'b0}};
      case (reg_state)
        REG_IDLE: begin
          if (apb_access) begin
            if (!reg_ready_q && !apb_status_read) begin
              reg_pready_q  <= 1'b1;
              reg_pslverr_q <= 1'b1;
            end else if (apb_bad_strobe) begin
              reg_pready_q  <= 1'b1;
              reg_pslverr_q <= 1'b1;
            end else if (apb_unit == CW_UNIT_GLOBAL) begin
              reg_pready_q  <= 1'b1;
              reg_pslverr_q <= global_error;
              reg_prdata_q  <= (global_error || pwrite) ? {CW_REG_W{1'b0}} : global_rdata;
            end else if (apb_unit_present) begin
              reg_state <= REG_WAIT;
              reg_req_q <= 16'h0001 << apb_unit;
              reg_cfg_write_q <= pwrite;
              reg_cfg_addr_q <= {paddr[CW_CFG_ADDR_W-1:2], 2'b00};
              reg_cfg_wdata_q <= pwdata;
              reg_unit_q <= apb_unit;
              reg_wait_q <= 4'd0;
            end else begin
              reg_pready_q  <= 1'b1;
              reg_pslverr_q <= 1'b1;
            end
          end
        end
        default: begin
          if (sel_ack) begin
            reg_state <= REG_IDLE;
            reg_req_q <= 16'h0000;
            reg_pready_q <= 1'b1;
            reg_pslverr_q <= sel_error;
            reg_prdata_q <= (sel_error || reg_cfg_write_q) ? {CW_REG_W{1'b0}} : sel_rdata;
          end else if (cfg_timeout) begin
            reg_state <= REG_IDLE;
            reg_req_q <= 16'h0000;
            reg_pready_q <= 1'b1;
            reg_pslverr_q <= 1'b1;
            reg_timeouts_q <= reg_timeouts_q + 1'b1;
          end else begin
            reg_wait_q <= reg_wait_q + 1'b1;
          end
        end
      endcase
    end
  end

  assign pready = reg_pready_q;
  assign pslverr = reg_pslverr_q;
  assign prdata = reg_prdata_q;

  // ready, control, frame and alarms
  assign alarm_set = {
    stat_lost_alarm,
    cfg_timeout,
    dec_overflow_alarm,
    usd_overflow_alarm,
    dsq_overflow_alarm,
    bwa_deadline_alarm,
    rng_lob_alarm,
    stat_los_alarm
  };
  assign alarm_clear = (global_write && (apb_word == REG_ALARM)) ?
      pwdata[ALARM_COUNT-1:0] : {ALARM_COUNT{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q <= 1'b0;
      reg_teqd_q <= 2'd0;
      reg_hard_q <= 1'b0;
      reg_frame_q <= {CW_REG_W{1'b0}};
      reg_alarm_q <= {ALARM_COUNT{1'b0}};
      reg_alarm_mask_q <= {ALARM_COUNT{1'b0}};
      reg_alarm_status_q <= {ALARM_COUNT{1'b0}};
    end else begin
      reg_ready_q <= &(unit_init | ~UNITS_PRESENT);
      if (dsf_sync) begin
        reg_frame_q <= dsf_sync_frame[CW_REG_W-1:0];
      end
      if (global_write && (apb_word == REG_CONTROL)) begin
        reg_teqd_q <= pwdata[1:0];
        reg_hard_q <= pwdata[CONTROL_HARD_BIT];
      end
      if (global_write && (apb_word == REG_ALARM_MASK)) begin
        reg_alarm_mask_q <= pwdata[ALARM_COUNT-1:0];
      end
      // a new alarm in the cycle of its clear stays set
      reg_alarm_q <= (reg_alarm_q & ~alarm_clear) | alarm_set;
      reg_alarm_status_q <= alarm_set;
    end
  end

  assign cfg_teqd = reg_teqd_q;
  assign cfg_hard = reg_hard_q;
  assign irq = |(reg_alarm_q & reg_alarm_mask_q);

endmodule
