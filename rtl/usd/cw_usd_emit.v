// Output registers of the deframer parser: reassembly events, burst-header
// events, event counts, and the report and message queues
module cw_usd_emit (
    clk,
    rst_n,
    ev_load,
    ev_kind_n,
    ev_port_n,
    ev_first_n,
    ev_last_n,
    ev_fin_n,
    ev_bad_n,
    ev_loss_n,
    ev_alloc_n,
    ev_len_n,
    ev_data_n,
    ev_key_n,
    ev_onu_n,
    ev_block_n,
    lane_struct,
    bh_fire,
    rpt_push,
    rpt_room,
    rpt_alloc_n,
    rpt_seq_n,
    msg_push,
    msg_room,
    msg_last_n,
    c_burst,
    c_bh_bad,
    c_hec_fixed,
    c_hec_failed,
    c_msg_sent,
    c_msg_discarded,
    c_unmatched,
    c_ah_bad,
    c_rpt_suppressed,
    c_eh_bad,
    ev_valid,
    ev_kind,
    ev_port,
    ev_first,
    ev_last,
    ev_fin,
    ev_bad,
    ev_loss,
    ev_alloc,
    ev_len,
    ev_data,
    ev_key,
    ev_onu,
    ev_block,
    usd_bh_valid,
    usd_bh_onu,
    usd_bh_ack,
    usd_bh_ack_valid,
    usd_bh_pending,
    usd_rpt_valid,
    usd_rpt_ready,
    usd_rpt_alloc,
    usd_rpt_words,
    usd_rpt_seq,
    usd_msg_valid,
    usd_msg_ready,
    usd_msg_data,
    usd_msg_onu,
    usd_msg_last,
    cnt_burst,
    cnt_bh_bad,
    cnt_hec_fixed,
    cnt_msg_sent,
    cnt_msg_discarded,
    cnt_unmatched,
    cnt_ah_bad,
    cnt_rpt_suppressed,
    cnt_eh_bad,
    cnt_onu,
    cnt_hec_failed
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  input wire clk;
  input wire rst_n;
  // event of this cycle
  input wire ev_load;
  input wire [2:0] ev_kind_n;
  input wire [CW_PORT_W-1:0] ev_port_n;
  input wire ev_first_n;
  input wire ev_last_n;
  input wire ev_fin_n;
  input wire ev_bad_n;
  input wire [USD_LOSS_W-1:0] ev_loss_n;
  input wire [CW_ALLOC_W-1:0] ev_alloc_n;
  input wire [CW_FRAME_LEN_W-1:0] ev_len_n;
  input wire [63:0] ev_data_n;
  input wire [1:0] ev_key_n;
  input wire [CW_ONU_W-1:0] ev_onu_n;
  input wire [USD_LANE_CNT_W-2:0] ev_block_n;
  input wire [63:0] lane_struct;
  input wire bh_fire;
  input wire rpt_push;
  output wire rpt_room;
  input wire [CW_ALLOC_W-1:0] rpt_alloc_n;
  input wire [CW_SEQ_W-1:0] rpt_seq_n;
  input wire msg_push;
  output wire msg_room;
  input wire msg_last_n;
  input wire c_burst;
  input wire c_bh_bad;
  input wire c_hec_fixed;
  input wire c_hec_failed;
  input wire c_msg_sent;
  input wire c_msg_discarded;
  input wire c_unmatched;
  input wire c_ah_bad;
  input wire c_rpt_suppressed;
  input wire c_eh_bad;
  // reassembly events
  output reg ev_valid;
  output reg [2:0] ev_kind;
  output reg [CW_PORT_W-1:0] ev_port;
  output reg ev_first;
  output reg ev_last;
  output reg ev_fin;
  output reg ev_bad;
  output reg [USD_LOSS_W-1:0] ev_loss;
  output reg [CW_ALLOC_W-1:0] ev_alloc;
  output reg [CW_FRAME_LEN_W-1:0] ev_len;
  output reg [63:0] ev_data;
  output reg [1:0] ev_key;
  output reg [CW_ONU_W-1:0] ev_onu;
  output reg [USD_LANE_CNT_W-2:0] ev_block;
  // burst-header events
  output reg usd_bh_valid;
  output reg [CW_ONU_W-1:0] usd_bh_onu;
  output reg [7:0] usd_bh_ack;
  output reg usd_bh_ack_valid;
  output reg usd_bh_pending;
  // queue-status reports
  output wire usd_rpt_valid;
  input wire usd_rpt_ready;
  output wire [CW_ALLOC_W-1:0] usd_rpt_alloc;
  output wire [CW_REPORT_W-1:0] usd_rpt_words;
  output wire [CW_SEQ_W-1:0] usd_rpt_seq;
  // upstream messages
  output wire usd_msg_valid;
  input wire usd_msg_ready;
  output wire [63:0] usd_msg_data;
  output wire [CW_ONU_W-1:0] usd_msg_onu;
  output wire usd_msg_last;
  // event counts
  output reg cnt_burst;
  output reg cnt_bh_bad;
  output reg cnt_hec_fixed;
  output reg cnt_msg_sent;
  output reg cnt_msg_discarded;
  output reg cnt_unmatched;
  output reg cnt_ah_bad;
  output reg cnt_rpt_suppressed;
  output reg cnt_eh_bad;
  output reg [CW_ONU_W-1:0] cnt_onu;
  output reg cnt_hec_failed;

  localparam MSG_W = 64 + CW_ONU_W + 1;
  localparam RPT_W = CW_SEQ_W + CW_ALLOC_W + CW_REPORT_W;

  // reassembly events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
      ev_kind  <= USD_EV_NONE;
      ev_port  <= {CW_PORT_W{1'b0}};
      ev_first <= 1'b0;
      ev_last  <= 1'b0;
      ev_fin   <= 1'b0;
      ev_bad   <= 1'b0;
      ev_loss  <= {USD_LOSS_W{1'b0}};
      ev_alloc <= {CW_ALLOC_W{1'b0}};
      ev_len   <= {CW_FRAME_LEN_W{1'b0}};
      ev_data  <= 64'd0;
      ev_key   <= 2'b00;
      ev_onu   <= {CW_ONU_W{1'b0}};
      ev_block <= {(USD_LANE_CNT_W - 1) {1'b0}};
    end else begin
      ev_valid <= ev_load;
      ev_kind  <= ev_load ? ev_kind_n : USD_EV_NONE;
      if (ev_load) begin
        ev_port  <= ev_port_n;
        ev_first <= ev_first_n;
        ev_last  <= ev_last_n;
        ev_fin   <= ev_fin_n;
        ev_bad   <= ev_bad_n;
        ev_loss  <= ev_loss_n;
        ev_alloc <= ev_alloc_n;
        ev_len   <= ev_len_n;
        ev_data  <= ev_data_n;
        ev_key   <= ev_key_n;
        ev_onu   <= ev_onu_n;
        ev_block <= ev_block_n;
      end
    end
  end

  // burst-header events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usd_bh_valid <= 1'b0;
      usd_bh_onu <= {CW_ONU_W{1'b0}};
      usd_bh_ack <= 8'd0;
      usd_bh_ack_valid <= 1'b0;
      usd_bh_pending <= 1'b0;
    end else begin
      usd_bh_valid <= bh_fire;
      if (bh_fire) begin
        usd_bh_onu <= lane_struct[CW_BH_ONU_LO+:CW_ONU_W];
        usd_bh_ack <= lane_struct[CW_BH_ACK_LO+:8];
        usd_bh_ack_valid <= lane_struct[CW_BH_ACK_VALID];
        usd_bh_pending <= lane_struct[CW_BH_PENDING];
      end
    end
  end

  // event counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_burst <= 1'b0;
      cnt_bh_bad <= 1'b0;
      cnt_hec_fixed <= 1'b0;
      cnt_msg_sent <= 1'b0;
      cnt_msg_discarded <= 1'b0;
      cnt_unmatched <= 1'b0;
      cnt_ah_bad <= 1'b0;
      cnt_rpt_suppressed <= 1'b0;
      cnt_eh_bad <= 1'b0;
      cnt_onu <= {CW_ONU_W{1'b0}};
      cnt_hec_failed <= 1'b0;
    end else begin
      cnt_burst <= c_burst;
      cnt_bh_bad <= c_bh_bad;
      cnt_hec_fixed <= c_hec_fixed;
      cnt_msg_sent <= c_msg_sent;
      cnt_msg_discarded <= c_msg_discarded;
      cnt_unmatched <= c_unmatched;
      cnt_ah_bad <= c_ah_bad;
      cnt_rpt_suppressed <= c_rpt_suppressed;
      cnt_eh_bad <= c_eh_bad;
      cnt_onu <= ev_onu_n;
      cnt_hec_failed <= c_hec_failed;
    end
  end

  // report and message queues
  // the parser looks only at ready, not at the occupancy
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] rpt_count;
  wire [3:0] msg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  cw_fifo #(
      .WIDTH(RPT_W),
      .DEPTH(4)
  ) u_rpt_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rpt_push),
      .fifo_in_ready (rpt_room),
      .fifo_in_data  ({rpt_seq_n, rpt_alloc_n, lane_struct[CW_AH_REPORT_LO+:CW_REPORT_W]}),
      .fifo_out_valid(usd_rpt_valid),
      .fifo_out_ready(usd_rpt_ready),
      .fifo_out_data ({usd_rpt_seq, usd_rpt_alloc, usd_rpt_words}),
      .fifo_count    (rpt_count)
  );

  cw_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(8)
  ) u_msg_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (msg_push),
      .fifo_in_ready (msg_room),
      .fifo_in_data  ({ev_onu_n, msg_last_n, ev_data_n}),
      .fifo_out_valid(usd_msg_valid),
      .fifo_out_ready(usd_msg_ready),
      .fifo_out_data ({usd_msg_onu, usd_msg_last, usd_msg_data}),
      .fifo_count    (msg_count)
  );

endmodule
