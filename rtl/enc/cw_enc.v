// LDPC encoder. Information words go out unchanged through a small FIFO while
// the regroup and accumulate pipeline builds the codeword's parity, and the
// 336 parity bytes follow the last information word as 11 words. A word only
// becomes visible at the FIFO output ENC_VIS_DELAY cycles after it was
// written, which is the parity pipeline's depth, so the output never waits for
// parity and the next codeword's information flows in meanwhile.
module cw_enc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         tc_valid,
    output wire         tc_ready,
    input  wire [255:0] tc_data,
    input  wire         tc_first,
    input  wire         tc_last,
    input  wire [ 50:0] tc_frame,
    output wire         enc_valid,
    input  wire         enc_ready,
    output wire [255:0] enc_data,
    output wire [  5:0] enc_bytes,
    output wire         enc_cw_last,
    output wire         enc_frame_first,
    output wire         enc_frame_last,
    output wire [ 50:0] enc_frame,
    input  wire         enc_cfg_req,
    input  wire         enc_cfg_write,
    input  wire [ 19:0] enc_cfg_addr,
    input  wire [ 31:0] enc_cfg_wdata,
    output wire         enc_cfg_ack,
    output wire [ 31:0] enc_cfg_rdata,
    output wire         enc_cfg_error
);

  `include "cw_params.vh"

  localparam ENC_FIFO_DEPTH = 8;
  localparam ENC_FIFO_COUNT_W = 4;
  localparam ENC_VIS_DELAY = 3;
  localparam ENC_FIFO_W = CW_WORD_W + 2 + CW_FRAME_CNT_W;
  localparam ENC_OUT_W = CW_WORD_W + CW_BYTE_CNT_W + 3 + CW_FRAME_CNT_W;
  localparam ENC_PARITY_W = CW_PARITY_BYTES * 8;
  localparam [5:0] ENC_LAST_INFO_WORD = CW_INFO_WORDS - 1;
  localparam [3:0] ENC_LAST_PARITY_WORD = CW_PARITY_WORDS - 1;
  localparam [CW_BYTE_CNT_W-1:0] ENC_FULL_BYTES = CW_WORD_BYTES;
  localparam ENC_TAIL_COUNT = CW_PARITY_BYTES - (CW_PARITY_WORDS - 1) * CW_WORD_BYTES;
  localparam [CW_BYTE_CNT_W-1:0] ENC_TAIL_BYTES = ENC_TAIL_COUNT[CW_BYTE_CNT_W-1:0];

  // byte k bit 7 carries code bit 8k, so code order reverses bits in each byte
  function [255:0] code_order;
    input [255:0] word;
    integer k;
    integer b;
    begin
      for (k = 0; k < 32; k = k + 1) begin
        for (b = 0; b < 8; b = b + 1) begin
          code_order[8*k+b] = word[8*k+7-b];
        end
      end
    end
  endfunction

  reg enc_run;
  reg [5:0] enc_word_count;
  wire enc_in_take;
  wire enc_in_cw_last;

  wire enc_fifo_in_ready;
  wire enc_fifo_out_valid;
  wire enc_fifo_pop;
  wire [ENC_FIFO_W-1:0] enc_fifo_out;
  // occupancy is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENC_FIFO_COUNT_W-1:0] enc_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENC_VIS_DELAY-1:0] enc_vis_pipe;
  reg [ENC_FIFO_COUNT_W-1:0] enc_vis_count;

  wire enc_col_valid_s1;
  wire [383:0] enc_col_s1;
  wire [5:0] enc_col_index_s1;
  wire enc_col_final_s1;
  wire enc_parity_valid;
  wire [ENC_PARITY_W-1:0] enc_parity;

  reg [50:0] enc_pend_frame;
  reg enc_pend_frame_last;
  reg enc_pend_short;
  reg enc_par_short;
  reg enc_par_full;
  reg [ENC_PARITY_W-1:0] enc_par_data;
  reg [50:0] enc_par_frame;
  reg enc_par_frame_last;

  reg enc_out_parity;
  reg [3:0] enc_out_word;
  wire enc_out_valid;
  wire enc_out_ready;
  wire enc_out_take;
  wire enc_out_tail;
  wire [ENC_OUT_W-1:0] enc_out;
  wire [ENC_OUT_W-1:0] enc_pipe_out;

  wire [255:0] enc_head_data;
  wire enc_head_frame_first;
  wire enc_head_cw_last;
  wire [50:0] enc_head_frame;

  // input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_run <= 1'b0;
    end else begin
      enc_run <= 1'b1;
    end
  end

  assign tc_ready = enc_run && enc_fifo_in_ready;
  assign enc_in_take = tc_valid && tc_ready;
  assign enc_in_cw_last = tc_last || (enc_word_count == ENC_LAST_INFO_WORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_word_count <= 6'd0;
    end else if (enc_in_take) begin
      enc_word_count <= enc_in_cw_last ? 6'd0 : enc_word_count + 6'd1;
    end
  end

  // information FIFO
  cw_fifo #(
      .WIDTH(ENC_FIFO_W),
      .DEPTH(ENC_FIFO_DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (enc_in_take),
      .fifo_in_ready (enc_fifo_in_ready),
      .fifo_in_data  ({tc_frame, enc_in_cw_last, tc_first, tc_data}),
      .fifo_out_valid(enc_fifo_out_valid),
      .fifo_out_ready(enc_fifo_pop),
      .fifo_out_data (enc_fifo_out),
      .fifo_count    (enc_fifo_count)
  );

  assign enc_head_data = enc_fifo_out[CW_WORD_W-1:0];
  assign enc_head_frame_first = enc_fifo_out[CW_WORD_W];
  assign enc_head_cw_last = enc_fifo_out[CW_WORD_W+1];
  assign enc_head_frame = enc_fifo_out[CW_WORD_W+2+:CW_FRAME_CNT_W];

  // words become visible once their parity could be complete
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_vis_pipe  <= {ENC_VIS_DELAY{1'b0}};
      enc_vis_count <= {ENC_FIFO_COUNT_W{1'b0}};
    end else begin
      enc_vis_pipe <= {enc_vis_pipe[ENC_VIS_DELAY-2:0], enc_in_take};
      if (enc_vis_pipe[ENC_VIS_DELAY-1] && !enc_fifo_pop) begin
        enc_vis_count <= enc_vis_count + 1'b1;
      end else if (!enc_vis_pipe[ENC_VIS_DELAY-1] && enc_fifo_pop) begin
        enc_vis_count <= enc_vis_count - 1'b1;
      end
    end
  end

  // parity pipeline
  cw_enc_regroup u_regroup (
      .clk             (clk),
      .rst_n           (rst_n),
      .rgp_in_valid    (enc_in_take),
      .rgp_in_bits     (code_order(tc_data)),
      .rgp_in_last     (enc_in_cw_last),
      .rgp_col_valid_s1(enc_col_valid_s1),
      .rgp_col_s1      (enc_col_s1),
      .rgp_col_index_s1(enc_col_index_s1),
      .rgp_col_final_s1(enc_col_final_s1)
  );

  cw_enc_accum u_accum (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_col_valid_s1(enc_col_valid_s1),
      .acc_col_s1      (enc_col_s1),
      .acc_col_index_s1(enc_col_index_s1),
      .acc_col_final_s1(enc_col_final_s1),
      .acc_parity_valid(enc_parity_valid),
      .acc_parity      (enc_parity)
  );

  // parity slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_pend_frame      <= 51'd0;
      enc_pend_frame_last <= 1'b0;
      enc_pend_short      <= 1'b0;
      enc_par_full        <= 1'b0;
      enc_par_frame       <= 51'd0;
      enc_par_frame_last  <= 1'b0;
      enc_par_short       <= 1'b0;
    end else begin
      if (enc_in_take && enc_in_cw_last) begin
        enc_pend_frame      <= tc_frame;
        enc_pend_frame_last <= tc_last;
        enc_pend_short      <= enc_word_count != ENC_LAST_INFO_WORD;
      end
      if (enc_parity_valid) begin
        enc_par_full       <= 1'b1;
        enc_par_frame      <= enc_pend_frame;
        enc_par_frame_last <= enc_pend_frame_last;
        enc_par_short      <= enc_pend_short;
      end else if (enc_out_take && enc_out_tail) begin
        enc_par_full <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_parity_valid) begin
      enc_par_data <= enc_parity;
    end else if (enc_out_take && enc_out_parity) begin
      enc_par_data <= {{CW_WORD_W{1'b0}}, enc_par_data[ENC_PARITY_W-1:CW_WORD_W]};
    end
  end

  // output sequence
  assign enc_out_tail = enc_out_parity && (enc_out_word == ENC_LAST_PARITY_WORD);
  assign enc_out_valid = enc_out_parity ? enc_par_full :
      (enc_fifo_out_valid && (enc_vis_count != {ENC_FIFO_COUNT_W{1'b0}}));
  assign enc_out_take = enc_out_valid && enc_out_ready;
  assign enc_fifo_pop = enc_out_take && !enc_out_parity;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_out_parity <= 1'b0;
      enc_out_word   <= 4'd0;
    end else if (enc_out_take) begin
      if (!enc_out_parity) begin
        enc_out_parity <= enc_head_cw_last;
        enc_out_word   <= 4'd0;
      end else if (enc_out_tail) begin
        enc_out_parity <= 1'b0;
      end else begin
        enc_out_word <= enc_out_word + 4'd1;
      end
    end
  end

  assign enc_out = enc_out_parity ? {
    enc_par_frame,
    enc_out_tail && enc_par_frame_last,
    1'b0,
    enc_out_tail,
    enc_out_tail ? ENC_TAIL_BYTES : ENC_FULL_BYTES,
    code_order(
      enc_par_data[CW_WORD_W-1:0]
  )} : {enc_head_frame, 1'b0, enc_head_frame_first, 1'b0, ENC_FULL_BYTES, enc_head_data};

  // output register slice
  cw_pipe #(
      .WIDTH(ENC_OUT_W)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_in_valid (enc_out_valid),
      .pipe_in_ready (enc_out_ready),
      .pipe_in_data  (enc_out),
      .pipe_out_valid(enc_valid),
      .pipe_out_ready(enc_ready),
      .pipe_out_data (enc_pipe_out)
  );

  assign enc_data = enc_pipe_out[CW_WORD_W-1:0];
  assign enc_bytes = enc_pipe_out[CW_WORD_W+:CW_BYTE_CNT_W];
  assign enc_cw_last = enc_pipe_out[CW_WORD_W+CW_BYTE_CNT_W];
  assign enc_frame_first = enc_pipe_out[CW_WORD_W+CW_BYTE_CNT_W+1];
  assign enc_frame_last = enc_pipe_out[CW_WORD_W+CW_BYTE_CNT_W+2];
  assign enc_frame = enc_pipe_out[CW_WORD_W+CW_BYTE_CNT_W+3+:CW_FRAME_CNT_W];

  // codeword counters, taken as the last parity word enters the output slice
  cw_enc_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .enc_cfg_req  (enc_cfg_req),
      .enc_cfg_write(enc_cfg_write),
      .enc_cfg_addr (enc_cfg_addr),
      .enc_cfg_wdata(enc_cfg_wdata),
      .enc_cfg_ack  (enc_cfg_ack),
      .enc_cfg_rdata(enc_cfg_rdata),
      .enc_cfg_error(enc_cfg_error),
      .enc_cw_done  (enc_out_take && enc_out_tail),
      .enc_cw_short (enc_par_short)
  );

endmodule
