// Ranging numbers, registers, states and message types
/* verilator lint_off UNUSEDPARAM */

// registers (unit 8)
localparam [7:0] RNG_REG_CONTROL = 8'h00;
localparam [7:0] RNG_REG_QUIET_PERIOD = 8'h04;
localparam [7:0] RNG_REG_QUIET_UNITS = 8'h08;
localparam [7:0] RNG_REG_DRIFT_THRESHOLD1 = 8'h0c;
localparam [7:0] RNG_REG_DRIFT_THRESHOLD2 = 8'h10;
localparam [7:0] RNG_REG_DRIFT_HOLD = 8'h14;
localparam [7:0] RNG_REG_RANGE_TIMEOUT = 8'h18;
localparam [7:0] RNG_REG_RANGE_RETRIES = 8'h1c;
localparam [7:0] RNG_REG_RANGE_DELAY = 8'h20;
localparam [7:0] RNG_REG_LOB_COUNT = 8'h24;
localparam [7:0] RNG_REG_ONU_SELECT = 8'h28;
localparam [7:0] RNG_REG_ONU_STATUS = 8'h2c;
localparam [7:0] RNG_REG_ONU_SERIAL_HI = 8'h30;
localparam [7:0] RNG_REG_ONU_SERIAL_LO = 8'h34;
localparam [7:0] RNG_REG_ONU_EQD = 8'h38;
localparam [7:0] RNG_REG_ONU_COMMAND = 8'h3c;
localparam [7:0] RNG_REG_COMMAND_STATUS = 8'h40;
localparam [7:0] RNG_REG_QUIET_RATE = 8'h44;
localparam [7:0] RNG_REG_RESPONSES = 8'h80;
localparam [7:0] RNG_REG_DROPPED = 8'h84;
localparam [7:0] RNG_REG_RANGE_ERROR = 8'h88;
localparam [7:0] RNG_REG_RANGED = 8'h8c;
localparam [7:0] RNG_REG_RANGE_RETRY = 8'h90;
localparam [7:0] RNG_REG_RANGE_FAILED = 8'h94;
localparam [7:0] RNG_REG_CORRECTIONS = 8'h98;
localparam [7:0] RNG_REG_STOPPED = 8'h9c;
localparam [7:0] RNG_REG_LOSS_OF_BURST = 8'ha0;
localparam [7:0] RNG_REG_QUIET_WINDOWS = 8'ha4;
localparam [7:0] RNG_REG_EVENT_OVERFLOW = 8'ha8;
localparam [7:0] RNG_REG_KNOWN = 8'hac;

// register widths and reset values
localparam RNG_PERIOD_W = 16;
localparam RNG_THR_W = 16;
localparam RNG_HOLD_W = 4;
localparam RNG_TIMEOUT_W = 8;
localparam RNG_RETRIES_W = 4;
localparam RNG_DELAY_W = 4;
localparam RNG_LOB_W = 4;
localparam RNG_COUNTER_W = 32;
localparam [RNG_PERIOD_W-1:0] RNG_PERIOD_RESET = 16'd16;
localparam [RNG_PERIOD_W-1:0] RNG_PERIOD_MIN = 16'd8;
localparam [1:0] RNG_QUIET_LEAD = 2'd3;
localparam [1:0] RNG_ASSIGNS_PER_FRAME = 2'd2;
localparam [1:0] RNG_RATE_10G = 2'd0;
localparam [1:0] RNG_RATE_25G = 2'd1;
localparam [17:0] RNG_QUIET_UNITS_RESET = 18'd156250;
localparam [RNG_THR_W-1:0] RNG_THR1_RESET = 16'd8;
localparam [RNG_THR_W-1:0] RNG_THR2_RESET = 16'd48;
localparam [RNG_HOLD_W-1:0] RNG_HOLD_RESET = 4'd8;
localparam [RNG_TIMEOUT_W-1:0] RNG_TIMEOUT_RESET = 8'd8;
localparam [RNG_RETRIES_W-1:0] RNG_RETRIES_RESET = 4'd3;
localparam [RNG_DELAY_W-1:0] RNG_DELAY_RESET = 4'd3;
localparam [RNG_LOB_W-1:0] RNG_LOB_RESET = 4'd4;

// ONU commands
localparam [1:0] RNG_CMD_DISABLE = 2'd1;
localparam [1:0] RNG_CMD_ENABLE = 2'd2;

// ONU states
localparam RNG_STATE_W = 3;
localparam [2:0] RNG_FREE = 3'd0;
localparam [2:0] RNG_DISCOVERED = 3'd1;
localparam [2:0] RNG_RANGING = 3'd2;
localparam [2:0] RNG_OPERATION = 3'd3;
localparam [2:0] RNG_LOST = 3'd4;
localparam [2:0] RNG_DISABLED = 3'd5;

// downstream message types
localparam [7:0] RNG_MSG_PARAMS = 8'h40;
localparam [7:0] RNG_MSG_ASSIGN = 8'h41;
localparam [7:0] RNG_MSG_EQD = 8'h42;
localparam [7:0] RNG_MSG_DEACTIVATE = 8'h43;
localparam [7:0] RNG_MSG_DISABLE = 8'h44;
localparam RNG_PAYLOAD_W = 96;
localparam RNG_MSG_W = 112;

// ONU table entry, packed {stamp, hold, rate, miss, acc, eqd, serial}
localparam RNG_SERIAL_W = 64;
localparam RNG_EQD_W = 32;
localparam RNG_ACC_W = 20;
localparam RNG_MISS_W = 4;
localparam RNG_STAMP_W = 8;
localparam RNG_E_SERIAL_LO = 0;
localparam RNG_E_EQD_LO = 64;
localparam RNG_E_ACC_LO = 96;
localparam RNG_E_MISS_LO = 116;
localparam RNG_E_RATE = 120;
localparam RNG_E_HOLD = 121;
localparam RNG_E_STAMP_LO = 122;
localparam RNG_ENTRY_W = 130;

// serial number look-up and delay messages outstanding
localparam RNG_FOLD_W = 12;
localparam RNG_DELAYS_MAX = 16;
localparam RNG_EVENTS_MAX = 32;
localparam RNG_EVENT_W = 14;

// events from the message engine about delay messages
localparam [1:0] RNG_EV_SENT = 2'd0;
localparam [1:0] RNG_EV_ACKED = 2'd1;
localparam [1:0] RNG_EV_FAILED = 2'd2;
localparam [1:0] RNG_EV_REFUSED = 2'd3;

// ranging context
localparam RNG_CTX_W = 3;
localparam [RNG_CTX_W-1:0] RNG_CTX_IDLE = 3'd0;
localparam [RNG_CTX_W-1:0] RNG_CTX_DELAY = 3'd1;
localparam [RNG_CTX_W-1:0] RNG_CTX_REQUEST = 3'd2;
localparam [RNG_CTX_W-1:0] RNG_CTX_WAIT = 3'd3;
localparam [RNG_CTX_W-1:0] RNG_CTX_TIMEOUT = 3'd4;

// discovery arithmetic
localparam RNG_POSITION_W = 24;
localparam RNG_DELAY_BITS_W = 32;
localparam RNG_REL_W = 20;
localparam RNG_ARRIVAL_W = 27;
localparam RNG_RTT_W = 34;
localparam RNG_SUB_DEPTH = 256;
localparam RNG_SUB_ADDR_W = 8;
localparam RNG_SUB_W = 29;
localparam RNG_DISC_W = 137;
localparam RNG_INIT_CYCLES = 256;
localparam RNG_ACKS_MAX = 8;
/* verilator lint_on UNUSEDPARAM */
