// Burst walk of the upstream deframer parser. It matches each codeword to its
// burst record, then walks the burst one lane per cycle: burst header,
// message slot, and for each allocation record its header and encapsulated
// fragments. Lost lanes that run to the burst's end finish the allocation they
// cut and then skip the burst's remaining records in one step, which the
// record table counts as lost. Other lost lanes are skipped a whole structure
// per cycle. Bursts that never came, or that a dropped run covers whole, are
// skipped the same way.
module cw_usd_walk #(
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT)
) (
    clk,
    rst_n,
    parse_enable,
    tok_valid,
    tok_ready,
    tok_kind,
    tok_type,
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
    rec_pending,
    rec_empty,
    skip_ready,
    skip_stuck,
    skip,
    loss_read,
    loss_raddr,
    loss_write,
    loss_waddr,
    loss_inc,
    loss_lanes,
    loss_hold,
    ev_hold,
    ev_load,
    ev_kind_n,
    ev_port_n,
    ev_first_n,
    ev_last_n,
    ev_fin_n,
    ev_bad_n,
    ev_alloc_n,
    ev_len_n,
    ev_key_n,
    ev_onu_n,
    ev_block_n,
    bh_fire,
    rpt_push,
    rpt_room,
    rpt_alloc_n,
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
    c_eh_bad
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire parse_enable;
  // lane tokens
  input wire tok_valid;
  output reg tok_ready;
  input wire [1:0] tok_kind;
  input wire [7:0] tok_type;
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
  output reg bwa_rec_ready;
  input wire [CW_REC_W-1:0] bwa_rec_data;
  input wire rec_pending;
  input wire rec_empty;
  // skip to the next burst's last record
  input wire skip_ready;
  input wire skip_stuck;
  output reg skip;
  // allocation counters
  output reg loss_read;
  output wire [ALLOC_AW-1:0] loss_raddr;
  output reg loss_write;
  output reg [ALLOC_AW-1:0] loss_waddr;
  output reg loss_inc;
  output reg [USD_LANE_CNT_W-1:0] loss_lanes;
  input wire loss_hold;
  // output side
  input wire ev_hold;
  output reg ev_load;
  output reg [2:0] ev_kind_n;
  output wire [CW_PORT_W-1:0] ev_port_n;
  output reg ev_first_n;
  output reg ev_last_n;
  output reg ev_fin_n;
  output wire ev_bad_n;
  output wire [CW_ALLOC_W-1:0] ev_alloc_n;
  output reg [CW_FRAME_LEN_W-1:0] ev_len_n;
  output wire [1:0] ev_key_n;
  output wire [CW_ONU_W-1:0] ev_onu_n;
  output wire [USD_LANE_CNT_W-2:0] ev_block_n;
  output reg bh_fire;
  output reg rpt_push;
  input wire rpt_room;
  output wire [CW_ALLOC_W-1:0] rpt_alloc_n;
  output reg msg_push;
  input wire msg_room;
  output wire msg_last_n;
  // event counts
  output reg c_burst;
  output reg c_bh_bad;
  output wire c_hec_fixed;
  output wire c_hec_failed;
  output reg c_msg_sent;
  output reg c_msg_discarded;
  output reg c_unmatched;
  output reg c_ah_bad;
  output reg c_rpt_suppressed;
  output reg c_eh_bad;

  localparam FRAG_LANES_W = 11;

  // record fields
  wire [CW_SEQ_W-1:0] rec_seq = bwa_rec_data[CW_REC_SEQ_LO+:CW_SEQ_W];
  wire [CW_AS_SIZE_W-1:0] rec_size = bwa_rec_data[CW_REC_SIZE_LO+:CW_AS_SIZE_W];
  wire [CW_ALLOC_W-1:0] rec_alloc = bwa_rec_data[CW_REC_ALLOC_LO+:CW_ALLOC_W];
  wire [CW_ONU_W-1:0] rec_onu = bwa_rec_data[CW_REC_ONU_LO+:CW_ONU_W];
  wire rec_msg = bwa_rec_data[CW_REC_MSG];
  wire rec_last = bwa_rec_data[CW_REC_LAST];
  wire rec_is_alloc = bwa_rec_data[CW_REC_KIND] == CW_REC_KIND_ALLOC;

  // token fields
  wire [CW_SEQ_W-1:0] tok_seq = tok_tag[CW_TAG_SEQ_LO+:CW_SEQ_W];
  wire tok_cw_last = tok_tag[CW_TAG_LAST];
  wire tok_quiet = tok_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] == CW_STATUS_DISCOVERY;
  wire [CW_SEQ_W-1:0] seq_diff = tok_seq - rec_seq;

  // encapsulation header fields (corrected structure)
  wire [CW_FRAME_LEN_W-1:0] eh_len = tok_struct[CW_EH_LEN_LO+:CW_FRAME_LEN_W];
  wire [CW_PORT_W-1:0] eh_port = tok_struct[CW_EH_PORT_LO+:CW_PORT_W];
  wire eh_first = tok_struct[CW_EH_FIRST];
  wire eh_last = tok_struct[CW_EH_LAST];
  wire [1:0] eh_key = tok_struct[CW_EH_KEY_LO+:2];
  wire eh_idle = tok_struct[CW_EH_IDLE];
  wire [FRAG_LANES_W-1:0] eh_lanes = eh_len[CW_FRAME_LEN_W-1:3] + {10'd0, |eh_len[2:0]};

  // parser state
  reg [1:0] mode;
  reg drain_write;
  reg [CW_ALLOC_W-1:0] drain_alloc;
  reg [CW_AS_SIZE_W-1:0] drain_size;
  reg drain_done;
  reg bst_active;
  reg bst_ending;
  reg [CW_SEQ_W-1:0] bst_seq;
  reg [CW_ONU_W-1:0] bst_onu;
  reg bst_msg;
  reg bst_bh_good;
  reg bst_recs_done;
  reg [USD_LANE_CNT_W-1:0] bst_left;
  reg [USD_LANE_CNT_W-1:0] bst_lane;
  reg [2:0] item;
  reg [USD_LANE_CNT_W-1:0] item_left;
  reg msg_forward;
  reg lost_busy;
  reg [USD_LANE_CNT_W-1:0] lost_left;
  reg lost_end;
  reg alloc_active;
  reg [CW_ALLOC_W-1:0] alloc_id;
  reg alloc_lost;
  reg alloc_hit;
  reg [USD_LANE_CNT_W-1:0] skip_lanes;
  reg [1:0] enc;
  reg [FRAG_LANES_W-1:0] enc_left;
  reg [CW_PORT_W-1:0] frag_port;
  reg frag_last;
  reg [1:0] frag_key;
  reg zero_end;

  // next state
  reg [1:0] mode_n;
  reg drain_write_n;
  reg [CW_ALLOC_W-1:0] drain_alloc_n;
  reg [CW_AS_SIZE_W-1:0] drain_size_n;
  reg drain_done_n;
  reg bst_active_n;
  reg bst_ending_n;
  reg [CW_SEQ_W-1:0] bst_seq_n;
  reg [CW_ONU_W-1:0] bst_onu_n;
  reg bst_msg_n;
  reg bst_bh_good_n;
  reg bst_recs_done_n;
  reg [USD_LANE_CNT_W-1:0] bst_left_n;
  reg [USD_LANE_CNT_W-1:0] bst_lane_n;
  reg [2:0] item_n;
  reg [USD_LANE_CNT_W-1:0] item_left_n;
  reg msg_forward_n;
  reg lost_busy_n;
  reg [USD_LANE_CNT_W-1:0] lost_left_n;
  reg lost_end_n;
  reg alloc_active_n;
  reg [CW_ALLOC_W-1:0] alloc_id_n;
  reg alloc_lost_n;
  reg alloc_hit_n;
  reg [USD_LANE_CNT_W-1:0] skip_lanes_n;
  reg [1:0] enc_n;
  reg [FRAG_LANES_W-1:0] enc_left_n;
  reg [CW_PORT_W-1:0] frag_port_n;
  reg frag_last_n;
  reg [1:0] frag_key_n;
  reg zero_end_n;

  reg stall;

  // step over lost lanes
  wire lost_stall;
  wire lost_skip;
  wire lost_take;
  wire lost_tok_ready;
  wire lost_bh_bad;
  wire lost_cut;
  wire [USD_STEP_W-1:0] lost_state_n;
  wire lost_zero_end;

  wire                        frag_ok = eh_len <= CW_FRAME_MAX_BYTES[CW_FRAME_LEN_W-1:0] &&
      (eh_last || eh_len[2:0] == 3'd0) && {6'd0, eh_lanes} < item_left;
  wire idle_ok = {6'd0, eh_lanes} < item_left;
  // only a burst that its own ONU's header opened may pass on its message
  wire msg_wanted = bst_bh_good && !tok_cw_bad && tok_type != 8'd0;

  // event fields that follow from the state
  assign loss_raddr = rec_alloc[ALLOC_AW-1:0];
  assign ev_port_n = (ev_kind_n == USD_EV_HDR) ? eh_port : frag_port;
  assign ev_bad_n = tok_cw_bad || ev_kind_n == USD_EV_CUT;
  assign ev_alloc_n = alloc_id;
  assign ev_key_n = (ev_kind_n == USD_EV_HDR) ? eh_key : frag_key;
  assign ev_onu_n = bst_onu;
  assign ev_block_n = bst_lane[USD_LANE_CNT_W-1:1];
  assign rpt_alloc_n = rec_alloc;
  assign msg_last_n = item_left == 1;
  assign c_hec_fixed = tok_valid && tok_ready && tok_kind == USD_TOK_DATA && tok_hec_fixed &&
      bst_active && (item == USD_ITEM_BH || item == USD_ITEM_AH ||
      (item == USD_ITEM_PAY && enc == USD_ENC_HDR && !alloc_lost));
  assign c_hec_failed = tok_valid && tok_ready && tok_kind == USD_TOK_DATA && !tok_hec_good &&
      bst_active && (item == USD_ITEM_BH || item == USD_ITEM_AH ||
      (item == USD_ITEM_PAY && enc == USD_ENC_HDR && !alloc_lost));

  cw_usd_walk_lost u_lost (
      .item               (item),
      .item_left          (item_left),
      .bst_msg            (bst_msg),
      .bst_recs_done      (bst_recs_done),
      .bst_left           (bst_left),
      .bst_lane           (bst_lane),
      .bst_ending         (bst_ending),
      .lost_busy          (lost_busy),
      .lost_left          (lost_left),
      .lost_end           (lost_end),
      .alloc_active       (alloc_active),
      .alloc_id           (alloc_id),
      .alloc_lost         (alloc_lost),
      .alloc_hit          (alloc_hit),
      .skip_lanes         (skip_lanes),
      .enc                (enc),
      .tok_kind           (tok_kind),
      .tok_cw_last        (tok_cw_last),
      .rec_valid          (bwa_rec_valid),
      .rec_pending        (rec_pending),
      .rec_last           (rec_last),
      .rec_alloc          (rec_alloc),
      .rec_size           (rec_size),
      .loss_hold          (loss_hold),
      .ev_hold            (ev_hold),
      .skip_ready         (skip_ready),
      .skip_stuck         (skip_stuck),
      .step_stall         (lost_stall),
      .step_skip          (lost_skip),
      .step_take          (lost_take),
      .step_tok_ready     (lost_tok_ready),
      .step_bh_bad        (lost_bh_bad),
      .step_cut           (lost_cut),
      .state_n            (lost_state_n),
      .zero_end_n         (lost_zero_end)
  );

  always @(*) begin
    mode_n = mode;
    drain_write_n = drain_write;
    drain_alloc_n = drain_alloc;
    drain_size_n = drain_size;
    drain_done_n = drain_done;
    bst_active_n = bst_active;
    bst_ending_n = bst_ending;
    bst_seq_n = bst_seq;
    bst_onu_n = bst_onu;
    bst_msg_n = bst_msg;
    bst_bh_good_n = bst_bh_good;
    bst_recs_done_n = bst_recs_done;
    bst_left_n = bst_left;
    bst_lane_n = bst_lane;
    item_n = item;
    item_left_n = item_left;
    msg_forward_n = msg_forward;
    lost_busy_n = lost_busy;
    lost_left_n = lost_left;
    lost_end_n = lost_end;
    alloc_active_n = alloc_active;
    alloc_id_n = alloc_id;
    alloc_lost_n = alloc_lost;
    alloc_hit_n = alloc_hit;
    skip_lanes_n = skip_lanes;
    enc_n = enc;
    enc_left_n = enc_left;
    frag_port_n = frag_port;
    frag_last_n = frag_last;
    frag_key_n = frag_key;
    zero_end_n = 1'b0;

    tok_ready = 1'b0;
    bwa_rec_ready = 1'b0;
    skip = 1'b0;
    loss_read = 1'b0;
    loss_write = 1'b0;
    loss_waddr = alloc_id[ALLOC_AW-1:0];
    // skipped lanes are counted per allocation and added to the bytes at its end
    loss_inc = alloc_hit;
    loss_lanes = skip_lanes;
    ev_load = 1'b0;
    ev_kind_n = USD_EV_DATA;
    ev_first_n = 1'b0;
    ev_last_n = frag_last;
    ev_fin_n = 1'b0;
    ev_len_n = eh_len;
    rpt_push = 1'b0;
    msg_push = 1'b0;
    bh_fire = 1'b0;
    stall = 1'b0;
    c_burst = 1'b0;
    c_bh_bad = 1'b0;
    c_msg_sent = 1'b0;
    c_msg_discarded = 1'b0;
    c_unmatched = 1'b0;
    c_ah_bad = 1'b0;
    c_rpt_suppressed = 1'b0;
    c_eh_bad = 1'b0;

    if (!parse_enable) begin
      stall = 1'b1;

      // records of a burst that never arrived: raise each allocation's loss
    end else if (mode == USD_MODE_DRAIN) begin
      if (drain_write) begin
        loss_write = 1'b1;
        loss_waddr = drain_alloc[ALLOC_AW-1:0];
        loss_inc = 1'b1;
        loss_lanes = drain_size;
        drain_write_n = 1'b0;
        if (drain_done) begin
          mode_n = USD_MODE_RUN;
        end
      end else if (bwa_rec_valid && rec_is_alloc) begin
        if (!loss_hold && !rec_pending) begin
          bwa_rec_ready = 1'b1;
          loss_read = 1'b1;
          drain_write_n = 1'b1;
          drain_alloc_n = rec_alloc;
          drain_size_n = rec_size;
          drain_done_n = rec_last;
        end
      end else if (bwa_rec_valid) begin
        // a burst record: this burst had no more allocation records
        mode_n = USD_MODE_RUN;
      end

      // codeword without a record
    end else if (mode == USD_MODE_DISCARD) begin
      if (tok_valid) begin
        tok_ready = 1'b1;
        if (tok_eop) begin
          mode_n = USD_MODE_RUN;
        end
      end

      // end of an allocation
    end else if (alloc_active && item == USD_ITEM_PAY && item_left == {USD_LANE_CNT_W{1'b0}}) begin
      loss_write = 1'b1;
      alloc_active_n = 1'b0;
      enc_n = USD_ENC_HDR;
      item_n = (bst_left == {USD_LANE_CNT_W{1'b0}}) ? USD_ITEM_PAD : USD_ITEM_AH;

      // an empty token of a burst with no lanes left
    end else if (bst_active && !bst_ending && lost_busy && lost_left == {USD_LANE_CNT_W{1'b0}}) begin
      lost_busy_n = 1'b0;
      tok_ready = 1'b1;
      bst_ending_n = tok_cw_last || tok_kind == USD_TOK_EMPTY;

      // lost lanes
    end else if (bst_active && (bst_ending ? bst_left != {USD_LANE_CNT_W{1'b0}} : lost_busy)) begin
      stall = lost_stall;
      skip = lost_skip;
      bwa_rec_ready = lost_take;
      loss_read = lost_take;
      tok_ready = lost_tok_ready;
      c_bh_bad = lost_bh_bad;
      if (lost_cut) begin
        ev_load   = 1'b1;
        ev_kind_n = USD_EV_CUT;
        ev_fin_n  = 1'b1;
      end
      {item_n, item_left_n, bst_recs_done_n, bst_left_n, bst_lane_n, bst_ending_n, lost_busy_n,
          lost_left_n, alloc_active_n, alloc_id_n, alloc_lost_n, alloc_hit_n, skip_lanes_n,
          enc_n} = lost_state_n;
      zero_end_n = lost_zero_end;

      // end of a burst: drain its remaining records
    end else if (bst_active && bst_ending) begin
      if (!alloc_active) begin
        bst_active_n = 1'b0;
        bst_ending_n = 1'b0;
        if (!bst_recs_done) begin
          mode_n = USD_MODE_DRAIN;
          drain_done_n = 1'b0;
        end
      end

    end else if (!tok_valid) begin
      stall = 1'b1;

      // codeword start outside a burst: find its record
    end else if (!bst_active) begin
      if (!tok_sop) begin
        tok_ready = 1'b1;
      end else if (rec_empty && tok_kind == USD_TOK_DROP && tok_quiet) begin
        // A run ending in a quiet window has no record of its own, and with the
        // record queue empty every older record has been used. Waiting for the
        // next grant here would hold back the discovery responses behind it.
        // The head can be invalid for a moment after a skip, so the table is
        // asked whether it is empty.
        tok_ready = 1'b1;
      end else if (!bwa_rec_valid) begin
        stall = 1'b1;
      end else if (rec_is_alloc) begin
        mode_n = USD_MODE_DRAIN;
        drain_done_n = 1'b0;
      end else if (seq_diff == {CW_SEQ_W{1'b0}}) begin
        bwa_rec_ready = 1'b1;
        c_burst = tok_kind != USD_TOK_DROP;
        bst_active_n = 1'b1;
        bst_seq_n = rec_seq;
        bst_onu_n = rec_onu;
        bst_msg_n = rec_msg;
        bst_bh_good_n = 1'b0;
        bst_recs_done_n = rec_last;
        bst_left_n = {{(USD_LANE_CNT_W - CW_AS_SIZE_W) {1'b0}}, rec_size};
        bst_lane_n = {USD_LANE_CNT_W{1'b0}};
        item_n = USD_ITEM_BH;
        alloc_active_n = 1'b0;
        enc_n = USD_ENC_HDR;
      end else if (!seq_diff[CW_SEQ_W-1]) begin
        // the record is older than the codeword: its burst never came
        // A burst longer than the record table is drained record by record.
        if (rec_last || skip_stuck) begin
          bwa_rec_ready = 1'b1;
          if (!rec_last) begin
            mode_n = USD_MODE_DRAIN;
            drain_done_n = 1'b0;
          end
        end else if (skip_ready) begin
          skip = 1'b1;
        end else begin
          stall = 1'b1;
        end
      end else begin
        tok_ready   = 1'b1;
        c_unmatched = tok_kind != USD_TOK_DROP;
        if (!tok_eop) begin
          mode_n = USD_MODE_DISCARD;
        end
      end

      // a codeword of another burst: this one ended short
    end else if (tok_sop && tok_seq != bst_seq && !lost_busy) begin
      bst_ending_n = 1'b1;

      // lost lanes begin
    end else if (tok_kind != USD_TOK_DATA) begin
      lost_busy_n = 1'b1;
      lost_left_n = (tok_kind == USD_TOK_EMPTY || (tok_kind == USD_TOK_DROP && tok_cw_last)) ?
          bst_left : tok_count;
      // A rest token means the window closed, so the burst is lost from here.
      lost_end_n = tok_kind != USD_TOK_DROP || tok_cw_last;

      // one lane
    end else begin
      case (item)
        USD_ITEM_BH: begin
          if (tok_hec_good && !tok_cw_bad && tok_struct[CW_BH_ONU_LO+:CW_ONU_W] == bst_onu) begin
            bh_fire = 1'b1;
            bst_bh_good_n = 1'b1;
          end else begin
            c_bh_bad = 1'b1;
          end
          item_n = bst_msg ? USD_ITEM_MSG : USD_ITEM_AH;
          item_left_n = USD_MSG_BEATS;
          msg_forward_n = 1'b0;
        end
        USD_ITEM_MSG: begin
          // A message behind a bad header counts as discarded, and so does
          // every slot of an uncorrectable codeword, whose type is unknown.
          if (item_left == USD_MSG_BEATS) begin
            msg_forward_n   = msg_wanted;
            c_msg_discarded = tok_cw_bad || (!bst_bh_good && tok_type != 8'd0);
          end
          if ((item_left == USD_MSG_BEATS) ? msg_wanted : msg_forward) begin
            if (!msg_room) begin
              stall = 1'b1;
            end else begin
              msg_push   = 1'b1;
              c_msg_sent = (item_left == 1);
            end
          end
          item_left_n = item_left - 1'b1;
          if (item_left == 1) begin
            item_n = USD_ITEM_AH;
          end
        end
        USD_ITEM_AH: begin
          if (bst_recs_done) begin
            item_n = USD_ITEM_PAD;
          end else if (!bwa_rec_valid || loss_hold || rec_pending || (!rpt_room && !tok_cw_bad)) begin
            stall = 1'b1;
          end else begin
            bwa_rec_ready = 1'b1;
            bst_recs_done_n = rec_last;
            loss_read = 1'b1;
            alloc_active_n = 1'b1;
            skip_lanes_n = {USD_LANE_CNT_W{1'b0}};
            alloc_id_n = rec_alloc;
            alloc_lost_n = 1'b0;
            alloc_hit_n = tok_cw_bad;
            item_n = USD_ITEM_PAY;
            // A size-0 allocation ends with its header, and its row is
            // written in the next cycle while the walk goes on.
            if (rec_size == {CW_AS_SIZE_W{1'b0}}) begin
              alloc_active_n = 1'b0;
              zero_end_n = 1'b1;
              item_n = (bst_left == {{(USD_LANE_CNT_W - 1) {1'b0}}, 1'b1}) ? USD_ITEM_PAD :
                  USD_ITEM_AH;
            end
            item_left_n = {{(USD_LANE_CNT_W - CW_AS_SIZE_W) {1'b0}}, rec_size};
            enc_n = USD_ENC_HDR;
            if (!tok_hec_good || tok_struct[CW_AH_ALLOC_LO+:CW_ALLOC_W] != rec_alloc) begin
              alloc_lost_n = 1'b1;
              alloc_hit_n = 1'b1;
              c_ah_bad = 1'b1;
            end else if (tok_cw_bad) begin
              c_rpt_suppressed = 1'b1;
            end else begin
              rpt_push = 1'b1;
            end
          end
        end
        USD_ITEM_PAY: begin
          if (tok_cw_bad) begin
            alloc_hit_n = 1'b1;
          end
          if (alloc_lost) begin
            skip_lanes_n = skip_lanes + 1'b1;
          end else if (enc == USD_ENC_HDR) begin
            if (!tok_hec_good || (eh_idle ? !idle_ok : !frag_ok)) begin
              alloc_lost_n = 1'b1;
              alloc_hit_n = 1'b1;
              skip_lanes_n = skip_lanes + 1'b1;
              c_eh_bad = 1'b1;
            end else if (eh_idle) begin
              enc_left_n = eh_lanes;
              enc_n = (eh_lanes == {FRAG_LANES_W{1'b0}}) ? USD_ENC_HDR : USD_ENC_IDLE;
            end else if (ev_hold) begin
              stall = 1'b1;
            end else begin
              ev_load = 1'b1;
              ev_kind_n = USD_EV_HDR;
              ev_first_n = eh_first;
              ev_last_n = eh_last;
              ev_fin_n = (eh_lanes == {FRAG_LANES_W{1'b0}});
              frag_port_n = eh_port;
              frag_last_n = eh_last;
              frag_key_n = eh_key;
              enc_left_n = eh_lanes;
              enc_n = (eh_lanes == {FRAG_LANES_W{1'b0}}) ? USD_ENC_HDR : USD_ENC_FRAG;
            end
          end else if (enc == USD_ENC_FRAG) begin
            if (ev_hold) begin
              stall = 1'b1;
            end else begin
              ev_load = 1'b1;
              ev_kind_n = USD_EV_DATA;
              ev_fin_n = (enc_left == 1);
              enc_left_n = enc_left - 1'b1;
              if (enc_left == 1) begin
                enc_n = USD_ENC_HDR;
              end
            end
          end else begin
            enc_left_n = enc_left - 1'b1;
            if (enc_left == 1) begin
              enc_n = USD_ENC_HDR;
            end
          end
          if (!stall) begin
            item_left_n = item_left - 1'b1;
          end
        end
        default: begin
        end
      endcase
      if (!stall) begin
        tok_ready  = 1'b1;
        bst_left_n = (item == USD_ITEM_PAD) ? {USD_LANE_CNT_W{1'b0}} : bst_left - 1'b1;
        bst_lane_n = bst_lane + 1'b1;
        if (tok_eop && tok_cw_last) begin
          bst_ending_n = 1'b1;
        end
      end
    end

    // a stalled cycle changes nothing
    if (stall) begin
      mode_n = mode;
      drain_write_n = drain_write;
      bst_active_n = bst_active;
      bst_ending_n = bst_ending;
      bst_recs_done_n = bst_recs_done;
      bst_left_n = bst_left;
      bst_lane_n = bst_lane;
      item_n = item;
      item_left_n = item_left;
      msg_forward_n = msg_forward;
      lost_busy_n = lost_busy;
      lost_left_n = lost_left;
      lost_end_n = lost_end;
      alloc_active_n = alloc_active;
      alloc_id_n = alloc_id;
      alloc_lost_n = alloc_lost;
      alloc_hit_n = alloc_hit;
      skip_lanes_n = skip_lanes;
      enc_n = enc;
      enc_left_n = enc_left;
      frag_port_n = frag_port;
      frag_last_n = frag_last;
      frag_key_n = frag_key;
      tok_ready = 1'b0;
      bwa_rec_ready = 1'b0;
      skip = 1'b0;
      loss_read = 1'b0;
      loss_write = 1'b0;
      ev_load = 1'b0;
      rpt_push = 1'b0;
      msg_push = 1'b0;
      bh_fire = 1'b0;
      c_bh_bad = 1'b0;
      c_msg_sent = 1'b0;
      c_msg_discarded = 1'b0;
      c_ah_bad = 1'b0;
      c_rpt_suppressed = 1'b0;
      c_eh_bad = 1'b0;
      zero_end_n = 1'b0;
    end

    // the deferred write of a size-0 allocation meets no other write
    if (zero_end) begin
      loss_write = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= USD_MODE_RUN;
      drain_write <= 1'b0;
      drain_alloc <= {CW_ALLOC_W{1'b0}};
      drain_size <= {CW_AS_SIZE_W{1'b0}};
      drain_done <= 1'b0;
      bst_active <= 1'b0;
      bst_ending <= 1'b0;
      bst_seq <= {CW_SEQ_W{1'b0}};
      bst_onu <= {CW_ONU_W{1'b0}};
      bst_msg <= 1'b0;
      bst_bh_good <= 1'b0;
      bst_recs_done <= 1'b0;
      bst_left <= {USD_LANE_CNT_W{1'b0}};
      bst_lane <= {USD_LANE_CNT_W{1'b0}};
      item <= USD_ITEM_BH;
      item_left <= {USD_LANE_CNT_W{1'b0}};
      msg_forward <= 1'b0;
      lost_busy <= 1'b0;
      lost_left <= {USD_LANE_CNT_W{1'b0}};
      lost_end <= 1'b0;
      alloc_active <= 1'b0;
      alloc_id <= {CW_ALLOC_W{1'b0}};
      alloc_lost <= 1'b0;
      alloc_hit <= 1'b0;
      skip_lanes <= {USD_LANE_CNT_W{1'b0}};
      enc <= USD_ENC_HDR;
      enc_left <= {FRAG_LANES_W{1'b0}};
      frag_port <= {CW_PORT_W{1'b0}};
      frag_last <= 1'b0;
      frag_key <= 2'b00;
      zero_end <= 1'b0;
    end else begin
      mode <= mode_n;
      drain_write <= drain_write_n;
      drain_alloc <= drain_alloc_n;
      drain_size <= drain_size_n;
      drain_done <= drain_done_n;
      bst_active <= bst_active_n;
      bst_ending <= bst_ending_n;
      bst_seq <= bst_seq_n;
      bst_onu <= bst_onu_n;
      bst_msg <= bst_msg_n;
      bst_bh_good <= bst_bh_good_n;
      bst_recs_done <= bst_recs_done_n;
      bst_left <= bst_left_n;
      bst_lane <= bst_lane_n;
      item <= item_n;
      item_left <= item_left_n;
      msg_forward <= msg_forward_n;
      lost_busy <= lost_busy_n;
      lost_left <= lost_left_n;
      lost_end <= lost_end_n;
      alloc_active <= alloc_active_n;
      alloc_id <= alloc_id_n;
      alloc_lost <= alloc_lost_n;
      alloc_hit <= alloc_hit_n;
      skip_lanes <= skip_lanes_n;
      enc <= enc_n;
      enc_left <= enc_left_n;
      frag_port <= frag_port_n;
      frag_last <= frag_last_n;
      frag_key <= frag_key_n;
      zero_end <= zero_end_n;
    end
  end

endmodule
