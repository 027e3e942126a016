// AES-128 encryption pipeline that takes a block every cycle. The first stage
// adds the cipher key, and each of the ten rounds that follow takes two
// stages and also derives its round key. A side word travels with each block, so
// callers get their data back in step with its keystream.
module cw_aes_pipe #(
    parameter SIDE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              pipe_in_valid,
    input  wire [     127:0] pipe_in_block,
    input  wire [     127:0] pipe_in_key,
    input  wire [SIDE_W-1:0] pipe_in_side,
    output wire              pipe_out_valid,
    output wire [     127:0] pipe_out_block,
    output wire [SIDE_W-1:0] pipe_out_side
);

  `include "cw_aes_defs.vh"

  localparam ROUNDS = 10;

  wire [             ROUNDS:0] stage_valid;
  wire [   128*(ROUNDS+1)-1:0] stage_state;
  // the last round key is not needed after the last round
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   128*(ROUNDS+1)-1:0] stage_key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SIDE_W*(ROUNDS+1)-1:0] stage_side;

  // initial key addition
  reg                          start_valid;
  reg  [                127:0] start_state;
  reg  [                127:0] start_key;
  reg  [           SIDE_W-1:0] start_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else begin
      start_valid <= pipe_in_valid;
    end
  end

  always @(posedge clk) begin
    start_state <= pipe_in_block ^ pipe_in_key;
    start_key   <= pipe_in_key;
    start_side  <= pipe_in_side;
  end

  assign stage_valid[0] = start_valid;
  assign stage_state[127:0] = start_state;
  assign stage_key[127:0] = start_key;
  assign stage_side[SIDE_W-1:0] = start_side;

  // rounds
  genvar round;
  generate
    for (round = 1; round <= ROUNDS; round = round + 1) begin : g_round
      cw_aes_round #(
          .RCON  (AES_RCON[8*(round-1)+:8]),
          .FINAL (round == ROUNDS),
          .SIDE_W(SIDE_W)
      ) u_round (
          .clk            (clk),
          .rst_n          (rst_n),
          .round_in_valid (stage_valid[round-1]),
          .round_in_state (stage_state[128*(round-1)+:128]),
          .round_in_key   (stage_key[128*(round-1)+:128]),
          .round_in_side  (stage_side[SIDE_W*(round-1)+:SIDE_W]),
          .round_out_valid(stage_valid[round]),
          .round_out_state(stage_state[128*round+:128]),
          .round_out_key  (stage_key[128*round+:128]),
          .round_out_side (stage_side[SIDE_W*round+:SIDE_W])
      );
    end
  endgenerate

  assign pipe_out_valid = stage_valid[ROUNDS];
  assign pipe_out_block = stage_state[128*ROUNDS+:128];
  assign pipe_out_side  = stage_side[SIDE_W*ROUNDS+:SIDE_W];

endmodule
