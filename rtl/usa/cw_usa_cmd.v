// Window commands from burst descriptors. Each descriptor runs down a short
// pipeline that works out the receiver window and the numbers the search
// needs, then leaves as one window command and one entry of the pending
// window FIFO. The FIFO count is the number of commands whose window has not
// started yet, so the pipeline holds a command while 64 are outstanding.
// The time base counts from T0, SYNC_LAG cycles before dsf_sync arrives.
module cw_usa_cmd #(
    parameter SYNC_LAG = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         usa_enable,
    input  wire         bwa_desc_valid,
    output wire         bwa_desc_ready,
    input  wire [ 80:0] bwa_desc_data,
    input  wire         dsf_sync,
    // the scrambler seed takes 24 bits of the frame number
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 50:0] dsf_sync_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] cfg_teqd,
    input  wire [  9:0] usa_margin,
    input  wire [  9:0] usa_allowance,
    output reg          win_valid,
    output reg          win_quiet,
    output reg  [ 15:0] win_frame,
    output reg  [ 16:0] win_start,
    output reg  [ 17:0] win_length,
    output reg          win_rate,
    output wire         usa_pend_valid,
    input  wire         usa_pend_pop,
    output wire [157:0] usa_pend_ctx,
    output reg          usa_short_lead
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usa.vh"

  // time base
  reg                       usa_tb_valid;
  reg [USA_CTX_FRAME_W-1:0] usa_tb_frame;
  reg [               15:0] usa_tb_cycle;
  reg [               24:0] usa_tb_tick;
  reg [               25:0] usa_tb_tick_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_tb_valid <= 1'b0;
      usa_tb_frame <= {USA_CTX_FRAME_W{1'b0}};
      usa_tb_cycle <= 16'd0;
      usa_tb_tick <= 25'd0;
      usa_tb_tick_prev <= 26'd0;
    end else if (!usa_tb_valid) begin
      if (dsf_sync && usa_enable) begin
        usa_tb_valid <= 1'b1;
        usa_tb_frame <= dsf_sync_frame[USA_CTX_FRAME_W-1:0];
        usa_tb_cycle <= 16'd1 + SYNC_LAG[15:0];
        usa_tb_tick <= USA_LEAD_TICKS + USA_TICKS_PER_CYCLE * (SYNC_LAG[24:0] + 25'd1);
        usa_tb_tick_prev <= {1'b0, USA_LEAD_TICKS + USA_TICKS_PER_CYCLE * (SYNC_LAG[24:0] + 25'd1)} -
            {1'b0, USA_TICKS_PER_FRAME};
      end
    end else if (usa_tb_cycle == USA_FRAME_CYCLES - 16'd1) begin
      usa_tb_frame <= usa_tb_frame + 1'b1;
      usa_tb_cycle <= 16'd0;
      usa_tb_tick <= USA_LEAD_TICKS;
      usa_tb_tick_prev <= {1'b0, USA_LEAD_TICKS} - {1'b0, USA_TICKS_PER_FRAME};
    end else begin
      usa_tb_cycle <= usa_tb_cycle + 1'b1;
      usa_tb_tick <= usa_tb_tick + USA_TICKS_PER_CYCLE;
      usa_tb_tick_prev <= usa_tb_tick_prev + {1'b0, USA_TICKS_PER_CYCLE};
    end
  end

  // pipeline control
  wire usa_stall;
  reg usa_d0_valid;
  reg usa_dm_valid;
  reg usa_d1_valid;
  reg usa_d2_valid;
  reg usa_d3_valid;
  reg usa_dc_valid;
  reg usa_de_valid;
  reg usa_df_valid;
  reg usa_d4_valid;
  wire usa_room;
  wire [USA_PEND_COUNT_W-1:0] usa_pend_count;

  assign usa_room = (usa_pend_count < USA_PEND_DEPTH);
  assign usa_stall = usa_d4_valid && !usa_room;
  assign bwa_desc_ready = usa_enable && !usa_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_d0_valid <= 1'b0;
      usa_dm_valid <= 1'b0;
      usa_d1_valid <= 1'b0;
      usa_d2_valid <= 1'b0;
      usa_d3_valid <= 1'b0;
      usa_dc_valid <= 1'b0;
      usa_de_valid <= 1'b0;
      usa_df_valid <= 1'b0;
      usa_d4_valid <= 1'b0;
    end else if (!usa_stall) begin
      usa_d0_valid <= bwa_desc_valid && bwa_desc_ready;
      usa_dm_valid <= usa_d0_valid;
      usa_d1_valid <= usa_dm_valid;
      usa_d2_valid <= usa_d1_valid;
      usa_d3_valid <= usa_d2_valid;
      usa_dc_valid <= usa_d3_valid;
      usa_de_valid <= usa_dc_valid;
      usa_df_valid <= usa_de_valid;
      usa_d4_valid <= usa_df_valid;
    end
  end

  // d0: descriptor fields
  reg [  CW_SEQ_W-1:0] usa_seq_d0;
  reg [CW_FRAME_W-1:0] usa_frame_d0;
  reg [ CW_UNIT_W-1:0] usa_start_d0;
  reg [          19:0] usa_len_d0;
  reg [          20:0] usa_len_p4_d0;
  reg [          20:0] usa_len_p19_d0;
  reg [          20:0] usa_len_p1_d0;
  reg [  CW_ONU_W-1:0] usa_onu_d0;
  reg                  usa_rate_d0;
  reg                  usa_quiet_d0;

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_d0 <= bwa_desc_data[CW_DESC_SEQ_LO+:CW_SEQ_W];
      usa_frame_d0 <= bwa_desc_data[CW_DESC_FRAME_LO+:CW_FRAME_W];
      usa_start_d0 <= bwa_desc_data[CW_DESC_START_LO+:CW_UNIT_W];
      usa_len_d0 <= bwa_desc_data[CW_DESC_LEN_LO+:CW_CODED_LEN_W];
      usa_len_p4_d0 <= {1'b0, bwa_desc_data[CW_DESC_LEN_LO+:CW_CODED_LEN_W]} + 21'd4;
      usa_len_p19_d0 <= {1'b0, bwa_desc_data[CW_DESC_LEN_LO+:CW_CODED_LEN_W]} + 21'd19;
      usa_len_p1_d0 <= {1'b0, bwa_desc_data[CW_DESC_LEN_LO+:CW_CODED_LEN_W]} + 21'd1;
      usa_onu_d0 <= bwa_desc_data[CW_DESC_ONU_LO+:CW_ONU_W];
      usa_rate_d0 <= bwa_desc_data[CW_DESC_RATE];
      usa_quiet_d0 <= (bwa_desc_data[CW_DESC_KIND_LO+:2] == CW_DESC_KIND_QUIET);
    end
  end

  // dm: halves of the reciprocal products, so that each stage holds one
  // narrow multiply or one wide add
  reg [  CW_SEQ_W-1:0] usa_seq_dm;
  reg [CW_FRAME_W-1:0] usa_frame_dm;
  reg [ CW_UNIT_W-1:0] usa_start_dm;
  reg [          19:0] usa_len_dm;
  // the rounded half length at 10 Gb/s takes bits 18:1
  /* verilator lint_off UNUSEDSIGNAL */
  reg [          20:0] usa_len_p1_dm;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [          30:0] usa_units_lo_dm;
  reg [          30:0] usa_units_hi_dm;
  reg [          30:0] usa_words_lo_dm;
  reg [          30:0] usa_words_hi_dm;
  reg [  CW_ONU_W-1:0] usa_onu_dm;
  reg                  usa_rate_dm;
  reg                  usa_quiet_dm;

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_dm <= usa_seq_d0;
      usa_frame_dm <= usa_frame_d0;
      usa_start_dm <= usa_start_d0;
      usa_len_dm <= usa_len_d0;
      usa_len_p1_dm <= usa_len_p1_d0;
      usa_units_lo_dm <= usa_len_p4_d0 * USA_RECIP_5[9:0];
      usa_units_hi_dm <= usa_len_p4_d0 * USA_RECIP_5[19:10];
      usa_words_lo_dm <= usa_len_p19_d0 * USA_RECIP_5[9:0];
      usa_words_hi_dm <= usa_len_p19_d0 * USA_RECIP_5[19:10];
      usa_onu_dm <= usa_onu_d0;
      usa_rate_dm <= usa_rate_d0;
      usa_quiet_dm <= usa_quiet_d0;
    end
  end

  // d1: coded length in units and in output words
  // only the quotient bits of the reciprocal products are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               40:0] usa_units25_prod;
  wire [               40:0] usa_words_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       CW_SEQ_W-1:0] usa_seq_d1;
  reg  [      CW_UNIT_W-1:0] usa_start_d1;
  reg  [               19:0] usa_len_d1;
  reg  [   CW_WIN_LEN_W-1:0] usa_units_d1;
  reg  [               16:0] usa_words_d1;
  reg  [       CW_ONU_W-1:0] usa_onu_d1;
  reg                        usa_rate_d1;
  reg                        usa_quiet_d1;
  reg  [     CW_FRAME_W-1:0] usa_frame_delta_d1;
  reg  [USA_CTX_FRAME_W-1:0] usa_frame_ref_d1;

  assign usa_units25_prod = {usa_units_hi_dm, 10'd0} + {10'd0, usa_units_lo_dm};
  assign usa_words_prod   = {usa_words_hi_dm, 10'd0} + {10'd0, usa_words_lo_dm};

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_d1 <= usa_seq_dm;
      usa_start_d1 <= usa_start_dm;
      usa_len_d1 <= usa_len_dm;
      usa_units_d1 <= usa_rate_dm ? usa_units25_prod[USA_RECIP_5_SHIFT+:CW_WIN_LEN_W] :
          usa_len_p1_dm[CW_WIN_LEN_W:1];
      usa_words_d1 <= usa_words_prod[USA_RECIP_20_SHIFT+:17];
      usa_onu_d1 <= usa_onu_dm;
      usa_rate_d1 <= usa_rate_dm;
      usa_quiet_d1 <= usa_quiet_dm;
      // Take the reference frame in the same cycle as the difference. A
      // descriptor can wait here across a frame tick while the pipeline holds.
      usa_frame_ref_d1 <= usa_tb_frame - {{(USA_CTX_FRAME_W - 2) {1'b0}}, cfg_teqd};
      usa_frame_delta_d1 <= usa_frame_dm -
          (usa_tb_frame[CW_FRAME_W-1:0] - {{(CW_FRAME_W - 2) {1'b0}}, cfg_teqd});
    end
  end

  // d2: window in units, expected delimiter, output bits
  wire [               10:0] usa_head_d1;
  reg  [       CW_SEQ_W-1:0] usa_seq_d2;
  reg  [USA_CTX_FRAME_W-1:0] usa_frame_d2;
  reg  [      CW_UNIT_W-1:0] usa_start_d2;
  reg  [               17:0] usa_win_start_d2;
  reg  [               19:0] usa_len_d2;
  reg  [   CW_WIN_LEN_W-1:0] usa_win_len_d2;
  reg  [  USA_END_REL_W-1:0] usa_end_rel_d2;
  reg  [               15:0] usa_exp_d2;
  reg  [     USA_BITS_W-1:0] usa_out_bits_d2;
  reg  [       CW_ONU_W-1:0] usa_onu_d2;
  reg                        usa_rate_d2;
  reg                        usa_quiet_d2;

  assign usa_head_d1 = {1'b0, usa_margin} + (usa_rate_d1 ? {9'd0, USA_DELIM_UNITS_25G} :
      {8'd0, USA_DELIM_UNITS_10G});

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_d2 <= usa_seq_d1;
      usa_frame_d2 <= usa_frame_ref_d1 +
          {{(USA_CTX_FRAME_W - CW_FRAME_W) {usa_frame_delta_d1[CW_FRAME_W-1]}}, usa_frame_delta_d1};
      usa_start_d2 <= usa_start_d1;
      usa_onu_d2 <= usa_onu_d1;
      usa_rate_d2 <= usa_rate_d1;
      usa_quiet_d2 <= usa_quiet_d1;
      if (usa_quiet_d1) begin
        usa_len_d2 <= USA_DR_CODED_BYTES;
        usa_win_start_d2 <= {1'b0, usa_start_d1};
        usa_win_len_d2 <= usa_len_d1[CW_WIN_LEN_W-1:0];
        usa_end_rel_d2 <= {2'd0, usa_start_d1} + {1'b0, usa_len_d1[CW_WIN_LEN_W-1:0]};
        usa_exp_d2 <= 16'd0;
        usa_out_bits_d2 <= USA_DR_OUT_BITS;
      end else begin
        usa_len_d2 <= usa_len_d1;
        usa_win_start_d2 <= {1'b0, usa_start_d1} - {7'd0, usa_head_d1};
        usa_win_len_d2 <= usa_units_d1 + {7'd0, usa_head_d1} + {8'd0, usa_allowance};
        usa_end_rel_d2 <= {2'd0, usa_start_d1} + {1'b0, usa_units_d1} + {9'd0, usa_allowance};
        usa_exp_d2 <= usa_rate_d1 ? {usa_head_d1, 5'd0} + {2'd0, usa_head_d1, 3'd0} - 16'd64 :
            {1'b0, usa_head_d1, 4'd0} - 16'd64;
        usa_out_bits_d2 <= {usa_words_d1, 7'd0} + {2'd0, usa_words_d1, 5'd0};
      end
    end
  end

  // d3: window start and nominal end wrapped into their frames
  reg  [       CW_SEQ_W-1:0] usa_seq_d3;
  reg  [USA_CTX_FRAME_W-1:0] usa_frame_d3;
  reg  [      CW_UNIT_W-1:0] usa_start_d3;
  reg  [USA_CTX_FRAME_W-1:0] usa_win_frame_d3;
  reg  [      CW_UNIT_W-1:0] usa_win_start_d3;
  reg  [USA_CTX_FRAME_W-1:0] usa_end_frame_d3;
  reg  [      CW_UNIT_W-1:0] usa_end_unit_d3;
  reg  [               19:0] usa_len_d3;
  reg  [   CW_WIN_LEN_W-1:0] usa_win_len_d3;
  reg  [               15:0] usa_exp_d3;
  reg  [     USA_BITS_W-1:0] usa_out_bits_d3;
  reg  [       CW_ONU_W-1:0] usa_onu_d3;
  reg                        usa_rate_d3;
  reg                        usa_quiet_d3;
  wire [  USA_END_REL_W-1:0] usa_frame_units;
  wire                       usa_end_past1_d2;
  wire                       usa_end_past2_d2;
  wire                       usa_end_past3_d2;
  wire                       usa_end_past4_d2;

  assign usa_frame_units  = {2'd0, USA_UNITS_PER_FRAME};
  assign usa_end_past1_d2 = usa_end_rel_d2 >= usa_frame_units;
  assign usa_end_past2_d2 = usa_end_rel_d2 >= USA_UNITS_2_FRAMES;
  assign usa_end_past3_d2 = usa_end_rel_d2 >= USA_UNITS_3_FRAMES;
  assign usa_end_past4_d2 = usa_end_rel_d2 >= USA_UNITS_4_FRAMES;

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_d3 <= usa_seq_d2;
      usa_frame_d3 <= usa_frame_d2;
      usa_start_d3 <= usa_start_d2;
      usa_len_d3 <= usa_len_d2;
      usa_win_len_d3 <= usa_win_len_d2;
      usa_exp_d3 <= usa_exp_d2;
      usa_out_bits_d3 <= usa_out_bits_d2;
      usa_onu_d3 <= usa_onu_d2;
      usa_rate_d3 <= usa_rate_d2;
      usa_quiet_d3 <= usa_quiet_d2;
      // a window that opens before unit 0 belongs to the previous frame
      if (usa_win_start_d2[17]) begin
        usa_win_start_d3 <= usa_win_start_d2[CW_UNIT_W-1:0] + USA_UNITS_PER_FRAME;
        usa_win_frame_d3 <= usa_frame_d2 - 1'b1;
      end else begin
        usa_win_start_d3 <= usa_win_start_d2[CW_UNIT_W-1:0];
        usa_win_frame_d3 <= usa_frame_d2;
      end
      if (usa_end_past4_d2) begin
        usa_end_unit_d3  <= usa_end_rel_d2[CW_UNIT_W-1:0] - USA_UNITS_4_FRAMES[CW_UNIT_W-1:0];
        usa_end_frame_d3 <= usa_frame_d2 + {{(USA_CTX_FRAME_W - 3) {1'b0}}, 3'd4};
      end else if (usa_end_past3_d2) begin
        usa_end_unit_d3  <= usa_end_rel_d2[CW_UNIT_W-1:0] - USA_UNITS_3_FRAMES[CW_UNIT_W-1:0];
        usa_end_frame_d3 <= usa_frame_d2 + {{(USA_CTX_FRAME_W - 3) {1'b0}}, 3'd3};
      end else if (usa_end_past2_d2) begin
        usa_end_unit_d3  <= usa_end_rel_d2[CW_UNIT_W-1:0] - USA_UNITS_2_FRAMES[CW_UNIT_W-1:0];
        usa_end_frame_d3 <= usa_frame_d2 + {{(USA_CTX_FRAME_W - 3) {1'b0}}, 3'd2};
      end else if (usa_end_past1_d2) begin
        usa_end_unit_d3  <= usa_end_rel_d2[CW_UNIT_W-1:0] - USA_UNITS_PER_FRAME;
        usa_end_frame_d3 <= usa_frame_d2 + {{(USA_CTX_FRAME_W - 3) {1'b0}}, 3'd1};
      end else begin
        usa_end_unit_d3  <= usa_end_rel_d2[CW_UNIT_W-1:0];
        usa_end_frame_d3 <= usa_frame_d2;
      end
    end
  end

  // dc: no window opens before the previous one ends
  reg                        usa_last_valid;
  reg  [USA_CTX_FRAME_W-1:0] usa_last_frame;
  reg  [      CW_UNIT_W-1:0] usa_last_unit;
  reg  [USA_CTX_FRAME_W-1:0] usa_line_frame;
  wire [USA_CTX_FRAME_W-1:0] usa_start_gap_d3;
  wire [USA_CTX_FRAME_W-1:0] usa_end_gap_d3;
  wire [USA_CTX_FRAME_W-1:0] usa_last_age;
  wire                       usa_start_inside_d3;
  wire                       usa_end_inside_d3;
  wire                       usa_last_old;

  assign usa_start_gap_d3 = usa_win_frame_d3 - usa_last_frame;
  assign usa_end_gap_d3 = usa_end_frame_d3 - usa_last_frame;
  assign usa_last_age = usa_line_frame - usa_last_frame;
  assign usa_start_inside_d3 = usa_last_valid && (usa_start_gap_d3[USA_CTX_FRAME_W-1] ||
      (usa_win_frame_d3 == usa_last_frame && usa_win_start_d3 < usa_last_unit));
  assign usa_end_inside_d3 = usa_last_valid && (usa_end_gap_d3[USA_CTX_FRAME_W-1] ||
      (usa_end_frame_d3 == usa_last_frame && usa_end_unit_d3 <= usa_last_unit));
  assign usa_last_old = usa_tb_valid && !usa_last_age[USA_CTX_FRAME_W-1] &&
      (usa_last_age >= USA_END_AGE_FRAMES);

  // The end is forgotten once the line is well past it, so that frame
  // numbers 2^23 apart after a long idle spell never compare the wrong way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_last_valid <= 1'b0;
      usa_last_frame <= {USA_CTX_FRAME_W{1'b0}};
      usa_last_unit  <= {CW_UNIT_W{1'b0}};
      usa_line_frame <= {USA_CTX_FRAME_W{1'b0}};
    end else begin
      usa_line_frame <= usa_tb_frame - {{(USA_CTX_FRAME_W - 2) {1'b0}}, cfg_teqd};
      if (usa_d3_valid && !usa_stall) begin
        usa_last_valid <= 1'b1;
        if (!usa_end_inside_d3) begin
          usa_last_frame <= usa_end_frame_d3;
          usa_last_unit  <= usa_end_unit_d3;
        end else if (usa_last_unit == USA_UNITS_PER_FRAME - 1'b1) begin
          usa_last_frame <= usa_last_frame + 1'b1;
          usa_last_unit  <= {CW_UNIT_W{1'b0}};
        end else begin
          usa_last_unit <= usa_last_unit + 1'b1;
        end
      end else if (usa_last_old) begin
        usa_last_valid <= 1'b0;
      end
    end
  end

  reg [        CW_SEQ_W-1:0] usa_seq_dc;
  reg [ USA_CTX_FRAME_W-1:0] usa_frame_dc;
  reg [       CW_UNIT_W-1:0] usa_start_dc;
  reg [      CW_FRAME_W-1:0] usa_win_frame_dc;
  reg [       CW_UNIT_W-1:0] usa_win_start_dc;
  reg                        usa_clip_dc;
  reg                        usa_inside_dc;
  reg [    CW_WIN_LEN_W-1:0] usa_clip_units_dc;
  reg [USA_CLIP_FRAME_W-1:0] usa_clip_frames_dc;
  reg [                19:0] usa_len_dc;
  reg [    CW_WIN_LEN_W-1:0] usa_win_len_dc;
  reg [                15:0] usa_exp_dc;
  reg [      USA_BITS_W-1:0] usa_out_bits_dc;
  reg [        CW_ONU_W-1:0] usa_onu_dc;
  reg                        usa_rate_dc;
  reg                        usa_quiet_dc;

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_dc <= usa_seq_d3;
      usa_frame_dc <= usa_frame_d3;
      usa_start_dc <= usa_start_d3;
      usa_len_dc <= usa_len_d3;
      usa_win_len_dc <= usa_win_len_d3;
      usa_exp_dc <= usa_exp_d3;
      usa_out_bits_dc <= usa_out_bits_d3;
      usa_onu_dc <= usa_onu_d3;
      usa_rate_dc <= usa_rate_d3;
      usa_quiet_dc <= usa_quiet_d3;
      usa_clip_dc <= usa_start_inside_d3 || usa_end_inside_d3;
      usa_inside_dc <= usa_end_inside_d3;
      // the clip in units is these frames plus this unit difference
      usa_clip_units_dc <= {1'b0, usa_last_unit} - {1'b0, usa_win_start_d3};
      usa_clip_frames_dc <= usa_last_frame[USA_CLIP_FRAME_W-1:0] -
          usa_win_frame_d3[USA_CLIP_FRAME_W-1:0];
      if (usa_start_inside_d3 || usa_end_inside_d3) begin
        usa_win_frame_dc <= usa_last_frame[CW_FRAME_W-1:0];
        usa_win_start_dc <= usa_last_unit;
      end else begin
        usa_win_frame_dc <= usa_win_frame_d3[CW_FRAME_W-1:0];
        usa_win_start_dc <= usa_win_start_d3;
      end
    end
  end

  // de: clipped length, and the clip in bits
  reg  [CW_WIN_LEN_W-1:0] usa_frames_units_dc;
  reg  [  USA_BITS_W-1:0] usa_frames_bits_dc;
  wire [  USA_BITS_W-1:0] usa_clip_units_ext_dc;

  always @* begin
    case (usa_clip_frames_dc)
      3'd1: begin
        usa_frames_units_dc = 18'd78125;
        usa_frames_bits_dc  = usa_rate_dc ? 24'd3125000 : 24'd1250000;
      end
      3'd2: begin
        usa_frames_units_dc = 18'd156250;
        usa_frames_bits_dc  = usa_rate_dc ? 24'd6250000 : 24'd2500000;
      end
      3'd3: begin
        usa_frames_units_dc = 18'd234375;
        usa_frames_bits_dc  = usa_rate_dc ? 24'd9375000 : 24'd3750000;
      end
      // 312,500 units taken modulo 2^18 like every window length
      3'd4: begin
        usa_frames_units_dc = 18'd50356;
        usa_frames_bits_dc  = usa_rate_dc ? 24'd12500000 : 24'd5000000;
      end
      default: begin
        usa_frames_units_dc = 18'd0;
        usa_frames_bits_dc  = 24'd0;
      end
    endcase
  end

  assign usa_clip_units_ext_dc = {
    {(USA_BITS_W - CW_WIN_LEN_W) {usa_clip_units_dc[CW_WIN_LEN_W-1]}}, usa_clip_units_dc
  };

  reg [       CW_SEQ_W-1:0] usa_seq_de;
  reg [USA_CTX_FRAME_W-1:0] usa_frame_de;
  reg [      CW_UNIT_W-1:0] usa_start_de;
  reg [     CW_FRAME_W-1:0] usa_win_frame_de;
  reg [      CW_UNIT_W-1:0] usa_win_start_de;
  reg [     USA_BITS_W-1:0] usa_clip_bits_de;
  reg [               19:0] usa_len_de;
  reg [   CW_WIN_LEN_W-1:0] usa_win_len_de;
  reg [               15:0] usa_exp_de;
  reg [     USA_BITS_W-1:0] usa_out_bits_de;
  reg [       CW_ONU_W-1:0] usa_onu_de;
  reg                       usa_rate_de;
  reg                       usa_quiet_de;

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_de <= usa_seq_dc;
      usa_frame_de <= usa_frame_dc;
      usa_start_de <= usa_start_dc;
      usa_win_frame_de <= usa_win_frame_dc;
      usa_win_start_de <= usa_win_start_dc;
      usa_len_de <= usa_len_dc;
      usa_exp_de <= usa_exp_dc;
      usa_out_bits_de <= usa_out_bits_dc;
      usa_onu_de <= usa_onu_dc;
      usa_rate_de <= usa_rate_dc;
      usa_quiet_de <= usa_quiet_dc;
      // a window wholly inside the previous one keeps a single unit
      if (usa_inside_dc) begin
        usa_win_len_de <= {{(CW_WIN_LEN_W - 1) {1'b0}}, 1'b1};
      end else if (usa_clip_dc) begin
        usa_win_len_de <= usa_win_len_dc - usa_clip_units_dc - usa_frames_units_dc;
      end else begin
        usa_win_len_de <= usa_win_len_dc;
      end
      if (!usa_clip_dc) begin
        usa_clip_bits_de <= {USA_BITS_W{1'b0}};
      end else if (usa_rate_dc) begin
        usa_clip_bits_de <= (usa_clip_units_ext_dc << 5) + (usa_clip_units_ext_dc << 3) +
            usa_frames_bits_dc;
      end else begin
        usa_clip_bits_de <= (usa_clip_units_ext_dc << 4) + usa_frames_bits_dc;
      end
    end
  end

  // df: expected delimiter and window length in bits of the clipped window
  reg  [       CW_SEQ_W-1:0] usa_seq_df;
  reg  [USA_CTX_FRAME_W-1:0] usa_frame_df;
  reg  [      CW_UNIT_W-1:0] usa_start_df;
  reg  [     CW_FRAME_W-1:0] usa_win_frame_df;
  reg  [      CW_UNIT_W-1:0] usa_win_start_df;
  reg  [               19:0] usa_len_df;
  reg  [   CW_WIN_LEN_W-1:0] usa_win_len_df;
  reg  [  USA_CTX_EXP_W-1:0] usa_exp_df;
  reg  [     USA_BITS_W-1:0] usa_out_bits_df;
  reg  [     USA_BITS_W-1:0] usa_win_bits_df;
  reg  [       CW_ONU_W-1:0] usa_onu_df;
  reg                        usa_rate_df;
  reg                        usa_quiet_df;
  wire [     USA_BITS_W-1:0] usa_win_len_ext_de;

  assign usa_win_len_ext_de = {{(USA_BITS_W - CW_WIN_LEN_W) {1'b0}}, usa_win_len_de};

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_df <= usa_seq_de;
      usa_frame_df <= usa_frame_de;
      usa_start_df <= usa_start_de;
      usa_win_frame_df <= usa_win_frame_de;
      usa_win_start_df <= usa_win_start_de;
      usa_len_df <= usa_len_de;
      usa_win_len_df <= usa_win_len_de;
      usa_exp_df <= {{(USA_CTX_EXP_W - 16) {1'b0}}, usa_exp_de} - usa_clip_bits_de;
      usa_out_bits_df <= usa_out_bits_de;
      usa_win_bits_df <= usa_rate_de ? (usa_win_len_ext_de << 5) + (usa_win_len_ext_de << 3) :
          usa_win_len_ext_de << 4;
      usa_onu_df <= usa_onu_de;
      usa_rate_df <= usa_rate_de;
      usa_quiet_df <= usa_quiet_de;
    end
  end

  // d4: issue, with the opening time in ticks for the lead check
  reg  [       CW_SEQ_W-1:0] usa_seq_d4;
  reg  [USA_CTX_FRAME_W-1:0] usa_frame_d4;
  reg  [      CW_UNIT_W-1:0] usa_start_d4;
  reg  [     CW_FRAME_W-1:0] usa_win_frame_d4;
  reg  [     CW_FRAME_W-1:0] usa_open_frame_d4;
  reg  [      CW_UNIT_W-1:0] usa_win_start_d4;
  reg  [               24:0] usa_open_tick_d4;
  reg  [               19:0] usa_len_d4;
  reg  [   CW_WIN_LEN_W-1:0] usa_win_len_d4;
  reg  [  USA_CTX_EXP_W-1:0] usa_exp_d4;
  reg  [     USA_BITS_W-1:0] usa_out_bits_d4;
  reg  [     USA_BITS_W-1:0] usa_win_bits_d4;
  reg  [       CW_ONU_W-1:0] usa_onu_d4;
  reg                        usa_rate_d4;
  reg                        usa_quiet_d4;
  wire [               24:0] usa_win_start_ext_df;

  assign usa_win_start_ext_df = {8'd0, usa_win_start_df};

  always @(posedge clk) begin
    if (!usa_stall) begin
      usa_seq_d4 <= usa_seq_df;
      usa_frame_d4 <= usa_frame_df;
      usa_start_d4 <= usa_start_df;
      usa_win_frame_d4 <= usa_win_frame_df;
      usa_open_frame_d4 <= usa_win_frame_df + {14'd0, cfg_teqd};
      usa_win_start_d4 <= usa_win_start_df;
      usa_open_tick_d4 <= (usa_win_start_ext_df << 6) + (usa_win_start_ext_df << 3);
      usa_len_d4 <= usa_len_df;
      usa_win_len_d4 <= usa_win_len_df;
      usa_exp_d4 <= usa_exp_df;
      usa_out_bits_d4 <= usa_out_bits_df;
      usa_win_bits_d4 <= usa_win_bits_df;
      usa_onu_d4 <= usa_onu_df;
      usa_rate_d4 <= usa_rate_df;
      usa_quiet_d4 <= usa_quiet_df;
    end
  end

  // lead check against the live time base
  wire        usa_issue;
  wire [15:0] usa_frames_ahead;
  wire        usa_lead_ok;

  assign usa_issue = usa_d4_valid && usa_room;
  assign usa_frames_ahead = usa_open_frame_d4 - usa_tb_frame[15:0];
  assign usa_lead_ok = usa_frames_ahead[15] ? 1'b0 :
      (usa_frames_ahead == 16'd0) ? (usa_open_tick_d4 >= usa_tb_tick) :
      (usa_frames_ahead == 16'd1) ?
      ($signed(
      {1'b0, usa_open_tick_d4}
  ) >= $signed(
      usa_tb_tick_prev
  )) : 1'b1;

  // The command leaves three cycles after issue, when its pending entry is
  // at the FIFO output, so a receiver that starts the window at once (a late
  // map) still finds it there.
  reg                 usa_cmd_valid_o1;
  reg                 usa_cmd_valid_o2;
  reg [USA_CMD_W-1:0] usa_cmd_o1;
  reg [USA_CMD_W-1:0] usa_cmd_o2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_cmd_valid_o1 <= 1'b0;
      usa_cmd_valid_o2 <= 1'b0;
      win_valid <= 1'b0;
      usa_short_lead <= 1'b0;
    end else begin
      usa_cmd_valid_o1 <= usa_issue;
      usa_cmd_valid_o2 <= usa_cmd_valid_o1;
      win_valid <= usa_cmd_valid_o2;
      usa_short_lead <= usa_issue && usa_tb_valid && !usa_lead_ok;
    end
  end

  always @(posedge clk) begin
    if (usa_issue) begin
      usa_cmd_o1 <= {usa_quiet_d4, usa_win_frame_d4, usa_win_start_d4, usa_win_len_d4, usa_rate_d4};
    end
    if (usa_cmd_valid_o1) begin
      usa_cmd_o2 <= usa_cmd_o1;
    end
    if (usa_cmd_valid_o2) begin
      {win_quiet, win_frame, win_start, win_length, win_rate} <= usa_cmd_o2;
    end
  end

  // pending windows
  wire usa_pend_in_ready;
  wire [USA_CTX_W-1:0] usa_pend_in;

  assign usa_pend_in = {
    usa_seq_d4,
    usa_frame_d4,
    usa_start_d4,
    usa_len_d4,
    usa_onu_d4,
    usa_quiet_d4,
    usa_exp_d4,
    usa_win_bits_d4,
    usa_out_bits_d4
  };

  // the issue rule keeps the count at 64 or less, below the FIFO's capacity
  /* verilator lint_off UNUSEDSIGNAL */
  wire usa_pend_in_ready_unused = usa_pend_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo_ram #(
      .WIDTH(USA_CTX_W),
      .DEPTH(USA_PEND_DEPTH)
  ) u_pend (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (usa_issue),
      .fifo_in_ready (usa_pend_in_ready),
      .fifo_in_data  (usa_pend_in),
      .fifo_out_valid(usa_pend_valid),
      .fifo_out_ready(usa_pend_pop),
      .fifo_out_data (usa_pend_ctx),
      .fifo_count    (usa_pend_count)
  );

endmodule
