// Transfers to the CPU. Engine events, discovery responses and upstream
// messages wait in their own buffers and leave as whole seven-beat transfers,
// the classes taken in turn. Upstream messages and discovery responses that
// find their buffer full are dropped and counted, so the deframer never
// waits; events have room reserved by the queue logic.
module cw_msg_cpu_out #(
    parameter EVENT_DEPTH   = 512,
    parameter EVENT_COUNT_W = $clog2(EVENT_DEPTH + 4)
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     msg_ready,
    input  wire [             31:0] msg_frame,
    input  wire                     msg_ev_valid,
    input  wire [             54:0] msg_ev_data,
    output wire [EVENT_COUNT_W-1:0] msg_ev_count,
    input  wire                     usd_msg_valid,
    output wire                     usd_msg_ready,
    input  wire [             63:0] usd_msg_data,
    input  wire [              7:0] usd_msg_onu,
    input  wire                     usd_msg_last,
    input  wire                     usd_disc_valid,
    input  wire [             15:0] usd_disc_seq,
    input  wire [             23:0] usd_disc_position,
    input  wire [             63:0] usd_disc_serial,
    input  wire [             31:0] usd_disc_delay,
    input  wire                     usd_disc_rate,
    output wire                     m_cpu_tvalid,
    input  wire                     m_cpu_tready,
    output reg  [             63:0] m_cpu_tdata,
    output wire                     m_cpu_tlast,
    output reg                      msg_cnt_up_dropped,
    output reg                      msg_cnt_up_sent
);

  `include "cw_msg_defs.vh"

  localparam UP_WORDS = MSG_UP_MSGS * MSG_SLOT_WORDS;
  localparam DISC_W = 64 + 32 + 1 + 16 + 24 + 32;
  localparam [1:0] CLASS_EVENT = 2'd0;
  localparam [1:0] CLASS_DISC = 2'd1;
  localparam [1:0] CLASS_UP = 2'd2;

  // engine events
  wire        ev_out_valid;
  wire        ev_pop;
  wire [54:0] ev_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        ev_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_fifo_ram #(
      .WIDTH  (MSG_EV_W),
      .DEPTH  (EVENT_DEPTH),
      .COUNT_W(EVENT_COUNT_W)
  ) u_event_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (msg_ev_valid),
      .fifo_in_ready (ev_in_ready),
      .fifo_in_data  (msg_ev_data),
      .fifo_out_valid(ev_out_valid),
      .fifo_out_ready(ev_pop),
      .fifo_out_data (ev_head),
      .fifo_count    (msg_ev_count)
  );

  // discovery responses
  wire              disc_in_ready;
  wire              disc_push;
  wire              disc_out_valid;
  wire              disc_pop;
  wire [DISC_W-1:0] disc_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       2:0] disc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign disc_push = usd_disc_valid && msg_ready && disc_in_ready;

  cw_fifo #(
      .WIDTH(DISC_W),
      .DEPTH(MSG_DISC_DEPTH)
  ) u_disc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(disc_push),
      .fifo_in_ready(disc_in_ready),
      .fifo_in_data({
        msg_frame, usd_disc_position, usd_disc_seq, usd_disc_rate, usd_disc_delay, usd_disc_serial
      }),
      .fifo_out_valid(disc_out_valid),
      .fifo_out_ready(disc_pop),
      .fifo_out_data(disc_head),
      .fifo_count(disc_count)
  );

  // upstream messages: data beats, then a header entry at the last beat
  wire        up_beat;
  reg         up_first;
  reg         up_dropping;
  reg  [31:0] up_frame;
  wire        up_room;
  wire        up_keep;
  wire        up_data_push;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        up_data_in_ready;
  wire        up_hdr_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        up_data_valid;
  wire        up_data_pop;
  wire [63:0] up_data_head;
  wire [ 7:0] up_data_count;
  wire        up_hdr_push;
  wire        up_hdr_valid;
  wire        up_hdr_pop;
  wire [39:0] up_hdr_head;
  wire [ 4:0] up_hdr_count;

  assign usd_msg_ready = msg_ready;
  assign up_beat = usd_msg_valid && usd_msg_ready;
  assign up_room = (up_hdr_count < MSG_UP_MSGS) &&
      ({1'b0, up_data_count} + MSG_SLOT_WORDS <= UP_WORDS);
  assign up_keep = up_first ? up_room : !up_dropping;
  assign up_data_push = up_beat && up_keep;
  assign up_hdr_push = up_beat && up_keep && usd_msg_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_first <= 1'b1;
      up_dropping <= 1'b0;
    end else if (up_beat) begin
      up_first <= usd_msg_last;
      if (up_first) begin
        up_dropping <= !up_room;
      end
    end
  end

  always @(posedge clk) begin
    if (up_beat && up_first) begin
      up_frame <= msg_frame;
    end
  end

  cw_fifo_ram #(
      .WIDTH  (64),
      .DEPTH  (UP_WORDS),
      .COUNT_W(8)
  ) u_up_data_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (up_data_push),
      .fifo_in_ready (up_data_in_ready),
      .fifo_in_data  (usd_msg_data),
      .fifo_out_valid(up_data_valid),
      .fifo_out_ready(up_data_pop),
      .fifo_out_data (up_data_head),
      .fifo_count    (up_data_count)
  );

  cw_fifo #(
      .WIDTH(40),
      .DEPTH(MSG_UP_MSGS)
  ) u_up_hdr_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (up_hdr_push),
      .fifo_in_ready (up_hdr_in_ready),
      .fifo_in_data  ({up_first ? msg_frame : up_frame, usd_msg_onu}),
      .fifo_out_valid(up_hdr_valid),
      .fifo_out_ready(up_hdr_pop),
      .fifo_out_data (up_hdr_head),
      .fifo_count    (up_hdr_count)
  );

  // drops, counted at the first beat or the response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_cnt_up_dropped <= 1'b0;
    end else begin
      msg_cnt_up_dropped <= (up_beat && up_first && !up_room) ||
          (usd_disc_valid && msg_ready && !disc_in_ready);
    end
  end

  // transfer out, classes in turn
  reg        out_busy;
  reg  [1:0] out_class;
  reg  [2:0] out_beat;
  reg  [1:0] out_last_class;
  reg  [1:0] pick_class;
  reg        pick_valid;
  wire       out_take;
  wire       out_end;
  wire [2:0] waiting;

  assign waiting = {up_hdr_valid, disc_out_valid, ev_out_valid};

  always @(*) begin
    pick_valid = 1'b1;
    case (out_last_class)
      CLASS_EVENT: pick_class = waiting[1] ? CLASS_DISC : (waiting[2] ? CLASS_UP : CLASS_EVENT);
      CLASS_DISC: pick_class = waiting[2] ? CLASS_UP : (waiting[0] ? CLASS_EVENT : CLASS_DISC);
      default: pick_class = waiting[0] ? CLASS_EVENT : (waiting[1] ? CLASS_DISC : CLASS_UP);
    endcase
    if (waiting == 3'd0) begin
      pick_valid = 1'b0;
    end
  end

  assign m_cpu_tvalid = out_busy && ((out_class != CLASS_UP) || (out_beat == 3'd0) ||
      up_data_valid);
  assign m_cpu_tlast = out_beat == 3'd6;
  assign out_take = m_cpu_tvalid && m_cpu_tready;
  assign out_end = out_take && m_cpu_tlast;
  assign ev_pop = out_end && (out_class == CLASS_EVENT);
  assign disc_pop = out_end && (out_class == CLASS_DISC);
  assign up_hdr_pop = out_end && (out_class == CLASS_UP);
  assign up_data_pop = out_take && (out_class == CLASS_UP) && (out_beat != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy <= 1'b0;
      out_class <= CLASS_EVENT;
      out_beat <= 3'd0;
      out_last_class <= CLASS_UP;
      msg_cnt_up_sent <= 1'b0;
    end else begin
      msg_cnt_up_sent <= out_end && (out_class != CLASS_EVENT);
      if (!out_busy) begin
        if (pick_valid && msg_ready) begin
          out_busy  <= 1'b1;
          out_class <= pick_class;
          out_beat  <= 3'd0;
        end
      end else if (out_take) begin
        out_beat <= out_beat + 1'b1;
        if (m_cpu_tlast) begin
          out_busy <= 1'b0;
          out_last_class <= out_class;
        end
      end
    end
  end

  // beat contents
  wire [63:0] serial;
  wire [31:0] delay;
  wire [15:0] disc_seq;
  wire [23:0] position;
  wire        rate;
  wire [31:0] disc_frame;

  assign {disc_frame, position, disc_seq, rate, delay, serial} = disc_head;

  always @(*) begin
    m_cpu_tdata = 64'd0;
    if (out_beat == 3'd0) begin
      case (out_class)
        CLASS_EVENT: begin
          m_cpu_tdata[63:56] = MSG_TYPE_REFUSED + {6'd0, ev_head[54:53]};
          m_cpu_tdata[55:48] = ev_head[52:45];
          m_cpu_tdata[47:40] = ev_head[44:37];
          m_cpu_tdata[39:32] = {3'd0, ev_head[36:32]};
          m_cpu_tdata[31:0]  = ev_head[31:0];
        end
        CLASS_DISC: begin
          m_cpu_tdata = {MSG_TYPE_DISC, MSG_ONU_ALL, 16'd0, disc_frame};
        end
        default: begin
          m_cpu_tdata = {MSG_TYPE_UP, up_hdr_head[7:0], 16'd0, up_hdr_head[39:8]};
        end
      endcase
    end else if (out_class == CLASS_UP) begin
      m_cpu_tdata = up_data_head;
    end else if (out_class == CLASS_DISC) begin
      // fields most significant byte first, byte 0 in bits 7:0
      case (out_beat)
        3'd1: begin
          m_cpu_tdata = {
            serial[7:0],
            serial[15:8],
            serial[23:16],
            serial[31:24],
            serial[39:32],
            serial[47:40],
            serial[55:48],
            serial[63:56]
          };
        end
        3'd2: begin
          m_cpu_tdata = {
            disc_seq[7:0],
            disc_seq[15:8],
            8'd0,
            7'd0,
            rate,
            delay[7:0],
            delay[15:8],
            delay[23:16],
            delay[31:24]
          };
        end
        3'd3: begin
          m_cpu_tdata = {40'd0, position[7:0], position[15:8], position[23:16]};
        end
        default: m_cpu_tdata = 64'd0;
      endcase
    end
  end

endmodule
