// Input buffer of four codewords, written at the receiver rate. Each arriving
// codeword takes the next free slot and its samples are packed into 384-sample
// block columns; information samples fill columns 0 upward, and the parity
// samples start again at column 38, so the known zeros of a shortened codeword
// are never written. Columns are stored in the engine's bank order, so the
// engine loads one place of every bank per cycle. A codeword that finds no
// free slot is dropped whole. An arrival that finds the arrival order queue
// full starts an overflow placeholder, and later arrivals merge into it until
// the queue has room. The placeholder counts the burst tokens that merge, so
// the missing bursts of a run are not lost with their tags. A codeword that ends early records where its samples
// stopped, and everything from there on is an erasure.
module cw_dec_in #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    in_enable,
    usa_cw_valid,
    usa_cw_data,
    usa_cw_count,
    usa_cw_sop,
    usa_cw_eop,
    usa_cw_tag,
    load_start,
    load_read,
    load_place,
    load_last,
    load_samples,
    load_bound_col,
    load_bound_fill,
    load_end_col,
    load_end_pos,
    in_ready,
    in_used,
    order_push,
    order_kind,
    order_tag,
    order_number,
    order_tokens,
    order_count,
    in_force,
    in_drop,
    in_arrival_dropped
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"

  localparam Z = LDPC_Z;
  localparam COLS = LDPC_COLS;
  localparam COL_BITS = Z * CW_SAMPLE_W;
  localparam WORD_BITS = CW_RX_W;
  localparam WIDE_BITS = COL_BITS + WORD_BITS;
  localparam [LDPC_COL_W-1:0] FIRST_PARITY_COL = LDPC_INFO_COLS[LDPC_COL_W-1:0];
  localparam [DEC_POS_W:0] Z_WIDE = LDPC_Z[DEC_POS_W:0];
  `include "cw_dec_select.vh"
  localparam BANK_AW = DEC_IN_PTR_W + PLACE_W;

  input wire clk;
  input wire rst_n;
  input wire in_enable;
  input wire usa_cw_valid;
  input wire [CW_RX_W-1:0] usa_cw_data;
  input wire [7:0] usa_cw_count;
  input wire usa_cw_sop;
  input wire usa_cw_eop;
  input wire [CW_TAG_W-1:0] usa_cw_tag;
  input wire load_start;
  input wire load_read;
  input wire [PLACE_W-1:0] load_place;
  input wire load_last;
  output wire [DEC_P*COL_BITS-1:0] load_samples;
  output reg [LDPC_COL_W-1:0] load_bound_col;
  output reg [DEC_POS_W-1:0] load_bound_fill;
  output reg [LDPC_COL_W-1:0] load_end_col;
  output reg [DEC_POS_W-1:0] load_end_pos;
  output wire in_ready;
  output reg [2:0] in_used;
  output reg order_push;
  output reg [DEC_KIND_W-1:0] order_kind;
  output reg [CW_TAG_W-1:0] order_tag;
  output reg [CW_RES_CORR_W-1:0] order_number;
  output reg [CW_RES_ITER_W-1:0] order_tokens;
  input wire [5:0] order_count;
  output reg in_force;
  output reg in_drop;
  output reg in_arrival_dropped;

  // slot bookkeeping
  reg [DEC_IN_PTR_W-1:0] in_wr_ptr;
  reg [DEC_IN_PTR_W-1:0] in_rd_ptr;
  reg [DEC_IN_SLOTS-1:0] in_complete;
  reg [LDPC_COL_W-1:0] in_bound_col[0:DEC_IN_SLOTS-1];
  reg [DEC_POS_W-1:0] in_bound_fill[0:DEC_IN_SLOTS-1];
  reg [LDPC_COL_W-1:0] in_end_col[0:DEC_IN_SLOTS-1];
  reg [DEC_POS_W-1:0] in_end_pos[0:DEC_IN_SLOTS-1];
  reg in_dropping;

  // overflow placeholder: newest tag with the oldest sequence number as offset
  reg ovf_valid;
  reg [CW_TAG_W-1:0] ovf_tag;
  reg [CW_RES_CORR_W-1:0] ovf_codewords;
  reg [CW_RES_ITER_W-1:0] ovf_tokens;

  // accepted word, one cycle later
  reg a_valid;
  reg a_sop;
  reg a_eop;
  reg [CW_RX_W-1:0] a_data;
  reg [7:0] a_count;
  reg [CW_INFO_LEN_W-1:0] a_info_len;
  reg [LDPC_COL_W-1:0] a_info_col;
  reg [DEC_IN_PTR_W-1:0] a_slot;

  // packing state
  reg [COL_BITS-1:0] asm_buf;
  reg [DEC_POS_W-1:0] asm_pos;
  reg [LDPC_COL_W-1:0] asm_col;
  reg [DEC_LEFT_W-1:0] asm_left;
  reg asm_parity;

  reg [DEC_POS_W-1:0] cur_pos;
  reg [LDPC_COL_W-1:0] cur_col;
  reg [DEC_LEFT_W-1:0] cur_left;
  reg cur_parity;
  reg [COL_BITS-1:0] cur_buf;
  reg [7:0] take;
  reg info_end;
  reg [WORD_BITS-1:0] word_masked;
  reg [WORD_BITS-1:0] word_taken;
  reg [WIDE_BITS-1:0] wide;
  reg [DEC_POS_W:0] fill_sum;
  reg full;
  reg [COL_BITS-1:0] rest;
  reg [DEC_POS_W-1:0] pos_after;
  reg [LDPC_COL_W-1:0] col_after;
  reg first_write;
  reg second_write;
  reg [LDPC_COL_W-1:0] second_col;
  reg asm_bound_valid;
  reg [LDPC_COL_W-1:0] asm_bound_col;
  reg [DEC_POS_W-1:0] asm_bound_fill;
  reg [COL_BITS-1:0] next_buf;
  reg [DEC_POS_W-1:0] next_pos;
  reg [LDPC_COL_W-1:0] next_col;
  reg [DEC_LEFT_W-1:0] next_left;
  reg next_parity;
  reg asm_short;

  // information end from info_len, for a codeword that stops before it:
  // column info_len / 48 by a constant reciprocal, exact below 2,048. Only the
  // top bits of the product and the low bits of the rest (under 48) are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW_INFO_LEN_W+11:0] info_product = usa_cw_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W] * 12'd2731;
  wire [CW_INFO_LEN_W-1:0] info_col_bytes = {a_info_col, 5'd0} + {1'b0, a_info_col, 4'd0};
  wire [CW_INFO_LEN_W-1:0] info_rest_bytes = a_info_len - info_col_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  wire word_in = in_enable && usa_cw_valid;
  wire word_empty = usa_cw_tag[CW_TAG_EMPTY];
  wire [2:0] used_now = in_used - (load_last ? 3'd1 : 3'd0);
  wire slot_free = (used_now != DEC_IN_SLOTS[2:0]);

  // The order queue entry of an arrival is written two cycles later, so room
  // counts the entry already on its way and ignores reads.
  wire arrival = word_in && usa_cw_sop;
  wire order_room = ({1'b0, order_count} + {6'd0, order_push}) < DEC_ORDER_DEPTH[6:0];
  wire ovf_push = ovf_valid && order_room;
  wire take_arrival = arrival && order_room && !ovf_valid;
  wire accept_sop = take_arrival && !word_empty && slot_free;
  wire accept_word = word_in && !word_empty && (usa_cw_sop ? accept_sop : !in_dropping);

  // Codewords an arrival stands for: a rest token its count, a discovery
  // response none (a quiet window has no records), anything else one.
  wire [CW_SEQ_W-1:0] arrival_seq = usa_cw_tag[CW_TAG_SEQ_LO+:CW_SEQ_W];
  wire rest_token = word_empty && (usa_cw_count != 8'd0);
  wire discovery = (usa_cw_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] == CW_STATUS_DISCOVERY);
  wire [7:0] arrival_codewords = discovery ? 8'd0 : rest_token ? usa_cw_count : 8'd1;
  wire [7:0] rest_extra = rest_token ? usa_cw_count - 8'd1 : 8'd0;
  wire burst_token = word_empty && usa_cw_tag[CW_TAG_FIRST];
  wire [CW_RES_ITER_W-1:0] tokens_merged = ovf_tokens + {{(CW_RES_ITER_W - 1) {1'b0}},
      burst_token && !(&ovf_tokens)};

  // A run's tag carries the oldest sequence number in the offset field, which
  // is the tag's low field and exactly as wide as a sequence number.
  wire [CW_TAG_W-1:0] run_start_tag = {usa_cw_tag[CW_TAG_W-1:CW_SEQ_W], arrival_seq};
  wire [CW_TAG_W-1:0] run_merge_tag = {usa_cw_tag[CW_TAG_W-1:CW_SEQ_W], ovf_tag[CW_SEQ_W-1:0]};
  wire same_burst = (arrival_seq == ovf_tag[CW_TAG_SEQ_LO+:CW_SEQ_W]);
  wire [CW_RES_CORR_W:0] codewords_sum = {1'b0, ovf_codewords} + {8'd0, arrival_codewords};
  wire [CW_RES_CORR_W-1:0] codewords_merged = codewords_sum[CW_RES_CORR_W] ? {CW_RES_CORR_W{1'b1}}
      : codewords_sum[CW_RES_CORR_W-1:0];

  // a slot is offered once, then read out over the following cycles
  reg in_loading;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_loading <= 1'b0;
    end else if (load_start) begin
      in_loading <= 1'b1;
    end else if (load_last) begin
      in_loading <= 1'b0;
    end
  end

  assign in_ready = in_complete[in_rd_ptr] && !in_loading;

  // arrivals: slot, order entry, forced stop and drop
  always @(posedge clk or negedge rst_n) begin : p_arrive
    integer s;
    if (!rst_n) begin
      in_wr_ptr          <= {DEC_IN_PTR_W{1'b0}};
      in_rd_ptr          <= {DEC_IN_PTR_W{1'b0}};
      in_used            <= 3'd0;
      in_dropping        <= 1'b0;
      order_push         <= 1'b0;
      order_kind         <= DEC_KIND_CODEWORD;
      order_tag          <= {CW_TAG_W{1'b0}};
      order_number       <= {CW_RES_CORR_W{1'b0}};
      order_tokens       <= {CW_RES_ITER_W{1'b0}};
      ovf_valid          <= 1'b0;
      ovf_tag            <= {CW_TAG_W{1'b0}};
      ovf_codewords      <= {CW_RES_CORR_W{1'b0}};
      ovf_tokens         <= {CW_RES_ITER_W{1'b0}};
      in_force           <= 1'b0;
      in_drop            <= 1'b0;
      in_arrival_dropped <= 1'b0;
      for (s = 0; s < DEC_IN_SLOTS; s = s + 1) begin
        in_bound_col[s]  <= {LDPC_COL_W{1'b0}};
        in_bound_fill[s] <= {DEC_POS_W{1'b0}};
        in_end_col[s]    <= {LDPC_COL_W{1'b0}};
        in_end_pos[s]    <= {DEC_POS_W{1'b0}};
      end
      load_bound_col  <= {LDPC_COL_W{1'b0}};
      load_bound_fill <= {DEC_POS_W{1'b0}};
      load_end_col    <= {LDPC_COL_W{1'b0}};
      load_end_pos    <= {DEC_POS_W{1'b0}};
    end else begin
      order_push <= take_arrival || ovf_push;
      in_force   <= accept_sop && (in_used == DEC_IN_SLOTS[2:0] - 3'd1);
      in_drop    <= arrival && !word_empty && !accept_sop;
      in_arrival_dropped <= arrival && !(take_arrival && (word_empty || slot_free));

      // An empty token's entry holds the words it leaves as, less one, and a
      // codeword dropped here is a run of one.
      order_tokens <= {CW_RES_ITER_W{1'b0}};
      if (ovf_push) begin
        order_kind   <= DEC_KIND_DROPPED;
        order_tag    <= ovf_tag;
        order_number <= ovf_codewords;
        order_tokens <= ovf_tokens;
      end else if (word_empty) begin
        order_kind   <= DEC_KIND_EMPTY;
        order_tag    <= usa_cw_tag;
        order_number <= {{(CW_RES_CORR_W - 8) {1'b0}}, rest_extra};
      end else if (slot_free) begin
        order_kind   <= DEC_KIND_CODEWORD;
        order_tag    <= usa_cw_tag;
        order_number <= {CW_RES_CORR_W{1'b0}};
      end else begin
        order_kind   <= DEC_KIND_DROPPED;
        order_tag    <= run_start_tag;
        order_number <= {{(CW_RES_CORR_W - 8) {1'b0}}, arrival_codewords};
      end

      // overflow run: the codeword count restarts with each new burst
      if (arrival && !take_arrival) begin
        ovf_valid <= 1'b1;
        if (ovf_valid && !ovf_push) begin
          ovf_tag <= run_merge_tag;
          ovf_codewords <= same_burst ? codewords_merged : {{(CW_RES_CORR_W - 8) {1'b0}}, arrival_codewords};
          ovf_tokens <= tokens_merged;
        end else begin
          ovf_tag       <= run_start_tag;
          ovf_codewords <= {{(CW_RES_CORR_W - 8) {1'b0}}, arrival_codewords};
          ovf_tokens    <= {{(CW_RES_ITER_W - 1) {1'b0}}, burst_token};
        end
      end else if (ovf_push) begin
        ovf_valid <= 1'b0;
      end

      if (arrival && !word_empty) begin
        in_dropping <= !accept_sop && !usa_cw_eop;
      end else if (word_in && usa_cw_eop) begin
        in_dropping <= 1'b0;
      end

      if (accept_sop) begin
        in_wr_ptr <= in_wr_ptr + 1'b1;
      end
      in_used <= in_used + (accept_sop ? 3'd1 : 3'd0) - (load_last ? 3'd1 : 3'd0);
      if (load_last) begin
        in_rd_ptr <= in_rd_ptr + 1'b1;
      end
      if (load_start) begin
        load_bound_col  <= in_bound_col[in_rd_ptr];
        load_bound_fill <= in_bound_fill[in_rd_ptr];
        load_end_col    <= in_end_col[in_rd_ptr];
        load_end_pos    <= in_end_pos[in_rd_ptr];
      end
      if (asm_short) begin
        in_bound_col[a_slot]  <= a_info_col;
        in_bound_fill[a_slot] <= {info_rest_bytes[5:0], 3'b000};
      end else if (asm_bound_valid) begin
        in_bound_col[a_slot]  <= asm_bound_col;
        in_bound_fill[a_slot] <= asm_bound_fill;
      end
      if (a_valid && a_eop) begin
        in_end_col[a_slot] <= asm_short ? cur_col : COLS[LDPC_COL_W-1:0];
        in_end_pos[a_slot] <= asm_short ? cur_pos : {DEC_POS_W{1'b0}};
      end
    end
  end

  // completion flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_complete <= {DEC_IN_SLOTS{1'b0}};
    end else begin
      if (accept_sop) begin
        in_complete[in_wr_ptr] <= 1'b0;
      end
      if (a_valid && a_eop) begin
        in_complete[a_slot] <= 1'b1;
      end
      if (load_last) begin
        in_complete[in_rd_ptr] <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_slot  <= {DEC_IN_PTR_W{1'b0}};
    end else begin
      a_valid <= accept_word;
      if (accept_sop) begin
        a_slot <= in_wr_ptr;
      end
    end
  end

  always @(posedge clk) begin
    if (accept_word) begin
      a_sop      <= usa_cw_sop;
      a_eop      <= usa_cw_eop;
      a_data     <= usa_cw_data;
      a_count    <= usa_cw_count;
      a_info_len <= usa_cw_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W];
      a_info_col <= info_product[17+:LDPC_COL_W];
    end
  end

  // ---------------------------------------------------------------------
  // packing into block columns


  always @(*) begin : p_pack
    integer n;
    cur_pos = a_sop ? {DEC_POS_W{1'b0}} : asm_pos;
    cur_col = a_sop ? {LDPC_COL_W{1'b0}} : asm_col;
    cur_left = a_sop ? {a_info_len, 3'b000} : asm_left;
    cur_parity = a_sop ? 1'b0 : asm_parity;
    cur_buf = a_sop ? {COL_BITS{1'b0}} : asm_buf;

    // samples of this word that are still information
    info_end = !cur_parity && ({6'd0, a_count} >= cur_left);
    take = cur_parity ? a_count : info_end ? cur_left[7:0] : a_count;
    for (n = 0; n < CW_RX_SAMPLES; n = n + 1) begin
      word_masked[n*CW_SAMPLE_W+:CW_SAMPLE_W] = (n < a_count) ? a_data[n*CW_SAMPLE_W+:CW_SAMPLE_W]
          : {CW_SAMPLE_W{1'b0}};
      word_taken[n*CW_SAMPLE_W+:CW_SAMPLE_W] = (n < take) ? a_data[n*CW_SAMPLE_W+:CW_SAMPLE_W]
          : {CW_SAMPLE_W{1'b0}};
    end

    // place them behind the samples already held
    wide = {{WORD_BITS{1'b0}}, cur_buf} | ({{COL_BITS{1'b0}}, word_taken} << (cur_pos * CW_SAMPLE_W));
    fill_sum = {1'b0, cur_pos} + {2'b00, take};
    full = (fill_sum >= Z_WIDE);
    first_write = a_valid && full;
    rest = full ? {{(COL_BITS - WORD_BITS) {1'b0}}, wide[WIDE_BITS-1:COL_BITS]} : wide[COL_BITS-1:0];
    pos_after = full ? fill_sum[DEC_POS_W-1:0] - Z_WIDE[DEC_POS_W-1:0] : fill_sum[DEC_POS_W-1:0];
    col_after = full ? cur_col + 1'b1 : cur_col;

    // end of the information: flush a partial column, parity starts at column 38
    second_write = a_valid && info_end && (pos_after != {DEC_POS_W{1'b0}});
    second_col = col_after;
    asm_bound_valid = a_valid && info_end;
    asm_bound_col = col_after;
    asm_bound_fill = pos_after;
    if (info_end) begin
      next_buf = {{(COL_BITS - WORD_BITS) {1'b0}}, word_masked >> ({1'b0, take} * CW_SAMPLE_W)};
      next_pos = {1'b0, a_count - take};
      next_col = FIRST_PARITY_COL;
      next_left = {DEC_LEFT_W{1'b0}};
      next_parity = 1'b1;
    end else begin
      next_buf = rest;
      next_pos = pos_after;
      next_col = col_after;
      next_left = cur_left - {6'd0, take};
      next_parity = cur_parity;
    end

    // A codeword that ends before its last parity sample is short. Its last
    // word is the aligner's closing word, whose samples are not data, so the
    // erasures start where the word before it ended.
    asm_short = a_valid && a_eop
        && !((next_col == COLS[LDPC_COL_W-1:0]) && (next_pos == {DEC_POS_W{1'b0}}));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_pos    <= {DEC_POS_W{1'b0}};
      asm_col    <= {LDPC_COL_W{1'b0}};
      asm_left   <= {DEC_LEFT_W{1'b0}};
      asm_parity <= 1'b0;
    end else if (a_valid) begin
      asm_pos    <= next_pos;
      asm_col    <= next_col;
      asm_left   <= next_left;
      asm_parity <= next_parity;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      asm_buf <= next_buf;
    end
  end

  // Column writes. Finishing a column and flushing the next can fall in one
  // cycle and in one bank, so the second write waits a cycle in a holding
  // register. The cycle after never has a column of its own to write.
  wire flush = asm_short && (cur_pos != {DEC_POS_W{1'b0}});
  wire now_valid = flush || first_write || second_write;
  wire [LDPC_COL_W-1:0] now_col = (flush || first_write) ? cur_col : second_col;
  wire [COL_BITS-1:0] now_data = flush ? cur_buf : first_write ? wide[COL_BITS-1:0] : rest;
  wire now_extra = !flush && first_write && second_write;

  reg held_valid;
  reg [LDPC_COL_W-1:0] held_col;
  reg [DEC_IN_PTR_W-1:0] held_slot;
  reg [COL_BITS-1:0] held_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= now_extra || (held_valid && now_valid);
    end
  end

  always @(posedge clk) begin
    if (now_extra) begin
      held_col  <= second_col;
      held_slot <= a_slot;
      held_data <= rest;
    end else if (held_valid && now_valid) begin
      held_col  <= now_col;
      held_slot <= a_slot;
      held_data <= now_data;
    end
  end

  wire wr_valid = held_valid || now_valid;
  wire [LDPC_COL_W-1:0] wr_col = held_valid ? held_col : now_col;
  wire [DEC_IN_PTR_W-1:0] wr_slot = held_valid ? held_slot : a_slot;
  wire [COL_BITS-1:0] wr_data = held_valid ? held_data : now_data;
  // the tables are as wide as the widest parallelism needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] wr_bank = COL_BANK[wr_col*3+:3];
  wire [4:0] wr_place = COL_PLACE[wr_col*5+:5];
  /* verilator lint_on UNUSEDSIGNAL */

  // one bank per lane, one place per column and slot
  genvar gb;
  generate
    for (gb = 0; gb < DEC_P; gb = gb + 1) begin : g_bank
      cw_dec_ram #(
          .WIDTH(COL_BITS),
          .DEPTH(1 << BANK_AW)
      ) u_bank (
          .clk      (clk),
          .ram_read (load_read),
          .ram_raddr({in_rd_ptr, load_place}),
          .ram_rdata(load_samples[gb*COL_BITS+:COL_BITS]),
          .ram_write(wr_valid && (wr_bank == gb)),
          .ram_waddr({wr_slot, wr_place[PLACE_W-1:0]}),
          .ram_wdata(wr_data)
      );
    end
  endgenerate

endmodule
