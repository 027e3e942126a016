// Gather of the commit check. It reads the shadow table from the highest
// allocation ID down and links the enabled fixed allocations of each enabled
// ONU into a list, so that every list comes out in ascending ID order. It
// keeps the list heads, marks the ONUs that have a list, counts their
// structures and hands every allocation that takes part to the list sort.
module cw_bwa_gather #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // control, while the check is in its gather state
    input  wire                gth_start,
    input  wire                gth_abort,
    input  wire                gth_gather_state,
    output reg  [ALLOC_AW+3:0] gth_structures,
    output wire                gth_idle,

    // shadow table reads, data one cycle later
    output reg                 gth_issue,
    output reg  [ALLOC_AW-1:0] gth_addr,
    output reg                 gth_v1,
    output wire [  ONU_AW-1:0] gth_onu_s1,
    input  wire [        13:0] gth_alloc_a0,
    input  wire [        21:0] cmp_onu_rdata,

    // lists: heads by ONU and the next link of each allocation
    output reg  [ONU_COUNT-1:0] gth_onu_has,
    input  wire [   ONU_AW-1:0] gth_place_onu,
    output wire [ ALLOC_AW-1:0] gth_place_head,
    input  wire [   ONU_AW-1:0] gth_burst_onu,
    output wire [ ALLOC_AW-1:0] gth_burst_head,
    input  wire                 gth_next_read,
    input  wire [ ALLOC_AW-1:0] gth_next_raddr,
    output wire [   ALLOC_AW:0] gth_next_rdata,

    // every allocation that takes part in the map
    output wire                cmp_gather_valid,
    output wire [ALLOC_AW-1:0] cmp_gather_alloc,
    output wire [  ONU_AW-1:0] cmp_gather_onu,
    output wire                cmp_gather_fixed,
    output wire                cmp_gather_end
);

  `include "cw_bwa_defs.vh"

  localparam [ALLOC_AW-1:0] ALLOC_LAST = ALLOC_COUNT[ALLOC_AW-1:0] - 1'b1;
  // the ONU count fits the width, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [8:0] ONU_LIMIT = ONU_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  reg                 gather_v2;
  reg  [ALLOC_AW-1:0] gather_a1;
  reg  [ALLOC_AW-1:0] gather_a2;
  reg  [         2:0] gather_km1_s2;
  reg  [  ONU_AW-1:0] gather_onu_s2;
  reg                 gather_ok_s2;
  reg                 gather_any_s2;
  reg                 gather_fixed_s2;
  reg  [ALLOC_AW-1:0] onu_head        [0:ONU_COUNT-1];
  wire [         7:0] gather_onu_s1;
  wire                gather_ok_s1;
  wire                gather_any_s1;
  wire                gather_take;

  // list links
  reg                 next_write;
  reg  [ALLOC_AW-1:0] next_waddr;
  reg  [  ALLOC_AW:0] next_wdata;

  assign gather_onu_s1 = gth_alloc_a0[BWA_A0_ONU_LO+:8];
  assign gth_onu_s1 = gather_onu_s1[ONU_AW-1:0];
  assign gather_ok_s1 = gth_alloc_a0[BWA_A0_EN] &&
      (gth_alloc_a0[BWA_A0_CLASS_LO+:2] == BWA_CLASS_FIXED) && ({1'b0, gather_onu_s1} < ONU_LIMIT);
  assign gather_take = gather_v2 && gather_ok_s2 && cmp_onu_rdata[BWA_P_EN];
  assign gather_any_s1 = gth_alloc_a0[BWA_A0_EN] && ({1'b0, gather_onu_s1} < ONU_LIMIT);
  assign gth_idle = !gth_issue && !gth_v1 && !gather_v2;
  assign gth_place_head = onu_head[gth_place_onu];
  assign gth_burst_head = onu_head[gth_burst_onu];

  assign cmp_gather_valid = gather_v2 && gather_any_s2 && cmp_onu_rdata[BWA_P_EN] &&
      gth_gather_state;
  assign cmp_gather_alloc = gather_a2;
  assign cmp_gather_onu = gather_onu_s2;
  assign cmp_gather_fixed = gather_fixed_s2;
  assign cmp_gather_end = gth_gather_state && !gth_issue && !gth_v1 && !gather_v2 && !gth_abort;

  // issue, table data, profile data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gth_structures <= {(ALLOC_AW + 4) {1'b0}};
      gth_issue <= 1'b0;
      gth_addr <= {ALLOC_AW{1'b0}};
      gth_v1 <= 1'b0;
      gth_onu_has <= {ONU_COUNT{1'b0}};
      gather_v2 <= 1'b0;
      gather_a1 <= {ALLOC_AW{1'b0}};
      gather_a2 <= {ALLOC_AW{1'b0}};
      gather_km1_s2 <= 3'd0;
      gather_onu_s2 <= {ONU_AW{1'b0}};
      gather_ok_s2 <= 1'b0;
      gather_any_s2 <= 1'b0;
      gather_fixed_s2 <= 1'b0;
    end else begin
      gth_v1 <= gth_issue && gth_gather_state;
      gather_a1 <= gth_addr;
      gather_v2 <= gth_v1;
      gather_a2 <= gather_a1;
      gather_km1_s2 <= gth_alloc_a0[BWA_A0_KM1_LO+:3];
      gather_onu_s2 <= gth_onu_s1;
      gather_ok_s2 <= gather_ok_s1;
      gather_any_s2 <= gather_any_s1;
      gather_fixed_s2 <= (gth_alloc_a0[BWA_A0_CLASS_LO+:2] == BWA_CLASS_FIXED);
      if (gather_take) begin
        gth_onu_has[gather_onu_s2] <= 1'b1;
        gth_structures <= gth_structures + {{(ALLOC_AW + 1) {1'b0}}, gather_km1_s2} + 1'b1;
      end

      if (gth_abort) begin
        gth_issue <= 1'b0;
      end else if (gth_start) begin
        gth_structures <= {(ALLOC_AW + 4) {1'b0}};
        gth_onu_has <= {ONU_COUNT{1'b0}};
        gth_addr <= ALLOC_LAST;
        gth_issue <= 1'b1;
      end else if (gth_gather_state && gth_issue) begin
        if (gth_addr == {ALLOC_AW{1'b0}}) begin
          gth_issue <= 1'b0;
        end else begin
          gth_addr <= gth_addr - 1'b1;
        end
      end
    end
  end

  // The link write is registered once more, which keeps the profile RAM's
  // output off the list RAM's write pins. The placement reads the lists two
  // cycles after the last link at the earliest.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_write <= 1'b0;
    end else begin
      next_write <= gather_take;
    end
  end

  // list heads and links, written without reset
  always @(posedge clk) begin
    next_waddr <= gather_a2;
    next_wdata <= {gth_onu_has[gather_onu_s2], onu_head[gather_onu_s2]};
    if (gather_take) begin
      onu_head[gather_onu_s2] <= gather_a2;
    end
  end

  cw_ram_1r1w #(
      .WIDTH(ALLOC_AW + 1),
      .DEPTH(ALLOC_COUNT)
  ) u_next (
      .clk      (clk),
      .ram_read (gth_next_read),
      .ram_raddr(gth_next_raddr),
      .ram_rdata(gth_next_rdata),
      .ram_write(next_write),
      .ram_waddr(next_waddr),
      .ram_wdata(next_wdata)
  );

endmodule
