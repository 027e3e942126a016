// Upstream decryption between the deframer's parser and reassembly. The
// frame and start unit of every data and ranging burst are kept by sequence
// number as the aligner takes descriptors. Each event from the parser goes
// through the pipeline with its lane's counter block, payload lanes with a
// key index get the keystream, and events wait in a FIFO in front of
// reassembly. The FIFO lets reassembly's one-cycle holds pass without
// stalling the pipeline; the parser is held only when it nears full.
module cw_aes_us #(
    parameter ONU_COUNT = 128,
    parameter ADDR_W = $clog2(2 * ONU_COUNT),
    parameter EVENT_W = 64
) (
    input  wire               clk,
    input  wire               rst_n,
    // descriptors taken by the aligner
    input  wire               bwa_desc_valid,
    input  wire               bwa_desc_ready,
    // length, ONU, rate and message flag are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       80:0] bwa_desc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       50:0] dsf_sync_frame,
    // events from the parser
    input  wire               usd_dcr_valid,
    input  wire               usd_dcr_payload,
    input  wire [        1:0] usd_dcr_key,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        7:0] usd_dcr_onu,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       16:0] usd_dcr_lane,
    input  wire [       15:0] usd_dcr_seq,
    input  wire [       63:0] usd_dcr_data,
    input  wire               usd_dcr_bad,
    input  wire [EVENT_W-1:0] usd_dcr_event,
    output reg                aes_dcr_hold,
    // events to reassembly
    input  wire               usd_ev_hold,
    output wire               aes_dcr_valid,
    output wire [       63:0] aes_dcr_data,
    output wire               aes_dcr_bad,
    output wire [EVENT_W-1:0] aes_dcr_event,
    // key table
    output wire               key_rd_en,
    output wire [ ADDR_W-1:0] key_rd_addr,
    input  wire [      127:0] key_rd_data,
    output reg                us_unmatched
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_aes_defs.vh"

  localparam SEQ_HIGH_W = CW_SEQ_W - AES_DESC_INDEX_W;
  localparam HIGH_W = CW_FRAME_CNT_W - CW_FRAME_W;
  localparam ENTRY_W = SEQ_HIGH_W + CW_FRAME_CNT_W + AES_CTR_START_W;
  localparam SIDE_W = EVENT_W + 64 + 4;
  localparam HELD_W = $clog2(AES_US_FIFO_DEPTH + 5);
  localparam [HELD_W-1:0] HOLD_LEVEL = AES_US_HOLD_LEVEL[HELD_W-1:0];

  // descriptor fields
  wire [       CW_SEQ_W-1:0] desc_seq = bwa_desc_data[CW_DESC_SEQ_LO+:CW_SEQ_W];
  wire [     CW_FRAME_W-1:0] desc_frame = bwa_desc_data[CW_DESC_FRAME_LO+:CW_FRAME_W];
  wire [AES_CTR_START_W-1:0] desc_start = bwa_desc_data[CW_DESC_START_LO+:AES_CTR_START_W];
  wire [                1:0] desc_kind = bwa_desc_data[CW_DESC_KIND_LO+:2];

  // D1: descriptor taken
  reg                        desc_valid_d1;
  reg  [       CW_SEQ_W-1:0] desc_seq_d1;
  reg  [     CW_FRAME_W-1:0] desc_frame_d1;
  reg  [AES_CTR_START_W-1:0] desc_start_d1;

  // frame counter high bits, one frame either side
  reg  [         HIGH_W-1:0] sync_high;
  reg  [         HIGH_W-1:0] sync_high_next;
  reg  [         HIGH_W-1:0] sync_high_prev;
  reg  [     CW_FRAME_W-1:0] sync_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_d1 <= 1'b0;
    end else begin
      desc_valid_d1 <= bwa_desc_valid && bwa_desc_ready && desc_kind != CW_DESC_KIND_QUIET;
    end
  end

  always @(posedge clk) begin
    desc_seq_d1 <= desc_seq;
    desc_frame_d1 <= desc_frame;
    desc_start_d1 <= desc_start;
    sync_high <= dsf_sync_frame[CW_FRAME_CNT_W-1:CW_FRAME_W];
    sync_high_next <= dsf_sync_frame[CW_FRAME_CNT_W-1:CW_FRAME_W] + 1'b1;
    sync_high_prev <= dsf_sync_frame[CW_FRAME_CNT_W-1:CW_FRAME_W] - 1'b1;
    sync_low <= dsf_sync_frame[CW_FRAME_W-1:0];
  end

  // The descriptor's 16-bit frame is taken as the frame within 2^15 of the
  // downstream frame counter.
  wire [CW_FRAME_W-1:0] frame_diff = desc_frame_d1 - sync_low;
  wire frame_wrapped_up = !frame_diff[CW_FRAME_W-1] && desc_frame_d1 < sync_low;
  wire frame_wrapped_down = frame_diff[CW_FRAME_W-1] && desc_frame_d1 > sync_low;
  wire [HIGH_W-1:0] desc_high = frame_wrapped_up ? sync_high_next :
      frame_wrapped_down ? sync_high_prev : sync_high;

  // descriptor table by sequence number
  wire [ENTRY_W-1:0] table_rdata;

  cw_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(AES_DESC_DEPTH)
  ) u_desc_table (
      .clk(clk),
      .ram_read(usd_dcr_valid),
      .ram_raddr(usd_dcr_seq[AES_DESC_INDEX_W-1:0]),
      .ram_rdata(table_rdata),
      .ram_write(desc_valid_d1),
      .ram_waddr(desc_seq_d1[AES_DESC_INDEX_W-1:0]),
      .ram_wdata({
        desc_seq_d1[CW_SEQ_W-1:AES_DESC_INDEX_W], desc_high, desc_frame_d1, desc_start_d1
      })
  );

  // E1: table and key reads in flight
  wire dcr_crypt = usd_dcr_payload && usd_dcr_key[1];

  assign key_rd_en   = usd_dcr_valid && dcr_crypt;
  assign key_rd_addr = {usd_dcr_onu[ADDR_W-2:0], usd_dcr_key[0]};

  reg                  ev_valid_e1;
  reg                  ev_crypt_e1;
  reg [          16:0] ev_lane_e1;
  reg [SEQ_HIGH_W-1:0] ev_seq_high_e1;
  reg [          63:0] ev_data_e1;
  reg                  ev_bad_e1;
  reg [   EVENT_W-1:0] ev_event_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_e1 <= 1'b0;
    end else begin
      ev_valid_e1 <= usd_dcr_valid;
    end
  end

  always @(posedge clk) begin
    ev_crypt_e1 <= dcr_crypt;
    ev_lane_e1 <= usd_dcr_lane;
    ev_seq_high_e1 <= usd_dcr_seq[CW_SEQ_W-1:AES_DESC_INDEX_W];
    ev_data_e1 <= usd_dcr_data;
    ev_bad_e1 <= usd_dcr_bad;
    ev_event_e1 <= usd_dcr_event;
  end

  // E2: counter block
  wire [     SEQ_HIGH_W-1:0] entry_seq_high = table_rdata[ENTRY_W-1-:SEQ_HIGH_W];
  wire [ CW_FRAME_CNT_W-1:0] entry_frame = table_rdata[AES_CTR_START_W+:CW_FRAME_CNT_W];
  wire [AES_CTR_START_W-1:0] entry_start = table_rdata[AES_CTR_START_W-1:0];
  wire                       entry_hit = entry_seq_high == ev_seq_high_e1;

  reg                        ev_valid_e2;
  reg  [              127:0] ev_ctr_e2;
  reg  [              127:0] ev_key_e2;
  reg  [         SIDE_W-1:0] ev_side_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_e2 <= 1'b0;
    end else begin
      ev_valid_e2 <= ev_valid_e1;
    end
  end

  always @(posedge clk) begin
    ev_ctr_e2 <= {
      1'b1, entry_frame, entry_start, {AES_CTR_RESERVED_W{1'b0}}, 16'd0, ev_lane_e1[16:1]
    };
    ev_key_e2 <= key_rd_data;
    ev_side_e2 <= {
      ev_crypt_e1 && entry_hit,
      ev_crypt_e1 && !entry_hit,
      ev_lane_e1[0],
      ev_bad_e1,
      ev_data_e1,
      ev_event_e1
    };
  end

  // pipeline
  wire              pipe_valid;
  wire [     127:0] pipe_stream;
  wire [SIDE_W-1:0] pipe_side;

  cw_aes_pipe #(
      .SIDE_W(SIDE_W)
  ) u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_in_valid (ev_valid_e2),
      .pipe_in_block (ev_ctr_e2),
      .pipe_in_key   (ev_key_e2),
      .pipe_in_side  (ev_side_e2),
      .pipe_out_valid(pipe_valid),
      .pipe_out_block(pipe_stream),
      .pipe_out_side (pipe_side)
  );

  // Keystream onto the lane: the second lane of a block takes AES output
  // bytes 8 to 15. A lane that needed a key but found no counter entry passes
  // unchanged and marks its frame errored.
  wire           out_decrypt = pipe_side[SIDE_W-1];
  wire           out_unmatched = pipe_side[SIDE_W-2];
  wire           out_half = pipe_side[SIDE_W-3];
  wire           out_bad = pipe_side[SIDE_W-4] || out_unmatched;
  wire    [63:0] out_plain = pipe_side[EVENT_W+:64];
  wire    [63:0] out_stream = out_half ? pipe_stream[63:0] : pipe_stream[127:64];
  reg     [63:0] out_data;
  integer        byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      out_data[8*byte_index+:8] = out_plain[8*byte_index+:8] ^
          ({8{out_decrypt}} & out_stream[63-8*byte_index-:8]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_unmatched <= 1'b0;
    end else begin
      us_unmatched <= pipe_valid && out_unmatched;
    end
  end

  // Event FIFO and output register. Reassembly expects no event in the cycle
  // after it raised usd_ev_hold, so the output register shows none then and
  // keeps its event. The outputs come straight from registers, so that
  // reassembly's logic and ours never meet on one path.
  reg                 out_valid_q;
  reg                 head_valid_q;
  reg  [EVENT_W+64:0] head_q;
  reg  [  HELD_W-1:0] us_held;
  wire                us_pop = out_valid_q;
  wire                head_free = !head_valid_q || us_pop;
  wire                fifo_valid;
  wire [EVENT_W+64:0] fifo_head;
  // room is counted at the input
  /* verilator lint_off UNUSEDSIGNAL */
  wire                fifo_room;
  wire [  HELD_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo_ram #(
      .WIDTH(EVENT_W + 65),
      .DEPTH(AES_US_FIFO_DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pipe_valid),
      .fifo_in_ready (fifo_room),
      .fifo_in_data  ({out_bad, out_data, pipe_side[EVENT_W-1:0]}),
      .fifo_out_valid(fifo_valid),
      .fifo_out_ready(head_free),
      .fifo_out_data (fifo_head),
      .fifo_count    (fifo_count)
  );

  always @(posedge clk) begin
    if (head_free && fifo_valid) begin
      head_q <= fifo_head;
    end
  end

  assign {aes_dcr_bad, aes_dcr_data, aes_dcr_event} = head_q;
  assign aes_dcr_valid = out_valid_q;

  // events inside the unit, from the input to the output register
  wire [HELD_W-1:0] us_held_next = us_held + {{(HELD_W - 1) {1'b0}}, usd_dcr_valid} -
      {{(HELD_W - 1) {1'b0}}, us_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      us_held <= {HELD_W{1'b0}};
      aes_dcr_hold <= 1'b0;
    end else begin
      head_valid_q <= head_free ? fifo_valid : head_valid_q;
      out_valid_q <= (head_free ? fifo_valid : head_valid_q) && !usd_ev_hold;
      us_held <= us_held_next;
      aes_dcr_hold <= us_held_next >= HOLD_LEVEL;
    end
  end

endmodule
