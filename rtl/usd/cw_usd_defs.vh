// Upstream deframer: event kinds, states, fields and register offsets
/* verilator lint_off UNUSEDPARAM */

// lane tokens from the word splitter
localparam [1:0] USD_TOK_DATA = 2'd0;
localparam [1:0] USD_TOK_LOST = 2'd1;
localparam [1:0] USD_TOK_EMPTY = 2'd2;
localparam [1:0] USD_TOK_DROP = 2'd3;

// structure being parsed in a burst
localparam [2:0] USD_ITEM_BH = 3'd0;
localparam [2:0] USD_ITEM_MSG = 3'd1;
localparam [2:0] USD_ITEM_AH = 3'd2;
localparam [2:0] USD_ITEM_PAY = 3'd3;
localparam [2:0] USD_ITEM_PAD = 3'd4;

// encapsulation state inside an allocation
localparam [1:0] USD_ENC_HDR = 2'd0;
localparam [1:0] USD_ENC_FRAG = 2'd1;
localparam [1:0] USD_ENC_IDLE = 2'd2;

// parser modes
localparam [1:0] USD_MODE_RUN = 2'd0;
localparam [1:0] USD_MODE_DRAIN = 2'd1;
localparam [1:0] USD_MODE_DISCARD = 2'd2;

// reassembly events
localparam [2:0] USD_EV_NONE = 3'd0;
localparam [2:0] USD_EV_HDR = 3'd1;
localparam [2:0] USD_EV_DATA = 3'd2;
localparam [2:0] USD_EV_CUT = 3'd3;
localparam [2:0] USD_EV_SWEEP = 3'd4;
localparam [2:0] USD_EV_READ = 3'd5;

localparam USD_LOSS_W = 16;
localparam USD_SKIP_W = 32;
localparam USD_LANE_CNT_W = 17;
localparam USD_AGE_W = 4;
localparam USD_FRAME_NUM_W = 8;
localparam [USD_AGE_W-1:0] USD_AGE_DEFAULT = 4'd8;
localparam USD_CNT_W = 32;
localparam USD_PCNT_W = 16;
localparam USD_MSG_BEATS = 6;
localparam USD_LANES_PER_CELL = 8;
localparam USD_SWEEP_GAP = 8;
localparam USD_SWEEP_FORCE = 128;

// walk state that the step over lost lanes reads and replaces (five lane
// counts, an allocation ID, the item, the encapsulation state and six flags)
localparam USD_STEP_W = 5 * USD_LANE_CNT_W + CW_ALLOC_W + 3 + 2 + 6;

// register map (byte offsets inside unit 6)
localparam [19:0] USD_REG_AGE_LIMIT = 20'h00000;
localparam [19:0] USD_REG_FREE_CELLS = 20'h00004;
localparam [19:0] USD_REG_BURSTS = 20'h00008;
localparam [19:0] USD_REG_BH_BAD = 20'h0000c;
localparam [19:0] USD_REG_HEC_CORRECTED = 20'h00010;
localparam [19:0] USD_REG_MSG_SENT = 20'h00014;
localparam [19:0] USD_REG_MSG_DISCARDED = 20'h00018;
localparam [19:0] USD_REG_CW_UNMATCHED = 20'h0001c;
localparam [19:0] USD_REG_AH_BAD = 20'h00020;
localparam [19:0] USD_REG_RPT_SUPPRESSED = 20'h00024;
localparam [19:0] USD_REG_EH_BAD = 20'h00028;
localparam [3:0] USD_WIN_PORT = 4'h1;
localparam [3:0] USD_WIN_ALLOC = 4'h2;
/* verilator lint_on UNUSEDPARAM */
