// Message engine constants
/* verilator lint_off UNUSEDPARAM */

// message pool
localparam MSG_POOL_SLOTS = 256;
localparam MSG_SLOT_W = 8;
localparam MSG_SLOT_WORDS = 6;
localparam MSG_POOL_ADDR_W = MSG_SLOT_W + 3;
localparam MSG_FREE_DELAY = 20;
// slots that CPU transfers leave free for ranging's messages
localparam MSG_KEPT_SLOTS = 16;

// buffers
localparam MSG_STAGE = 16;
localparam MSG_STAGE_W = 5;
localparam MSG_READ_AHEAD = 2;
localparam MSG_UP_MSGS = 16;
localparam MSG_DISC_DEPTH = 4;
localparam MSG_ACK_DEPTH = 4;

// types on the CPU channels and in messages
localparam [7:0] MSG_TYPE_SEND = 8'h01;
localparam [7:0] MSG_TYPE_UP = 8'h81;
localparam [7:0] MSG_TYPE_DISC = 8'h82;
localparam [7:0] MSG_TYPE_REFUSED = 8'h83;
localparam [7:0] MSG_TYPE_FAILED = 8'h84;
localparam [7:0] MSG_TYPE_ACKED = 8'h85;
localparam [7:0] MSG_TYPE_ASSIGN = 8'h41;
localparam [7:0] MSG_TYPE_DELAY = 8'h42;
localparam [7:0] MSG_TYPE_DEACTIVATE = 8'h43;
localparam [7:0] MSG_ONU_ALL = 8'hff;

// event entry: code, ONU, sequence number, status, frame
localparam MSG_EV_W = 55;
localparam MSG_EVENT_DEPTH = 2 * MSG_POOL_SLOTS;
localparam [1:0] MSG_EV_REFUSED = 2'd0;
localparam [1:0] MSG_EV_FAILED = 2'd1;
localparam [1:0] MSG_EV_ACKED = 2'd2;

// event status bits
localparam MSG_STATUS_RANGING = 0;
localparam MSG_STATUS_RESET = 1;
localparam MSG_STATUS_UNSENT = 2;
localparam MSG_STATUS_SUPERSEDED = 3;
localparam MSG_STATUS_BCAST = 4;
localparam MSG_STATUS_W = 5;

// downstream flags (byte 3)
localparam MSG_FLAG_RESTART = 0;
localparam MSG_FLAG_BCAST = 1;

// events to ranging about its equalization-delay messages
localparam [1:0] MSG_RNG_SENT = 2'd0;
localparam [1:0] MSG_RNG_ACKED = 2'd1;
localparam [1:0] MSG_RNG_FAILED = 2'd2;
localparam [1:0] MSG_RNG_REFUSED = 2'd3;

// per-queue state word
localparam MSG_COUNT_W = 5;
localparam MSG_RETRY_W = 4;
localparam MSG_STATE_W = 64;
localparam MSG_ST_HEAD = 0;
localparam MSG_ST_TAIL = 8;
localparam MSG_ST_COUNT = 16;
localparam MSG_ST_FLIGHT = 21;
localparam MSG_ST_FSEQ = 22;
localparam MSG_ST_FRESTART = 30;
localparam MSG_ST_RETRIES = 31;
localparam MSG_ST_STAMP = 35;
localparam MSG_ST_NSEQ = 43;
localparam MSG_ST_RESTART = 51;
localparam MSG_ST_HELD = 52;
localparam MSG_ST_WAIT = 53;
localparam MSG_ST_TICKET = 54;
// broadcast serial numbers, for an ONU that waits for its ID assignment
localparam MSG_TICKET_W = 10;

// queue operations
localparam [1:0] MSG_OP_ENQ = 2'd0;
localparam [1:0] MSG_OP_ACK = 2'd1;
localparam [1:0] MSG_OP_RESET = 2'd2;
localparam [1:0] MSG_OP_SWEEP = 2'd3;

// registers
localparam [19:0] MSG_REG_TIMEOUT = 20'h00000;
localparam [19:0] MSG_REG_RETRY_LIMIT = 20'h00004;
localparam [19:0] MSG_REG_QUEUE_DEPTH = 20'h00008;
localparam [19:0] MSG_REG_ONU_RESET = 20'h0000c;
localparam [19:0] MSG_REG_REFUSED = 20'h00010;
localparam [19:0] MSG_REG_FAILED = 20'h00014;
localparam [19:0] MSG_REG_UP_DROPPED = 20'h00018;
localparam [19:0] MSG_REG_CPU_BAD = 20'h0001c;
localparam [19:0] MSG_REG_SENT = 20'h00020;
localparam [19:0] MSG_REG_ACKED = 20'h00024;
localparam [19:0] MSG_REG_UP_SENT = 20'h00028;
localparam [19:0] MSG_REG_FREE_SLOTS = 20'h0002c;
/* verilator lint_on UNUSEDPARAM */
