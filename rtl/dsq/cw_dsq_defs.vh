// Queue manager numbers, table fields and register map
// Each module uses a subset of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// cells and frames
localparam DSQ_CELL_BYTES = 64;
localparam DSQ_CELL_DATA_W = 512;
localparam DSQ_MAX_CELLS_PER_FRAME = 150;
localparam DSQ_LEN_W = 14;
localparam DSQ_CELL_COUNT_W = 8;
localparam DSQ_CELL_OFFSET_W = 6;

// scheduler
localparam DSQ_CLASS_COUNT = 4;
localparam DSQ_CLASS_W = 2;
localparam DSQ_QUANTUM_W = 20;
localparam DSQ_THRESH_W = 20;
localparam DSQ_BYTES_W = 20;
localparam DSQ_DEF_W = 22;
localparam DSQ_DEF_FLOOR = 9600;

// counters
localparam DSQ_COUNT_W = 32;
localparam DSQ_BACKLOG_W = 16;

// reset values of the tables
localparam [DSQ_QUANTUM_W-1:0] DSQ_QUANTUM_RESET = 20'd9600;
localparam [DSQ_THRESH_W-1:0] DSQ_THRESH_RESET = 20'hfffff;

// register map: address bits 19:16 select a table, bits 15:2 its entry
localparam [3:0] DSQ_TAB_REGS = 4'h0;
localparam [3:0] DSQ_TAB_PORT_LIMIT = 4'h1;
localparam [3:0] DSQ_TAB_PORT_MAP = 4'h2;
localparam [3:0] DSQ_TAB_PORT_SERVICE = 4'h3;
localparam [3:0] DSQ_TAB_ONU_QUANTUM = 4'h4;
localparam [3:0] DSQ_TAB_DROPS = 4'h5;
localparam [3:0] DSQ_TAB_LENGTH_ERRORS = 4'h6;
localparam DSQ_INDEX_W = 14;

// registers in table 0 (word index)
localparam [DSQ_INDEX_W-1:0] DSQ_REG_CONTROL = 14'd0;
localparam [DSQ_INDEX_W-1:0] DSQ_REG_STATUS = 14'd1;
localparam [DSQ_INDEX_W-1:0] DSQ_REG_FREE_CELLS = 14'd2;
localparam [DSQ_INDEX_W-1:0] DSQ_REG_ACCEPTED = 14'd3;
localparam [DSQ_INDEX_W-1:0] DSQ_REG_COMMIT = 14'd8;

// register fields
localparam DSQ_CONTROL_HOLD = 0;
localparam DSQ_CONTROL_SHADOW = 1;
localparam DSQ_STATUS_READY = 0;
localparam DSQ_STATUS_PENDING = 1;
localparam DSQ_STATUS_BANK = 2;
localparam DSQ_LIMIT_ENABLE = 31;
localparam DSQ_SERVICE_CRYPT = 31;
localparam DSQ_MAP_CLASS_LO = 8;
/* verilator lint_on UNUSEDPARAM */
