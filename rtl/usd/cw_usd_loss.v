// Loss and skipped-byte counts per allocation ID for the deframer parser
module cw_usd_loss #(
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT)
) (
    clk,
    rst_n,
    init_clear,
    init_addr,
    loss_read,
    loss_rvalid,
    loss_raddr,
    loss_write,
    loss_waddr,
    loss_inc,
    loss_lanes,
    loss_now,
    loss_hold,
    lost_valid,
    lost_ready,
    lost_alloc,
    lost_size,
    lost_busy,
    alloc_cfg_req,
    alloc_cfg_addr,
    alloc_cfg_ack,
    alloc_cfg_loss,
    alloc_cfg_skip
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_clear;
  input wire [ALLOC_AW-1:0] init_addr;
  // parser side
  input wire loss_read;
  input wire loss_rvalid;
  input wire [ALLOC_AW-1:0] loss_raddr;
  input wire loss_write;
  input wire [ALLOC_AW-1:0] loss_waddr;
  input wire loss_inc;
  input wire [USD_LANE_CNT_W-1:0] loss_lanes;
  output wire [USD_LOSS_W-1:0] loss_now;
  output reg loss_hold;
  // allocations of skipped records
  input wire lost_valid;
  output wire lost_ready;
  input wire [ALLOC_AW-1:0] lost_alloc;
  input wire [CW_AS_SIZE_W-1:0] lost_size;
  output wire lost_busy;
  // register reads
  input wire alloc_cfg_req;
  input wire [ALLOC_AW-1:0] alloc_cfg_addr;
  output reg alloc_cfg_ack;
  output reg [USD_LOSS_W-1:0] alloc_cfg_loss;
  output reg [USD_SKIP_W-1:0] alloc_cfg_skip;

  localparam ALLOC_RAM_W = USD_LOSS_W + USD_SKIP_W;

  reg alloc_read_s1;
  reg [USD_LOSS_W-1:0] alloc_loss;
  reg [USD_SKIP_W-1:0] alloc_skip;
  reg cfg_read_s1;
  reg write_s1;
  reg [ALLOC_AW-1:0] write_addr_s1;
  reg [ALLOC_RAM_W-1:0] write_data_s1;
  reg forward_s1;
  reg decide_s1;
  reg [ALLOC_RAM_W-1:0] forward_data_s1;
  wire [ALLOC_RAM_W-1:0] ram_rdata;
  wire [ALLOC_RAM_W-1:0] read_row;
  wire [USD_SKIP_W-1:0] skip_now;
  reg lost_s1_valid;
  reg [ALLOC_AW-1:0] lost_s1_addr;
  reg [CW_AS_SIZE_W-1:0] lost_s1_lanes;
  reg lost_s2_valid;
  reg [ALLOC_AW-1:0] lost_s2_addr;
  reg [ALLOC_RAM_W-1:0] lost_s2_row;
  reg lost_last_valid;
  reg [ALLOC_AW-1:0] lost_last_addr;
  reg [ALLOC_RAM_W-1:0] lost_last_row;
  wire lost_s1_move;
  wire [ALLOC_RAM_W-1:0] lost_base;
  wire [ALLOC_RAM_W-1:0] lost_rdata;
  wire lost_write;
  wire ram_write;
  wire [ALLOC_AW-1:0] ram_waddr;
  wire [ALLOC_RAM_W-1:0] ram_wdata;


  // the row read for the current allocation, held after its read cycle
  assign read_row = decide_s1 ? write_data_s1 : forward_s1 ? forward_data_s1 : ram_rdata;
  assign loss_now = alloc_read_s1 ? read_row[USD_SKIP_W+:USD_LOSS_W] : alloc_loss;
  assign skip_now = alloc_read_s1 ? read_row[USD_SKIP_W-1:0] : alloc_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_read_s1 <= 1'b0;
      alloc_loss <= {USD_LOSS_W{1'b0}};
      alloc_skip <= {USD_SKIP_W{1'b0}};
      cfg_read_s1 <= 1'b0;
      alloc_cfg_ack <= 1'b0;
      loss_hold <= 1'b0;
      write_s1 <= 1'b0;
      write_addr_s1 <= {ALLOC_AW{1'b0}};
      write_data_s1 <= {ALLOC_RAM_W{1'b0}};
      forward_s1 <= 1'b0;
      decide_s1 <= 1'b0;
      forward_data_s1 <= {ALLOC_RAM_W{1'b0}};
    end else begin
      alloc_read_s1 <= loss_read;
      alloc_loss <= loss_now;
      alloc_skip <= skip_now;
      // A register read holds the parser's reads for one cycle and takes the
      // read port then. Otherwise the port reads the row of the record at the
      // head whenever there is one, so that no parser decision reaches the
      // RAM pins.
      loss_hold <= alloc_cfg_req && !loss_hold && !cfg_read_s1 && !alloc_cfg_ack && !init_clear;
      cfg_read_s1 <= loss_hold;
      alloc_cfg_ack <= cfg_read_s1;

      // The row is written a cycle after the parser asks, so that the adders
      // end in registers and not at the RAM pins. A read of that row in the
      // write cycle gets the old word, so the new one is forwarded to it.
      write_s1 <= loss_write;
      if (loss_write) begin
        write_addr_s1 <= loss_waddr;
        write_data_s1 <= {
          loss_now + {{(USD_LOSS_W - 1) {1'b0}}, loss_inc},
          skip_now + {{(USD_SKIP_W - USD_LANE_CNT_W - 3) {1'b0}}, loss_lanes, 3'b000}
        };
      end
      forward_s1 <= write_s1 && write_addr_s1 == loss_raddr;
      // A row read in the cycle its update is decided (a size-0 allocation
      // followed by its own ID) takes the update from the write register.
      decide_s1 <= loss_write && loss_waddr == loss_raddr;
      forward_data_s1 <= write_data_s1;
    end
  end

  // Skipped allocations are counted one per cycle in the write port's free
  // cycles, with reads from a second copy of the RAM. The row read for an
  // allocation misses the write made in its read cycle and the one waiting
  // in stage 2, so both are forwarded. The record table keeps the parser off
  // their ONU meanwhile, so no parser access meets one.
  assign lost_write = lost_s2_valid && !write_s1 && !init_clear;
  assign lost_s1_move = lost_s1_valid && (!lost_s2_valid || lost_write);
  assign lost_ready = !lost_s1_valid || lost_s1_move;
  assign lost_busy = lost_s1_valid || lost_s2_valid;
  assign lost_base = (lost_s2_valid && lost_s2_addr == lost_s1_addr) ? lost_s2_row :
      (lost_last_valid && lost_last_addr == lost_s1_addr) ? lost_last_row : lost_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_s1_valid <= 1'b0;
      lost_s1_addr <= {ALLOC_AW{1'b0}};
      lost_s1_lanes <= {CW_AS_SIZE_W{1'b0}};
      lost_s2_valid <= 1'b0;
      lost_s2_addr <= {ALLOC_AW{1'b0}};
      lost_s2_row <= {ALLOC_RAM_W{1'b0}};
      lost_last_valid <= 1'b0;
      lost_last_addr <= {ALLOC_AW{1'b0}};
      lost_last_row <= {ALLOC_RAM_W{1'b0}};
    end else begin
      if (lost_valid && lost_ready) begin
        lost_s1_valid <= 1'b1;
        lost_s1_addr  <= lost_alloc;
        lost_s1_lanes <= lost_size;
      end else if (lost_s1_move) begin
        lost_s1_valid <= 1'b0;
      end
      if (lost_s1_move) begin
        lost_s2_valid <= 1'b1;
        lost_s2_addr <= lost_s1_addr;
        lost_s2_row <= {
          lost_base[USD_SKIP_W+:USD_LOSS_W] + {{(USD_LOSS_W - 1) {1'b0}}, 1'b1},
          lost_base[USD_SKIP_W-1:0] +
              {{(USD_SKIP_W - CW_AS_SIZE_W - 3) {1'b0}}, lost_s1_lanes, 3'b000}
        };
      end else if (lost_write) begin
        lost_s2_valid <= 1'b0;
      end
      // The last write is forgotten once the stages are empty, so that a row
      // the parser has written since is never overtaken by an old copy.
      if (lost_write) begin
        lost_last_valid <= 1'b1;
        lost_last_addr  <= lost_s2_addr;
        lost_last_row   <= lost_s2_row;
      end else if (!lost_s1_valid && !lost_s2_valid) begin
        lost_last_valid <= 1'b0;
      end
    end
  end

  assign ram_write = write_s1 || init_clear || lost_write;
  assign ram_waddr = init_clear ? init_addr : write_s1 ? write_addr_s1 : lost_s2_addr;
  assign ram_wdata = init_clear ? {ALLOC_RAM_W{1'b0}} : write_s1 ? write_data_s1 : lost_s2_row;

  cw_ram_1r1w #(
      .WIDTH(ALLOC_RAM_W),
      .DEPTH(ALLOC_COUNT)
  ) u_alloc_ram (
      .clk      (clk),
      .ram_read (loss_rvalid || loss_hold),
      .ram_raddr(loss_hold ? alloc_cfg_addr : loss_raddr),
      .ram_rdata(ram_rdata),
      .ram_write(ram_write),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(ALLOC_RAM_W),
      .DEPTH(ALLOC_COUNT)
  ) u_lost_ram (
      .clk      (clk),
      .ram_read (lost_valid && lost_ready),
      .ram_raddr(lost_alloc),
      .ram_rdata(lost_rdata),
      .ram_write(ram_write),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_cfg_loss <= {USD_LOSS_W{1'b0}};
      alloc_cfg_skip <= {USD_SKIP_W{1'b0}};
    end else if (cfg_read_s1) begin
      alloc_cfg_loss <= ram_rdata[USD_SKIP_W+:USD_LOSS_W];
      alloc_cfg_skip <= ram_rdata[USD_SKIP_W-1:0];
    end
  end

endmodule
