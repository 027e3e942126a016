// Per-port-ID event counters in RAM with a read-modify-write pipeline.
// An increment reads in s0, adds one in s1 and writes back in s2, so neither
// RAM pin sees the adder. A read in s0 misses the writes of s0 and s1, so s1
// takes the newer of those two for the same entry instead of the RAM word.
// The hits are decided in s0. Register reads use cycles with no increment.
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
  reg                cnt_near_s1;
  reg                cnt_far_s1;
  reg                cnt_inc_s2;
  reg  [INDEX_W-1:0] cnt_index_s2;
  reg  [  WIDTH-1:0] cnt_sum_s2;
  reg  [  WIDTH-1:0] cnt_written_q;
  wire [  WIDTH-1:0] cnt_rdata_s1;
  wire [  WIDTH-1:0] cnt_value_s1;
  wire               cnt_ram_read;
  wire [INDEX_W-1:0] cnt_ram_raddr;
  wire               cnt_ram_write;
  wire [INDEX_W-1:0] cnt_ram_waddr;
  wire [  WIDTH-1:0] cnt_ram_wdata;

  assign cnt_rd_grant  = cnt_rd_req && !cnt_inc && !cnt_init;
  assign cnt_ram_read  = cnt_inc || cnt_rd_grant;
  assign cnt_ram_raddr = cnt_inc ? cnt_inc_index : cnt_rd_index;

  // writes in flight: the one in s2 now lands before s1 reads, the one in s1
  // is still being summed
  assign cnt_value_s1  = cnt_near_s1 ? cnt_sum_s2 : cnt_far_s1 ? cnt_written_q : cnt_rdata_s1;
  assign cnt_rd_data   = cnt_value_s1;

  assign cnt_ram_write = cnt_init || cnt_inc_s2;
  assign cnt_ram_waddr = cnt_init ? cnt_init_index : cnt_index_s2;
  assign cnt_ram_wdata = cnt_init ? {WIDTH{1'b0}} : cnt_sum_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc_s1 <= 1'b0;
      cnt_index_s1 <= {INDEX_W{1'b0}};
      cnt_near_s1 <= 1'b0;
      cnt_far_s1 <= 1'b0;
      cnt_rd_valid <= 1'b0;
      cnt_inc_s2 <= 1'b0;
      cnt_index_s2 <= {INDEX_W{1'b0}};
      cnt_sum_s2 <= {WIDTH{1'b0}};
      cnt_written_q <= {WIDTH{1'b0}};
    end else begin
      cnt_inc_s1   <= cnt_inc && !cnt_init;
      cnt_rd_valid <= cnt_rd_grant;
      if (cnt_ram_read) begin
        cnt_index_s1 <= cnt_ram_raddr;
      end
      cnt_near_s1 <= cnt_ram_read && cnt_inc_s1 && (cnt_index_s1 == cnt_ram_raddr);
      cnt_far_s1  <= cnt_ram_read && cnt_inc_s2 && (cnt_index_s2 == cnt_ram_raddr);

      cnt_inc_s2  <= cnt_inc_s1;
      if (cnt_inc_s1) begin
        cnt_index_s2 <= cnt_index_s1;
        cnt_sum_s2   <= cnt_value_s1 + 1'b1;
      end
      cnt_written_q <= cnt_sum_s2;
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
