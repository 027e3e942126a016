// LDPC decoder unit: input buffer, two-codeword layered engine, output buffer
// and the unit's counters. A codeword moves into the engine when an engine
// slot and an output entry are both free, oldest first, so codewords reach
// the output entries in arrival order.
module cw_dec #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    cfg_hard,
    usa_cw_valid,
    usa_cw_data,
    usa_cw_count,
    usa_cw_sop,
    usa_cw_eop,
    usa_cw_tag,
    dec_out_valid,
    dec_out_ready,
    dec_out_data,
    dec_out_bytes,
    dec_out_sop,
    dec_out_eop,
    dec_out_tag,
    dec_out_result,
    dec_cfg_req,
    dec_cfg_write,
    dec_cfg_addr,
    dec_cfg_wdata,
    dec_cfg_ack,
    dec_cfg_rdata,
    dec_cfg_error,
    dec_init_done
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"

  localparam Z = LDPC_Z;
  localparam COL_BITS = Z * CW_SAMPLE_W;
  `include "cw_dec_select.vh"
  localparam integer P_INT = DEC_P;
  localparam [7:0] P_VALUE = P_INT[7:0];

  input wire clk;
  input wire rst_n;
  input wire cfg_hard;
  input wire usa_cw_valid;
  input wire [CW_RX_W-1:0] usa_cw_data;
  input wire [7:0] usa_cw_count;
  input wire usa_cw_sop;
  input wire usa_cw_eop;
  input wire [CW_TAG_W-1:0] usa_cw_tag;
  output wire dec_out_valid;
  input wire dec_out_ready;
  output wire [CW_WORD_W-1:0] dec_out_data;
  output wire [CW_BYTE_CNT_W-1:0] dec_out_bytes;
  output wire dec_out_sop;
  output wire dec_out_eop;
  output wire [CW_TAG_W-1:0] dec_out_tag;
  output wire [CW_RES_W-1:0] dec_out_result;
  input wire dec_cfg_req;
  input wire dec_cfg_write;
  input wire [CW_CFG_ADDR_W-1:0] dec_cfg_addr;
  // CONTROL has one bit, the counter clear
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW_REG_W-1:0] dec_cfg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg dec_cfg_ack;
  output reg [CW_REG_W-1:0] dec_cfg_rdata;
  output reg dec_cfg_error;
  output reg dec_init_done;

  wire load_start;
  wire load_slot;
  wire load_read;
  wire [PLACE_W-1:0] load_place;
  wire load_last;
  wire [DEC_P*COL_BITS-1:0] load_samples;
  wire [LDPC_COL_W-1:0] load_bound_col;
  wire [DEC_POS_W-1:0] load_bound_fill;
  wire [LDPC_COL_W-1:0] load_end_col;
  wire [DEC_POS_W-1:0] load_end_pos;
  wire in_ready;
  wire [2:0] in_used;
  wire order_push;
  wire [DEC_KIND_W-1:0] order_kind;
  wire [CW_TAG_W-1:0] order_tag;
  wire [CW_RES_CORR_W-1:0] order_number;
  wire [CW_RES_ITER_W-1:0] order_tokens;
  wire [5:0] order_count;
  wire in_force;
  wire in_arrival_dropped;
  // the drop and order-full flags and the layer strobe are seen only by the
  // bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire in_drop;
  wire order_full;
  wire core_layer_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_room;
  wire [2:0] out_used;
  wire [DEC_OUT_PTR_W-1:0] out_alloc_entry;
  wire core_copy_busy;
  wire [1:0] core_slot_free;
  wire [1:0] core_slot_active;
  wire [DEC_P-1:0] core_dw_en;
  wire [DEC_OUT_PTR_W-1:0] core_dw_entry;
  wire [DEC_P*PLACE_W-1:0] core_dw_place;
  wire [DEC_P*Z-1:0] core_dw_data;
  wire [DEC_P-1:0] core_cw_en;
  wire [DEC_OUT_PTR_W-1:0] core_cw_entry;
  wire [PLACE_W-1:0] core_cw_place;
  wire [DEC_P*Z-1:0] core_cw_data;
  wire core_done_valid;
  wire [DEC_OUT_PTR_W-1:0] core_done_entry;
  wire [DEC_ITER_W-1:0] core_done_iter;
  wire core_done_ok;
  wire core_done_forced;
  wire core_stall;

  // nothing is held in RAM that needs clearing, so the unit is ready one
  // cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_init_done <= 1'b0;
    end else begin
      dec_init_done <= 1'b1;
    end
  end

  // The hard-decision bit fans out to every channel sample of the copy, so it
  // is taken from a register here rather than straight from the port.
  reg hard_mode;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_mode <= 1'b0;
    end else begin
      hard_mode <= cfg_hard;
    end
  end

  // oldest complete codeword into a free engine slot
  assign load_start = dec_init_done && in_ready && out_room && !core_copy_busy && (|core_slot_free);
  assign load_slot = !core_slot_free[0];

  cw_dec_in #(
      .DEC_P(DEC_P)
  ) u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_enable         (dec_init_done),
      .usa_cw_valid      (usa_cw_valid),
      .usa_cw_data       (usa_cw_data),
      .usa_cw_count      (usa_cw_count),
      .usa_cw_sop        (usa_cw_sop),
      .usa_cw_eop        (usa_cw_eop),
      .usa_cw_tag        (usa_cw_tag),
      .load_start        (load_start),
      .load_read         (load_read),
      .load_place        (load_place),
      .load_last         (load_last),
      .load_samples      (load_samples),
      .load_bound_col    (load_bound_col),
      .load_bound_fill   (load_bound_fill),
      .load_end_col      (load_end_col),
      .load_end_pos      (load_end_pos),
      .in_ready          (in_ready),
      .in_used           (in_used),
      .order_push        (order_push),
      .order_kind        (order_kind),
      .order_tag         (order_tag),
      .order_number      (order_number),
      .order_tokens      (order_tokens),
      .order_count       (order_count),
      .in_force          (in_force),
      .in_drop           (in_drop),
      .in_arrival_dropped(in_arrival_dropped)
  );

  cw_dec_core #(
      .DEC_P(DEC_P)
  ) u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_hard        (hard_mode),
      .load_start      (load_start),
      .load_slot       (load_slot),
      .load_entry      (out_alloc_entry),
      .load_bound_col  (load_bound_col),
      .load_bound_fill (load_bound_fill),
      .load_end_col    (load_end_col),
      .load_end_pos    (load_end_pos),
      .load_read       (load_read),
      .load_place      (load_place),
      .load_last       (load_last),
      .load_samples    (load_samples),
      .force_stop      (in_force),
      .core_copy_busy  (core_copy_busy),
      .core_slot_free  (core_slot_free),
      .core_slot_active(core_slot_active),
      .core_dw_en      (core_dw_en),
      .core_dw_entry   (core_dw_entry),
      .core_dw_place   (core_dw_place),
      .core_dw_data    (core_dw_data),
      .core_cw_en      (core_cw_en),
      .core_cw_entry   (core_cw_entry),
      .core_cw_place   (core_cw_place),
      .core_cw_data    (core_cw_data),
      .core_done_valid (core_done_valid),
      .core_done_entry (core_done_entry),
      .core_done_iter  (core_done_iter),
      .core_done_ok    (core_done_ok),
      .core_done_forced(core_done_forced),
      .core_stall      (core_stall),
      .core_layer_done (core_layer_done)
  );

  cw_dec_out #(
      .DEC_P(DEC_P)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_push     (order_push),
      .order_kind     (order_kind),
      .order_tag      (order_tag),
      .order_number   (order_number),
      .order_tokens   (order_tokens),
      .order_full     (order_full),
      .order_count    (order_count),
      .out_alloc      (load_start),
      .out_alloc_entry(out_alloc_entry),
      .out_room       (out_room),
      .out_used       (out_used),
      .dw_en          (core_dw_en),
      .dw_entry       (core_dw_entry),
      .dw_place       (core_dw_place),
      .dw_data        (core_dw_data),
      .cw_en          (core_cw_en),
      .cw_entry       (core_cw_entry),
      .cw_place       (core_cw_place),
      .cw_data        (core_cw_data),
      .cw_short       (load_end_col != LDPC_COLS[LDPC_COL_W-1:0]),
      .done_valid     (core_done_valid),
      .done_entry     (core_done_entry),
      .done_iter      (core_done_iter),
      .done_ok        (core_done_ok),
      .done_forced    (core_done_forced),
      .dec_out_valid  (dec_out_valid),
      .dec_out_ready  (dec_out_ready),
      .dec_out_data   (dec_out_data),
      .dec_out_bytes  (dec_out_bytes),
      .dec_out_sop    (dec_out_sop),
      .dec_out_eop    (dec_out_eop),
      .dec_out_tag    (dec_out_tag),
      .dec_out_result (dec_out_result)
  );

  // counters, taken at the first word of each output item (DROPPED at the arrival)
  reg [CW_REG_W-1:0] cnt_codewords;
  reg [CW_REG_W-1:0] cnt_corrected;
  reg [CW_REG_W-1:0] cnt_uncorrectable;
  reg [CW_REG_W-1:0] cnt_forced;
  reg [CW_REG_W-1:0] cnt_lost;
  reg [CW_REG_W-1:0] cnt_dropped;
  reg [CW_REG_W-1:0] cnt_iterations;
  reg [CW_REG_W-1:0] cnt_busy;
  reg [CW_REG_W-1:0] cnt_stalls;
  wire out_first = dec_out_valid && dec_out_ready && dec_out_sop;
  wire out_codeword = out_first && !dec_out_tag[CW_TAG_EMPTY] && !dec_out_result[CW_RES_DROPPED];
  wire out_ok = dec_out_result[CW_RES_OK];
  wire out_forced = dec_out_result[CW_RES_FORCED];
  reg cfg_seen;
  wire                clear = dec_cfg_req && dec_cfg_write && !dec_cfg_ack && !cfg_seen
      && (dec_cfg_addr == DEC_REG_CONTROL) && dec_cfg_wdata[0];

  // The clear and the output events are registered once before they reach
  // the counters, to keep the address decode and the output buffer's read
  // select off the counters' adders. Counts land one cycle after the event.
  reg clear_q;
  reg ev_codeword_q;
  reg ev_ok_q;
  reg ev_forced_q;
  reg [CW_RES_CORR_W-1:0] ev_corr_q;
  reg [CW_RES_ITER_W-1:0] ev_iter_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q       <= 1'b0;
      ev_codeword_q <= 1'b0;
      ev_ok_q       <= 1'b0;
      ev_forced_q   <= 1'b0;
      ev_corr_q     <= {CW_RES_CORR_W{1'b0}};
      ev_iter_q     <= {CW_RES_ITER_W{1'b0}};
    end else begin
      clear_q       <= clear;
      ev_codeword_q <= out_codeword;
      ev_ok_q       <= out_ok;
      ev_forced_q   <= out_forced;
      ev_corr_q     <= dec_out_result[CW_RES_CORR_LO+:CW_RES_CORR_W];
      ev_iter_q     <= dec_out_result[CW_RES_ITER_LO+:CW_RES_ITER_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_codewords     <= {CW_REG_W{1'b0}};
      cnt_corrected     <= {CW_REG_W{1'b0}};
      cnt_uncorrectable <= {CW_REG_W{1'b0}};
      cnt_forced        <= {CW_REG_W{1'b0}};
      cnt_lost          <= {CW_REG_W{1'b0}};
      cnt_dropped       <= {CW_REG_W{1'b0}};
      cnt_iterations    <= {CW_REG_W{1'b0}};
      cnt_busy          <= {CW_REG_W{1'b0}};
      cnt_stalls        <= {CW_REG_W{1'b0}};
    end else if (clear_q) begin
      cnt_codewords     <= {CW_REG_W{1'b0}};
      cnt_corrected     <= {CW_REG_W{1'b0}};
      cnt_uncorrectable <= {CW_REG_W{1'b0}};
      cnt_forced        <= {CW_REG_W{1'b0}};
      cnt_lost          <= {CW_REG_W{1'b0}};
      cnt_dropped       <= {CW_REG_W{1'b0}};
      cnt_iterations    <= {CW_REG_W{1'b0}};
      cnt_busy          <= {CW_REG_W{1'b0}};
      cnt_stalls        <= {CW_REG_W{1'b0}};
    end else begin
      if (ev_codeword_q) begin
        cnt_codewords  <= cnt_codewords + 1'b1;
        cnt_corrected  <= cnt_corrected + {{(CW_REG_W - CW_RES_CORR_W) {1'b0}}, ev_corr_q};
        cnt_iterations <= cnt_iterations + {{(CW_REG_W - CW_RES_ITER_W) {1'b0}}, ev_iter_q};
        if (!ev_ok_q) begin
          cnt_uncorrectable <= cnt_uncorrectable + 1'b1;
        end
        if (ev_forced_q) begin
          cnt_forced <= cnt_forced + 1'b1;
        end
        if (ev_forced_q && !ev_ok_q) begin
          cnt_lost <= cnt_lost + 1'b1;
        end
      end
      // drops count at the arrival, one per arrival of a run
      if (in_arrival_dropped) begin
        cnt_dropped <= cnt_dropped + 1'b1;
      end
      if (|core_slot_active) begin
        cnt_busy <= cnt_busy + 1'b1;
      end
      if (core_stall) begin
        cnt_stalls <= cnt_stalls + 1'b1;
      end
    end
  end

  // register port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cfg_ack   <= 1'b0;
      dec_cfg_rdata <= {CW_REG_W{1'b0}};
      dec_cfg_error <= 1'b0;
      cfg_seen      <= 1'b0;
    end else begin
      dec_cfg_ack   <= 1'b0;
      dec_cfg_error <= 1'b0;
      dec_cfg_rdata <= {CW_REG_W{1'b0}};
      if (!dec_cfg_req) begin
        cfg_seen <= 1'b0;
      end else if (!cfg_seen && !dec_cfg_ack) begin
        cfg_seen    <= 1'b1;
        dec_cfg_ack <= 1'b1;
        if (dec_cfg_write) begin
          dec_cfg_error <= (dec_cfg_addr != DEC_REG_CONTROL);
        end else begin
          case (dec_cfg_addr)
            DEC_REG_ID: dec_cfg_rdata <= {DEC_ID_VALUE, P_VALUE, 8'd0};
            DEC_REG_STATUS:
            dec_cfg_rdata <= {16'd0, 1'b0, out_used, 1'b0, in_used, 6'd0, core_slot_active};
            DEC_REG_CONTROL: dec_cfg_rdata <= {CW_REG_W{1'b0}};
            DEC_REG_CODEWORDS: dec_cfg_rdata <= cnt_codewords;
            DEC_REG_CORRECTED: dec_cfg_rdata <= cnt_corrected;
            DEC_REG_UNCORRECTABLE: dec_cfg_rdata <= cnt_uncorrectable;
            DEC_REG_FORCED: dec_cfg_rdata <= cnt_forced;
            DEC_REG_LOST: dec_cfg_rdata <= cnt_lost;
            DEC_REG_DROPPED: dec_cfg_rdata <= cnt_dropped;
            DEC_REG_ITERATIONS: dec_cfg_rdata <= cnt_iterations;
            DEC_REG_BUSY: dec_cfg_rdata <= cnt_busy;
            DEC_REG_STALLS: dec_cfg_rdata <= cnt_stalls;
            default: dec_cfg_error <= 1'b1;
          endcase
        end
      end
    end
  end

endmodule
