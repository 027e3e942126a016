// Free pool slots: filled once at initialization, then fed by the slots
// that queue operations free, each after a fixed delay.
module cw_msg_free #(
    parameter POOL_SLOTS = 256,
    parameter FREE_DELAY = 20
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       init_busy,
    input  wire [8:0] init_index,
    input  wire       free_valid,
    input  wire [7:0] free_slot,
    output wire       msg_free_valid,
    input  wire       msg_free_pop,
    output wire [7:0] msg_free_slot,
    output wire [8:0] msg_free_count
);

  `include "cw_msg_defs.vh"

  localparam [8:0] POOL_LIMIT = POOL_SLOTS[8:0];

  // Freed slots wait FREE_DELAY cycles before reuse, longer than the egress
  // takes to read a message already requested, so a slot freed by an
  // acknowledgment is never rewritten under a retransmission's read.
  reg     [FREE_DELAY-1:0] free_delay_valid;
  reg     [MSG_SLOT_W-1:0] free_delay_slot  [0:FREE_DELAY-1];
  integer                  stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_delay_valid <= {FREE_DELAY{1'b0}};
    end else begin
      free_delay_valid <= {free_delay_valid[FREE_DELAY-2:0], free_valid};
    end
  end

  always @(posedge clk) begin
    free_delay_slot[0] <= free_slot;
    for (stage = 1; stage < FREE_DELAY; stage = stage + 1) begin
      free_delay_slot[stage] <= free_delay_slot[stage-1];
    end
  end

  // free list
  wire       free_push;
  wire [7:0] free_push_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire       free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign free_push = (init_busy && (init_index < POOL_LIMIT)) || free_delay_valid[FREE_DELAY-1];
  assign free_push_slot = init_busy ? init_index[MSG_SLOT_W-1:0] : free_delay_slot[FREE_DELAY-1];

  cw_fifo_ram #(
      .WIDTH  (MSG_SLOT_W),
      .DEPTH  (POOL_SLOTS),
      .COUNT_W(9)
  ) u_free_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (free_push),
      .fifo_in_ready (free_in_ready),
      .fifo_in_data  (free_push_slot),
      .fifo_out_valid(msg_free_valid),
      .fifo_out_ready(msg_free_pop),
      .fifo_out_data (msg_free_slot),
      .fifo_count    (msg_free_count)
  );

endmodule
