// Double-banked allocation table and ONU burst profiles. The shadow bank
// (not the active one) is reached by software and by the commit check; the
// active bank is read by the per-frame message, demand and grant passes.
module cw_bwa_tables #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT),
    parameter INIT_AW = (ALLOC_AW > ONU_AW) ? ALLOC_AW : ONU_AW
) (
    input wire clk,
    input wire rst_n,
    input wire tbl_bank,

    // initialization clears both banks
    input wire               tbl_init_valid,
    input wire [INIT_AW-1:0] tbl_init_addr,

    // shadow allocation entries
    input  wire                tbl_alloc_en,
    input  wire                tbl_alloc_write,
    input  wire [         1:0] tbl_alloc_word,
    input  wire [ALLOC_AW-1:0] tbl_alloc_addr,
    input  wire [        31:0] tbl_alloc_wdata,
    output wire [        13:0] tbl_alloc_a0,
    output wire [        16:0] tbl_alloc_size,
    output wire [        31:0] tbl_alloc_rates,
    output wire [         7:0] tbl_alloc_weight,

    // shadow ONU profiles
    input  wire              tbl_onu_en,
    input  wire              tbl_onu_write,
    input  wire [ONU_AW-1:0] tbl_onu_addr,
    input  wire [      21:0] tbl_onu_wdata,
    output wire [      21:0] tbl_onu_rdata,

    // active ONU profiles
    input  wire              tbl_act_en,
    input  wire [ONU_AW-1:0] tbl_act_addr,
    output wire [      21:0] tbl_act_rdata,

    // active allocation entries
    input  wire                tbl_aact_en,
    input  wire [ALLOC_AW-1:0] tbl_aact_addr,
    output wire [        13:0] tbl_aact_a0,
    output wire [        31:0] tbl_aact_rates,
    output wire [         7:0] tbl_aact_weight
);

  `include "cw_bwa_defs.vh"

  // ONU_COUNT fits the initialization counter, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [INIT_AW:0] ONU_LIMIT = ONU_COUNT;
  /* verilator lint_on WIDTHTRUNC */
  reg         tbl_shadow_s1;
  wire [13:0] bank_a0       [0:1];
  wire [16:0] bank_size     [0:1];
  wire [31:0] bank_rates    [0:1];
  wire [ 7:0] bank_weight   [0:1];
  wire [21:0] bank_onu      [0:1];

  // bank that answered the reads of the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_shadow_s1 <= 1'b0;
    end else begin
      tbl_shadow_s1 <= !tbl_bank;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire shadow = (tbl_bank != bank);
      wire alloc_en = tbl_init_valid || (shadow ? tbl_alloc_en : tbl_aact_en);
      wire alloc_write = tbl_init_valid || (shadow && tbl_alloc_write);
      wire [ALLOC_AW-1:0] alloc_addr = tbl_init_valid ? tbl_init_addr[ALLOC_AW-1:0] :
          (shadow ? tbl_alloc_addr : tbl_aact_addr);
      wire [31:0] alloc_wdata = tbl_init_valid ? 32'd0 : tbl_alloc_wdata;
      wire onu_init = tbl_init_valid && ({1'b0, tbl_init_addr} < ONU_LIMIT);
      wire onu_en = onu_init || (shadow ? tbl_onu_en : tbl_act_en);
      wire onu_write = onu_init || (shadow && tbl_onu_write);
      wire [  ONU_AW-1:0] onu_addr = tbl_init_valid ? tbl_init_addr[ONU_AW-1:0] :
          (shadow ? tbl_onu_addr : tbl_act_addr);
      wire [21:0] onu_wdata = tbl_init_valid ? 22'd0 : tbl_onu_wdata;
      wire [3:0] word_write = tbl_init_valid ? 4'hf : (4'h1 << tbl_alloc_word);

      cw_ram_sp #(
          .WIDTH(BWA_A0_W),
          .DEPTH(ALLOC_COUNT)
      ) u_a0 (
          .clk      (clk),
          .ram_en   (alloc_en && (!alloc_write || word_write[0])),
          .ram_write(alloc_write),
          .ram_addr (alloc_addr),
          .ram_wdata({alloc_wdata[31], alloc_wdata[29:28], alloc_wdata[26:24], alloc_wdata[7:0]}),
          .ram_rdata(bank_a0[bank])
      );

      cw_ram_sp #(
          .WIDTH(BWA_SIZE_W),
          .DEPTH(ALLOC_COUNT)
      ) u_size (
          .clk      (clk),
          .ram_en   (alloc_en && (!alloc_write || word_write[1])),
          .ram_write(alloc_write),
          .ram_addr (alloc_addr),
          .ram_wdata(alloc_wdata[BWA_SIZE_W-1:0]),
          .ram_rdata(bank_size[bank])
      );

      cw_ram_sp #(
          .WIDTH(BWA_RATES_W),
          .DEPTH(ALLOC_COUNT)
      ) u_rates (
          .clk      (clk),
          .ram_en   (alloc_en && (!alloc_write || word_write[2])),
          .ram_write(alloc_write),
          .ram_addr (alloc_addr),
          .ram_wdata(alloc_wdata),
          .ram_rdata(bank_rates[bank])
      );

      cw_ram_sp #(
          .WIDTH(BWA_WEIGHT_W),
          .DEPTH(ALLOC_COUNT)
      ) u_weight (
          .clk      (clk),
          .ram_en   (alloc_en && (!alloc_write || word_write[3])),
          .ram_write(alloc_write),
          .ram_addr (alloc_addr),
          .ram_wdata(alloc_wdata[BWA_WEIGHT_W-1:0]),
          .ram_rdata(bank_weight[bank])
      );

      cw_ram_sp #(
          .WIDTH(BWA_P_W),
          .DEPTH(ONU_COUNT)
      ) u_onu (
          .clk      (clk),
          .ram_en   (onu_en),
          .ram_write(onu_write),
          .ram_addr (onu_addr),
          .ram_wdata(onu_wdata),
          .ram_rdata(bank_onu[bank])
      );
    end
  endgenerate

  assign tbl_alloc_a0 = bank_a0[tbl_shadow_s1];
  assign tbl_alloc_size = bank_size[tbl_shadow_s1];
  assign tbl_alloc_rates = bank_rates[tbl_shadow_s1];
  assign tbl_alloc_weight = bank_weight[tbl_shadow_s1];
  assign tbl_onu_rdata = bank_onu[tbl_shadow_s1];
  assign tbl_act_rdata = bank_onu[!tbl_shadow_s1];
  assign tbl_aact_a0 = bank_a0[!tbl_shadow_s1];
  assign tbl_aact_rates = bank_rates[!tbl_shadow_s1];
  assign tbl_aact_weight = bank_weight[!tbl_shadow_s1];

endmodule
