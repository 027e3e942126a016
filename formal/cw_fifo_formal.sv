// Proof of the flop and RAM FIFOs: count, overflow, underflow and word order
module cw_fifo_formal #(
    parameter RAM   = 0,
    parameter WIDTH = 4,
    parameter DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             watch_pick
);

  localparam COUNT_W = (RAM != 0) ? $clog2(DEPTH + 4) : $clog2(DEPTH + 1);
  localparam HOLD = (RAM != 0) ? DEPTH + 3 : DEPTH;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  generate
    if (RAM != 0) begin : g_ram
      cw_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_in_valid (in_valid),
          .fifo_in_ready (in_ready),
          .fifo_in_data  (in_data),
          .fifo_out_valid(out_valid),
          .fifo_out_ready(out_ready),
          .fifo_out_data (out_data),
          .fifo_count    (count)
      );
    end else begin : g_flop
      cw_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_in_valid (in_valid),
          .fifo_in_ready (in_ready),
          .fifo_in_data  (in_data),
          .fifo_out_valid(out_valid),
          .fifo_out_ready(out_ready),
          .fifo_out_data (out_data),
          .fifo_count    (count)
      );
    end
  endgenerate

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // words held, from the ports alone
  logic [7:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 8'd0;
    else held <= held + {7'd0, push} - {7'd0, pop};
  end

  // One word, picked freely as it enters, is followed to the output: the
  // words ahead of it count down as they leave.
  logic             watch_on;
  logic [      7:0] watch_ahead;
  logic [WIDTH-1:0] watch_data;

  wire              watch_start = push && watch_pick && !watch_on;
  wire              watch_leaves = watch_on && pop && (watch_ahead == 8'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_on <= 1'b0;
      watch_ahead <= 8'd0;
      watch_data <= {WIDTH{1'b0}};
    end else if (watch_start) begin
      watch_on <= 1'b1;
      watch_ahead <= held - {7'd0, pop};
      watch_data <= in_data;
    end else if (watch_leaves) begin
      watch_on <= 1'b0;
    end else if (watch_on && pop) begin
      watch_ahead <= watch_ahead - 8'd1;
    end
  end

  no_overflow :
  assert property (@(posedge clk) !rst_n || start || held <= HOLD);

  count_matches :
  assert property (@(posedge clk) !rst_n || start || count == held[COUNT_W-1:0]);

  // the flop FIFO takes a word whenever it has a free place
  if (RAM == 0) begin : g_ready
    ready_when_room :
    assert property (@(posedge clk) !rst_n || start || in_ready == (held < DEPTH));
  end

  no_underflow :
  assert property (@(posedge clk) !rst_n || start || !out_valid || held != 8'd0);

  watched_in_queue :
  assert property (@(posedge clk) !rst_n || start || !watch_on || watch_ahead < held);

  watched_in_order :
  assert property (@(posedge clk) !rst_n || start || !watch_leaves || out_data == watch_data);

  // a held word is offered within the prefetch latency
  logic [1:0] offer_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_wait <= 2'd0;
    else if (held != 8'd0 && !out_valid)
      offer_wait <= offer_wait + ((offer_wait == 2'd3) ? 2'd0 : 2'd1);
    else offer_wait <= 2'd0;
  end

  offered :
  assert property (@(posedge clk) !rst_n || start || offer_wait < 2'd3);

endmodule
