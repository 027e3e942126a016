// Channel termination of one 50G TDM-PON port. Downstream, frames from the
// fabric are queued, framed, encoded and scrambled onto the serializer.
// Upstream, bursts from the receiver are found, decoded, parsed and
// reassembled onto the fabric. The allocator's map drives both directions,
// and the register unit configures every unit over its request port.
module cw_olt #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter PORT_COUNT = 4096,
    parameter DEC_P = 8,
    parameter DSQ_CELLS = 8192,
    parameter USR_CELLS = 65536
) (
    input wire clk,
    input wire rst_n,

    // fabric downstream
    input  wire         s_ds_tvalid,
    output wire         s_ds_tready,
    input  wire [255:0] s_ds_tdata,
    input  wire [ 31:0] s_ds_tkeep,
    input  wire         s_ds_tlast,
    input  wire [ 11:0] s_ds_tuser,

    // fabric upstream
    output wire         m_us_tvalid,
    input  wire         m_us_tready,
    output wire [255:0] m_us_tdata,
    output wire [ 31:0] m_us_tkeep,
    output wire         m_us_tlast,
    output wire [ 12:0] m_us_tuser,

    // serializer
    output wire         ser_valid,
    input  wire         ser_ready,
    output wire [159:0] ser_data,

    // burst receiver
    input wire         rx_valid,
    input wire         rx_start,
    input wire [639:0] rx_data,

    // receiver windows
    output wire        win_valid,
    output wire        win_quiet,
    output wire [15:0] win_frame,
    output wire [16:0] win_start,
    output wire [17:0] win_length,
    output wire        win_rate,

    // registers
    input  wire [23:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // CPU message channels
    input  wire        s_cpu_tvalid,
    output wire        s_cpu_tready,
    input  wire [63:0] s_cpu_tdata,
    input  wire        s_cpu_tlast,
    output wire        m_cpu_tvalid,
    input  wire        m_cpu_tready,
    output wire [63:0] m_cpu_tdata,
    output wire        m_cpu_tlast,

    output wire irq
);

  `include "cw_params.vh"

  // unit numbers with a configuration port in this build
  localparam [15:0] UNITS_PRESENT = 16'h0ff6;

  wire olt_rst_n;
  wire olt_ready;

  cw_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (olt_rst_n)
  );

  // configuration ports
  wire        dsq_cfg_req;
  wire        dsq_cfg_write;
  wire [19:0] dsq_cfg_addr;
  wire [31:0] dsq_cfg_wdata;
  wire        dsq_cfg_ack;
  wire [31:0] dsq_cfg_rdata;
  wire        dsq_cfg_error;
  wire        dsq_init_done;
  wire        dsf_cfg_req;
  wire        dsf_cfg_write;
  wire [19:0] dsf_cfg_addr;
  wire [31:0] dsf_cfg_wdata;
  wire        dsf_cfg_ack;
  wire [31:0] dsf_cfg_rdata;
  wire        dsf_cfg_error;
  wire        usa_cfg_req;
  wire        usa_cfg_write;
  wire [19:0] usa_cfg_addr;
  wire [31:0] usa_cfg_wdata;
  wire        usa_cfg_ack;
  wire [31:0] usa_cfg_rdata;
  wire        usa_cfg_error;
  wire        usa_init_done;
  wire        dec_cfg_req;
  wire        dec_cfg_write;
  wire [19:0] dec_cfg_addr;
  wire [31:0] dec_cfg_wdata;
  wire        dec_cfg_ack;
  wire [31:0] dec_cfg_rdata;
  wire        dec_cfg_error;
  wire        dec_init_done;
  wire        usd_cfg_req;
  wire        usd_cfg_write;
  wire [19:0] usd_cfg_addr;
  wire [31:0] usd_cfg_wdata;
  wire        usd_cfg_ack;
  wire [31:0] usd_cfg_rdata;
  wire        usd_cfg_error;
  wire        usd_init_done;
  wire        bwa_cfg_req;
  wire        bwa_cfg_write;
  wire [19:0] bwa_cfg_addr;
  wire [31:0] bwa_cfg_wdata;
  wire        bwa_cfg_ack;
  wire [31:0] bwa_cfg_rdata;
  wire        bwa_cfg_error;
  wire        bwa_init_done;
  // The encoder has no registers; the register unit answers its addresses
  // with PSLVERR.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        enc_cfg_req;
  wire        enc_cfg_write;
  wire [19:0] enc_cfg_addr;
  wire [31:0] enc_cfg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        rng_cfg_req;
  wire        rng_cfg_write;
  wire [19:0] rng_cfg_addr;
  wire [31:0] rng_cfg_wdata;
  wire        rng_cfg_ack;
  wire [31:0] rng_cfg_rdata;
  wire        rng_cfg_error;
  wire        rng_init_done;
  wire        rng_lob_alarm;
  wire        msg_cfg_req;
  wire        msg_cfg_write;
  wire [19:0] msg_cfg_addr;
  wire [31:0] msg_cfg_wdata;
  wire        msg_cfg_ack;
  wire [31:0] msg_cfg_rdata;
  wire        msg_cfg_error;
  wire        msg_init_done;
  wire        aes_cfg_req;
  wire        aes_cfg_write;
  wire [19:0] aes_cfg_addr;
  wire [31:0] aes_cfg_wdata;
  wire        stat_cfg_req;
  wire        stat_cfg_write;
  wire [19:0] stat_cfg_addr;
  wire [31:0] stat_cfg_wdata;

  // statistics unit and its event ports
  wire        stat_cfg_ack;
  wire [31:0] stat_cfg_rdata;
  wire        stat_cfg_error;
  wire        stat_init_done;
  wire        stat_los_alarm;
  wire        stat_lost_alarm;
  wire        stat_dec_overflow_alarm;
  wire        dsq_drop_valid;
  wire [11:0] dsq_drop_port;
  wire        usd_hec_valid;
  wire [ 7:0] usd_hec_onu;
  wire        usd_hec_fixed;
  wire        usd_hec_failed;
  wire        usd_overflow;

  // AES unit
  localparam AES_EVENT_W = 68;
  wire                   aes_cfg_ack;
  wire [           31:0] aes_cfg_rdata;
  wire                   aes_cfg_error;
  wire                   aes_init_done;
  wire [  ONU_COUNT-1:0] aes_key_slot;
  wire                   dsf_crypt_enable;
  wire [           50:0] dsf_build_frame;
  wire                   aes_tc_valid;
  wire                   aes_tc_ready;
  wire [          255:0] aes_tc_data;
  wire                   aes_tc_first;
  wire                   aes_tc_last;
  wire [           50:0] aes_tc_frame;
  wire                   usd_dcr_valid;
  wire                   usd_dcr_payload;
  wire [            1:0] usd_dcr_key;
  wire [            7:0] usd_dcr_onu;
  wire [           16:0] usd_dcr_lane;
  wire [           15:0] usd_dcr_seq;
  wire [           63:0] usd_dcr_data;
  wire                   usd_dcr_bad;
  wire [AES_EVENT_W-1:0] usd_dcr_event;
  wire                   aes_dcr_hold;
  wire                   usd_ev_hold;
  wire                   aes_dcr_valid;
  wire [           63:0] aes_dcr_data;
  wire                   aes_dcr_bad;
  wire [AES_EVENT_W-1:0] aes_dcr_event;

  // global settings and time base
  wire [ 1:0] cfg_teqd;
  wire        cfg_hard;
  wire        dsf_sync;
  wire [50:0] dsf_sync_frame;
  wire        bwa_deadline_alarm;
  wire        dsf_underrun;

  // downstream streams
  wire         dsq_in_valid;
  wire         dsq_in_ready;
  wire         dsq_ds_valid;
  wire         dsq_ds_ready;
  wire [255:0] dsq_ds_data;
  wire         dsq_ds_last;
  wire [ 11:0] dsq_ds_port;
  wire [ 13:0] dsq_ds_length;
  wire [  7:0] dsq_ds_onu;
  wire         dsq_ds_crypt;
  wire         dsq_backlog;
  wire         bwa_map_valid;
  wire         bwa_map_ready;
  wire [ 63:0] bwa_map_data;
  wire         bwa_map_last;
  wire         bwa_map_empty;
  wire         msg_ds_valid;
  wire         msg_ds_ready;
  wire [255:0] msg_ds_data;
  wire [  7:0] msg_ds_count;
  wire         dsf_tc_valid;
  wire         dsf_tc_ready;
  wire [255:0] dsf_tc_data;
  wire         dsf_tc_first;
  wire         dsf_tc_last;
  wire [ 50:0] dsf_tc_frame;
  wire [  3:0] dsf_tc_crypt;
  wire [ 15:0] dsf_tc_onu;
  wire [  1:0] dsf_tc_key;
  wire [  2:0] dsf_idle_lanes;
  wire         enc_valid;
  wire         enc_ready;
  wire [255:0] enc_data;
  wire [  5:0] enc_bytes;
  wire         enc_cw_last;
  wire         enc_frame_first;
  wire         enc_frame_last;
  wire [ 50:0] enc_frame;
  wire [ 31:0] dsf_pon_id;
  wire [  7:0] dsf_profile;
  wire         phy_ser_valid;

  // upstream streams
  wire         bwa_desc_valid;
  wire         bwa_desc_ready;
  wire [ 80:0] bwa_desc_data;
  wire         bwa_rec_valid;
  wire         bwa_rec_ready;
  wire [ 55:0] bwa_rec_data;
  wire         usa_win_valid;
  wire         usa_cw_valid;
  wire [639:0] usa_cw_data;
  wire [  7:0] usa_cw_count;
  wire         usa_cw_sop;
  wire         usa_cw_eop;
  wire [ 55:0] usa_cw_tag;
  wire         usa_drift_valid;
  wire [  7:0] usa_drift_onu;
  wire [ 15:0] usa_drift_offset;
  wire         dec_out_valid;
  wire         dec_out_ready;
  wire [255:0] dec_out_data;
  wire [  5:0] dec_out_bytes;
  wire         dec_out_sop;
  wire         dec_out_eop;
  wire [ 55:0] dec_out_tag;
  wire [ 21:0] dec_out_result;
  wire         usd_rpt_valid;
  wire         usd_rpt_ready;
  wire [ 11:0] usd_rpt_alloc;
  wire [ 23:0] usd_rpt_words;
  wire [ 15:0] usd_rpt_seq;
  wire         usd_us_tvalid;
  wire         usd_us_tready;

  // burst-header events: acknowledgments to the message engine, the pending
  // flag to the allocator
  wire         usd_bh_valid;
  wire [  7:0] usd_bh_onu;
  wire [  7:0] usd_bh_ack;
  wire         usd_bh_ack_valid;
  wire         usd_bh_pending;
  wire         usd_msg_valid;
  wire         usd_msg_ready;
  wire [ 63:0] usd_msg_data;
  wire [  7:0] usd_msg_onu;
  wire         usd_msg_last;

  // Every port stays closed until all units have cleared their tables.
  assign olt_ready = dsq_init_done && usa_init_done && dec_init_done &&
      usd_init_done && bwa_init_done && aes_init_done && stat_init_done && rng_init_done &&
      msg_init_done;

  assign dsq_in_valid = s_ds_tvalid && olt_ready;
  assign s_ds_tready = dsq_in_ready && olt_ready;
  assign ser_valid = phy_ser_valid && olt_ready;
  assign win_valid = usa_win_valid && olt_ready;
  assign m_us_tvalid = usd_us_tvalid && olt_ready;
  assign usd_us_tready = m_us_tready && olt_ready;

  // message channels
  wire msg_s_cpu_tready;
  wire msg_m_cpu_tvalid;
  assign s_cpu_tready = msg_s_cpu_tready && olt_ready;
  assign m_cpu_tvalid = msg_m_cpu_tvalid && olt_ready;

  // registers
  cw_reg #(
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_reg (
      .clk               (clk),
      .rst_n             (olt_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .cfg_teqd          (cfg_teqd),
      .cfg_hard          (cfg_hard),
      .dsf_sync          (dsf_sync),
      .dsf_sync_frame    (dsf_sync_frame),
      .irq               (irq),
      .stat_los_alarm    (stat_los_alarm),
      .rng_lob_alarm     (rng_lob_alarm),
      .bwa_deadline_alarm(bwa_deadline_alarm),
      .dsq_overflow_alarm(dsq_drop_valid),
      .usd_overflow_alarm(usd_overflow),
      .dec_overflow_alarm(stat_dec_overflow_alarm),
      .stat_lost_alarm   (stat_lost_alarm),
      .dsq_cfg_req       (dsq_cfg_req),
      .dsq_cfg_write     (dsq_cfg_write),
      .dsq_cfg_addr      (dsq_cfg_addr),
      .dsq_cfg_wdata     (dsq_cfg_wdata),
      .dsq_cfg_ack       (dsq_cfg_ack),
      .dsq_cfg_rdata     (dsq_cfg_rdata),
      .dsq_cfg_error     (dsq_cfg_error),
      .dsq_init_done     (dsq_init_done),
      .dsf_cfg_req       (dsf_cfg_req),
      .dsf_cfg_write     (dsf_cfg_write),
      .dsf_cfg_addr      (dsf_cfg_addr),
      .dsf_cfg_wdata     (dsf_cfg_wdata),
      .dsf_cfg_ack       (dsf_cfg_ack),
      .dsf_cfg_rdata     (dsf_cfg_rdata),
      .dsf_cfg_error     (dsf_cfg_error),
      .dsf_init_done     (1'b1),
      .enc_cfg_req       (enc_cfg_req),
      .enc_cfg_write     (enc_cfg_write),
      .enc_cfg_addr      (enc_cfg_addr),
      .enc_cfg_wdata     (enc_cfg_wdata),
      .enc_cfg_ack       (1'b0),
      .enc_cfg_rdata     (32'd0),
      .enc_cfg_error     (1'b0),
      .enc_init_done     (1'b1),
      .usa_cfg_req       (usa_cfg_req),
      .usa_cfg_write     (usa_cfg_write),
      .usa_cfg_addr      (usa_cfg_addr),
      .usa_cfg_wdata     (usa_cfg_wdata),
      .usa_cfg_ack       (usa_cfg_ack),
      .usa_cfg_rdata     (usa_cfg_rdata),
      .usa_cfg_error     (usa_cfg_error),
      .usa_init_done     (usa_init_done),
      .dec_cfg_req       (dec_cfg_req),
      .dec_cfg_write     (dec_cfg_write),
      .dec_cfg_addr      (dec_cfg_addr),
      .dec_cfg_wdata     (dec_cfg_wdata),
      .dec_cfg_ack       (dec_cfg_ack),
      .dec_cfg_rdata     (dec_cfg_rdata),
      .dec_cfg_error     (dec_cfg_error),
      .dec_init_done     (dec_init_done),
      .usd_cfg_req       (usd_cfg_req),
      .usd_cfg_write     (usd_cfg_write),
      .usd_cfg_addr      (usd_cfg_addr),
      .usd_cfg_wdata     (usd_cfg_wdata),
      .usd_cfg_ack       (usd_cfg_ack),
      .usd_cfg_rdata     (usd_cfg_rdata),
      .usd_cfg_error     (usd_cfg_error),
      .usd_init_done     (usd_init_done),
      .bwa_cfg_req       (bwa_cfg_req),
      .bwa_cfg_write     (bwa_cfg_write),
      .bwa_cfg_addr      (bwa_cfg_addr),
      .bwa_cfg_wdata     (bwa_cfg_wdata),
      .bwa_cfg_ack       (bwa_cfg_ack),
      .bwa_cfg_rdata     (bwa_cfg_rdata),
      .bwa_cfg_error     (bwa_cfg_error),
      .bwa_init_done     (bwa_init_done),
      .rng_cfg_req       (rng_cfg_req),
      .rng_cfg_write     (rng_cfg_write),
      .rng_cfg_addr      (rng_cfg_addr),
      .rng_cfg_wdata     (rng_cfg_wdata),
      .rng_cfg_ack       (rng_cfg_ack),
      .rng_cfg_rdata     (rng_cfg_rdata),
      .rng_cfg_error     (rng_cfg_error),
      .rng_init_done     (rng_init_done),
      .msg_cfg_req       (msg_cfg_req),
      .msg_cfg_write     (msg_cfg_write),
      .msg_cfg_addr      (msg_cfg_addr),
      .msg_cfg_wdata     (msg_cfg_wdata),
      .msg_cfg_ack       (msg_cfg_ack),
      .msg_cfg_rdata     (msg_cfg_rdata),
      .msg_cfg_error     (msg_cfg_error),
      .msg_init_done     (msg_init_done),
      .aes_cfg_req       (aes_cfg_req),
      .aes_cfg_write     (aes_cfg_write),
      .aes_cfg_addr      (aes_cfg_addr),
      .aes_cfg_wdata     (aes_cfg_wdata),
      .aes_cfg_ack       (aes_cfg_ack),
      .aes_cfg_rdata     (aes_cfg_rdata),
      .aes_cfg_error     (aes_cfg_error),
      .aes_init_done     (aes_init_done),
      .stat_cfg_req      (stat_cfg_req),
      .stat_cfg_write    (stat_cfg_write),
      .stat_cfg_addr     (stat_cfg_addr),
      .stat_cfg_wdata    (stat_cfg_wdata),
      .stat_cfg_ack      (stat_cfg_ack),
      .stat_cfg_rdata    (stat_cfg_rdata),
      .stat_cfg_error    (stat_cfg_error),
      .stat_init_done    (stat_init_done)
  );

  // downstream queue manager
  cw_dsq #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT),
      .DSQ_CELLS (DSQ_CELLS)
  ) u_dsq (
      .clk          (clk),
      .rst_n        (olt_rst_n),
      .s_ds_tvalid  (dsq_in_valid),
      .s_ds_tready  (dsq_in_ready),
      .s_ds_tdata   (s_ds_tdata),
      .s_ds_tkeep   (s_ds_tkeep),
      .s_ds_tlast   (s_ds_tlast),
      .s_ds_tuser   (s_ds_tuser),
      .dsq_ds_valid (dsq_ds_valid),
      .dsq_ds_ready (dsq_ds_ready),
      .dsq_ds_data  (dsq_ds_data),
      .dsq_ds_last  (dsq_ds_last),
      .dsq_ds_port  (dsq_ds_port),
      .dsq_ds_length(dsq_ds_length),
      .dsq_ds_onu   (dsq_ds_onu),
      .dsq_ds_crypt (dsq_ds_crypt),
      .dsq_backlog  (dsq_backlog),
      .dsf_sync     (dsf_sync),
      .dsq_drop_valid(dsq_drop_valid),
      .dsq_drop_port(dsq_drop_port),
      .dsq_cfg_req  (dsq_cfg_req),
      .dsq_cfg_write(dsq_cfg_write),
      .dsq_cfg_addr (dsq_cfg_addr),
      .dsq_cfg_wdata(dsq_cfg_wdata),
      .dsq_cfg_ack  (dsq_cfg_ack),
      .dsq_cfg_rdata(dsq_cfg_rdata),
      .dsq_cfg_error(dsq_cfg_error),
      .dsq_init_done(dsq_init_done)
  );

  // TC frame builder
  cw_dsf_build #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_dsf_build (
      .clk             (clk),
      .rst_n           (olt_rst_n),
      .dsq_ds_valid    (dsq_ds_valid),
      .dsq_ds_ready    (dsq_ds_ready),
      .dsq_ds_data     (dsq_ds_data),
      .dsq_ds_last     (dsq_ds_last),
      .dsq_ds_port     (dsq_ds_port),
      .dsq_ds_length   (dsq_ds_length),
      .dsq_ds_onu      (dsq_ds_onu),
      .dsq_ds_crypt    (dsq_ds_crypt),
      .dsq_backlog     (dsq_backlog),
      .bwa_map_valid   (bwa_map_valid),
      .bwa_map_ready   (bwa_map_ready),
      .bwa_map_data    (bwa_map_data),
      .bwa_map_last    (bwa_map_last),
      .bwa_map_empty   (bwa_map_empty),
      .msg_ds_valid    (msg_ds_valid),
      .msg_ds_ready    (msg_ds_ready),
      .msg_ds_data     (msg_ds_data),
      .msg_ds_count    (msg_ds_count),
      .aes_key_slot    (aes_key_slot),
      .dsf_crypt_enable(dsf_crypt_enable),
      .dsf_build_frame (dsf_build_frame),
      .dsf_tc_valid    (dsf_tc_valid),
      .dsf_tc_ready    (dsf_tc_ready),
      .dsf_tc_data     (dsf_tc_data),
      .dsf_tc_first    (dsf_tc_first),
      .dsf_tc_last     (dsf_tc_last),
      .dsf_tc_frame    (dsf_tc_frame),
      .dsf_tc_crypt    (dsf_tc_crypt),
      .dsf_tc_onu      (dsf_tc_onu),
      .dsf_tc_key      (dsf_tc_key),
      .dsf_idle_lanes  (dsf_idle_lanes)
  );

  // LDPC encoder
  cw_enc u_enc (
      .clk            (clk),
      .rst_n          (olt_rst_n),
      .tc_valid       (aes_tc_valid),
      .tc_ready       (aes_tc_ready),
      .tc_data        (aes_tc_data),
      .tc_first       (aes_tc_first),
      .tc_last        (aes_tc_last),
      .tc_frame       (aes_tc_frame),
      .enc_valid      (enc_valid),
      .enc_ready      (enc_ready),
      .enc_data       (enc_data),
      .enc_bytes      (enc_bytes),
      .enc_cw_last    (enc_cw_last),
      .enc_frame_first(enc_frame_first),
      .enc_frame_last (enc_frame_last),
      .enc_frame      (enc_frame)
  );

  // PSBd, scrambler and gearbox
  cw_dsf_phy u_dsf_phy (
      .clk            (clk),
      .rst_n          (olt_rst_n),
      .enc_valid      (enc_valid),
      .enc_ready      (enc_ready),
      .enc_data       (enc_data),
      .enc_bytes      (enc_bytes),
      .enc_cw_last    (enc_cw_last),
      .enc_frame_first(enc_frame_first),
      .enc_frame_last (enc_frame_last),
      .enc_frame      (enc_frame),
      .dsf_pon_id     (dsf_pon_id),
      .dsf_profile    (dsf_profile),
      .ser_valid      (phy_ser_valid),
      .ser_ready      (ser_ready && olt_ready),
      .ser_data       (ser_data),
      .dsf_sync       (dsf_sync),
      .dsf_sync_frame (dsf_sync_frame),
      .dsf_underrun   (dsf_underrun)
  );

  cw_dsf_regs u_dsf_regs (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .dsf_cfg_req   (dsf_cfg_req),
      .dsf_cfg_write (dsf_cfg_write),
      .dsf_cfg_addr  (dsf_cfg_addr),
      .dsf_cfg_wdata (dsf_cfg_wdata),
      .dsf_cfg_ack   (dsf_cfg_ack),
      .dsf_cfg_rdata (dsf_cfg_rdata),
      .dsf_cfg_error (dsf_cfg_error),
      .dsf_sync      (dsf_sync),
      .dsf_idle_lanes(dsf_idle_lanes),
      .dsf_underrun  (dsf_underrun),
      .dsf_pon_id    (dsf_pon_id),
      .dsf_profile   (dsf_profile)
  );

  // ranging and activation signals
  wire                 rng_quiet_req;
  wire [         17:0] rng_quiet_units;
  wire                 rng_quiet_rate;
  wire                 bwa_quiet_ack;
  wire [         15:0] bwa_quiet_frame;
  wire [         16:0] bwa_quiet_start;
  wire                 rng_range_req;
  wire [          7:0] rng_range_onu;
  wire                 rng_range_rate;
  wire                 bwa_range_ack;
  wire [ONU_COUNT-1:0] rng_onu_active;
  wire [ONU_COUNT-1:0] rng_onu_down;
  wire                 rng_msg_valid;
  wire                 rng_msg_ready;
  wire [          7:0] rng_msg_onu;
  wire [          7:0] rng_msg_type;
  wire [         95:0] rng_msg_payload;
  wire                 usd_disc_valid;
  wire [         15:0] usd_disc_seq;
  wire [         23:0] usd_disc_position;
  wire [         63:0] usd_disc_serial;
  wire [         31:0] usd_disc_delay;
  wire                 usd_disc_rate;

  // bandwidth allocator
  cw_bwa #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_bwa (
      .clk               (clk),
      .rst_n             (olt_rst_n),
      .bwa_cfg_req       (bwa_cfg_req),
      .bwa_cfg_write     (bwa_cfg_write),
      .bwa_cfg_addr      (bwa_cfg_addr),
      .bwa_cfg_wdata     (bwa_cfg_wdata),
      .bwa_cfg_ack       (bwa_cfg_ack),
      .bwa_cfg_rdata     (bwa_cfg_rdata),
      .bwa_cfg_error     (bwa_cfg_error),
      .bwa_init_done     (bwa_init_done),
      .rng_quiet_req     (rng_quiet_req),
      .rng_quiet_units   (rng_quiet_units),
      .rng_quiet_rate    (rng_quiet_rate),
      .bwa_quiet_ack     (bwa_quiet_ack),
      .bwa_quiet_frame   (bwa_quiet_frame),
      .bwa_quiet_start   (bwa_quiet_start),
      .rng_range_req     (rng_range_req),
      .rng_range_onu     (rng_range_onu),
      .rng_range_rate    (rng_range_rate),
      .bwa_range_ack     (bwa_range_ack),
      .rng_onu_active    (rng_onu_active),
      .dsf_sync          (dsf_sync),
      .dsf_sync_frame    (dsf_sync_frame),
      .bwa_map_valid     (bwa_map_valid),
      .bwa_map_ready     (bwa_map_ready),
      .bwa_map_data      (bwa_map_data),
      .bwa_map_last      (bwa_map_last),
      .bwa_map_empty     (bwa_map_empty),
      .bwa_desc_valid    (bwa_desc_valid),
      .bwa_desc_ready    (bwa_desc_ready),
      .bwa_desc_data     (bwa_desc_data),
      .bwa_rec_valid     (bwa_rec_valid),
      .bwa_rec_ready     (bwa_rec_ready),
      .bwa_rec_data      (bwa_rec_data),
      .usd_rpt_valid     (usd_rpt_valid),
      .usd_rpt_ready     (usd_rpt_ready),
      .usd_rpt_alloc     (usd_rpt_alloc),
      .usd_rpt_words     (usd_rpt_words),
      .usd_rpt_seq       (usd_rpt_seq),
      .usd_bh_valid      (usd_bh_valid),
      .usd_bh_onu        (usd_bh_onu),
      .usd_bh_pending    (usd_bh_pending),
      .bwa_deadline_alarm(bwa_deadline_alarm)
  );

  // upstream burst aligner
  cw_usa u_usa (
      .clk             (clk),
      .rst_n           (olt_rst_n),
      .bwa_desc_valid  (bwa_desc_valid),
      .bwa_desc_ready  (bwa_desc_ready),
      .bwa_desc_data   (bwa_desc_data),
      .dsf_sync        (dsf_sync),
      .dsf_sync_frame  (dsf_sync_frame),
      .cfg_teqd        (cfg_teqd),
      .win_valid       (usa_win_valid),
      .win_quiet       (win_quiet),
      .win_frame       (win_frame),
      .win_start       (win_start),
      .win_length      (win_length),
      .win_rate        (win_rate),
      .rx_valid        (rx_valid && olt_ready),
      .rx_start        (rx_start),
      .rx_data         (rx_data),
      .usa_cw_valid    (usa_cw_valid),
      .usa_cw_data     (usa_cw_data),
      .usa_cw_count    (usa_cw_count),
      .usa_cw_sop      (usa_cw_sop),
      .usa_cw_eop      (usa_cw_eop),
      .usa_cw_tag      (usa_cw_tag),
      .usa_drift_valid (usa_drift_valid),
      .usa_drift_onu   (usa_drift_onu),
      .usa_drift_offset(usa_drift_offset),
      .usa_cfg_req     (usa_cfg_req),
      .usa_cfg_write   (usa_cfg_write),
      .usa_cfg_addr    (usa_cfg_addr),
      .usa_cfg_wdata   (usa_cfg_wdata),
      .usa_cfg_ack     (usa_cfg_ack),
      .usa_cfg_rdata   (usa_cfg_rdata),
      .usa_cfg_error   (usa_cfg_error),
      .usa_init_done   (usa_init_done)
  );

  // ranging and activation, off after reset
  cw_rng #(
      .ONU_COUNT(ONU_COUNT)
  ) u_rng (
      .clk              (clk),
      .rst_n            (olt_rst_n),
      .cfg_teqd         (cfg_teqd),
      .dsf_sync         (dsf_sync),
      .bwa_desc_valid   (bwa_desc_valid),
      .bwa_desc_ready   (bwa_desc_ready),
      .bwa_desc_data    (bwa_desc_data),
      .rng_quiet_req    (rng_quiet_req),
      .rng_quiet_units  (rng_quiet_units),
      .rng_quiet_rate   (rng_quiet_rate),
      .bwa_quiet_ack    (bwa_quiet_ack),
      .bwa_quiet_frame  (bwa_quiet_frame),
      .bwa_quiet_start  (bwa_quiet_start),
      .rng_range_req    (rng_range_req),
      .rng_range_onu    (rng_range_onu),
      .rng_range_rate   (rng_range_rate),
      .bwa_range_ack    (bwa_range_ack),
      .rng_onu_active   (rng_onu_active),
      .rng_onu_down     (rng_onu_down),
      .usa_drift_valid  (usa_drift_valid),
      .usa_drift_onu    (usa_drift_onu),
      .usa_drift_offset (usa_drift_offset),
      .usa_cw_valid     (usa_cw_valid),
      .usa_cw_sop       (usa_cw_sop),
      .usa_cw_tag       (usa_cw_tag),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate),
      .rng_msg_valid    (rng_msg_valid),
      .rng_msg_ready    (rng_msg_ready),
      .rng_msg_onu      (rng_msg_onu),
      .rng_msg_type     (rng_msg_type),
      .rng_msg_payload  (rng_msg_payload),
      .rng_lob_alarm    (rng_lob_alarm),
      .rng_cfg_req      (rng_cfg_req),
      .rng_cfg_write    (rng_cfg_write),
      .rng_cfg_addr     (rng_cfg_addr),
      .rng_cfg_wdata    (rng_cfg_wdata),
      .rng_cfg_ack      (rng_cfg_ack),
      .rng_cfg_rdata    (rng_cfg_rdata),
      .rng_cfg_error    (rng_cfg_error),
      .rng_init_done    (rng_init_done)
  );

  // LDPC decoder
  cw_dec #(
      .DEC_P(DEC_P)
  ) u_dec (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .cfg_hard      (cfg_hard),
      .usa_cw_valid  (usa_cw_valid),
      .usa_cw_data   (usa_cw_data),
      .usa_cw_count  (usa_cw_count),
      .usa_cw_sop    (usa_cw_sop),
      .usa_cw_eop    (usa_cw_eop),
      .usa_cw_tag    (usa_cw_tag),
      .dec_out_valid (dec_out_valid),
      .dec_out_ready (dec_out_ready),
      .dec_out_data  (dec_out_data),
      .dec_out_bytes (dec_out_bytes),
      .dec_out_sop   (dec_out_sop),
      .dec_out_eop   (dec_out_eop),
      .dec_out_tag   (dec_out_tag),
      .dec_out_result(dec_out_result),
      .dec_cfg_req   (dec_cfg_req),
      .dec_cfg_write (dec_cfg_write),
      .dec_cfg_addr  (dec_cfg_addr),
      .dec_cfg_wdata (dec_cfg_wdata),
      .dec_cfg_ack   (dec_cfg_ack),
      .dec_cfg_rdata (dec_cfg_rdata),
      .dec_cfg_error (dec_cfg_error),
      .dec_init_done (dec_init_done)
  );

  // upstream deframer and reassembly
  cw_usd #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT),
      .PORT_COUNT (PORT_COUNT),
      .USR_CELLS  (USR_CELLS),
      .AES_HOOK   (1)
  ) u_usd (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .dec_out_valid (dec_out_valid),
      .dec_out_ready (dec_out_ready),
      .dec_out_data  (dec_out_data),
      .dec_out_bytes (dec_out_bytes),
      .dec_out_sop   (dec_out_sop),
      .dec_out_eop   (dec_out_eop),
      .dec_out_tag   (dec_out_tag),
      .dec_out_result(dec_out_result),
      .bwa_rec_valid (bwa_rec_valid),
      .bwa_rec_ready (bwa_rec_ready),
      .bwa_rec_data  (bwa_rec_data),
      .usd_rpt_valid (usd_rpt_valid),
      .usd_rpt_ready (usd_rpt_ready),
      .usd_rpt_alloc (usd_rpt_alloc),
      .usd_rpt_words (usd_rpt_words),
      .usd_rpt_seq   (usd_rpt_seq),
      .usd_bh_valid    (usd_bh_valid),
      .usd_bh_onu      (usd_bh_onu),
      .usd_bh_ack      (usd_bh_ack),
      .usd_bh_ack_valid(usd_bh_ack_valid),
      .usd_bh_pending  (usd_bh_pending),
      .usd_hec_valid   (usd_hec_valid),
      .usd_hec_onu     (usd_hec_onu),
      .usd_hec_fixed   (usd_hec_fixed),
      .usd_hec_failed  (usd_hec_failed),
      .usd_overflow    (usd_overflow),
      .usd_msg_valid   (usd_msg_valid),
      .usd_msg_ready   (usd_msg_ready),
      .usd_msg_data    (usd_msg_data),
      .usd_msg_onu     (usd_msg_onu),
      .usd_msg_last    (usd_msg_last),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate),
      .usd_dcr_valid   (usd_dcr_valid),
      .usd_dcr_payload (usd_dcr_payload),
      .usd_dcr_key     (usd_dcr_key),
      .usd_dcr_onu     (usd_dcr_onu),
      .usd_dcr_lane    (usd_dcr_lane),
      .usd_dcr_seq     (usd_dcr_seq),
      .usd_dcr_data    (usd_dcr_data),
      .usd_dcr_bad     (usd_dcr_bad),
      .usd_dcr_event   (usd_dcr_event),
      .aes_dcr_hold    (aes_dcr_hold),
      .usd_ev_hold     (usd_ev_hold),
      .aes_dcr_valid   (aes_dcr_valid),
      .aes_dcr_data    (aes_dcr_data),
      .aes_dcr_bad     (aes_dcr_bad),
      .aes_dcr_event   (aes_dcr_event),
      .rng_onu_down    (rng_onu_down),
      .m_us_tvalid   (usd_us_tvalid),
      .m_us_tready   (usd_us_tready),
      .m_us_tdata    (m_us_tdata),
      .m_us_tkeep    (m_us_tkeep),
      .m_us_tlast    (m_us_tlast),
      .m_us_tuser    (m_us_tuser),
      .dsf_sync      (dsf_sync),
      .usd_cfg_req   (usd_cfg_req),
      .usd_cfg_write (usd_cfg_write),
      .usd_cfg_addr  (usd_cfg_addr),
      .usd_cfg_wdata (usd_cfg_wdata),
      .usd_cfg_ack   (usd_cfg_ack),
      .usd_cfg_rdata (usd_cfg_rdata),
      .usd_cfg_error (usd_cfg_error),
      .usd_init_done (usd_init_done)
  );

  // statistics
  cw_stat #(
      .ONU_COUNT(ONU_COUNT)
  ) u_stat (
      .clk                    (clk),
      .rst_n                  (olt_rst_n),
      .stat_cfg_req           (stat_cfg_req),
      .stat_cfg_write         (stat_cfg_write),
      .stat_cfg_addr          (stat_cfg_addr),
      .stat_cfg_wdata         (stat_cfg_wdata),
      .stat_cfg_ack           (stat_cfg_ack),
      .stat_cfg_rdata         (stat_cfg_rdata),
      .stat_cfg_error         (stat_cfg_error),
      .stat_init_done         (stat_init_done),
      .dsf_sync               (dsf_sync),
      .dsf_sync_frame         (dsf_sync_frame),
      .cfg_teqd               (cfg_teqd),
      .m_us_tvalid            (m_us_tvalid),
      .m_us_tready            (m_us_tready),
      .m_us_tkeep             (m_us_tkeep),
      .m_us_tlast             (m_us_tlast),
      .m_us_tuser             (m_us_tuser),
      .dsq_ds_valid           (dsq_ds_valid),
      .dsq_ds_ready           (dsq_ds_ready),
      .dsq_ds_last            (dsq_ds_last),
      .dsq_ds_port            (dsq_ds_port),
      .dsq_ds_length          (dsq_ds_length),
      .dsq_drop_valid         (dsq_drop_valid),
      .dsq_drop_port          (dsq_drop_port),
      .usa_cw_valid           (usa_cw_valid),
      .usa_cw_sop             (usa_cw_sop),
      .usa_cw_tag             (usa_cw_tag),
      .dec_out_valid          (dec_out_valid),
      .dec_out_ready          (dec_out_ready),
      .dec_out_sop            (dec_out_sop),
      .dec_out_tag            (dec_out_tag),
      .dec_out_result         (dec_out_result),
      .usd_hec_valid          (usd_hec_valid),
      .usd_hec_onu            (usd_hec_onu),
      .usd_hec_fixed          (usd_hec_fixed),
      .usd_hec_failed         (usd_hec_failed),
      .win_valid              (win_valid),
      .win_frame              (win_frame),
      .rx_valid               (rx_valid && olt_ready),
      .stat_los_alarm         (stat_los_alarm),
      .stat_lost_alarm        (stat_lost_alarm),
      .stat_dec_overflow_alarm(stat_dec_overflow_alarm)
  );

  // AES-CTR, downstream between the builder and the encoder, upstream at the
  // deframer's decryption point
  cw_aes #(
      .ONU_COUNT(ONU_COUNT),
      .EVENT_W  (AES_EVENT_W)
  ) u_aes (
      .clk             (clk),
      .rst_n           (olt_rst_n),
      .aes_cfg_req     (aes_cfg_req),
      .aes_cfg_write   (aes_cfg_write),
      .aes_cfg_addr    (aes_cfg_addr),
      .aes_cfg_wdata   (aes_cfg_wdata),
      .aes_cfg_ack     (aes_cfg_ack),
      .aes_cfg_rdata   (aes_cfg_rdata),
      .aes_cfg_error   (aes_cfg_error),
      .aes_init_done   (aes_init_done),
      .cfg_teqd        (cfg_teqd),
      .dsf_sync        (dsf_sync),
      .dsf_sync_frame  (dsf_sync_frame),
      .dsf_build_frame (dsf_build_frame),
      .aes_key_slot    (aes_key_slot),
      .dsf_crypt_enable(dsf_crypt_enable),
      .dsf_tc_valid    (dsf_tc_valid),
      .dsf_tc_ready    (dsf_tc_ready),
      .dsf_tc_data     (dsf_tc_data),
      .dsf_tc_first    (dsf_tc_first),
      .dsf_tc_last     (dsf_tc_last),
      .dsf_tc_frame    (dsf_tc_frame),
      .dsf_tc_crypt    (dsf_tc_crypt),
      .dsf_tc_onu      (dsf_tc_onu),
      .dsf_tc_key      (dsf_tc_key),
      .aes_tc_valid    (aes_tc_valid),
      .aes_tc_ready    (aes_tc_ready),
      .aes_tc_data     (aes_tc_data),
      .aes_tc_first    (aes_tc_first),
      .aes_tc_last     (aes_tc_last),
      .aes_tc_frame    (aes_tc_frame),
      .bwa_desc_valid  (bwa_desc_valid),
      .bwa_desc_ready  (bwa_desc_ready),
      .bwa_desc_data   (bwa_desc_data),
      .usd_dcr_valid   (usd_dcr_valid),
      .usd_dcr_payload (usd_dcr_payload),
      .usd_dcr_key     (usd_dcr_key),
      .usd_dcr_onu     (usd_dcr_onu),
      .usd_dcr_lane    (usd_dcr_lane),
      .usd_dcr_seq     (usd_dcr_seq),
      .usd_dcr_data    (usd_dcr_data),
      .usd_dcr_bad     (usd_dcr_bad),
      .usd_dcr_event   (usd_dcr_event),
      .aes_dcr_hold    (aes_dcr_hold),
      .usd_ev_hold     (usd_ev_hold),
      .aes_dcr_valid   (aes_dcr_valid),
      .aes_dcr_data    (aes_dcr_data),
      .aes_dcr_bad     (aes_dcr_bad),
      .aes_dcr_event   (aes_dcr_event)
  );

  // message engine
  cw_msg #(
      .ONU_COUNT(ONU_COUNT)
  ) u_msg (
      .clk              (clk),
      .rst_n            (olt_rst_n),
      .s_cpu_tvalid     (s_cpu_tvalid && olt_ready),
      .s_cpu_tready     (msg_s_cpu_tready),
      .s_cpu_tdata      (s_cpu_tdata),
      .s_cpu_tlast      (s_cpu_tlast),
      .m_cpu_tvalid     (msg_m_cpu_tvalid),
      .m_cpu_tready     (m_cpu_tready && olt_ready),
      .m_cpu_tdata      (m_cpu_tdata),
      .m_cpu_tlast      (m_cpu_tlast),
      .msg_ds_valid     (msg_ds_valid),
      .msg_ds_ready     (msg_ds_ready),
      .msg_ds_data      (msg_ds_data),
      .msg_ds_count     (msg_ds_count),
      .dsf_sync         (dsf_sync),
      .dsf_sync_frame   (dsf_sync_frame),
      .usd_bh_valid     (usd_bh_valid),
      .usd_bh_onu       (usd_bh_onu),
      .usd_bh_ack       (usd_bh_ack),
      .usd_bh_ack_valid (usd_bh_ack_valid),
      .usd_msg_valid    (usd_msg_valid),
      .usd_msg_ready    (usd_msg_ready),
      .usd_msg_data     (usd_msg_data),
      .usd_msg_onu      (usd_msg_onu),
      .usd_msg_last     (usd_msg_last),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate),
      .rng_msg_valid    (rng_msg_valid),
      .rng_msg_ready    (rng_msg_ready),
      .rng_msg_onu      (rng_msg_onu),
      .rng_msg_type     (rng_msg_type),
      .rng_msg_payload  (rng_msg_payload),
      .msg_cfg_req      (msg_cfg_req),
      .msg_cfg_write    (msg_cfg_write),
      .msg_cfg_addr     (msg_cfg_addr),
      .msg_cfg_wdata    (msg_cfg_wdata),
      .msg_cfg_ack      (msg_cfg_ack),
      .msg_cfg_rdata    (msg_cfg_rdata),
      .msg_cfg_error    (msg_cfg_error),
      .msg_init_done    (msg_init_done)
  );

endmodule
