// AES-128 counter mode for both directions. Two pipelines encrypt the two
// 16-byte blocks of each TC word between the framer and the encoder, and one
// decrypts payload lanes between the deframer's parser and reassembly. Keys
// sit in a table of two slots per ONU, and the register block switches each
// ONU's active slot at a frame boundary and locks the slot it leaves.
module cw_aes #(
    parameter ONU_COUNT = 128,
    parameter EVENT_W   = 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // configuration
    input  wire                 aes_cfg_req,
    input  wire                 aes_cfg_write,
    input  wire [         19:0] aes_cfg_addr,
    input  wire [         31:0] aes_cfg_wdata,
    output wire                 aes_cfg_ack,
    output wire [         31:0] aes_cfg_rdata,
    output wire                 aes_cfg_error,
    output wire                 aes_init_done,
    // time base
    input  wire [          1:0] cfg_teqd,
    input  wire                 dsf_sync,
    input  wire [         50:0] dsf_sync_frame,
    // the switch compares the low 32 bits of the frame counter
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         50:0] dsf_build_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ONU_COUNT-1:0] aes_key_slot,
    output wire                 dsf_crypt_enable,
    // TC stream from the framer
    input  wire                 dsf_tc_valid,
    output wire                 dsf_tc_ready,
    input  wire [        255:0] dsf_tc_data,
    input  wire                 dsf_tc_first,
    input  wire                 dsf_tc_last,
    input  wire [         50:0] dsf_tc_frame,
    input  wire [          3:0] dsf_tc_crypt,
    input  wire [         15:0] dsf_tc_onu,
    input  wire [          1:0] dsf_tc_key,
    // TC stream to the encoder
    output wire                 aes_tc_valid,
    input  wire                 aes_tc_ready,
    output wire [        255:0] aes_tc_data,
    output wire                 aes_tc_first,
    output wire                 aes_tc_last,
    output wire [         50:0] aes_tc_frame,
    // descriptors taken by the aligner
    input  wire                 bwa_desc_valid,
    input  wire                 bwa_desc_ready,
    input  wire [         80:0] bwa_desc_data,
    // deframer events
    input  wire                 usd_dcr_valid,
    input  wire                 usd_dcr_payload,
    input  wire [          1:0] usd_dcr_key,
    input  wire [          7:0] usd_dcr_onu,
    input  wire [         16:0] usd_dcr_lane,
    input  wire [         15:0] usd_dcr_seq,
    input  wire [         63:0] usd_dcr_data,
    input  wire                 usd_dcr_bad,
    input  wire [  EVENT_W-1:0] usd_dcr_event,
    output wire                 aes_dcr_hold,
    input  wire                 usd_ev_hold,
    output wire                 aes_dcr_valid,
    output wire [         63:0] aes_dcr_data,
    output wire                 aes_dcr_bad,
    output wire [  EVENT_W-1:0] aes_dcr_event
);

  localparam ADDR_W = $clog2(2 * ONU_COUNT);

  wire [         2:0] key_rd_en;
  wire [3*ADDR_W-1:0] key_rd_addr;
  wire [       383:0] key_rd_data;
  wire                key_wr_en;
  wire [  ADDR_W-1:0] key_wr_addr;
  wire [       127:0] key_wr_data;
  wire                us_unmatched;

  // key table
  cw_aes_keys #(
      .ONU_COUNT(ONU_COUNT)
  ) u_keys (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_rd_en     (key_rd_en),
      .key_rd_addr   (key_rd_addr),
      .key_rd_data   (key_rd_data),
      .key_wr_en     (key_wr_en),
      .key_wr_addr   (key_wr_addr),
      .key_wr_data   (key_wr_data),
      .keys_init_done(aes_init_done)
  );

  // registers, switch and lock
  cw_aes_regs #(
      .ONU_COUNT(ONU_COUNT)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .aes_cfg_req     (aes_cfg_req),
      .aes_cfg_write   (aes_cfg_write),
      .aes_cfg_addr    (aes_cfg_addr),
      .aes_cfg_wdata   (aes_cfg_wdata),
      .aes_cfg_ack     (aes_cfg_ack),
      .aes_cfg_rdata   (aes_cfg_rdata),
      .aes_cfg_error   (aes_cfg_error),
      .key_wr_en       (key_wr_en),
      .key_wr_addr     (key_wr_addr),
      .key_wr_data     (key_wr_data),
      .dsf_build_frame (dsf_build_frame[31:0]),
      .dsf_sync        (dsf_sync),
      .cfg_teqd        (cfg_teqd),
      .us_unmatched    (us_unmatched),
      .aes_key_slot    (aes_key_slot),
      .dsf_crypt_enable(dsf_crypt_enable)
  );

  // downstream
  cw_aes_ds #(
      .ONU_COUNT(ONU_COUNT)
  ) u_ds (
      .clk         (clk),
      .rst_n       (rst_n),
      .ds_open     (aes_init_done),
      .dsf_tc_valid(dsf_tc_valid),
      .dsf_tc_ready(dsf_tc_ready),
      .dsf_tc_data (dsf_tc_data),
      .dsf_tc_first(dsf_tc_first),
      .dsf_tc_last (dsf_tc_last),
      .dsf_tc_frame(dsf_tc_frame),
      .dsf_tc_crypt(dsf_tc_crypt),
      .dsf_tc_onu  (dsf_tc_onu),
      .dsf_tc_key  (dsf_tc_key),
      .aes_tc_valid(aes_tc_valid),
      .aes_tc_ready(aes_tc_ready),
      .aes_tc_data (aes_tc_data),
      .aes_tc_first(aes_tc_first),
      .aes_tc_last (aes_tc_last),
      .aes_tc_frame(aes_tc_frame),
      .key_rd_en   (key_rd_en[1:0]),
      .key_rd_addr (key_rd_addr[2*ADDR_W-1:0]),
      .key_rd_data (key_rd_data[255:0])
  );

  // upstream
  cw_aes_us #(
      .ONU_COUNT(ONU_COUNT),
      .EVENT_W  (EVENT_W)
  ) u_us (
      .clk            (clk),
      .rst_n          (rst_n),
      .bwa_desc_valid (bwa_desc_valid),
      .bwa_desc_ready (bwa_desc_ready),
      .bwa_desc_data  (bwa_desc_data),
      .dsf_sync_frame (dsf_sync_frame),
      .usd_dcr_valid  (usd_dcr_valid),
      .usd_dcr_payload(usd_dcr_payload),
      .usd_dcr_key    (usd_dcr_key),
      .usd_dcr_onu    (usd_dcr_onu),
      .usd_dcr_lane   (usd_dcr_lane),
      .usd_dcr_seq    (usd_dcr_seq),
      .usd_dcr_data   (usd_dcr_data),
      .usd_dcr_bad    (usd_dcr_bad),
      .usd_dcr_event  (usd_dcr_event),
      .aes_dcr_hold   (aes_dcr_hold),
      .usd_ev_hold    (usd_ev_hold),
      .aes_dcr_valid  (aes_dcr_valid),
      .aes_dcr_data   (aes_dcr_data),
      .aes_dcr_bad    (aes_dcr_bad),
      .aes_dcr_event  (aes_dcr_event),
      .key_rd_en      (key_rd_en[2]),
      .key_rd_addr    (key_rd_addr[3*ADDR_W-1:2*ADDR_W]),
      .key_rd_data    (key_rd_data[383:256]),
      .us_unmatched   (us_unmatched)
  );

endmodule
