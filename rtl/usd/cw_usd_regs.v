// Global event counters and the configuration port of the upstream
// deframer. Direct registers answer in the cycle after the request, and
// per-port-ID and per-allocation-ID reads are passed to reassembly and to
// the loss counts.
module cw_usd_regs #(
    parameter ALLOC_COUNT = 1024,
    parameter PORT_COUNT = 4096,
    parameter USR_CELLS = 65536,
    parameter CELL_W = $clog2(USR_CELLS),
    parameter FIFO_COUNT_W = $clog2(USR_CELLS + 4)
) (
    clk,
    rst_n,
    cnt_burst,
    cnt_bh_bad,
    cnt_hec_fixed,
    cnt_msg_sent,
    cnt_msg_discarded,
    cnt_unmatched,
    split_discovery,
    split_tokens,
    cnt_ah_bad,
    cnt_rpt_suppressed,
    cnt_eh_bad,
    free_mark,
    free_count,
    age_limit,
    port_cfg_req,
    port_cfg_ack,
    port_cfg_data,
    alloc_cfg_req,
    alloc_cfg_ack,
    alloc_cfg_loss,
    alloc_cfg_skip,
    usd_cfg_req,
    usd_cfg_write,
    usd_cfg_addr,
    usd_cfg_wdata,
    usd_cfg_ack,
    usd_cfg_rdata,
    usd_cfg_error
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  localparam [CELL_W:0] CELLS_TOTAL = USR_CELLS[CELL_W:0];

  input wire clk;
  input wire rst_n;
  // events to count
  input wire cnt_burst;
  input wire cnt_bh_bad;
  input wire cnt_hec_fixed;
  input wire cnt_msg_sent;
  input wire cnt_msg_discarded;
  input wire cnt_unmatched;
  input wire split_discovery;
  input wire [CW_RES_ITER_W-1:0] split_tokens;
  input wire cnt_ah_bad;
  input wire cnt_rpt_suppressed;
  input wire cnt_eh_bad;
  // free cells
  input wire [CELL_W:0] free_mark;
  input wire [FIFO_COUNT_W-1:0] free_count;
  // reassembly and loss count reads
  output reg [USD_AGE_W-1:0] age_limit;
  output reg port_cfg_req;
  input wire port_cfg_ack;
  input wire [4*USD_PCNT_W-1:0] port_cfg_data;
  output reg alloc_cfg_req;
  input wire alloc_cfg_ack;
  input wire [USD_LOSS_W-1:0] alloc_cfg_loss;
  input wire [USD_SKIP_W-1:0] alloc_cfg_skip;
  // configuration
  input wire usd_cfg_req;
  input wire usd_cfg_write;
  input wire [CW_CFG_ADDR_W-1:0] usd_cfg_addr;
  // only the age limit is writable
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_REG_W-1:0] usd_cfg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg usd_cfg_ack;
  output reg [CW_REG_W-1:0] usd_cfg_rdata;
  output reg usd_cfg_error;

  // global counters
  reg [USD_CNT_W-1:0] count_burst;
  reg [USD_CNT_W-1:0] count_bh_bad;
  reg [USD_CNT_W-1:0] count_hec_fixed;
  reg [USD_CNT_W-1:0] count_msg_sent;
  reg [USD_CNT_W-1:0] count_msg_discarded;
  reg [USD_CNT_W-1:0] count_unmatched;
  reg [USD_CNT_W-1:0] count_ah_bad;
  reg [USD_CNT_W-1:0] count_rpt_suppressed;
  reg [USD_CNT_W-1:0] count_eh_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_burst <= {USD_CNT_W{1'b0}};
      count_bh_bad <= {USD_CNT_W{1'b0}};
      count_hec_fixed <= {USD_CNT_W{1'b0}};
      count_msg_sent <= {USD_CNT_W{1'b0}};
      count_msg_discarded <= {USD_CNT_W{1'b0}};
      count_unmatched <= {USD_CNT_W{1'b0}};
      count_ah_bad <= {USD_CNT_W{1'b0}};
      count_rpt_suppressed <= {USD_CNT_W{1'b0}};
      count_eh_bad <= {USD_CNT_W{1'b0}};
    end else begin
      // a dropped item's burst tokens count as missing bursts
      count_burst <= count_burst + {{(USD_CNT_W - 1) {1'b0}}, cnt_burst} +
          {{(USD_CNT_W - CW_RES_ITER_W) {1'b0}}, split_tokens};
      count_bh_bad <= count_bh_bad + {{(USD_CNT_W - 1) {1'b0}}, cnt_bh_bad} +
          {{(USD_CNT_W - CW_RES_ITER_W) {1'b0}}, split_tokens};
      count_hec_fixed <= count_hec_fixed + {{(USD_CNT_W - 1) {1'b0}}, cnt_hec_fixed};
      count_msg_sent <= count_msg_sent + {{(USD_CNT_W - 1) {1'b0}}, cnt_msg_sent};
      count_msg_discarded <= count_msg_discarded + {{(USD_CNT_W - 1) {1'b0}}, cnt_msg_discarded};
      count_unmatched <= count_unmatched +
          {{(USD_CNT_W - 1) {1'b0}}, cnt_unmatched || split_discovery};
      count_ah_bad <= count_ah_bad + {{(USD_CNT_W - 1) {1'b0}}, cnt_ah_bad};
      count_rpt_suppressed <= count_rpt_suppressed + {{(USD_CNT_W - 1) {1'b0}}, cnt_rpt_suppressed};
      count_eh_bad <= count_eh_bad + {{(USD_CNT_W - 1) {1'b0}}, cnt_eh_bad};
    end
  end

  // configuration port
  reg cfg_busy;
  wire [3:0] cfg_window = usd_cfg_addr[19:16];
  wire [   CELL_W+1:0] cells_free = {1'b0, CELLS_TOTAL - free_mark} +
      {{(CELL_W + 2 - FIFO_COUNT_W) {1'b0}}, free_count};
  reg [CW_REG_W-1:0] direct_rdata;
  reg direct_hit;

  always @(*) begin
    direct_hit   = 1'b1;
    direct_rdata = {CW_REG_W{1'b0}};
    case (usd_cfg_addr)
      USD_REG_AGE_LIMIT: direct_rdata = {{(CW_REG_W - USD_AGE_W) {1'b0}}, age_limit};
      USD_REG_FREE_CELLS: direct_rdata = {{(CW_REG_W - CELL_W - 2) {1'b0}}, cells_free};
      USD_REG_BURSTS: direct_rdata = count_burst;
      USD_REG_BH_BAD: direct_rdata = count_bh_bad;
      USD_REG_HEC_CORRECTED: direct_rdata = count_hec_fixed;
      USD_REG_MSG_SENT: direct_rdata = count_msg_sent;
      USD_REG_MSG_DISCARDED: direct_rdata = count_msg_discarded;
      USD_REG_CW_UNMATCHED: direct_rdata = count_unmatched;
      USD_REG_AH_BAD: direct_rdata = count_ah_bad;
      USD_REG_RPT_SUPPRESSED: direct_rdata = count_rpt_suppressed;
      USD_REG_EH_BAD: direct_rdata = count_eh_bad;
      default: direct_hit = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_limit <= USD_AGE_DEFAULT;
      cfg_busy <= 1'b0;
      port_cfg_req <= 1'b0;
      alloc_cfg_req <= 1'b0;
      usd_cfg_ack <= 1'b0;
      usd_cfg_rdata <= {CW_REG_W{1'b0}};
      usd_cfg_error <= 1'b0;
    end else begin
      usd_cfg_ack   <= 1'b0;
      usd_cfg_error <= 1'b0;
      if (usd_cfg_req && !cfg_busy && !usd_cfg_ack) begin
        cfg_busy <= 1'b1;
        if (cfg_window == 4'h0) begin
          usd_cfg_ack   <= 1'b1;
          usd_cfg_rdata <= usd_cfg_write ? {CW_REG_W{1'b0}} : direct_rdata;
          usd_cfg_error <= !direct_hit || (usd_cfg_write && usd_cfg_addr != USD_REG_AGE_LIMIT);
          if (usd_cfg_write && usd_cfg_addr == USD_REG_AGE_LIMIT) begin
            age_limit <= usd_cfg_wdata[USD_AGE_W-1:0];
          end
        end else if (cfg_window == USD_WIN_PORT && !usd_cfg_write &&
                     {20'd0, usd_cfg_addr[15:4]} < PORT_COUNT) begin
          port_cfg_req <= 1'b1;
        end else if (cfg_window == USD_WIN_ALLOC && !usd_cfg_write && usd_cfg_addr[15] == 1'b0 &&
                     {20'd0, usd_cfg_addr[14:3]} < ALLOC_COUNT) begin
          alloc_cfg_req <= 1'b1;
        end else begin
          usd_cfg_ack   <= 1'b1;
          usd_cfg_rdata <= {CW_REG_W{1'b0}};
          usd_cfg_error <= 1'b1;
        end
      end
      if (port_cfg_ack) begin
        port_cfg_req <= 1'b0;
        usd_cfg_ack <= 1'b1;
        usd_cfg_rdata <= {
          {(CW_REG_W - USD_PCNT_W) {1'b0}}, port_cfg_data[usd_cfg_addr[3:2]*USD_PCNT_W+:USD_PCNT_W]
        };
      end
      if (alloc_cfg_ack) begin
        alloc_cfg_req <= 1'b0;
        usd_cfg_ack <= 1'b1;
        usd_cfg_rdata <= usd_cfg_addr[2] ? alloc_cfg_skip :
            {{(CW_REG_W - USD_LOSS_W) {1'b0}}, alloc_cfg_loss};
      end
      if (usd_cfg_ack) begin
        cfg_busy <= 1'b0;
      end
    end
  end

endmodule
