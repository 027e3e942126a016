// Skid buffer: at most two words held, valid and ready follow them, and a
// word that waits stays put
module cw_skid_checker #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             skid_in_valid,
    input logic             skid_in_ready,
    input logic             skid_out_valid,
    input logic             skid_out_ready,
    input logic [WIDTH-1:0] skid_out_data
);

  logic [1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 2'd0;
    else
      held <= held + (skid_in_valid && skid_in_ready ? 2'd1 : 2'd0)
          - (skid_out_valid && skid_out_ready ? 2'd1 : 2'd0);
  end

  held_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2)
  else $error("skid buffer holds %0d words", held);

  valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) skid_out_valid == (held != 2'd0))
  else $error("skid buffer valid disagrees with its words");

  ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 skid_in_ready == (held != 2'd2))
  else $error("skid buffer ready disagrees with its room");

  waiting_word_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_out_valid && !skid_out_ready |=> skid_out_valid && $stable(skid_out_data))
  else $error("skid buffer dropped or changed a waiting word");

endmodule

bind cw_skid cw_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .skid_in_valid (skid_in_valid),
    .skid_in_ready (skid_in_ready),
    .skid_out_valid(skid_out_valid),
    .skid_out_ready(skid_out_ready),
    .skid_out_data (skid_out_data)
);
