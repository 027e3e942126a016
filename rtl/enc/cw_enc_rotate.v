// Barrel rotator, out[i] = in[(i + amount * STEP) mod WIDTH]
module cw_enc_rotate #(
    parameter WIDTH    = 384,
    parameter AMOUNT_W = 4,
    parameter STEP     = 1
) (
    input  wire [   WIDTH-1:0] rot_in,
    input  wire [AMOUNT_W-1:0] rot_amount,
    output wire [   WIDTH-1:0] rot_out
);

  wire [WIDTH-1:0] rot_level[0:AMOUNT_W];

  assign rot_level[0] = rot_in;

  // one mux level per amount bit
  genvar k;
  generate
    for (k = 0; k < AMOUNT_W; k = k + 1) begin : g_level
      localparam integer DIST = STEP << k;
      wire [WIDTH-1:0] rot_moved = {rot_level[k][DIST-1:0], rot_level[k][WIDTH-1:DIST]};
      assign rot_level[k+1] = rot_amount[k] ? rot_moved : rot_level[k];
    end
  endgenerate

  assign rot_out = rot_level[AMOUNT_W];

endmodule
