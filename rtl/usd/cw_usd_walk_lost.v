// One step of the burst walk over lost lanes. A step takes a whole
// structure, or as much of an allocation's payload as is lost, and an
// allocation header of lost lanes that run to the burst's end becomes a skip
// of every remaining record of the burst. The walk applies the step only
// while lanes are lost and the result is not a stall, and takes the next walk
// state from one bus, packed in the order of the concatenation below.
module cw_usd_walk_lost (
    item,
    item_left,
    bst_msg,
    bst_recs_done,
    bst_left,
    bst_lane,
    bst_ending,
    lost_busy,
    lost_left,
    lost_end,
    alloc_active,
    alloc_id,
    alloc_lost,
    alloc_hit,
    skip_lanes,
    enc,
    tok_kind,
    tok_cw_last,
    rec_valid,
    rec_pending,
    rec_last,
    rec_alloc,
    rec_size,
    loss_hold,
    ev_hold,
    skip_ready,
    skip_stuck,
    step_stall,
    step_skip,
    step_take,
    step_tok_ready,
    step_bh_bad,
    step_cut,
    state_n,
    zero_end_n
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  // walk state
  input wire [2:0] item;
  input wire [USD_LANE_CNT_W-1:0] item_left;
  input wire bst_msg;
  input wire bst_recs_done;
  input wire [USD_LANE_CNT_W-1:0] bst_left;
  input wire [USD_LANE_CNT_W-1:0] bst_lane;
  input wire bst_ending;
  input wire lost_busy;
  input wire [USD_LANE_CNT_W-1:0] lost_left;
  input wire lost_end;
  input wire alloc_active;
  input wire [CW_ALLOC_W-1:0] alloc_id;
  input wire alloc_lost;
  input wire alloc_hit;
  input wire [USD_LANE_CNT_W-1:0] skip_lanes;
  input wire [1:0] enc;
  // token and head record
  input wire [1:0] tok_kind;
  input wire tok_cw_last;
  input wire rec_valid;
  input wire rec_pending;
  input wire rec_last;
  input wire [CW_ALLOC_W-1:0] rec_alloc;
  input wire [CW_AS_SIZE_W-1:0] rec_size;
  // holds
  input wire loss_hold;
  input wire ev_hold;
  input wire skip_ready;
  input wire skip_stuck;
  // step
  output reg step_stall;
  output reg step_skip;
  output reg step_take;
  output reg step_tok_ready;
  output reg step_bh_bad;
  output reg step_cut;
  output wire [USD_STEP_W-1:0] state_n;
  output reg zero_end_n;

  // next state, by width
  reg [2:0] item_n;
  reg [1:0] enc_n;
  reg [CW_ALLOC_W-1:0] alloc_id_n;
  reg [USD_LANE_CNT_W-1:0] item_left_n, bst_left_n, bst_lane_n, lost_left_n, skip_lanes_n;
  reg bst_recs_done_n, bst_ending_n, lost_busy_n, alloc_active_n, alloc_lost_n, alloc_hit_n;
  reg [USD_LANE_CNT_W-1:0] chunk;

  assign state_n = {item_n, item_left_n, bst_recs_done_n, bst_left_n, bst_lane_n, bst_ending_n,
      lost_busy_n, lost_left_n, alloc_active_n, alloc_id_n, alloc_lost_n, alloc_hit_n,
      skip_lanes_n, enc_n};

  // lost lanes that run to the end of the burst
  wire lost_to_end = bst_ending || lost_end;
  wire [USD_LANE_CNT_W-1:0] avail = lost_to_end ? bst_left : lost_left;

  always @(*) begin
    step_stall = 1'b0;
    step_skip = 1'b0;
    step_take = 1'b0;
    step_tok_ready = 1'b0;
    step_bh_bad = 1'b0;
    step_cut = 1'b0;
    item_n = item;
    item_left_n = item_left;
    bst_recs_done_n = bst_recs_done;
    bst_ending_n = bst_ending;
    lost_busy_n = lost_busy;
    alloc_active_n = alloc_active;
    alloc_id_n = alloc_id;
    alloc_lost_n = alloc_lost;
    alloc_hit_n = alloc_hit;
    skip_lanes_n = skip_lanes;
    enc_n = enc;
    zero_end_n = 1'b0;
    chunk = {USD_LANE_CNT_W{1'b0}};

    case (item)
      USD_ITEM_BH: begin
        chunk = {{(USD_LANE_CNT_W - 1) {1'b0}}, 1'b1};
        // the header of a burst entered by a dropped item is not counted
        step_bh_bad = tok_kind != USD_TOK_DROP;
        item_n = bst_msg ? USD_ITEM_MSG : USD_ITEM_AH;
        item_left_n = USD_MSG_BEATS;
      end
      USD_ITEM_MSG: begin
        chunk = (avail < item_left) ? avail : item_left;
        item_left_n = item_left - chunk;
        if (item_left == chunk) begin
          item_n = USD_ITEM_AH;
        end
      end
      USD_ITEM_AH: begin
        if (bst_recs_done) begin
          item_n = USD_ITEM_PAD;
        end else if (lost_to_end && !skip_stuck) begin
          if (!skip_ready) begin
            step_stall = 1'b1;
          end else begin
            step_skip = 1'b1;
            bst_recs_done_n = 1'b1;
            item_n = USD_ITEM_PAD;
          end
        end else if (!rec_valid || loss_hold || rec_pending) begin
          step_stall = 1'b1;
        end else begin
          chunk = {{(USD_LANE_CNT_W - 1) {1'b0}}, 1'b1};
          step_take = 1'b1;
          bst_recs_done_n = rec_last;
          alloc_active_n = 1'b1;
          skip_lanes_n = {USD_LANE_CNT_W{1'b0}};
          alloc_id_n = rec_alloc;
          alloc_lost_n = 1'b1;
          alloc_hit_n = 1'b1;
          item_n = USD_ITEM_PAY;
          item_left_n = {{(USD_LANE_CNT_W - CW_AS_SIZE_W) {1'b0}}, rec_size};
          enc_n = USD_ENC_HDR;
          if (rec_size == {CW_AS_SIZE_W{1'b0}}) begin
            alloc_active_n = 1'b0;
            zero_end_n = 1'b1;
            item_n = (bst_left == {{(USD_LANE_CNT_W - 1) {1'b0}}, 1'b1}) ? USD_ITEM_PAD :
                USD_ITEM_AH;
          end
        end
      end
      USD_ITEM_PAY: begin
        if (enc == USD_ENC_FRAG && !alloc_lost && ev_hold) begin
          step_stall = 1'b1;
        end else begin
          chunk = (avail < item_left) ? avail : item_left;
          step_cut = enc == USD_ENC_FRAG && !alloc_lost;
          alloc_lost_n = 1'b1;
          alloc_hit_n = 1'b1;
          skip_lanes_n = skip_lanes + chunk;
          item_left_n = item_left - chunk;
          enc_n = USD_ENC_HDR;
        end
      end
      default: begin
        chunk = avail;
      end
    endcase
    bst_left_n = (item == USD_ITEM_PAD) ? {USD_LANE_CNT_W{1'b0}} : bst_left - chunk;
    bst_lane_n = bst_lane + chunk;
    lost_left_n = lost_left;
    if (!bst_ending) begin
      lost_left_n = lost_to_end ? lost_left : lost_left - chunk;
      if ((lost_to_end ? item == USD_ITEM_PAD : lost_left == chunk) && !step_stall) begin
        lost_busy_n = 1'b0;
        step_tok_ready = 1'b1;
        if (tok_cw_last || tok_kind == USD_TOK_EMPTY) begin
          bst_ending_n = 1'b1;
        end
      end
    end
  end

endmodule
