// Map publication: reads the active schedule in line-time order and turns
// each burst entry into a descriptor and a burst record, and each
// allocation entry into a map structure and an allocation record. Burst
// lengths are computed here because the message slot changes per frame.
// Issue stops while any output FIFO lacks room for the entries in flight.
module cw_bwa_publish #(
    parameter ONU_COUNT = 128,
    parameter SCHED_AW  = 12
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire                 pub_start,
    input  wire                 pub_fallback,
    input  wire [         15:0] pub_frame,
    input  wire [ SCHED_AW-1:0] pub_length,
    input  wire [ONU_COUNT-1:0] pub_msg_flags,
    input  wire                 pub_room,
    output wire                 pub_busy,
    output reg                  pub_done,

    // active schedule
    output wire                pub_sched_read,
    output wire [SCHED_AW-1:0] pub_sched_addr,
    input  wire [        56:0] pub_sched_rdata,

    // outputs to the FIFOs
    output reg        pub_map_valid,
    output reg [65:0] pub_map_data,
    output reg        pub_desc_valid,
    output reg [80:0] pub_desc_data,
    output reg        pub_rec_valid,
    output reg [55:0] pub_rec_data
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_bwa_defs.vh"

  localparam TAG_W = BWA_S_W + 3;
  localparam ONU_AW = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;

  reg                 pub_active;
  reg                 pub_empty_pending;
  reg                 pub_no_msg;
  reg  [        15:0] pub_frame_q;
  reg  [SCHED_AW-1:0] pub_length_q;
  reg  [SCHED_AW-1:0] pub_issue_ptr;
  reg                 pub_valid_s1;
  reg                 pub_last_s1;
  reg                 pub_valid_s2;
  reg                 pub_last_s2;
  reg                 pub_msg_s2;
  reg  [        16:0] pub_words_s2;
  reg  [ BWA_S_W-1:0] pub_entry_s2;
  reg                 hold_valid;
  reg                 hold_final;
  reg                 hold_msg;
  reg  [        16:0] hold_words;
  reg  [ BWA_S_W-1:0] hold_entry;
  wire                hold_emit;
  wire                hold_last_alloc;
  wire                last_alloc_s7;
  reg  [         3:0] pub_in_flight;

  wire                pub_issue;
  wire                pub_burst_s1;
  wire [  ONU_AW-1:0] pub_onu_s1;
  wire                pub_msg_s1;
  wire [        16:0] pub_words_s1;

  wire                len_valid_s7;
  wire [        16:0] len_words_s7;
  // units, codeword counts and the grant's top bit are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        20:0] len_units_s7;
  wire [        20:0] len_bytes_s7;
  wire [        20:0] len_coded_s7;
  wire [         9:0] len_codewords_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                len_rate_s7;
  wire [   TAG_W-1:0] len_tag_s7;
  wire [ BWA_S_W-1:0] entry_s7;
  wire                msg_s7;
  wire                last_s7;
  wire                burst_s7;

  reg  [        15:0] pub_seq;
  reg  [        15:0] cur_seq;
  reg  [        16:0] cur_start;
  reg  [         7:0] cur_onu;
  reg                 cur_msg;
  reg                 cur_first;
  wire [        50:0] map_fields_s7;
  wire [        63:0] map_struct_s7;

  assign pub_issue = pub_active && (pub_issue_ptr != pub_length_q) && pub_room;
  assign pub_sched_read = pub_issue;
  assign pub_sched_addr = pub_issue_ptr;
  assign pub_busy = pub_active || pub_empty_pending || pub_start;

  // issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_active <= 1'b0;
      pub_empty_pending <= 1'b0;
      pub_no_msg <= 1'b0;
      pub_frame_q <= 16'd0;
      pub_length_q <= {SCHED_AW{1'b0}};
      pub_issue_ptr <= {SCHED_AW{1'b0}};
      pub_valid_s1 <= 1'b0;
      pub_last_s1 <= 1'b0;
      pub_valid_s2 <= 1'b0;
      hold_valid <= 1'b0;
      pub_last_s2 <= 1'b0;
      pub_in_flight <= 4'd0;
      pub_done <= 1'b0;
    end else begin
      pub_done <= 1'b0;
      pub_valid_s1 <= pub_issue;
      pub_valid_s2 <= pub_valid_s1;
      if (pub_valid_s2) begin
        hold_valid <= 1'b1;
      end else if (hold_emit) begin
        hold_valid <= 1'b0;
      end
      pub_last_s2   <= pub_last_s1;
      pub_last_s1   <= pub_issue && (pub_issue_ptr == pub_length_q - 1'b1);
      pub_in_flight <= pub_in_flight + {3'd0, pub_issue} - {3'd0, len_valid_s7};
      if (pub_start) begin
        pub_no_msg <= pub_fallback;
        pub_frame_q <= pub_frame;
        pub_length_q <= pub_length;
        pub_issue_ptr <= {SCHED_AW{1'b0}};
        if (pub_length == {SCHED_AW{1'b0}}) begin
          pub_empty_pending <= 1'b1;
        end else begin
          pub_active <= 1'b1;
        end
      end else if (pub_empty_pending) begin
        if (pub_room) begin
          pub_empty_pending <= 1'b0;
          pub_done <= 1'b1;
        end
      end else if (pub_active) begin
        if (pub_issue) begin
          pub_issue_ptr <= pub_issue_ptr + 1'b1;
        end
        if ((pub_issue_ptr == pub_length_q) && (pub_in_flight == 4'd0)) begin
          pub_active <= 1'b0;
          pub_done   <= 1'b1;
        end
      end
    end
  end

  // message slot and information words of a burst entry
  assign pub_burst_s1 = !pub_sched_rdata[BWA_S_KIND];
  assign pub_onu_s1 = pub_sched_rdata[BWA_S_ONU_LO+:ONU_AW];
  assign pub_msg_s1 = pub_burst_s1 && !pub_no_msg && pub_sched_rdata[BWA_S_FIRST] &&
      pub_msg_flags[pub_onu_s1];
  assign pub_words_s1 = pub_sched_rdata[BWA_S_WORDS_LO+:BWA_WORDS_W] +
      (pub_msg_s1 ? BWA_MSG_WORDS : {BWA_WORDS_W{1'b0}});

  // entry, message flag and words registered ahead of the length pipeline
  always @(posedge clk) begin
    pub_msg_s2   <= pub_msg_s1;
    pub_words_s2 <= pub_words_s1;
    pub_entry_s2 <= pub_sched_rdata;
    if (pub_valid_s2) begin
      hold_final <= pub_last_s2;
      hold_msg   <= pub_msg_s2;
      hold_words <= pub_words_s2;
      hold_entry <= pub_entry_s2;
    end
  end

  // An allocation entry is the last of its burst when a burst entry or the
  // end of the schedule follows it, so each entry waits for the next one.
  assign hold_emit = hold_valid && (pub_valid_s2 || hold_final);
  assign hold_last_alloc = hold_final || (pub_valid_s2 && !pub_entry_s2[BWA_S_KIND]);

  cw_bwa_len #(
      .TAG_W(TAG_W)
  ) u_len (
      .clk              (clk),
      .rst_n            (rst_n),
      .len_in_valid     (hold_emit),
      .len_in_words     (hold_words),
      .len_in_rate      (hold_entry[BWA_S_RATE]),
      .len_in_tag       ({hold_final, hold_last_alloc, hold_msg, hold_entry}),
      .len_out_valid    (len_valid_s7),
      .len_out_words    (len_words_s7),
      .len_out_units    (len_units_s7),
      .len_out_bytes    (len_bytes_s7),
      .len_out_coded    (len_coded_s7),
      .len_out_codewords(len_codewords_s7),
      .len_out_rate     (len_rate_s7),
      .len_out_tag      (len_tag_s7)
  );

  assign entry_s7 = len_tag_s7[BWA_S_W-1:0];
  assign msg_s7 = len_tag_s7[BWA_S_W];
  assign last_alloc_s7 = len_tag_s7[BWA_S_W+1];
  assign last_s7 = len_tag_s7[BWA_S_W+2];
  assign burst_s7 = !entry_s7[BWA_S_KIND];

  // map structure of an allocation entry
  assign map_fields_s7 = {
    entry_s7[BWA_S_ALLOC_LO+:CW_ALLOC_W],
    cur_first,
    cur_first && cur_msg,
    1'b0,
    1'b0,
    cur_first ? cur_start : 17'd0,
    entry_s7[BWA_S_SIZE_LO+:BWA_SIZE_W],
    1'b0
  };

  cw_hec_gen u_hec (
      .hec_fields(map_fields_s7),
      .hec_struct(map_struct_s7)
  );

  // outputs and burst context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_map_valid <= 1'b0;
      pub_map_data <= 66'd0;
      pub_desc_valid <= 1'b0;
      pub_desc_data <= 81'd0;
      pub_rec_valid <= 1'b0;
      pub_rec_data <= 56'd0;
      pub_seq <= 16'd0;
      cur_seq <= 16'd0;
      cur_start <= 17'd0;
      cur_onu <= 8'd0;
      cur_msg <= 1'b0;
      cur_first <= 1'b0;
    end else begin
      pub_map_valid  <= 1'b0;
      pub_desc_valid <= 1'b0;
      pub_rec_valid  <= 1'b0;
      if (pub_empty_pending && pub_room) begin
        pub_map_valid <= 1'b1;
        pub_map_data  <= {1'b1, 1'b1, 64'd0};
      end
      if (len_valid_s7 && burst_s7) begin
        pub_desc_valid <= 1'b1;
        pub_desc_data <= {
          pub_seq,
          pub_frame_q,
          entry_s7[BWA_S_START_LO+:CW_UNIT_W],
          len_bytes_s7[CW_CODED_LEN_W-1:0],
          entry_s7[BWA_S_ONU_LO+:8],
          len_rate_s7,
          msg_s7,
          CW_DESC_KIND_DATA
        };
        pub_rec_valid <= 1'b1;
        pub_rec_data <= {
          pub_seq,
          len_words_s7,
          {CW_ALLOC_W{1'b0}},
          entry_s7[BWA_S_ONU_LO+:8],
          msg_s7,
          1'b0,
          CW_REC_KIND_BURST
        };
        cur_seq <= pub_seq;
        pub_seq <= pub_seq + 1'b1;
        cur_start <= entry_s7[BWA_S_START_LO+:CW_UNIT_W];
        cur_onu <= entry_s7[BWA_S_ONU_LO+:8];
        cur_msg <= msg_s7;
        cur_first <= 1'b1;
      end
      if (len_valid_s7 && !burst_s7) begin
        pub_map_valid <= 1'b1;
        pub_map_data <= {1'b0, last_s7, map_struct_s7};
        pub_rec_valid <= 1'b1;
        pub_rec_data <= {
          cur_seq,
          entry_s7[BWA_S_SIZE_LO+:BWA_SIZE_W],
          entry_s7[BWA_S_ALLOC_LO+:CW_ALLOC_W],
          cur_onu,
          1'b0,
          last_alloc_s7,
          CW_REC_KIND_ALLOC
        };
        cur_first <= 1'b0;
      end
    end
  end

endmodule
