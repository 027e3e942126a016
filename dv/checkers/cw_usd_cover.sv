// Deframer cover points: frames cut at an allocation end, fragments across an upstream key switch
module cw_usd_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        header,
    input logic        cut,
    input logic [11:0] port,
    input logic        first,
    input logic        last,
    input logic [ 1:0] key
);

  logic [1:0] port_key[4096];
  always_ff @(posedge clk) if (header) port_key[port] <= key;

  fragment_split_upstream :
  cover property (@(posedge clk) disable iff (!rst_n) header && first && !last);
  fragment_continued_upstream :
  cover property (@(posedge clk) disable iff (!rst_n) header && !first);
  fragment_across_key_switch_upstream :
  cover property (@(posedge clk) disable iff (!rst_n)
      header && !first && key != 2'd0 && port_key[port] != 2'd0 && key != port_key[port]);
  allocation_cut :
  cover property (@(posedge clk) disable iff (!rst_n) cut);
endmodule

bind cw_usd_parse cw_usd_cover u_usd_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .header(ev_valid && !ev_hold && ev_kind == USD_EV_HDR),
    .cut   (ev_valid && !ev_hold && ev_kind == USD_EV_CUT),
    .port  (ev_port),
    .first (ev_first),
    .last  (ev_last),
    .key   (ev_key)
);
