// Statistics unit: 64-bit counters per port ID and per ONU, fed by taps on
// the block's streams, and loss-of-signal detection. Six counter banks, one per
// event source, so events of one cycle never meet on a RAM. A low-word read
// of a counter goes through its bank's pipeline and keeps the high word for
// the following high-word read, so software sees each value whole.
module cw_stat #(
    parameter ONU_COUNT = 128
) (
    input wire clk,
    input wire rst_n,

    // configuration port
    input  wire        stat_cfg_req,
    input  wire        stat_cfg_write,
    input  wire [19:0] stat_cfg_addr,
    input  wire [31:0] stat_cfg_wdata,
    output reg         stat_cfg_ack,
    output reg  [31:0] stat_cfg_rdata,
    output reg         stat_cfg_error,
    output wire        stat_init_done,

    input wire        dsf_sync,
    input wire [50:0] dsf_sync_frame,
    input wire [ 1:0] cfg_teqd,

    // upstream fabric port
    input wire        m_us_tvalid,
    input wire        m_us_tready,
    input wire [31:0] m_us_tkeep,
    input wire        m_us_tlast,
    input wire [12:0] m_us_tuser,

    // queue manager to framer, and its drops
    input wire        dsq_ds_valid,
    input wire        dsq_ds_ready,
    input wire        dsq_ds_last,
    input wire [11:0] dsq_ds_port,
    input wire [13:0] dsq_ds_length,
    input wire        dsq_drop_valid,
    input wire [11:0] dsq_drop_port,

    // aligner codewords
    input wire        usa_cw_valid,
    input wire        usa_cw_sop,
    input wire [55:0] usa_cw_tag,

    // decoder output
    input wire        dec_out_valid,
    input wire        dec_out_ready,
    input wire        dec_out_sop,
    input wire [55:0] dec_out_tag,
    input wire [21:0] dec_out_result,

    // deframer header checks
    input wire       usd_hec_valid,
    input wire [7:0] usd_hec_onu,
    input wire       usd_hec_fixed,
    input wire       usd_hec_failed,

    // receiver windows and words
    input wire        win_valid,
    input wire [15:0] win_frame,
    input wire        rx_valid,

    // alarms
    output wire stat_los_alarm,
    output reg  stat_lost_alarm,
    output reg  stat_dec_overflow_alarm
);

  `include "cw_params.vh"
  `include "cw_formats.vh"

  localparam BANK_COUNT = 6;
  localparam AMOUNT_W = 16;
  localparam PORT_DEPTH = 4096;
  localparam PORT_INDEX_W = 12;
  localparam ONU_INDEX_W = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;
  localparam COUNT_W = 64;
  localparam [CW_ONU_W:0] ONU_LIMIT = ONU_COUNT[CW_ONU_W:0];

  localparam BANK_US = 0;
  localparam BANK_DS = 1;
  localparam BANK_DROP = 2;
  localparam BANK_BURST = 3;
  localparam BANK_FEC = 4;
  localparam BANK_HEC = 5;

  // regions, address bits 19:18
  localparam [1:0] REGION_DIRECT = 2'd0;
  localparam [1:0] REGION_PORT = 2'd1;
  localparam [1:0] REGION_ONU = 2'd2;

  // direct registers, address bits 17:2
  localparam [15:0] REG_STATUS = 16'h0000;
  localparam [15:0] REG_LOS_FRAMES = 16'h0001;
  localparam [15:0] REG_LOS_STATUS = 16'h0002;
  localparam [15:0] REG_COUNTER_HIGH = 16'h0003;
  localparam [15:0] REG_EVENTS_LOST = 16'h0004;

  localparam [2:0] PORT_FIELDS = 3'd6;
  localparam [7:0] LOS_FRAMES_RESET = 8'd4;

  localparam [1:0] CFG_IDLE = 2'd0;
  localparam [1:0] CFG_WAIT = 2'd1;
  localparam [1:0] CFG_DONE = 2'd2;

  // taps
  reg [CW_FRAME_LEN_W-1:0] us_bytes_acc;
  reg [5:0] us_beat_bytes;
  wire [CW_FRAME_LEN_W-1:0] us_frame_bytes;
  wire us_beat;
  wire ds_frame_end;
  wire usa_first;
  wire usa_whole_rest;
  reg usa_seq_seen;
  reg [CW_SEQ_W-1:0] usa_last_seq;
  wire [CW_STATUS_W-1:0] usa_status;
  wire dec_codeword;
  wire [CW_STATUS_W-1:0] dec_status;
  wire usa_onu_ok;
  wire dec_onu_ok;
  wire hec_onu_ok;

  reg [BANK_COUNT-1:0] event_valid;
  reg [PORT_INDEX_W-1:0] event_port_us;
  reg [PORT_INDEX_W-1:0] event_port_ds;
  reg [PORT_INDEX_W-1:0] event_port_drop;
  reg [ONU_INDEX_W-1:0] event_onu_burst;
  reg [ONU_INDEX_W-1:0] event_onu_fec;
  reg [ONU_INDEX_W-1:0] event_onu_hec;
  reg [3*AMOUNT_W-1:0] event_amount_us;
  reg [2*AMOUNT_W-1:0] event_amount_ds;
  reg [3*AMOUNT_W-1:0] event_amount_burst;
  reg [3*AMOUNT_W-1:0] event_amount_fec;
  reg [2*AMOUNT_W-1:0] event_amount_hec;
  reg los_found;
  reg los_missing;

  // banks
  wire [BANK_COUNT-1:0] bank_lost;
  wire [BANK_COUNT-1:0] bank_read_valid;
  wire [BANK_COUNT-1:0] bank_init_done;
  reg [BANK_COUNT-1:0] bank_read_req;
  reg [PORT_INDEX_W-1:0] bank_read_index;
  wire [3*COUNT_W-1:0] read_data_us;
  wire [2*COUNT_W-1:0] read_data_ds;
  wire [COUNT_W-1:0] read_data_drop;
  wire [3*COUNT_W-1:0] read_data_burst;
  wire [3*COUNT_W-1:0] read_data_fec;
  wire [2*COUNT_W-1:0] read_data_hec;

  // registers
  reg [1:0] cfg_state;
  reg [3:0] cfg_slot;
  reg [7:0] los_frames_q;
  reg [31:0] counter_high_q;
  reg [31:0] events_lost_q[0:BANK_COUNT-1];
  wire los_active;
  wire [7:0] los_dark_count;
  reg [COUNT_W-1:0] read_value;

  // address decode
  wire [1:0] addr_region;
  wire [15:0] addr_word;
  wire [PORT_INDEX_W-1:0] addr_port;
  wire [3:0] addr_onu_high;
  wire [7:0] addr_onu;
  wire [2:0] addr_field;
  wire addr_high;
  wire addr_port_ok;
  wire addr_onu_ok;
  reg direct_error;
  reg [31:0] direct_rdata;
  reg [3:0] addr_slot;
  wire [3:0] lost_index;
  integer lane;
  integer bank;

  // The result's iteration count and forced flag and the tags' other fields
  // are not counted, only LOS_FRAMES takes write data, and frame numbers are
  // needed modulo eight.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{dec_out_result[CW_RES_FORCED], dec_out_result[CW_RES_ITER_LO+:CW_RES_ITER_W],
      usa_cw_tag[CW_TAG_LAST],
      usa_cw_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W], usa_cw_tag[CW_TAG_OFFSET_LO+:CW_OFFSET_W],
      dec_out_tag[CW_TAG_SEQ_LO+:CW_SEQ_W], dec_out_tag[CW_TAG_LAST], dec_out_tag[CW_TAG_FIRST],
      dec_out_tag[CW_TAG_INFO_LEN_LO+:CW_INFO_LEN_W], dec_out_tag[CW_TAG_OFFSET_LO+:CW_OFFSET_W],
      stat_cfg_addr[1:0], stat_cfg_wdata[31:8], lost_index[3], dsf_sync_frame[50:3], win_frame[15:3]};
  /* verilator lint_on UNUSEDSIGNAL */

  // upstream frame bytes
  assign us_beat = m_us_tvalid && m_us_tready;

  always @(*) begin
    us_beat_bytes = 6'd0;
    for (lane = 0; lane < 32; lane = lane + 1) begin
      us_beat_bytes = us_beat_bytes + {5'd0, m_us_tkeep[lane]};
    end
  end

  assign us_frame_bytes = us_bytes_acc + {{(CW_FRAME_LEN_W - 6) {1'b0}}, us_beat_bytes};

  // event qualification
  assign ds_frame_end = dsq_ds_valid && dsq_ds_ready && dsq_ds_last;
  assign usa_first = usa_cw_valid && usa_cw_sop && usa_cw_tag[CW_TAG_FIRST];
  assign usa_status = usa_cw_tag[CW_TAG_STATUS_LO+:CW_STATUS_W];

  // A rest token whose sequence number differs from the item before it stands
  // for a whole burst that was found but sent no first codeword, because its
  // window closed right after the delimiter word. It counts as a burst found.
  assign usa_whole_rest = usa_cw_valid && usa_cw_sop && !usa_cw_tag[CW_TAG_FIRST] &&
      usa_cw_tag[CW_TAG_EMPTY] &&
      (!usa_seq_seen || (usa_cw_tag[CW_TAG_SEQ_LO+:CW_SEQ_W] != usa_last_seq));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usa_seq_seen <= 1'b0;
      usa_last_seq <= {CW_SEQ_W{1'b0}};
    end else if (usa_cw_valid) begin
      usa_seq_seen <= 1'b1;
      usa_last_seq <= usa_cw_tag[CW_TAG_SEQ_LO+:CW_SEQ_W];
    end
  end
  assign dec_status = dec_out_tag[CW_TAG_STATUS_LO+:CW_STATUS_W];
  // A dropped item counts once whatever its empty bit, because it may stand
  // for codewords behind a token; its corrected field is a codeword count.
  assign dec_codeword = dec_out_valid && dec_out_ready && dec_out_sop &&
      (!dec_out_tag[CW_TAG_EMPTY] || dec_out_result[CW_RES_DROPPED]) &&
      (dec_status != CW_STATUS_DISCOVERY);
  assign usa_onu_ok = ({1'b0, usa_cw_tag[CW_TAG_ONU_LO+:CW_ONU_W]} < ONU_LIMIT);
  assign dec_onu_ok = ({1'b0, dec_out_tag[CW_TAG_ONU_LO+:CW_ONU_W]} < ONU_LIMIT);
  assign hec_onu_ok = ({1'b0, usd_hec_onu} < ONU_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_bytes_acc <= {CW_FRAME_LEN_W{1'b0}};
      event_valid <= {BANK_COUNT{1'b0}};
      event_port_us <= {PORT_INDEX_W{1'b0}};
      event_port_ds <= {PORT_INDEX_W{1'b0}};
      event_port_drop <= {PORT_INDEX_W{1'b0}};
      event_onu_burst <= {ONU_INDEX_W{1'b0}};
      event_onu_fec <= {ONU_INDEX_W{1'b0}};
      event_onu_hec <= {ONU_INDEX_W{1'b0}};
      event_amount_us <= {(3 * AMOUNT_W) {1'b0}};
      event_amount_ds <= {(2 * AMOUNT_W) {1'b0}};
      event_amount_burst <= {(3 * AMOUNT_W) {1'b0}};
      event_amount_fec <= {(3 * AMOUNT_W) {1'b0}};
      event_amount_hec <= {(2 * AMOUNT_W) {1'b0}};
      los_found <= 1'b0;
      los_missing <= 1'b0;
      stat_dec_overflow_alarm <= 1'b0;
    end else begin
      if (us_beat) begin
        us_bytes_acc <= m_us_tlast ? {CW_FRAME_LEN_W{1'b0}} : us_frame_bytes;
      end

      // port IDs
      event_valid[BANK_US] <= us_beat && m_us_tlast;
      event_port_us <= m_us_tuser[PORT_INDEX_W-1:0];
      event_amount_us <= {
        {(AMOUNT_W - 1) {1'b0}},
        m_us_tuser[12],
        {(AMOUNT_W - CW_FRAME_LEN_W) {1'b0}},
        us_frame_bytes,
        {(AMOUNT_W - 1) {1'b0}},
        1'b1
      };
      event_valid[BANK_DS] <= ds_frame_end;
      event_port_ds <= dsq_ds_port;
      event_amount_ds <= {
        {(AMOUNT_W - CW_FRAME_LEN_W) {1'b0}}, dsq_ds_length, {(AMOUNT_W - 1) {1'b0}}, 1'b1
      };
      event_valid[BANK_DROP] <= dsq_drop_valid;
      event_port_drop <= dsq_drop_port;

      // ONUs
      event_valid[BANK_BURST] <= (usa_first || usa_whole_rest) &&
          (usa_status != CW_STATUS_DISCOVERY) && usa_onu_ok;
      event_onu_burst <= usa_cw_tag[CW_TAG_ONU_LO+:ONU_INDEX_W];
      event_amount_burst <= {
        {(AMOUNT_W - 1) {1'b0}},
        usa_first && (usa_status == CW_STATUS_LATE),
        {(AMOUNT_W - 1) {1'b0}},
        usa_first && (usa_status == CW_STATUS_MISSING),
        {(AMOUNT_W - 1) {1'b0}},
        usa_whole_rest || (usa_status == CW_STATUS_NORMAL)
      };
      event_valid[BANK_FEC] <= dec_codeword && dec_onu_ok;
      event_onu_fec <= dec_out_tag[CW_TAG_ONU_LO+:ONU_INDEX_W];
      event_amount_fec <= {
        {(AMOUNT_W - 1) {1'b0}},
        !dec_out_result[CW_RES_OK],
        {(AMOUNT_W - CW_RES_CORR_W) {1'b0}},
        dec_out_result[CW_RES_DROPPED] ? {CW_RES_CORR_W{1'b0}} : dec_out_result[CW_RES_CORR_LO+:CW_RES_CORR_W],
        {(AMOUNT_W - 1) {1'b0}},
        1'b1
      };
      event_valid[BANK_HEC] <= usd_hec_valid && (usd_hec_fixed || usd_hec_failed) && hec_onu_ok;
      event_onu_hec <= usd_hec_onu[ONU_INDEX_W-1:0];
      event_amount_hec <= {
        {(AMOUNT_W - 1) {1'b0}}, usd_hec_failed, {(AMOUNT_W - 1) {1'b0}}, usd_hec_fixed
      };

      // loss of signal and decoder overflow
      los_found <= (usa_first && (usa_status != CW_STATUS_MISSING)) || usa_whole_rest;
      los_missing <= usa_first && (usa_status == CW_STATUS_MISSING);
      stat_dec_overflow_alarm <= dec_out_valid && dec_out_ready && dec_out_sop &&
          dec_out_result[CW_RES_DROPPED];
    end
  end

  // counter banks
  cw_stat_bank #(
      .DEPTH   (PORT_DEPTH),
      .FIELDS  (3),
      .AMOUNT_W(AMOUNT_W)
  ) u_bank_us (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_event_valid (event_valid[BANK_US]),
      .bank_event_index (event_port_us),
      .bank_event_amount(event_amount_us),
      .bank_lost        (bank_lost[BANK_US]),
      .bank_read_req    (bank_read_req[BANK_US]),
      .bank_read_index  (bank_read_index),
      .bank_read_valid  (bank_read_valid[BANK_US]),
      .bank_read_data   (read_data_us),
      .bank_init_done   (bank_init_done[BANK_US])
  );

  cw_stat_bank #(
      .DEPTH   (PORT_DEPTH),
      .FIELDS  (2),
      .AMOUNT_W(AMOUNT_W)
  ) u_bank_ds (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_event_valid (event_valid[BANK_DS]),
      .bank_event_index (event_port_ds),
      .bank_event_amount(event_amount_ds),
      .bank_lost        (bank_lost[BANK_DS]),
      .bank_read_req    (bank_read_req[BANK_DS]),
      .bank_read_index  (bank_read_index),
      .bank_read_valid  (bank_read_valid[BANK_DS]),
      .bank_read_data   (read_data_ds),
      .bank_init_done   (bank_init_done[BANK_DS])
  );

  cw_stat_bank #(
      .DEPTH   (PORT_DEPTH),
      .FIELDS  (1),
      .AMOUNT_W(AMOUNT_W)
  ) u_bank_drop (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_event_valid (event_valid[BANK_DROP]),
      .bank_event_index (event_port_drop),
      .bank_event_amount({{(AMOUNT_W - 1) {1'b0}}, 1'b1}),
      .bank_lost        (bank_lost[BANK_DROP]),
      .bank_read_req    (bank_read_req[BANK_DROP]),
      .bank_read_index  (bank_read_index),
      .bank_read_valid  (bank_read_valid[BANK_DROP]),
      .bank_read_data   (read_data_drop),
      .bank_init_done   (bank_init_done[BANK_DROP])
  );

  cw_stat_bank #(
      .DEPTH   (ONU_COUNT),
      .FIELDS  (3),
      .AMOUNT_W(AMOUNT_W)
  ) u_bank_burst (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_event_valid (event_valid[BANK_BURST]),
      .bank_event_index (event_onu_burst),
      .bank_event_amount(event_amount_burst),
      .bank_lost        (bank_lost[BANK_BURST]),
      .bank_read_req    (bank_read_req[BANK_BURST]),
      .bank_read_index  (bank_read_index[ONU_INDEX_W-1:0]),
      .bank_read_valid  (bank_read_valid[BANK_BURST]),
      .bank_read_data   (read_data_burst),
      .bank_init_done   (bank_init_done[BANK_BURST])
  );

  cw_stat_bank #(
      .DEPTH   (ONU_COUNT),
      .FIELDS  (3),
      .AMOUNT_W(AMOUNT_W)
  ) u_bank_fec (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_event_valid (event_valid[BANK_FEC]),
      .bank_event_index (event_onu_fec),
      .bank_event_amount(event_amount_fec),
      .bank_lost        (bank_lost[BANK_FEC]),
      .bank_read_req    (bank_read_req[BANK_FEC]),
      .bank_read_index  (bank_read_index[ONU_INDEX_W-1:0]),
      .bank_read_valid  (bank_read_valid[BANK_FEC]),
      .bank_read_data   (read_data_fec),
      .bank_init_done   (bank_init_done[BANK_FEC])
  );

  cw_stat_bank #(
      .DEPTH   (ONU_COUNT),
      .FIELDS  (2),
      .AMOUNT_W(AMOUNT_W)
  ) u_bank_hec (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_event_valid (event_valid[BANK_HEC]),
      .bank_event_index (event_onu_hec),
      .bank_event_amount(event_amount_hec),
      .bank_lost        (bank_lost[BANK_HEC]),
      .bank_read_req    (bank_read_req[BANK_HEC]),
      .bank_read_index  (bank_read_index[ONU_INDEX_W-1:0]),
      .bank_read_valid  (bank_read_valid[BANK_HEC]),
      .bank_read_data   (read_data_hec),
      .bank_init_done   (bank_init_done[BANK_HEC])
  );

  assign stat_init_done = &bank_init_done;

  // loss of signal
  cw_stat_los u_los (
      .clk              (clk),
      .rst_n            (rst_n),
      .dsf_sync         (dsf_sync),
      .dsf_sync_frame   (dsf_sync_frame[2:0]),
      .cfg_teqd         (cfg_teqd),
      .los_frames       (los_frames_q),
      .los_burst_found  (los_found),
      .los_burst_missing(los_missing),
      .win_valid        (win_valid),
      .win_frame        (win_frame[2:0]),
      .rx_valid         (rx_valid),
      .los_active       (los_active),
      .los_dark_count   (los_dark_count)
  );

  assign stat_los_alarm = los_active;

  // address decode
  assign addr_region = stat_cfg_addr[19:18];
  assign addr_word = stat_cfg_addr[17:2];
  assign addr_port = stat_cfg_addr[17:6];
  assign addr_onu_high = stat_cfg_addr[17:14];
  assign addr_onu = stat_cfg_addr[13:6];
  assign addr_field = stat_cfg_addr[5:3];
  assign addr_high = stat_cfg_addr[2];
  assign addr_port_ok = (addr_region == REGION_PORT) && (addr_field < PORT_FIELDS);
  assign addr_onu_ok = (addr_region == REGION_ONU) && (addr_onu_high == 4'd0) && ({1'b0, addr_onu} < ONU_LIMIT);

  assign lost_index = addr_word[3:0] - REG_EVENTS_LOST[3:0];

  // counter slot: the port fields are slots 0 to 5 and the ONU fields 8 to 15
  always @(*) begin
    addr_slot = {addr_region == REGION_ONU, addr_field};
  end

  always @(*) begin
    direct_error = stat_cfg_write;
    direct_rdata = 32'd0;
    if (addr_word == REG_STATUS) begin
      direct_rdata[0] = stat_init_done;
    end else if (addr_word == REG_LOS_FRAMES) begin
      direct_error = 1'b0;
      direct_rdata[7:0] = los_frames_q;
    end else if (addr_word == REG_LOS_STATUS) begin
      direct_rdata[0] = los_active;
      direct_rdata[15:8] = los_dark_count;
    end else if (addr_word == REG_COUNTER_HIGH) begin
      direct_rdata = counter_high_q;
    end else if ((addr_word >= REG_EVENTS_LOST) && (addr_word < REG_EVENTS_LOST + BANK_COUNT)) begin
      direct_rdata = events_lost_q[lost_index[2:0]];
    end else begin
      direct_error = 1'b1;
    end
  end

  // value of the slot being read
  always @(*) begin
    case (cfg_slot)
      4'd0: read_value = read_data_us[0*COUNT_W+:COUNT_W];
      4'd1: read_value = read_data_us[1*COUNT_W+:COUNT_W];
      4'd2: read_value = read_data_us[2*COUNT_W+:COUNT_W];
      4'd3: read_value = read_data_ds[0*COUNT_W+:COUNT_W];
      4'd4: read_value = read_data_ds[1*COUNT_W+:COUNT_W];
      4'd5: read_value = read_data_drop;
      4'd8: read_value = read_data_burst[0*COUNT_W+:COUNT_W];
      4'd9: read_value = read_data_burst[1*COUNT_W+:COUNT_W];
      4'd10: read_value = read_data_burst[2*COUNT_W+:COUNT_W];
      4'd11: read_value = read_data_fec[0*COUNT_W+:COUNT_W];
      4'd12: read_value = read_data_fec[1*COUNT_W+:COUNT_W];
      4'd13: read_value = read_data_fec[2*COUNT_W+:COUNT_W];
      4'd14: read_value = read_data_hec[0*COUNT_W+:COUNT_W];
      default: read_value = read_data_hec[1*COUNT_W+:COUNT_W];
    endcase
  end

  // configuration access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state <= CFG_IDLE;
      cfg_slot <= 4'd0;
      stat_cfg_ack <= 1'b0;
      stat_cfg_rdata <= 32'd0;
      stat_cfg_error <= 1'b0;
      bank_read_req <= {BANK_COUNT{1'b0}};
      bank_read_index <= {PORT_INDEX_W{1'b0}};
      los_frames_q <= LOS_FRAMES_RESET;
      counter_high_q <= 32'd0;
    end else begin
      stat_cfg_ack   <= 1'b0;
      stat_cfg_rdata <= 32'd0;
      stat_cfg_error <= 1'b0;
      bank_read_req  <= {BANK_COUNT{1'b0}};
      case (cfg_state)
        CFG_IDLE: begin
          if (stat_cfg_req) begin
            if (addr_region == REGION_DIRECT) begin
              stat_cfg_ack   <= 1'b1;
              stat_cfg_error <= direct_error;
              stat_cfg_rdata <= (direct_error || stat_cfg_write) ? 32'd0 : direct_rdata;
              if (!direct_error && stat_cfg_write) begin
                los_frames_q <= stat_cfg_wdata[7:0];
              end
              cfg_state <= CFG_DONE;
            end else if ((addr_port_ok || addr_onu_ok) && !stat_cfg_write && addr_high) begin
              stat_cfg_ack <= 1'b1;
              stat_cfg_rdata <= counter_high_q;
              cfg_state <= CFG_DONE;
            end else if ((addr_port_ok || addr_onu_ok) && !stat_cfg_write) begin
              cfg_slot <= addr_slot;
              bank_read_index <= addr_port_ok ? addr_port : {{(PORT_INDEX_W - 8) {1'b0}}, addr_onu};
              if (addr_port_ok) begin
                bank_read_req[BANK_US]   <= (addr_field <= 3'd2);
                bank_read_req[BANK_DS]   <= (addr_field == 3'd3) || (addr_field == 3'd4);
                bank_read_req[BANK_DROP] <= (addr_field == 3'd5);
              end else begin
                bank_read_req[BANK_BURST] <= (addr_field <= 3'd2);
                bank_read_req[BANK_FEC]   <= (addr_field >= 3'd3) && (addr_field <= 3'd5);
                bank_read_req[BANK_HEC]   <= (addr_field >= 3'd6);
              end
              cfg_state <= CFG_WAIT;
            end else begin
              stat_cfg_ack <= 1'b1;
              stat_cfg_error <= 1'b1;
              cfg_state <= CFG_DONE;
            end
          end
        end
        CFG_WAIT: begin
          if (|bank_read_valid) begin
            stat_cfg_ack <= 1'b1;
            stat_cfg_rdata <= read_value[31:0];
            counter_high_q <= read_value[63:32];
            cfg_state <= CFG_DONE;
          end
        end
        default: cfg_state <= CFG_IDLE;
      endcase
    end
  end

  // lost events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_lost_alarm <= 1'b0;
      for (bank = 0; bank < BANK_COUNT; bank = bank + 1) begin
        events_lost_q[bank] <= 32'd0;
      end
    end else begin
      stat_lost_alarm <= |bank_lost;
      for (bank = 0; bank < BANK_COUNT; bank = bank + 1) begin
        events_lost_q[bank] <= events_lost_q[bank] + {31'd0, bank_lost[bank]};
      end
    end
  end

endmodule
