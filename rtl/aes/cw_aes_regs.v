// AES registers and key-slot state. Keys are staged in four words and copied
// into the key table by KEY_WRITE. A switch armed for an ONU flips its active
// slot in the first TC frame the framer starts at or past the switch frame,
// and the slot that went inactive stays locked for Teqd + 3 frame syncs.
module cw_aes_regs #(
    parameter ONU_COUNT = 128,
    parameter ADDR_W = $clog2(2 * ONU_COUNT)
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 aes_cfg_req,
    input  wire                 aes_cfg_write,
    input  wire [         19:0] aes_cfg_addr,
    input  wire [         31:0] aes_cfg_wdata,
    output reg                  aes_cfg_ack,
    output reg  [         31:0] aes_cfg_rdata,
    output reg                  aes_cfg_error,
    output reg                  key_wr_en,
    output reg  [   ADDR_W-1:0] key_wr_addr,
    output reg  [        127:0] key_wr_data,
    input  wire [         31:0] dsf_build_frame,
    input  wire                 dsf_sync,
    input  wire [          1:0] cfg_teqd,
    input  wire                 us_unmatched,
    output reg  [ONU_COUNT-1:0] aes_key_slot,
    output reg                  dsf_crypt_enable
);

  `include "cw_aes_defs.vh"

  localparam ONU_W = 8;
  localparam ONU_AW = $clog2(ONU_COUNT);
  localparam STATE_W = 10;
  localparam [ONU_W:0] ONU_LIMIT = ONU_COUNT[ONU_W:0];
  localparam [STATE_W-1:0] STATE_LIMIT = ONU_COUNT[STATE_W-1:0];

  reg [127:0] key_stage;
  reg [31:0] switch_frame;
  reg [ONU_COUNT-1:0] slot_active;
  reg [ONU_COUNT-1:0] slot_armed;
  reg [AES_LOCK_W*ONU_COUNT-1:0] lock_left;
  reg [31:0] unmatched_count;
  reg [ONU_COUNT-1:0] slot_sampled;
  reg [31:0] build_frame_q;
  reg switch_reached;

  // request fields
  wire cfg_take = aes_cfg_req && !aes_cfg_ack;
  wire [ONU_W-1:0] cfg_onu = aes_cfg_wdata[ONU_W-1:0];
  wire cfg_slot = aes_cfg_wdata[8];
  wire cfg_onu_ok = {1'b0, cfg_onu} < ONU_LIMIT;
  wire [ONU_AW-1:0] cfg_onu_index = cfg_onu[ONU_AW-1:0];
  wire [STATE_W-1:0] cfg_state_index = aes_cfg_addr[11:2];
  wire cfg_state_window = aes_cfg_addr[19:12] == AES_WIN_ONU_STATE;
  wire cfg_state_ok = cfg_state_index < STATE_LIMIT;
  wire onu_active = slot_active[cfg_onu_index];
  wire onu_armed = slot_armed[cfg_onu_index];
  wire [AES_LOCK_W-1:0] onu_lock = lock_left[AES_LOCK_W*cfg_onu_index+:AES_LOCK_W];
  wire                       key_write_ok = cfg_onu_ok && cfg_slot != onu_active && !onu_armed &&
      onu_lock == {AES_LOCK_W{1'b0}};
  wire arm_ok = cfg_onu_ok && !onu_armed;
  wire any_armed = |slot_armed;

  // ONU state readback
  wire [ONU_AW-1:0] state_onu = cfg_state_index[ONU_AW-1:0];
  wire [AES_LOCK_W-1:0] state_lock = lock_left[AES_LOCK_W*state_onu+:AES_LOCK_W];
  wire [31:0] state_word = {
    25'd0,
    state_lock,
    1'b0,
    state_lock != {AES_LOCK_W{1'b0}},
    slot_armed[state_onu],
    slot_active[state_onu]
  };

  // configuration port
  reg cfg_error_n;
  reg [31:0] cfg_rdata_n;

  always @(*) begin
    cfg_error_n = 1'b0;
    cfg_rdata_n = 32'd0;
    if (cfg_state_window) begin
      cfg_error_n = aes_cfg_write || !cfg_state_ok;
      cfg_rdata_n = cfg_error_n ? 32'd0 : state_word;
    end else begin
      case (aes_cfg_addr)
        AES_REG_KEY0, AES_REG_KEY1, AES_REG_KEY2, AES_REG_KEY3: begin
        end
        AES_REG_KEY_WRITE: cfg_error_n = aes_cfg_write && !key_write_ok;
        AES_REG_SWITCH_FRAME: begin
          cfg_error_n = aes_cfg_write && any_armed;
          cfg_rdata_n = aes_cfg_write ? 32'd0 : switch_frame;
        end
        AES_REG_SWITCH_ARM: cfg_error_n = aes_cfg_write && !arm_ok;
        AES_REG_CONTROL: cfg_rdata_n = aes_cfg_write ? 32'd0 : {31'd0, dsf_crypt_enable};
        AES_REG_STATUS: begin
          cfg_error_n = aes_cfg_write;
          cfg_rdata_n = aes_cfg_write ? 32'd0 : {31'd0, any_armed};
        end
        AES_REG_US_UNMATCHED: begin
          cfg_error_n = aes_cfg_write;
          cfg_rdata_n = aes_cfg_write ? 32'd0 : unmatched_count;
        end
        default: cfg_error_n = 1'b1;
      endcase
    end
  end

  wire do_write = cfg_take && aes_cfg_write && !cfg_error_n;
  wire do_key_write = do_write && aes_cfg_addr == AES_REG_KEY_WRITE;
  wire do_arm = do_write && aes_cfg_addr == AES_REG_SWITCH_ARM && !cfg_state_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aes_cfg_ack <= 1'b0;
      aes_cfg_rdata <= 32'd0;
      aes_cfg_error <= 1'b0;
      key_stage <= 128'd0;
      switch_frame <= 32'd0;
      dsf_crypt_enable <= 1'b0;
      key_wr_en <= 1'b0;
      key_wr_addr <= {ADDR_W{1'b0}};
      key_wr_data <= 128'd0;
    end else begin
      aes_cfg_ack <= cfg_take;
      aes_cfg_rdata <= cfg_take ? cfg_rdata_n : 32'd0;
      aes_cfg_error <= cfg_take && cfg_error_n;
      key_wr_en <= do_key_write;
      if (do_key_write) begin
        key_wr_addr <= {cfg_onu_index, cfg_slot};
        key_wr_data <= key_stage;
      end
      if (do_write && !cfg_state_window) begin
        case (aes_cfg_addr)
          AES_REG_KEY0: key_stage[127:96] <= aes_cfg_wdata;
          AES_REG_KEY1: key_stage[95:64] <= aes_cfg_wdata;
          AES_REG_KEY2: key_stage[63:32] <= aes_cfg_wdata;
          AES_REG_KEY3: key_stage[31:0] <= aes_cfg_wdata;
          AES_REG_SWITCH_FRAME: switch_frame <= aes_cfg_wdata;
          AES_REG_CONTROL: dsf_crypt_enable <= aes_cfg_wdata[0];
          default: begin
          end
        endcase
      end
    end
  end

  // Switch. The framer takes aes_key_slot in the cycle its frame counter
  // moves on, so the value of the cycle before is what we commit.
  wire frame_started = dsf_build_frame != build_frame_q;
  // only the sign of the distance is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] frames_past = dsf_build_frame - switch_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ONU_COUNT-1:0] slot_arm = {{(ONU_COUNT - 1) {1'b0}}, do_arm} << cfg_onu_index;
  wire [ONU_COUNT-1:0] slot_committed = frame_started ? (slot_sampled ^ slot_active) :
      {ONU_COUNT{1'b0}};
  wire [AES_LOCK_W-1:0] lock_start = {1'b0, cfg_teqd} + AES_LOCK_EXTRA[AES_LOCK_W-1:0];

  integer onu;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active <= {ONU_COUNT{1'b0}};
      slot_armed <= {ONU_COUNT{1'b0}};
      slot_sampled <= {ONU_COUNT{1'b0}};
      aes_key_slot <= {ONU_COUNT{1'b0}};
      lock_left <= {(AES_LOCK_W * ONU_COUNT) {1'b0}};
      build_frame_q <= 32'd0;
      switch_reached <= 1'b0;
      unmatched_count <= 32'd0;
    end else begin
      build_frame_q <= dsf_build_frame;
      switch_reached <= !frames_past[31];
      slot_sampled <= aes_key_slot;
      slot_active <= slot_active ^ slot_committed;
      aes_key_slot <= slot_active ^ (slot_armed & {ONU_COUNT{switch_reached}});
      for (onu = 0; onu < ONU_COUNT; onu = onu + 1) begin
        if (slot_committed[onu]) begin
          slot_armed[onu] <= 1'b0;
          lock_left[AES_LOCK_W*onu+:AES_LOCK_W] <= lock_start;
        end else begin
          if (slot_arm[onu]) begin
            slot_armed[onu] <= 1'b1;
          end
          if (dsf_sync && lock_left[AES_LOCK_W*onu+:AES_LOCK_W] != {AES_LOCK_W{1'b0}}) begin
            lock_left[AES_LOCK_W*onu+:AES_LOCK_W] <= lock_left[AES_LOCK_W*onu+:AES_LOCK_W] - 1'b1;
          end
        end
      end
      if (us_unmatched) begin
        unmatched_count <= unmatched_count + 1'b1;
      end
    end
  end

endmodule
