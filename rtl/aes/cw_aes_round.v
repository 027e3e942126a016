// One AES round and the key-schedule step that makes its round key, over two
// stages: SubBytes and SubWord, then ShiftRows, MixColumns and the key XORs.
// Keys travel with the data, so no expanded key is stored. We split the
// round because one stage per round left no margin at 360 MHz at the slow
// corner, most of the delay being in the table S-box.
module cw_aes_round #(
    parameter [7:0] RCON = 8'h01,
    parameter FINAL = 0,
    parameter SIDE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              round_in_valid,
    input  wire [     127:0] round_in_state,
    input  wire [     127:0] round_in_key,
    input  wire [SIDE_W-1:0] round_in_side,
    output reg               round_out_valid,
    output reg  [     127:0] round_out_state,
    output reg  [     127:0] round_out_key,
    output reg  [SIDE_W-1:0] round_out_side
);

  // Byte i of a block sits in bits 127-8i down to 120-8i, so byte 0 is the
  // first byte of FIPS-197 and row i % 4, column i / 4 of the state.
  wire [127:0] sub_state;
  wire [ 31:0] sub_word;
  wire [127:0] shift_state;
  reg  [127:0] mix_state;
  wire [127:0] next_key;

  function [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
  endfunction

  // SubBytes and SubWord
  genvar i;
  generate
    for (i = 0; i < 16; i = i + 1) begin : g_sub
      cw_aes_sbox u_sbox (
          .sbox_in (round_in_state[127-8*i-:8]),
          .sbox_out(sub_state[127-8*i-:8])
      );
    end
    for (i = 0; i < 4; i = i + 1) begin : g_sub_word
      cw_aes_sbox u_sbox (
          .sbox_in (round_in_key[31-8*((i+1)%4)-:8]),
          .sbox_out(sub_word[31-8*i-:8])
      );
    end
  endgenerate

  // middle register
  reg              mid_valid;
  reg [     127:0] mid_state;
  reg [     127:0] mid_key;
  reg [      31:0] mid_word;
  reg [SIDE_W-1:0] mid_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
    end else begin
      mid_valid <= round_in_valid;
    end
  end

  always @(posedge clk) begin
    mid_state <= sub_state;
    mid_key   <= round_in_key;
    mid_word  <= sub_word;
    mid_side  <= round_in_side;
  end

  // ShiftRows
  generate
    for (i = 0; i < 16; i = i + 1) begin : g_shift
      assign shift_state[127-8*i-:8] = mid_state[127-8*((i%4)+4*(((i/4)+(i%4))%4))-:8];
    end
  endgenerate

  // MixColumns
  integer column;
  reg [7:0] a0;
  reg [7:0] a1;
  reg [7:0] a2;
  reg [7:0] a3;
  always @(*) begin
    mix_state = shift_state;
    for (column = 0; column < 4; column = column + 1) begin
      a0 = shift_state[127-32*column-:8];
      a1 = shift_state[119-32*column-:8];
      a2 = shift_state[111-32*column-:8];
      a3 = shift_state[103-32*column-:8];
      mix_state[127-32*column-:8] = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
      mix_state[119-32*column-:8] = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
      mix_state[111-32*column-:8] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
      mix_state[103-32*column-:8] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
    end
  end

  // round key
  wire [31:0] word_temp = mid_word ^ {RCON, 24'd0};

  assign next_key[127:96] = mid_key[127:96] ^ word_temp;
  assign next_key[95:64] = mid_key[95:64] ^ mid_key[127:96] ^ word_temp;
  assign next_key[63:32] = mid_key[63:32] ^ mid_key[95:64] ^ mid_key[127:96] ^ word_temp;
  assign next_key[31:0] = mid_key[31:0] ^ mid_key[63:32] ^ mid_key[95:64] ^ mid_key[127:96] ^
      word_temp;

  // stage register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_out_valid <= 1'b0;
    end else begin
      round_out_valid <= mid_valid;
    end
  end

  always @(posedge clk) begin
    round_out_state <= (FINAL ? shift_state : mix_state) ^ next_key;
    round_out_key   <= next_key;
    round_out_side  <= mid_side;
  end

endmodule
