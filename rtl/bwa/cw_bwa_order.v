// Dynamic list of a table being committed: its non-fixed allocations sorted
// by ONU, ascending ID within an ONU. The commit check's gather pass (highest
// ID first) is counted per ONU and kept in a scratch list. A prefix sum then
// gives each ONU its place, and the scratch list is scattered backwards into
// the shadow bank while the check places the fixed bursts.
module cw_bwa_order #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire ord_start,
    input  wire ord_abort,
    output reg  ord_done,

    // gather stream of the check
    input wire                ord_gather_valid,
    input wire [ALLOC_AW-1:0] ord_gather_alloc,
    input wire [  ONU_AW-1:0] ord_gather_onu,
    input wire                ord_gather_fixed,
    input wire                ord_gather_end,

    // results, written into the shadow bank
    output reg                       ord_list_write,
    output reg [       ALLOC_AW-1:0] ord_list_addr,
    output reg [ALLOC_AW+ONU_AW-1:0] ord_list_wdata,
    output reg                       ord_onu_write,
    output reg [         ONU_AW-1:0] ord_onu_addr,
    output reg [     2*ALLOC_AW+1:0] ord_onu_wdata,
    output reg [      ONU_COUNT-1:0] ord_has_fixed,
    output reg [         ALLOC_AW:0] ord_length
);

  localparam [1:0] ORD_IDLE = 2'd0;
  localparam [1:0] ORD_GATHER = 2'd1;
  localparam [1:0] ORD_PREFIX = 2'd2;
  localparam [1:0] ORD_SCATTER = 2'd3;

  // the ONU count fits the index, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [ONU_AW:0] ONU_END = ONU_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  reg     [                1:0] ord_state;
  reg     [         ALLOC_AW:0] scratch_count;
  reg     [         ALLOC_AW:0] onu_fill         [0:ONU_COUNT-1];
  reg     [         ALLOC_AW:0] prefix_sum;
  reg     [           ONU_AW:0] prefix_onu;
  reg     [         ALLOC_AW:0] scatter_index;
  reg                           scatter_valid_s1;
  reg                           scratch_write;
  reg     [       ALLOC_AW-1:0] scratch_waddr;
  reg     [ALLOC_AW+ONU_AW-1:0] scratch_wdata;
  wire                          scratch_read;
  wire    [ALLOC_AW+ONU_AW-1:0] scratch_rdata;
  wire    [         ONU_AW-1:0] scatter_onu_s1;
  wire    [         ALLOC_AW:0] scatter_slot_s1;
  integer                       onu;

  assign scratch_read = (ord_state == ORD_SCATTER) && (scatter_index != scratch_count) && !ord_abort &&
      !ord_start;
  assign scatter_onu_s1 = scratch_rdata[ALLOC_AW+:ONU_AW];
  assign scatter_slot_s1 = onu_fill[scatter_onu_s1] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_state <= ORD_IDLE;
      ord_done <= 1'b0;
      ord_list_write <= 1'b0;
      ord_list_addr <= {ALLOC_AW{1'b0}};
      ord_list_wdata <= {(ALLOC_AW + ONU_AW) {1'b0}};
      ord_onu_write <= 1'b0;
      ord_onu_addr <= {ONU_AW{1'b0}};
      ord_onu_wdata <= {(2 * ALLOC_AW + 2) {1'b0}};
      ord_has_fixed <= {ONU_COUNT{1'b0}};
      ord_length <= {(ALLOC_AW + 1) {1'b0}};
      scratch_count <= {(ALLOC_AW + 1) {1'b0}};
      prefix_sum <= {(ALLOC_AW + 1) {1'b0}};
      prefix_onu <= {(ONU_AW + 1) {1'b0}};
      scatter_index <= {(ALLOC_AW + 1) {1'b0}};
      scatter_valid_s1 <= 1'b0;
      scratch_write <= 1'b0;
      scratch_waddr <= {ALLOC_AW{1'b0}};
      scratch_wdata <= {(ALLOC_AW + ONU_AW) {1'b0}};
      for (onu = 0; onu < ONU_COUNT; onu = onu + 1) begin
        onu_fill[onu] <= {(ALLOC_AW + 1) {1'b0}};
      end
    end else begin
      ord_done <= 1'b0;
      ord_list_write <= 1'b0;
      ord_onu_write <= 1'b0;
      scratch_write <= 1'b0;
      scatter_valid_s1 <= scratch_read;

      // a new check restarts the sort, whatever state a refused one left
      if (ord_abort) begin
        ord_state <= ORD_IDLE;
        scatter_valid_s1 <= 1'b0;
      end else if (ord_start) begin
        ord_state <= ORD_GATHER;
        scatter_valid_s1 <= 1'b0;
        ord_has_fixed <= {ONU_COUNT{1'b0}};
        scratch_count <= {(ALLOC_AW + 1) {1'b0}};
        for (onu = 0; onu < ONU_COUNT; onu = onu + 1) begin
          onu_fill[onu] <= {(ALLOC_AW + 1) {1'b0}};
        end
      end else begin
        case (ord_state)
          ORD_IDLE: ;

          // count per ONU and keep the non-fixed entries
          ORD_GATHER: begin
            if (ord_gather_valid && ord_gather_fixed) begin
              ord_has_fixed[ord_gather_onu] <= 1'b1;
            end
            if (ord_gather_valid && !ord_gather_fixed) begin
              onu_fill[ord_gather_onu] <= onu_fill[ord_gather_onu] + 1'b1;
              scratch_write <= 1'b1;
              scratch_waddr <= scratch_count[ALLOC_AW-1:0];
              scratch_wdata <= {ord_gather_onu, ord_gather_alloc};
              scratch_count <= scratch_count + 1'b1;
            end
            if (ord_gather_end) begin
              prefix_sum <= {(ALLOC_AW + 1) {1'b0}};
              prefix_onu <= {(ONU_AW + 1) {1'b0}};
              ord_state  <= ORD_PREFIX;
            end
          end

          // each ONU's first slot, and the fill pointer at its end
          ORD_PREFIX: begin
            if (prefix_onu == ONU_END) begin
              scatter_index <= {(ALLOC_AW + 1) {1'b0}};
              ord_state <= ORD_SCATTER;
            end else begin
              ord_onu_write <= 1'b1;
              ord_onu_addr <= prefix_onu[ONU_AW-1:0];
              ord_onu_wdata <= {prefix_sum, onu_fill[prefix_onu[ONU_AW-1:0]]};
              onu_fill[prefix_onu[ONU_AW-1:0]] <= prefix_sum + onu_fill[prefix_onu[ONU_AW-1:0]];
              prefix_sum <= prefix_sum + onu_fill[prefix_onu[ONU_AW-1:0]];
              prefix_onu <= prefix_onu + 1'b1;
            end
          end

          // The scratch list runs from the highest ID down, so filling
          // each ONU's slots from the end leaves them in ascending order.
          default: begin
            if (scratch_read) begin
              scatter_index <= scatter_index + 1'b1;
            end
            if (scatter_valid_s1) begin
              onu_fill[scatter_onu_s1] <= scatter_slot_s1;
              ord_list_write <= 1'b1;
              ord_list_addr <= scatter_slot_s1[ALLOC_AW-1:0];
              ord_list_wdata <= scratch_rdata;
            end
            if ((scatter_index == scratch_count) && !scatter_valid_s1) begin
              ord_length <= scratch_count;
              ord_done   <= 1'b1;
              ord_state  <= ORD_IDLE;
            end
          end
        endcase
      end
    end
  end

  cw_ram_1r1w #(
      .WIDTH(ALLOC_AW + ONU_AW),
      .DEPTH(ALLOC_COUNT)
  ) u_scratch (
      .clk      (clk),
      .ram_read (scratch_read),
      .ram_raddr(scatter_index[ALLOC_AW-1:0]),
      .ram_rdata(scratch_rdata),
      .ram_write(scratch_write),
      .ram_waddr(scratch_waddr),
      .ram_wdata(scratch_wdata)
  );

endmodule
