// AES unit: pipeline shape, counter block fields and register offsets
/* verilator lint_off UNUSEDPARAM */

// pipeline: one stage for the initial key XOR, then two per round
localparam AES_PIPE_LATENCY = 21;

// counter block
localparam AES_BLOCK_W = 128;
localparam AES_CTR_START_W = 17;
localparam AES_CTR_RESERVED_W = 27;
localparam AES_CTR_INDEX_W = 32;

// round constants of rounds 1 to 10, round 1 in the low byte
localparam [79:0] AES_RCON = 80'h36_1b_80_40_20_10_08_04_02_01;

// key table: latency from a read request to the registered key
localparam AES_KEY_LATENCY = 2;

// upstream descriptor table and lane FIFO
localparam AES_DESC_DEPTH = 128;
localparam AES_DESC_INDEX_W = 7;
localparam AES_US_FIFO_DEPTH = 48;
localparam AES_US_HOLD_LEVEL = 44;

// downstream word FIFO
localparam AES_DS_FIFO_DEPTH = 32;

// lock: frame syncs from a switch until the old slot is writable, less Teqd
localparam AES_LOCK_EXTRA = 3;
localparam AES_LOCK_W = 3;

// register map (byte offsets inside unit 10)
localparam [19:0] AES_REG_KEY0 = 20'h00000;
localparam [19:0] AES_REG_KEY1 = 20'h00004;
localparam [19:0] AES_REG_KEY2 = 20'h00008;
localparam [19:0] AES_REG_KEY3 = 20'h0000c;
localparam [19:0] AES_REG_KEY_WRITE = 20'h00010;
localparam [19:0] AES_REG_SWITCH_FRAME = 20'h00014;
localparam [19:0] AES_REG_SWITCH_ARM = 20'h00018;
localparam [19:0] AES_REG_CONTROL = 20'h0001c;
localparam [19:0] AES_REG_STATUS = 20'h00020;
localparam [19:0] AES_REG_US_UNMATCHED = 20'h00024;
localparam [7:0] AES_WIN_ONU_STATE = 8'h01;
/* verilator lint_on UNUSEDPARAM */
