// Two-port RAM wrapper, one read port and one write port, read data one
// cycle after the read. A read of the address written in the same cycle
// returns the old word; callers forward the new one where they need it.
module cw_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ram_read,
    input  wire [ADDR_W-1:0] ram_raddr,
    output reg  [ WIDTH-1:0] ram_rdata,
    input  wire              ram_write,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_read) begin
      ram_rdata <= ram_mem[ram_raddr];
    end
  end

  always @(posedge clk) begin
    if (ram_write) begin
      ram_mem[ram_waddr] <= ram_wdata;
    end
  end

endmodule
