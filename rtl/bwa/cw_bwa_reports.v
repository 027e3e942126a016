// Report banks, kept grants and the demand table. Reports go into the bank
// of the current epoch, which changes at every map start, so the demand pass
// reads exactly the reports taken before its map started. Each report is
// stored with the map it came from, told from its burst's sequence number,
// and the grants of the five most recent maps are kept per allocation so that
// the demand pass can take the ones the ONU had not seen off its report. A
// report older than the map just before them is dropped and flagged as stale.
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
    input wire [15:0] rep_seq,

    // grants as they are published
    input wire                rep_keep_start,
    input wire [        15:0] rep_keep_first,
    input wire                rep_keep_valid,
    input wire [ALLOC_AW-1:0] rep_keep_alloc,
    input wire [        16:0] rep_keep_size,

    // demand in the next cycle; last epoch's report, less the grants that
    // crossed it, and its flag four cycles after the read
    input  wire                rep_read,
    input  wire [ALLOC_AW-1:0] rep_read_alloc,
    input  wire                rep_report_read,
    output wire [        63:0] rep_demand,
    output reg  [        23:0] rep_report,
    output reg                 rep_fresh,
    output reg                 rep_stale,

    // demand writes from the demand pass or from publication
    input wire                rep_write,
    input wire [ALLOC_AW-1:0] rep_write_alloc,
    input wire [        63:0] rep_write_data
);

  `include "cw_bwa_defs.vh"

  localparam KEPT = 5;

  // the table size fits the ID width, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [12:0] ALLOC_LIMIT = ALLOC_COUNT;
  /* verilator lint_on WIDTHTRUNC */

  reg                    epoch;
  reg  [ALLOC_COUNT-1:0] fresh           [0:1];
  reg                    read_epoch_s1;
  wire                   report_ok;
  wire                   report_bank;
  wire [           26:0] bank_rdata      [0:1];

  // report taken, then stored with its map
  reg                    arrive_valid;
  reg                    arrive_bank;
  reg  [   ALLOC_AW-1:0] arrive_alloc;
  reg  [           23:0] arrive_words;
  reg  [           15:0] arrive_seq;
  reg  [            2:0] arrive_later;
  wire [           15:0] first_ahead     [0:KEPT-1];
  wire [            2:0] arrive_map;

  // kept grants: a slot per map, in turn
  reg  [            2:0] keep_slot;
  reg  [            2:0] keep_map;
  reg  [           15:0] keep_first      [0:KEPT-1];
  reg  [       KEPT-1:0] keep_used;
  reg  [           15:0] retired_first;
  reg                    retired_used;
  wire [           15:0] retired_ahead;
  reg  [ALLOC_COUNT-1:0] keep_flag       [0:KEPT-1];
  wire [           16:0] keep_rdata      [0:KEPT-1];
  wire [            2:0] keep_next;
  wire [           16:0] keep_words;
  reg  [       KEPT-1:0] keep_flag_s1;
  reg  [            2:0] keep_age        [0:KEPT-1];

  // take-off pipeline behind the read
  reg                    take_s1;
  reg                    take_s2;
  reg                    take_s3;
  wire [           26:0] report_rdata;
  wire [            2:0] report_after;
  reg  [           16:0] masked_s2       [0:KEPT-1];
  reg  [           23:0] report_s2;
  reg                    fresh_s2;
  reg                    stale_s2;
  reg  [           18:0] pair_low_s3;
  reg  [           18:0] pair_high_s3;
  reg  [           23:0] report_s3;
  reg                    fresh_s3;
  reg                    stale_s3;
  reg                    fresh_s1;
  wire [           25:0] rest_s3;
  integer                k;
  integer                ahead;

  assign report_ok   = rep_valid && ({1'b0, rep_alloc} < ALLOC_LIMIT);
  assign report_bank = rep_epoch_flip ? !epoch : epoch;
  assign keep_next   = (keep_slot == 3'd4) ? 3'd0 : keep_slot + 3'd1;

  // A grant is kept one word short, because one that ends in a cut frame
  // lowers the ONU's backlog by one word less (the rest needs a new header).
  // Taking off the full size would leave a short tail that grants of one
  // word, which carry no data, can never drain.
  assign keep_words  = (rep_keep_size == 17'd0) ? 17'd0 : rep_keep_size - 17'd1;

  // The map of a report is the newest kept map, less one for every kept map
  // whose first descriptor comes after the report's. Slots not yet used
  // since reset do not count. The map that last left the slots counts as a
  // sixth, so that a report from before it can be told apart as stale.
  genvar slot;
  generate
    for (slot = 0; slot < KEPT; slot = slot + 1) begin : g_ahead
      assign first_ahead[slot] = keep_first[slot] - arrive_seq;
    end
  endgenerate

  assign retired_ahead = retired_first - arrive_seq;

  always @(*) begin
    arrive_later = 3'd0;
    for (ahead = 0; ahead < KEPT; ahead = ahead + 1) begin
      if (keep_used[ahead] && (first_ahead[ahead] != 16'd0) && !first_ahead[ahead][15]) begin
        arrive_later = arrive_later + 3'd1;
      end
    end
    if (retired_used && (retired_ahead != 16'd0) && !retired_ahead[15]) begin
      arrive_later = arrive_later + 3'd1;
    end
  end

  assign arrive_map = keep_map - arrive_later;

  // A report in the flip cycle belongs to the new epoch. Its bank is chosen
  // as it is taken and it is written a cycle later, after the new epoch's
  // flags are cleared.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= 1'b0;
      fresh[0] <= {ALLOC_COUNT{1'b0}};
      fresh[1] <= {ALLOC_COUNT{1'b0}};
      read_epoch_s1 <= 1'b0;
      fresh_s1 <= 1'b0;
      arrive_valid <= 1'b0;
      arrive_bank <= 1'b0;
      arrive_alloc <= {ALLOC_AW{1'b0}};
      arrive_words <= 24'd0;
      arrive_seq <= 16'd0;
    end else begin
      arrive_valid <= report_ok;
      if (report_ok) begin
        arrive_bank  <= report_bank;
        arrive_alloc <= rep_alloc[ALLOC_AW-1:0];
        arrive_words <= rep_words;
        arrive_seq   <= rep_seq;
      end
      if (rep_epoch_flip) begin
        epoch <= !epoch;
        fresh[!epoch] <= {ALLOC_COUNT{1'b0}};
      end
      if (arrive_valid) begin
        fresh[arrive_bank][arrive_alloc] <= 1'b1;
      end
      if (rep_report_read) begin
        read_epoch_s1 <= !epoch;
        fresh_s1 <= fresh[!epoch][rep_read_alloc];
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      cw_ram_1r1w #(
          .WIDTH(27),
          .DEPTH(ALLOC_COUNT)
      ) u_report (
          .clk      (clk),
          .ram_read (rep_report_read && (epoch != bank)),
          .ram_raddr(rep_read_alloc),
          .ram_rdata(bank_rdata[bank]),
          .ram_write(arrive_valid && (arrive_bank == bank)),
          .ram_waddr(arrive_alloc),
          .ram_wdata({arrive_map, arrive_words})
      );
    end
  endgenerate

  // Publication takes the next slot as it starts. Its grants are flagged,
  // so grants of an older map in the slot read as 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_slot <= 3'd4;
      keep_map <= 3'd7;
      keep_used <= {KEPT{1'b0}};
      retired_first <= 16'd0;
      retired_used <= 1'b0;
      for (k = 0; k < KEPT; k = k + 1) begin
        keep_first[k] <= 16'd0;
        keep_flag[k]  <= {ALLOC_COUNT{1'b0}};
      end
    end else begin
      if (rep_keep_start) begin
        keep_slot <= keep_next;
        keep_map <= keep_map + 3'd1;
        retired_first <= keep_first[keep_next];
        retired_used <= keep_used[keep_next];
        keep_first[keep_next] <= rep_keep_first;
        keep_used[keep_next] <= 1'b1;
        keep_flag[keep_next] <= {ALLOC_COUNT{1'b0}};
      end else if (rep_keep_valid) begin
        keep_flag[keep_slot][rep_keep_alloc] <= 1'b1;
      end
    end
  end

  generate
    for (slot = 0; slot < KEPT; slot = slot + 1) begin : g_keep
      cw_ram_1r1w #(
          .WIDTH(17),
          .DEPTH(ALLOC_COUNT)
      ) u_grant (
          .clk      (clk),
          .ram_read (rep_report_read),
          .ram_raddr(rep_read_alloc),
          .ram_rdata(keep_rdata[slot]),
          .ram_write(rep_keep_valid && (keep_slot == slot)),
          .ram_waddr(rep_keep_alloc),
          .ram_wdata(keep_words)
      );
    end
  endgenerate

  // stage 1: flags read with the RAMs, and each slot's age in maps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= 1'b0;
      rep_fresh <= 1'b0;
      rep_stale <= 1'b0;
      keep_flag_s1 <= {KEPT{1'b0}};
      for (k = 0; k < KEPT; k = k + 1) begin
        keep_age[k] <= 3'd0;
      end
    end else begin
      take_s1 <= rep_report_read;
      if (rep_report_read) begin
        for (k = 0; k < KEPT; k = k + 1) begin
          keep_flag_s1[k] <= keep_flag[k][rep_read_alloc];
          keep_age[k] <= (keep_slot >= k[2:0]) ? keep_slot - k[2:0] : keep_slot + 3'd5 - k[2:0];
        end
      end
      rep_stale <= take_s3 && fresh_s3 && stale_s3;
      if (take_s3) begin
        rep_fresh <= fresh_s3 && !stale_s3;
      end
    end
  end

  assign report_rdata = bank_rdata[read_epoch_s1];
  assign report_after = keep_map - report_rdata[26:24];

  // stage 2: grants of the maps after the report's, stage 3: their sum,
  // stage 4: the report less the sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s2 <= 1'b0;
      take_s3 <= 1'b0;
      report_s2 <= 24'd0;
      fresh_s2 <= 1'b0;
      stale_s2 <= 1'b0;
      pair_low_s3 <= 19'd0;
      pair_high_s3 <= 19'd0;
      report_s3 <= 24'd0;
      fresh_s3 <= 1'b0;
      stale_s3 <= 1'b0;
      rep_report <= 24'd0;
      for (k = 0; k < KEPT; k = k + 1) begin
        masked_s2[k] <= 17'd0;
      end
    end else begin
      take_s2 <= take_s1;
      take_s3 <= take_s2;
      if (take_s1) begin
        report_s2 <= report_rdata[23:0];
        fresh_s2  <= fresh_s1;
        stale_s2  <= (report_after > 3'd5);
        for (k = 0; k < KEPT; k = k + 1) begin
          masked_s2[k] <= (keep_flag_s1[k] && (keep_age[k] < report_after)) ? keep_rdata[k] : 17'd0;
        end
      end
      if (take_s2) begin
        pair_low_s3 <= {2'd0, masked_s2[0]} + {2'd0, masked_s2[1]};
        pair_high_s3 <= {2'd0, masked_s2[2]} + {2'd0, masked_s2[3]} + {2'd0, masked_s2[4]};
        report_s3 <= report_s2;
        fresh_s3 <= fresh_s2;
        stale_s3 <= stale_s2;
      end
      if (take_s3) begin
        rep_report <= (rest_s3[25:24] != 2'd0) ? 24'd0 : rest_s3[23:0];
      end
    end
  end

  assign rest_s3 = {2'd0, report_s3} - {7'd0, pair_low_s3} - {7'd0, pair_high_s3};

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
