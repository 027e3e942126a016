// Layered normalized min-sum engine for two codewords at a time. Each lane
// owns one posterior bank per engine slot, and the read order puts every
// circulant of a cycle group in a different bank, so a lane only ever reads
// and writes its own banks. The two slots take turns layer by layer, and a
// slot starts its next layer exactly 2L cycles after the last one (L = 32 /
// DEC_P) or later than 2L + 1, which the read order was made for. A new
// codeword is loaded one place of every bank per cycle while the other slot
// decodes.
module cw_dec_core #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    cfg_hard,
    load_start,
    load_slot,
    load_entry,
    load_bound_col,
    load_bound_fill,
    load_end_col,
    load_end_pos,
    load_read,
    load_place,
    load_last,
    load_samples,
    force_stop,
    core_copy_busy,
    core_slot_free,
    core_slot_active,
    core_dw_en,
    core_dw_entry,
    core_dw_place,
    core_dw_data,
    core_cw_en,
    core_cw_entry,
    core_cw_place,
    core_cw_data,
    core_done_valid,
    core_done_entry,
    core_done_iter,
    core_done_ok,
    core_done_forced,
    core_stall,
    core_layer_done
);

  `include "cw_params.vh"
  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"

  localparam Z = LDPC_Z;
  localparam ICOLS = LDPC_INFO_COLS;
  localparam COL_BITS = Z * CW_SAMPLE_W;
  localparam GROUPS = LDPC_ROW_WEIGHT / DEC_P;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam LANE_W = (DEC_P > 1) ? $clog2(DEC_P) : 1;
  localparam PW = DEC_POST_W;
  localparam COLV_W = Z * PW;
  localparam SIGN_AW = 4 + GROUP_W;
  localparam integer GROUP_LAST_INT = GROUPS - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_INT[GROUP_W-1:0];
  localparam PLACES = DEC_BANK_PLACES / DEC_P;
  `include "cw_dec_select.vh"
  `include "cw_dec_sched.vh"
  localparam BANK_DEPTH = 1 << PLACE_W;
  localparam integer PLACE_LAST_INT = PLACES - 1;
  localparam [PLACE_W-1:0] PLACE_LAST = PLACE_LAST_INT[PLACE_W-1:0];
  localparam [LDPC_COL_W-1:0] NO_COL = DEC_BANK_NONE[LDPC_COL_W-1:0];
  localparam [LDPC_COL_W-1:0] INFO_END = ICOLS[LDPC_COL_W-1:0];

  // layer spacing of one slot: 2L exactly, or 2L + 2 and later
  localparam integer SPACING_INT = 2 * GROUPS;
  localparam integer AGE_MAX_INT = SPACING_INT + 2;
  localparam AGE_W = $clog2(AGE_MAX_INT + 1);
  localparam [AGE_W-1:0] SPACING = SPACING_INT[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_MAX = AGE_MAX_INT[AGE_W-1:0];
  localparam [AGE_W-1:0] HALFWAY = GROUPS[AGE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cfg_hard;
  input wire load_start;
  input wire load_slot;
  input wire [DEC_OUT_PTR_W-1:0] load_entry;
  input wire [LDPC_COL_W-1:0] load_bound_col;
  input wire [DEC_POS_W-1:0] load_bound_fill;
  input wire [LDPC_COL_W-1:0] load_end_col;
  input wire [DEC_POS_W-1:0] load_end_pos;
  output wire load_read;
  output wire [PLACE_W-1:0] load_place;
  output wire load_last;
  input wire [DEC_P*COL_BITS-1:0] load_samples;
  input wire force_stop;
  output wire core_copy_busy;
  output wire [1:0] core_slot_free;
  output wire [1:0] core_slot_active;
  output reg [DEC_P-1:0] core_dw_en;
  output wire [DEC_OUT_PTR_W-1:0] core_dw_entry;
  output reg [DEC_P*PLACE_W-1:0] core_dw_place;
  output reg [DEC_P*Z-1:0] core_dw_data;
  output reg [DEC_P-1:0] core_cw_en;
  output wire [DEC_OUT_PTR_W-1:0] core_cw_entry;
  output wire [PLACE_W-1:0] core_cw_place;
  output reg [DEC_P*Z-1:0] core_cw_data;
  output reg core_done_valid;
  output reg [DEC_OUT_PTR_W-1:0] core_done_entry;
  output reg [DEC_ITER_W-1:0] core_done_iter;
  output reg core_done_ok;
  output reg core_done_forced;
  output wire core_stall;
  output wire core_layer_done;

  // column held at a place of a bank, selected by compare
  function [LDPC_COL_W-1:0] bank_col;
    input integer lane;
    input [PLACE_W-1:0] place;
    integer k;
    begin
      bank_col = NO_COL;
      for (k = 0; k < PLACES; k = k + 1) begin
        if (place == k[PLACE_W-1:0]) begin
          bank_col = BANK_COL[(lane*PLACES+k)*LDPC_COL_W+:LDPC_COL_W];
        end
      end
    end
  endfunction

  // slot state
  reg  [              1:0] slot_active;
  reg  [              1:0] slot_halt;
  reg  [              1:0] slot_stop;
  reg  [              1:0] slot_stop_ok;
  reg  [              2:0] slot_row       [0:1];
  reg  [   DEC_ITER_W-1:0] slot_iter      [0:1];
  reg  [   DEC_ITER_W-1:0] slot_done_iter [0:1];
  reg  [              2:0] slot_clean     [0:1];
  reg  [              2:0] slot_inflight  [0:1];
  reg  [              1:0] slot_entry     [0:1];
  reg  [        AGE_W-1:0] slot_age       [0:1];
  reg                      older_slot;

  // bank ports, one read and one write per lane and slot
  wire [ DEC_P*COLV_W-1:0] post_rdata0;
  wire [ DEC_P*COLV_W-1:0] post_rdata1;
  wire [      DEC_P*Z-1:0] sign_rdata;

  // write-back stage of the layer pipeline
  wire                     w3_valid;
  wire                     w3_write;
  wire                     w3_slot;
  wire [              2:0] w3_row;
  wire [   DEC_ITER_W-1:0] w3_iter;
  wire [      GROUP_W-1:0] w3_group;
  wire                     w3_unsat;
  wire                     w3_changed;
  reg                      w3_job_changed;
  wire [ DEC_P*COLV_W-1:0] w3_post;
  wire [      DEC_P*Z-1:0] w3_msign;

  // issue state
  reg                      iss_busy;
  reg                      iss_slot;
  reg  [              2:0] iss_row;
  reg  [   DEC_ITER_W-1:0] iss_iter;
  reg  [      GROUP_W-1:0] iss_group;
  reg                      iss_last_slot;

  // load state
  reg                      copy_busy;
  reg                      copy_slot;
  reg  [DEC_OUT_PTR_W-1:0] copy_entry;
  reg                      copy_reading;
  reg                      copy_hard;
  reg  [      PLACE_W-1:0] copy_place;
  reg                      conv_valid;
  reg                      conv_last;
  reg  [      PLACE_W-1:0] conv_place;
  reg  [            Z-1:0] bound_tail;
  reg  [            Z-1:0] end_tail;

  // ---------------------------------------------------------------------
  // issue

  reg  [              1:0] slot_runnable;
  reg  [              1:0] slot_waiting;
  wire                     pick_slot;
  wire                     pick_valid;
  wire                     cand_valid;
  wire                     cand_slot;
  wire [              2:0] cand_row;
  wire [   DEC_ITER_W-1:0] cand_iter;
  wire [      GROUP_W-1:0] cand_group;
  reg  [DEC_P*PLACE_W-1:0] cand_place;
  wire                     issue;
  wire                     issue_new_job;

  // A codeword off the cadence (new, or late) starts only halfway through the
  // other codeword's spacing, so that the other keeps its 2L and neither waits.
  // A codeword whose first six layers of an iteration were clean waits for the
  // stop decision of layer 6 before it starts the next iteration, because that
  // layer would most likely be thrown away and keep the slot from ending.
  reg  [              1:0] decoding;
  reg  [              1:0] in_step;
  reg  [              1:0] stop_pending;

  always @(*) begin : p_runnable
    integer x;
    for (x = 0; x < 2; x = x + 1) begin
      decoding[x] = slot_active[x] && !slot_halt[x] && !slot_stop[x]
          && (slot_iter[x] <= DEC_MAX_ITER);
    end
    for (x = 0; x < 2; x = x + 1) begin
      in_step[x] = !decoding[1-x] || (slot_age[1-x] == HALFWAY) || (slot_age[1-x] == AGE_MAX);
      stop_pending[x] = (slot_row[x] == 3'd0) && (slot_clean[x] >= 3'd6) && (slot_inflight[x] != 3'd0);
      slot_runnable[x] = decoding[x] && !stop_pending[x]
          && ((slot_age[x] == SPACING) || ((slot_age[x] == AGE_MAX) && in_step[x]));
      slot_waiting[x] = decoding[x] && !slot_runnable[x];
    end
  end

  assign pick_slot  = slot_runnable[~iss_last_slot] ? ~iss_last_slot : iss_last_slot;
  assign pick_valid = |slot_runnable;
  assign cand_valid = iss_busy || pick_valid;
  assign cand_slot  = iss_busy ? iss_slot : pick_slot;
  assign cand_row   = iss_busy ? iss_row : slot_row[pick_slot];
  assign cand_iter  = iss_busy ? iss_iter : slot_iter[pick_slot];
  assign cand_group = iss_busy ? iss_group : {GROUP_W{1'b0}};

  always @(*) begin : p_cand_place
    integer lane;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      cand_place[lane*PLACE_W+:PLACE_W] = sched_place(cand_row, {cand_group, lane[LANE_W-1:0]});
    end
  end

  assign issue = cand_valid;
  assign issue_new_job = issue && !iss_busy;
  // engine idle while a codeword waits for its layer spacing
  assign core_stall = !cand_valid && (|slot_waiting);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_busy      <= 1'b0;
      iss_slot      <= 1'b0;
      iss_row       <= 3'd0;
      iss_iter      <= {DEC_ITER_W{1'b0}};
      iss_group     <= {GROUP_W{1'b0}};
      iss_last_slot <= 1'b1;
    end else if (issue) begin
      iss_slot  <= cand_slot;
      iss_row   <= cand_row;
      iss_iter  <= cand_iter;
      iss_group <= cand_group + 1'b1;
      iss_busy  <= (cand_group != GROUP_LAST);
      if (!iss_busy) begin
        iss_last_slot <= cand_slot;
      end
    end
  end

  // ---------------------------------------------------------------------
  // load: one place of every bank per cycle, converted to channel LLRs

  assign load_read  = copy_reading;
  assign load_place = copy_place;
  assign load_last  = copy_reading && (copy_place == PLACE_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy    <= 1'b0;
      copy_slot    <= 1'b0;
      copy_entry   <= {DEC_OUT_PTR_W{1'b0}};
      copy_reading <= 1'b0;
      copy_hard    <= 1'b0;
      copy_place   <= {PLACE_W{1'b0}};
      conv_valid   <= 1'b0;
      conv_last    <= 1'b0;
      conv_place   <= {PLACE_W{1'b0}};
    end else begin
      conv_valid <= copy_reading;
      conv_last  <= load_last;
      conv_place <= copy_place;
      if (load_start) begin
        copy_busy    <= 1'b1;
        copy_slot    <= load_slot;
        copy_entry   <= load_entry;
        copy_reading <= 1'b1;
        copy_hard    <= cfg_hard;
        copy_place   <= {PLACE_W{1'b0}};
      end else if (copy_reading) begin
        copy_place <= copy_place + 1'b1;
        if (copy_place == PLACE_LAST) begin
          copy_reading <= 1'b0;
        end
      end
      if (conv_valid && conv_last) begin
        copy_busy <= 1'b0;
      end
    end
  end

  wire copy_done = conv_valid && conv_last;

  // samples behind the information end and behind the received end
  always @(posedge clk) begin : p_tails
    integer i;
    for (i = 0; i < Z; i = i + 1) begin
      bound_tail[i] <= (i >= load_bound_fill);
      end_tail[i]   <= (i >= load_end_pos);
    end
  end

  reg [DEC_P*COLV_W-1:0] conv_llr;
  reg [DEC_P-1:0] conv_write;

  always @(*) begin : p_convert
    integer lane;
    integer i;
    reg [LDPC_COL_W-1:0] col;
    reg info;
    reg known;
    reg erased;
    reg [3:0] sample;
    reg [PW-1:0] mag;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      col = bank_col(lane, conv_place);
      info = col < INFO_END;
      conv_write[lane] = conv_valid && (col != NO_COL);
      core_cw_en[lane] = conv_write[lane];
      for (i = 0; i < Z; i = i + 1) begin
        sample = load_samples[(lane*Z+i)*CW_SAMPLE_W+:CW_SAMPLE_W];
        known = info && ((col > load_bound_col) || ((col == load_bound_col) && bound_tail[i]));
        erased = (col > load_end_col) || ((col == load_end_col) && end_tail[i]);
        mag = copy_hard ? DEC_LLR_HARD : {{(PW - 5) {1'b0}}, {1'b0, sample[2:0]} + 4'd1, 1'b0};
        if (known) begin
          conv_llr[(lane*Z+i)*PW+:PW] = DEC_LLR_KNOWN;
        end else if (erased) begin
          conv_llr[(lane*Z+i)*PW+:PW] = {PW{1'b0}};
        end else begin
          conv_llr[(lane*Z+i)*PW+:PW] = sample[3] ? -mag : mag;
        end
        core_cw_data[lane*Z+i] = sample[3] && !known && !erased;
      end
    end
  end

  assign core_cw_entry = copy_entry;
  assign core_cw_place = conv_place;

  // ---------------------------------------------------------------------
  // posterior banks, one per lane and engine slot

  genvar gl;
  genvar gs;
  generate
    for (gl = 0; gl < DEC_P; gl = gl + 1) begin : g_lane
      wire [PLACE_W-1:0] w3_place = sched_place(w3_row, {w3_group, gl[LANE_W-1:0]});
      for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot
        wire load_here = conv_write[gl] && (copy_slot == gs);
        wire back_here = w3_write && (w3_slot == gs);
        wire [COLV_W-1:0] rdata;

        cw_dec_ram #(
            .WIDTH(COLV_W),
            .DEPTH(BANK_DEPTH)
        ) u_bank (
            .clk      (clk),
            .ram_read (issue && (cand_slot == gs)),
            .ram_raddr(cand_place[gl*PLACE_W+:PLACE_W]),
            .ram_rdata(rdata),
            .ram_write(load_here || back_here),
            .ram_waddr(load_here ? conv_place : w3_place),
            .ram_wdata(load_here ? conv_llr[gl*COLV_W+:COLV_W] : w3_post[gl*COLV_W+:COLV_W])
        );

        if (gs == 0) begin : g_read0
          assign post_rdata0[gl*COLV_W+:COLV_W] = rdata;
        end else begin : g_read1
          assign post_rdata1[gl*COLV_W+:COLV_W] = rdata;
        end
      end
    end
  endgenerate

  cw_dec_layer #(
      .DEC_P(DEC_P)
  ) u_layer (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue),
      .issue_slot (cand_slot),
      .issue_row  (cand_row),
      .issue_iter (cand_iter),
      .issue_group(cand_group),
      .post_rdata0(post_rdata0),
      .post_rdata1(post_rdata1),
      .sign_rdata (sign_rdata),
      .squash_slot(slot_stop),
      .w3_valid   (w3_valid),
      .w3_write   (w3_write),
      .w3_slot    (w3_slot),
      .w3_row     (w3_row),
      .w3_iter    (w3_iter),
      .w3_group   (w3_group),
      .w3_unsat   (w3_unsat),
      .w3_changed (w3_changed),
      .w3_post    (w3_post),
      .w3_msign   (w3_msign)
  );

  // ---------------------------------------------------------------------
  // W3: write back

  cw_dec_ram #(
      .WIDTH(DEC_P * Z),
      .DEPTH(1 << SIGN_AW)
  ) u_sign (
      .clk      (clk),
      .ram_read (issue),
      .ram_raddr({cand_slot, cand_row, cand_group}),
      .ram_rdata(sign_rdata),
      .ram_write(w3_write),
      .ram_waddr({w3_slot, w3_row, w3_group}),
      .ram_wdata(w3_msign)
  );

  // hard decisions by lane, parity columns included for the syndrome check
  // of a forced codeword
  always @(*) begin : p_decision
    integer lane;
    integer i;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      core_dw_en[lane] = w3_write;
      core_dw_place[lane*PLACE_W+:PLACE_W] = sched_place(w3_row, {w3_group, lane[LANE_W-1:0]});
      for (i = 0; i < Z; i = i + 1) begin
        core_dw_data[lane*Z+i] = w3_post[(lane*Z+i)*PW+PW-1];
      end
    end
  end

  assign core_dw_entry = slot_entry[w3_slot];

  wire w3_job_done = w3_valid && (w3_group == GROUP_LAST);
  wire w3_clean = !w3_unsat && !w3_changed && !w3_job_changed;
  assign core_layer_done = w3_job_done && !slot_stop[w3_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w3_job_changed <= 1'b0;
    end else if (w3_valid) begin
      w3_job_changed <= (w3_group == GROUP_LAST) ? 1'b0 : (w3_job_changed || w3_changed);
    end
  end

  // ---------------------------------------------------------------------
  // slot bookkeeping

  reg  [1:0] slot_end;
  reg  [1:0] slot_running;
  wire       end_pick;

  always @(*) begin : p_end
    integer x;
    for (x = 0; x < 2; x = x + 1) begin
      slot_end[x] = slot_active[x] && (slot_stop[x] || slot_halt[x]) && (slot_inflight[x] == 3'd0)
          && !(iss_busy && (iss_slot == x[0]));
      slot_running[x] = slot_active[x] && !slot_stop[x] && !slot_halt[x];
    end
  end

  assign end_pick = !slot_end[0];

  always @(posedge clk or negedge rst_n) begin : p_slots
    integer x;
    reg [2:0] clean_next;
    if (!rst_n) begin
      slot_active      <= 2'b00;
      slot_halt        <= 2'b00;
      slot_stop        <= 2'b00;
      slot_stop_ok     <= 2'b00;
      older_slot       <= 1'b0;
      core_done_valid  <= 1'b0;
      core_done_entry  <= 2'd0;
      core_done_iter   <= 4'd0;
      core_done_ok     <= 1'b0;
      core_done_forced <= 1'b0;
      for (x = 0; x < 2; x = x + 1) begin
        slot_row[x]       <= 3'd0;
        slot_iter[x]      <= {DEC_ITER_W{1'b0}};
        slot_done_iter[x] <= {DEC_ITER_W{1'b0}};
        slot_clean[x]     <= 3'd0;
        slot_inflight[x]  <= 3'd0;
        slot_entry[x]     <= 2'd0;
        slot_age[x]       <= AGE_MAX;
      end
    end else begin
      // issue advances the slot's layer
      if (issue_new_job) begin
        slot_row[cand_slot]  <= (cand_row == DEC_LAST_ROW) ? 3'd0 : cand_row + 3'd1;
        slot_iter[cand_slot] <= (cand_row == DEC_LAST_ROW) ? cand_iter + 1'b1 : cand_iter;
      end
      for (x = 0; x < 2; x = x + 1) begin
        slot_inflight[x] <= slot_inflight[x] + ((issue_new_job && (cand_slot == x[0])) ? 3'd1 : 3'd0)
            - ((w3_job_done && (w3_slot == x[0])) ? 3'd1 : 3'd0);
        if (issue_new_job && (cand_slot == x[0])) begin
          slot_age[x] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        end else if (slot_age[x] != AGE_MAX) begin
          slot_age[x] <= slot_age[x] + 1'b1;
        end
      end

      // layer results and the stop rule
      if (w3_job_done && !slot_stop[w3_slot]) begin
        clean_next = !w3_clean ? 3'd0 : (slot_clean[w3_slot] == DEC_CLEAN_ALL) ? DEC_CLEAN_ALL
            : slot_clean[w3_slot] + 3'd1;
        slot_clean[w3_slot] <= clean_next;
        slot_done_iter[w3_slot] <= w3_iter;
        if (w3_row == DEC_LAST_ROW) begin
          if (clean_next == DEC_CLEAN_ALL) begin
            slot_stop[w3_slot]    <= 1'b1;
            slot_stop_ok[w3_slot] <= 1'b1;
          end else if (w3_iter == DEC_MAX_ITER) begin
            slot_stop[w3_slot] <= 1'b1;
          end
        end
      end

      // Forced stop of the older codeword, only while both slots decode. A
      // slot that is empty, loading or on its way out takes the next load as
      // soon as a halted one would, so halting then would only lose a decode.
      if (force_stop && (&slot_running)) begin
        slot_halt[older_slot] <= 1'b1;
      end

      // end of a codeword; a halted one leaves ok to the syndrome check at the output
      core_done_valid <= |slot_end;
      if (|slot_end) begin
        slot_active[end_pick] <= 1'b0;
        core_done_entry <= slot_entry[end_pick];
        core_done_iter <= slot_done_iter[end_pick];
        core_done_ok <= slot_stop_ok[end_pick];
        core_done_forced <= slot_halt[end_pick] && !slot_stop[end_pick];
      end

      // a new codeword takes its slot
      if (copy_done) begin
        slot_active[copy_slot]    <= 1'b1;
        slot_halt[copy_slot]      <= 1'b0;
        slot_stop[copy_slot]      <= 1'b0;
        slot_stop_ok[copy_slot]   <= 1'b0;
        slot_row[copy_slot]       <= 3'd0;
        slot_iter[copy_slot]      <= 4'd1;
        slot_done_iter[copy_slot] <= {DEC_ITER_W{1'b0}};
        slot_clean[copy_slot]     <= 3'd0;
        slot_entry[copy_slot]     <= copy_entry;
        slot_age[copy_slot]       <= AGE_MAX;
        older_slot                <= slot_active[~copy_slot] ? ~copy_slot : copy_slot;
      end
    end
  end

  genvar gf;
  generate
    for (gf = 0; gf < 2; gf = gf + 1) begin : g_free
      assign core_slot_free[gf] = !slot_active[gf] && (slot_inflight[gf] == 3'd0)
          && !(copy_busy && (copy_slot == gf));
    end
  endgenerate

  assign core_copy_busy   = copy_busy;
  assign core_slot_active = slot_active;

endmodule
