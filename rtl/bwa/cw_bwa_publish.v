// Map publication: takes the merged stream of a map in line-time order and
// turns each data burst into a descriptor and a burst record, each
// allocation into a map structure and an allocation record, and each quiet
// sub-window or ranging burst into its structure and descriptor. Burst
// lengths are computed here because the message slot of a fixed burst
// changes per frame. Dynamic grants write their demand back as they go out.
module cw_bwa_publish #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT)
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire                 pub_start,
    input  wire                 pub_fallback,
    input  wire [         15:0] pub_frame,
    input  wire [ONU_COUNT-1:0] pub_msg_flags,
    input  wire                 pub_room,
    output wire                 pub_busy,
    output reg                  pub_done,

    // merged stream
    input  wire         pub_in_valid,
    output wire         pub_in_ready,
    input  wire [109:0] pub_in_entry,

    // outputs to the FIFOs
    output reg        pub_map_valid,
    output reg [65:0] pub_map_data,
    output reg        pub_desc_valid,
    output reg [80:0] pub_desc_data,
    output reg        pub_rec_valid,
    output reg [55:0] pub_rec_data,

    // message slots sent, and demand written back
    output reg                pub_msg_sent,
    output reg [         7:0] pub_msg_onu,
    output reg                pub_wb_valid,
    output reg [ALLOC_AW-1:0] pub_wb_alloc,
    output reg [        63:0] pub_wb_data,
    output reg [        16:0] pub_wb_size,

    // sequence number of the next descriptor
    output wire [15:0] pub_next_seq
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_bwa_defs.vh"

  localparam TAG_W = BWA_E_W + 3;
  localparam ONU_AW = (ONU_COUNT > 1) ? $clog2(ONU_COUNT) : 1;

  reg                active;
  reg                ending;
  reg                any_entry;
  reg                pub_no_msg;
  reg  [       15:0] pub_frame_q;
  reg                pub_valid_s1;
  reg                pub_end_s1;
  reg  [BWA_E_W-1:0] pub_entry_s1;
  reg                pub_valid_s2;
  reg                pub_end_s2;
  reg                pub_msg_s2;
  reg  [       16:0] pub_words_s2;
  reg  [BWA_E_W-1:0] pub_entry_s2;
  reg                hold_valid;
  reg                hold_msg;
  reg  [       16:0] hold_words;
  reg  [BWA_E_W-1:0] hold_entry;
  reg                empty_pending;
  reg  [        3:0] pub_in_flight;
  wire               hold_emit;
  wire               hold_final;
  wire               hold_last_alloc;
  wire               take;

  wire               burst_s1;
  wire               fixed_burst_s1;
  wire [ ONU_AW-1:0] onu_s1;
  wire               msg_s1;
  wire [       16:0] words_s1;

  wire               len_valid_s7;
  wire [       16:0] len_words_s7;
  // units, codeword counts and the grant's top bit are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       20:0] len_units_s7;
  wire [       20:0] len_bytes_s7;
  wire [       20:0] len_coded_s7;
  wire [        9:0] len_codewords_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               len_rate_s7;
  wire [  TAG_W-1:0] len_tag_s7;
  wire [BWA_E_W-1:0] entry_s7;
  wire               msg_s7;
  wire               last_alloc_s7;
  wire               last_s7;
  wire               burst_s7;
  wire               quiet_s7;
  wire               ranging_s7;
  wire [       16:0] start_s7;
  wire [        7:0] onu_s7;

  reg  [       15:0] pub_seq;
  reg  [       15:0] cur_seq;
  reg  [       16:0] cur_start;
  reg  [        7:0] cur_onu;
  reg                cur_msg;
  reg                cur_first;
  reg  [       50:0] map_fields_s7;
  wire [       63:0] map_struct_s7;

  assign pub_in_ready = active && !ending && pub_room;
  assign pub_next_seq = pub_seq;
  assign take = pub_in_valid && pub_in_ready;
  assign pub_busy = active || empty_pending || pub_start;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      ending <= 1'b0;
      any_entry <= 1'b0;
      pub_no_msg <= 1'b0;
      pub_frame_q <= 16'd0;
      pub_valid_s1 <= 1'b0;
      pub_end_s1 <= 1'b0;
      pub_valid_s2 <= 1'b0;
      pub_end_s2 <= 1'b0;
      hold_valid <= 1'b0;
      empty_pending <= 1'b0;
      pub_in_flight <= 4'd0;
      pub_done <= 1'b0;
    end else begin
      pub_done <= 1'b0;
      pub_valid_s1 <= take && !pub_in_entry[BWA_E_END];
      pub_end_s1 <= take && pub_in_entry[BWA_E_END];
      pub_valid_s2 <= pub_valid_s1;
      pub_end_s2 <= pub_end_s1;
      if (pub_valid_s2) begin
        hold_valid <= 1'b1;
      end else if (hold_emit) begin
        hold_valid <= 1'b0;
      end
      pub_in_flight <= pub_in_flight + {3'd0, take && !pub_in_entry[BWA_E_END]} -
          {3'd0, len_valid_s7};
      if (pub_start) begin
        active <= 1'b1;
        ending <= 1'b0;
        any_entry <= 1'b0;
        pub_no_msg <= pub_fallback;
        pub_frame_q <= pub_frame;
      end else if (active) begin
        if (take && !pub_in_entry[BWA_E_END]) begin
          any_entry <= 1'b1;
        end
        if (take && pub_in_entry[BWA_E_END]) begin
          ending <= 1'b1;
        end
        if (ending && !pub_end_s1 && !pub_end_s2 && !hold_valid && (pub_in_flight == 4'd0)) begin
          active <= 1'b0;
          if (any_entry) begin
            pub_done <= 1'b1;
          end else begin
            empty_pending <= 1'b1;
          end
        end
      end else if (empty_pending && pub_room) begin
        empty_pending <= 1'b0;
        pub_done <= 1'b1;
      end
    end
  end

  // message slot and information words of a burst entry
  assign burst_s1 = !pub_entry_s1[BWA_S_KIND];
  assign fixed_burst_s1 = burst_s1 && !pub_entry_s1[BWA_E_DYN];
  assign onu_s1 = pub_entry_s1[BWA_S_ONU_LO+:ONU_AW];
  assign msg_s1 = fixed_burst_s1 ? (!pub_no_msg && pub_entry_s1[BWA_S_FIRST] &&
      pub_msg_flags[onu_s1]) : (burst_s1 && pub_entry_s1[BWA_E_MSG]);
  assign words_s1 = pub_entry_s1[BWA_S_WORDS_LO+:BWA_WORDS_W] +
      ((fixed_burst_s1 && msg_s1) ? BWA_MSG_WORDS : {BWA_WORDS_W{1'b0}});

  always @(posedge clk) begin
    if (take) begin
      pub_entry_s1 <= pub_in_entry;
    end
    pub_msg_s2   <= msg_s1;
    pub_words_s2 <= words_s1;
    pub_entry_s2 <= pub_entry_s1;
    if (pub_valid_s2) begin
      hold_msg   <= pub_msg_s2;
      hold_words <= pub_words_s2;
      hold_entry <= pub_entry_s2;
    end
  end

  // An entry is the last of its burst when a burst entry or the end of the
  // map follows it, so each entry waits for the next one.
  assign hold_emit = hold_valid && (pub_valid_s2 || pub_end_s2);
  assign hold_final = pub_end_s2;
  assign hold_last_alloc = pub_end_s2 || (pub_valid_s2 && !pub_entry_s2[BWA_S_KIND]);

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

  assign entry_s7 = len_tag_s7[BWA_E_W-1:0];
  assign msg_s7 = len_tag_s7[BWA_E_W];
  assign last_alloc_s7 = len_tag_s7[BWA_E_W+1];
  assign last_s7 = len_tag_s7[BWA_E_W+2];
  assign burst_s7 = !entry_s7[BWA_S_KIND];
  assign quiet_s7 = burst_s7 && entry_s7[BWA_E_QUIET];
  assign ranging_s7 = burst_s7 && entry_s7[BWA_E_RANGING];
  assign start_s7 = entry_s7[BWA_S_START_LO+:CW_UNIT_W];
  assign onu_s7 = entry_s7[BWA_S_ONU_LO+:8];

  // map structure of an allocation, a quiet sub-window or a ranging burst
  always @(*) begin
    if (quiet_s7) begin
      map_fields_s7 = {
        BWA_QUIET_ALLOC,
        1'b1,
        1'b0,
        1'b1,
        1'b0,
        start_s7,
        entry_s7[BWA_S_WORDS_LO+:17],
        entry_s7[BWA_S_RATE]
      };
    end else if (ranging_s7) begin
      map_fields_s7 = {4'd0, onu_s7, 1'b1, 1'b0, 1'b0, 1'b1, start_s7, 17'd0, 1'b0};
    end else begin
      map_fields_s7 = {
        entry_s7[BWA_S_ALLOC_LO+:CW_ALLOC_W],
        cur_first,
        cur_first && cur_msg,
        1'b0,
        1'b0,
        cur_first ? cur_start : 17'd0,
        entry_s7[BWA_S_SIZE_LO+:BWA_SIZE_W],
        1'b0
      };
    end
  end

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
      pub_msg_sent <= 1'b0;
      pub_msg_onu <= 8'd0;
      pub_wb_valid <= 1'b0;
      pub_wb_alloc <= {ALLOC_AW{1'b0}};
      pub_wb_data <= 64'd0;
      pub_wb_size <= 17'd0;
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
      pub_msg_sent   <= 1'b0;
      pub_wb_valid   <= 1'b0;
      if (empty_pending && pub_room) begin
        pub_map_valid <= 1'b1;
        pub_map_data  <= {1'b1, 1'b1, 64'd0};
      end

      // quiet sub-window: structure and descriptor, no records
      if (len_valid_s7 && quiet_s7) begin
        pub_map_valid <= 1'b1;
        pub_map_data <= {1'b0, last_s7, map_struct_s7};
        pub_desc_valid <= 1'b1;
        pub_desc_data <= {
          pub_seq,
          pub_frame_q,
          start_s7,
          3'd0,
          entry_s7[BWA_S_WORDS_LO+:17],
          BWA_QUIET_ONU,
          entry_s7[BWA_S_RATE],
          1'b0,
          CW_DESC_KIND_QUIET
        };
        pub_seq <= pub_seq + 1'b1;
      end

      // ranging burst: structure, descriptor and a lone burst record
      if (len_valid_s7 && ranging_s7) begin
        pub_map_valid <= 1'b1;
        pub_map_data <= {1'b0, last_s7, map_struct_s7};
        pub_desc_valid <= 1'b1;
        pub_desc_data <= {
          pub_seq,
          pub_frame_q,
          start_s7,
          len_bytes_s7[CW_CODED_LEN_W-1:0],
          onu_s7,
          len_rate_s7,
          1'b0,
          CW_DESC_KIND_RANGING
        };
        pub_rec_valid <= 1'b1;
        pub_rec_data <= {
          pub_seq, len_words_s7, {CW_ALLOC_W{1'b0}}, onu_s7, 1'b0, 1'b1, CW_REC_KIND_BURST
        };
        pub_seq <= pub_seq + 1'b1;
      end

      // data burst
      if (len_valid_s7 && burst_s7 && !quiet_s7 && !ranging_s7) begin
        pub_desc_valid <= 1'b1;
        pub_desc_data <= {
          pub_seq,
          pub_frame_q,
          start_s7,
          len_bytes_s7[CW_CODED_LEN_W-1:0],
          onu_s7,
          len_rate_s7,
          msg_s7,
          CW_DESC_KIND_DATA
        };
        pub_rec_valid <= 1'b1;
        pub_rec_data <= {
          pub_seq, len_words_s7, {CW_ALLOC_W{1'b0}}, onu_s7, msg_s7, 1'b0, CW_REC_KIND_BURST
        };
        pub_msg_sent <= msg_s7;
        pub_msg_onu <= onu_s7;
        cur_seq <= pub_seq;
        pub_seq <= pub_seq + 1'b1;
        cur_start <= start_s7;
        cur_onu <= onu_s7;
        cur_msg <= msg_s7;
        cur_first <= 1'b1;
      end

      // allocation, with the demand of a dynamic grant written back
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
        pub_wb_valid <= entry_s7[BWA_E_DYN];
        pub_wb_alloc <= entry_s7[BWA_S_ALLOC_LO+:ALLOC_AW];
        pub_wb_size <= entry_s7[BWA_S_SIZE_LO+:BWA_SIZE_W];
        pub_wb_data <= {
          16'd0,
          entry_s7[BWA_E_AGE_LO+:8],
          entry_s7[BWA_E_CREDIT_LO+:16],
          entry_s7[BWA_E_DEMAND_LO+:24]
        };
      end
    end
  end

endmodule
