// Regroups 256-bit information words into 384-bit block columns, in code bit
// order (bit i of a column is code bit 384c + i). Three words make two columns,
// so we emit a column on the second and third word of each group. A codeword
// that ends on the first word of a group emits a zero-padded column at once;
// one that ends on the second word emits its 128-bit tail as a padded column in
// the next cycle, which is free because the next codeword's first word never
// completes a column.
module cw_enc_regroup (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rgp_in_valid,
    input  wire [255:0] rgp_in_bits,
    input  wire         rgp_in_last,
    output reg          rgp_col_valid_s1,
    output reg  [383:0] rgp_col_s1,
    output reg  [  5:0] rgp_col_index_s1,
    output reg          rgp_col_final_s1
);

  localparam [1:0] PHASE_FIRST = 2'd0;
  localparam [1:0] PHASE_SECOND = 2'd1;
  localparam [1:0] PHASE_THIRD = 2'd2;

  reg [  1:0] rgp_phase;
  reg [  5:0] rgp_col_count;
  reg         rgp_flush;
  reg [255:0] rgp_hold;

  reg         rgp_emit;
  reg         rgp_final;
  reg [383:0] rgp_col;

  // column forming
  always @(*) begin
    rgp_emit  = 1'b0;
    rgp_final = 1'b0;
    rgp_col   = {256'd0, rgp_hold[127:0]};
    if (rgp_flush) begin
      rgp_emit  = 1'b1;
      rgp_final = 1'b1;
    end else if (rgp_in_valid) begin
      case (rgp_phase)
        PHASE_SECOND: begin
          rgp_emit = 1'b1;
          rgp_col  = {rgp_in_bits[127:0], rgp_hold};
        end
        PHASE_THIRD: begin
          rgp_emit  = 1'b1;
          rgp_final = rgp_in_last;
          rgp_col   = {rgp_in_bits, rgp_hold[127:0]};
        end
        default: begin
          rgp_emit  = rgp_in_last;
          rgp_final = rgp_in_last;
          rgp_col   = {128'd0, rgp_in_bits};
        end
      endcase
    end
  end

  // group position and column count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgp_phase     <= PHASE_FIRST;
      rgp_col_count <= 6'd0;
      rgp_flush     <= 1'b0;
    end else begin
      rgp_flush <= 1'b0;
      if (rgp_flush) begin
        rgp_col_count <= 6'd0;
      end
      if (rgp_in_valid) begin
        case (rgp_phase)
          PHASE_SECOND: begin
            rgp_phase     <= rgp_in_last ? PHASE_FIRST : PHASE_THIRD;
            rgp_col_count <= rgp_col_count + 6'd1;
            rgp_flush     <= rgp_in_last;
          end
          PHASE_THIRD: begin
            rgp_phase     <= PHASE_FIRST;
            rgp_col_count <= rgp_in_last ? 6'd0 : rgp_col_count + 6'd1;
          end
          default: begin
            rgp_phase <= rgp_in_last ? PHASE_FIRST : PHASE_SECOND;
            if (rgp_in_last) begin
              rgp_col_count <= 6'd0;
            end
          end
        endcase
      end
    end
  end

  // bits waiting for the rest of their column
  always @(posedge clk) begin
    if (rgp_in_valid) begin
      if (rgp_phase == PHASE_SECOND) begin
        rgp_hold[127:0] <= rgp_in_bits[255:128];
      end else begin
        rgp_hold <= rgp_in_bits;
      end
    end
  end

  // column register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgp_col_valid_s1 <= 1'b0;
      rgp_col_index_s1 <= 6'd0;
      rgp_col_final_s1 <= 1'b0;
    end else begin
      rgp_col_valid_s1 <= rgp_emit;
      if (rgp_emit) begin
        rgp_col_index_s1 <= rgp_col_count;
        rgp_col_final_s1 <= rgp_final;
      end
    end
  end

  always @(posedge clk) begin
    if (rgp_emit) begin
      rgp_col_s1 <= rgp_col;
    end
  end

endmodule
