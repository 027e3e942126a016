// Allocator registers, table fields and constants
// Each module uses a subset of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// register offsets, byte address inside the unit
localparam [19:0] BWA_REG_COMMIT = 20'h00000;
localparam [19:0] BWA_REG_STATUS = 20'h00004;
localparam [19:0] BWA_REG_MAP_CYCLES = 20'h00008;
localparam [19:0] BWA_REG_MISSES = 20'h0000c;
localparam [19:0] BWA_REG_STRUCTURES = 20'h00010;
localparam [19:0] BWA_REG_BURSTS = 20'h00014;
localparam [19:0] BWA_REG_CHECK_CYCLES = 20'h00018;

// table windows, selected by address bits 19:16
localparam [3:0] BWA_WIN_REGS = 4'h0;
localparam [3:0] BWA_WIN_ALLOC = 4'h1;
localparam [3:0] BWA_WIN_ONU = 4'h3;
localparam [3:0] BWA_WIN_REPORT = 4'h4;

// STATUS bits
localparam BWA_ST_BANK = 0;
localparam BWA_ST_PENDING = 1;
localparam BWA_ST_REFUSED = 2;
localparam BWA_ST_PLACEMENT = 3;
localparam BWA_ST_TOO_MANY = 4;
localparam BWA_ST_FALLBACK = 5;

// allocation entry word 0, as stored: {enable, class, bursts - 1, onu}
localparam BWA_A0_W = 14;
localparam BWA_A0_ONU_LO = 0;
localparam BWA_A0_KM1_LO = 8;
localparam BWA_A0_CLASS_LO = 11;
localparam BWA_A0_EN = 13;
localparam BWA_SIZE_W = 17;
localparam BWA_RATES_W = 32;
localparam BWA_WEIGHT_W = 8;

// allocation classes
localparam [1:0] BWA_CLASS_FIXED = 2'd0;
localparam [1:0] BWA_CLASS_ASSURED = 2'd1;
localparam [1:0] BWA_CLASS_NON_ASSURED = 2'd2;
localparam [1:0] BWA_CLASS_BEST_EFFORT = 2'd3;

// ONU profile, as stored: {enable, rate, period, overhead}
localparam BWA_P_W = 22;
localparam BWA_P_OVH_LO = 0;
localparam BWA_P_OVH_W = 12;
localparam BWA_P_PERIOD_LO = 12;
localparam BWA_P_RATE = 20;
localparam BWA_P_EN = 21;

// schedule entry, {kind, fields}: burst {overhead, first, words, rate, onu, start}
// or allocation {size, alloc}
localparam BWA_S_W = 57;
localparam BWA_S_KIND = 56;
localparam BWA_S_START_LO = 0;
localparam BWA_S_ONU_LO = 17;
localparam BWA_S_RATE = 25;
localparam BWA_S_WORDS_LO = 26;
localparam BWA_S_FIRST = 43;
localparam BWA_S_OVH_LO = 44;
localparam BWA_S_ALLOC_LO = 0;
localparam BWA_S_SIZE_LO = 12;

// burst sizing
localparam BWA_WORDS_W = 17;
localparam [BWA_WORDS_W-1:0] BWA_WORDS_MAX = 17'h1ffff;
localparam [BWA_WORDS_W-1:0] BWA_MSG_WORDS = 17'd6;
localparam BWA_CW_WORDS = 228;
localparam BWA_MAX_BURSTS = 8;

// The map is built within this many cycles of the frame sync.
localparam [15:0] BWA_DEADLINE = 16'd36000;

/* verilator lint_on UNUSEDPARAM */
