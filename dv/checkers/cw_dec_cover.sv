// Decoder cover points: the iteration cap on consecutive codewords across bursts, forced stops, drops
module cw_dec_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        out_first,
    input logic [55:0] out_tag,
    input logic [21:0] out_result
);

  localparam int TagEmpty = 29;
  localparam int TagFirst = 31;
  localparam int ResOk = 19;
  localparam int ResForced = 20;
  localparam int ResDropped = 21;
  localparam int IterationCap = 12;

  logic codeword, capped, previous_capped;
  assign codeword = out_first && !out_tag[TagEmpty] && !out_result[ResDropped];
  assign capped = codeword && out_result[3:0] == IterationCap && !out_result[ResOk];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) previous_capped <= 1'b0;
    else if (codeword) previous_capped <= capped;
  end

  cap_reached :
  cover property (@(posedge clk) disable iff (!rst_n) capped);
  cap_consecutive :
  cover property (@(posedge clk) disable iff (!rst_n) capped && previous_capped);
  cap_consecutive_across_bursts :
  cover property (@(posedge clk) disable iff (!rst_n) capped && previous_capped && out_tag[TagFirst]);
  forced_stop :
  cover property (@(posedge clk) disable iff (!rst_n) codeword && out_result[ResForced]);
  forced_ok :
  cover property (@(posedge clk) disable iff (!rst_n) codeword && out_result[ResForced] && out_result[ResOk]);
  dropped_item :
  cover property (@(posedge clk) disable iff (!rst_n) out_first && out_result[ResDropped]);
  empty_token :
  cover property (@(posedge clk) disable iff (!rst_n) out_first && out_tag[TagEmpty]);
endmodule

bind cw_dec cw_dec_cover u_dec_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_first (dec_out_valid && dec_out_ready && dec_out_sop),
    .out_tag   (dec_out_tag),
    .out_result(dec_out_result)
);
