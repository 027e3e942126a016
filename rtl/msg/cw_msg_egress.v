// Message engine egress to the framer. Each transmit request reads its six
// pool words, puts the ONU ID, sequence number and flags into bytes 0, 2 and
// 3, and stages the message as two beats. The framer's count is the number
// of whole messages staged; it only grows between the framer's reads, so the
// count sampled at a TC header always has its messages ready.
module cw_msg_egress (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         msg_tx_valid,
    input  wire [  7:0] msg_tx_slot,
    input  wire [  7:0] msg_tx_onu,
    input  wire [  7:0] msg_tx_seq,
    input  wire [  7:0] msg_tx_flags,
    output wire         msg_tx_room,
    output wire         msg_pool_read,
    output wire [ 10:0] msg_pool_raddr,
    input  wire [ 63:0] msg_pool_rdata,
    output wire         msg_ds_valid,
    input  wire         msg_ds_ready,
    output wire [255:0] msg_ds_data,
    output reg  [  7:0] msg_ds_count,
    input  wire         msg_ds_taken
);

  `include "cw_msg_defs.vh"

  // transmit requests
  wire        req_valid;
  wire        req_pop;
  wire [31:0] req_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        req_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 1:0] req_count;

  cw_fifo #(
      .WIDTH(32),
      .DEPTH(MSG_READ_AHEAD)
  ) u_req_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (msg_tx_valid),
      .fifo_in_ready (req_in_ready),
      .fifo_in_data  ({msg_tx_flags, msg_tx_seq, msg_tx_onu, msg_tx_slot}),
      .fifo_out_valid(req_valid),
      .fifo_out_ready(req_pop),
      .fifo_out_data (req_data),
      .fifo_count    (req_count)
  );

  // pool reader, one word per cycle
  reg        read_busy;
  reg [ 2:0] read_word;
  reg [31:0] read_req;
  reg        read_valid_s1;
  reg [ 2:0] read_word_s1;

  assign req_pop = req_valid && !read_busy;
  assign msg_pool_read = read_busy;
  assign msg_pool_raddr = {read_req[7:0], read_word};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      read_word <= 3'd0;
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= read_busy;
      if (req_pop) begin
        read_busy <= 1'b1;
        read_word <= 3'd0;
      end else if (read_busy) begin
        read_word <= read_word + 1'b1;
        if (read_word == MSG_SLOT_WORDS - 1) begin
          read_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (req_pop) begin
      read_req <= req_data;
    end
    read_word_s1 <= read_word;
  end

  // beat assembly
  reg [255:0] beat_data;
  reg         beat_push;
  reg         beat_last;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ 31:0] beat_req;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (read_valid_s1) begin
      case (read_word_s1)
        3'd0:
        beat_data[63:0] <= {
          msg_pool_rdata[63:32],
          beat_req[31:24],
          beat_req[23:16],
          msg_pool_rdata[15:8],
          beat_req[15:8]
        };
        3'd1: beat_data[127:64] <= msg_pool_rdata;
        3'd2: beat_data[191:128] <= msg_pool_rdata;
        3'd3: beat_data[255:192] <= msg_pool_rdata;
        3'd4: beat_data[63:0] <= msg_pool_rdata;
        default: beat_data[255:64] <= {128'd0, msg_pool_rdata};
      endcase
    end
    if (msg_pool_read && (read_word == 3'd0)) begin
      beat_req <= read_req;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_push <= 1'b0;
      beat_last <= 1'b0;
    end else begin
      beat_push <= read_valid_s1 && ((read_word_s1 == 3'd3) || (read_word_s1 == 3'd5));
      beat_last <= read_word_s1 == 3'd5;
    end
  end

  // staged beats for the framer
  /* verilator lint_off UNUSEDSIGNAL */
  wire       stage_in_ready;
  wire [5:0] stage_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        stage_pop_second;

  cw_fifo_ram #(
      .WIDTH  (256),
      .DEPTH  (2 * MSG_STAGE),
      .COUNT_W(6)
  ) u_stage_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (beat_push),
      .fifo_in_ready (stage_in_ready),
      .fifo_in_data  (beat_data),
      .fifo_out_valid(msg_ds_valid),
      .fifo_out_ready(msg_ds_ready),
      .fifo_out_data (msg_ds_data),
      .fifo_count    (stage_count)
  );

  // Messages requested and not yet in the framer, from the request to the
  // msg_ds_taken pulse; at most MSG_STAGE. A message that waits in the top's
  // skid buffer still counts here, or the framer could be offered 17.
  reg  [MSG_STAGE_W-1:0] reserved;
  wire                   message_taken;

  assign message_taken = msg_ds_valid && msg_ds_ready && stage_pop_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= {MSG_STAGE_W{1'b0}};
      stage_pop_second <= 1'b0;
      msg_ds_count <= 8'd0;
    end else begin
      reserved <= reserved + msg_tx_valid - msg_ds_taken;
      if (msg_ds_valid && msg_ds_ready) begin
        stage_pop_second <= !stage_pop_second;
      end
      msg_ds_count <= msg_ds_count + (beat_push && beat_last) - message_taken;
    end
  end

  // A request is read out within 16 cycles of its arrival, which the free
  // delay in the queue logic relies on.
  assign msg_tx_room = ({1'b0, req_count} + read_busy < MSG_READ_AHEAD) && (reserved < MSG_STAGE);

endmodule
