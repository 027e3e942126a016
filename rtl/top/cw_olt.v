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
  localparam [15:0] UNITS_PRESENT = 16'h0ffe;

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
  wire        enc_cfg_req;
  wire        enc_cfg_write;
  wire [19:0] enc_cfg_addr;
  wire [31:0] enc_cfg_wdata;
  wire        enc_cfg_ack;
  wire [31:0] enc_cfg_rdata;
  wire        enc_cfg_error;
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

  // Every port stays closed until all units have cleared their tables
  // (olt_ready, below).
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
  wire                 msg_rng_valid;
  wire                 msg_rng_kind;
  wire [          7:0] msg_rng_onu;
  wire [          1:0] msg_rng_event;
  wire [          3:0] msg_rng_age;
  wire                 usd_disc_valid;
  wire [         15:0] usd_disc_seq;
  wire [         23:0] usd_disc_position;
  wire [         63:0] usd_disc_serial;
  wire [         31:0] usd_disc_delay;
  wire                 usd_disc_rate;

  // -------------------------------------------------------------------------
  // Registers between units
  //
  // Every signal that a unit drives from logic passes a register, or a skid
  // buffer on a stream, before another unit reads it. Each unit is timed
  // alone against port budgets of 70% of the cycle on both sides, and a path
  // through the logic of two units would need up to 140%.

  // block ready
  reg stat_init_done_r;
  reg olt_ready_q;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      stat_init_done_r <= 1'b0;
      olt_ready_q <= 1'b0;
    end else begin
      stat_init_done_r <= stat_init_done;
      olt_ready_q <= dsq_init_done && usa_init_done && dec_init_done && usd_init_done &&
          bwa_init_done && aes_init_done && stat_init_done_r && rng_init_done && msg_init_done;
    end
  end

  // The synchronized reset closes the ports too. In simulation a register
  // whose reset is low from time 0 keeps its first value until a clock edge.
  assign olt_ready = olt_ready_q && olt_rst_n;

  // Frame sync, a copy for each unit. Every unit sees it a cycle after the
  // serializer's handshake, and the configuration requests are a cycle late
  // too, so a write still counts against the same frame sync.
  localparam SYNC_COPIES = 10;
  localparam SYNC_AES = 0, SYNC_BWA = 1, SYNC_DSF = 2, SYNC_DSQ = 3, SYNC_MSG = 4;
  localparam SYNC_REG = 5, SYNC_RNG = 6, SYNC_STAT = 7, SYNC_USA = 8, SYNC_USD = 9;
  (* keep = "true" *) reg [SYNC_COPIES-1:0] dsf_sync_r;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      dsf_sync_r <= {SYNC_COPIES{1'b0}};
    end else begin
      dsf_sync_r <= {SYNC_COPIES{dsf_sync}};
    end
  end

  // Configuration requests, a copy for each unit. The acknowledgment clears
  // the copy, which falls in the cycle after it, as the register unit's does.
  localparam CFG_COPIES = 10;
  localparam CFG_DSQ = 0, CFG_DSF = 1, CFG_USA = 2, CFG_DEC = 3, CFG_USD = 4;
  localparam CFG_BWA = 5, CFG_RNG = 6, CFG_MSG = 7, CFG_AES = 8, CFG_STAT = 9;
  wire [CFG_COPIES-1:0] cfg_req = {stat_cfg_req, aes_cfg_req, msg_cfg_req, rng_cfg_req,
      bwa_cfg_req, usd_cfg_req, dec_cfg_req, usa_cfg_req, dsf_cfg_req, dsq_cfg_req};
  wire [CFG_COPIES-1:0] cfg_ack = {stat_cfg_ack, aes_cfg_ack, msg_cfg_ack, rng_cfg_ack,
      bwa_cfg_ack, usd_cfg_ack, dec_cfg_ack, usa_cfg_ack, dsf_cfg_ack, dsq_cfg_ack};
  wire [CFG_COPIES-1:0] cfg_write = {stat_cfg_write, aes_cfg_write, msg_cfg_write,
      rng_cfg_write, bwa_cfg_write, usd_cfg_write, dec_cfg_write, usa_cfg_write, dsf_cfg_write,
      dsq_cfg_write};
  wire [20*CFG_COPIES-1:0] cfg_addr = {stat_cfg_addr, aes_cfg_addr, msg_cfg_addr, rng_cfg_addr,
      bwa_cfg_addr, usd_cfg_addr, dec_cfg_addr, usa_cfg_addr, dsf_cfg_addr, dsq_cfg_addr};
  wire [32*CFG_COPIES-1:0] cfg_wdata = {stat_cfg_wdata, aes_cfg_wdata, msg_cfg_wdata,
      rng_cfg_wdata, bwa_cfg_wdata, usd_cfg_wdata, dec_cfg_wdata, usa_cfg_wdata, dsf_cfg_wdata,
      dsq_cfg_wdata};
  (* keep = "true" *) reg [CFG_COPIES-1:0] cfg_req_r;
  (* keep = "true" *) reg [CFG_COPIES-1:0] cfg_write_r;
  (* keep = "true" *) reg [20*CFG_COPIES-1:0] cfg_addr_r;
  (* keep = "true" *) reg [32*CFG_COPIES-1:0] cfg_wdata_r;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      cfg_req_r <= {CFG_COPIES{1'b0}};
    end else begin
      cfg_req_r <= cfg_req & ~cfg_ack;
    end
  end

  always @(posedge clk) begin
    cfg_write_r <= cfg_write;
    cfg_addr_r  <= cfg_addr;
    cfg_wdata_r <= cfg_wdata;
  end

  // queue manager to framer
  localparam DSQ_DS_W = 256 + 1 + 12 + 14 + 8 + 1;
  wire         dsq_ds_valid_r;
  wire         dsq_ds_ready_r;
  wire [255:0] dsq_ds_data_r;
  wire         dsq_ds_last_r;
  wire [ 11:0] dsq_ds_port_r;
  wire [ 13:0] dsq_ds_length_r;
  wire [  7:0] dsq_ds_onu_r;
  wire         dsq_ds_crypt_r;
  reg          dsq_backlog_r;
  reg          dsq_ds_valid_m;
  reg          dsq_ds_ready_m;
  reg          dsq_ds_last_m;
  reg  [ 11:0] dsq_ds_port_m;
  reg  [ 13:0] dsq_ds_length_m;

  cw_skid #(
      .WIDTH(DSQ_DS_W)
  ) u_dsq_ds_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (dsq_ds_valid),
      .skid_in_ready (dsq_ds_ready),
      .skid_in_data  ({dsq_ds_data, dsq_ds_last, dsq_ds_port, dsq_ds_length, dsq_ds_onu,
                       dsq_ds_crypt}),
      .skid_out_valid(dsq_ds_valid_r),
      .skid_out_ready(dsq_ds_ready_r),
      .skid_out_data ({dsq_ds_data_r, dsq_ds_last_r, dsq_ds_port_r, dsq_ds_length_r,
                       dsq_ds_onu_r, dsq_ds_crypt_r})
  );

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      dsq_backlog_r  <= 1'b0;
      dsq_ds_valid_m <= 1'b0;
      dsq_ds_ready_m <= 1'b0;
    end else begin
      dsq_backlog_r  <= dsq_backlog;
      dsq_ds_valid_m <= dsq_ds_valid_r;
      dsq_ds_ready_m <= dsq_ds_ready_r;
    end
  end

  always @(posedge clk) begin
    dsq_ds_last_m   <= dsq_ds_last_r;
    dsq_ds_port_m   <= dsq_ds_port_r;
    dsq_ds_length_m <= dsq_ds_length_r;
  end

  // allocator to framer
  wire        bwa_map_valid_r;
  wire        bwa_map_ready_r;
  wire [63:0] bwa_map_data_r;
  wire        bwa_map_last_r;
  wire        bwa_map_empty_r;

  cw_skid #(
      .WIDTH(64 + 2)
  ) u_bwa_map_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (bwa_map_valid),
      .skid_in_ready (bwa_map_ready),
      .skid_in_data  ({bwa_map_data, bwa_map_last, bwa_map_empty}),
      .skid_out_valid(bwa_map_valid_r),
      .skid_out_ready(bwa_map_ready_r),
      .skid_out_data ({bwa_map_data_r, bwa_map_last_r, bwa_map_empty_r})
  );

  // Message engine to framer. The framer takes exactly msg_ds_count
  // messages, so its count adds the whole messages in the skid buffer. A
  // message leaving the engine is taken off at once and a new one counts a
  // cycle later, to avoid naming a message that is not there. The engine
  // keeps a message's stage place until msg_ds_taken_r, a cycle after the
  // framer takes its second beat, so the framer is never offered more than
  // 16.
  wire         msg_ds_valid_r;
  wire         msg_ds_ready_r;
  wire [255:0] msg_ds_data_r;
  reg  [  7:0] msg_ds_count_r;
  reg          msg_ds_taken_r;
  reg          msg_ds_in_second;
  reg          msg_ds_out_second;
  reg  [  1:0] msg_ds_skid_count;
  wire         msg_ds_in_end = msg_ds_valid && msg_ds_ready && msg_ds_in_second;
  wire         msg_ds_out_end = msg_ds_valid_r && msg_ds_ready_r && msg_ds_out_second;
  wire [  1:0] msg_ds_skid_next = msg_ds_skid_count + {1'b0, msg_ds_in_end} -
      {1'b0, msg_ds_out_end};

  cw_skid #(
      .WIDTH(256)
  ) u_msg_ds_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (msg_ds_valid),
      .skid_in_ready (msg_ds_ready),
      .skid_in_data  (msg_ds_data),
      .skid_out_valid(msg_ds_valid_r),
      .skid_out_ready(msg_ds_ready_r),
      .skid_out_data (msg_ds_data_r)
  );

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      msg_ds_in_second <= 1'b0;
      msg_ds_out_second <= 1'b0;
      msg_ds_skid_count <= 2'd0;
      msg_ds_count_r <= 8'd0;
      msg_ds_taken_r <= 1'b0;
    end else begin
      if (msg_ds_valid && msg_ds_ready) msg_ds_in_second <= !msg_ds_in_second;
      if (msg_ds_valid_r && msg_ds_ready_r) msg_ds_out_second <= !msg_ds_out_second;
      msg_ds_skid_count <= msg_ds_skid_next;
      msg_ds_count_r <= msg_ds_count - {7'd0, msg_ds_in_end} + {6'd0, msg_ds_skid_next};
      msg_ds_taken_r <= msg_ds_out_end;
    end
  end

  // framer to AES unit
  localparam TC_W = 256 + 2 + 51 + 4 + 16 + 2;
  wire         dsf_tc_valid_r;
  wire         dsf_tc_ready_r;
  wire [255:0] dsf_tc_data_r;
  wire         dsf_tc_first_r;
  wire         dsf_tc_last_r;
  wire [ 50:0] dsf_tc_frame_r;
  wire [  3:0] dsf_tc_crypt_r;
  wire [ 15:0] dsf_tc_onu_r;
  wire [  1:0] dsf_tc_key_r;

  cw_skid #(
      .WIDTH(TC_W)
  ) u_dsf_tc_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (dsf_tc_valid),
      .skid_in_ready (dsf_tc_ready),
      .skid_in_data  ({dsf_tc_data, dsf_tc_first, dsf_tc_last, dsf_tc_frame, dsf_tc_crypt,
                       dsf_tc_onu, dsf_tc_key}),
      .skid_out_valid(dsf_tc_valid_r),
      .skid_out_ready(dsf_tc_ready_r),
      .skid_out_data ({dsf_tc_data_r, dsf_tc_first_r, dsf_tc_last_r, dsf_tc_frame_r,
                       dsf_tc_crypt_r, dsf_tc_onu_r, dsf_tc_key_r})
  );

  // AES unit to encoder
  wire         aes_tc_valid_r;
  wire         aes_tc_ready_r;
  wire [255:0] aes_tc_data_r;
  wire         aes_tc_first_r;
  wire         aes_tc_last_r;
  wire [ 50:0] aes_tc_frame_r;

  cw_skid #(
      .WIDTH(256 + 2 + 51)
  ) u_aes_tc_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (aes_tc_valid),
      .skid_in_ready (aes_tc_ready),
      .skid_in_data  ({aes_tc_data, aes_tc_first, aes_tc_last, aes_tc_frame}),
      .skid_out_valid(aes_tc_valid_r),
      .skid_out_ready(aes_tc_ready_r),
      .skid_out_data ({aes_tc_data_r, aes_tc_first_r, aes_tc_last_r, aes_tc_frame_r})
  );

  // encoder to framer PHY
  wire         enc_valid_r;
  wire         enc_ready_r;
  wire [255:0] enc_data_r;
  wire [  5:0] enc_bytes_r;
  wire         enc_cw_last_r;
  wire         enc_frame_first_r;
  wire         enc_frame_last_r;
  wire [ 50:0] enc_frame_r;

  cw_skid #(
      .WIDTH(256 + 6 + 3 + 51)
  ) u_enc_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (enc_valid),
      .skid_in_ready (enc_ready),
      .skid_in_data  ({enc_data, enc_bytes, enc_cw_last, enc_frame_first, enc_frame_last,
                       enc_frame}),
      .skid_out_valid(enc_valid_r),
      .skid_out_ready(enc_ready_r),
      .skid_out_data ({enc_data_r, enc_bytes_r, enc_cw_last_r, enc_frame_first_r,
                       enc_frame_last_r, enc_frame_r})
  );

  // allocator to aligner, watched by ranging and the AES unit
  wire        bwa_desc_valid_r;
  wire        bwa_desc_ready_r;
  wire [80:0] bwa_desc_data_r;
  reg         bwa_desc_valid_m;
  reg         bwa_desc_ready_m;
  reg  [80:0] bwa_desc_data_m;

  cw_skid #(
      .WIDTH(81)
  ) u_bwa_desc_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (bwa_desc_valid),
      .skid_in_ready (bwa_desc_ready),
      .skid_in_data  (bwa_desc_data),
      .skid_out_valid(bwa_desc_valid_r),
      .skid_out_ready(bwa_desc_ready_r),
      .skid_out_data (bwa_desc_data_r)
  );

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      bwa_desc_valid_m <= 1'b0;
      bwa_desc_ready_m <= 1'b0;
    end else begin
      bwa_desc_valid_m <= bwa_desc_valid_r;
      bwa_desc_ready_m <= bwa_desc_ready_r;
    end
  end

  always @(posedge clk) begin
    bwa_desc_data_m <= bwa_desc_data_r;
  end

  // allocator to deframer
  wire        bwa_rec_valid_r;
  wire        bwa_rec_ready_r;
  wire [55:0] bwa_rec_data_r;

  cw_skid #(
      .WIDTH(56)
  ) u_bwa_rec_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (bwa_rec_valid),
      .skid_in_ready (bwa_rec_ready),
      .skid_in_data  (bwa_rec_data),
      .skid_out_valid(bwa_rec_valid_r),
      .skid_out_ready(bwa_rec_ready_r),
      .skid_out_data (bwa_rec_data_r)
  );

  // decoder to deframer, watched by the statistics unit
  localparam DEC_OUT_W = 256 + 6 + 2 + 56 + 22;
  wire         dec_out_valid_r;
  wire         dec_out_ready_r;
  wire [255:0] dec_out_data_r;
  wire [  5:0] dec_out_bytes_r;
  wire         dec_out_sop_r;
  wire         dec_out_eop_r;
  wire [ 55:0] dec_out_tag_r;
  wire [ 21:0] dec_out_result_r;
  reg          dec_out_valid_m;
  reg          dec_out_ready_m;
  reg          dec_out_sop_m;
  reg  [ 55:0] dec_out_tag_m;
  reg  [ 21:0] dec_out_result_m;

  cw_skid #(
      .WIDTH(DEC_OUT_W)
  ) u_dec_out_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (dec_out_valid),
      .skid_in_ready (dec_out_ready),
      .skid_in_data  ({dec_out_data, dec_out_bytes, dec_out_sop, dec_out_eop, dec_out_tag,
                       dec_out_result}),
      .skid_out_valid(dec_out_valid_r),
      .skid_out_ready(dec_out_ready_r),
      .skid_out_data ({dec_out_data_r, dec_out_bytes_r, dec_out_sop_r, dec_out_eop_r,
                       dec_out_tag_r, dec_out_result_r})
  );

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      dec_out_valid_m <= 1'b0;
      dec_out_ready_m <= 1'b0;
    end else begin
      dec_out_valid_m <= dec_out_valid;
      dec_out_ready_m <= dec_out_ready;
    end
  end

  always @(posedge clk) begin
    dec_out_sop_m    <= dec_out_sop;
    dec_out_tag_m    <= dec_out_tag;
    dec_out_result_m <= dec_out_result;
  end

  // deframer to allocator
  wire        usd_rpt_valid_r;
  wire        usd_rpt_ready_r;
  wire [11:0] usd_rpt_alloc_r;
  wire [23:0] usd_rpt_words_r;
  wire [15:0] usd_rpt_seq_r;

  cw_skid #(
      .WIDTH(12 + 24 + 16)
  ) u_usd_rpt_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (usd_rpt_valid),
      .skid_in_ready (usd_rpt_ready),
      .skid_in_data  ({usd_rpt_alloc, usd_rpt_words, usd_rpt_seq}),
      .skid_out_valid(usd_rpt_valid_r),
      .skid_out_ready(usd_rpt_ready_r),
      .skid_out_data ({usd_rpt_alloc_r, usd_rpt_words_r, usd_rpt_seq_r})
  );

  // deframer to message engine
  wire        usd_msg_valid_r;
  wire        usd_msg_ready_r;
  wire [63:0] usd_msg_data_r;
  wire [ 7:0] usd_msg_onu_r;
  wire        usd_msg_last_r;

  cw_skid #(
      .WIDTH(64 + 8 + 1)
  ) u_usd_msg_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (usd_msg_valid),
      .skid_in_ready (usd_msg_ready),
      .skid_in_data  ({usd_msg_data, usd_msg_onu, usd_msg_last}),
      .skid_out_valid(usd_msg_valid_r),
      .skid_out_ready(usd_msg_ready_r),
      .skid_out_data ({usd_msg_data_r, usd_msg_onu_r, usd_msg_last_r})
  );

  // ranging to message engine
  wire        rng_msg_valid_r;
  wire        rng_msg_ready_r;
  wire [ 7:0] rng_msg_onu_r;
  wire [ 7:0] rng_msg_type_r;
  wire [95:0] rng_msg_payload_r;

  cw_skid #(
      .WIDTH(8 + 8 + 96)
  ) u_rng_msg_skid (
      .clk           (clk),
      .rst_n         (olt_rst_n),
      .skid_in_valid (rng_msg_valid),
      .skid_in_ready (rng_msg_ready),
      .skid_in_data  ({rng_msg_onu, rng_msg_type, rng_msg_payload}),
      .skid_out_valid(rng_msg_valid_r),
      .skid_out_ready(rng_msg_ready_r),
      .skid_out_data ({rng_msg_onu_r, rng_msg_type_r, rng_msg_payload_r})
  );

  // message engine events to ranging
  reg       msg_rng_valid_r;
  reg       msg_rng_kind_r;
  reg [7:0] msg_rng_onu_r;
  reg [1:0] msg_rng_event_r;
  reg [3:0] msg_rng_age_r;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      msg_rng_valid_r <= 1'b0;
    end else begin
      msg_rng_valid_r <= msg_rng_valid;
    end
  end

  always @(posedge clk) begin
    msg_rng_kind_r  <= msg_rng_kind;
    msg_rng_onu_r   <= msg_rng_onu;
    msg_rng_event_r <= msg_rng_event;
    msg_rng_age_r   <= msg_rng_age;
  end

  // ranging burst request, cleared by the acknowledgment
  reg rng_range_req_r;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      rng_range_req_r <= 1'b0;
    end else begin
      rng_range_req_r <= rng_range_req && !bwa_range_ack;
    end
  end

  // Deframer to AES unit. The register adds one event in flight to the four
  // that the AES unit's FIFO keeps spare above its hold level.
  reg                    usd_dcr_valid_r;
  reg                    usd_dcr_payload_r;
  reg  [            1:0] usd_dcr_key_r;
  reg  [            7:0] usd_dcr_onu_r;
  reg  [           16:0] usd_dcr_lane_r;
  reg  [           15:0] usd_dcr_seq_r;
  reg  [           63:0] usd_dcr_data_r;
  reg                    usd_dcr_bad_r;
  reg  [AES_EVENT_W-1:0] usd_dcr_event_r;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      usd_dcr_valid_r <= 1'b0;
    end else begin
      usd_dcr_valid_r <= usd_dcr_valid;
    end
  end

  always @(posedge clk) begin
    usd_dcr_payload_r <= usd_dcr_payload;
    usd_dcr_key_r     <= usd_dcr_key;
    usd_dcr_onu_r     <= usd_dcr_onu;
    usd_dcr_lane_r    <= usd_dcr_lane;
    usd_dcr_seq_r     <= usd_dcr_seq;
    usd_dcr_data_r    <= usd_dcr_data;
    usd_dcr_bad_r     <= usd_dcr_bad;
    usd_dcr_event_r   <= usd_dcr_event;
  end

  // statistics events and watched ports
  reg         dsq_drop_valid_r;
  reg  [11:0] dsq_drop_port_r;
  reg         usd_hec_valid_r;
  reg  [ 7:0] usd_hec_onu_r;
  reg         usd_hec_fixed_r;
  reg         usd_hec_failed_r;
  reg         m_us_tvalid_m;
  reg         m_us_tready_m;
  reg  [31:0] m_us_tkeep_m;
  reg         m_us_tlast_m;
  reg  [12:0] m_us_tuser_m;
  reg         win_valid_m;
  reg  [15:0] win_frame_m;

  always @(posedge clk or negedge olt_rst_n) begin
    if (!olt_rst_n) begin
      dsq_drop_valid_r <= 1'b0;
      usd_hec_valid_r  <= 1'b0;
      m_us_tvalid_m    <= 1'b0;
      m_us_tready_m    <= 1'b0;
      win_valid_m      <= 1'b0;
    end else begin
      dsq_drop_valid_r <= dsq_drop_valid;
      usd_hec_valid_r  <= usd_hec_valid;
      m_us_tvalid_m    <= m_us_tvalid;
      m_us_tready_m    <= m_us_tready;
      win_valid_m      <= win_valid;
    end
  end

  always @(posedge clk) begin
    dsq_drop_port_r  <= dsq_drop_port;
    usd_hec_onu_r    <= usd_hec_onu;
    usd_hec_fixed_r  <= usd_hec_fixed;
    usd_hec_failed_r <= usd_hec_failed;
    m_us_tkeep_m     <= m_us_tkeep;
    m_us_tlast_m     <= m_us_tlast;
    m_us_tuser_m     <= m_us_tuser;
    win_frame_m      <= win_frame;
  end
  // -------------------------------------------------------------------------

  // registers
  cw_reg #(
      .UNITS_PRESENT(UNITS_PRESENT),
      .ACK_LIMIT    (13)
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
      .dsf_sync          (dsf_sync_r[SYNC_REG]),
      .dsf_sync_frame    (dsf_sync_frame),
      .irq               (irq),
      .stat_los_alarm    (stat_los_alarm),
      .rng_lob_alarm     (rng_lob_alarm),
      .bwa_deadline_alarm(bwa_deadline_alarm),
      .dsq_overflow_alarm(dsq_drop_valid_r),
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
      .enc_cfg_ack       (enc_cfg_ack),
      .enc_cfg_rdata     (enc_cfg_rdata),
      .enc_cfg_error     (enc_cfg_error),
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
      .stat_init_done    (stat_init_done_r)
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
      .dsf_sync     (dsf_sync_r[SYNC_DSQ]),
      .dsq_drop_valid(dsq_drop_valid),
      .dsq_drop_port(dsq_drop_port),
      .dsq_cfg_req  (cfg_req_r[CFG_DSQ]),
      .dsq_cfg_write(cfg_write_r[CFG_DSQ]),
      .dsq_cfg_addr (cfg_addr_r[20*CFG_DSQ+:20]),
      .dsq_cfg_wdata(cfg_wdata_r[32*CFG_DSQ+:32]),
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
      .dsq_ds_valid    (dsq_ds_valid_r),
      .dsq_ds_ready    (dsq_ds_ready_r),
      .dsq_ds_data     (dsq_ds_data_r),
      .dsq_ds_last     (dsq_ds_last_r),
      .dsq_ds_port     (dsq_ds_port_r),
      .dsq_ds_length   (dsq_ds_length_r),
      .dsq_ds_onu      (dsq_ds_onu_r),
      .dsq_ds_crypt    (dsq_ds_crypt_r),
      .dsq_backlog     (dsq_backlog_r),
      .bwa_map_valid   (bwa_map_valid_r),
      .bwa_map_ready   (bwa_map_ready_r),
      .bwa_map_data    (bwa_map_data_r),
      .bwa_map_last    (bwa_map_last_r),
      .bwa_map_empty   (bwa_map_empty_r),
      .msg_ds_valid    (msg_ds_valid_r),
      .msg_ds_ready    (msg_ds_ready_r),
      .msg_ds_data     (msg_ds_data_r),
      .msg_ds_count    (msg_ds_count_r),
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
      .tc_valid       (aes_tc_valid_r),
      .tc_ready       (aes_tc_ready_r),
      .tc_data        (aes_tc_data_r),
      .tc_first       (aes_tc_first_r),
      .tc_last        (aes_tc_last_r),
      .tc_frame       (aes_tc_frame_r),
      .enc_valid      (enc_valid),
      .enc_ready      (enc_ready),
      .enc_data       (enc_data),
      .enc_bytes      (enc_bytes),
      .enc_cw_last    (enc_cw_last),
      .enc_frame_first(enc_frame_first),
      .enc_frame_last (enc_frame_last),
      .enc_frame      (enc_frame),
      .enc_cfg_req    (enc_cfg_req),
      .enc_cfg_write  (enc_cfg_write),
      .enc_cfg_addr   (enc_cfg_addr),
      .enc_cfg_wdata  (enc_cfg_wdata),
      .enc_cfg_ack    (enc_cfg_ack),
      .enc_cfg_rdata  (enc_cfg_rdata),
      .enc_cfg_error  (enc_cfg_error)
  );

  // PSBd, scrambler and gearbox
  cw_dsf_phy u_dsf_phy (
      .clk            (clk),
      .rst_n          (olt_rst_n),
      .enc_valid      (enc_valid_r),
      .enc_ready      (enc_ready_r),
      .enc_data       (enc_data_r),
      .enc_bytes      (enc_bytes_r),
      .enc_cw_last    (enc_cw_last_r),
      .enc_frame_first(enc_frame_first_r),
      .enc_frame_last (enc_frame_last_r),
      .enc_frame      (enc_frame_r),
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
      .dsf_cfg_req   (cfg_req_r[CFG_DSF]),
      .dsf_cfg_write (cfg_write_r[CFG_DSF]),
      .dsf_cfg_addr  (cfg_addr_r[20*CFG_DSF+:20]),
      .dsf_cfg_wdata (cfg_wdata_r[32*CFG_DSF+:32]),
      .dsf_cfg_ack   (dsf_cfg_ack),
      .dsf_cfg_rdata (dsf_cfg_rdata),
      .dsf_cfg_error (dsf_cfg_error),
      .dsf_sync      (dsf_sync_r[SYNC_DSF]),
      .dsf_idle_lanes(dsf_idle_lanes),
      .dsf_underrun  (dsf_underrun),
      .dsf_pon_id    (dsf_pon_id),
      .dsf_profile   (dsf_profile)
  );

  // bandwidth allocator
  cw_bwa #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_bwa (
      .clk               (clk),
      .rst_n             (olt_rst_n),
      .bwa_cfg_req       (cfg_req_r[CFG_BWA]),
      .bwa_cfg_write     (cfg_write_r[CFG_BWA]),
      .bwa_cfg_addr      (cfg_addr_r[20*CFG_BWA+:20]),
      .bwa_cfg_wdata     (cfg_wdata_r[32*CFG_BWA+:32]),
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
      .rng_range_req     (rng_range_req_r),
      .rng_range_onu     (rng_range_onu),
      .rng_range_rate    (rng_range_rate),
      .bwa_range_ack     (bwa_range_ack),
      .rng_onu_active    (rng_onu_active),
      .dsf_sync          (dsf_sync_r[SYNC_BWA]),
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
      .usd_rpt_valid     (usd_rpt_valid_r),
      .usd_rpt_ready     (usd_rpt_ready_r),
      .usd_rpt_alloc     (usd_rpt_alloc_r),
      .usd_rpt_words     (usd_rpt_words_r),
      .usd_rpt_seq       (usd_rpt_seq_r),
      .usd_bh_valid      (usd_bh_valid),
      .usd_bh_onu        (usd_bh_onu),
      .usd_bh_pending    (usd_bh_pending),
      .bwa_deadline_alarm(bwa_deadline_alarm)
  );

  // upstream burst aligner
  cw_usa #(
      .SYNC_LAG(1)
  ) u_usa (
      .clk             (clk),
      .rst_n           (olt_rst_n),
      .bwa_desc_valid  (bwa_desc_valid_r),
      .bwa_desc_ready  (bwa_desc_ready_r),
      .bwa_desc_data   (bwa_desc_data_r),
      .dsf_sync        (dsf_sync_r[SYNC_USA]),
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
      .usa_cfg_req     (cfg_req_r[CFG_USA]),
      .usa_cfg_write   (cfg_write_r[CFG_USA]),
      .usa_cfg_addr    (cfg_addr_r[20*CFG_USA+:20]),
      .usa_cfg_wdata   (cfg_wdata_r[32*CFG_USA+:32]),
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
      .dsf_sync         (dsf_sync_r[SYNC_RNG]),
      .bwa_desc_valid   (bwa_desc_valid_m),
      .bwa_desc_ready   (bwa_desc_ready_m),
      .bwa_desc_data    (bwa_desc_data_m),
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
      .msg_rng_valid    (msg_rng_valid_r),
      .msg_rng_kind     (msg_rng_kind_r),
      .msg_rng_onu      (msg_rng_onu_r),
      .msg_rng_event    (msg_rng_event_r),
      .msg_rng_age      (msg_rng_age_r),
      .rng_lob_alarm    (rng_lob_alarm),
      .rng_cfg_req      (cfg_req_r[CFG_RNG]),
      .rng_cfg_write    (cfg_write_r[CFG_RNG]),
      .rng_cfg_addr     (cfg_addr_r[20*CFG_RNG+:20]),
      .rng_cfg_wdata    (cfg_wdata_r[32*CFG_RNG+:32]),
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
      .dec_cfg_req   (cfg_req_r[CFG_DEC]),
      .dec_cfg_write (cfg_write_r[CFG_DEC]),
      .dec_cfg_addr  (cfg_addr_r[20*CFG_DEC+:20]),
      .dec_cfg_wdata (cfg_wdata_r[32*CFG_DEC+:32]),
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
      .dec_out_valid (dec_out_valid_r),
      .dec_out_ready (dec_out_ready_r),
      .dec_out_data  (dec_out_data_r),
      .dec_out_bytes (dec_out_bytes_r),
      .dec_out_sop   (dec_out_sop_r),
      .dec_out_eop   (dec_out_eop_r),
      .dec_out_tag   (dec_out_tag_r),
      .dec_out_result(dec_out_result_r),
      .bwa_rec_valid (bwa_rec_valid_r),
      .bwa_rec_ready (bwa_rec_ready_r),
      .bwa_rec_data  (bwa_rec_data_r),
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
      .dsf_sync      (dsf_sync_r[SYNC_USD]),
      .usd_cfg_req   (cfg_req_r[CFG_USD]),
      .usd_cfg_write (cfg_write_r[CFG_USD]),
      .usd_cfg_addr  (cfg_addr_r[20*CFG_USD+:20]),
      .usd_cfg_wdata (cfg_wdata_r[32*CFG_USD+:32]),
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
      .stat_cfg_req           (cfg_req_r[CFG_STAT]),
      .stat_cfg_write         (cfg_write_r[CFG_STAT]),
      .stat_cfg_addr          (cfg_addr_r[20*CFG_STAT+:20]),
      .stat_cfg_wdata         (cfg_wdata_r[32*CFG_STAT+:32]),
      .stat_cfg_ack           (stat_cfg_ack),
      .stat_cfg_rdata         (stat_cfg_rdata),
      .stat_cfg_error         (stat_cfg_error),
      .stat_init_done         (stat_init_done),
      .dsf_sync               (dsf_sync_r[SYNC_STAT]),
      .dsf_sync_frame         (dsf_sync_frame),
      .cfg_teqd               (cfg_teqd),
      .m_us_tvalid            (m_us_tvalid_m),
      .m_us_tready            (m_us_tready_m),
      .m_us_tkeep             (m_us_tkeep_m),
      .m_us_tlast             (m_us_tlast_m),
      .m_us_tuser             (m_us_tuser_m),
      .dsq_ds_valid           (dsq_ds_valid_m),
      .dsq_ds_ready           (dsq_ds_ready_m),
      .dsq_ds_last            (dsq_ds_last_m),
      .dsq_ds_port            (dsq_ds_port_m),
      .dsq_ds_length          (dsq_ds_length_m),
      .dsq_drop_valid         (dsq_drop_valid_r),
      .dsq_drop_port          (dsq_drop_port_r),
      .usa_cw_valid           (usa_cw_valid),
      .usa_cw_sop             (usa_cw_sop),
      .usa_cw_tag             (usa_cw_tag),
      .dec_out_valid          (dec_out_valid_m),
      .dec_out_ready          (dec_out_ready_m),
      .dec_out_sop            (dec_out_sop_m),
      .dec_out_tag            (dec_out_tag_m),
      .dec_out_result         (dec_out_result_m),
      .usd_hec_valid          (usd_hec_valid_r),
      .usd_hec_onu            (usd_hec_onu_r),
      .usd_hec_fixed          (usd_hec_fixed_r),
      .usd_hec_failed         (usd_hec_failed_r),
      .win_valid              (win_valid_m),
      .win_frame              (win_frame_m),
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
      .aes_cfg_req     (cfg_req_r[CFG_AES]),
      .aes_cfg_write   (cfg_write_r[CFG_AES]),
      .aes_cfg_addr    (cfg_addr_r[20*CFG_AES+:20]),
      .aes_cfg_wdata   (cfg_wdata_r[32*CFG_AES+:32]),
      .aes_cfg_ack     (aes_cfg_ack),
      .aes_cfg_rdata   (aes_cfg_rdata),
      .aes_cfg_error   (aes_cfg_error),
      .aes_init_done   (aes_init_done),
      .cfg_teqd        (cfg_teqd),
      .dsf_sync        (dsf_sync_r[SYNC_AES]),
      .dsf_sync_frame  (dsf_sync_frame),
      .dsf_build_frame (dsf_build_frame),
      .aes_key_slot    (aes_key_slot),
      .dsf_crypt_enable(dsf_crypt_enable),
      .dsf_tc_valid    (dsf_tc_valid_r),
      .dsf_tc_ready    (dsf_tc_ready_r),
      .dsf_tc_data     (dsf_tc_data_r),
      .dsf_tc_first    (dsf_tc_first_r),
      .dsf_tc_last     (dsf_tc_last_r),
      .dsf_tc_frame    (dsf_tc_frame_r),
      .dsf_tc_crypt    (dsf_tc_crypt_r),
      .dsf_tc_onu      (dsf_tc_onu_r),
      .dsf_tc_key      (dsf_tc_key_r),
      .aes_tc_valid    (aes_tc_valid),
      .aes_tc_ready    (aes_tc_ready),
      .aes_tc_data     (aes_tc_data),
      .aes_tc_first    (aes_tc_first),
      .aes_tc_last     (aes_tc_last),
      .aes_tc_frame    (aes_tc_frame),
      .bwa_desc_valid  (bwa_desc_valid_m),
      .bwa_desc_ready  (bwa_desc_ready_m),
      .bwa_desc_data   (bwa_desc_data_m),
      .usd_dcr_valid   (usd_dcr_valid_r),
      .usd_dcr_payload (usd_dcr_payload_r),
      .usd_dcr_key     (usd_dcr_key_r),
      .usd_dcr_onu     (usd_dcr_onu_r),
      .usd_dcr_lane    (usd_dcr_lane_r),
      .usd_dcr_seq     (usd_dcr_seq_r),
      .usd_dcr_data    (usd_dcr_data_r),
      .usd_dcr_bad     (usd_dcr_bad_r),
      .usd_dcr_event   (usd_dcr_event_r),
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
      .msg_ds_taken     (msg_ds_taken_r),
      .dsf_sync         (dsf_sync_r[SYNC_MSG]),
      .dsf_sync_frame   (dsf_sync_frame),
      .usd_bh_valid     (usd_bh_valid),
      .usd_bh_onu       (usd_bh_onu),
      .usd_bh_ack       (usd_bh_ack),
      .usd_bh_ack_valid (usd_bh_ack_valid),
      .usd_msg_valid    (usd_msg_valid_r),
      .usd_msg_ready    (usd_msg_ready_r),
      .usd_msg_data     (usd_msg_data_r),
      .usd_msg_onu      (usd_msg_onu_r),
      .usd_msg_last     (usd_msg_last_r),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate),
      .rng_msg_valid    (rng_msg_valid_r),
      .rng_msg_ready    (rng_msg_ready_r),
      .rng_msg_onu      (rng_msg_onu_r),
      .rng_msg_type     (rng_msg_type_r),
      .rng_msg_payload  (rng_msg_payload_r),
      .msg_rng_valid    (msg_rng_valid),
      .msg_rng_kind     (msg_rng_kind),
      .msg_rng_onu      (msg_rng_onu),
      .msg_rng_event    (msg_rng_event),
      .msg_rng_age      (msg_rng_age),
      .msg_cfg_req      (cfg_req_r[CFG_MSG]),
      .msg_cfg_write    (cfg_write_r[CFG_MSG]),
      .msg_cfg_addr     (cfg_addr_r[20*CFG_MSG+:20]),
      .msg_cfg_wdata    (cfg_wdata_r[32*CFG_MSG+:32]),
      .msg_cfg_ack      (msg_cfg_ack),
      .msg_cfg_rdata    (msg_cfg_rdata),
      .msg_cfg_error    (msg_cfg_error),
      .msg_init_done    (msg_init_done)
  );

endmodule
