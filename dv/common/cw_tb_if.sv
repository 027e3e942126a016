// Port bundles of the top level, as seen by the testbench

interface cw_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [ 31:0] tkeep;
  logic         tlast;
  logic [ 12:0] tuser;
endinterface

interface cw_ser_if (
    input logic clk
);
  logic         valid;
  logic         ready;
  logic [159:0] data;
endinterface

interface cw_rx_if (
    input logic clk
);
  logic         rx_valid;
  logic         rx_start;
  logic [639:0] rx_data;
  logic         win_valid;
  logic         win_quiet;
  logic [ 15:0] win_frame;
  logic [ 16:0] win_start;
  logic [ 17:0] win_length;
  logic         win_rate;
endinterface

interface cw_apb_if (
    input logic clk
);
  logic [23:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface cw_cpu_if (
    input logic clk
);
  logic        s_tvalid;
  logic        s_tready;
  logic [63:0] s_tdata;
  logic        s_tlast;
  logic        m_tvalid;
  logic        m_tready;
  logic [63:0] m_tdata;
  logic        m_tlast;
endinterface

interface cw_reset_if (
    input logic clk
);
  logic rst_n;
endinterface
