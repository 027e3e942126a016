// Upstream deframer: decoded codewords in, reports, burst-header events,
// messages and reassembled frames out. The splitter and parser walk each
// burst by its allocation records, reassembly links fragments per port ID in
// a shared cell buffer, and egress sends finished frames to the fabric.
module cw_usd #(
    parameter ONU_COUNT   = 128,
    parameter ALLOC_COUNT = 1024,
    parameter PORT_COUNT  = 4096,
    parameter USR_CELLS   = 65536,
    parameter AES_HOOK    = 0
) (
    clk,
    rst_n,
    dec_out_valid,
    dec_out_ready,
    dec_out_data,
    dec_out_bytes,
    dec_out_sop,
    dec_out_eop,
    dec_out_tag,
    dec_out_result,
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
    usd_hec_valid,
    usd_hec_onu,
    usd_hec_fixed,
    usd_hec_failed,
    usd_overflow,
    usd_msg_valid,
    usd_msg_ready,
    usd_msg_data,
    usd_msg_onu,
    usd_msg_last,
    usd_disc_valid,
    usd_disc_seq,
    usd_disc_position,
    usd_disc_serial,
    usd_disc_delay,
    usd_disc_rate,
    usd_dcr_valid,
    usd_dcr_payload,
    usd_dcr_key,
    usd_dcr_onu,
    usd_dcr_lane,
    usd_dcr_seq,
    usd_dcr_data,
    usd_dcr_bad,
    usd_dcr_event,
    aes_dcr_hold,
    usd_ev_hold,
    aes_dcr_valid,
    aes_dcr_data,
    aes_dcr_bad,
    aes_dcr_event,
    dsf_sync,
    rng_onu_down,
    m_us_tvalid,
    m_us_tready,
    m_us_tdata,
    m_us_tkeep,
    m_us_tlast,
    m_us_tuser,
    usd_cfg_req,
    usd_cfg_write,
    usd_cfg_addr,
    usd_cfg_wdata,
    usd_cfg_ack,
    usd_cfg_rdata,
    usd_cfg_error,
    usd_init_done
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  localparam USD_DCR_EVENT_W = 6 + CW_PORT_W + USD_LOSS_W + CW_ALLOC_W + CW_FRAME_LEN_W + CW_ONU_W;

  input wire clk;
  input wire rst_n;
  // decoded stream
  input wire dec_out_valid;
  output wire dec_out_ready;
  input wire [CW_WORD_W-1:0] dec_out_data;
  input wire [CW_BYTE_CNT_W-1:0] dec_out_bytes;
  input wire dec_out_sop;
  input wire dec_out_eop;
  input wire [CW_TAG_W-1:0] dec_out_tag;
  input wire [CW_RES_W-1:0] dec_out_result;
  // allocation records
  input wire bwa_rec_valid;
  output wire bwa_rec_ready;
  input wire [CW_REC_W-1:0] bwa_rec_data;
  // reports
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
  // header checks per ONU and reassembly drops, to the statistics unit
  output wire usd_hec_valid;
  output wire [CW_ONU_W-1:0] usd_hec_onu;
  output wire usd_hec_fixed;
  output wire usd_hec_failed;
  output wire usd_overflow;
  // upstream messages
  output wire usd_msg_valid;
  input wire usd_msg_ready;
  output wire [63:0] usd_msg_data;
  output wire [CW_ONU_W-1:0] usd_msg_onu;
  output wire usd_msg_last;
  // discovery responses to ranging
  output wire usd_disc_valid;
  output wire [CW_SEQ_W-1:0] usd_disc_seq;
  output wire [23:0] usd_disc_position;
  output wire [63:0] usd_disc_serial;
  output wire [31:0] usd_disc_delay;
  output wire usd_disc_rate;
  // decryption point, to and from the AES unit when AES_HOOK is set
  output wire usd_dcr_valid;
  output wire usd_dcr_payload;
  output wire [1:0] usd_dcr_key;
  output wire [CW_ONU_W-1:0] usd_dcr_onu;
  output wire [USD_LANE_CNT_W-1:0] usd_dcr_lane;
  output wire [CW_SEQ_W-1:0] usd_dcr_seq;
  output wire [63:0] usd_dcr_data;
  output wire usd_dcr_bad;
  output wire [USD_DCR_EVENT_W-1:0] usd_dcr_event;
  output wire usd_ev_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire aes_dcr_hold;
  input wire aes_dcr_valid;
  input wire [63:0] aes_dcr_data;
  input wire aes_dcr_bad;
  input wire [USD_DCR_EVENT_W-1:0] aes_dcr_event;
  /* verilator lint_on UNUSEDSIGNAL */
  // frame sync and ONU state
  input wire dsf_sync;
  input wire [ONU_COUNT-1:0] rng_onu_down;
  // fabric upstream
  output wire m_us_tvalid;
  input wire m_us_tready;
  output wire [CW_WORD_W-1:0] m_us_tdata;
  output wire [CW_WORD_BYTES-1:0] m_us_tkeep;
  output wire m_us_tlast;
  output wire [CW_PORT_W:0] m_us_tuser;
  // configuration
  input wire usd_cfg_req;
  input wire usd_cfg_write;
  input wire [CW_CFG_ADDR_W-1:0] usd_cfg_addr;
  input wire [CW_REG_W-1:0] usd_cfg_wdata;
  output wire usd_cfg_ack;
  output wire [CW_REG_W-1:0] usd_cfg_rdata;
  output wire usd_cfg_error;
  output reg usd_init_done;


  localparam CELL_W = $clog2(USR_CELLS);
  localparam PORT_AW = $clog2(PORT_COUNT);
  localparam ALLOC_AW = $clog2(ALLOC_COUNT);
  localparam EGQ_W = 2 + CW_PORT_W + CW_FRAME_LEN_W + CELL_W;
  localparam INIT_COUNT = (PORT_COUNT > ALLOC_COUNT) ? PORT_COUNT : ALLOC_COUNT;
  localparam INIT_W = $clog2(INIT_COUNT + 1);
  localparam FIFO_COUNT_W = $clog2(USR_CELLS + 4);
  localparam [INIT_W-1:0] INIT_LAST = INIT_COUNT[INIT_W-1:0] - 1'b1;

  // initialization
  reg [INIT_W-1:0] init_addr;
  reg              init_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr <= {INIT_W{1'b0}};
      init_clear <= 1'b1;
      usd_init_done <= 1'b0;
    end else begin
      if (init_clear) begin
        init_addr <= init_addr + 1'b1;
        if (init_addr == INIT_LAST) begin
          init_clear <= 1'b0;
        end
      end
      usd_init_done <= !init_clear;
    end
  end

  // splitter
  wire                      split_valid;
  wire                      split_ready;
  wire [               1:0] split_kind;
  wire [              63:0] split_data;
  wire [              63:0] split_struct;
  wire                      split_hec_good;
  wire                      split_hec_fixed;
  wire                      split_cw_bad;
  wire                      split_sop;
  wire                      split_eop;
  wire [      CW_TAG_W-1:0] split_tag;
  wire [USD_LANE_CNT_W-1:0] split_count;
  wire                      tok_valid;
  wire                      tok_ready;
  wire [               1:0] tok_kind;
  wire [              63:0] tok_data;
  wire [              63:0] tok_struct;
  wire                      tok_hec_good;
  wire                      tok_hec_fixed;
  wire                      tok_cw_bad;
  wire                      tok_sop;
  wire                      tok_eop;
  wire [      CW_TAG_W-1:0] tok_tag;
  wire [USD_LANE_CNT_W-1:0] tok_count;
  wire                      split_discovery;
  wire [ CW_RES_ITER_W-1:0] split_tokens;

  cw_usd_split u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .split_enable   (usd_init_done),
      .dec_out_valid  (dec_out_valid),
      .dec_out_ready  (dec_out_ready),
      .dec_out_data   (dec_out_data),
      .dec_out_bytes  (dec_out_bytes),
      .dec_out_sop    (dec_out_sop),
      .dec_out_eop    (dec_out_eop),
      .dec_out_tag    (dec_out_tag),
      .dec_out_result (dec_out_result),
      .tok_valid      (split_valid),
      .tok_ready      (split_ready),
      .tok_kind       (split_kind),
      .tok_data       (split_data),
      .tok_struct     (split_struct),
      .tok_hec_good   (split_hec_good),
      .tok_hec_fixed  (split_hec_fixed),
      .tok_cw_bad     (split_cw_bad),
      .tok_sop        (split_sop),
      .tok_eop        (split_eop),
      .tok_tag        (split_tag),
      .tok_count      (split_count),
      .split_discovery(split_discovery),
      .split_tokens   (split_tokens)
  );

  cw_usd_disc u_disc (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_out_valid    (dec_out_valid),
      .dec_out_ready    (dec_out_ready),
      .dec_out_data     (dec_out_data),
      .dec_out_tag      (dec_out_tag),
      .dec_out_result   (dec_out_result),
      .dec_out_sop      (dec_out_sop),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate)
  );

  // A register slice between splitter and parser keeps the parser's decision
  // off the decoded-stream ready path.
  localparam TOK_W = 2 + 64 + 64 + 5 + CW_TAG_W + USD_LANE_CNT_W;

  cw_pipe #(
      .WIDTH(TOK_W)
  ) u_tok_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_in_valid(split_valid),
      .pipe_in_ready(split_ready),
      .pipe_in_data({
        split_kind,
        split_data,
        split_struct,
        split_hec_good,
        split_hec_fixed,
        split_cw_bad,
        split_sop,
        split_eop,
        split_tag,
        split_count
      }),
      .pipe_out_valid(tok_valid),
      .pipe_out_ready(tok_ready),
      .pipe_out_data({
        tok_kind,
        tok_data,
        tok_struct,
        tok_hec_good,
        tok_hec_fixed,
        tok_cw_bad,
        tok_sop,
        tok_eop,
        tok_tag,
        tok_count
      })
  );


  // record prefetch, so that records are taken as soon as they come
  wire                rec_valid;
  wire                rec_ready;
  wire [CW_REC_W-1:0] rec_data;
  wire                rec_room;
  // occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         2:0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bwa_rec_ready = rec_room && usd_init_done;

  cw_fifo #(
      .WIDTH(CW_REC_W),
      .DEPTH(4)
  ) u_rec_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (bwa_rec_valid && usd_init_done),
      .fifo_in_ready (rec_room),
      .fifo_in_data  (bwa_rec_data),
      .fifo_out_valid(rec_valid),
      .fifo_out_ready(rec_ready),
      .fifo_out_data (rec_data),
      .fifo_count    (rec_count)
  );

  // parser
  wire                      ev_hold;
  wire                      dcr_in_valid;
  wire [               2:0] dcr_in_kind;
  wire [     CW_PORT_W-1:0] dcr_in_port;
  wire                      dcr_in_first;
  wire                      dcr_in_last;
  wire                      dcr_in_fin;
  wire                      dcr_in_bad;
  wire [    USD_LOSS_W-1:0] dcr_in_loss;
  wire [    CW_ALLOC_W-1:0] dcr_in_alloc;
  wire [CW_FRAME_LEN_W-1:0] dcr_in_len;
  wire [              63:0] dcr_in_data;
  wire [               1:0] dcr_in_key;
  wire [      CW_ONU_W-1:0] dcr_in_onu;
  wire [USD_LANE_CNT_W-2:0] dcr_in_block;
  wire                      alloc_cfg_req;
  wire                      alloc_cfg_ack;
  wire [    USD_LOSS_W-1:0] alloc_cfg_loss;
  wire [    USD_SKIP_W-1:0] alloc_cfg_skip;
  wire                      cnt_burst;
  wire                      cnt_bh_bad;
  wire                      cnt_hec_fixed;
  wire                      cnt_msg_sent;
  wire                      cnt_msg_discarded;
  wire                      cnt_unmatched;
  wire                      cnt_ah_bad;
  wire                      cnt_rpt_suppressed;
  wire                      cnt_eh_bad;
  wire [      CW_ONU_W-1:0] cnt_onu;
  wire                      cnt_hec_failed;
  wire                      rsm_drop;

  cw_usd_parse #(
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_parse (
      .clk               (clk),
      .rst_n             (rst_n),
      .parse_enable      (usd_init_done),
      .tok_valid         (tok_valid),
      .tok_ready         (tok_ready),
      .tok_kind          (tok_kind),
      .tok_data          (tok_data),
      .tok_struct        (tok_struct),
      .tok_hec_good      (tok_hec_good),
      .tok_hec_fixed     (tok_hec_fixed),
      .tok_cw_bad        (tok_cw_bad),
      .tok_sop           (tok_sop),
      .tok_eop           (tok_eop),
      .tok_tag           (tok_tag),
      .tok_count         (tok_count),
      .bwa_rec_valid     (rec_valid),
      .bwa_rec_ready     (rec_ready),
      .bwa_rec_data      (rec_data),
      .usd_rpt_valid     (usd_rpt_valid),
      .usd_rpt_ready     (usd_rpt_ready),
      .usd_rpt_alloc     (usd_rpt_alloc),
      .usd_rpt_words     (usd_rpt_words),
      .usd_rpt_seq       (usd_rpt_seq),
      .usd_bh_valid      (usd_bh_valid),
      .usd_bh_onu        (usd_bh_onu),
      .usd_bh_ack        (usd_bh_ack),
      .usd_bh_ack_valid  (usd_bh_ack_valid),
      .usd_bh_pending    (usd_bh_pending),
      .usd_msg_valid     (usd_msg_valid),
      .usd_msg_ready     (usd_msg_ready),
      .usd_msg_data      (usd_msg_data),
      .usd_msg_onu       (usd_msg_onu),
      .usd_msg_last      (usd_msg_last),
      .ev_hold           (ev_hold),
      .ev_valid          (dcr_in_valid),
      .ev_kind           (dcr_in_kind),
      .ev_port           (dcr_in_port),
      .ev_first          (dcr_in_first),
      .ev_last           (dcr_in_last),
      .ev_fin            (dcr_in_fin),
      .ev_bad            (dcr_in_bad),
      .ev_loss           (dcr_in_loss),
      .ev_alloc          (dcr_in_alloc),
      .ev_len            (dcr_in_len),
      .ev_data           (dcr_in_data),
      .ev_key            (dcr_in_key),
      .ev_onu            (dcr_in_onu),
      .ev_block          (dcr_in_block),
      .init_clear        (init_clear),
      .init_addr         (init_addr[ALLOC_AW-1:0]),
      .alloc_cfg_req     (alloc_cfg_req),
      .alloc_cfg_addr    (usd_cfg_addr[3+:ALLOC_AW]),
      .alloc_cfg_ack     (alloc_cfg_ack),
      .alloc_cfg_loss    (alloc_cfg_loss),
      .alloc_cfg_skip    (alloc_cfg_skip),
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

  // Decryption point. With AES_HOOK set, every parser event goes through the
  // AES unit, which decrypts payload lanes and hands the events back in order,
  // and reassembly's hold reaches the parser through it. A full codeword has
  // 228 lanes, an even number, so a lane's parity in the burst is its parity
  // in its codeword, which we count on the token stream.
  reg                        tok_lane_odd;
  reg                        dcr_lane_odd;
  reg  [       CW_SEQ_W-1:0] dcr_seq;
  wire                       tok_odd_now = !tok_sop && tok_lane_odd;
  wire                       rsm_ev_hold;
  wire                       dcr_out_valid;
  wire [                2:0] dcr_out_kind;
  wire [      CW_PORT_W-1:0] dcr_out_port;
  wire                       dcr_out_first;
  wire                       dcr_out_last;
  wire                       dcr_out_fin;
  wire                       dcr_out_bad;
  wire [     USD_LOSS_W-1:0] dcr_out_loss;
  wire [     CW_ALLOC_W-1:0] dcr_out_alloc;
  wire [ CW_FRAME_LEN_W-1:0] dcr_out_len;
  wire [               63:0] dcr_out_data;
  wire [       CW_ONU_W-1:0] dcr_out_onu;
  wire [USD_DCR_EVENT_W-1:0] dcr_in_event;
  wire [USD_DCR_EVENT_W-1:0] dcr_out_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_lane_odd <= 1'b0;
      dcr_lane_odd <= 1'b0;
      dcr_seq <= {CW_SEQ_W{1'b0}};
    end else if (tok_valid && tok_ready) begin
      tok_lane_odd <= !tok_odd_now;
      dcr_lane_odd <= tok_odd_now;
      dcr_seq <= tok_tag[CW_TAG_SEQ_LO+:CW_SEQ_W];
    end
  end

  assign dcr_in_event = {
    dcr_in_kind,
    dcr_in_port,
    dcr_in_first,
    dcr_in_last,
    dcr_in_fin,
    dcr_in_loss,
    dcr_in_alloc,
    dcr_in_len,
    dcr_in_onu
  };
  assign usd_dcr_valid = dcr_in_valid;
  assign usd_dcr_payload = dcr_in_kind == USD_EV_DATA;
  assign usd_dcr_key = dcr_in_key;
  assign usd_dcr_onu = dcr_in_onu;
  assign usd_dcr_lane = {dcr_in_block, dcr_lane_odd};
  assign usd_dcr_seq = dcr_seq;
  assign usd_dcr_data = dcr_in_data;
  assign usd_dcr_bad = dcr_in_bad;
  assign usd_dcr_event = dcr_in_event;
  assign usd_ev_hold = rsm_ev_hold;
  assign ev_hold = (AES_HOOK != 0) ? aes_dcr_hold : rsm_ev_hold;
  assign dcr_out_valid = (AES_HOOK != 0) ? aes_dcr_valid : dcr_in_valid;
  assign dcr_out_data = (AES_HOOK != 0) ? aes_dcr_data : dcr_in_data;
  assign dcr_out_bad = (AES_HOOK != 0) ? aes_dcr_bad : dcr_in_bad;
  assign dcr_out_event = (AES_HOOK != 0) ? aes_dcr_event : dcr_in_event;
  assign {
    dcr_out_kind,
    dcr_out_port,
    dcr_out_first,
    dcr_out_last,
    dcr_out_fin,
    dcr_out_loss,
    dcr_out_alloc,
    dcr_out_len,
    dcr_out_onu
  } = dcr_out_event;

  // reassembly
  wire [   USD_AGE_W-1:0] age_limit;
  wire                    port_cfg_ack;
  wire [4*USD_PCNT_W-1:0] port_cfg_data;
  wire                    port_cfg_req;
  wire                    free_valid;
  wire [      CELL_W-1:0] free_cell_out;
  wire                    free_pop;
  wire [        CELL_W:0] free_mark;
  // cell allocations are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    cell_take;
  wire [      CELL_W-1:0] cell_taken;
  wire                    cell_frame_start;
  wire [   CW_PORT_W-1:0] cell_port;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    cellw_en;
  wire [             1:0] cellw_bank;
  wire [        CELL_W:0] cellw_addr;
  wire [            63:0] cellw_data;
  wire                    linkw_en;
  wire [      CELL_W-1:0] linkw_addr;
  wire [      CELL_W-1:0] linkw_data;
  wire                    egq_push;
  wire [       EGQ_W-1:0] egq_in_data;

  cw_usd_rsm #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT),
      .USR_CELLS (USR_CELLS)
  ) u_rsm (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_clear      (init_clear),
      .init_addr       (init_addr[PORT_AW-1:0]),
      .rsm_enable      (usd_init_done),
      .ev_hold         (rsm_ev_hold),
      .ev_valid        (dcr_out_valid),
      .ev_kind         (dcr_out_kind),
      .ev_port         (dcr_out_port),
      .ev_first        (dcr_out_first),
      .ev_last         (dcr_out_last),
      .ev_fin          (dcr_out_fin),
      .ev_bad          (dcr_out_bad),
      .ev_loss         (dcr_out_loss),
      .ev_alloc        (dcr_out_alloc),
      .ev_len          (dcr_out_len),
      .ev_data         (dcr_out_data),
      .ev_onu          (dcr_out_onu),
      .frame_tick      (dsf_sync),
      .age_limit       (age_limit),
      .onu_down        (rng_onu_down),
      .port_cfg_req    (port_cfg_req),
      .port_cfg_addr   (usd_cfg_addr[4+:PORT_AW]),
      .port_cfg_ack    (port_cfg_ack),
      .port_cfg_data   (port_cfg_data),
      .free_valid      (free_valid),
      .free_cell       (free_cell_out),
      .free_pop        (free_pop),
      .free_mark       (free_mark),
      .cell_take       (cell_take),
      .cell_taken      (cell_taken),
      .cell_frame_start(cell_frame_start),
      .cell_port       (cell_port),
      .cellw_en        (cellw_en),
      .cellw_bank      (cellw_bank),
      .cellw_addr      (cellw_addr),
      .cellw_data      (cellw_data),
      .linkw_en        (linkw_en),
      .linkw_addr      (linkw_addr),
      .linkw_data      (linkw_data),
      .egq_push        (egq_push),
      .rsm_drop        (rsm_drop),
      .egq_data        (egq_in_data)
  );

  // cell storage and egress
  wire [FIFO_COUNT_W-1:0] free_count;

  cw_usd_buf #(
      .USR_CELLS(USR_CELLS)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .egq_push     (egq_push),
      .egq_in_data  (egq_in_data),
      .free_valid   (free_valid),
      .free_cell_out(free_cell_out),
      .free_pop     (free_pop),
      .free_count   (free_count),
      .cellw_en     (cellw_en),
      .cellw_bank   (cellw_bank),
      .cellw_addr   (cellw_addr),
      .cellw_data   (cellw_data),
      .linkw_en     (linkw_en),
      .linkw_addr   (linkw_addr),
      .linkw_data   (linkw_data),
      .m_us_tvalid  (m_us_tvalid),
      .m_us_tready  (m_us_tready),
      .m_us_tdata   (m_us_tdata),
      .m_us_tkeep   (m_us_tkeep),
      .m_us_tlast   (m_us_tlast),
      .m_us_tuser   (m_us_tuser)
  );

  // statistics events
  assign usd_hec_valid = cnt_hec_fixed || cnt_hec_failed;
  assign usd_hec_onu = cnt_onu;
  assign usd_hec_fixed = cnt_hec_fixed;
  assign usd_hec_failed = cnt_hec_failed;
  assign usd_overflow = rsm_drop;

  // counters and configuration port
  cw_usd_regs #(
      .ALLOC_COUNT(ALLOC_COUNT),
      .PORT_COUNT (PORT_COUNT),
      .USR_CELLS  (USR_CELLS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .cnt_burst         (cnt_burst),
      .cnt_bh_bad        (cnt_bh_bad),
      .cnt_hec_fixed     (cnt_hec_fixed),
      .cnt_msg_sent      (cnt_msg_sent),
      .cnt_msg_discarded (cnt_msg_discarded),
      .cnt_unmatched     (cnt_unmatched),
      .split_discovery   (split_discovery),
      .split_tokens      (split_tokens),
      .cnt_ah_bad        (cnt_ah_bad),
      .cnt_rpt_suppressed(cnt_rpt_suppressed),
      .cnt_eh_bad        (cnt_eh_bad),
      .free_mark         (free_mark),
      .free_count        (free_count),
      .age_limit         (age_limit),
      .port_cfg_req      (port_cfg_req),
      .port_cfg_ack      (port_cfg_ack),
      .port_cfg_data     (port_cfg_data),
      .alloc_cfg_req     (alloc_cfg_req),
      .alloc_cfg_ack     (alloc_cfg_ack),
      .alloc_cfg_loss    (alloc_cfg_loss),
      .alloc_cfg_skip    (alloc_cfg_skip),
      .usd_cfg_req       (usd_cfg_req),
      .usd_cfg_write     (usd_cfg_write),
      .usd_cfg_addr      (usd_cfg_addr),
      .usd_cfg_wdata     (usd_cfg_wdata),
      .usd_cfg_ack       (usd_cfg_ack),
      .usd_cfg_rdata     (usd_cfg_rdata),
      .usd_cfg_error     (usd_cfg_error)
  );

endmodule
