// ONU states and transitions, taken from the job that writes them
module cw_rng_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       write_state,
    input logic [2:0] old_state,
    input logic [2:0] new_state,
    input logic       corrected,
    input logic       stopped,
    input logic       burst_lost
);

  // drift between map and burst: corrected, or stopped past the second threshold
  drift_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) corrected);
  drift_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) stopped);
  loss_of_burst :
  cover property (@(posedge clk) disable iff (!rst_n) burst_lost);


  localparam logic [2:0] Free = 3'd0;
  localparam logic [2:0] Discovered = 3'd1;
  localparam logic [2:0] Ranging = 3'd2;
  localparam logic [2:0] Operation = 3'd3;
  localparam logic [2:0] Lost = 3'd4;
  localparam logic [2:0] Disabled = 3'd5;

  // states entered, one cover each (Verilator joins the covers of a generate loop)
  free_entered :
  cover property (@(posedge clk) disable iff (!rst_n) write_state && new_state == Free);
  discovered_entered :
  cover property (@(posedge clk) disable iff (!rst_n) write_state && new_state == Discovered);
  ranging_entered :
  cover property (@(posedge clk) disable iff (!rst_n) write_state && new_state == Ranging);
  operation_entered :
  cover property (@(posedge clk) disable iff (!rst_n) write_state && new_state == Operation);
  lost_entered :
  cover property (@(posedge clk) disable iff (!rst_n) write_state && new_state == Lost);
  disabled_entered :
  cover property (@(posedge clk) disable iff (!rst_n) write_state && new_state == Disabled);

  // transitions of the state machine
  free_to_discovered :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && new_state == Discovered);
  discovered_to_ranging :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Discovered && new_state == Ranging);
  ranging_to_operation :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Ranging && new_state == Operation);
  ranging_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Ranging && new_state == Free);
  operation_to_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Operation && new_state == Lost);
  lost_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Lost && new_state == Free);
  discovered_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Discovered && new_state == Disabled);
  ranging_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Ranging && new_state == Disabled);
  operation_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Operation && new_state == Disabled);
  lost_to_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Lost && new_state == Disabled);
  disabled_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_state && old_state == Disabled && new_state == Free);
endmodule

bind cw_rng_ctl cw_rng_cover u_rng_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_state(rng_n_bits[28]),
    .old_state  (rng_job_state),
    .new_state  (rng_n_state),
    .corrected  (rng_n_bits[5]),
    .stopped    (rng_n_bits[4]),
    .burst_lost (rng_n_bits[3])
);

// Ranging cover points: discovery responses that meet a held or known ID, and
// a ranging burst's offset that comes before its delay is acknowledged
module cw_rng_meet_cover (
    input logic clk,
    input logic rst_n,
    input logic response,
    input logic free_held,
    input logic decided,
    input logic known,
    input logic ranging,
    input logic offset_judged,
    input logic delay_acked
);

  response_with_held_free_id :
  cover property (@(posedge clk) disable iff (!rst_n) response && free_held);
  known_serial_while_ranging :
  cover property (@(posedge clk) disable iff (!rst_n) decided && known && ranging);
  offset_before_delay_ack :
  cover property (@(posedge clk) disable iff (!rst_n) decided && offset_judged && !delay_acked);
endmodule

bind cw_rng_ctl cw_rng_meet_cover u_rng_meet_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .response     (rng_res_valid),
    .free_held    (|(rng_free & rng_deact_out)),
    .decided      (rng_job_active && rng_phase == PH_EX3),
    .known        (rng_n_bits[0]),
    .ranging      (rng_job_state == RNG_RANGING),
    .offset_judged(rng_job == JOB_OFFSET && u_decide.rng_ctx_match && !u_decide.rng_old_delay),
    .delay_acked  (rng_ctx_acked)
);
