// Downstream encryption between the framer and the encoder. Each TC word's
// two 16-byte blocks go through a pipeline each, with counter blocks made
// from the frame counter and the block's index in the TC frame, and the
// keystream is XORed onto the lanes the framer marked. Words land in a FIFO
// whose room is counted from the input, so the pipelines never stall.
module cw_aes_ds #(
    parameter ONU_COUNT = 128,
    parameter ADDR_W = $clog2(2 * ONU_COUNT)
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                ds_open,
    input  wire                dsf_tc_valid,
    output wire                dsf_tc_ready,
    input  wire [       255:0] dsf_tc_data,
    input  wire                dsf_tc_first,
    input  wire                dsf_tc_last,
    input  wire [        50:0] dsf_tc_frame,
    input  wire [         3:0] dsf_tc_crypt,
    // ONU numbers above ONU_COUNT - 1 do not occur
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        15:0] dsf_tc_onu,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         1:0] dsf_tc_key,
    output wire                aes_tc_valid,
    input  wire                aes_tc_ready,
    output wire [       255:0] aes_tc_data,
    output wire                aes_tc_first,
    output wire                aes_tc_last,
    output wire [        50:0] aes_tc_frame,
    output wire [         1:0] key_rd_en,
    output wire [2*ADDR_W-1:0] key_rd_addr,
    input  wire [       255:0] key_rd_data
);

  `include "cw_aes_defs.vh"

  localparam WORD_INDEX_W = 15;
  localparam OUT_W = 256 + 2 + 51;
  localparam SIDE_W = OUT_W + 4;
  localparam COUNT_W = $clog2(AES_DS_FIFO_DEPTH + 5);
  localparam [COUNT_W-1:0] ROOM = AES_DS_FIFO_DEPTH[COUNT_W-1:0];

  // words taken and not yet popped from the FIFO
  reg  [COUNT_W-1:0] ds_held;
  wire               ds_take = dsf_tc_valid && dsf_tc_ready;
  wire               ds_pop = aes_tc_valid && aes_tc_ready;

  assign dsf_tc_ready = ds_open && ds_held != ROOM;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_held <= {COUNT_W{1'b0}};
    end else if (ds_take && !ds_pop) begin
      ds_held <= ds_held + 1'b1;
    end else if (ds_pop && !ds_take) begin
      ds_held <= ds_held - 1'b1;
    end
  end

  // word index in the TC frame and key reads
  reg  [WORD_INDEX_W-1:0] ds_word_count;
  wire [WORD_INDEX_W-1:0] ds_word_s0 = dsf_tc_first ? {WORD_INDEX_W{1'b0}} : ds_word_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_word_count <= {WORD_INDEX_W{1'b0}};
    end else if (ds_take) begin
      ds_word_count <= ds_word_s0 + 1'b1;
    end
  end

  assign key_rd_en = {2{ds_take}} & {|dsf_tc_crypt[3:2], |dsf_tc_crypt[1:0]};
  assign key_rd_addr = {
    dsf_tc_onu[8+:ADDR_W-1], dsf_tc_key[1], dsf_tc_onu[0+:ADDR_W-1], dsf_tc_key[0]
  };

  // S1: key read in flight
  reg                    ds_valid_s1;
  reg [      SIDE_W-1:0] ds_side_s1;
  reg [WORD_INDEX_W-1:0] ds_word_s1;

  // S2: counter blocks and keys
  reg                    ds_valid_s2;
  reg [      SIDE_W-1:0] ds_side_s2;
  reg [           127:0] ds_ctr0_s2;
  reg [           127:0] ds_ctr1_s2;
  reg [           127:0] ds_key0_s2;
  reg [           127:0] ds_key1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_valid_s1 <= 1'b0;
      ds_valid_s2 <= 1'b0;
    end else begin
      ds_valid_s1 <= ds_take;
      ds_valid_s2 <= ds_valid_s1;
    end
  end

  wire [50:0] ds_frame_s1 = ds_side_s1[256+:51];

  always @(posedge clk) begin
    ds_side_s1 <= {dsf_tc_crypt, dsf_tc_first, dsf_tc_last, dsf_tc_frame, dsf_tc_data};
    ds_word_s1 <= ds_word_s0;
    ds_side_s2 <= ds_side_s1;
    ds_ctr0_s2 <= {
      1'b0,
      ds_frame_s1,
      {AES_CTR_START_W{1'b0}},
      {AES_CTR_RESERVED_W{1'b0}},
      16'd0,
      ds_word_s1,
      1'b0
    };
    ds_ctr1_s2 <= {
      1'b0,
      ds_frame_s1,
      {AES_CTR_START_W{1'b0}},
      {AES_CTR_RESERVED_W{1'b0}},
      16'd0,
      ds_word_s1,
      1'b1
    };
    ds_key0_s2 <= key_rd_data[127:0];
    ds_key1_s2 <= key_rd_data[255:128];
  end

  // the two pipelines; the word itself rides along with block 0
  wire              pipe_valid;
  wire [     127:0] pipe_stream0;
  wire [     127:0] pipe_stream1;
  wire [SIDE_W-1:0] pipe_side;
  // block 1 carries no side word, and its valid equals block 0's
  /* verilator lint_off UNUSEDSIGNAL */
  wire              pipe1_valid;
  wire              pipe1_side;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_aes_pipe #(
      .SIDE_W(SIDE_W)
  ) u_pipe0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_in_valid (ds_valid_s2),
      .pipe_in_block (ds_ctr0_s2),
      .pipe_in_key   (ds_key0_s2),
      .pipe_in_side  (ds_side_s2),
      .pipe_out_valid(pipe_valid),
      .pipe_out_block(pipe_stream0),
      .pipe_out_side (pipe_side)
  );

  cw_aes_pipe #(
      .SIDE_W(1)
  ) u_pipe1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_in_valid (ds_valid_s2),
      .pipe_in_block (ds_ctr1_s2),
      .pipe_in_key   (ds_key1_s2),
      .pipe_in_side  (1'b0),
      .pipe_out_valid(pipe1_valid),
      .pipe_out_block(pipe_stream1),
      .pipe_out_side (pipe1_side)
  );

  // Keystream onto the marked lanes. AES output byte i goes onto byte
  // 16 x block + i, and byte 0 of the bus is bits 7:0.
  wire [3:0] out_crypt = pipe_side[SIDE_W-1-:4];
  wire [255:0] out_plain = pipe_side[255:0];
  reg [255:0] out_cipher;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1) begin
      out_cipher[8*byte_index+:8] = out_plain[8*byte_index+:8] ^
          ({8{out_crypt[byte_index/8]}} & (byte_index < 16 ?
          pipe_stream0[127-8*byte_index-:8] : pipe_stream1[127-8*(byte_index-16)-:8]));
    end
  end

  // output FIFO
  // Room is counted at the input, so the FIFO's own ready is always high.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               fifo_room;
  wire [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo_ram #(
      .WIDTH(OUT_W),
      .DEPTH(AES_DS_FIFO_DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pipe_valid),
      .fifo_in_ready (fifo_room),
      .fifo_in_data  ({pipe_side[OUT_W-1:256], out_cipher}),
      .fifo_out_valid(aes_tc_valid),
      .fifo_out_ready(aes_tc_ready),
      .fifo_out_data ({aes_tc_first, aes_tc_last, aes_tc_frame, aes_tc_data}),
      .fifo_count    (fifo_count)
  );

endmodule
