// Merges the fixed schedule and the dynamic burst list of a map into one
// stream in line-time order. Each source is read ahead into a small FIFO, a
// burst is taken from the source whose head starts first, and its
// allocations follow until that source shows its next burst. Fixed bursts of
// ONUs that are not active are dropped with their allocations. A marker with
// the end flag follows the last entry.
module cw_bwa_merge #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter SCHED_AW = 12,
    parameter DYN_AW = 12
) (
    input wire clk,
    input wire rst_n,

    // control
    input wire                 mg_start,
    input wire [ SCHED_AW-1:0] mg_fixed_length,
    input wire [     DYN_AW:0] mg_dyn_length,
    input wire [ONU_COUNT-1:0] mg_active,

    // sources, data in the next cycle
    output wire                mg_sched_read,
    output wire [SCHED_AW-1:0] mg_sched_addr,
    input  wire [        56:0] mg_sched_rdata,
    output wire                mg_dyn_read,
    output wire [  DYN_AW-1:0] mg_dyn_addr,
    input  wire [        69:0] mg_dyn_rdata,
    output wire                mg_grant_read,
    output wire [ALLOC_AW-1:0] mg_grant_addr,
    input  wire [        76:0] mg_grant_rdata,

    // merged stream
    output wire         mg_valid,
    input  wire         mg_ready,
    output wire [109:0] mg_entry
);

  `include "cw_params.vh"
  `include "cw_bwa_defs.vh"

  localparam ONU_AW = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;

  localparam [1:0] CUR_NONE = 2'd0;
  localparam [1:0] CUR_FIXED = 2'd1;
  localparam [1:0] CUR_DYN = 2'd2;
  localparam [1:0] CUR_SKIP = 2'd3;

  reg                      running;
  reg                      end_sent;
  reg  [              1:0] current;

  // fixed reader
  reg  [     SCHED_AW-1:0] fixed_ptr;
  reg  [     SCHED_AW-1:0] fixed_length_q;
  reg                      fixed_flight;
  wire                     fixed_issue;
  wire                     fixed_push;
  wire [              2:0] fixed_count;
  wire                     fixed_head_valid;
  wire [             56:0] fixed_head;
  reg                      fixed_pop;
  wire                     fixed_done;
  wire                     fixed_in_ready;

  // dynamic reader: a burst entry, then its grants
  reg  [         DYN_AW:0] dyn_ptr;
  reg  [         DYN_AW:0] dyn_length_q;
  reg  [     ALLOC_AW-1:0] grant_ptr;
  reg  [BWA_D_COUNT_W-1:0] grants_left;
  reg                      dyn_flight;
  reg                      grant_flight;
  wire                     dyn_issue;
  wire                     grant_issue;
  wire                     dyn_push;
  wire [      BWA_E_W-1:0] dyn_in_entry;
  wire [              2:0] dyn_count;
  wire                     dyn_head_valid;
  wire [      BWA_E_W-1:0] dyn_head;
  reg                      dyn_pop;
  wire                     dyn_done;
  wire                     dyn_in_ready;
  wire                     dyn_burst_s1;

  // merge decision
  reg                      out_valid;
  reg  [      BWA_E_W-1:0] out_entry;
  wire                     fixed_first;
  wire [       ONU_AW-1:0] fixed_onu;
  reg                      burst_ended;
  reg                      pick_fixed;
  reg                      pick_dyn;

  // fixed reads while the FIFO has room for everything in flight
  assign fixed_issue = running && (fixed_ptr != fixed_length_q) &&
      ({1'b0, fixed_count} + {3'd0, fixed_flight} < 4'd3);
  assign mg_sched_read = fixed_issue;
  assign mg_sched_addr = fixed_ptr;
  assign fixed_push = fixed_flight;
  assign fixed_done = (fixed_ptr == fixed_length_q) && !fixed_flight && !fixed_head_valid;

  // A burst entry's grant count is known one cycle after its read, so the
  // next read waits for it.
  assign dyn_burst_s1 = dyn_flight;
  assign grant_issue = running && (grants_left != {BWA_D_COUNT_W{1'b0}}) && !dyn_flight &&
      ({1'b0, dyn_count} + {3'd0, grant_flight} < 4'd3);
  assign dyn_issue = running && (grants_left == {BWA_D_COUNT_W{1'b0}}) && !dyn_flight &&
      !grant_issue && (dyn_ptr != dyn_length_q) &&
      ({1'b0, dyn_count} + {3'd0, grant_flight} < 4'd3);
  assign mg_dyn_read = dyn_issue;
  assign mg_dyn_addr = dyn_ptr[DYN_AW-1:0];
  assign mg_grant_read = grant_issue;
  assign mg_grant_addr = grant_ptr;
  assign dyn_push = dyn_flight || grant_flight;
  assign dyn_done = (dyn_ptr == dyn_length_q) && (grants_left == {BWA_D_COUNT_W{1'b0}}) &&
      !dyn_flight && !grant_flight && !dyn_head_valid;

  // both list formats widened to the stream entry
  assign dyn_in_entry = dyn_burst_s1 ? {
    {(BWA_E_W - 61) {1'b0}},
    mg_dyn_rdata[BWA_D_MSG],
    mg_dyn_rdata[BWA_D_RANGING],
    mg_dyn_rdata[BWA_D_QUIET],
    1'b1,
    1'b0,
    mg_dyn_rdata[BWA_D_OVH_LO+:12],
    1'b0,
    mg_dyn_rdata[BWA_D_WORDS_LO+:17],
    mg_dyn_rdata[BWA_D_RATE],
    mg_dyn_rdata[BWA_D_ONU_LO+:8],
    mg_dyn_rdata[BWA_D_START_LO+:17]
  } : {
    mg_grant_rdata[BWA_G_AGE_LO+:8],
    1'b0,
    mg_grant_rdata[BWA_G_CREDIT_LO+:16],
    mg_grant_rdata[BWA_G_DEMAND_LO+:24],
    3'd0,
    1'b1,
    1'b1,
    27'd0,
    mg_grant_rdata[BWA_G_SIZE_LO+:17],
    mg_grant_rdata[BWA_G_ALLOC_LO+:12]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      fixed_ptr <= {SCHED_AW{1'b0}};
      fixed_length_q <= {SCHED_AW{1'b0}};
      fixed_flight <= 1'b0;
      dyn_ptr <= {(DYN_AW + 1) {1'b0}};
      dyn_length_q <= {(DYN_AW + 1) {1'b0}};
      grant_ptr <= {ALLOC_AW{1'b0}};
      grants_left <= {BWA_D_COUNT_W{1'b0}};
      dyn_flight <= 1'b0;
      grant_flight <= 1'b0;
    end else begin
      fixed_flight <= fixed_issue;
      dyn_flight   <= dyn_issue;
      grant_flight <= grant_issue;
      if (mg_start) begin
        running <= 1'b1;
        fixed_ptr <= {SCHED_AW{1'b0}};
        fixed_length_q <= mg_fixed_length;
        dyn_ptr <= {(DYN_AW + 1) {1'b0}};
        dyn_length_q <= mg_dyn_length;
        grant_ptr <= {ALLOC_AW{1'b0}};
        grants_left <= {BWA_D_COUNT_W{1'b0}};
      end else if (end_sent) begin
        running <= 1'b0;
      end
      if (fixed_issue) begin
        fixed_ptr <= fixed_ptr + 1'b1;
      end
      if (dyn_issue) begin
        dyn_ptr <= dyn_ptr + 1'b1;
      end
      if (grant_issue) begin
        grant_ptr   <= grant_ptr + 1'b1;
        grants_left <= grants_left - 1'b1;
      end
      if (dyn_burst_s1) begin
        grants_left <= mg_dyn_rdata[BWA_D_COUNT_LO+:BWA_D_COUNT_W];
      end
    end
  end

  cw_fifo #(
      .WIDTH(57),
      .DEPTH(4)
  ) u_fixed_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fixed_push),
      .fifo_in_ready (fixed_in_ready),
      .fifo_in_data  (mg_sched_rdata),
      .fifo_out_valid(fixed_head_valid),
      .fifo_out_ready(fixed_pop),
      .fifo_out_data (fixed_head),
      .fifo_count    (fixed_count)
  );

  cw_fifo #(
      .WIDTH(BWA_E_W),
      .DEPTH(4)
  ) u_dyn_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (dyn_push),
      .fifo_in_ready (dyn_in_ready),
      .fifo_in_data  (dyn_in_entry),
      .fifo_out_valid(dyn_head_valid),
      .fifo_out_ready(dyn_pop),
      .fifo_out_data (dyn_head),
      .fifo_count    (dyn_count)
  );

  // the readers keep count of the FIFO room themselves
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = fixed_in_ready ^ dyn_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fixed_onu = fixed_head[BWA_S_ONU_LO+:ONU_AW];
  assign fixed_first = !dyn_head_valid ||
      (fixed_head[BWA_S_START_LO+:17] < dyn_head[BWA_S_START_LO+:17]);

  // The burst being sent ends where its source shows the next burst, and
  // the next one is picked in the same cycle.
  always @(*) begin
    case (current)
      CUR_FIXED, CUR_SKIP:
      burst_ended = (fixed_head_valid && !fixed_head[BWA_S_KIND]) || fixed_done;
      CUR_DYN: burst_ended = (dyn_head_valid && !dyn_head[BWA_S_KIND]) || dyn_done;
      default: burst_ended = 1'b1;
    endcase
  end

  // pick, forward or drop the heads
  always @(*) begin
    fixed_pop = 1'b0;
    dyn_pop = 1'b0;
    out_valid = 1'b0;
    pick_fixed = 1'b0;
    pick_dyn = 1'b0;
    out_entry = {{(BWA_E_W - 57) {1'b0}}, fixed_head};
    if (!burst_ended) begin
      if (current == CUR_DYN) begin
        out_entry = dyn_head;
        out_valid = dyn_head_valid;
        dyn_pop   = dyn_head_valid && mg_ready;
      end else begin
        out_valid = fixed_head_valid && (current == CUR_FIXED);
        fixed_pop = fixed_head_valid && ((current == CUR_SKIP) || mg_ready);
      end
    end else if (fixed_head_valid && (dyn_head_valid || dyn_done) && fixed_first) begin
      if (mg_active[fixed_onu]) begin
        out_valid = 1'b1;
        fixed_pop = mg_ready;
      end else begin
        fixed_pop = 1'b1;
      end
      pick_fixed = fixed_pop;
    end else if (dyn_head_valid && (fixed_head_valid || fixed_done)) begin
      out_entry = dyn_head;
      out_valid = 1'b1;
      dyn_pop   = mg_ready;
      pick_dyn  = dyn_pop;
    end else if (running && fixed_done && dyn_done && !end_sent) begin
      out_entry = {BWA_E_W{1'b0}};
      out_entry[BWA_E_END] = 1'b1;
      out_valid = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current  <= CUR_NONE;
      end_sent <= 1'b0;
    end else begin
      if (mg_start) begin
        current  <= CUR_NONE;
        end_sent <= 1'b0;
      end else if (pick_fixed) begin
        current <= mg_active[fixed_onu] ? CUR_FIXED : CUR_SKIP;
      end else if (pick_dyn) begin
        current <= CUR_DYN;
      end else if (burst_ended) begin
        current <= CUR_NONE;
        if (out_valid && out_entry[BWA_E_END] && mg_ready) begin
          end_sent <= 1'b1;
        end
      end
    end
  end

  assign mg_valid = out_valid;
  assign mg_entry = out_entry;

endmodule
