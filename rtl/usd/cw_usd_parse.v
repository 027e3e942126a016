// Burst parser of the upstream deframer: the burst walk, the per-allocation
// loss counts it keeps, and the registers and queues it drives
module cw_usd_parse #(
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT)
) (
    clk,
    rst_n,
    parse_enable,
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
    bwa_rec_valid,
    bwa_rec_ready,
    bwa_rec_data,
    usd_rpt_valid,
    usd_rpt_ready,
    usd_rpt_alloc,
    usd_rpt_words,
    usd_rpt_seq,
    usd_bh_valid,
    usd_bh_onu,
    usd_bh_ack,
    usd_bh_ack_valid,
    usd_bh_pending,
    usd_msg_valid,
    usd_msg_ready,
    usd_msg_data,
    usd_msg_onu,
    usd_msg_last,
    ev_hold,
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
    init_clear,
    init_addr,
    alloc_cfg_req,
    alloc_cfg_addr,
    alloc_cfg_ack,
    alloc_cfg_loss,
    alloc_cfg_skip,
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
  input wire parse_enable;
  // lane tokens
  input wire tok_valid;
  output wire tok_ready;
  input wire [1:0] tok_kind;
  input wire [63:0] tok_data;
  input wire [63:0] tok_struct;
  input wire tok_hec_good;
  input wire tok_hec_fixed;
  input wire tok_cw_bad;
  input wire tok_sop;
  input wire tok_eop;
  input wire [CW_TAG_W-1:0] tok_tag;
  input wire [USD_LANE_CNT_W-1:0] tok_count;
  // allocation records
  input wire bwa_rec_valid;
  output wire bwa_rec_ready;
  input wire [CW_REC_W-1:0] bwa_rec_data;
  // queue-status reports
  output wire usd_rpt_valid;
  input wire usd_rpt_ready;
  output wire [CW_ALLOC_W-1:0] usd_rpt_alloc;
  output wire [CW_REPORT_W-1:0] usd_rpt_words;
  output wire [CW_SEQ_W-1:0] usd_rpt_seq;
  // burst-header events
  output wire usd_bh_valid;
  output wire [CW_ONU_W-1:0] usd_bh_onu;
  output wire [7:0] usd_bh_ack;
  output wire usd_bh_ack_valid;
  output wire usd_bh_pending;
  // upstream messages
  output wire usd_msg_valid;
  input wire usd_msg_ready;
  output wire [63:0] usd_msg_data;
  output wire [CW_ONU_W-1:0] usd_msg_onu;
  output wire usd_msg_last;
  // reassembly events
  input wire ev_hold;
  output wire ev_valid;
  output wire [2:0] ev_kind;
  output wire [CW_PORT_W-1:0] ev_port;
  output wire ev_first;
  output wire ev_last;
  output wire ev_fin;
  output wire ev_bad;
  output wire [USD_LOSS_W-1:0] ev_loss;
  output wire [CW_ALLOC_W-1:0] ev_alloc;
  output wire [CW_FRAME_LEN_W-1:0] ev_len;
  output wire [63:0] ev_data;
  output wire [1:0] ev_key;
  output wire [CW_ONU_W-1:0] ev_onu;
  output wire [USD_LANE_CNT_W-2:0] ev_block;
  // allocation counters: clearing and register reads
  input wire init_clear;
  input wire [ALLOC_AW-1:0] init_addr;
  input wire alloc_cfg_req;
  input wire [ALLOC_AW-1:0] alloc_cfg_addr;
  output wire alloc_cfg_ack;
  output wire [USD_LOSS_W-1:0] alloc_cfg_loss;
  output wire [USD_SKIP_W-1:0] alloc_cfg_skip;
  // event counts
  output wire cnt_burst;
  output wire cnt_bh_bad;
  output wire cnt_hec_fixed;
  output wire cnt_msg_sent;
  output wire cnt_msg_discarded;
  output wire cnt_unmatched;
  output wire cnt_ah_bad;
  output wire cnt_rpt_suppressed;
  output wire cnt_eh_bad;
  output wire [CW_ONU_W-1:0] cnt_onu;
  output wire cnt_hec_failed;


  // record table to walk and counters
  wire rec_valid;
  wire rec_ready;
  wire [CW_REC_W-1:0] rec_data;
  wire rec_pending;
  wire rec_empty;
  wire skip_ready;
  wire skip_stuck;
  wire skip;
  wire lost_valid;
  wire lost_ready;
  wire [ALLOC_AW-1:0] lost_alloc;
  wire [CW_AS_SIZE_W-1:0] lost_size;
  wire lost_busy;

  cw_usd_rtab #(
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_rtab (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (bwa_rec_valid),
      .in_ready   (bwa_rec_ready),
      .in_data    (bwa_rec_data),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec_data   (rec_data),
      .rec_pending(rec_pending),
      .rec_empty  (rec_empty),
      .init_clear (init_clear),
      .init_addr  (init_addr),
      .skip_ready (skip_ready),
      .skip_stuck (skip_stuck),
      .skip       (skip),
      .lost_valid (lost_valid),
      .lost_ready (lost_ready),
      .lost_alloc (lost_alloc),
      .lost_size  (lost_size),
      .lost_busy  (lost_busy)
  );

  // walk to counters and outputs
  wire loss_read;
  wire [ALLOC_AW-1:0] loss_raddr;
  wire loss_write;
  wire [ALLOC_AW-1:0] loss_waddr;
  wire loss_inc;
  wire [USD_LANE_CNT_W-1:0] loss_lanes;
  wire [USD_LOSS_W-1:0] loss_now;
  wire loss_hold;
  wire ev_load;
  wire [2:0] ev_kind_n;
  wire [CW_PORT_W-1:0] ev_port_n;
  wire ev_first_n;
  wire ev_last_n;
  wire ev_fin_n;
  wire ev_bad_n;
  wire [CW_ALLOC_W-1:0] ev_alloc_n;
  wire [CW_FRAME_LEN_W-1:0] ev_len_n;
  wire [1:0] ev_key_n;
  wire [CW_ONU_W-1:0] ev_onu_n;
  wire [USD_LANE_CNT_W-2:0] ev_block_n;
  wire bh_fire;
  wire rpt_push;
  wire rpt_room;
  wire [CW_ALLOC_W-1:0] rpt_alloc_n;
  wire msg_push;
  wire msg_room;
  wire msg_last_n;
  wire c_burst;
  wire c_bh_bad;
  wire c_hec_fixed;
  wire c_hec_failed;
  wire c_msg_sent;
  wire c_msg_discarded;
  wire c_unmatched;
  wire c_ah_bad;
  wire c_rpt_suppressed;
  wire c_eh_bad;

  cw_usd_walk #(
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .parse_enable    (parse_enable),
      .tok_valid       (tok_valid),
      .tok_ready       (tok_ready),
      .tok_kind        (tok_kind),
      .tok_type        (tok_data[15:8]),
      .tok_struct      (tok_struct),
      .tok_hec_good    (tok_hec_good),
      .tok_hec_fixed   (tok_hec_fixed),
      .tok_cw_bad      (tok_cw_bad),
      .tok_sop         (tok_sop),
      .tok_eop         (tok_eop),
      .tok_tag         (tok_tag),
      .tok_count       (tok_count),
      .bwa_rec_valid   (rec_valid),
      .bwa_rec_ready   (rec_ready),
      .bwa_rec_data    (rec_data),
      .rec_pending     (rec_pending),
      .rec_empty       (rec_empty),
      .skip_ready      (skip_ready),
      .skip_stuck      (skip_stuck),
      .skip            (skip),
      .loss_read       (loss_read),
      .loss_raddr      (loss_raddr),
      .loss_write      (loss_write),
      .loss_waddr      (loss_waddr),
      .loss_inc        (loss_inc),
      .loss_lanes      (loss_lanes),
      .loss_hold       (loss_hold),
      .ev_hold         (ev_hold),
      .ev_load         (ev_load),
      .ev_kind_n       (ev_kind_n),
      .ev_port_n       (ev_port_n),
      .ev_first_n      (ev_first_n),
      .ev_last_n       (ev_last_n),
      .ev_fin_n        (ev_fin_n),
      .ev_bad_n        (ev_bad_n),
      .ev_alloc_n      (ev_alloc_n),
      .ev_len_n        (ev_len_n),
      .ev_key_n        (ev_key_n),
      .ev_onu_n        (ev_onu_n),
      .ev_block_n      (ev_block_n),
      .bh_fire         (bh_fire),
      .rpt_push        (rpt_push),
      .rpt_room        (rpt_room),
      .rpt_alloc_n     (rpt_alloc_n),
      .msg_push        (msg_push),
      .msg_room        (msg_room),
      .msg_last_n      (msg_last_n),
      .c_burst         (c_burst),
      .c_bh_bad        (c_bh_bad),
      .c_hec_fixed     (c_hec_fixed),
      .c_hec_failed    (c_hec_failed),
      .c_msg_sent      (c_msg_sent),
      .c_msg_discarded (c_msg_discarded),
      .c_unmatched     (c_unmatched),
      .c_ah_bad        (c_ah_bad),
      .c_rpt_suppressed(c_rpt_suppressed),
      .c_eh_bad        (c_eh_bad)
  );

  cw_usd_loss #(
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_loss (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_clear    (init_clear),
      .init_addr     (init_addr),
      .loss_read     (loss_read),
      .loss_rvalid   (rec_valid),
      .loss_raddr    (loss_raddr),
      .loss_write    (loss_write),
      .loss_waddr    (loss_waddr),
      .loss_inc      (loss_inc),
      .loss_lanes    (loss_lanes),
      .loss_now      (loss_now),
      .loss_hold     (loss_hold),
      .lost_valid    (lost_valid),
      .lost_ready    (lost_ready),
      .lost_alloc    (lost_alloc),
      .lost_size     (lost_size),
      .lost_busy     (lost_busy),
      .alloc_cfg_req (alloc_cfg_req),
      .alloc_cfg_addr(alloc_cfg_addr),
      .alloc_cfg_ack (alloc_cfg_ack),
      .alloc_cfg_loss(alloc_cfg_loss),
      .alloc_cfg_skip(alloc_cfg_skip)
  );

  cw_usd_emit u_emit (
      .clk               (clk),
      .rst_n             (rst_n),
      .ev_load           (ev_load),
      .ev_kind_n         (ev_kind_n),
      .ev_port_n         (ev_port_n),
      .ev_first_n        (ev_first_n),
      .ev_last_n         (ev_last_n),
      .ev_fin_n          (ev_fin_n),
      .ev_bad_n          (ev_bad_n),
      .ev_loss_n         (loss_now),
      .ev_alloc_n        (ev_alloc_n),
      .ev_len_n          (ev_len_n),
      .ev_data_n         (tok_data),
      .ev_key_n          (ev_key_n),
      .ev_onu_n          (ev_onu_n),
      .ev_block_n        (ev_block_n),
      .lane_struct       (tok_struct),
      .bh_fire           (bh_fire),
      .rpt_push          (rpt_push),
      .rpt_room          (rpt_room),
      .rpt_alloc_n       (rpt_alloc_n),
      .rpt_seq_n         (tok_tag[CW_TAG_SEQ_LO+:CW_SEQ_W]),
      .msg_push          (msg_push),
      .msg_room          (msg_room),
      .msg_last_n        (msg_last_n),
      .c_burst           (c_burst),
      .c_bh_bad          (c_bh_bad),
      .c_hec_fixed       (c_hec_fixed),
      .c_hec_failed      (c_hec_failed),
      .c_msg_sent        (c_msg_sent),
      .c_msg_discarded   (c_msg_discarded),
      .c_unmatched       (c_unmatched),
      .c_ah_bad          (c_ah_bad),
      .c_rpt_suppressed  (c_rpt_suppressed),
      .c_eh_bad          (c_eh_bad),
      .ev_valid          (ev_valid),
      .ev_kind           (ev_kind),
      .ev_port           (ev_port),
      .ev_first          (ev_first),
      .ev_last           (ev_last),
      .ev_fin            (ev_fin),
      .ev_bad            (ev_bad),
      .ev_loss           (ev_loss),
      .ev_alloc          (ev_alloc),
      .ev_len            (ev_len),
      .ev_data           (ev_data),
      .ev_key            (ev_key),
      .ev_onu            (ev_onu),
      .ev_block          (ev_block),
      .usd_bh_valid      (usd_bh_valid),
      .usd_bh_onu        (usd_bh_onu),
      .usd_bh_ack        (usd_bh_ack),
      .usd_bh_ack_valid  (usd_bh_ack_valid),
      .usd_bh_pending    (usd_bh_pending),
      .usd_rpt_valid     (usd_rpt_valid),
      .usd_rpt_ready     (usd_rpt_ready),
      .usd_rpt_alloc     (usd_rpt_alloc),
      .usd_rpt_words     (usd_rpt_words),
      .usd_rpt_seq       (usd_rpt_seq),
      .usd_msg_valid     (usd_msg_valid),
      .usd_msg_ready     (usd_msg_ready),
      .usd_msg_data      (usd_msg_data),
      .usd_msg_onu       (usd_msg_onu),
      .usd_msg_last      (usd_msg_last),
      .cnt_burst         (cnt_burst),
      .cnt_bh_bad        (cnt_bh_bad),
      .cnt_hec_fixed     (cnt_hec_fixed),
      .cnt_msg_sent      (cnt_msg_sent),
      .cnt_msg_discarded (cnt_msg_discarded),
      .cnt_unmatched     (cnt_unmatched),
      .cnt_ah_bad        (cnt_ah_bad),
      .cnt_rpt_suppressed(cnt_rpt_suppressed),
      .cnt_eh_bad        (cnt_eh_bad),
      .cnt_onu           (cnt_onu),
      .cnt_hec_failed    (cnt_hec_failed)
  );

endmodule
