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

  // Written out per bit, because Verilator counts the covers of a generate
  // loop as one point for all its iterations
`define CW_ALARM_COVERS(index) \
  raised_``index : cover property (@(posedge clk) disable iff (!rst_n) \
      alarm_set[index] && !alarm[index]); \
  held_masked_``index : cover property (@(posedge clk) disable iff (!rst_n) \
      alarm[index] && !mask[index] && !irq); \
  held_unmasked_``index : cover property (@(posedge clk) disable iff (!rst_n) \
      alarm[index] && mask[index] && irq); \
  cleared_``index : cover property (@(posedge clk) disable iff (!rst_n) \
      alarm_clear[index] && alarm[index] && !alarm_set[index]);

  `CW_ALARM_COVERS(0)
  `CW_ALARM_COVERS(1)
  `CW_ALARM_COVERS(2)
  `CW_ALARM_COVERS(3)
  `CW_ALARM_COVERS(4)
  `CW_ALARM_COVERS(5)
  `CW_ALARM_COVERS(6)
  `CW_ALARM_COVERS(7)
`undef CW_ALARM_COVERS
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
