// Upstream burst aligner numbers, registers and widths
/* verilator lint_off UNUSEDPARAM */

// registers (unit 4)
localparam [7:0] USA_REG_MISMATCH = 8'h00;
localparam [7:0] USA_REG_LATE_THRESHOLD = 8'h04;
localparam [7:0] USA_REG_MARGIN = 8'h08;
localparam [7:0] USA_REG_ALLOWANCE = 8'h0c;
localparam [7:0] USA_REG_FOUND = 8'h10;
localparam [7:0] USA_REG_LATE = 8'h14;
localparam [7:0] USA_REG_MISSING = 8'h18;
localparam [7:0] USA_REG_DISCOVERY = 8'h1c;
localparam [7:0] USA_REG_SHORT_LEAD = 8'h20;
localparam [7:0] USA_REG_CUT_SHORT = 8'h24;
localparam [7:0] USA_REG_WINDOW_TIMEOUT = 8'h28;
localparam [7:0] USA_REG_TIMED_OUT = 8'h2c;
localparam [7:0] USA_REG_CLOSED_CW = 8'h30;

// register widths and reset values
localparam USA_MISMATCH_W = 7;
localparam USA_LATE_THR_W = 16;
localparam USA_MARGIN_W = 10;
localparam USA_ALLOWANCE_W = 10;
localparam USA_COUNTER_W = 32;
localparam USA_TIMEOUT_W = 10;
localparam [USA_MISMATCH_W-1:0] USA_MISMATCH_RESET = 7'd8;
localparam [USA_LATE_THR_W-1:0] USA_LATE_THR_RESET = 16'd64;
localparam [USA_MARGIN_W-1:0] USA_MARGIN_RESET = 10'd32;
localparam [USA_ALLOWANCE_W-1:0] USA_ALLOWANCE_RESET = 10'd16;
localparam [USA_TIMEOUT_W-1:0] USA_TIMEOUT_RESET = 10'd64;

// line and window arithmetic
localparam USA_BITS_W = 24;
localparam USA_WORD_IDX_W = 17;
localparam USA_SHIFT_W = 8;
localparam USA_SEARCH_SPAN = 160;
localparam USA_PARTS = 4;
localparam USA_PART_BITS = 16;
localparam USA_PART_W = 5;
localparam USA_COUNT_W = 7;
localparam USA_FIRST_LOW = 63;
localparam USA_DELIM_SKEW = 63;
localparam [USA_BITS_W-1:0] USA_WORD_BITS = 24'd160;
localparam [USA_BITS_W-1:0] USA_BITS_25G = 24'd40;
localparam [USA_BITS_W-1:0] USA_BITS_10G = 24'd16;
localparam [1:0] USA_DELIM_UNITS_25G = 2'd2;
localparam [2:0] USA_DELIM_UNITS_10G = 3'd4;

// constant reciprocals: ceil(x / 5) and ceil(x / 20) for x below 2^20 + 32
localparam [19:0] USA_RECIP_5 = 20'd838861;
localparam USA_RECIP_5_SHIFT = 22;
localparam USA_RECIP_20_SHIFT = 24;

// discovery response: one 368-byte codeword of 32 information bytes
localparam [19:0] USA_DR_CODED_BYTES = 20'd368;
localparam [USA_BITS_W-1:0] USA_DR_OUT_BITS = 24'd3040;
localparam [USA_WORD_IDX_W-1:0] USA_DR_WORDS = 17'd19;
localparam USA_DR_GUARD_INDEX = 32;

// codeword cutting
localparam [19:0] USA_CW_BYTES = 20'd2160;
localparam [14:0] USA_CW_BITS = 15'd17280;
localparam [10:0] USA_INFO_FULL = 11'd1824;
localparam [10:0] USA_PARITY = 11'd336;
// codewords in a burst: floor((L + 2,159) / 16) times the reciprocal of 135,
// exact for every 20-bit L
localparam [20:0] USA_CW_ROUND = 21'd2159;
localparam [14:0] USA_RECIP_135 = 15'd31069;
localparam USA_RECIP_135_SHIFT = 22;
// codeword stream queue behind the cutter
localparam USA_QUEUE_DEPTH = 4;
localparam USA_QUEUE_COUNT_W = 3;
// waiting items at which a burst just found goes as a rest token, reached
// only when the receiver breaks the close rule
localparam USA_CROWDED = 4;

// time base: ticks of 1/125 cycle, so a unit is 72 ticks
localparam [15:0] USA_FRAME_CYCLES = 16'd45000;
localparam [24:0] USA_TICKS_PER_FRAME = 25'd5625000;
localparam [24:0] USA_TICKS_PER_CYCLE = 25'd125;
// 2,000 cycles of lead at the receiver port, checked three cycles ahead of it
localparam [24:0] USA_LEAD_TICKS = 25'd250375;
localparam [16:0] USA_UNITS_PER_FRAME = 17'd78125;

// window command: quiet, frame, start, length, rate
localparam USA_CMD_W = 1 + CW_FRAME_W + CW_UNIT_W + CW_WIN_LEN_W + 1;

// pending window FIFO
localparam USA_PEND_DEPTH = 64;
localparam USA_PEND_COUNT_W = 7;

// window context, packed {seq, frame, start, length, onu, quiet, expected,
// window bits, output bits}; expected is signed, because a clipped window
// can open after the nominal delimiter position
localparam USA_CTX_OUT_LO = 0;
localparam USA_CTX_WBITS_LO = 24;
localparam USA_CTX_EXP_LO = 48;
localparam USA_CTX_EXP_W = 24;
localparam USA_CTX_QUIET = 72;
localparam USA_CTX_ONU_LO = 73;
localparam USA_CTX_LEN_LO = 81;
localparam USA_CTX_START_LO = 101;
localparam USA_CTX_FRAME_LO = 118;
localparam USA_CTX_FRAME_W = 24;
localparam USA_CTX_SEQ_LO = 142;
localparam USA_CTX_W = 158;

// window clipping: frames of line time between the previous window's end and
// a window's nominal start (at most 4), as units and as bits at either rate,
// the bit values taken modulo 2^24 like every window bit count
localparam USA_CLIP_FRAME_W = 3;
localparam USA_END_REL_W = 19;
localparam [USA_END_REL_W-1:0] USA_UNITS_2_FRAMES = 19'd156250;
localparam [USA_END_REL_W-1:0] USA_UNITS_3_FRAMES = 19'd234375;
localparam [USA_END_REL_W-1:0] USA_UNITS_4_FRAMES = 19'd312500;
// lines past the previous window's end after which it is forgotten
localparam [USA_CTX_FRAME_W-1:0] USA_END_AGE_FRAMES = 24'd8;

/* verilator lint_on UNUSEDPARAM */
