// Alarm cover points: every bit raised with its mask clear and set, and cleared
module cw_reg_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] alarm_set,
    input logic [7:0] alarm_clear,
    input logic [7:0] alarm,
    input logic [7:0] mask,
    input logic       irq,
    input logic       write_access,
    input logic       sync
);

  // a register write that meets a frame sync, as a shadow commit can
  write_at_sync :
  cover property (@(posedge clk) disable iff (!rst_n) write_access && sync);


  for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_alarm
    raised :
    cover property (@(posedge clk) disable iff (!rst_n) alarm_set[bit_index] && !alarm[bit_index]);
    held_masked :
    cover property (@(posedge clk) disable iff (!rst_n) alarm[bit_index] && !mask[bit_index] && !irq);
    held_unmasked :
    cover property (@(posedge clk) disable iff (!rst_n) alarm[bit_index] && mask[bit_index] && irq);
    cleared :
    cover property (@(posedge clk) disable iff (!rst_n)
        alarm_clear[bit_index] && alarm[bit_index] && !alarm_set[bit_index]);
  end
endmodule

bind cw_reg cw_reg_cover u_reg_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .alarm_set  (alarm_set),
    .alarm_clear(alarm_clear),
    .alarm      (reg_alarm_q),
    .mask       (reg_alarm_mask_q),
    .irq        (irq),
    .write_access(psel && penable && pwrite),
    .sync        (dsf_sync)
);
