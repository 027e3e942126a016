// Key table: two 128-bit slots per ONU at address 2 x ONU + slot. Three
// copies give the two downstream pipelines and the upstream one a read port
// each; every write goes to all three. After reset the table is cleared to
// the all-zero key one entry a cycle before keys_init_done rises.
module cw_aes_keys #(
    parameter ONU_COUNT = 128,
    parameter ADDR_W = $clog2(2 * ONU_COUNT)
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         2:0] key_rd_en,
    input  wire [3*ADDR_W-1:0] key_rd_addr,
    output wire [       383:0] key_rd_data,
    input  wire                key_wr_en,
    input  wire [  ADDR_W-1:0] key_wr_addr,
    input  wire [       127:0] key_wr_data,
    output reg                 keys_init_done
);

  localparam DEPTH = 2 * ONU_COUNT;
  localparam [ADDR_W-1:0] INIT_LAST = DEPTH[ADDR_W-1:0] - 1'b1;

  // clearing after reset
  reg [ADDR_W-1:0] init_addr;
  reg              init_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr <= {ADDR_W{1'b0}};
      init_clear <= 1'b1;
      keys_init_done <= 1'b0;
    end else begin
      if (init_clear) begin
        init_addr <= init_addr + 1'b1;
        if (init_addr == INIT_LAST) begin
          init_clear <= 1'b0;
        end
      end
      keys_init_done <= !init_clear;
    end
  end

  wire              ram_write = init_clear || key_wr_en;
  wire [ADDR_W-1:0] ram_waddr = init_clear ? init_addr : key_wr_addr;
  wire [     127:0] ram_wdata = init_clear ? 128'd0 : key_wr_data;

  // one copy per read port
  genvar copy;
  generate
    for (copy = 0; copy < 3; copy = copy + 1) begin : g_copy
      cw_ram_1r1w #(
          .WIDTH(128),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk      (clk),
          .ram_read (key_rd_en[copy]),
          .ram_raddr(key_rd_addr[ADDR_W*copy+:ADDR_W]),
          .ram_rdata(key_rd_data[128*copy+:128]),
          .ram_write(ram_write),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_wdata)
      );
    end
  endgenerate

endmodule
