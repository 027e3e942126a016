// Lane packer of the TC frame builder. Chunks of one to four lanes come in at
// most one per cycle, up to three lanes wait for the next chunk, and a 32-byte
// word goes to the output FIFO whenever four lanes are there. The builder's
// credit keeps room in the FIFO for every chunk in flight.
module cw_dsf_pack (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dsf_valid_s1,
    input  wire [255:0] dsf_lanes_s1,
    input  wire [  2:0] dsf_count_s1,
    input  wire [  3:0] dsf_marked_s1,
    input  wire [  7:0] dsf_onu_s1,
    input  wire         dsf_key_s1,
    input  wire         dsf_first_s1,
    input  wire         dsf_last_s1,
    input  wire [ 50:0] dsf_frame_s1,
    output reg          dsf_valid_s2,
    output wire [  2:0] dsf_out_count,
    output wire         dsf_tc_valid,
    input  wire         dsf_tc_ready,
    output wire [255:0] dsf_tc_data,
    output wire         dsf_tc_first,
    output wire         dsf_tc_last,
    output wire [ 50:0] dsf_tc_frame,
    output wire [  3:0] dsf_tc_crypt,
    output wire [ 15:0] dsf_tc_onu,
    output wire [  1:0] dsf_tc_key
);

  `include "cw_params.vh"
  `include "cw_dsf_defs.vh"

  localparam OUT_W = CW_WORD_W + CW_LANE_COUNT + CW_BLOCK_COUNT * CW_ONU_W + CW_BLOCK_COUNT + 2 +
      CW_FRAME_CNT_W;

  reg [      CW_WORD_W-1:0] dsf_lanes_s2;
  reg [DSF_CHUNK_CNT_W-1:0] dsf_count_s2;
  reg [  CW_LANE_COUNT-1:0] dsf_crypt_s2;
  reg [       CW_ONU_W-1:0] dsf_onu_s2;
  reg                       dsf_key_s2;
  reg                       dsf_first_s2;
  reg                       dsf_last_s2;
  reg [ CW_FRAME_CNT_W-1:0] dsf_frame_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_valid_s2 <= 1'b0;
      dsf_lanes_s2 <= {CW_WORD_W{1'b0}};
      dsf_count_s2 <= 3'd0;
      dsf_crypt_s2 <= {CW_LANE_COUNT{1'b0}};
      dsf_onu_s2   <= {CW_ONU_W{1'b0}};
      dsf_key_s2   <= 1'b0;
      dsf_first_s2 <= 1'b0;
      dsf_last_s2  <= 1'b0;
      dsf_frame_s2 <= {CW_FRAME_CNT_W{1'b0}};
    end else begin
      dsf_valid_s2 <= dsf_valid_s1;
      if (dsf_valid_s1) begin
        dsf_lanes_s2 <= dsf_lanes_s1;
        dsf_count_s2 <= dsf_count_s1;
        dsf_crypt_s2 <= dsf_marked_s1;
        dsf_onu_s2   <= dsf_onu_s1;
        dsf_key_s2   <= dsf_key_s1;
        dsf_first_s2 <= dsf_first_s1;
        dsf_last_s2  <= dsf_last_s1;
        dsf_frame_s2 <= dsf_frame_s1;
      end
    end
  end

  // lane packer: up to three lanes wait for the next chunk
  reg     [                      191:0] dsf_res_lanes;
  reg     [                        2:0] dsf_res_crypt;
  reg     [                       23:0] dsf_res_onu;
  reg     [                        2:0] dsf_res_key;
  reg     [         DSF_LANE_IDX_W-1:0] dsf_res_count;
  reg                                   dsf_res_first;
  reg     [                      447:0] dsf_join_lanes_s2;
  reg     [                        6:0] dsf_join_crypt_s2;
  reg     [                       55:0] dsf_join_onu_s2;
  reg     [                        6:0] dsf_join_key_s2;
  wire    [          DSF_CHUNK_CNT_W:0] dsf_total_s2;
  wire                                  dsf_push_s2;
  wire    [                       31:0] dsf_chunk_onu_s2;
  wire    [          CW_LANE_COUNT-1:0] dsf_chunk_key_s2;
  reg     [CW_BLOCK_COUNT*CW_ONU_W-1:0] dsf_block_onu_s2;
  reg     [         CW_BLOCK_COUNT-1:0] dsf_block_key_s2;
  integer                               block;

  assign dsf_chunk_onu_s2 = {4{dsf_onu_s2}};
  assign dsf_chunk_key_s2 = {4{dsf_key_s2}} & dsf_crypt_s2;
  assign dsf_total_s2 = {2'b00, dsf_res_count} + {1'b0, dsf_count_s2};
  assign dsf_push_s2 = dsf_valid_s2 && (dsf_total_s2 >= 4'd4);

  always @(*) begin
    case (dsf_res_count)
      2'd1: begin
        dsf_join_lanes_s2 = {128'd0, dsf_lanes_s2, dsf_res_lanes[63:0]};
        dsf_join_crypt_s2 = {2'd0, dsf_crypt_s2, dsf_res_crypt[0]};
        dsf_join_onu_s2   = {16'd0, dsf_chunk_onu_s2, dsf_res_onu[7:0]};
        dsf_join_key_s2   = {2'd0, dsf_chunk_key_s2, dsf_res_key[0]};
      end
      2'd2: begin
        dsf_join_lanes_s2 = {64'd0, dsf_lanes_s2, dsf_res_lanes[127:0]};
        dsf_join_crypt_s2 = {1'd0, dsf_crypt_s2, dsf_res_crypt[1:0]};
        dsf_join_onu_s2   = {8'd0, dsf_chunk_onu_s2, dsf_res_onu[15:0]};
        dsf_join_key_s2   = {1'd0, dsf_chunk_key_s2, dsf_res_key[1:0]};
      end
      2'd3: begin
        dsf_join_lanes_s2 = {dsf_lanes_s2, dsf_res_lanes};
        dsf_join_crypt_s2 = {dsf_crypt_s2, dsf_res_crypt};
        dsf_join_onu_s2   = {dsf_chunk_onu_s2, dsf_res_onu};
        dsf_join_key_s2   = {dsf_chunk_key_s2, dsf_res_key};
      end
      default: begin
        dsf_join_lanes_s2 = {192'd0, dsf_lanes_s2};
        dsf_join_crypt_s2 = {3'd0, dsf_crypt_s2};
        dsf_join_onu_s2   = {24'd0, dsf_chunk_onu_s2};
        dsf_join_key_s2   = {3'd0, dsf_chunk_key_s2};
      end
    endcase

    // per-block sideband, taken from whichever lane is marked
    for (block = 0; block < CW_BLOCK_COUNT; block = block + 1) begin
      if (dsf_join_crypt_s2[2*block]) begin
        dsf_block_onu_s2[CW_ONU_W*block+:CW_ONU_W] = dsf_join_onu_s2[16*block+:8];
        dsf_block_key_s2[block] = dsf_join_key_s2[2*block];
      end else if (dsf_join_crypt_s2[2*block+1]) begin
        dsf_block_onu_s2[CW_ONU_W*block+:CW_ONU_W] = dsf_join_onu_s2[16*block+8+:8];
        dsf_block_key_s2[block] = dsf_join_key_s2[2*block+1];
      end else begin
        dsf_block_onu_s2[CW_ONU_W*block+:CW_ONU_W] = {CW_ONU_W{1'b0}};
        dsf_block_key_s2[block] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_res_lanes <= 192'd0;
      dsf_res_crypt <= 3'd0;
      dsf_res_onu   <= 24'd0;
      dsf_res_key   <= 3'd0;
      dsf_res_count <= {DSF_LANE_IDX_W{1'b0}};
      dsf_res_first <= 1'b0;
    end else if (dsf_valid_s2) begin
      dsf_res_count <= dsf_total_s2[DSF_LANE_IDX_W-1:0];
      dsf_res_first <= !dsf_push_s2 && (dsf_res_first || dsf_first_s2);
      if (dsf_push_s2) begin
        dsf_res_lanes <= dsf_join_lanes_s2[447:256];
        dsf_res_crypt <= dsf_join_crypt_s2[6:4];
        dsf_res_onu   <= dsf_join_onu_s2[55:32];
        dsf_res_key   <= dsf_join_key_s2[6:4];
      end else begin
        dsf_res_lanes <= dsf_join_lanes_s2[191:0];
        dsf_res_crypt <= dsf_join_crypt_s2[2:0];
        dsf_res_onu   <= dsf_join_onu_s2[23:0];
        dsf_res_key   <= dsf_join_key_s2[2:0];
      end
    end
  end

  // output FIFO
  wire [OUT_W-1:0] dsf_out_in;
  wire [OUT_W-1:0] dsf_out_data;
  // Credit keeps room for every chunk in flight, so the push is never refused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             dsf_out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dsf_out_in = {
    dsf_frame_s2,
    dsf_res_first || dsf_first_s2,
    dsf_last_s2,
    dsf_block_key_s2,
    dsf_block_onu_s2,
    dsf_join_crypt_s2[3:0],
    dsf_join_lanes_s2[255:0]
  };

  cw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(DSF_OUT_DEPTH)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (dsf_push_s2),
      .fifo_in_ready (dsf_out_in_ready),
      .fifo_in_data  (dsf_out_in),
      .fifo_out_valid(dsf_tc_valid),
      .fifo_out_ready(dsf_tc_ready),
      .fifo_out_data (dsf_out_data),
      .fifo_count    (dsf_out_count)
  );

  assign dsf_tc_data  = dsf_out_data[255:0];
  assign dsf_tc_crypt = dsf_out_data[259:256];
  assign dsf_tc_onu   = dsf_out_data[275:260];
  assign dsf_tc_key   = dsf_out_data[277:276];
  assign dsf_tc_last  = dsf_out_data[278];
  assign dsf_tc_first = dsf_out_data[279];
  assign dsf_tc_frame = dsf_out_data[330:280];

endmodule
