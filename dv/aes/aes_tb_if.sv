// Signals of the AES unit testbench
`ifndef AES_ONUS
`define AES_ONUS 128
`endif

interface aes_tb_if (
    input logic clk
);
  localparam int ONU_COUNT = `AES_ONUS;
  localparam int EVENT_W = 64;

  logic                 rst_n;
  logic                 cfg_req;
  logic                 cfg_write;
  logic [         19:0] cfg_addr;
  logic [         31:0] cfg_wdata;
  logic                 cfg_ack;
  logic [         31:0] cfg_rdata;
  logic                 cfg_error;
  logic                 init_done;
  logic [          1:0] cfg_teqd;
  logic                 dsf_sync;
  logic [         50:0] dsf_sync_frame;
  logic [         50:0] dsf_build_frame;
  logic [ONU_COUNT-1:0] aes_key_slot;
  logic                 dsf_crypt_enable;
  logic                 dsf_tc_valid;
  logic                 dsf_tc_ready;
  logic [        255:0] dsf_tc_data;
  logic                 dsf_tc_first;
  logic                 dsf_tc_last;
  logic [         50:0] dsf_tc_frame;
  logic [          3:0] dsf_tc_crypt;
  logic [         15:0] dsf_tc_onu;
  logic [          1:0] dsf_tc_key;
  logic                 aes_tc_valid;
  logic                 aes_tc_ready;
  logic [        255:0] aes_tc_data;
  logic                 aes_tc_first;
  logic                 aes_tc_last;
  logic [         50:0] aes_tc_frame;
  logic                 bwa_desc_valid;
  logic                 bwa_desc_ready;
  logic [         80:0] bwa_desc_data;
  logic                 usd_dcr_valid;
  logic                 usd_dcr_payload;
  logic [          1:0] usd_dcr_key;
  logic [          7:0] usd_dcr_onu;
  logic [         16:0] usd_dcr_lane;
  logic [         15:0] usd_dcr_seq;
  logic [         63:0] usd_dcr_data;
  logic                 usd_dcr_bad;
  logic [  EVENT_W-1:0] usd_dcr_event;
  logic                 aes_dcr_hold;
  logic                 usd_ev_hold;
  logic                 aes_dcr_valid;
  logic [         63:0] aes_dcr_data;
  logic                 aes_dcr_bad;
  logic [  EVENT_W-1:0] aes_dcr_event;
endinterface
