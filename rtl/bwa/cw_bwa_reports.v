// Report banks and the demand table. Reports go into the bank of the current
// epoch, with a flag per allocation ID. The epoch changes at every map start,
// so the demand pass reads exactly the reports taken before its map started.
// The demand table holds each allocation's demand, credit, age and poll count
// and is written by the demand pass and by publication, never at once.
module cw_bwa_reports #(
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // initialization clears the demand table
    input wire                rep_init_valid,
    input wire [ALLOC_AW-1:0] rep_init_addr,
    input wire                rep_epoch_flip,

    // reports, taken in every cycle
    input wire        rep_valid,
    input wire [11:0] rep_alloc,
    input wire [23:0] rep_words,

    // demand and last epoch's report, data in the next cycle
    input  wire                rep_read,
    input  wire [ALLOC_AW-1:0] rep_read_alloc,
    output wire [        63:0] rep_demand,
    output wire [        23:0] rep_report,
    output reg                 rep_fresh,

    // demand writes from the demand pass or from publication
    input wire                rep_write,
    input wire [ALLOC_AW-1:0] rep_write_alloc,
    input wire [        63:0] rep_write_data
);

  `include "cw_bwa_defs.vh"

  // the table size fits the ID width, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [12:0] ALLOC_LIMIT = ALLOC_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  reg                    epoch;
  reg  [ALLOC_COUNT-1:0] fresh         [0:1];
  reg                    read_epoch_s1;
  wire                   report_bank;
  wire                   report_ok;
  wire [           23:0] bank_rdata    [0:1];

  assign report_ok   = rep_valid && ({1'b0, rep_alloc} < ALLOC_LIMIT);
  assign report_bank = rep_epoch_flip ? !epoch : epoch;

  // A report in the flip cycle belongs to the new epoch, so its flag is set
  // after the new epoch's flags are cleared.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= 1'b0;
      fresh[0] <= {ALLOC_COUNT{1'b0}};
      fresh[1] <= {ALLOC_COUNT{1'b0}};
      rep_fresh <= 1'b0;
      read_epoch_s1 <= 1'b0;
    end else begin
      if (rep_epoch_flip) begin
        epoch <= !epoch;
        fresh[!epoch] <= {ALLOC_COUNT{1'b0}};
      end
      if (report_ok) begin
        fresh[report_bank][rep_alloc[ALLOC_AW-1:0]] <= 1'b1;
      end
      if (rep_read) begin
        rep_fresh <= fresh[!epoch][rep_read_alloc];
        read_epoch_s1 <= !epoch;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      cw_ram_1r1w #(
          .WIDTH(24),
          .DEPTH(ALLOC_COUNT)
      ) u_report (
          .clk      (clk),
          .ram_read (rep_read && (epoch != bank)),
          .ram_raddr(rep_read_alloc),
          .ram_rdata(bank_rdata[bank]),
          .ram_write(report_ok && (report_bank == bank)),
          .ram_waddr(rep_alloc[ALLOC_AW-1:0]),
          .ram_wdata(rep_words)
      );
    end
  endgenerate

  assign rep_report = bank_rdata[read_epoch_s1];

  cw_ram_1r1w #(
      .WIDTH(BWA_M_W),
      .DEPTH(ALLOC_COUNT)
  ) u_demand (
      .clk      (clk),
      .ram_read (rep_read),
      .ram_raddr(rep_read_alloc),
      .ram_rdata(rep_demand),
      .ram_write(rep_init_valid || rep_write),
      .ram_waddr(rep_init_valid ? rep_init_addr : rep_write_alloc),
      .ram_wdata(rep_init_valid ? {BWA_M_W{1'b0}} : rep_write_data)
  );

endmodule
