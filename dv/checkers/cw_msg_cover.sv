// Message engine cover points: CPU transfers that meet ranging's claim on the pool
module cw_msg_cover (
    input logic clk,
    input logic rst_n,
    input logic cpu_header,
    input logic cpu_slot,
    input logic free_valid,
    input logic ranging_waits
);

  cpu_refused_at_kept_slots :
  cover property (@(posedge clk) disable iff (!rst_n) cpu_header && free_valid && !cpu_slot);
  cpu_taken_while_ranging_waits :
  cover property (@(posedge clk) disable iff (!rst_n) cpu_header && ranging_waits);
endmodule

bind cw_msg_ingress cw_msg_cover u_msg_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .cpu_header   (ing_take_cpu),
    .cpu_slot     (ing_cpu_slot),
    .free_valid   (msg_free_valid),
    .ranging_waits(rng_msg_valid && ing_onu_ok_rng && !msg_free_valid)
);

// Message engine cover points: ranging's delay or deactivate into a queue the CPU has filled
module cw_msg_queue_cover (
    input logic clk,
    input logic rst_n,
    input logic enqueue,
    input logic urgent,
    input logic queue_full
);

  urgent_into_full_queue :
  cover property (@(posedge clk) disable iff (!rst_n) enqueue && urgent && queue_full);
endmodule

bind cw_msg_queue cw_msg_queue_cover u_msg_queue_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .enqueue   (enq_taken),
    .urgent    (u_decide.enq_urgent),
    .queue_full(u_decide.st_count >= u_decide.depth_eff)
);
