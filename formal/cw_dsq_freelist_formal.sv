// Proof of the queue manager free cells: none handed out twice or lost
module cw_dsq_freelist_formal #(
    parameter CELLS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take,
    input logic                     give,
    input logic [$clog2(CELLS)-1:0] give_cell,
    input logic [$clog2(CELLS)-1:0] watch_cell
);

  localparam CELL_W = $clog2(CELLS);
  localparam FREE_W = CELL_W + 1;

  logic [CELL_W-1:0] alloc_cell;
  logic [       2:0] alloc_count;
  logic [FREE_W-1:0] free_count;

  cw_dsq_freelist #(
      .CELLS(CELLS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fl_free_valid (give),
      .fl_free_cell  (give_cell),
      .fl_alloc_take (take),
      .fl_alloc_cell (alloc_cell),
      .fl_alloc_count(alloc_count),
      .fl_free_count (free_count)
  );

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  // One cell, picked freely in the first cycle, is followed. The others are
  // only counted.
  logic [CELL_W-1:0] watched;
  logic held;
  logic [FREE_W-1:0] held_count;

  always_ff @(posedge clk) if (start) watched <= watch_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_count <= {FREE_W{1'b0}};
    end else begin
      if (give && give_cell == watched) held <= 1'b0;
      if (take && alloc_cell == watched) held <= 1'b1;
      held_count <= held_count + {{CELL_W{1'b0}}, take} - {{CELL_W{1'b0}}, give};
    end
  end

  // The rest of the unit takes a ready cell when it likes and gives back the
  // cells it holds (in frames being built, queues, the reader and the chain
  // walker) in any order and at any time.
  always_comb begin
    if (take) assume (alloc_count != 3'd0);
    if (give)
      assume (give_cell < CELLS && held_count != {FREE_W{1'b0}} && !(take && alloc_cell == give_cell));
    if (give && give_cell == watched) assume (held);
  end

  taken_once :
  assert property (@(posedge clk) !rst_n || start || !take || alloc_cell != watched || !held);

  count_exact :
  assert property (@(posedge clk) !rst_n || start || free_count + held_count == CELLS);

  // a free cell reaches the ready buffer within a few cycles
  logic [2:0] starved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starved <= 3'd0;
    else if (alloc_count == 3'd0 && held_count != CELLS && !give)
      starved <= starved + ((starved == 3'd7) ? 3'd0 : 3'd1);
    else starved <= 3'd0;
  end

  none_lost :
  assert property (@(posedge clk) !rst_n || start || starved < 3'd5);

endmodule
