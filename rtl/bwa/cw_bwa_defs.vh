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

// entries of the merged stream to the publisher: a schedule entry in bits
// 56:0, flags above it, and the demand write-back of a dynamic allocation
localparam BWA_E_W = 110;
localparam BWA_E_DYN = 57;
localparam BWA_E_QUIET = 58;
localparam BWA_E_RANGING = 59;
localparam BWA_E_MSG = 60;
localparam BWA_E_DEMAND_LO = 61;
localparam BWA_E_CREDIT_LO = 85;
localparam BWA_E_END = 101;
localparam BWA_E_AGE_LO = 102;

// dynamic burst list: {overhead, quiet, ranging, msg, count, words, rate, onu, start}
localparam BWA_D_W = 70;
localparam BWA_D_START_LO = 0;
localparam BWA_D_ONU_LO = 17;
localparam BWA_D_RATE = 25;
localparam BWA_D_WORDS_LO = 26;
localparam BWA_D_COUNT_LO = 43;
localparam BWA_D_COUNT_W = 12;
localparam BWA_D_MSG = 55;
localparam BWA_D_RANGING = 56;
localparam BWA_D_QUIET = 57;
localparam BWA_D_OVH_LO = 58;

// dynamic grant list: {age, credit, demand, size, alloc}
localparam BWA_G_W = 77;
localparam BWA_G_ALLOC_LO = 0;
localparam BWA_G_SIZE_LO = 12;
localparam BWA_G_DEMAND_LO = 29;
localparam BWA_G_CREDIT_LO = 53;
localparam BWA_G_AGE_LO = 69;

// demand table entry: {poll count, age, credit, demand}
localparam BWA_M_W = 64;
localparam BWA_M_DEMAND_LO = 0;
localparam BWA_M_CREDIT_LO = 24;
localparam BWA_M_AGE_LO = 40;
localparam BWA_M_POLL_LO = 48;
localparam BWA_M_SPARE_LO = 56;

// registers of the non-fixed classes
localparam [19:0] BWA_REG_QUANTUM = 20'h00020;
localparam [19:0] BWA_REG_AGEING = 20'h00024;
localparam [19:0] BWA_REG_QUIET = 20'h00028;
localparam [19:0] BWA_REG_QUIET_START = 20'h0002c;
localparam [19:0] BWA_REG_DYNAMIC = 20'h00030;
localparam [19:0] BWA_REG_RANGE_OVERHEAD = 20'h00034;
localparam [19:0] BWA_REG_STALE_REPORTS = 20'h00038;

// ranging bursts leave room for a guard, preamble and delimiter of this many
// units until software sets the register
localparam [11:0] BWA_RANGE_OVERHEAD_RESET = 12'd64;

// quiet windows and ranging bursts
localparam [17:0] BWA_QUIET_MAX = 18'd156250;
localparam [17:0] BWA_FRAME_UNITS = 18'd78125;
localparam [11:0] BWA_QUIET_ALLOC = 12'hfff;
localparam [7:0] BWA_QUIET_ONU = 8'hff;
localparam [17:0] BWA_RANGING_UNITS_10G = 18'd172;
localparam [17:0] BWA_RANGING_UNITS_25G = 18'd69;

// burst sizing
localparam BWA_WORDS_W = 17;
localparam [BWA_WORDS_W-1:0] BWA_WORDS_MAX = 17'h1ffff;
localparam [BWA_WORDS_W-1:0] BWA_MSG_WORDS = 17'd6;
localparam BWA_CW_WORDS = 228;
localparam BWA_MAX_BURSTS = 8;

// The map is built within this many cycles of the frame sync.
localparam [15:0] BWA_DEADLINE = 16'd36000;

/* verilator lint_on UNUSEDPARAM */
