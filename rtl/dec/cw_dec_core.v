// Layered normalized min-sum engine for two codewords at a time. The two
// engine slots take turns layer by layer; a layer reads DEC_P circulants per
// cycle, folds them into min1, min2, index and sign parity per check row, and
// then writes the updated posteriors back in the same order. A read waits only
// while its column is still on its way back from the previous layer of the
// same codeword; a column written in the very cycle of the read is forwarded.
module cw_dec_core #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    cfg_hard,
    load_start,
    load_slot,
    load_entry,
    load_samples,
    load_bound_col,
    load_bound_fill,
    load_end_col,
    load_end_pos,
    force_stop,
    core_copy_busy,
    core_slot_free,
    core_slot_active,
    core_dw_en,
    core_dw_entry,
    core_dw_data,
    core_cw_en,
    core_cw_entry,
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

  localparam Z = LDPC_Z;
  localparam COLS = LDPC_COLS;
  localparam ICOLS = LDPC_INFO_COLS;
  localparam SAMPLES_W = COLS * Z * CW_SAMPLE_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_hard;
  input wire load_start;
  input wire load_slot;
  input wire [DEC_OUT_PTR_W-1:0] load_entry;
  input wire [SAMPLES_W-1:0] load_samples;
  input wire [LDPC_COL_W-1:0] load_bound_col;
  input wire [DEC_POS_W-1:0] load_bound_fill;
  input wire [LDPC_COL_W-1:0] load_end_col;
  input wire [DEC_POS_W-1:0] load_end_pos;
  input wire force_stop;
  output wire core_copy_busy;
  output wire [1:0] core_slot_free;
  output wire [1:0] core_slot_active;
  output wire [ICOLS-1:0] core_dw_en;
  output wire [ICOLS*DEC_OUT_PTR_W-1:0] core_dw_entry;
  output wire [ICOLS*Z-1:0] core_dw_data;
  output wire core_cw_en;
  output wire [DEC_OUT_PTR_W-1:0] core_cw_entry;
  output wire [ICOLS*Z-1:0] core_cw_data;
  output reg core_done_valid;
  output reg [DEC_OUT_PTR_W-1:0] core_done_entry;
  output reg [DEC_ITER_W-1:0] core_done_iter;
  output reg core_done_ok;
  output reg core_done_forced;
  output wire core_stall;
  output wire core_layer_done;

  localparam GROUPS = LDPC_ROW_WEIGHT / DEC_P;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam LANE_W = (DEC_P > 1) ? $clog2(DEC_P) : 1;
  localparam PW = DEC_POST_W;
  localparam COLV_W = Z * PW;
  localparam SIGN_AW = 4 + GROUP_W;
  localparam integer GROUP_LAST_INT = GROUPS - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_INT[GROUP_W-1:0];
  localparam [6:0] COLS_INDEX = COLS[6:0];

  // scoreboard bit of a column in an engine slot
  function [6:0] pend_index;
    input slot;
    input [LDPC_COL_W-1:0] col;
    begin
      pend_index = slot ? {1'b0, col} + COLS_INDEX : {1'b0, col};
    end
  endfunction

  // schedule lookups
  function [LDPC_COL_W-1:0] sched_col;
    input [2:0] row;
    input [4:0] k;
    begin
      sched_col = LDPC_SCHED_COL[{row, k}*LDPC_COL_W+:LDPC_COL_W];
    end
  endfunction




  // slot state
  reg  [             1:0] slot_active;
  reg  [             1:0] slot_halt;
  reg  [             1:0] slot_stop;
  reg  [             1:0] slot_stop_ok;
  reg  [             2:0] slot_row         [0:1];
  reg  [  DEC_ITER_W-1:0] slot_iter        [0:1];
  reg  [  DEC_ITER_W-1:0] slot_done_iter   [0:1];
  reg  [             2:0] slot_clean       [0:1];
  reg  [             2:0] slot_inflight    [0:1];
  reg  [             1:0] slot_entry       [0:1];
  reg                     older_slot;

  // RAM ports
  wire [ COLS*COLV_W-1:0] post_rdata;
  reg  [        COLS-1:0] post_read;
  reg  [        COLS-1:0] post_write;
  reg  [ COLS*COLV_W-1:0] post_wdata;
  reg  [        COLS-1:0] post_waddr;
  wire [     DEC_P*Z-1:0] sign_rdata;

  // new posteriors and the write-back stage of the layer pipeline
  wire                    w1_valid;
  wire                    w1_slot;
  wire [             2:0] w1_row;
  wire [     GROUP_W-1:0] w1_group;
  wire [DEC_P*COLV_W-1:0] w1_post;
  reg  [     DEC_P*6-1:0] w1_col;
  reg  [        COLS-1:0] w1_hit;
  wire                    w3_valid;
  wire                    w3_slot;
  wire [             2:0] w3_row;
  wire [  DEC_ITER_W-1:0] w3_iter;
  wire [     GROUP_W-1:0] w3_group;
  wire                    w3_unsat;
  wire                    w3_changed;
  reg                     w3_job_changed;
  wire [DEC_P*COLV_W-1:0] w3_post;
  wire [     DEC_P*Z-1:0] w3_msign;

  // issue state
  reg                     iss_busy;
  reg                     iss_slot;
  reg  [             2:0] iss_row;
  reg  [  DEC_ITER_W-1:0] iss_iter;
  reg  [     GROUP_W-1:0] iss_group;
  reg                     iss_last_slot;
  reg  [      2*COLS-1:0] pending;

  // copy state
  reg                     copy_busy;
  reg                     copy_first;
  reg                     copy_slot;
  reg  [             1:0] copy_entry;
  reg  [        COLS-1:0] copy_mask;


  // ---------------------------------------------------------------------
  // issue

  wire [             1:0] slot_runnable;
  wire                    pick_slot;
  wire                    pick_valid;
  wire                    cand_valid;
  wire                    cand_slot;
  wire [             2:0] cand_row;
  wire [  DEC_ITER_W-1:0] cand_iter;
  wire [     GROUP_W-1:0] cand_group;
  reg  [     DEC_P*6-1:0] cand_col;
  reg  [       DEC_P-1:0] cand_hazard;
  reg  [       DEC_P-1:0] cand_bypass;
  reg  [DEC_P*COLV_W-1:0] cand_bypass_data;
  wire                    issue;
  wire                    issue_new_job;

  reg  [        COLS-1:0] w3_hit;
  reg  [ COLS*COLV_W-1:0] w3_col_data;
  wire                    w3_squash;
  wire                    w3_write;
  reg  [     DEC_P*6-1:0] w3_col;

  genvar gx;
  generate
    for (gx = 0; gx < 2; gx = gx + 1) begin : g_runnable
      assign slot_runnable[gx] = slot_active[gx] && !slot_halt[gx] && !slot_stop[gx]
          && (slot_iter[gx] <= DEC_MAX_ITER);
    end
  endgenerate

  assign pick_slot  = slot_runnable[~iss_last_slot] ? ~iss_last_slot : iss_last_slot;
  assign pick_valid = |slot_runnable;
  assign cand_valid = iss_busy || pick_valid;
  assign cand_slot  = iss_busy ? iss_slot : pick_slot;
  assign cand_row   = iss_busy ? iss_row : slot_row[pick_slot];
  assign cand_iter  = iss_busy ? iss_iter : slot_iter[pick_slot];
  assign cand_group = iss_busy ? iss_group : {GROUP_W{1'b0}};

  // columns of this group, hazards against the previous layer and forwarding
  always @(*) begin : p_hazard
    integer lane;
    integer other;
    reg [5:0] col;
    reg from_w1;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      col = sched_col(cand_row, {cand_group, lane[LANE_W-1:0]});
      cand_col[lane*6+:6] = col;
      from_w1 = w1_valid && (w1_slot == cand_slot) && w1_hit[col];
      cand_hazard[lane] = pending[pend_index(cand_slot, col)] && !from_w1;
      cand_bypass[lane] = from_w1 || (w3_write && (w3_slot == cand_slot) && w3_hit[col]);
      cand_bypass_data[lane*COLV_W+:COLV_W] = {COLV_W{1'b0}};
      for (other = 0; other < DEC_P; other = other + 1) begin
        if (from_w1) begin
          if (w1_col[other*6+:6] == col) begin
            cand_bypass_data[lane*COLV_W+:COLV_W] = w1_post[other*COLV_W+:COLV_W];
          end
        end else if (w3_col[other*6+:6] == col) begin
          cand_bypass_data[lane*COLV_W+:COLV_W] = w3_post[other*COLV_W+:COLV_W];
        end
      end
    end
  end

  // columns of the group in W1
  always @(*) begin : p_w1_cols
    integer lane;
    integer col;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      w1_col[lane*6+:6] = sched_col(w1_row, {w1_group, lane[LANE_W-1:0]});
    end
    for (col = 0; col < COLS; col = col + 1) begin
      w1_hit[col] = 1'b0;
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        if (w1_valid && (w1_col[lane*6+:6] == col[LDPC_COL_W-1:0])) begin
          w1_hit[col] = 1'b1;
        end
      end
    end
  end

  assign issue = cand_valid && !(|cand_hazard);
  assign issue_new_job = issue && !iss_busy;
  assign core_stall = cand_valid && (|cand_hazard);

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

  // scoreboard: a column is pending from its read until its new value is made
  always @(posedge clk or negedge rst_n) begin : p_pending
    integer lane;
    reg [2*COLS-1:0] next;
    if (!rst_n) begin
      pending <= {2 * COLS{1'b0}};
    end else begin
      next = pending;
      if (w1_valid) begin
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          next[pend_index(w1_slot, w1_col[lane*6+:6])] = 1'b0;
        end
      end
      if (issue) begin
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          next[pend_index(cand_slot, cand_col[lane*6+:6])] = 1'b1;
        end
      end
      pending <= next;
    end
  end

  // ---------------------------------------------------------------------
  // posterior RAMs, one per block column, one word per engine slot

  wire [COLS-1:0] copy_write;
  reg [COLS*Z-1:0] copy_known;
  reg [COLS*Z-1:0] copy_erased;
  reg [COLS*COLV_W-1:0] copy_llr;

  always @(*) begin : p_post_ports
    integer col;
    integer lane;
    post_read = {COLS{1'b0}};
    if (issue) begin
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        post_read[cand_col[lane*6+:6]] = 1'b1;
      end
    end
    for (col = 0; col < COLS; col = col + 1) begin
      post_write[col] = (w3_write && w3_hit[col]) || copy_write[col];
      post_waddr[col] = copy_write[col] ? copy_slot : w3_slot;
      post_wdata[col*COLV_W+:COLV_W] = copy_write[col] ? copy_llr[col*COLV_W+:COLV_W] : w3_col_data[col*COLV_W+:COLV_W];
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < COLS; gc = gc + 1) begin : g_post
      cw_ram_1r1w #(
          .WIDTH(COLV_W),
          .DEPTH(2)
      ) u_post (
          .clk      (clk),
          .ram_read (post_read[gc]),
          .ram_raddr(cand_slot),
          .ram_rdata(post_rdata[gc*COLV_W+:COLV_W]),
          .ram_write(post_write[gc]),
          .ram_waddr(post_waddr[gc]),
          .ram_wdata(post_wdata[gc*COLV_W+:COLV_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // copy of a new codeword from the input buffer

  // known zeros of a shortened codeword
  always @(*) begin : p_known
    integer col;
    integer i;
    for (col = 0; col < COLS; col = col + 1) begin
      for (i = 0; i < Z; i = i + 1) begin
        copy_known[col*Z+i] = (col < ICOLS) && ((col[LDPC_COL_W-1:0] > load_bound_col)
            || ((col[LDPC_COL_W-1:0] == load_bound_col) && (i[DEC_POS_W-1:0] >= load_bound_fill)));
      end
    end
  end

  // samples a short codeword never received
  always @(*) begin : p_erased
    integer col;
    integer i;
    for (col = 0; col < COLS; col = col + 1) begin
      for (i = 0; i < Z; i = i + 1) begin
        copy_erased[col*Z+i] = (col[LDPC_COL_W-1:0] > load_end_col)
            || ((col[LDPC_COL_W-1:0] == load_end_col) && (i[DEC_POS_W-1:0] >= load_end_pos));
      end
    end
  end

  // channel LLRs, known zeros at the largest value
  always @(*) begin : p_copy_llr
    integer n;
    reg [3:0] sample;
    reg [PW-1:0] mag;
    for (n = 0; n < COLS * Z; n = n + 1) begin
      sample = load_samples[n*CW_SAMPLE_W+:CW_SAMPLE_W];
      mag = cfg_hard ? DEC_LLR_HARD : {{(PW - 5) {1'b0}}, {1'b0, sample[2:0]} + 4'd1, 1'b0};
      if (copy_known[n]) begin
        copy_llr[n*PW+:PW] = DEC_LLR_KNOWN;
      end else if (copy_erased[n]) begin
        copy_llr[n*PW+:PW] = {PW{1'b0}};
      end else begin
        copy_llr[n*PW+:PW] = sample[3] ? -mag : mag;
      end
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < COLS; gk = gk + 1) begin : g_copy
      assign copy_write[gk] = copy_busy && !copy_mask[gk] && !(w3_write && w3_hit[gk]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy  <= 1'b0;
      copy_first <= 1'b0;
      copy_slot  <= 1'b0;
      copy_entry <= 2'd0;
      copy_mask  <= {COLS{1'b0}};
    end else if (load_start) begin
      copy_busy  <= 1'b1;
      copy_first <= 1'b1;
      copy_slot  <= load_slot;
      copy_entry <= load_entry;
      copy_mask  <= {COLS{1'b0}};
    end else if (copy_busy) begin
      copy_first <= 1'b0;
      copy_mask  <= copy_mask | copy_write;
      if ((copy_mask | copy_write) == {COLS{1'b1}}) begin
        copy_busy <= 1'b0;
      end
    end
  end

  wire copy_done = copy_busy && ((copy_mask | copy_write) == {COLS{1'b1}});

  assign core_copy_busy = copy_busy;
  assign core_cw_en = copy_busy && copy_first;
  assign core_cw_entry = copy_entry;

  reg [ICOLS*Z-1:0] channel_bits;

  always @(*) begin : p_channel
    integer n;
    for (n = 0; n < ICOLS * Z; n = n + 1) begin
      channel_bits[n] = load_samples[n*CW_SAMPLE_W+3] && !copy_known[n] && !copy_erased[n];
    end
  end

  assign core_cw_data = channel_bits;

  cw_dec_layer #(
      .DEC_P(DEC_P)
  ) u_layer (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue            (issue),
      .issue_slot       (cand_slot),
      .issue_row        (cand_row),
      .issue_iter       (cand_iter),
      .issue_group      (cand_group),
      .issue_col        (cand_col),
      .issue_bypass     (cand_bypass),
      .issue_bypass_data(cand_bypass_data),
      .post_rdata       (post_rdata),
      .sign_rdata       (sign_rdata),
      .w1_valid         (w1_valid),
      .w1_slot          (w1_slot),
      .w1_row           (w1_row),
      .w1_group         (w1_group),
      .w1_post          (w1_post),
      .w3_valid         (w3_valid),
      .w3_slot          (w3_slot),
      .w3_row           (w3_row),
      .w3_iter          (w3_iter),
      .w3_group         (w3_group),
      .w3_unsat         (w3_unsat),
      .w3_changed       (w3_changed),
      .w3_post          (w3_post),
      .w3_msign         (w3_msign)
  );

  // ---------------------------------------------------------------------
  // W3: write back

  assign w3_squash = slot_stop[w3_slot];
  assign w3_write  = w3_valid && !w3_squash;

  always @(*) begin : p_w3_cols
    integer lane;
    integer col;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      w3_col[lane*6+:6] = sched_col(w3_row, {w3_group, lane[LANE_W-1:0]});
    end
    for (col = 0; col < COLS; col = col + 1) begin
      w3_hit[col] = 1'b0;
      w3_col_data[col*COLV_W+:COLV_W] = {COLV_W{1'b0}};
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        if (w3_valid && (w3_col[lane*6+:6] == col[LDPC_COL_W-1:0])) begin
          w3_hit[col] = 1'b1;
          w3_col_data[col*COLV_W+:COLV_W] = w3_post[lane*COLV_W+:COLV_W];
        end
      end
    end
  end

  cw_ram_1r1w #(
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

  // decisions of the information columns
  reg [ICOLS*Z-1:0] decision_bits;
  reg [ICOLS*DEC_OUT_PTR_W-1:0] decision_entry;

  always @(*) begin : p_decision
    integer col;
    integer i;
    for (col = 0; col < ICOLS; col = col + 1) begin
      decision_entry[col*DEC_OUT_PTR_W+:DEC_OUT_PTR_W] = copy_write[col] ? copy_entry
          : slot_entry[w3_slot];
      for (i = 0; i < Z; i = i + 1) begin
        decision_bits[col*Z+i] = copy_write[col] ? channel_bits[col*Z+i]
            : w3_col_data[(col*Z+i)*PW+PW-1];
      end
    end
  end

  assign core_dw_en = (w3_write ? w3_hit[ICOLS-1:0] : {ICOLS{1'b0}}) | copy_write[ICOLS-1:0];
  assign core_dw_entry = decision_entry;
  assign core_dw_data = decision_bits;

  wire w3_job_done = w3_valid && (w3_group == GROUP_LAST);
  wire w3_clean = !w3_unsat && !w3_changed && !w3_job_changed;
  assign core_layer_done = w3_job_done && !w3_squash;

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
  wire       end_pick;

  always @(*) begin : p_end
    integer x;
    for (x = 0; x < 2; x = x + 1) begin
      slot_end[x] = slot_active[x] && (slot_stop[x] || slot_halt[x]) && (slot_inflight[x] == 3'd0)
          && !(iss_busy && (iss_slot == x[0]));
    end
  end

  assign end_pick = !slot_end[0];

  always @(posedge clk or negedge rst_n) begin : p_slots
    integer x;
    reg [2:0] clean_next;
    reg force_target_valid;
    reg force_target;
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
      end

      // layer results and the stop rule
      if (w3_job_done && !w3_squash) begin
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

      // forced stop of the older codeword
      force_target_valid = 1'b0;
      force_target = older_slot;
      if (slot_active[older_slot] && !slot_halt[older_slot]) begin
        force_target_valid = 1'b1;
      end else if (slot_active[~older_slot] && !slot_halt[~older_slot]) begin
        force_target_valid = 1'b1;
        force_target = ~older_slot;
      end
      if (force_stop && force_target_valid) begin
        slot_halt[force_target] <= 1'b1;
      end

      // end of a codeword
      core_done_valid <= |slot_end;
      if (|slot_end) begin
        slot_active[end_pick] <= 1'b0;
        core_done_entry <= slot_entry[end_pick];
        core_done_iter <= slot_done_iter[end_pick];
        core_done_ok <= slot_stop[end_pick] ? slot_stop_ok[end_pick]
            : (slot_clean[end_pick] == DEC_CLEAN_ALL);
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

  assign core_slot_active = slot_active;

endmodule
