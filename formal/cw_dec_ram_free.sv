// Decision RAM of the output proof: reads return free data
module cw_dec_ram #(
    parameter WIDTH   = 3840,
    parameter DEPTH   = 16,
    parameter SLICE_W = 256,
    parameter ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ram_read,
    input  logic [ADDR_W-1:0] ram_raddr,
    output logic [ WIDTH-1:0] ram_rdata,
    input  logic              ram_write,
    input  logic [ADDR_W-1:0] ram_waddr,
    input  logic [ WIDTH-1:0] ram_wdata
);

  // unknown here, and made free by the script
  assign ram_rdata = 'x;

endmodule
