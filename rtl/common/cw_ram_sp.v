// One-port RAM wrapper, read data one cycle after the access.
// Layout builds map arrays over 4,096 bits onto the PDK's one-port macro;
// simulation and synthesis without macros use the behavioral array below.
module cw_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 1024,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_write,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_write) begin
        ram_mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= ram_mem[ram_addr];
      end
    end
  end

endmodule
