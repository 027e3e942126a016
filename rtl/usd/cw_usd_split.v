// Word splitter of the upstream deframer. It takes decoded codeword words and
// hands the parser one 8-byte lane per cycle, with the HEC of the lane checked
// and corrected in the same step. A burst token stays one EMPTY token, a rest
// token becomes one LOST token for the lanes of its codeword, and a dropped
// item becomes one DROP token for the run it stands for. Discovery codewords
// are discarded here because they have no records.
module cw_usd_split (
    clk,
    rst_n,
    split_enable,
    dec_out_valid,
    dec_out_ready,
    dec_out_data,
    dec_out_bytes,
    dec_out_sop,
    dec_out_eop,
    dec_out_tag,
    dec_out_result,
    tok_valid,
    tok_ready,
    tok_kind,
    tok_data,
    tok_struct,
    tok_hec_good,
    tok_hec_fixed,
    tok_cw_bad,
    tok_sop,
    tok_eop,
    tok_tag,
    tok_count,
    split_discovery,
    split_tokens
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire split_enable;
  input wire dec_out_valid;
  output wire dec_out_ready;
  input wire [CW_WORD_W-1:0] dec_out_data;
  input wire [CW_BYTE_CNT_W-1:0] dec_out_bytes;
  input wire dec_out_sop;
  input wire dec_out_eop;
  input wire [CW_TAG_W-1:0] dec_out_tag;
  input wire [CW_RES_W-1:0] dec_out_result;
  output reg tok_valid;
  input wire tok_ready;
  output reg [1:0] tok_kind;
  output reg [63:0] tok_data;
  output reg [63:0] tok_struct;
  output reg tok_hec_good;
  output reg tok_hec_fixed;
  output reg tok_cw_bad;
  output reg tok_sop;
  output reg tok_eop;
  output reg [CW_TAG_W-1:0] tok_tag;
  output reg [USD_LANE_CNT_W-1:0] tok_count;
  output reg split_discovery;
  output reg [CW_RES_ITER_W-1:0] split_tokens;


  // held word
  reg                       hold_valid;
  reg  [     CW_WORD_W-1:0] hold_data;
  reg  [               2:0] hold_lanes;
  reg  [               1:0] hold_lane;
  reg  [               1:0] hold_kind;
  reg                       hold_sop;
  reg                       hold_eop;
  reg                       hold_bad;
  reg  [      CW_TAG_W-1:0] hold_tag;
  reg  [USD_LANE_CNT_W-1:0] hold_count;
  reg                       discard_rest;

  wire                      tok_load;
  wire                      hold_done;
  wire                      word_take;
  wire                      word_discovery;
  wire                      word_empty;
  wire                      word_dropped;
  wire [               2:0] word_lanes;
  wire [USD_LANE_CNT_W-1:0] word_cw_lanes;
  wire [USD_LANE_CNT_W+7:0] word_run;
  wire [USD_LANE_CNT_W+7:0] word_run_lanes;
  wire [USD_LANE_CNT_W-1:0] word_count;
  reg  [              63:0] lane_bus;
  wire [              63:0] lane_struct;
  wire [              63:0] lane_fixed;
  // good means not bad, whether corrected or not
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      lane_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      lane_corrected;
  wire                      lane_bad;

  assign tok_load = hold_valid && (!tok_valid || tok_ready);
  assign hold_done = tok_load && (hold_lane == hold_lanes[1:0] - 2'd1 || hold_lanes == 3'd1 ||
      hold_kind != USD_TOK_DATA);
  assign dec_out_ready = split_enable && (!hold_valid || hold_done);
  assign word_take = dec_out_valid && dec_out_ready;

  // word classification
  assign word_discovery = dec_out_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] == CW_STATUS_DISCOVERY;
  assign word_empty = dec_out_tag[CW_TAG_EMPTY];
  assign word_dropped = dec_out_result[CW_RES_DROPPED];
  assign word_lanes = dec_out_bytes[5:3] + {2'b00, |dec_out_bytes[2:0]};

  // lanes of one codeword, or of the full codewords a dropped item stands for
  assign word_cw_lanes = {{(USD_LANE_CNT_W - CW_INFO_LEN_W + 3) {1'b0}},
      dec_out_tag[CW_TAG_INFO_LEN_LO+3+:CW_INFO_LEN_W-3]} +
      {{(USD_LANE_CNT_W - 1) {1'b0}}, |dec_out_tag[CW_TAG_INFO_LEN_LO+:3]};
  assign word_run = {
    {(USD_LANE_CNT_W + 8 - CW_RES_CORR_W) {1'b0}}, dec_out_result[CW_RES_CORR_LO+:CW_RES_CORR_W]
  };
  // 228 lanes in a full codeword
  assign word_run_lanes = (word_run << 8) - (word_run << 5) + (word_run << 2);
  // A run longer than any burst saturates, which still takes the rest of burst S.
  assign word_count = !word_dropped ? word_cw_lanes :
      (|word_run_lanes[USD_LANE_CNT_W+7:USD_LANE_CNT_W]) ? {USD_LANE_CNT_W{1'b1}} :
      word_run_lanes[USD_LANE_CNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_data <= {CW_WORD_W{1'b0}};
      hold_lanes <= 3'd0;
      hold_lane <= 2'd0;
      hold_kind <= USD_TOK_DATA;
      hold_sop <= 1'b0;
      hold_eop <= 1'b0;
      hold_bad <= 1'b0;
      hold_tag <= {CW_TAG_W{1'b0}};
      hold_count <= {USD_LANE_CNT_W{1'b0}};
      discard_rest <= 1'b0;
      split_discovery <= 1'b0;
      split_tokens <= {CW_RES_ITER_W{1'b0}};
    end else begin
      split_discovery <= 1'b0;
      split_tokens <= {CW_RES_ITER_W{1'b0}};
      // Lanes leave from the bottom of the held word, shifted down one per
      // token, which keeps a lane mux off the HEC check.
      if (tok_load) begin
        hold_lane <= hold_lane + 2'd1;
        hold_data <= {64'd0, hold_data[CW_WORD_W-1:64]};
      end
      if (hold_done) begin
        hold_valid <= 1'b0;
      end
      if (word_take) begin
        hold_lane <= 2'd0;
        hold_data <= dec_out_data;
        hold_eop  <= dec_out_eop;
        if (dec_out_sop) begin
          hold_tag   <= dec_out_tag;
          hold_count <= word_count;
          hold_bad   <= !dec_out_result[CW_RES_OK];
        end
        hold_sop <= dec_out_sop;
        // A dropped item carries the tag of its newest arrival, which may be
        // an empty token or a discovery codeword, so it is decided first.
        if (dec_out_sop && word_dropped) begin
          split_tokens <= dec_out_result[CW_RES_ITER_LO+:CW_RES_ITER_W];
          hold_valid <= 1'b1;
          hold_kind <= USD_TOK_DROP;
          hold_lanes <= 3'd1;
          hold_eop <= 1'b1;
          discard_rest <= !dec_out_eop;
        end else if (dec_out_sop && word_discovery) begin
          discard_rest <= !dec_out_eop;
          split_discovery <= 1'b1;
        end else if (dec_out_sop && word_empty) begin
          hold_valid <= 1'b1;
          hold_kind <= dec_out_tag[CW_TAG_FIRST] ? USD_TOK_EMPTY : USD_TOK_LOST;
          hold_lanes <= 3'd1;
          hold_eop <= 1'b1;
          discard_rest <= !dec_out_eop;
        end else if (dec_out_sop || !discard_rest) begin
          hold_valid <= (word_lanes != 3'd0);
          hold_kind <= USD_TOK_DATA;
          hold_lanes <= word_lanes;
          discard_rest <= 1'b0;
        end else if (dec_out_eop) begin
          discard_rest <= 1'b0;
        end
      end
    end
  end

  // lane and HEC
  always @(*) begin
    lane_bus = hold_data[63:0];
  end

  generate
    genvar lane_byte;
    for (lane_byte = 0; lane_byte < 8; lane_byte = lane_byte + 1) begin : g_swap
      assign lane_struct[63-8*lane_byte-:8] = lane_bus[8*lane_byte+:8];
    end
  endgenerate

  cw_hec_check u_hec (
      .hec_in       (lane_struct),
      .hec_out      (lane_fixed),
      .hec_ok       (lane_ok),
      .hec_corrected(lane_corrected),
      .hec_bad      (lane_bad)
  );

  // token register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid <= 1'b0;
      tok_kind <= USD_TOK_DATA;
      tok_data <= 64'd0;
      tok_struct <= 64'd0;
      tok_hec_good <= 1'b0;
      tok_hec_fixed <= 1'b0;
      tok_cw_bad <= 1'b0;
      tok_sop <= 1'b0;
      tok_eop <= 1'b0;
      tok_tag <= {CW_TAG_W{1'b0}};
      tok_count <= {USD_LANE_CNT_W{1'b0}};
    end else begin
      if (tok_ready) begin
        tok_valid <= 1'b0;
      end
      if (tok_load) begin
        tok_valid <= 1'b1;
        tok_kind <= hold_kind;
        tok_data <= lane_bus;
        tok_struct <= lane_fixed;
        tok_hec_good <= !lane_bad;
        tok_hec_fixed <= lane_corrected;
        tok_cw_bad <= hold_bad;
        tok_sop <= hold_sop && hold_lane == 2'd0;
        tok_eop <= hold_eop && (hold_lane == hold_lanes[1:0] - 2'd1 || hold_lanes == 3'd1 ||
            hold_kind != USD_TOK_DATA);
        tok_tag <= hold_tag;
        tok_count <= hold_count;
      end
    end
  end

endmodule
