// Top-level testbench classes: agents, ONU and receiver models, OLT model
package cw_tb_pkg;
  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_ldpc_table.vh"

  // Keeping a thread's random state across a call needs the process class,
  // which the Verilator build does not take; that build draws its own random
  // stream anyway, so there the state is left alone.
`ifdef VERILATOR
`define CW_KEEP_RANDOM_BEGIN
`define CW_KEEP_RANDOM_END
`else
`define CW_KEEP_RANDOM_BEGIN \
    process thread = process::self(); \
    string random_state = thread.get_randstate();
`define CW_KEEP_RANDOM_END thread.set_randstate(random_state);
`endif

  `include "cw_util.svh"
  `include "cw_ldpc.svh"
  `include "cw_frame.svh"
  `include "cw_ser.svh"
  `include "cw_scoreboard.svh"
  `include "cw_ds_parser.svh"
  `include "cw_map_check.svh"
  `include "cw_onu.svh"
  `include "cw_rx.svh"
  `include "cw_grant_model.svh"
  `include "cw_axis.svh"
  `include "cw_apb.svh"
  `include "cw_line_model.svh"
  `include "cw_regs.svh"
  `include "cw_env.svh"
endpackage
