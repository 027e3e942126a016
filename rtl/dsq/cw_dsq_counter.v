// Per-port-ID event counters in RAM with a read-modify-write pipeline.
// An increment reads in s0 and writes back in s1. A back-to-back increment of
// the same entry reads before that write lands, so s1 forwards the value
// written in the previous cycle. The forward is decided in s0 and both sums
// are formed in s1, so only a select follows the adders. Register reads use
// cycles with no increment.
module cw_dsq_counter #(
    parameter DEPTH   = 4096,
    parameter WIDTH   = 32,
    parameter INDEX_W = $clog2(DEPTH)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               cnt_init,
    input  wire [INDEX_W-1:0] cnt_init_index,
    input  wire               cnt_inc,
    input  wire [INDEX_W-1:0] cnt_inc_index,
    input  wire               cnt_rd_req,
    input  wire [INDEX_W-1:0] cnt_rd_index,
    output wire               cnt_rd_grant,
    output reg                cnt_rd_valid,
    output wire [  WIDTH-1:0] cnt_rd_data
);

  reg                cnt_inc_s1;
  reg  [INDEX_W-1:0] cnt_index_s1;
  reg                cnt_forward_s1;
  reg  [  WIDTH-1:0] cnt_wr_data_q;
  wire [  WIDTH-1:0] cnt_rdata_s1;
  wire [  WIDTH-1:0] cnt_value_s1;
  wire               cnt_ram_read;
  wire [INDEX_W-1:0] cnt_ram_raddr;
  wire               cnt_ram_write;
  wire [INDEX_W-1:0] cnt_ram_waddr;
  wire [  WIDTH-1:0] cnt_ram_wdata;

  assign cnt_rd_grant = cnt_rd_req && !cnt_inc && !cnt_init;
  assign cnt_ram_read = cnt_inc || cnt_rd_grant;
  assign cnt_ram_raddr = cnt_inc ? cnt_inc_index : cnt_rd_index;

  // forward the write of the previous cycle
  assign cnt_value_s1 = cnt_forward_s1 ? cnt_wr_data_q : cnt_rdata_s1;
  assign cnt_rd_data = cnt_value_s1;

  assign cnt_ram_write = cnt_init || cnt_inc_s1;
  assign cnt_ram_waddr = cnt_init ? cnt_init_index : cnt_index_s1;
  assign cnt_ram_wdata = cnt_init ? {WIDTH{1'b0}} :
      cnt_forward_s1 ? cnt_wr_data_q + 1'b1 : cnt_rdata_s1 + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc_s1 <= 1'b0;
      cnt_index_s1 <= {INDEX_W{1'b0}};
      cnt_rd_valid <= 1'b0;
      cnt_forward_s1 <= 1'b0;
      cnt_wr_data_q <= {WIDTH{1'b0}};
    end else begin
      cnt_inc_s1   <= cnt_inc && !cnt_init;
      cnt_rd_valid <= cnt_rd_grant;
      if (cnt_ram_read) begin
        cnt_index_s1 <= cnt_ram_raddr;
      end
      cnt_forward_s1 <= cnt_ram_read && cnt_ram_write && (cnt_ram_waddr == cnt_ram_raddr);
      cnt_wr_data_q  <= cnt_ram_wdata;
    end
  end

  cw_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_read (cnt_ram_read),
      .ram_raddr(cnt_ram_raddr),
      .ram_rdata(cnt_rdata_s1),
      .ram_write(cnt_ram_write),
      .ram_waddr(cnt_ram_waddr),
      .ram_wdata(cnt_ram_wdata)
  );

endmodule
