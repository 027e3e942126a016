// LDPC decoder widths, fixed-point format and register offsets
// Each module uses a subset of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// fixed point, one unit is half a natural-log LLR
localparam DEC_POST_W = 10;
localparam DEC_MAG_W = 6;
localparam DEC_MSG_W = 5;
localparam DEC_IDX_W = 5;
localparam [DEC_MAG_W-1:0] DEC_MAG_CLAMP = 6'd41;
localparam [DEC_POST_W-1:0] DEC_LLR_HARD = 10'd8;
localparam [DEC_POST_W-1:0] DEC_LLR_KNOWN = 10'd256;

// compressed check message: {min1, min2, idx} per check row
localparam DEC_CMSG_W = 2 * DEC_MSG_W + DEC_IDX_W;
localparam DEC_CMSG_IDX_LO = 0;
localparam DEC_CMSG_MIN2_LO = DEC_IDX_W;
localparam DEC_CMSG_MIN1_LO = DEC_IDX_W + DEC_MSG_W;

// iteration control
localparam DEC_MAX_ITER = 12;
localparam DEC_ITER_W = 4;
localparam [2:0] DEC_LAST_ROW = 3'd6;
localparam [2:0] DEC_CLEAN_ALL = 3'd7;

// buffers
localparam DEC_IN_SLOTS = 4;
localparam DEC_IN_PTR_W = 2;
localparam DEC_OUT_SLOTS = 4;
localparam DEC_OUT_PTR_W = 2;
localparam DEC_ORDER_DEPTH = 32;
localparam DEC_POS_W = 9;
localparam DEC_LEFT_W = 14;

// order queue entry kinds
localparam DEC_KIND_W = 2;
localparam [DEC_KIND_W-1:0] DEC_KIND_CODEWORD = 2'd0;
localparam [DEC_KIND_W-1:0] DEC_KIND_EMPTY = 2'd1;
localparam [DEC_KIND_W-1:0] DEC_KIND_DROPPED = 2'd2;

// registers (byte offsets inside unit 5)
localparam [19:0] DEC_REG_ID = 20'h00;
localparam [19:0] DEC_REG_STATUS = 20'h04;
localparam [19:0] DEC_REG_CONTROL = 20'h08;
localparam [19:0] DEC_REG_CODEWORDS = 20'h10;
localparam [19:0] DEC_REG_CORRECTED = 20'h14;
localparam [19:0] DEC_REG_UNCORRECTABLE = 20'h18;
localparam [19:0] DEC_REG_FORCED = 20'h1c;
localparam [19:0] DEC_REG_LOST = 20'h20;
localparam [19:0] DEC_REG_DROPPED = 20'h24;
localparam [19:0] DEC_REG_ITERATIONS = 20'h28;
localparam [19:0] DEC_REG_BUSY = 20'h2c;
localparam [19:0] DEC_REG_STALLS = 20'h30;
localparam [15:0] DEC_ID_VALUE = 16'hdec0;
/* verilator lint_on UNUSEDPARAM */
