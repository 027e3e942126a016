// Encoder register offsets
localparam [19:0] ENC_REG_CODEWORDS_LO = 20'h00000;
localparam [19:0] ENC_REG_CODEWORDS_HI = 20'h00004;
localparam [19:0] ENC_REG_SHORTENED_LO = 20'h00008;
localparam [19:0] ENC_REG_SHORTENED_HI = 20'h0000C;
localparam ENC_COUNT_W = 64;
