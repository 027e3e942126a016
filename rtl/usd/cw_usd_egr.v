// Egress of the upstream deframer. It takes finished frames from the egress
// queue in order, follows each frame's cell chain two beats per cell, and
// frees every cell once its last read is issued. Reads are issued only when
// the output buffer has room, so the fabric can hold TREADY low at any time.
module cw_usd_egr #(
    parameter USR_CELLS = 65536,
    parameter CELL_W = $clog2(USR_CELLS)
) (
    clk,
    rst_n,
    egq_valid,
    egq_ready,
    egq_data,
    cellr_en,
    cellr_addr,
    cellr_data,
    linkr_en,
    linkr_addr,
    linkr_data,
    free_push,
    free_cell,
    m_us_tvalid,
    m_us_tready,
    m_us_tdata,
    m_us_tkeep,
    m_us_tlast,
    m_us_tuser
);

  `include "cw_params.vh"
  `include "cw_formats.vh"

  localparam EGQ_W = 2 + CW_PORT_W + CW_FRAME_LEN_W + CELL_W;

  input wire clk;
  input wire rst_n;
  // egress queue
  input wire egq_valid;
  output wire egq_ready;
  input wire [EGQ_W-1:0] egq_data;
  // cell buffer and links
  output wire cellr_en;
  output wire [CELL_W:0] cellr_addr;
  input wire [CW_WORD_W-1:0] cellr_data;
  output wire linkr_en;
  output wire [CELL_W-1:0] linkr_addr;
  input wire [CELL_W-1:0] linkr_data;
  // freed cells
  output wire free_push;
  output wire [CELL_W-1:0] free_cell;
  // fabric
  output wire m_us_tvalid;
  input wire m_us_tready;
  output wire [CW_WORD_W-1:0] m_us_tdata;
  output wire [CW_WORD_BYTES-1:0] m_us_tkeep;
  output wire m_us_tlast;
  output wire [CW_PORT_W:0] m_us_tuser;


  localparam BEAT_W = 9;
  localparam OUT_W = CW_WORD_W + CW_WORD_BYTES + 1 + CW_PORT_W + 1;
  localparam OUT_DEPTH = 4;

  // entry fields
  wire [CELL_W-1:0] entry_head = egq_data[CELL_W-1:0];
  wire [CW_FRAME_LEN_W-1:0] entry_len = egq_data[CELL_W+:CW_FRAME_LEN_W];
  wire [CW_PORT_W-1:0] entry_port = egq_data[CELL_W+CW_FRAME_LEN_W+:CW_PORT_W];
  wire entry_errored = egq_data[EGQ_W-2];
  wire entry_discard = egq_data[EGQ_W-1];

  reg busy;
  reg [CELL_W-1:0] cur_cell;
  reg half;
  reg [BEAT_W-1:0] beats_left;
  reg [5:0] last_bytes;
  reg [CW_PORT_W-1:0] port;
  reg errored;
  reg discard;

  // beat in flight through the cell buffer read
  reg flight_valid;
  reg flight_last;
  reg [5:0] flight_bytes;
  reg [CW_PORT_W-1:0] flight_port;
  reg flight_errored;

  wire [2:0] out_count;
  // reads are issued only against free room, so the buffer never refuses one
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire credit = {1'b0, out_count} + {3'b000, flight_valid} < OUT_DEPTH;
  wire issue = busy && (discard || credit);
  wire issue_last = issue && beats_left == 1;
  wire [BEAT_W-1:0] entry_beats = entry_len[CW_FRAME_LEN_W-1:5] + {8'd0, |entry_len[4:0]};
  reg [CW_WORD_BYTES-1:0] flight_keep;
  integer byte_index;

  assign egq_ready  = !busy || issue_last;
  assign cellr_en   = issue && !discard;
  assign cellr_addr = {cur_cell, half};
  assign linkr_en   = issue && !half;
  assign linkr_addr = cur_cell;
  assign free_push  = issue && (half || beats_left == 1);
  assign free_cell  = cur_cell;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      cur_cell <= {CELL_W{1'b0}};
      half <= 1'b0;
      beats_left <= {BEAT_W{1'b0}};
      last_bytes <= 6'd0;
      port <= {CW_PORT_W{1'b0}};
      errored <= 1'b0;
      discard <= 1'b0;
      flight_valid <= 1'b0;
      flight_last <= 1'b0;
      flight_bytes <= 6'd0;
      flight_port <= {CW_PORT_W{1'b0}};
      flight_errored <= 1'b0;
    end else begin
      flight_valid <= issue && !discard;
      flight_last <= beats_left == 1;
      flight_bytes <= (beats_left == 1) ? last_bytes : 6'd32;
      flight_port <= port;
      flight_errored <= errored;

      if (issue) begin
        beats_left <= beats_left - 1'b1;
        half <= !half;
        if (half) begin
          cur_cell <= linkr_data;
        end
      end
      if (issue_last) begin
        busy <= 1'b0;
      end
      if (egq_valid && egq_ready) begin
        busy <= 1'b1;
        cur_cell <= entry_head;
        half <= 1'b0;
        beats_left <= entry_beats;
        last_bytes <= (entry_len[4:0] == 5'd0) ? 6'd32 : {1'b0, entry_len[4:0]};
        port <= entry_port;
        errored <= entry_errored;
        discard <= entry_discard;
      end
    end
  end

  always @(*) begin
    for (byte_index = 0; byte_index < CW_WORD_BYTES; byte_index = byte_index + 1) begin
      flight_keep[byte_index] = byte_index < flight_bytes;
    end
  end

  // output buffer
  cw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (flight_valid),
      .fifo_in_ready (out_ready),
      .fifo_in_data  ({flight_errored, flight_port, flight_last, flight_keep, cellr_data}),
      .fifo_out_valid(m_us_tvalid),
      .fifo_out_ready(m_us_tready),
      .fifo_out_data ({m_us_tuser, m_us_tlast, m_us_tkeep, m_us_tdata}),
      .fifo_count    (out_count)
  );

endmodule
