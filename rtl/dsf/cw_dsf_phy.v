// Downstream PHY stage. Coded words are scrambled as they arrive, with the LFSR
// stepped by the word's bit count, and the first word of a frame is preceded
// by the 34-byte PSBd in two pieces. A byte gearbox packs everything into
// 160-bit words without gaps, and an output FIFO fills to START_WORDS before
// the first ser_valid so that later ready cycles always find a word.
module cw_dsf_phy #(
    parameter FIFO_DEPTH  = 256,
    parameter START_WORDS = 128
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enc_valid,
    output wire         enc_ready,
    input  wire [255:0] enc_data,
    input  wire [  5:0] enc_bytes,
    input  wire         enc_cw_last,
    input  wire         enc_frame_first,
    input  wire         enc_frame_last,
    input  wire [ 50:0] enc_frame,
    input  wire [ 31:0] dsf_pon_id,
    input  wire [  7:0] dsf_profile,
    output wire         ser_valid,
    input  wire         ser_ready,
    output wire [159:0] ser_data,
    output wire         dsf_sync,
    output reg  [ 50:0] dsf_sync_frame,
    output reg          dsf_underrun
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_dsf_defs.vh"

  localparam FIFO_W = CW_SER_W + 1;
  localparam FIFO_CNT_W = $clog2(FIFO_DEPTH + 4);
  localparam [FIFO_CNT_W-1:0] START_LEVEL = START_WORDS;
  localparam [DSF_GEAR_CNT_W-1:0] SER_BYTES = CW_SER_BYTES;
  localparam [DSF_GEAR_CNT_W-1:0] GEAR_ROOM = DSF_GEAR_ROOM;

  // the PSBd is written first byte leftmost, the bus wants byte 0 lowest
  function [DSF_PSBD_W-1:0] psbd_bus_order;
    input [DSF_PSBD_W-1:0] value;
    integer index;
    begin
      for (index = 0; index < DSF_PSBD_W / 8; index = index + 1) begin
        psbd_bus_order[8*index+:8] = value[DSF_PSBD_W-8-8*index+:8];
      end
    end
  endfunction

  // Keystream for one 32-byte word, then the register after 128 and after 256
  // bits. Line bit k is bit 7 - k % 8 of byte k / 8, since bytes go out MSB
  // first.
  function [CW_WORD_W+2*CW_SCR_W-1:0] scr_step;
    input [CW_SCR_W-1:0] start;
    integer bit_index;
    reg [CW_SCR_W-1:0] state;
    reg [CW_SCR_W-1:0] half;
    reg [CW_WORD_W-1:0] stream;
    reg feedback;
    begin
      state = start;
      half  = start;
      for (bit_index = 0; bit_index < CW_WORD_W; bit_index = bit_index + 1) begin
        feedback = state[CW_SCR_W-1] ^ state[CW_SCR_TAP];
        state = {state[CW_SCR_W-2:0], feedback};
        stream[8*(bit_index/8)+7-(bit_index%8)] = feedback;
        if (bit_index == CW_WORD_W / 2 - 1) begin
          half = state;
        end
      end
      scr_step = {state, half, stream};
    end
  endfunction

  // scramble stage
  reg                                dsf_valid_s1;
  reg     [           CW_WORD_W-1:0] dsf_data_s1;
  reg     [      DSF_GEAR_CNT_W-1:0] dsf_bytes_s1;
  reg                                dsf_first_s1;
  reg     [      CW_FRAME_CNT_W-1:0] dsf_frame_s1;
  reg     [          DSF_PSBD_W-1:0] dsf_psbd_s1;
  reg     [            CW_SCR_W-1:0] dsf_scr;
  wire                               dsf_take_s1;
  wire                               dsf_load_s0;
  wire    [            CW_SCR_W-1:0] dsf_scr_start_s0;
  wire    [CW_WORD_W+2*CW_SCR_W-1:0] dsf_scr_out_s0;
  reg     [           CW_WORD_W-1:0] dsf_byte_mask_s0;
  wire    [                    63:0] dsf_counter_struct_s0;
  wire    [                    63:0] dsf_pon_struct_s0;
  wire    [                    63:0] dsf_oper_struct_s0;
  integer                            byte_index;

  assign enc_ready = !dsf_valid_s1 || dsf_take_s1;
  assign dsf_load_s0 = enc_valid && enc_ready;
  assign dsf_scr_start_s0 = enc_frame_first ? {enc_frame, CW_SCR_DS_FILL} : dsf_scr;
  assign dsf_scr_out_s0 = scr_step(dsf_scr_start_s0);

  always @(*) begin
    for (byte_index = 0; byte_index < CW_WORD_BYTES; byte_index = byte_index + 1) begin
      dsf_byte_mask_s0[8*byte_index+:8] = (byte_index < enc_bytes) ? 8'hff : 8'h00;
    end
  end

  // PSBd structures
  cw_hec_gen u_hec_counter (
      .hec_fields(enc_frame),
      .hec_struct(dsf_counter_struct_s0)
  );

  cw_hec_gen u_hec_pon (
      .hec_fields({dsf_pon_id, 19'd0}),
      .hec_struct(dsf_pon_struct_s0)
  );

  cw_hec_gen u_hec_oper (
      .hec_fields({dsf_profile, 43'd0}),
      .hec_struct(dsf_oper_struct_s0)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_valid_s1 <= 1'b0;
      dsf_data_s1 <= {CW_WORD_W{1'b0}};
      dsf_bytes_s1 <= {DSF_GEAR_CNT_W{1'b0}};
      dsf_first_s1 <= 1'b0;
      dsf_frame_s1 <= {CW_FRAME_CNT_W{1'b0}};
      dsf_psbd_s1 <= {DSF_PSBD_W{1'b0}};
      dsf_scr <= {CW_SCR_W{1'b0}};
    end else begin
      if (dsf_load_s0) begin
        dsf_valid_s1 <= 1'b1;
        dsf_data_s1 <= (enc_data ^ dsf_scr_out_s0[CW_WORD_W-1:0]) & dsf_byte_mask_s0;
        dsf_bytes_s1 <= enc_bytes;
        dsf_first_s1 <= enc_frame_first;
        dsf_frame_s1 <= enc_frame;
        dsf_scr <= (enc_bytes == 6'd32) ? dsf_scr_out_s0[CW_WORD_W+2*CW_SCR_W-1:CW_WORD_W+CW_SCR_W] :
            dsf_scr_out_s0[CW_WORD_W+CW_SCR_W-1:CW_WORD_W];
        if (enc_frame_first) begin
          dsf_psbd_s1 <= psbd_bus_order({CW_PSYNC, dsf_counter_struct_s0, dsf_pon_struct_s0,
                                         dsf_oper_struct_s0});
        end
      end else if (dsf_take_s1) begin
        dsf_valid_s1 <= 1'b0;
      end
    end
  end

  // gearbox input: PSBd pieces ahead of a frame's first word
  reg  [   DSF_PHASE_W-1:0] dsf_phase;
  reg  [     CW_WORD_W-1:0] dsf_chunk_s1;
  reg  [DSF_GEAR_CNT_W-1:0] dsf_chunk_bytes_s1;
  reg                       dsf_chunk_psbd_s1;
  reg                       dsf_chunk_word_s1;
  wire                      dsf_accept_s1;

  always @(*) begin
    dsf_chunk_s1 = dsf_data_s1;
    dsf_chunk_bytes_s1 = dsf_bytes_s1;
    dsf_chunk_psbd_s1 = 1'b0;
    dsf_chunk_word_s1 = 1'b1;
    if (dsf_first_s1 && dsf_phase == DSF_PHASE_PSBD_A) begin
      dsf_chunk_s1 = dsf_psbd_s1[CW_WORD_W-1:0];
      dsf_chunk_bytes_s1 = DSF_PSBD_A_BYTES;
      dsf_chunk_psbd_s1 = 1'b1;
      dsf_chunk_word_s1 = 1'b0;
    end else if (dsf_first_s1 && dsf_phase == DSF_PHASE_PSBD_B) begin
      dsf_chunk_s1 = {{(CW_WORD_W - 16) {1'b0}}, dsf_psbd_s1[DSF_PSBD_W-1:CW_WORD_W]};
      dsf_chunk_bytes_s1 = DSF_PSBD_B_BYTES;
      dsf_chunk_word_s1 = 1'b0;
    end
  end

  assign dsf_take_s1 = dsf_accept_s1 && dsf_chunk_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_phase <= DSF_PHASE_PSBD_A;
    end else if (dsf_accept_s1) begin
      if (dsf_chunk_word_s1) begin
        dsf_phase <= DSF_PHASE_PSBD_A;
      end else if (dsf_phase == DSF_PHASE_PSBD_A) begin
        dsf_phase <= DSF_PHASE_PSBD_B;
      end else begin
        dsf_phase <= DSF_PHASE_DATA;
      end
    end
  end

  // byte gearbox
  reg  [    DSF_GEAR_W-1:0] dsf_gear;
  reg  [DSF_GEAR_CNT_W-1:0] dsf_gear_count;
  reg                       dsf_mark_valid;
  reg  [DSF_GEAR_CNT_W-1:0] dsf_mark_pos;
  wire                      dsf_fifo_in_ready;
  wire                      dsf_pop_s1;
  wire [    DSF_GEAR_W-1:0] dsf_shifted_s1;
  wire [DSF_GEAR_CNT_W-1:0] dsf_fill_s1;
  wire [    DSF_GEAR_W-1:0] dsf_placed_s1;
  wire                      dsf_word_sync_s1;

  assign dsf_pop_s1 = (dsf_gear_count >= SER_BYTES) && dsf_fifo_in_ready;
  assign dsf_shifted_s1 = dsf_pop_s1 ? (dsf_gear >> CW_SER_W) : dsf_gear;
  assign dsf_fill_s1 = dsf_pop_s1 ? dsf_gear_count - SER_BYTES : dsf_gear_count;
  assign dsf_accept_s1 = dsf_valid_s1 && (dsf_fill_s1 <= GEAR_ROOM);
  assign dsf_placed_s1 = {{(DSF_GEAR_W - CW_WORD_W) {1'b0}}, dsf_chunk_s1} << {dsf_fill_s1, 3'b000};
  assign dsf_word_sync_s1 = dsf_mark_valid && (dsf_mark_pos < SER_BYTES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_gear <= {DSF_GEAR_W{1'b0}};
      dsf_gear_count <= {DSF_GEAR_CNT_W{1'b0}};
      dsf_mark_valid <= 1'b0;
      dsf_mark_pos <= {DSF_GEAR_CNT_W{1'b0}};
      dsf_sync_frame <= {CW_FRAME_CNT_W{1'b0}};
    end else begin
      dsf_gear <= dsf_accept_s1 ? (dsf_shifted_s1 | dsf_placed_s1) : dsf_shifted_s1;
      dsf_gear_count <= dsf_accept_s1 ? dsf_fill_s1 + dsf_chunk_bytes_s1 : dsf_fill_s1;
      if (dsf_accept_s1 && dsf_chunk_psbd_s1) begin
        dsf_mark_valid <= 1'b1;
        dsf_mark_pos   <= dsf_fill_s1;
        dsf_sync_frame <= dsf_frame_s1;
      end else if (dsf_pop_s1 && dsf_mark_valid) begin
        dsf_mark_valid <= !dsf_word_sync_s1;
        dsf_mark_pos   <= dsf_mark_pos - SER_BYTES;
      end
    end
  end

  // output FIFO and start threshold
  wire [    FIFO_W-1:0] dsf_fifo_out;
  wire                  dsf_fifo_out_valid;
  wire [FIFO_CNT_W-1:0] dsf_fifo_count;
  reg                   dsf_started;

  cw_fifo_ram #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (dsf_pop_s1),
      .fifo_in_ready (dsf_fifo_in_ready),
      .fifo_in_data  ({dsf_word_sync_s1, dsf_gear[CW_SER_W-1:0]}),
      .fifo_out_valid(dsf_fifo_out_valid),
      .fifo_out_ready(dsf_started && ser_ready),
      .fifo_out_data (dsf_fifo_out),
      .fifo_count    (dsf_fifo_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_started  <= 1'b0;
      dsf_underrun <= 1'b0;
    end else begin
      dsf_started  <= dsf_started || (dsf_fifo_count >= START_LEVEL);
      dsf_underrun <= dsf_started && ser_ready && !dsf_fifo_out_valid;
    end
  end

  assign ser_valid = dsf_started && dsf_fifo_out_valid;
  assign ser_data  = dsf_fifo_out[CW_SER_W-1:0];
  assign dsf_sync  = ser_valid && ser_ready && dsf_fifo_out[CW_SER_W];

  // Framing follows enc_bytes and enc_frame_first; the checker compares the
  // codeword and frame ends with them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dsf_unused_ends = enc_cw_last ^ enc_frame_last;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
