// TC frame builder. A frame starts once the previous one is issued and its map
// is complete. The issue stage walks the header, the map, the messages and the
// encapsulated frames as chunks of up to four 8-byte lanes, one per cycle, the
// next stage formats them (HECs, map read data, lane rotation and padding) and
// the lane packer (cw_dsf_pack) joins them into 32-byte words. We issue only
// against credit in the output FIFO, so nothing behind the issue stage stalls.
module cw_dsf_build #(
    parameter ONU_COUNT   = 128,
    parameter ALLOC_COUNT = 1024
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 dsq_ds_valid,
    output wire                 dsq_ds_ready,
    input  wire [        255:0] dsq_ds_data,
    input  wire                 dsq_ds_last,
    input  wire [         11:0] dsq_ds_port,
    input  wire [         13:0] dsq_ds_length,
    input  wire [          7:0] dsq_ds_onu,
    input  wire                 dsq_ds_crypt,
    input  wire                 dsq_backlog,
    input  wire                 bwa_map_valid,
    output wire                 bwa_map_ready,
    input  wire [         63:0] bwa_map_data,
    input  wire                 bwa_map_last,
    input  wire                 bwa_map_empty,
    input  wire                 msg_ds_valid,
    output wire                 msg_ds_ready,
    input  wire [        255:0] msg_ds_data,
    input  wire [          7:0] msg_ds_count,
    input  wire [ONU_COUNT-1:0] aes_key_slot,
    input  wire                 dsf_crypt_enable,
    output wire [         50:0] dsf_build_frame,
    output wire                 dsf_tc_valid,
    input  wire                 dsf_tc_ready,
    output wire [        255:0] dsf_tc_data,
    output wire                 dsf_tc_first,
    output wire                 dsf_tc_last,
    output wire [         50:0] dsf_tc_frame,
    output wire [          3:0] dsf_tc_crypt,
    output wire [         15:0] dsf_tc_onu,
    output wire [          1:0] dsf_tc_key,
    output reg  [          2:0] dsf_idle_lanes
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_dsf_defs.vh"

  localparam MAP_ADDR_W = $clog2(ALLOC_COUNT);
  localparam MAP_WORD_W = MAP_ADDR_W - 1;
  localparam ONU_SEL_W = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;
  localparam ITEM_LANES_W = 11;
  localparam [DSF_TC_LANE_CNT_W-1:0] TC_LANES = DSF_TC_LANES;
  localparam [DSF_TC_LANE_CNT_W-1:0] TC_ROOM = DSF_TC_LANES - 2;
  localparam [DSF_CHUNK_CNT_W-1:0] FULL_CHUNK = 3'd4;

  function [63:0] byte_swap;
    input [63:0] value;
    integer index;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        byte_swap[8*index+:8] = value[8*(7-index)+:8];
      end
    end
  endfunction

  // map double buffer, write side
  reg  [              1:0] dsf_map_full;
  reg  [DSF_MAP_CNT_W-1:0] dsf_map_count0;
  reg  [DSF_MAP_CNT_W-1:0] dsf_map_count1;
  reg                      dsf_map_wr_buf;
  reg  [DSF_MAP_CNT_W-1:0] dsf_map_wr_index;
  wire                     dsf_map_take;
  wire                     dsf_map_write;
  wire [DSF_MAP_CNT_W-1:0] dsf_map_wr_count;
  reg                      dsf_map_rd_buf;
  wire                     dsf_map_free_s0;

  assign bwa_map_ready = !dsf_map_full[dsf_map_wr_buf];
  assign dsf_map_take = bwa_map_valid && bwa_map_ready;
  assign dsf_map_write = dsf_map_take && !(bwa_map_last && bwa_map_empty);
  assign dsf_map_wr_count = dsf_map_wr_index + {{(DSF_MAP_CNT_W - 1) {1'b0}}, !bwa_map_empty};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_map_full <= 2'b00;
      dsf_map_count0 <= {DSF_MAP_CNT_W{1'b0}};
      dsf_map_count1 <= {DSF_MAP_CNT_W{1'b0}};
      dsf_map_wr_buf <= 1'b0;
      dsf_map_wr_index <= {DSF_MAP_CNT_W{1'b0}};
    end else begin
      if (dsf_map_take) begin
        if (bwa_map_last) begin
          dsf_map_wr_index <= {DSF_MAP_CNT_W{1'b0}};
          dsf_map_wr_buf   <= !dsf_map_wr_buf;
        end else begin
          dsf_map_wr_index <= dsf_map_wr_index + 1'b1;
        end
      end
      if (dsf_map_take && bwa_map_last && !dsf_map_wr_buf) begin
        dsf_map_count0 <= dsf_map_wr_count;
      end
      if (dsf_map_take && bwa_map_last && dsf_map_wr_buf) begin
        dsf_map_count1 <= dsf_map_wr_count;
      end
      if (dsf_map_take && bwa_map_last && !dsf_map_wr_buf) begin
        dsf_map_full[0] <= 1'b1;
      end else if (dsf_map_free_s0 && !dsf_map_rd_buf) begin
        dsf_map_full[0] <= 1'b0;
      end
      if (dsf_map_take && bwa_map_last && dsf_map_wr_buf) begin
        dsf_map_full[1] <= 1'b1;
      end else if (dsf_map_free_s0 && dsf_map_rd_buf) begin
        dsf_map_full[1] <= 1'b0;
      end
    end
  end

  // map storage, one bank per lane so a word of four structures reads at once
  wire                  dsf_map_read_s0;
  reg  [MAP_WORD_W-1:0] dsf_map_word_s0;
  wire [ CW_WORD_W-1:0] dsf_map_rdata_s1;

  genvar bank;
  generate
    for (bank = 0; bank < CW_LANE_COUNT; bank = bank + 1) begin : g_map_bank
      localparam [DSF_LANE_IDX_W-1:0] BANK_SEL = bank;
      cw_ram_1r1w #(
          .WIDTH(DSF_LANE_W),
          .DEPTH(ALLOC_COUNT)
      ) u_map_ram (
          .clk      (clk),
          .ram_read (dsf_map_read_s0),
          .ram_raddr({dsf_map_rd_buf, dsf_map_word_s0}),
          .ram_rdata(dsf_map_rdata_s1[DSF_LANE_W*bank+:DSF_LANE_W]),
          .ram_write(dsf_map_write && (dsf_map_wr_index[DSF_LANE_IDX_W-1:0] == BANK_SEL)),
          .ram_waddr({dsf_map_wr_buf, dsf_map_wr_index[MAP_WORD_W+1:2]}),
          .ram_wdata(bwa_map_data)
      );
    end
  endgenerate

  // issue stage state
  reg  [         DSF_ST_W-1:0] dsf_state;
  reg  [DSF_TC_LANE_CNT_W-1:0] dsf_lanes_left;
  reg  [DSF_TC_LANE_CNT_W-1:0] dsf_room;
  reg  [   CW_FRAME_CNT_W-1:0] dsf_frame_count;
  reg  [   CW_FRAME_CNT_W-1:0] dsf_frame_now;
  reg  [   CW_FRAME_CNT_W-1:0] dsf_frame_next;
  reg  [        ONU_COUNT-1:0] dsf_key_slot;
  reg  [    DSF_MAP_CNT_W-1:0] dsf_map_left;
  reg  [    DSF_MSG_CNT_W-1:0] dsf_msg_left;
  reg                          dsf_msg_beat;

  // the frame being carried, possibly across a TC frame boundary
  reg                          dsf_frm_open;
  reg  [   CW_FRAME_LEN_W-1:0] dsf_frm_bytes;
  reg  [        CW_PORT_W-1:0] dsf_frm_port;
  reg  [         CW_ONU_W-1:0] dsf_frm_onu;
  reg                          dsf_frm_crypt;
  reg  [                  2:0] dsf_frm_pad;

  // the item being issued
  reg  [     ITEM_LANES_W-1:0] dsf_item_lanes;
  reg                          dsf_item_last;
  reg                          dsf_item_key;
  reg                          dsf_item_crypt;
  reg  [   DSF_LANE_IDX_W-1:0] dsf_beat_lane;

  // credit: every chunk in flight makes at most one word
  wire [    DSF_OUT_CNT_W-1:0] dsf_out_count;
  wire [      DSF_OUT_CNT_W:0] dsf_in_flight;
  wire                         dsf_credit_s0;
  reg                          dsf_valid_s1;
  wire                         dsf_valid_s2;

  assign dsf_in_flight = {1'b0, dsf_out_count} + {{DSF_OUT_CNT_W{1'b0}}, dsf_valid_s1} +
      {{DSF_OUT_CNT_W{1'b0}}, dsf_valid_s2};
  assign dsf_credit_s0 = dsf_in_flight < DSF_OUT_DEPTH;

  // map read-out
  wire [DSF_MAP_CNT_W-1:0] dsf_rd_count;
  wire                     dsf_map_ready_s0;
  wire                     dsf_map_tail_s0;

  assign dsf_rd_count = dsf_map_rd_buf ? dsf_map_count1 : dsf_map_count0;
  assign dsf_map_ready_s0 = dsf_map_full[dsf_map_rd_buf];
  assign dsf_map_tail_s0 = dsf_map_left <= 4;

  // payload item decisions
  wire [   CW_FRAME_LEN_W-1:0] dsf_item_bytes_s0;
  wire [DSF_TC_LANE_CNT_W+2:0] dsf_room_bytes_s0;
  wire                         dsf_fits_s0;
  wire [   CW_FRAME_LEN_W-1:0] dsf_hdr_len_s0;
  wire [     ITEM_LANES_W-1:0] dsf_hdr_lanes_s0;
  wire [     ITEM_LANES_W-1:0] dsf_frame_lanes_s0;
  wire [   CW_FRAME_LEN_W-1:0] dsf_rest_bytes_s0;
  wire [        ONU_SEL_W-1:0] dsf_hdr_onu_s0;
  wire                         dsf_hdr_crypt_s0;
  wire                         dsf_hdr_slot_s0;
  wire [                  1:0] dsf_hdr_key_s0;
  wire [        CW_PORT_W-1:0] dsf_hdr_port_s0;
  wire                         dsf_idle_s0;
  wire                         dsf_end_fill_s0;
  wire [  DSF_CHUNK_CNT_W-1:0] dsf_idle_count_s0;

  assign dsf_item_bytes_s0 = dsf_frm_open ? dsf_frm_bytes : dsq_ds_length;
  assign dsf_room_bytes_s0 = {dsf_room, 3'b000};
  assign dsf_fits_s0 = {6'd0, dsf_item_bytes_s0} <= dsf_room_bytes_s0;
  assign dsf_frame_lanes_s0 = dsf_item_bytes_s0[CW_FRAME_LEN_W-1:3] +
      {{(ITEM_LANES_W - 1) {1'b0}}, dsf_item_bytes_s0[2:0] != 3'd0};
  assign dsf_hdr_lanes_s0 = dsf_fits_s0 ? dsf_frame_lanes_s0 : dsf_room[ITEM_LANES_W-1:0];
  assign dsf_hdr_len_s0 = dsf_fits_s0 ? dsf_item_bytes_s0 : dsf_room_bytes_s0[CW_FRAME_LEN_W-1:0];
  assign dsf_rest_bytes_s0 = dsf_item_bytes_s0 - dsf_room_bytes_s0[CW_FRAME_LEN_W-1:0];
  assign dsf_hdr_onu_s0 = dsf_frm_open ? dsf_frm_onu[ONU_SEL_W-1:0] : dsq_ds_onu[ONU_SEL_W-1:0];
  assign dsf_hdr_port_s0 = dsf_frm_open ? dsf_frm_port : dsq_ds_port;
  assign dsf_hdr_crypt_s0 = dsf_crypt_enable && (dsf_frm_open ? dsf_frm_crypt : dsq_ds_crypt);
  assign dsf_hdr_slot_s0 = dsf_key_slot[dsf_hdr_onu_s0];
  assign dsf_hdr_key_s0 = dsf_hdr_crypt_s0 ? {1'b1, dsf_hdr_slot_s0} : CW_KEY_CLEAR;

  // Fewer than 16 bytes left always take an idle header. Otherwise we insert
  // idle only at an item boundary with nothing offered and no backlog.
  assign dsf_end_fill_s0 = dsf_room == {DSF_TC_LANE_CNT_W{1'b0}};
  assign dsf_idle_s0 = dsf_end_fill_s0 || (!dsf_frm_open && !dsq_ds_valid && !dsq_backlog);
  assign dsf_idle_count_s0 = (dsf_lanes_left < 4) ? dsf_lanes_left[DSF_CHUNK_CNT_W-1:0] :
      FULL_CHUNK;

  // data lanes of the current beat
  wire [DSF_CHUNK_CNT_W-1:0] dsf_avail_s0;
  wire                       dsf_take_all_s0;
  wire [DSF_CHUNK_CNT_W-1:0] dsf_data_count_s0;
  wire                       dsf_item_done_s0;
  wire                       dsf_frame_end_s0;
  wire                       dsf_beat_end_s0;

  assign dsf_avail_s0 = FULL_CHUNK - {1'b0, dsf_beat_lane};
  assign dsf_take_all_s0 = dsf_item_lanes >= {{(ITEM_LANES_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_avail_s0};
  assign dsf_data_count_s0 = dsf_take_all_s0 ? dsf_avail_s0 : dsf_item_lanes[DSF_CHUNK_CNT_W-1:0];
  assign dsf_item_done_s0 = dsf_item_lanes <= {{(ITEM_LANES_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_avail_s0};
  assign dsf_frame_end_s0 = dsf_item_done_s0 && dsf_item_last;
  assign dsf_beat_end_s0 = dsf_take_all_s0 || dsf_frame_end_s0;

  // issue decision
  reg                       dsf_issue_s0;
  reg [DSF_CHUNK_CNT_W-1:0] dsf_count_s0;

  always @(*) begin
    dsf_issue_s0 = 1'b0;
    dsf_count_s0 = 3'd1;
    case (dsf_state)
      DSF_ST_START: begin
        dsf_issue_s0 = dsf_credit_s0 && dsf_map_ready_s0;
      end
      DSF_ST_MAP: begin
        dsf_issue_s0 = dsf_credit_s0;
        dsf_count_s0 = dsf_map_tail_s0 ? dsf_map_left[DSF_CHUNK_CNT_W-1:0] : FULL_CHUNK;
      end
      DSF_ST_MSG: begin
        dsf_issue_s0 = dsf_credit_s0 && msg_ds_valid;
        dsf_count_s0 = dsf_msg_beat ? 3'd2 : FULL_CHUNK;
      end
      DSF_ST_ITEM: begin
        dsf_issue_s0 = dsf_credit_s0 && (dsf_idle_s0 || dsf_frm_open || dsq_ds_valid);
        dsf_count_s0 = dsf_end_fill_s0 ? 3'd1 : (dsf_idle_s0 ? dsf_idle_count_s0 : 3'd1);
      end
      DSF_ST_DATA: begin
        dsf_issue_s0 = dsf_credit_s0 && dsq_ds_valid;
        dsf_count_s0 = dsf_data_count_s0;
      end
      default: begin
        dsf_issue_s0 = 1'b0;
      end
    endcase
  end

  wire dsf_tc_end_s0;
  wire dsf_next_has_msg_s0;

  // frame counter of the next TC frame to start, for the AES key switch
  assign dsf_build_frame = dsf_frame_count;

  assign dsf_tc_end_s0 = dsf_lanes_left == {{(DSF_TC_LANE_CNT_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_count_s0};
  assign dsf_map_read_s0 = dsf_issue_s0 && (dsf_state == DSF_ST_MAP);
  assign dsf_map_free_s0 = dsf_issue_s0 && (((dsf_state == DSF_ST_START) &&
      (dsf_rd_count == {DSF_MAP_CNT_W{1'b0}})) || ((dsf_state == DSF_ST_MAP) && dsf_map_tail_s0));
  assign msg_ds_ready = dsf_issue_s0 && (dsf_state == DSF_ST_MSG);
  assign dsq_ds_ready = dsf_issue_s0 && (dsf_state == DSF_ST_DATA) && dsf_beat_end_s0;
  assign dsf_next_has_msg_s0 = (dsf_state == DSF_ST_START) ? (msg_ds_count != 8'd0) :
      (dsf_msg_left != 8'd0);

  // chunk toward the format stage
  reg [     DSF_KIND_W-1:0] dsf_kind_s1;
  reg [DSF_CHUNK_CNT_W-1:0] dsf_count_s1;
  reg [               50:0] dsf_fields_s1;
  reg [      CW_WORD_W-1:0] dsf_data_s1;
  reg [ DSF_LANE_IDX_W-1:0] dsf_offset_s1;
  reg                       dsf_pad_s1;
  reg [                2:0] dsf_pad_bytes_s1;
  reg                       dsf_crypt_s1;
  reg [       CW_ONU_W-1:0] dsf_onu_s1;
  reg                       dsf_key_s1;
  reg                       dsf_first_s1;
  reg                       dsf_last_s1;
  reg [ CW_FRAME_CNT_W-1:0] dsf_frame_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsf_state <= DSF_ST_START;
      dsf_lanes_left <= {DSF_TC_LANE_CNT_W{1'b0}};
      dsf_room <= {DSF_TC_LANE_CNT_W{1'b0}};
      dsf_frame_count <= {CW_FRAME_CNT_W{1'b0}};
      dsf_frame_now <= {CW_FRAME_CNT_W{1'b0}};
      dsf_frame_next <= {CW_FRAME_CNT_W{1'b0}};
      dsf_key_slot <= {ONU_COUNT{1'b0}};
      dsf_map_rd_buf <= 1'b0;
      dsf_map_word_s0 <= {MAP_WORD_W{1'b0}};
      dsf_map_left <= {DSF_MAP_CNT_W{1'b0}};
      dsf_msg_left <= {DSF_MSG_CNT_W{1'b0}};
      dsf_msg_beat <= 1'b0;
      dsf_frm_open <= 1'b0;
      dsf_frm_bytes <= {CW_FRAME_LEN_W{1'b0}};
      dsf_frm_port <= {CW_PORT_W{1'b0}};
      dsf_frm_onu <= {CW_ONU_W{1'b0}};
      dsf_frm_crypt <= 1'b0;
      dsf_frm_pad <= 3'd0;
      dsf_item_lanes <= {ITEM_LANES_W{1'b0}};
      dsf_item_last <= 1'b0;
      dsf_item_key <= 1'b0;
      dsf_item_crypt <= 1'b0;
      dsf_beat_lane <= {DSF_LANE_IDX_W{1'b0}};
      dsf_idle_lanes <= 3'd0;
      dsf_valid_s1 <= 1'b0;
      dsf_kind_s1 <= DSF_KIND_HDR;
      dsf_count_s1 <= 3'd0;
      dsf_fields_s1 <= 51'd0;
      dsf_offset_s1 <= {DSF_LANE_IDX_W{1'b0}};
      dsf_pad_s1 <= 1'b0;
      dsf_pad_bytes_s1 <= 3'd0;
      dsf_crypt_s1 <= 1'b0;
      dsf_onu_s1 <= {CW_ONU_W{1'b0}};
      dsf_key_s1 <= 1'b0;
      dsf_first_s1 <= 1'b0;
      dsf_last_s1 <= 1'b0;
      dsf_frame_s1 <= {CW_FRAME_CNT_W{1'b0}};
    end else begin
      dsf_valid_s1   <= dsf_issue_s0;
      dsf_idle_lanes <= 3'd0;

      // The 51-bit increment is kept off the issue path. Frames are over 20,000
      // cycles apart, so the sum is always ready when it is taken.
      dsf_frame_next <= dsf_frame_count + 1'b1;
      if (dsf_issue_s0) begin
        dsf_count_s1 <= dsf_count_s0;
        dsf_first_s1 <= dsf_state == DSF_ST_START;
        dsf_last_s1 <= dsf_tc_end_s0 && (dsf_state != DSF_ST_START);
        dsf_frame_s1 <= dsf_frame_now;
        dsf_offset_s1 <= {DSF_LANE_IDX_W{1'b0}};
        dsf_pad_s1 <= 1'b0;
        dsf_crypt_s1 <= 1'b0;
        dsf_lanes_left <= dsf_lanes_left - {{(DSF_TC_LANE_CNT_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_count_s0};
        dsf_room <= dsf_room - {{(DSF_TC_LANE_CNT_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_count_s0};
      end

      case (dsf_state)

        // TC header
        DSF_ST_START: begin
          if (dsf_issue_s0) begin
            dsf_kind_s1 <= DSF_KIND_HDR;
            dsf_fields_s1 <= {dsf_rd_count, msg_ds_count, dsf_frame_count[CW_FRAME_W-1:0], 14'd0};
            dsf_frame_s1 <= dsf_frame_count;
            dsf_frame_now <= dsf_frame_count;
            dsf_frame_count <= dsf_frame_next;
            dsf_lanes_left <= TC_LANES - 1'b1;
            dsf_room <= TC_ROOM;
            dsf_key_slot <= aes_key_slot;
            dsf_map_left <= dsf_rd_count;
            dsf_map_word_s0 <= {MAP_WORD_W{1'b0}};
            dsf_msg_left <= msg_ds_count;
            dsf_msg_beat <= 1'b0;
            if (dsf_rd_count == {DSF_MAP_CNT_W{1'b0}}) begin
              dsf_map_rd_buf <= !dsf_map_rd_buf;
              dsf_state <= (msg_ds_count != 8'd0) ? DSF_ST_MSG : DSF_ST_ITEM;
            end else begin
              dsf_state <= DSF_ST_MAP;
            end
          end
        end

        // map partition
        DSF_ST_MAP: begin
          if (dsf_issue_s0) begin
            dsf_kind_s1 <= DSF_KIND_MAP;
            dsf_map_word_s0 <= dsf_map_word_s0 + 1'b1;
            dsf_map_left <= dsf_map_left - {{(DSF_MAP_CNT_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_count_s0};
            if (dsf_map_tail_s0) begin
              dsf_map_rd_buf <= !dsf_map_rd_buf;
              dsf_state <= dsf_next_has_msg_s0 ? DSF_ST_MSG : DSF_ST_ITEM;
            end
          end
        end

        // message partition
        DSF_ST_MSG: begin
          if (dsf_issue_s0) begin
            dsf_kind_s1  <= DSF_KIND_DATA;
            dsf_msg_beat <= !dsf_msg_beat;
            if (dsf_msg_beat) begin
              dsf_msg_left <= dsf_msg_left - 1'b1;
              if (dsf_msg_left == 8'd1) begin
                dsf_state <= DSF_ST_ITEM;
              end
            end
          end
        end

        // encapsulation header or idle filler
        DSF_ST_ITEM: begin
          if (dsf_issue_s0) begin
            dsf_kind_s1 <= DSF_KIND_HDR;
            if (dsf_idle_s0) begin
              dsf_fields_s1 <= {
                dsf_end_fill_s0 ? 14'd0 : {8'd0, dsf_idle_count_s0 - 1'b1, 3'b000},
                12'd0,
                2'b00,
                CW_KEY_CLEAR,
                1'b1,
                20'd0
              };
              dsf_idle_lanes <= dsf_count_s0;
              dsf_state <= dsf_tc_end_s0 ? DSF_ST_START : DSF_ST_ITEM;
            end else begin
              dsf_fields_s1 <= {
                dsf_hdr_len_s0,
                dsf_hdr_port_s0,
                !dsf_frm_open,
                dsf_fits_s0,
                dsf_hdr_key_s0,
                1'b0,
                20'd0
              };
              dsf_item_lanes <= dsf_hdr_lanes_s0;
              dsf_item_last <= dsf_fits_s0;
              dsf_item_key <= dsf_hdr_slot_s0;
              dsf_item_crypt <= dsf_hdr_crypt_s0;
              dsf_frm_open <= !dsf_fits_s0;
              dsf_frm_bytes <= dsf_fits_s0 ? {CW_FRAME_LEN_W{1'b0}} : dsf_rest_bytes_s0;
              if (!dsf_frm_open) begin
                dsf_frm_port  <= dsq_ds_port;
                dsf_frm_onu   <= dsq_ds_onu;
                dsf_frm_crypt <= dsq_ds_crypt;
                dsf_frm_pad   <= dsq_ds_length[2:0];
                dsf_beat_lane <= {DSF_LANE_IDX_W{1'b0}};
              end
              dsf_state <= DSF_ST_DATA;
            end
          end
        end

        // payload lanes of the current beat
        DSF_ST_DATA: begin
          if (dsf_issue_s0) begin
            dsf_kind_s1 <= DSF_KIND_DATA;
            dsf_offset_s1 <= dsf_beat_lane;
            dsf_pad_s1 <= dsf_frame_end_s0 && (dsf_frm_pad != 3'd0);
            dsf_pad_bytes_s1 <= dsf_frm_pad;
            // marked as the header said, so an enable change waits for the next header
            dsf_crypt_s1 <= dsf_item_crypt;
            dsf_onu_s1 <= dsf_frm_onu;
            dsf_key_s1 <= dsf_item_key;
            dsf_item_lanes <= dsf_item_lanes - {{(ITEM_LANES_W - DSF_CHUNK_CNT_W) {1'b0}}, dsf_count_s0};
            dsf_beat_lane <= dsf_beat_end_s0 ? {DSF_LANE_IDX_W{1'b0}} :
                dsf_beat_lane + dsf_count_s0[DSF_LANE_IDX_W-1:0];
            if (dsf_tc_end_s0) begin
              dsf_state <= DSF_ST_START;
            end else if (dsf_item_done_s0) begin
              dsf_state <= DSF_ST_ITEM;
            end
          end
        end

        default: begin
          dsf_state <= DSF_ST_START;
        end
      endcase
    end
  end

  // The data register loads in every cycle, not only on issue, to keep the
  // issue decision off the enables of 256 flops. Only issued chunks are
  // taken by the packer, so the extra loads are never seen.
  always @(posedge clk) begin
    dsf_data_s1 <= (dsf_state == DSF_ST_MSG) ? msg_ds_data : dsq_ds_data;
  end

  // format stage: HEC, byte order, lane rotation, padding
  wire    [             63:0] dsf_hdr_s1;
  reg     [    CW_WORD_W-1:0] dsf_rot_s1;
  reg     [    CW_WORD_W-1:0] dsf_mask_s1;
  reg     [    CW_WORD_W-1:0] dsf_lanes_s1;
  reg     [CW_LANE_COUNT-1:0] dsf_used_s1;
  reg     [CW_LANE_COUNT-1:0] dsf_tail_s1;
  integer                     lane;
  integer                     byte_index;

  cw_hec_gen u_hec (
      .hec_fields(dsf_fields_s1),
      .hec_struct(dsf_hdr_s1)
  );

  always @(*) begin
    case (dsf_count_s1)
      3'd1: dsf_tail_s1 = 4'b0001;
      3'd2: dsf_tail_s1 = 4'b0010;
      3'd3: dsf_tail_s1 = 4'b0100;
      default: dsf_tail_s1 = 4'b1000;
    endcase
    case (dsf_offset_s1)
      2'd1: dsf_rot_s1 = {64'd0, dsf_data_s1[255:64]};
      2'd2: dsf_rot_s1 = {128'd0, dsf_data_s1[255:128]};
      2'd3: dsf_rot_s1 = {192'd0, dsf_data_s1[255:192]};
      default: dsf_rot_s1 = dsf_data_s1;
    endcase
    for (lane = 0; lane < CW_LANE_COUNT; lane = lane + 1) begin
      dsf_used_s1[lane] = lane < dsf_count_s1;
      for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
        dsf_mask_s1[64*lane+8*byte_index+:8] = (dsf_used_s1[lane] && !(dsf_pad_s1 &&
            dsf_tail_s1[lane] && (byte_index >= dsf_pad_bytes_s1))) ? 8'hff : 8'h00;
      end
    end
    case (dsf_kind_s1)
      DSF_KIND_HDR: dsf_lanes_s1 = {192'd0, byte_swap(dsf_hdr_s1)};
      DSF_KIND_MAP: begin
        for (lane = 0; lane < CW_LANE_COUNT; lane = lane + 1) begin
          dsf_lanes_s1[64*lane+:64] = dsf_used_s1[lane] ? byte_swap(dsf_map_rdata_s1[64*lane+:64]) :
              64'd0;
        end
      end
      default: dsf_lanes_s1 = dsf_rot_s1 & dsf_mask_s1;
    endcase
  end

  reg [CW_LANE_COUNT-1:0] dsf_marked_s1;

  always @(*) begin
    dsf_marked_s1 = (dsf_crypt_s1 && dsf_kind_s1 == DSF_KIND_DATA) ? dsf_used_s1 :
        {CW_LANE_COUNT{1'b0}};
  end

  cw_dsf_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .dsf_valid_s1 (dsf_valid_s1),
      .dsf_lanes_s1 (dsf_lanes_s1),
      .dsf_count_s1 (dsf_count_s1),
      .dsf_marked_s1(dsf_marked_s1),
      .dsf_onu_s1   (dsf_onu_s1),
      .dsf_key_s1   (dsf_key_s1),
      .dsf_first_s1 (dsf_first_s1),
      .dsf_last_s1  (dsf_last_s1),
      .dsf_frame_s1 (dsf_frame_s1),
      .dsf_valid_s2 (dsf_valid_s2),
      .dsf_out_count(dsf_out_count),
      .dsf_tc_valid (dsf_tc_valid),
      .dsf_tc_ready (dsf_tc_ready),
      .dsf_tc_data  (dsf_tc_data),
      .dsf_tc_first (dsf_tc_first),
      .dsf_tc_last  (dsf_tc_last),
      .dsf_tc_frame (dsf_tc_frame),
      .dsf_tc_crypt (dsf_tc_crypt),
      .dsf_tc_onu   (dsf_tc_onu),
      .dsf_tc_key   (dsf_tc_key)
  );

  // Framing follows dsq_ds_length, and the checker compares dsq_ds_last with it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dsf_unused_last = dsq_ds_last;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
