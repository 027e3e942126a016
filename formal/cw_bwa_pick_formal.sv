// Proof that the map compiler reads its pick flag only after a pick
module cw_bwa_pick_formal #(
    parameter ONU_COUNT   = 128,
    parameter ALLOC_COUNT = 1024
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cmp_start,
    input logic        cmp_abort,
    input logic [13:0] cmp_alloc_a0,
    input logic [16:0] cmp_alloc_size,
    input logic [21:0] cmp_onu_rdata
);

  // reset in the first cycle, then at any time
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb if (start) assume (!rst_n);

  cw_bwa_compile #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmp_start          (cmp_start),
      .cmp_abort          (cmp_abort),
      .cmp_busy           (),
      .cmp_done           (),
      .cmp_placement_error(),
      .cmp_count_error    (),
      .cmp_length         (),
      .cmp_bursts         (),
      .cmp_structures     (),
      .cmp_alloc_en       (),
      .cmp_alloc_addr     (),
      .cmp_alloc_a0       (cmp_alloc_a0),
      .cmp_alloc_size     (cmp_alloc_size),
      .cmp_onu_en         (),
      .cmp_onu_addr       (),
      .cmp_onu_rdata      (cmp_onu_rdata),
      .cmp_sched_write    (),
      .cmp_sched_addr     (),
      .cmp_sched_wdata    (),
      .cmp_gap_write      (),
      .cmp_gap_addr       (),
      .cmp_gap_wdata      (),
      .cmp_gaps           (),
      .cmp_gather_valid   (),
      .cmp_gather_alloc   (),
      .cmp_gather_onu     (),
      .cmp_gather_fixed   (),
      .cmp_gather_end     ()
  );

endmodule

// Bound into the compiler, since the hierarchy is kept for the cut points.
// pick_any is read only in CMP_WAIT and CMP_ENTRY while adv_state is
// ADV_READY, so it is enough that no such cycle comes before the head advance
// has passed ADV_PICK.
module cw_bwa_pick_check (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] cmp_state,
    input logic [1:0] adv_state
);

  localparam [3:0] CMP_WAIT = 4'd8;
  localparam [3:0] CMP_ENTRY = 4'd12;
  localparam [1:0] ADV_READY = 2'd0;
  localparam [1:0] ADV_PICK = 2'd2;

  logic picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) picked <= 1'b0;
    else if (adv_state == ADV_PICK) picked <= 1'b1;
  end

  pick_before_read :
  assert property (@(posedge clk) !rst_n || picked || adv_state != ADV_READY ||
      (cmp_state != CMP_WAIT && cmp_state != CMP_ENTRY));

endmodule

bind cw_bwa_compile cw_bwa_pick_check u_pick_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmp_state(cmp_state),
    .adv_state(adv_state)
);
