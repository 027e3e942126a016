// HEC generator: appends the CRC-13 of the 51 field bits
module cw_hec_gen (
    input  wire [50:0] hec_fields,
    output wire [63:0] hec_struct
);

  `include "cw_formats.vh"

  function [CW_HEC_W-1:0] hec_crc;
    input [50:0] fields;
    integer bit_index;
    reg feedback;
    reg [CW_HEC_W-1:0] crc;
    begin
      crc = {CW_HEC_W{1'b0}};
      for (bit_index = 50; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback = crc[CW_HEC_W-1] ^ fields[bit_index];
        crc = {crc[CW_HEC_W-2:0], 1'b0} ^ (feedback ? CW_HEC_POLY : {CW_HEC_W{1'b0}});
      end
      hec_crc = crc;
    end
  endfunction

  assign hec_struct = {hec_fields, hec_crc(hec_fields)};

endmodule
