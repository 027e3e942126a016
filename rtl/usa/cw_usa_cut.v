// Burst realignment, descrambling and codeword cutting. From the word after
// the delimiter, each receiver word and the one before it are shifted so that
// the first FEC data bit lands on sample 0, so every receiver word gives at
// most one codeword word. A window closed early ends its burst with a word of
// zero samples and one rest token for the codewords that never started, and
// a small queue keeps the stream in order when a close gives more items than
// the slot can carry.
module cw_usa_cut (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         usa_valid_s5,
    input  wire [639:0] usa_data_s5,
    input  wire         usa_burst_s5,
    input  wire [  7:0] usa_shift_s5,
    input  wire [ 57:0] usa_seed_s5,
    input  wire [ 19:0] usa_len_s5,
    input  wire [  7:0] usa_cws_s5,
    input  wire [ 10:0] usa_last_info_s5,
    input  wire         usa_token_s5,
    input  wire [ 55:0] usa_tag_s5,
    input  wire         usa_close_s5,
    input  wire         usa_close_token_s5,
    input  wire [ 55:0] usa_close_tag_s5,
    output reg          usa_cw_valid,
    output reg  [639:0] usa_cw_data,
    output reg  [  7:0] usa_cw_count,
    output reg          usa_cw_sop,
    output reg          usa_cw_eop,
    output reg  [ 55:0] usa_cw_tag,
    output reg          usa_count_closed,
    output reg  [  8:0] usa_closed_cws
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usa.vh"

  localparam COARSE_SAMPLES = CW_RX_SAMPLES + 15;
  localparam PAIR_SAMPLES = 2 * CW_RX_SAMPLES + 16;
  localparam COARSE_GROUPS = CW_RX_SAMPLES / 16;

  // 160 scrambler bits from the state, and the state 160 bits on
  function automatic [CW_RX_SAMPLES+CW_SCR_W-1:0] scramble_step;
    input [CW_SCR_W-1:0] state;
    reg [CW_SCR_W+CW_RX_SAMPLES-1:0] sequence_bits;
    reg [CW_RX_SAMPLES-1:0] block;
    reg [CW_SCR_W-1:0] next_state;
    integer index;
    begin
      for (index = 0; index < CW_SCR_W; index = index + 1) begin
        sequence_bits[index] = state[CW_SCR_W-1-index];
      end
      for (index = 0; index < CW_RX_SAMPLES; index = index + 1) begin
        sequence_bits[CW_SCR_W+index] = sequence_bits[index] ^
            sequence_bits[index+CW_SCR_W-1-CW_SCR_TAP];
        block[index] = sequence_bits[CW_SCR_W+index];
      end
      for (index = 0; index < CW_SCR_W; index = index + 1) begin
        next_state[index] = sequence_bits[CW_SCR_W+CW_RX_SAMPLES-1-index];
      end
      scramble_step = {next_state, block};
    end
  endfunction

  // tag of a burst token: the whole burst missing or late
  function automatic [CW_TAG_W-1:0] burst_token_tag(input [CW_TAG_W-1:0] tag);
    begin
      burst_token_tag = tag;
      burst_token_tag[CW_TAG_FIRST] = 1'b1;
      burst_token_tag[CW_TAG_LAST] = 1'b1;
      burst_token_tag[CW_TAG_EMPTY] = 1'b1;
    end
  endfunction

  // tag of a rest token: the codewords of a burst that never started
  function automatic [CW_TAG_W-1:0] rest_token_tag(input [CW_TAG_W-1:0] tag,
                                                   input [CW_INFO_LEN_W-1:0] last_info);
    begin
      rest_token_tag = tag;
      rest_token_tag[CW_TAG_FIRST] = 1'b0;
      rest_token_tag[CW_TAG_LAST] = 1'b1;
      rest_token_tag[CW_TAG_EMPTY] = 1'b1;
      rest_token_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W] = last_info;
      rest_token_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] = CW_STATUS_MISSING;
      rest_token_tag[CW_TAG_OFFSET_LO+:CW_OFFSET_W] = {CW_OFFSET_W{1'b0}};
    end
  endfunction

  // c0: burst state and coarse shift
  reg                               usa_active;
  reg                               usa_cw_start;
  reg                               usa_cw_last;
  reg                               usa_first_cw;
  reg  [           USA_SHIFT_W-1:0] usa_shift;
  reg  [              CW_SCR_W-1:0] usa_scr;
  reg  [        CW_CODED_LEN_W-1:0] usa_remain;
  reg  [                      14:0] usa_cw_left;
  reg  [               CW_RX_W-1:0] usa_prev;
  reg  [              CW_TAG_W-1:0] usa_burst_tag;
  wire                              usa_emit;
  wire                              usa_full;
  wire [                      14:0] usa_cw_bits;
  wire [                      14:0] usa_left_now;
  wire                              usa_last_now;
  wire                              usa_eop_now;
  wire [                       7:0] usa_count_now;
  wire [         CW_INFO_LEN_W-1:0] usa_info_now;
  // a tail codeword has at most 1,824 information bytes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                      11:0] usa_tail_info;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW_RX_SAMPLES+CW_SCR_W-1:0] usa_step;

  assign usa_emit = usa_valid_s5 && usa_active && !usa_close_s5;
  assign usa_full = usa_remain > USA_CW_BYTES;
  assign usa_cw_bits = usa_full ? USA_CW_BITS : {usa_remain[11:0], 3'd0};
  assign usa_left_now = usa_cw_start ? usa_cw_bits : usa_cw_left;
  assign usa_last_now = usa_cw_start ? !usa_full : usa_cw_last;
  assign usa_eop_now = (usa_left_now <= 15'd160);
  assign usa_count_now = usa_eop_now ? usa_left_now[7:0] : 8'd160;
  assign usa_tail_info = usa_remain[11:0] - {1'b0, USA_PARITY};
  assign usa_info_now = usa_full ? USA_INFO_FULL : usa_tail_info[CW_INFO_LEN_W-1:0];
  assign usa_step = scramble_step(usa_scr);

  // closing a window early
  wire usa_response;
  wire usa_close_word;
  wire usa_close_empty;
  wire usa_close_out;
  wire usa_token_in;
  wire usa_rest_after_word;
  reg [7:0] usa_rest;
  reg [CW_INFO_LEN_W-1:0] usa_last_info;

  assign usa_close_word = usa_close_s5 && usa_active && !usa_cw_start;
  assign usa_close_empty = usa_close_s5 && usa_active && usa_cw_start && !usa_response;
  assign usa_close_out = usa_close_word || usa_close_empty || usa_close_token_s5;
  assign usa_token_in = usa_valid_s5 && usa_token_s5;
  assign usa_rest_after_word = usa_close_word && (usa_rest != 8'd0);
  assign usa_response = usa_burst_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] == CW_STATUS_DISCOVERY;

  // A burst found while its first words would find USA_CROWDED items already
  // waiting is not cut. Its codewords go as one rest token instead, as if its
  // window had closed after the delimiter word, and a discovery response is
  // dropped there, because a quiet window sends no rest token. This keeps the
  // queue bounded for a receiver that closes windows early faster than the
  // stream drains, and never happens while the receiver keeps the close rule.
  wire [USA_QUEUE_COUNT_W-1:0] usa_waiting;
  wire [USA_QUEUE_COUNT_W-1:0] usa_slot_items;
  wire                         usa_found;
  wire                         usa_crowded;
  wire                         usa_start;
  wire                         usa_found_rest;

  assign usa_slot_items = {2'd0, usa_close_out} + {2'd0, usa_rest_after_word};
  assign usa_found = usa_valid_s5 && usa_burst_s5;
  assign usa_crowded = usa_waiting + usa_slot_items >= USA_CROWDED;
  assign usa_start = usa_found && !usa_crowded;
  assign usa_found_rest = usa_found && usa_crowded &&
      (usa_tag_s5[CW_TAG_STATUS_LO+:CW_STATUS_W] != CW_STATUS_DISCOVERY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_active   <= 1'b0;
      usa_cw_start <= 1'b0;
      usa_cw_last  <= 1'b0;
      usa_first_cw <= 1'b0;
      usa_rest     <= 8'd0;
    end else begin
      if (usa_close_s5) begin
        usa_active <= 1'b0;
      end
      if (usa_emit) begin
        usa_cw_start <= usa_eop_now;
        usa_cw_last  <= usa_last_now;
        if (usa_cw_start) begin
          usa_first_cw <= 1'b0;
          usa_rest     <= usa_rest - 1'b1;
        end
        if (usa_eop_now && usa_last_now) begin
          usa_active <= 1'b0;
        end
      end
      // a new burst takes over after the last word of the previous one
      if (usa_start) begin
        usa_active   <= 1'b1;
        usa_cw_start <= 1'b1;
        usa_first_cw <= 1'b1;
        usa_rest     <= usa_cws_s5;
      end
    end
  end

  // length and shift of the burst under way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_shift   <= {USA_SHIFT_W{1'b0}};
      usa_remain  <= {CW_CODED_LEN_W{1'b0}};
      usa_cw_left <= 15'd0;
    end else if (usa_valid_s5) begin
      if (usa_emit) begin
        usa_cw_left <= usa_left_now - 15'd160;
        if (usa_cw_start && usa_full) begin
          usa_remain <= usa_remain - USA_CW_BYTES;
        end
      end
      if (usa_start) begin
        usa_shift  <= usa_shift_s5;
        usa_remain <= usa_len_s5;
      end
    end
  end

  always @(posedge clk) begin
    if (usa_valid_s5) begin
      usa_prev <= usa_data_s5;
      if (usa_emit) begin
        usa_scr <= usa_step[CW_RX_SAMPLES+:CW_SCR_W];
      end
      if (usa_start) begin
        usa_scr <= usa_seed_s5;
        usa_burst_tag <= usa_tag_s5;
        usa_last_info <= usa_last_info_s5;
      end
    end
  end

  // coarse shift by whole groups of 16 samples
  wire [CW_SAMPLE_W*PAIR_SAMPLES-1:0] usa_pair;

  assign usa_pair = {{(16 * CW_SAMPLE_W) {1'b0}}, usa_data_s5, usa_prev};

  // the shift is 1 to 160 samples, so only groups 0 to 10 occur
  reg [CW_SAMPLE_W*COARSE_SAMPLES-1:0] usa_coarse;
  integer group;

  always @* begin
    usa_coarse = {(CW_SAMPLE_W * COARSE_SAMPLES) {1'b0}};
    for (group = 0; group <= COARSE_GROUPS; group = group + 1) begin
      if (usa_shift[7:4] == group[3:0]) begin
        usa_coarse = usa_pair[CW_SAMPLE_W*16*group+:CW_SAMPLE_W*COARSE_SAMPLES];
      end
    end
  end

  // tags of a codeword word and of a rest token
  reg [CW_TAG_W-1:0] usa_word_tag;
  reg [CW_TAG_W-1:0] usa_rest_tag;

  always @* begin
    usa_word_tag = usa_burst_tag;
    usa_word_tag[CW_TAG_FIRST] = usa_first_cw;
    usa_word_tag[CW_TAG_LAST] = usa_last_now;
    usa_word_tag[CW_TAG_EMPTY] = 1'b0;
    usa_word_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W] = usa_info_now;

    usa_rest_tag = rest_token_tag(usa_burst_tag, usa_last_info);
  end

  // c1: the word's own item, the close item and the rest token after it
  reg                                  usa_valid_c1;
  reg                                  usa_emit_c1;
  reg                                  usa_token_c1;
  reg [                           7:0] usa_token_count_c1;
  reg [CW_SAMPLE_W*COARSE_SAMPLES-1:0] usa_coarse_c1;
  reg [                           3:0] usa_fine_c1;
  reg [             CW_RX_SAMPLES-1:0] usa_scr_c1;
  reg [                           7:0] usa_count_c1;
  reg                                  usa_sop_c1;
  reg                                  usa_eop_c1;
  reg [                  CW_TAG_W-1:0] usa_tag_c1;
  reg                                  usa_close_c1;
  reg                                  usa_close_sop_c1;
  reg [                           7:0] usa_close_count_c1;
  reg [                  CW_TAG_W-1:0] usa_close_tag_c1;
  reg                                  usa_rest_c1;
  reg [                           7:0] usa_rest_count_c1;
  reg [                  CW_TAG_W-1:0] usa_rest_tag_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_valid_c1 <= 1'b0;
      usa_emit_c1 <= 1'b0;
      usa_token_c1 <= 1'b0;
      usa_close_c1 <= 1'b0;
      usa_rest_c1 <= 1'b0;
      usa_count_closed <= 1'b0;
    end else begin
      usa_valid_c1 <= usa_emit || usa_token_in || usa_found_rest;
      usa_emit_c1 <= usa_emit;
      usa_token_c1 <= usa_token_in || usa_found_rest;
      usa_close_c1 <= usa_close_out;
      usa_rest_c1 <= usa_rest_after_word;
      usa_count_closed <= usa_rest_after_word || usa_close_empty || usa_found_rest;
    end
  end

  always @(posedge clk) begin
    usa_coarse_c1 <= usa_coarse;
    usa_fine_c1 <= usa_shift[3:0];
    usa_scr_c1 <= usa_step[CW_RX_SAMPLES-1:0];
    usa_count_c1 <= usa_count_now;
    usa_sop_c1 <= usa_cw_start;
    usa_eop_c1 <= usa_eop_now;
    usa_tag_c1 <= usa_word_tag;
    usa_token_count_c1 <= usa_found_rest ? usa_cws_s5 : 8'd0;
    if (usa_token_in) begin
      usa_tag_c1 <= burst_token_tag(usa_tag_s5);
    end else if (usa_found_rest) begin
      usa_tag_c1 <= rest_token_tag(usa_tag_s5, usa_last_info_s5);
    end

    usa_close_sop_c1   <= !usa_close_word;
    usa_close_count_c1 <= usa_close_empty ? usa_rest : 8'd0;
    if (usa_close_word) begin
      usa_close_tag_c1 <= usa_word_tag;
    end else if (usa_close_empty) begin
      usa_close_tag_c1 <= usa_rest_tag;
    end else begin
      usa_close_tag_c1 <= burst_token_tag(usa_close_tag_s5);
    end

    usa_rest_count_c1 <= usa_rest;
    usa_rest_tag_c1 <= usa_rest_tag;
    // a close and a crowded find can meet in one slot
    usa_closed_cws <= ((usa_rest_after_word || usa_close_empty) ? {1'b0, usa_rest} : 9'd0) +
        (usa_found_rest ? {1'b0, usa_cws_s5} : 9'd0);
  end

  // fine shift and descrambling
  wire [CW_RX_W-1:0] usa_fine_c1_word;
  reg [CW_RX_W-1:0] usa_clear_c1;
  integer sample;

  assign usa_fine_c1_word = usa_coarse_c1[CW_SAMPLE_W*usa_fine_c1+:CW_RX_W];

  always @* begin
    usa_clear_c1 = usa_fine_c1_word;
    for (sample = 0; sample < CW_RX_SAMPLES; sample = sample + 1) begin
      usa_clear_c1[CW_SAMPLE_W*sample+CW_SAMPLE_W-1] =
          usa_fine_c1_word[CW_SAMPLE_W*sample+CW_SAMPLE_W-1] ^ usa_scr_c1[sample];
    end
  end

  // New items of a slot, in stream order: the close item, the rest token and
  // the word's own item. A rest token only comes with a closing word, and a
  // slot with a close carries no codeword word, so only the last item can
  // carry samples.
  localparam ITEM_W = CW_RX_W + 8 + 2 + CW_TAG_W;

  wire [ITEM_W-1:0] usa_close_item;
  wire [ITEM_W-1:0] usa_rest_item;
  wire [ITEM_W-1:0] usa_word_item;
  wire [ITEM_W-1:0] usa_new_item   [0:2];
  wire [       1:0] usa_new_count;

  assign usa_close_item = {
    {CW_RX_W{1'b0}}, usa_close_count_c1, usa_close_sop_c1, 1'b1, usa_close_tag_c1
  };
  assign usa_rest_item = {{CW_RX_W{1'b0}}, usa_rest_count_c1, 2'b11, usa_rest_tag_c1};
  assign usa_word_item = {
    usa_emit_c1 ? usa_clear_c1 : {CW_RX_W{1'b0}},
    usa_token_c1 ? usa_token_count_c1 : usa_count_c1,
    usa_token_c1 || usa_sop_c1,
    usa_token_c1 || usa_eop_c1,
    usa_tag_c1
  };
  assign usa_new_item[0] = usa_close_c1 ? usa_close_item : usa_word_item;
  assign usa_new_item[1] = usa_rest_c1 ? usa_rest_item : usa_word_item;
  assign usa_new_item[2] = usa_word_item;
  assign usa_new_count = {1'b0, usa_close_c1} + {1'b0, usa_rest_c1} + {1'b0, usa_valid_c1};

  // Items that cannot leave in their own cycle wait here, oldest in entry 0.
  // A slot with a close adds at most two waiting items, and any slot without
  // a new item takes one away. Four places hold two windows closed early with
  // their words in consecutive cycles and then a burst cut in full.
  reg     [           ITEM_W-1:0] usa_queue       [0:USA_QUEUE_DEPTH-1];
  reg     [           ITEM_W-1:0] usa_queue_next  [0:USA_QUEUE_DEPTH-1];
  reg     [USA_QUEUE_COUNT_W-1:0] usa_queue_count;
  wire    [USA_QUEUE_COUNT_W-1:0] usa_total;
  wire    [           ITEM_W-1:0] usa_head;
  integer                         entry;

  assign usa_total = usa_queue_count + {1'b0, usa_new_count};
  assign usa_waiting = (usa_total == 0) ? {USA_QUEUE_COUNT_W{1'b0}} :
      (usa_total > USA_QUEUE_DEPTH) ? USA_QUEUE_DEPTH : usa_total - 1'b1;
  assign usa_head = (usa_queue_count != 0) ? usa_queue[0] : usa_new_item[0];

  // entry i takes the item i + 1 places behind the head
  reg [USA_QUEUE_COUNT_W-1:0] usa_from;

  always @* begin
    for (entry = 0; entry < USA_QUEUE_DEPTH; entry = entry + 1) begin
      usa_from = entry[USA_QUEUE_COUNT_W-1:0] + 1'b1;
      if (usa_from < usa_queue_count) begin
        usa_queue_next[entry] = usa_queue[(entry+1)%USA_QUEUE_DEPTH];
      end else if (usa_from == usa_queue_count) begin
        usa_queue_next[entry] = usa_new_item[0];
      end else if (usa_from == usa_queue_count + 1'b1) begin
        usa_queue_next[entry] = usa_new_item[1];
      end else begin
        usa_queue_next[entry] = usa_new_item[2];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_queue_count <= {USA_QUEUE_COUNT_W{1'b0}};
    end else begin
      usa_queue_count <= usa_waiting;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < USA_QUEUE_DEPTH; entry = entry + 1) begin
      usa_queue[entry] <= usa_queue_next[entry];
    end
  end

  // output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_cw_valid <= 1'b0;
      usa_cw_sop   <= 1'b0;
      usa_cw_eop   <= 1'b0;
      usa_cw_count <= 8'd0;
    end else begin
      usa_cw_valid <= usa_total != 0;
      usa_cw_sop   <= (usa_total != 0) && usa_head[CW_TAG_W+1];
      usa_cw_eop   <= (usa_total != 0) && usa_head[CW_TAG_W];
      usa_cw_count <= usa_head[CW_TAG_W+2+:8];
    end
  end

  always @(posedge clk) begin
    usa_cw_data <= usa_head[CW_TAG_W+10+:CW_RX_W];
    usa_cw_tag  <= usa_head[CW_TAG_W-1:0];
  end

endmodule
