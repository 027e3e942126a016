// Parity accumulation for the LDPC encoder. Each information block column is
// rotated once per base-matrix row by that row's shift and XORed into the
// row's 384-bit syndrome, the rotation split over two stages (shift bits 3:0,
// then 8:4). After a codeword's final column the syndromes give the parity
// blocks by the dual-diagonal back-substitution, valid for one cycle on
// acc_parity_valid while the next codeword's first column may already be
// accumulating.
module cw_enc_accum (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          acc_col_valid_s1,
    input  wire [ 383:0] acc_col_s1,
    input  wire [   5:0] acc_col_index_s1,
    input  wire          acc_col_final_s1,
    output reg           acc_parity_valid,
    output wire [2687:0] acc_parity
);

  `include "cw_ldpc_table.vh"

  localparam LO_W = 4;
  localparam HI_W = LDPC_SHIFT_W - LO_W;
  localparam HI_STEP = 1 << LO_W;
  localparam TABLE_SIZE = 1 << LDPC_COL_W;

  reg [LDPC_ROWS*LDPC_Z-1:0] acc_rot_s2;
  reg [LDPC_ROWS*HI_W-1:0] acc_hi_s2;
  reg [LDPC_ROWS-1:0] acc_present_s2;
  reg acc_valid_s2;
  reg acc_first_s2;
  reg acc_final_s2;
  reg [LDPC_ROWS*LDPC_Z-1:0] acc_lam;

  wire [LDPC_ROWS*LDPC_Z-1:0] acc_rot_lo;
  wire [LDPC_ROWS*LDPC_Z-1:0] acc_rot_hi;
  wire [LDPC_ROWS*LDPC_SHIFT_W-1:0] acc_shift;
  wire [LDPC_ROWS-1:0] acc_present;

  genvar r;
  generate
    for (r = 0; r < LDPC_ROWS; r = r + 1) begin : g_row

      // shift and presence of (row, column); indexes past the information
      // columns never occur and read as empty
      wire [LDPC_SHIFT_W-1:0] row_shift_table[0:TABLE_SIZE-1];
      wire [TABLE_SIZE-1:0] row_present_table;
      genvar c;
      for (c = 0; c < TABLE_SIZE; c = c + 1) begin : g_col
        if (c < LDPC_INFO_COLS) begin : g_info
          assign row_shift_table[c]   = LDPC_INFO_SHIFT[(c*LDPC_ROWS+r)*LDPC_SHIFT_W+:LDPC_SHIFT_W];
          assign row_present_table[c] = LDPC_INFO_MASK[c*LDPC_ROWS+r];
        end else begin : g_none
          assign row_shift_table[c]   = {LDPC_SHIFT_W{1'b0}};
          assign row_present_table[c] = 1'b0;
        end
      end
      assign acc_shift[r*LDPC_SHIFT_W+:LDPC_SHIFT_W] = row_shift_table[acc_col_index_s1];
      assign acc_present[r] = row_present_table[acc_col_index_s1];

      // first rotation stage
      cw_enc_rotate #(
          .WIDTH   (LDPC_Z),
          .AMOUNT_W(LO_W),
          .STEP    (1)
      ) u_rot_lo (
          .rot_in    (acc_col_s1),
          .rot_amount(acc_shift[r*LDPC_SHIFT_W+:LO_W]),
          .rot_out   (acc_rot_lo[r*LDPC_Z+:LDPC_Z])
      );

      // second rotation stage
      cw_enc_rotate #(
          .WIDTH   (LDPC_Z),
          .AMOUNT_W(HI_W),
          .STEP    (HI_STEP)
      ) u_rot_hi (
          .rot_in    (acc_rot_s2[r*LDPC_Z+:LDPC_Z]),
          .rot_amount(acc_hi_s2[r*HI_W+:HI_W]),
          .rot_out   (acc_rot_hi[r*LDPC_Z+:LDPC_Z])
      );
    end
  endgenerate

  // stage 1 to 2 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s2   <= 1'b0;
      acc_first_s2   <= 1'b0;
      acc_final_s2   <= 1'b0;
      acc_present_s2 <= {LDPC_ROWS{1'b0}};
    end else begin
      acc_valid_s2 <= acc_col_valid_s1;
      if (acc_col_valid_s1) begin
        acc_first_s2   <= (acc_col_index_s1 == 6'd0);
        acc_final_s2   <= acc_col_final_s1;
        acc_present_s2 <= acc_present;
      end
    end
  end

  integer row;

  // stage 1 to 2 data
  always @(posedge clk) begin
    if (acc_col_valid_s1) begin
      acc_rot_s2 <= acc_rot_lo;
      for (row = 0; row < LDPC_ROWS; row = row + 1) begin
        acc_hi_s2[row*HI_W+:HI_W] <= acc_shift[row*LDPC_SHIFT_W+LO_W+:HI_W];
      end
    end
  end

  // row syndromes
  always @(posedge clk) begin
    if (acc_valid_s2) begin
      for (row = 0; row < LDPC_ROWS; row = row + 1) begin
        acc_lam[row*LDPC_Z+:LDPC_Z] <=
            (acc_first_s2 ? {LDPC_Z{1'b0}} : acc_lam[row*LDPC_Z+:LDPC_Z]) ^
            (acc_present_s2[row] ? acc_rot_hi[row*LDPC_Z+:LDPC_Z] : {LDPC_Z{1'b0}});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_parity_valid <= 1'b0;
    end else begin
      acc_parity_valid <= acc_valid_s2 && acc_final_s2;
    end
  end

  // back-substitution
  wire [LDPC_Z-1:0] acc_p0;
  wire [LDPC_Z-1:0] acc_p0_edge;
  wire [LDPC_Z-1:0] acc_p[0:LDPC_ROWS-1];

  assign acc_p0 = acc_lam[0*LDPC_Z+:LDPC_Z] ^ acc_lam[1*LDPC_Z+:LDPC_Z] ^
      acc_lam[2*LDPC_Z+:LDPC_Z] ^ acc_lam[3*LDPC_Z+:LDPC_Z] ^ acc_lam[4*LDPC_Z+:LDPC_Z] ^
      acc_lam[5*LDPC_Z+:LDPC_Z] ^ acc_lam[6*LDPC_Z+:LDPC_Z];
  assign acc_p0_edge = {acc_p0[LDPC_PAR0_SHIFT_EDGE-1:0], acc_p0[LDPC_Z-1:LDPC_PAR0_SHIFT_EDGE]};
  assign acc_p[0] = acc_p0;
  assign acc_p[1] = acc_lam[0+:LDPC_Z] ^ acc_p0_edge;

  genvar j;
  generate
    for (j = 2; j < LDPC_ROWS; j = j + 1) begin : g_par
      if (j - 1 == LDPC_PAR0_MID_ROW) begin : g_mid
        assign acc_p[j] = acc_lam[(j-1)*LDPC_Z+:LDPC_Z] ^ acc_p[j-1] ^ acc_p0;
      end else begin : g_chain
        assign acc_p[j] = acc_lam[(j-1)*LDPC_Z+:LDPC_Z] ^ acc_p[j-1];
      end
    end
    for (j = 0; j < LDPC_ROWS; j = j + 1) begin : g_out
      assign acc_parity[j*LDPC_Z+:LDPC_Z] = acc_p[j];
    end
  endgenerate

endmodule
