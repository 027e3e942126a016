// Framer-local numbers and state encodings
/* verilator lint_off UNUSEDPARAM */

// TC frame in 8-byte lanes
localparam DSF_LANE_W = 64;
localparam DSF_TC_LANES = 82448;
localparam DSF_TC_LANE_CNT_W = 17;
localparam DSF_LANE_IDX_W = 2;
localparam DSF_CHUNK_CNT_W = 3;
localparam DSF_MAP_CNT_W = 13;
localparam DSF_MSG_CNT_W = 8;

// builder item states
localparam DSF_ST_W = 3;
localparam [DSF_ST_W-1:0] DSF_ST_START = 3'd0;
localparam [DSF_ST_W-1:0] DSF_ST_MAP = 3'd1;
localparam [DSF_ST_W-1:0] DSF_ST_MSG = 3'd2;
localparam [DSF_ST_W-1:0] DSF_ST_ITEM = 3'd3;
localparam [DSF_ST_W-1:0] DSF_ST_DATA = 3'd4;

// chunk kinds between issue and format
localparam DSF_KIND_W = 2;
localparam [DSF_KIND_W-1:0] DSF_KIND_HDR = 2'd0;
localparam [DSF_KIND_W-1:0] DSF_KIND_MAP = 2'd1;
localparam [DSF_KIND_W-1:0] DSF_KIND_DATA = 2'd2;

// builder output FIFO
localparam DSF_OUT_DEPTH = 4;
localparam DSF_OUT_CNT_W = 3;

// PHY: PSBd pieces, gearbox and output FIFO
localparam DSF_PSBD_W = 272;
localparam DSF_PSBD_A_BYTES = 32;
localparam DSF_PSBD_B_BYTES = 2;
localparam DSF_GEAR_BYTES = 52;
localparam DSF_GEAR_W = 416;
localparam DSF_GEAR_CNT_W = 6;
localparam DSF_GEAR_ROOM = 20;
localparam DSF_PHASE_W = 2;
localparam [DSF_PHASE_W-1:0] DSF_PHASE_PSBD_A = 2'd0;
localparam [DSF_PHASE_W-1:0] DSF_PHASE_PSBD_B = 2'd1;
localparam [DSF_PHASE_W-1:0] DSF_PHASE_DATA = 2'd2;

// register offsets (unit 2)
localparam [19:0] DSF_REG_PON_ID = 20'h00000;
localparam [19:0] DSF_REG_PROFILE = 20'h00004;
localparam [19:0] DSF_REG_FRAMES = 20'h00008;
localparam [19:0] DSF_REG_IDLE_BYTES = 20'h0000c;
localparam [19:0] DSF_REG_STATUS = 20'h00010;
/* verilator lint_on UNUSEDPARAM */
