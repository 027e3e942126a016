// Grant decision of the grant pass. Stage 3 cuts an allocation's assured
// grant to the ONU's assured room and its share to the budget and the share
// room, and decides whether it gets a structure. Stage 4 writes the grant
// and its demand write-back a cycle later.
module cw_bwa_grant #(
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // control
    input wire gnt_abort,
    input wire gnt_grant_mode,

    // budget, rooms and structure count of the ONU being sized
    input wire [         16:0] gnt_walk_words,
    input wire [         16:0] gnt_share_room,
    input wire [         16:0] gnt_assured_room,
    input wire [ALLOC_AW+1:0] gnt_structures,
    input wire [ALLOC_AW+1:0] gnt_structure_room,
    input wire [ALLOC_AW-1:0] gnt_grant_ptr,
    input wire                gnt_skip,

    // allocation at stage 3
    input wire                issue_s3,
    input wire [ALLOC_AW-1:0] alloc_s3,
    input wire [        23:0] demand_s3,
    input wire [        15:0] credit_s3,
    input wire [         7:0] age_s3,
    input wire [        15:0] assured_s3,
    input wire                polled_s3,
    input wire [        15:0] share_wish_s3,

    // decision
    output wire [15:0] assured_given_s3,
    output wire        taken_given_s3,
    output wire [15:0] share_taken_s3,
    output wire [15:0] share_alone_s3,
    output wire [16:0] room_taken_s3,
    output wire [16:0] room_alone_s3,
    output wire        structure_s3,
    output wire        capped_s3,

    // grant list write
    output reg                write_s4,
    output reg [ALLOC_AW-1:0] addr_s4,
    output reg [        16:0] grant_s4,
    output reg [        15:0] share_s4,
    output wire [       76:0] grant_wdata_s4
);

  reg  [        15:0] share_cap;
  reg  [        15:0] share_cap_less;
  reg                 assured_open;
  reg                 assured_cap_open;
  reg                 structures_open;
  reg  [        15:0] assured_cap;
  reg  [ALLOC_AW-1:0] alloc_s4;
  reg  [        23:0] demand_s4;
  reg  [        15:0] credit_s4;
  reg  [         7:0] age_s4;
  wire [        15:0] budget_cap;
  wire [        15:0] room_cap;
  wire [        15:0] room_cap_less;
  wire [        15:0] share_s3;
  wire [        16:0] grant_s3;

  assign budget_cap = (gnt_walk_words[16] != 1'b0) ? 16'hffff : gnt_walk_words[15:0];
  assign room_cap = (gnt_share_room[16] != 1'b0) ? 16'hffff : gnt_share_room[15:0];
  assign room_cap_less = (gnt_share_room == 17'd0) ? 16'd0 :
      (gnt_share_room[16] != 1'b0) ? 16'hffff : gnt_share_room[15:0] - 1'b1;

  // The budget and room caps are registered. An allocation reaches stage 3
  // two cycles after the previous one spent from them, so the caps are
  // always up to date when they are used. Assured grants and polls take
  // their words from the ONU's assured room.
  assign assured_given_s3 = !gnt_grant_mode ? assured_s3 : !assured_open ? 16'd0 :
      (assured_s3 < assured_cap) ? assured_s3 : assured_cap;
  assign taken_given_s3 = gnt_grant_mode ? (assured_open && (((assured_s3 != 16'd0) && assured_cap_open) ||
      polled_s3)) : ((assured_s3 != 16'd0) || polled_s3);
  // Both shares and what they leave are worked out before the allocation's
  // assured grant picks one, which keeps the pick last on the path.
  assign share_taken_s3 = (share_wish_s3 < share_cap) ? share_wish_s3 : share_cap;
  assign share_alone_s3 = (share_wish_s3 < share_cap_less) ? share_wish_s3 : share_cap_less;
  assign share_s3 = taken_given_s3 ? share_taken_s3 : share_alone_s3;
  assign room_taken_s3 = gnt_share_room - {1'b0, share_taken_s3};
  assign room_alone_s3 = gnt_share_room - {1'b0, share_alone_s3} - {16'd0, share_alone_s3 != 16'd0};
  assign grant_s3 = {1'b0, assured_given_s3} + {1'b0, share_s3};
  assign structure_s3 = (taken_given_s3 || (share_alone_s3 != 16'd0)) && structures_open && !gnt_skip;
  assign capped_s3 = (taken_given_s3 || (share_alone_s3 != 16'd0)) && !structures_open && !gnt_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_cap <= 16'd0;
      share_cap_less <= 16'd0;
      assured_open <= 1'b0;
      assured_cap_open <= 1'b0;
      structures_open <= 1'b0;
      assured_cap <= 16'd0;
    end else begin
      share_cap <= (budget_cap < room_cap) ? budget_cap : room_cap;
      assured_open <= (gnt_assured_room != 17'd0);
      assured_cap_open <= (gnt_assured_room > 17'd1);
      structures_open <= (gnt_structures < gnt_structure_room);
      assured_cap <= (gnt_assured_room == 17'd0) ? 16'd0 :
          (gnt_assured_room[16] != 1'b0) ? 16'hffff : gnt_assured_room[15:0] - 1'b1;
      share_cap_less <= (budget_cap < room_cap_less) ? budget_cap : room_cap_less;
    end
  end

  // Stage 4 writes the grant and sums the burst's words, a cycle after the
  // decision, to keep the grant's arithmetic off the decision path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s4 <= 1'b0;
      addr_s4 <= {ALLOC_AW{1'b0}};
      alloc_s4 <= {ALLOC_AW{1'b0}};
      grant_s4 <= 17'd0;
      share_s4 <= 16'd0;
      demand_s4 <= 24'd0;
      credit_s4 <= 16'd0;
      age_s4 <= 8'd0;
    end else begin
      write_s4 <= issue_s3 && gnt_grant_mode && structure_s3 && !gnt_abort;
      addr_s4 <= gnt_grant_ptr;
      alloc_s4 <= alloc_s3;
      grant_s4 <= grant_s3;
      share_s4 <= share_s3;
      demand_s4 <= demand_s3;
      credit_s4 <= credit_s3;
      age_s4 <= age_s3;
    end
  end

  assign grant_wdata_s4 = {
    age_s4,
    credit_s4 - share_s4,
    demand_s4 - {7'd0, grant_s4},
    grant_s4,
    {(12 - ALLOC_AW) {1'b0}},
    alloc_s4
  };

endmodule
