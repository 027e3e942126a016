// HEC check with single-bit correction. The syndrome of a one-bit error at
// position p is x^p mod g(x), which is distinct for all 64 positions since
// g(x) is primitive; any other nonzero syndrome is uncorrectable.
module cw_hec_check (
    input  wire [63:0] hec_in,
    output wire [63:0] hec_out,
    output wire        hec_ok,
    output wire        hec_corrected,
    output wire        hec_bad
);

  `include "cw_formats.vh"

  function [CW_HEC_W-1:0] hec_syndrome;
    input [63:0] word;
    integer bit_index;
    reg feedback;
    reg [CW_HEC_W-1:0] crc;
    begin
      crc = {CW_HEC_W{1'b0}};
      for (bit_index = 63; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback = crc[CW_HEC_W-1];
        crc = {crc[CW_HEC_W-2:0], word[bit_index]} ^ (feedback ? CW_HEC_POLY : {CW_HEC_W{1'b0}});
      end
      hec_syndrome = crc;
    end
  endfunction

  // syndrome of a lone error at each bit position
  function [CW_HEC_W-1:0] hec_position_syndrome;
    input integer position;
    begin
      hec_position_syndrome = hec_syndrome(64'd1 << position);
    end
  endfunction

  wire [CW_HEC_W-1:0] hec_syn;
  reg  [        63:0] hec_flip;
  integer position;

  assign hec_syn = hec_syndrome(hec_in);

  always @(*) begin
    for (position = 0; position < 64; position = position + 1) begin
      hec_flip[position] = (hec_syn == hec_position_syndrome(position));
    end
  end

  assign hec_ok = (hec_syn == {CW_HEC_W{1'b0}});
  assign hec_corrected = |hec_flip;
  assign hec_bad = !hec_ok && !hec_corrected;
  assign hec_out = hec_in ^ hec_flip;

endmodule
