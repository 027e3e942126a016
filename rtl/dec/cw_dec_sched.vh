// Schedule look-ups of the decoder's modules, after cw_dec_select.vh
// Each includer uses a subset of these.

function [LDPC_SHIFT_W-1:0] sched_shift;
  input [2:0] row;
  input [4:0] k;
  begin
    sched_shift = SCHED_SHIFT[{row, k}*LDPC_SHIFT_W+:LDPC_SHIFT_W];
  end
endfunction

// the table holds 5-bit places, of which PLACE_W are used
/* verilator lint_off UNUSEDSIGNAL */
function [PLACE_W-1:0] sched_place;
  input [2:0] row;
  input [4:0] k;
  reg [4:0] place;
  begin
    place = SCHED_PLACE[{row, k}*5+:5];
    sched_place = place[PLACE_W-1:0];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
