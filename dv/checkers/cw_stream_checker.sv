// Ready/valid rules for any stream: valid holds and data stays put until taken
module cw_stream_checker #(
    parameter WIDTH = 32,
    parameter string NAME = "stream"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%s: valid dropped before ready", NAME);

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%s: data changed while stalled", NAME);

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%s: valid unknown", NAME);

endmodule
