// Queue manager egress: follows each scheduled frame's cell chain through
// the read slots, frees every cell as it is read and sends the frame as
// 32-byte beats. In the write slots it also walks the chains of over-long
// frames that ingress gave up, freeing their cells.
module cw_dsq_reader #(
    parameter CELLS = 8192,
    parameter PORT_IDX_W = 12,
    parameter ONU_IDX_W = 7,
    parameter CELL_W = $clog2(CELLS),
    parameter CMD_W = CELL_W + 14 + PORT_IDX_W + ONU_IDX_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire read_slot,

    // scheduled frames
    input  wire             cmd_push,
    input  wire [CMD_W-1:0] cmd_data,
    output wire             cmd_room,

    // cell RAM read, data one cycle later
    output wire              rd_read,
    output wire [CELL_W-1:0] rd_cell,
    input  wire [     511:0] rd_data,

    // cell links
    output wire              link_read,
    output wire [CELL_W-1:0] link_raddr,
    input  wire [CELL_W-1:0] link_rdata,

    // freed cells
    output wire              fl_free_valid,
    output wire [CELL_W-1:0] fl_free_cell,

    // chains to give back
    input  wire              dis_valid,
    output wire              dis_full,
    input  wire [CELL_W-1:0] dis_cell,
    input  wire [       7:0] dis_count,

    // frame stream
    output wire         dsq_ds_valid,
    input  wire         dsq_ds_ready,
    output wire [255:0] dsq_ds_data,
    output wire         dsq_ds_last,
    output wire [ 11:0] dsq_ds_port,
    output wire [ 13:0] dsq_ds_length,
    output wire [  7:0] dsq_ds_onu,
    output wire         dsq_ds_crypt
);

  `include "cw_params.vh"
  `include "cw_dsq_defs.vh"

  localparam SIDE_W = 2 + PORT_IDX_W + DSQ_LEN_W + ONU_IDX_W + 1;
  localparam [DSQ_CELL_COUNT_W-1:0] ONE_CELL = 1;
  localparam [DSQ_CELL_OFFSET_W-1:0] CELL_START = 0;
  localparam [DSQ_CELL_OFFSET_W-1:0] HALF_CELL = CW_WORD_BYTES[DSQ_CELL_OFFSET_W-1:0];

  // scheduled frames
  wire                        cmd_valid;
  wire                        cmd_pop;
  wire [           CMD_W-1:0] cmd_head;
  wire [          CELL_W-1:0] cmd_cell;
  wire [       DSQ_LEN_W-1:0] cmd_len;
  wire [      PORT_IDX_W-1:0] cmd_port;
  wire [       ONU_IDX_W-1:0] cmd_onu;
  wire                        cmd_crypt;
  wire [                 2:0] out_count;
  // The command queue is watched through cmd_room, and a cell read is issued
  // only while the cell FIFO has room, so neither signal below is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 2:0] cmd_count;
  wire                        out_cell_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // frame being read
  reg                         rd_busy;
  reg                         rd_link_wait;
  reg  [          CELL_W-1:0] rd_cell_q;
  reg  [DSQ_CELL_COUNT_W-1:0] rd_left;
  reg  [       DSQ_LEN_W-1:0] rd_len;
  reg  [      PORT_IDX_W-1:0] rd_port;
  reg  [       ONU_IDX_W-1:0] rd_onu;
  reg                         rd_crypt;
  wire                        rd_issue_s0;
  wire                        rd_last_cell_s0;
  wire                        rd_two_beats_s0;
  reg                         rd_valid_s1;
  reg  [          SIDE_W-1:0] rd_side_s1;
  wire                        out_ready_for_cell;

  // chain walker
  reg                         wk_req;
  reg  [          CELL_W-1:0] wk_req_cell;
  reg  [DSQ_CELL_COUNT_W-1:0] wk_req_count;
  reg                         wk_busy;
  reg                         wk_link_wait;
  reg  [          CELL_W-1:0] wk_cell;
  reg  [DSQ_CELL_COUNT_W-1:0] wk_left;
  wire                        wk_step;

  // beats out
  wire                        out_valid;
  wire                        out_pop;
  wire [      512+SIDE_W-1:0] out_head;
  wire [               511:0] out_cell_data;
  wire                        out_cell_last;
  wire                        out_cell_two;
  wire [      PORT_IDX_W-1:0] out_port;
  wire [       DSQ_LEN_W-1:0] out_len;
  wire [       ONU_IDX_W-1:0] out_onu;
  wire                        out_crypt;
  reg                         out_half;
  wire                        out_beat_done;

  cw_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(4)
  ) u_commands (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (cmd_push),
      .fifo_in_ready (cmd_room),
      .fifo_in_data  (cmd_data),
      .fifo_out_valid(cmd_valid),
      .fifo_out_ready(cmd_pop),
      .fifo_out_data (cmd_head),
      .fifo_count    (cmd_count)
  );

  assign {cmd_cell, cmd_len, cmd_port, cmd_onu, cmd_crypt} = cmd_head;
  assign cmd_pop = cmd_valid && !rd_busy;

  // cell reads in read slots
  assign rd_issue_s0 = read_slot && rd_busy && !rd_link_wait && out_ready_for_cell;
  assign rd_last_cell_s0 = (rd_left == ONE_CELL);
  assign rd_two_beats_s0 = !rd_last_cell_s0 || (rd_len[DSQ_CELL_OFFSET_W-1:0] == CELL_START) ||
      (rd_len[DSQ_CELL_OFFSET_W-1:0] > HALF_CELL);
  assign rd_read = rd_issue_s0;
  assign rd_cell = rd_cell_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy <= 1'b0;
      rd_link_wait <= 1'b0;
      rd_cell_q <= {CELL_W{1'b0}};
      rd_left <= {DSQ_CELL_COUNT_W{1'b0}};
      rd_len <= {DSQ_LEN_W{1'b0}};
      rd_port <= {PORT_IDX_W{1'b0}};
      rd_onu <= {ONU_IDX_W{1'b0}};
      rd_crypt <= 1'b0;
      rd_valid_s1 <= 1'b0;
      rd_side_s1 <= {SIDE_W{1'b0}};
    end else begin
      rd_valid_s1 <= rd_issue_s0;
      if (cmd_pop) begin
        rd_busy <= 1'b1;
        rd_cell_q <= cmd_cell;
        rd_left <= cmd_len[DSQ_LEN_W-1:DSQ_CELL_OFFSET_W] +
            {{(DSQ_CELL_COUNT_W - 1) {1'b0}}, (cmd_len[DSQ_CELL_OFFSET_W-1:0] != CELL_START)};
        rd_len <= cmd_len;
        rd_port <= cmd_port;
        rd_onu <= cmd_onu;
        rd_crypt <= cmd_crypt;
      end else if (rd_issue_s0) begin
        rd_left <= rd_left - ONE_CELL;
        rd_busy <= !rd_last_cell_s0;
        rd_link_wait <= !rd_last_cell_s0;
        rd_side_s1 <= {rd_last_cell_s0, rd_two_beats_s0, rd_port, rd_len, rd_onu, rd_crypt};
      end else if (rd_link_wait) begin
        rd_cell_q <= link_rdata;
        rd_link_wait <= 1'b0;
      end
    end
  end

  // chain walker in write slots
  assign dis_full = wk_req;
  assign wk_step  = !read_slot && wk_busy && !wk_link_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_req <= 1'b0;
      wk_req_cell <= {CELL_W{1'b0}};
      wk_req_count <= {DSQ_CELL_COUNT_W{1'b0}};
      wk_busy <= 1'b0;
      wk_link_wait <= 1'b0;
      wk_cell <= {CELL_W{1'b0}};
      wk_left <= {DSQ_CELL_COUNT_W{1'b0}};
    end else begin
      if (dis_valid) begin
        wk_req <= 1'b1;
        wk_req_cell <= dis_cell;
        wk_req_count <= dis_count;
      end else if (wk_req && !wk_busy) begin
        wk_req <= 1'b0;
      end
      if (!wk_busy && wk_req) begin
        wk_busy <= 1'b1;
        wk_cell <= wk_req_cell;
        wk_left <= wk_req_count;
      end else if (wk_step) begin
        wk_left <= wk_left - ONE_CELL;
        wk_busy <= (wk_left != ONE_CELL);
        wk_link_wait <= (wk_left != ONE_CELL);
      end else if (wk_link_wait) begin
        wk_cell <= link_rdata;
        wk_link_wait <= 1'b0;
      end
    end
  end

  assign link_read = rd_issue_s0 || wk_step;
  assign link_raddr = rd_issue_s0 ? rd_cell_q : wk_cell;
  assign fl_free_valid = rd_issue_s0 || wk_step;
  assign fl_free_cell = rd_issue_s0 ? rd_cell_q : wk_cell;

  // cells waiting to leave as beats
  cw_fifo #(
      .WIDTH(512 + SIDE_W),
      .DEPTH(4)
  ) u_cells (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rd_valid_s1),
      .fifo_in_ready (out_cell_ready),
      .fifo_in_data  ({rd_side_s1, rd_data}),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(out_pop),
      .fifo_out_data (out_head),
      .fifo_count    (out_count)
  );

  // a read is issued only while the cell FIFO has a free entry
  assign out_ready_for_cell = (out_count < 3'd4);

  assign {out_cell_last, out_cell_two, out_port, out_len, out_onu, out_crypt, out_cell_data} =
      out_head;
  assign out_beat_done = dsq_ds_valid && dsq_ds_ready;
  assign out_pop = out_beat_done && (out_half || !out_cell_two);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_half <= 1'b0;
    end else if (out_beat_done) begin
      out_half <= !out_pop;
    end
  end

  assign dsq_ds_valid = out_valid;
  assign dsq_ds_data = out_half ? out_cell_data[511:256] : out_cell_data[255:0];
  assign dsq_ds_last = out_cell_last && (out_half || !out_cell_two);
  assign dsq_ds_port = {{(12 - PORT_IDX_W) {1'b0}}, out_port};
  assign dsq_ds_length = out_len;
  assign dsq_ds_onu = {{(8 - ONU_IDX_W) {1'b0}}, out_onu};
  assign dsq_ds_crypt = out_crypt;

endmodule
