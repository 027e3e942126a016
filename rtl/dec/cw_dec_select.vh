// Bank tables of the build's parallelism, picked from cw_dec_banks.vh
// Each includer uses a subset of these, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

localparam PLACE_W = (DEC_P == 8) ? DEC_P8_PLACE_W : (DEC_P == 4) ? DEC_P4_PLACE_W : DEC_P2_PLACE_W;
localparam [64*3-1:0] COL_BANK = (DEC_P == 8) ? DEC_P8_BANK : (DEC_P == 4) ? DEC_P4_BANK : DEC_P2_BANK;
localparam [64*5-1:0] COL_PLACE = (DEC_P == 8) ? DEC_P8_PLACE : (DEC_P == 4) ? DEC_P4_PLACE
    : DEC_P2_PLACE;
localparam [DEC_BANK_PLACES*LDPC_COL_W-1:0] BANK_COL = (DEC_P == 8) ? DEC_P8_BANK_COL
    : (DEC_P == 4) ? DEC_P4_BANK_COL : DEC_P2_BANK_COL;
localparam [256*LDPC_COL_W-1:0] SCHED_COL = (DEC_P == 8) ? DEC_P8_SCHED_COL
    : (DEC_P == 4) ? DEC_P4_SCHED_COL : DEC_P2_SCHED_COL;
localparam [256*5-1:0] SCHED_PLACE = (DEC_P == 8) ? DEC_P8_SCHED_PLACE
    : (DEC_P == 4) ? DEC_P4_SCHED_PLACE : DEC_P2_SCHED_PLACE;
localparam [256*LDPC_SHIFT_W-1:0] SCHED_SHIFT = (DEC_P == 8) ? DEC_P8_SCHED_SHIFT
    : (DEC_P == 4) ? DEC_P4_SCHED_SHIFT : DEC_P2_SCHED_SHIFT;

/* verilator lint_on UNUSEDPARAM */
