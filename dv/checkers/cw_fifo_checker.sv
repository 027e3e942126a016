// FIFO bookkeeping: count tracks pushes and pops, words leave once and in order
module cw_fifo_checker #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fifo_in_valid,
    input logic               fifo_in_ready,
    input logic [  WIDTH-1:0] fifo_in_data,
    input logic               fifo_out_valid,
    input logic               fifo_out_ready,
    input logic [  WIDTH-1:0] fifo_out_data,
    input logic [COUNT_W-1:0] fifo_count
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DEPTH)
  else $error("fifo count %0d over depth %0d", fifo_count, DEPTH);

  // A push offered in the last cycle of reset is not taken, so the count is
  // followed only from the second cycle after the release.
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |=> fifo_count == $past(
      fifo_count
  ) + ($past(
      fifo_in_valid && fifo_in_ready
  ) ? 1 : 0) - ($past(
      fifo_out_valid && fifo_out_ready
  ) ? 1 : 0))
  else $error("fifo count does not track pushes and pops");

  empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_count == 0) == !fifo_out_valid)
  else $error("fifo valid disagrees with count");

  ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_ready == (fifo_count != DEPTH))
  else $error("fifo ready disagrees with count");

  // model of the words held
  logic [WIDTH-1:0] held_words   [$];
  logic             head_matches;

  always_comb head_matches = (held_words.size() != 0) && (fifo_out_data === held_words[0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_words.delete();
    end else begin
      if (fifo_out_valid && fifo_out_ready && held_words.size() != 0) void'(held_words.pop_front());
      if (fifo_in_valid && fifo_in_ready) held_words.push_back(fifo_in_data);
    end
  end

  words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_out_valid |-> head_matches)
  else $error("fifo offers a word that is not the oldest one held");

endmodule

// RAM FIFO: count in range, words in order, the prefetch never refuses a
// word in flight, and a held word is offered within three cycles
module cw_fifo_ram_checker #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fifo_in_valid,
    input logic               fifo_in_ready,
    input logic [  WIDTH-1:0] fifo_in_data,
    input logic               fifo_out_valid,
    input logic               fifo_out_ready,
    input logic [  WIDTH-1:0] fifo_out_data,
    input logic [COUNT_W-1:0] fifo_count,
    input logic               fifo_read_s1,
    input logic               fifo_pre_ready
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DEPTH + 3)
  else $error("ram fifo count %0d over depth %0d plus prefetch", fifo_count, DEPTH);

  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |=> fifo_count == $past(
      fifo_count
  ) + ($past(
      fifo_in_valid && fifo_in_ready
  ) ? 1 : 0) - ($past(
      fifo_out_valid && fifo_out_ready
  ) ? 1 : 0))
  else $error("ram fifo count does not track pushes and pops");

  prefetch_takes :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_read_s1 |-> fifo_pre_ready)
  else $error("ram fifo prefetch refused a word in flight");

  offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_count != 0) && !fifo_out_valid |-> ##[1:2] fifo_out_valid)
  else $error("ram fifo holds a word but does not offer it");

  logic [WIDTH-1:0] held_words   [$];
  logic             head_matches;

  always_comb head_matches = (held_words.size() != 0) && (fifo_out_data === held_words[0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_words.delete();
    end else begin
      if (fifo_out_valid && fifo_out_ready && held_words.size() != 0) void'(held_words.pop_front());
      if (fifo_in_valid && fifo_in_ready) held_words.push_back(fifo_in_data);
    end
  end

  words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_out_valid |-> head_matches)
  else $error("ram fifo offers a word that is not the oldest one held");

endmodule

bind cw_fifo cw_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_in_valid (fifo_in_valid),
    .fifo_in_ready (fifo_in_ready),
    .fifo_in_data  (fifo_in_data),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_out_data (fifo_out_data),
    .fifo_count    (fifo_count)
);

bind cw_fifo_ram cw_fifo_ram_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_ram_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_in_valid (fifo_in_valid),
    .fifo_in_ready (fifo_in_ready),
    .fifo_in_data  (fifo_in_data),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_out_data (fifo_out_data),
    .fifo_count    (fifo_count),
    .fifo_read_s1  (fifo_read_s1),
    .fifo_pre_ready(fifo_pre_ready)
);
