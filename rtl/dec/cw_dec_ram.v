// Two-port RAM of any width, built from slices of at most SLICE_W bits that
// share one address. Every slice is a compiler-sized RAM wrapper, so a
// 3,840-bit posterior word becomes fifteen 256-bit slices.
module cw_dec_ram #(
    parameter WIDTH   = 3840,
    parameter DEPTH   = 16,
    parameter SLICE_W = 256,
    parameter ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    ram_read,
    ram_raddr,
    ram_rdata,
    ram_write,
    ram_waddr,
    ram_wdata
);

  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam PADDED_W = SLICES * SLICE_W;

  input wire clk;
  input wire ram_read;
  input wire [ADDR_W-1:0] ram_raddr;
  output wire [WIDTH-1:0] ram_rdata;
  input wire ram_write;
  input wire [ADDR_W-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;

  wire [PADDED_W-1:0] wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, ram_wdata};
  // the top slice may carry unused bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PADDED_W-1:0] rdata_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_slice
      cw_ram_1r1w #(
          .WIDTH(SLICE_W),
          .DEPTH(DEPTH)
      ) u_slice (
          .clk      (clk),
          .ram_read (ram_read),
          .ram_raddr(ram_raddr),
          .ram_rdata(rdata_padded[gs*SLICE_W+:SLICE_W]),
          .ram_write(ram_write),
          .ram_waddr(ram_waddr),
          .ram_wdata(wdata_padded[gs*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

  assign ram_rdata = rdata_padded[WIDTH-1:0];

endmodule
