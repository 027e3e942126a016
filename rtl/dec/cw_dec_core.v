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
  localparam QE_W = PW + 1;
  localparam QD = 4 * GROUPS;
  localparam QPTR_W = $clog2(QD);
  localparam SIGN_AW = 4 + GROUP_W;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUPS - 1;
  localparam [8:0] Z_MINUS_ONE = Z - 1;

  // schedule lookups
  function [LDPC_COL_W-1:0] sched_col;
    input [2:0] row;
    input [4:0] k;
    begin
      sched_col = LDPC_SCHED_COL[{row, k}*LDPC_COL_W+:LDPC_COL_W];
    end
  endfunction

  function [LDPC_SHIFT_W-1:0] sched_shift;
    input [2:0] row;
    input [4:0] k;
    begin
      sched_shift = LDPC_SCHED_SHIFT[{row, k}*LDPC_SHIFT_W+:LDPC_SHIFT_W];
    end
  endfunction

  // Rotations over the 384-value ring, one mux level per shift bit. Check i of
  // a circulant reads bit (i + shift) mod 384 of its block column.
  function [COLV_W-1:0] rotate_down;
    input [COLV_W-1:0] value;
    input [8:0] shift;
    integer level;
    reg [COLV_W-1:0] t;
    begin
      t = value;
      for (level = 0; level < 9; level = level + 1) begin
        if (shift[level]) begin
          t = (t >> ((1 << level) * PW)) | (t << ((Z - (1 << level)) * PW));
        end
      end
      rotate_down = t;
    end
  endfunction

  function [COLV_W-1:0] rotate_up;
    input [COLV_W-1:0] value;
    input [8:0] shift;
    integer level;
    reg [COLV_W-1:0] t;
    begin
      t = value;
      for (level = 0; level < 9; level = level + 1) begin
        if (shift[level]) begin
          t = (t << ((1 << level) * PW)) | (t >> ((Z - (1 << level)) * PW));
        end
      end
      rotate_up = t;
    end
  endfunction

  // alpha 0.75 with rounding, on magnitudes clamped to 41
  function [DEC_MSG_W-1:0] normalize;
    input [DEC_MAG_W-1:0] mag;
    reg [DEC_MAG_W+1:0] triple;
    begin
      triple = {2'b00, mag} + {1'b0, mag, 1'b0} + 8'd2;
      normalize = triple[DEC_MAG_W+1:2];
    end
  endfunction

  // slot state
  reg  [                  1:0] slot_active;
  reg  [                  1:0] slot_halt;
  reg  [                  1:0] slot_stop;
  reg  [                  1:0] slot_stop_ok;
  reg  [                  2:0] slot_row         [0:1];
  reg  [       DEC_ITER_W-1:0] slot_iter        [0:1];
  reg  [       DEC_ITER_W-1:0] slot_done_iter   [0:1];
  reg  [                  2:0] slot_clean       [0:1];
  reg  [                  2:0] slot_inflight    [0:1];
  reg  [                  1:0] slot_entry       [0:1];
  reg                          older_slot;

  // issue state
  reg                          iss_busy;
  reg                          iss_slot;
  reg  [                  2:0] iss_row;
  reg  [       DEC_ITER_W-1:0] iss_iter;
  reg  [          GROUP_W-1:0] iss_group;
  reg                          iss_last_slot;
  reg  [           2*COLS-1:0] pending;

  // copy state
  reg                          copy_busy;
  reg                          copy_first;
  reg                          copy_slot;
  reg  [                  1:0] copy_entry;
  reg  [             COLS-1:0] copy_mask;

  // read pipeline
  reg                          s1_valid;
  reg                          s1_slot;
  reg  [                  2:0] s1_row;
  reg  [       DEC_ITER_W-1:0] s1_iter;
  reg  [          GROUP_W-1:0] s1_group;
  reg  [          DEC_P*6-1:0] s1_col;
  reg  [            DEC_P-1:0] s1_bypass;
  reg  [     DEC_P*COLV_W-1:0] s1_bypass_data;
  reg                          s2_valid;
  reg                          s2_slot;
  reg  [                  2:0] s2_row;
  reg  [       DEC_ITER_W-1:0] s2_iter;
  reg  [          GROUP_W-1:0] s2_group;
  reg  [     DEC_P*COLV_W-1:0] s2_post;
  reg  [          DEC_P*Z-1:0] s2_sign;
  reg  [     Z*DEC_CMSG_W-1:0] s2_cmsg;
  reg                          s3_valid;
  reg                          s3_slot;
  reg  [                  2:0] s3_row;
  reg  [       DEC_ITER_W-1:0] s3_iter;
  reg  [          GROUP_W-1:0] s3_group;
  reg  [DEC_P*Z*DEC_MAG_W-1:0] s3_mag;
  reg  [          DEC_P*Z-1:0] s3_qsign;
  reg  [          DEC_P*Z-1:0] s3_psign;
  reg                          s4_valid;
  reg                          s4_slot;
  reg  [                  2:0] s4_row;
  reg  [       DEC_ITER_W-1:0] s4_iter;
  reg  [          GROUP_W-1:0] s4_group;
  reg  [      Z*DEC_MAG_W-1:0] s4_min1;
  reg  [      Z*DEC_MAG_W-1:0] s4_min2;
  reg  [      Z*DEC_IDX_W-1:0] s4_idx;
  reg  [                Z-1:0] s4_qpar;
  reg  [                Z-1:0] s4_ppar;
  reg  [      Z*DEC_MAG_W-1:0] acc_min1;
  reg  [      Z*DEC_MAG_W-1:0] acc_min2;
  reg  [      Z*DEC_IDX_W-1:0] acc_idx;
  reg  [                Z-1:0] acc_qpar;
  reg  [                Z-1:0] acc_ppar;
  reg                          r5_valid;
  reg                          r5_slot;
  reg  [                  2:0] r5_row;
  reg  [       DEC_ITER_W-1:0] r5_iter;

  // write pipeline
  reg  [      Z*DEC_MSG_W-1:0] wm_min1;
  reg  [      Z*DEC_MSG_W-1:0] wm_min2;
  reg  [      Z*DEC_IDX_W-1:0] wm_idx;
  reg  [                Z-1:0] wm_qpar;
  reg                          wj_slot;
  reg  [                  2:0] wj_row;
  reg  [       DEC_ITER_W-1:0] wj_iter;
  reg                          wj_unsat;
  reg  [          GROUP_W-1:0] wseq_left;
  reg  [          GROUP_W-1:0] wseq_group;
  reg                          w1_valid;
  reg  [          GROUP_W-1:0] w1_group;
  reg                          w2_valid;
  reg                          w2_slot;
  reg  [                  2:0] w2_row;
  reg  [       DEC_ITER_W-1:0] w2_iter;
  reg  [          GROUP_W-1:0] w2_group;
  reg                          w2_unsat;
  reg                          w2_changed;
  reg  [     DEC_P*COLV_W-1:0] w2_post;
  reg  [          DEC_P*Z-1:0] w2_msign;
  reg                          w3_valid;
  reg                          w3_slot;
  reg  [                  2:0] w3_row;
  reg  [       DEC_ITER_W-1:0] w3_iter;
  reg  [          GROUP_W-1:0] w3_group;
  reg                          w3_unsat;
  reg                          w3_changed;
  reg                          w3_job_changed;
  reg  [     DEC_P*COLV_W-1:0] w3_post;
  reg  [          DEC_P*Z-1:0] w3_msign;

  // Q fifo between the read and write phases
  reg  [           QPTR_W-1:0] q_wr_ptr;
  reg  [           QPTR_W-1:0] q_rd_ptr;
  wire [     DEC_P*Z*QE_W-1:0] q_rdata;
  reg  [     DEC_P*Z*QE_W-1:0] q_wdata;

  // RAM ports
  wire [      COLS*COLV_W-1:0] post_rdata;
  reg  [             COLS-1:0] post_read;
  reg  [             COLS-1:0] post_write;
  reg  [      COLS*COLV_W-1:0] post_wdata;
  reg  [             COLS-1:0] post_waddr;
  wire [          DEC_P*Z-1:0] sign_rdata;
  wire [     Z*DEC_CMSG_W-1:0] cmsg_rdata;
  reg  [     Z*DEC_CMSG_W-1:0] cmsg_wdata;

  // ---------------------------------------------------------------------
  // issue

  wire [                  1:0] slot_runnable;
  wire                         pick_slot;
  wire                         pick_valid;
  wire                         cand_valid;
  wire                         cand_slot;
  wire [                  2:0] cand_row;
  wire [       DEC_ITER_W-1:0] cand_iter;
  wire [          GROUP_W-1:0] cand_group;
  reg  [          DEC_P*6-1:0] cand_col;
  reg  [            DEC_P-1:0] cand_hazard;
  reg  [            DEC_P-1:0] cand_bypass;
  reg  [     DEC_P*COLV_W-1:0] cand_bypass_data;
  wire                         issue;
  wire                         issue_new_job;

  reg  [             COLS-1:0] w3_hit;
  reg  [      COLS*COLV_W-1:0] w3_col_data;
  wire                         w3_squash;
  wire                         w3_write;
  reg  [          DEC_P*6-1:0] w3_col;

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
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      col = sched_col(cand_row, {cand_group, lane[LANE_W-1:0]});
      cand_col[lane*6+:6] = col;
      cand_hazard[lane] = pending[cand_slot ? col + COLS : col]
          && !(w3_valid && (w3_slot == cand_slot) && w3_hit[col]);
      cand_bypass[lane] = w3_write && (w3_slot == cand_slot) && w3_hit[col];
      cand_bypass_data[lane*COLV_W+:COLV_W] = {COLV_W{1'b0}};
      for (other = 0; other < DEC_P; other = other + 1) begin
        if (w3_col[other*6+:6] == col) begin
          cand_bypass_data[lane*COLV_W+:COLV_W] = w3_post[other*COLV_W+:COLV_W];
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

  // scoreboard: a column is pending from its read until its write-back
  always @(posedge clk or negedge rst_n) begin : p_pending
    integer lane;
    reg [2*COLS-1:0] next;
    if (!rst_n) begin
      pending <= {2 * COLS{1'b0}};
    end else begin
      next = pending;
      if (w3_valid) begin
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          next[w3_slot?w3_col[lane*6+:6]+COLS : w3_col[lane*6+:6]] = 1'b0;
        end
      end
      if (issue) begin
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          next[cand_slot?cand_col[lane*6+:6]+COLS : cand_col[lane*6+:6]] = 1'b1;
        end
      end
      pending <= next;
    end
  end

  // ---------------------------------------------------------------------
  // posterior RAMs, one per block column, one word per engine slot

  wire [COLS-1:0] copy_write;
  reg [COLS*Z-1:0] copy_known;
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
        copy_known[col*Z+i] = (col < ICOLS) && ((col > load_bound_col)
            || ((col == load_bound_col) && (i >= load_bound_fill)));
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
      channel_bits[n] = load_samples[n*CW_SAMPLE_W+3] && !copy_known[n];
    end
  end

  assign core_cw_data = channel_bits;

  // ---------------------------------------------------------------------
  // R1: select, forward, rotate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_slot        <= cand_slot;
      s1_row         <= cand_row;
      s1_iter        <= cand_iter;
      s1_group       <= cand_group;
      s1_col         <= cand_col;
      s1_bypass      <= cand_bypass;
      s1_bypass_data <= cand_bypass_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin : p_r1
    integer lane;
    reg [COLV_W-1:0] value;
    if (s1_valid) begin
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        value = s1_bypass[lane] ? s1_bypass_data[lane*COLV_W+:COLV_W]
            : post_rdata[s1_col[lane*6+:6]*COLV_W+:COLV_W];
        s2_post[lane*COLV_W+:COLV_W] <= rotate_down(
            value, sched_shift(s1_row, {s1_group, lane[LANE_W-1:0]})
        );
      end
      s2_slot  <= s1_slot;
      s2_row   <= s1_row;
      s2_iter  <= s1_iter;
      s2_group <= s1_group;
      s2_sign  <= sign_rdata;
      if (s1_group == {GROUP_W{1'b0}}) begin
        s2_cmsg <= cmsg_rdata;
      end
    end
  end

  // ---------------------------------------------------------------------
  // R2: subtract the old message, Q to the fifo

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(*) begin : p_r2
    integer lane;
    integer i;
    reg [4:0] k;
    reg [DEC_MSG_W-1:0] mag;
    reg [PW-1:0] old;
    reg [PW-1:0] post;
    reg [PW-1:0] q;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      k = {s2_group, lane[LANE_W-1:0]};
      for (i = 0; i < Z; i = i + 1) begin
        if (k == s2_cmsg[i*DEC_CMSG_W+DEC_CMSG_IDX_LO+:DEC_IDX_W]) begin
          mag = s2_cmsg[i*DEC_CMSG_W+DEC_CMSG_MIN2_LO+:DEC_MSG_W];
        end else begin
          mag = s2_cmsg[i*DEC_CMSG_W+DEC_CMSG_MIN1_LO+:DEC_MSG_W];
        end
        if (s2_iter == 4'd1) begin
          old = {PW{1'b0}};
        end else if (s2_sign[lane*Z+i]) begin
          old = -{{(PW - DEC_MSG_W) {1'b0}}, mag};
        end else begin
          old = {{(PW - DEC_MSG_W) {1'b0}}, mag};
        end
        post = s2_post[(lane*Z+i)*PW+:PW];
        q = post - old;
        q_wdata[(lane*Z+i)*QE_W+:QE_W] = {post[PW-1], q};
      end
    end
  end

  always @(posedge clk) begin : p_r2_reg
    integer lane;
    integer i;
    reg [PW-1:0] q;
    reg [PW-1:0] abs_q;
    if (s2_valid) begin
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        for (i = 0; i < Z; i = i + 1) begin
          q = q_wdata[(lane*Z+i)*QE_W+:PW];
          abs_q = q[PW-1] ? -q : q;
          s3_mag[(lane*Z+i)*DEC_MAG_W+:DEC_MAG_W] <= (abs_q > {{(PW - DEC_MAG_W) {1'b0}}, DEC_MAG_CLAMP})
              ? DEC_MAG_CLAMP : abs_q[DEC_MAG_W-1:0];
          s3_qsign[lane*Z+i] <= q[PW-1];
          s3_psign[lane*Z+i] <= q_wdata[(lane*Z+i)*QE_W+PW];
        end
      end
      s3_slot  <= s2_slot;
      s3_row   <= s2_row;
      s3_iter  <= s2_iter;
      s3_group <= s2_group;
    end
  end

  // ---------------------------------------------------------------------
  // R3: min1, min2 and index over the lanes of a group

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin : p_r3
    integer lane;
    integer i;
    reg [DEC_MAG_W-1:0] m1;
    reg [DEC_MAG_W-1:0] m2;
    reg [DEC_MAG_W-1:0] mag;
    reg [DEC_IDX_W-1:0] idx;
    reg qpar;
    reg ppar;
    if (s3_valid) begin
      for (i = 0; i < Z; i = i + 1) begin
        m1   = {DEC_MAG_W{1'b1}};
        m2   = {DEC_MAG_W{1'b1}};
        idx  = {DEC_IDX_W{1'b0}};
        qpar = 1'b0;
        ppar = 1'b0;
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          mag = s3_mag[(lane*Z+i)*DEC_MAG_W+:DEC_MAG_W];
          if (mag < m1) begin
            m2  = m1;
            m1  = mag;
            idx = {s3_group, lane[LANE_W-1:0]};
          end else if (mag < m2) begin
            m2 = mag;
          end
          qpar = qpar ^ s3_qsign[lane*Z+i];
          ppar = ppar ^ s3_psign[lane*Z+i];
        end
        s4_min1[i*DEC_MAG_W+:DEC_MAG_W] <= m1;
        s4_min2[i*DEC_MAG_W+:DEC_MAG_W] <= m2;
        s4_idx[i*DEC_IDX_W+:DEC_IDX_W]  <= idx;
        s4_qpar[i]                      <= qpar;
        s4_ppar[i]                      <= ppar;
      end
      s4_slot  <= s3_slot;
      s4_row   <= s3_row;
      s4_iter  <= s3_iter;
      s4_group <= s3_group;
    end
  end

  // ---------------------------------------------------------------------
  // R4: fold the group into the row accumulator

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r5_valid <= 1'b0;
    end else begin
      r5_valid <= s4_valid && (s4_group == GROUP_LAST);
    end
  end

  always @(posedge clk) begin : p_r4
    integer i;
    reg [DEC_MAG_W-1:0] a1;
    reg [DEC_MAG_W-1:0] a2;
    reg [DEC_MAG_W-1:0] b1;
    reg [DEC_MAG_W-1:0] b2;
    if (s4_valid) begin
      for (i = 0; i < Z; i = i + 1) begin
        a1 = acc_min1[i*DEC_MAG_W+:DEC_MAG_W];
        a2 = acc_min2[i*DEC_MAG_W+:DEC_MAG_W];
        b1 = s4_min1[i*DEC_MAG_W+:DEC_MAG_W];
        b2 = s4_min2[i*DEC_MAG_W+:DEC_MAG_W];
        if (s4_group == {GROUP_W{1'b0}}) begin
          acc_min1[i*DEC_MAG_W+:DEC_MAG_W] <= b1;
          acc_min2[i*DEC_MAG_W+:DEC_MAG_W] <= b2;
          acc_idx[i*DEC_IDX_W+:DEC_IDX_W]  <= s4_idx[i*DEC_IDX_W+:DEC_IDX_W];
          acc_qpar[i]                      <= s4_qpar[i];
          acc_ppar[i]                      <= s4_ppar[i];
        end else begin
          if (b1 < a1) begin
            acc_min1[i*DEC_MAG_W+:DEC_MAG_W] <= b1;
            acc_min2[i*DEC_MAG_W+:DEC_MAG_W] <= (a1 < b2) ? a1 : b2;
            acc_idx[i*DEC_IDX_W+:DEC_IDX_W]  <= s4_idx[i*DEC_IDX_W+:DEC_IDX_W];
          end else begin
            acc_min2[i*DEC_MAG_W+:DEC_MAG_W] <= (b1 < a2) ? b1 : a2;
          end
          acc_qpar[i] <= acc_qpar[i] ^ s4_qpar[i];
          acc_ppar[i] <= acc_ppar[i] ^ s4_ppar[i];
        end
      end
    end
    if (s4_valid && (s4_group == GROUP_LAST)) begin
      r5_slot <= s4_slot;
      r5_row  <= s4_row;
      r5_iter <= s4_iter;
    end
  end

  // ---------------------------------------------------------------------
  // R5: normalize, store the row's message, start the write phase

  always @(*) begin : p_r5
    integer i;
    for (i = 0; i < Z; i = i + 1) begin
      cmsg_wdata[i*DEC_CMSG_W+DEC_CMSG_MIN1_LO+:DEC_MSG_W] =
          normalize(acc_min1[i*DEC_MAG_W+:DEC_MAG_W]);
      cmsg_wdata[i*DEC_CMSG_W+DEC_CMSG_MIN2_LO+:DEC_MSG_W] =
          normalize(acc_min2[i*DEC_MAG_W+:DEC_MAG_W]);
      cmsg_wdata[i*DEC_CMSG_W+DEC_CMSG_IDX_LO+:DEC_IDX_W] = acc_idx[i*DEC_IDX_W+:DEC_IDX_W];
    end
  end

  cw_ram_1r1w #(
      .WIDTH(Z * DEC_CMSG_W),
      .DEPTH(16)
  ) u_cmsg (
      .clk      (clk),
      .ram_read (issue && (cand_group == {GROUP_W{1'b0}})),
      .ram_raddr({cand_slot, cand_row}),
      .ram_rdata(cmsg_rdata),
      .ram_write(r5_valid),
      .ram_waddr({r5_slot, r5_row}),
      .ram_wdata(cmsg_wdata)
  );

  always @(posedge clk) begin : p_r5_reg
    integer i;
    if (r5_valid) begin
      for (i = 0; i < Z; i = i + 1) begin
        wm_min1[i*DEC_MSG_W+:DEC_MSG_W] <= cmsg_wdata[i*DEC_CMSG_W+DEC_CMSG_MIN1_LO+:DEC_MSG_W];
        wm_min2[i*DEC_MSG_W+:DEC_MSG_W] <= cmsg_wdata[i*DEC_CMSG_W+DEC_CMSG_MIN2_LO+:DEC_MSG_W];
        wm_idx[i*DEC_IDX_W+:DEC_IDX_W]  <= acc_idx[i*DEC_IDX_W+:DEC_IDX_W];
      end
      wm_qpar  <= acc_qpar;
      wj_slot  <= r5_slot;
      wj_row   <= r5_row;
      wj_iter  <= r5_iter;
      wj_unsat <= |acc_ppar;
    end
  end

  // ---------------------------------------------------------------------
  // Q fifo

  wire q_read = r5_valid || (wseq_left != {GROUP_W{1'b0}});

  cw_ram_1r1w #(
      .WIDTH(DEC_P * Z * QE_W),
      .DEPTH(QD)
  ) u_qfifo (
      .clk      (clk),
      .ram_read (q_read),
      .ram_raddr(q_rd_ptr),
      .ram_rdata(q_rdata),
      .ram_write(s2_valid),
      .ram_waddr(q_wr_ptr),
      .ram_wdata(q_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr_ptr   <= {QPTR_W{1'b0}};
      q_rd_ptr   <= {QPTR_W{1'b0}};
      wseq_left  <= {GROUP_W{1'b0}};
      wseq_group <= {GROUP_W{1'b0}};
      w1_valid   <= 1'b0;
      w1_group   <= {GROUP_W{1'b0}};
    end else begin
      if (s2_valid) begin
        q_wr_ptr <= q_wr_ptr + 1'b1;
      end
      if (q_read) begin
        q_rd_ptr <= q_rd_ptr + 1'b1;
      end
      w1_valid <= q_read;
      if (r5_valid) begin
        w1_group   <= {GROUP_W{1'b0}};
        wseq_left  <= GROUP_LAST;
        wseq_group <= {{(GROUP_W - 1) {1'b0}}, 1'b1};
      end else if (wseq_left != {GROUP_W{1'b0}}) begin
        w1_group   <= wseq_group;
        wseq_left  <= wseq_left - 1'b1;
        wseq_group <= wseq_group + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // W1: new message, new posterior

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
      w3_valid <= 1'b0;
    end else begin
      w2_valid <= w1_valid;
      w3_valid <= w2_valid;
    end
  end

  always @(posedge clk) begin : p_w1
    integer lane;
    integer i;
    reg [4:0] k;
    reg [DEC_MSG_W-1:0] mag;
    reg [PW-1:0] q;
    reg [PW-1:0] post;
    reg sign;
    reg changed;
    if (w1_valid) begin
      changed = 1'b0;
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        k = {w1_group, lane[LANE_W-1:0]};
        for (i = 0; i < Z; i = i + 1) begin
          q = q_rdata[(lane*Z+i)*QE_W+:PW];
          sign = q[PW-1] ^ wm_qpar[i];
          mag = (k == wm_idx[i*DEC_IDX_W+:DEC_IDX_W]) ? wm_min2[i*DEC_MSG_W+:DEC_MSG_W]
              : wm_min1[i*DEC_MSG_W+:DEC_MSG_W];
          post = sign ? q - {{(PW - DEC_MSG_W) {1'b0}}, mag} : q + {{(PW - DEC_MSG_W) {1'b0}}, mag};
          w2_post[(lane*Z+i)*PW+:PW] <= post;
          w2_msign[lane*Z+i] <= sign;
          changed = changed | (post[PW-1] ^ q_rdata[(lane*Z+i)*QE_W+PW]);
        end
      end
      w2_changed <= changed;
      w2_slot    <= wj_slot;
      w2_row     <= wj_row;
      w2_iter    <= wj_iter;
      w2_group   <= w1_group;
      w2_unsat   <= wj_unsat;
    end
  end

  // ---------------------------------------------------------------------
  // W2: rotate back to column order

  always @(posedge clk) begin : p_w2
    integer lane;
    if (w2_valid) begin
      for (lane = 0; lane < DEC_P; lane = lane + 1) begin
        w3_post[lane*COLV_W+:COLV_W] <= rotate_up(
            w2_post[lane*COLV_W+:COLV_W], sched_shift(w2_row, {w2_group, lane[LANE_W-1:0]}));
      end
      w3_msign   <= w2_msign;
      w3_changed <= w2_changed;
      w3_slot    <= w2_slot;
      w3_row     <= w2_row;
      w3_iter    <= w2_iter;
      w3_group   <= w2_group;
      w3_unsat   <= w2_unsat;
    end
  end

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
        if (w3_valid && (w3_col[lane*6+:6] == col)) begin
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
