// Clearwater-OLT numbers shared by every unit
// Each module uses a subset of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// clock and frame
localparam CW_FRAME_CYCLES = 45000;
localparam CW_FRAME_CNT_W = 51;
localparam CW_FRAME_W = 16;

// generic stream widths
localparam CW_WORD_W = 256;
localparam CW_WORD_BYTES = 32;
localparam CW_BYTE_CNT_W = 6;
localparam CW_LANE_COUNT = 4;
localparam CW_BLOCK_COUNT = 2;

// identifier widths (sized for the largest build)
localparam CW_ONU_W = 8;
localparam CW_ALLOC_W = 12;
localparam CW_PORT_W = 12;
localparam CW_SEQ_W = 16;
localparam CW_ALLOC_DISCOVERY = 12'hfff;
localparam CW_ONU_BROADCAST = 8'hff;

// LDPC code
localparam CW_CW_BYTES = 2160;
localparam CW_INFO_BYTES = 1824;
localparam CW_PARITY_BYTES = 336;
localparam CW_INFO_WORDS = 57;
localparam CW_PARITY_WORDS = 11;
localparam CW_MIN_INFO_BYTES = 8;
localparam CW_MIN_CW_BYTES = 344;
localparam CW_INFO_LEN_W = 11;

// downstream PHY and TC frame
localparam CW_PHY_FRAME_BYTES = 781250;
localparam CW_PSBD_BYTES = 34;
localparam CW_TC_FRAME_BYTES = 659584;
localparam CW_TC_FRAME_WORDS = 20612;
localparam CW_TC_FULL_CWS = 361;
localparam CW_SHORT_INFO_BYTES = 1120;
localparam CW_SHORT_INFO_WORDS = 35;
localparam CW_SER_W = 160;
localparam CW_SER_BYTES = 20;
localparam CW_HDR_BYTES = 8;
localparam CW_MSG_BYTES = 48;
localparam CW_FRAME_MAX_BYTES = 9600;
localparam CW_FRAME_MIN_BYTES = 64;
localparam CW_FRAME_LEN_W = 14;

// scrambler x^58 + x^39 + 1
localparam CW_SCR_W = 58;
localparam CW_SCR_TAP = 38;

// upstream line
localparam CW_US_UNITS_PER_FRAME = 78125;
localparam CW_UNIT_W = 17;
localparam CW_WIN_LEN_W = 18;
localparam CW_CODED_LEN_W = 20;
localparam CW_US_BYTES_PER_UNIT_10G = 2;
localparam CW_US_BYTES_PER_UNIT_25G = 5;
localparam CW_US_UNITS_PER_WORD_10G = 10;
localparam CW_US_UNITS_PER_WORD_25G = 4;
localparam CW_RATE_10G = 1'b0;
localparam CW_RATE_25G = 1'b1;
localparam CW_RX_SAMPLES = 160;
localparam CW_SAMPLE_W = 4;
localparam CW_RX_W = 640;
localparam CW_DELIM_W = 64;
localparam [63:0] CW_DELIM_DATA = 64'h39b8_f4a7_0554_fad0;
localparam [63:0] CW_DELIM_DISCOVERY = 64'h6bb4_d3fd_23b0_2845;
localparam [7:0] CW_PREAMBLE_BYTE = 8'haa;
localparam [79:0] CW_PSYNC = 80'h5a3c_f0e1_96c3_0f87_a55a;
localparam CW_PSYNC_BYTES = 10;
localparam [6:0] CW_SCR_DS_FILL = 7'h7f;
localparam [16:0] CW_SCR_US_FILL = 17'h1ffff;
localparam CW_OFFSET_W = 16;

// reset and initialization
localparam CW_INIT_CYCLES_MAX = 8320;

// register port
localparam CW_APB_ADDR_W = 24;
localparam CW_CFG_ADDR_W = 20;
localparam CW_UNIT_SEL_W = 4;
localparam CW_REG_W = 32;
localparam CW_CFG_TIMEOUT = 16;

// register unit numbers (PADDR[23:20])
localparam CW_UNIT_GLOBAL = 4'd0;
localparam CW_UNIT_DSQ = 4'd1;
localparam CW_UNIT_DSF = 4'd2;
localparam CW_UNIT_ENC = 4'd3;
localparam CW_UNIT_USA = 4'd4;
localparam CW_UNIT_DEC = 4'd5;
localparam CW_UNIT_USD = 4'd6;
localparam CW_UNIT_BWA = 4'd7;
localparam CW_UNIT_RNG = 4'd8;
localparam CW_UNIT_MSG = 4'd9;
localparam CW_UNIT_AES = 4'd10;
localparam CW_UNIT_STAT = 4'd11;
/* verilator lint_on UNUSEDPARAM */
