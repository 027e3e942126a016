// Field positions of the 8-byte structures, tags and sideband words.
// Each module uses a subset of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */
// An 8-byte structure is a 64-bit value sent most significant byte first.

// HEC: CRC-13, g(x) = x^13 + x^4 + x^3 + x + 1, over bits 63:13
localparam CW_HEC_W = 13;
localparam [CW_HEC_W-1:0] CW_HEC_POLY = 13'h001b;
localparam CW_HDR_W = 64;

// TC frame header
localparam CW_TCH_MAP_COUNT_HI = 63;
localparam CW_TCH_MAP_COUNT_LO = 51;
localparam CW_TCH_MSG_COUNT_HI = 50;
localparam CW_TCH_MSG_COUNT_LO = 43;
localparam CW_TCH_FRAME_HI = 42;
localparam CW_TCH_FRAME_LO = 27;

// allocation structure (map)
localparam CW_AS_ALLOC_HI = 63;
localparam CW_AS_ALLOC_LO = 52;
localparam CW_AS_BURST = 51;
localparam CW_AS_MSG = 50;
localparam CW_AS_QUIET = 49;
localparam CW_AS_RANGING = 48;
localparam CW_AS_START_HI = 47;
localparam CW_AS_START_LO = 31;
localparam CW_AS_SIZE_HI = 30;
localparam CW_AS_SIZE_LO = 14;
localparam CW_AS_SIZE_W = 17;

// encapsulation header
localparam CW_EH_LEN_HI = 63;
localparam CW_EH_LEN_LO = 50;
localparam CW_EH_PORT_HI = 49;
localparam CW_EH_PORT_LO = 38;
localparam CW_EH_FIRST = 37;
localparam CW_EH_LAST = 36;
localparam CW_EH_KEY_HI = 35;
localparam CW_EH_KEY_LO = 34;
localparam CW_EH_IDLE = 33;
localparam [1:0] CW_KEY_CLEAR = 2'b00;
localparam [1:0] CW_KEY_SLOT0 = 2'b10;
localparam [1:0] CW_KEY_SLOT1 = 2'b11;

// burst header (upstream)
localparam CW_BH_ONU_HI = 63;
localparam CW_BH_ONU_LO = 56;
localparam CW_BH_ACK_HI = 55;
localparam CW_BH_ACK_LO = 48;
localparam CW_BH_ACK_VALID = 47;
localparam CW_BH_PENDING = 46;

// allocation header (upstream)
localparam CW_AH_ALLOC_HI = 63;
localparam CW_AH_ALLOC_LO = 52;
localparam CW_AH_REPORT_HI = 51;
localparam CW_AH_REPORT_LO = 28;
localparam CW_REPORT_W = 24;

// discovery response information (32 bytes, first 8-byte structure)
localparam CW_DR_INFO_BYTES = 32;

// message (48 bytes): byte offsets
localparam CW_MSG_ONU_BYTE = 0;
localparam CW_MSG_TYPE_BYTE = 1;
localparam CW_MSG_SEQ_BYTE = 2;
localparam CW_MSG_FLAGS_BYTE = 3;
localparam CW_MSG_PAYLOAD_BYTE = 4;

// upstream codeword status
localparam CW_STATUS_W = 2;
localparam [1:0] CW_STATUS_NORMAL = 2'd0;
localparam [1:0] CW_STATUS_LATE = 2'd1;
localparam [1:0] CW_STATUS_MISSING = 2'd2;
localparam [1:0] CW_STATUS_DISCOVERY = 2'd3;

// codeword tag, packed {seq, onu, first, last, empty, info_len, status, offset}
localparam CW_TAG_OFFSET_LO = 0;
localparam CW_TAG_STATUS_LO = 16;
localparam CW_TAG_INFO_LEN_LO = 18;
localparam CW_TAG_EMPTY = 29;
localparam CW_TAG_LAST = 30;
localparam CW_TAG_FIRST = 31;
localparam CW_TAG_ONU_LO = 32;
localparam CW_TAG_SEQ_LO = 40;
localparam CW_TAG_W = 56;

// decoder result, packed {dropped, forced, ok, corrected, iterations}
localparam CW_RES_ITER_LO = 0;
localparam CW_RES_ITER_W = 4;
localparam CW_RES_CORR_LO = 4;
localparam CW_RES_CORR_W = 15;
localparam CW_RES_OK = 19;
localparam CW_RES_FORCED = 20;
localparam CW_RES_DROPPED = 21;
localparam CW_RES_W = 22;

// burst descriptor, packed
localparam CW_DESC_KIND_DATA = 2'd0;
localparam CW_DESC_KIND_QUIET = 2'd1;
localparam CW_DESC_KIND_RANGING = 2'd2;
localparam CW_DESC_KIND_LO = 0;
localparam CW_DESC_MSG = 2;
localparam CW_DESC_RATE = 3;
localparam CW_DESC_ONU_LO = 4;
localparam CW_DESC_LEN_LO = 12;
localparam CW_DESC_START_LO = 32;
localparam CW_DESC_FRAME_LO = 49;
localparam CW_DESC_SEQ_LO = 65;
localparam CW_DESC_W = 81;

// allocation record, packed
localparam CW_REC_KIND_BURST = 1'b0;
localparam CW_REC_KIND_ALLOC = 1'b1;
localparam CW_REC_KIND = 0;
localparam CW_REC_LAST = 1;
localparam CW_REC_MSG = 2;
localparam CW_REC_ONU_LO = 3;
localparam CW_REC_ALLOC_LO = 11;
localparam CW_REC_SIZE_LO = 23;
localparam CW_REC_SEQ_LO = 40;
localparam CW_REC_W = 56;

// CPU channel header beat
localparam CW_CPU_TYPE_HI = 63;
localparam CW_CPU_TYPE_LO = 56;
localparam CW_CPU_ONU_HI = 55;
localparam CW_CPU_ONU_LO = 48;
localparam CW_CPU_SEQ_HI = 47;
localparam CW_CPU_SEQ_LO = 40;
localparam CW_CPU_STATUS_HI = 39;
localparam CW_CPU_STATUS_LO = 32;
localparam [7:0] CW_CPU_SEND = 8'h01;
localparam [7:0] CW_CPU_UP_MESSAGE = 8'h81;
localparam [7:0] CW_CPU_DISCOVERY = 8'h82;
localparam [7:0] CW_CPU_REFUSED = 8'h83;
localparam [7:0] CW_CPU_FAILED = 8'h84;
localparam [7:0] CW_CPU_ACKED = 8'h85;
/* verilator lint_on UNUSEDPARAM */
