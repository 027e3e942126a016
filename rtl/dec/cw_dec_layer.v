// Read and write phases of one layer for one group of DEC_P circulants per
// cycle. Each lane takes its circulant from its own posterior bank, rotates it
// into check order and takes the old message off, and min1, min2, index and
// parities are folded over the row. The row's new message then goes back onto
// the Q values kept in a small fifo, and the results leave rotated back to
// column order for the lane's own bank. A read that meets the write-back of
// its column in the read stage takes the value being written.
module cw_dec_layer #(
    parameter DEC_P = 8
) (
    clk,
    rst_n,
    issue,
    issue_slot,
    issue_row,
    issue_iter,
    issue_group,
    post_rdata0,
    post_rdata1,
    sign_rdata,
    squash_slot,
    w3_valid,
    w3_write,
    w3_slot,
    w3_row,
    w3_iter,
    w3_group,
    w3_unsat,
    w3_changed,
    w3_post,
    w3_msign
);

  `include "cw_ldpc_table.vh"
  `include "cw_dec_params.vh"
  `include "cw_dec_banks.vh"

  localparam Z = LDPC_Z;
  localparam GROUPS = LDPC_ROW_WEIGHT / DEC_P;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam LANE_W = (DEC_P > 1) ? $clog2(DEC_P) : 1;
  localparam PW = DEC_POST_W;
  localparam COLV_W = Z * PW;
  localparam QE_W = PW + 1;
  localparam QD = 4 * GROUPS;
  localparam QPTR_W = $clog2(QD);
  localparam integer GROUP_LAST_INT = GROUPS - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_INT[GROUP_W-1:0];
  `include "cw_dec_select.vh"
  `include "cw_dec_sched.vh"

  input wire clk;
  input wire rst_n;
  input wire issue;
  input wire issue_slot;
  input wire [2:0] issue_row;
  input wire [DEC_ITER_W-1:0] issue_iter;
  input wire [GROUP_W-1:0] issue_group;
  input wire [DEC_P*COLV_W-1:0] post_rdata0;
  input wire [DEC_P*COLV_W-1:0] post_rdata1;
  input wire [DEC_P*Z-1:0] sign_rdata;
  input wire [1:0] squash_slot;
  output reg w3_valid;
  output wire w3_write;
  output reg w3_slot;
  output reg [2:0] w3_row;
  output reg [DEC_ITER_W-1:0] w3_iter;
  output reg [GROUP_W-1:0] w3_group;
  output reg w3_unsat;
  output reg w3_changed;
  output reg [DEC_P*COLV_W-1:0] w3_post;
  output reg [DEC_P*Z-1:0] w3_msign;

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

  // Alpha 0.75 on magnitudes clamped to 41. Adding 1 before the shift rounds
  // 0.5 down; rounding it up makes the fixed-point decoder take about half an
  // iteration more than the reference on soft samples.
  // The sum of 3 x 41 + 1 stays under 128, so the top bit and the two
  // rounding bits of the triple never reach the result.
  /* verilator lint_off UNUSEDSIGNAL */
  function [DEC_MSG_W-1:0] normalize;
    input [DEC_MAG_W-1:0] mag;
    reg [DEC_MAG_W+1:0] triple;
    begin
      triple = {2'b00, mag} + {1'b0, mag, 1'b0} + 8'd1;
      normalize = triple[DEC_MAG_W:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // read pipeline
  reg                          s1_valid;
  reg                          s1_slot;
  reg  [                  2:0] s1_row;
  reg  [       DEC_ITER_W-1:0] s1_iter;
  reg  [          GROUP_W-1:0] s1_group;
  reg  [    DEC_P*PLACE_W-1:0] s1_place;
  reg  [            DEC_P-1:0] w1_lane_changed;
  reg                          w1_valid;
  reg  [          GROUP_W-1:0] w1_group;
  reg  [     DEC_P*COLV_W-1:0] w1_post;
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

  // Q fifo between the read and write phases
  reg  [           QPTR_W-1:0] q_wr_ptr;
  reg  [           QPTR_W-1:0] q_rd_ptr;
  wire [     DEC_P*Z*QE_W-1:0] q_rdata;
  reg  [     DEC_P*Z*QE_W-1:0] q_wdata;

  wire [     Z*DEC_CMSG_W-1:0] cmsg_rdata;
  reg  [     Z*DEC_CMSG_W-1:0] cmsg_wdata;
  wire                         q_read;
  reg  [          DEC_P*Z-1:0] w1_msign;
  reg                          w1_changed;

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
      s1_slot  <= issue_slot;
      s1_row   <= issue_row;
      s1_iter  <= issue_iter;
      s1_group <= issue_group;
    end
  end

  always @(*) begin : p_s1_place
    integer lane;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      s1_place[lane*PLACE_W+:PLACE_W] = sched_place(s1_row, {s1_group, lane[LANE_W-1:0]});
    end
  end

  // A column written back in this cycle is taken from the write stage,
  // because the bank still returns the old word.
  reg [DEC_P-1:0] forward;

  always @(*) begin : p_forward
    integer lane;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      forward[lane] = w3_write && (w3_slot == s1_slot) &&
          (sched_place(w3_row, {w3_group, lane[LANE_W-1:0]}) == s1_place[lane*PLACE_W+:PLACE_W]);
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
        value = forward[lane] ? w3_post[lane*COLV_W+:COLV_W]
            : s1_slot ? post_rdata1[lane*COLV_W+:COLV_W] : post_rdata0[lane*COLV_W+:COLV_W];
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
  // R3: min1, min2 and index over the group's lanes, folded into the row

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r5_valid <= 1'b0;
    end else begin
      r5_valid <= s3_valid && (s3_group == GROUP_LAST);
    end
  end

  // The lanes are merged as a tree, log2(P) levels deep. Ties keep the lower
  // lane, so the index is the first circulant with the smallest magnitude.
  always @(posedge clk) begin : p_r3
    integer lane;
    integer step;
    integer i;
    reg [DEC_P*DEC_MAG_W-1:0] t1;
    reg [DEC_P*DEC_MAG_W-1:0] t2;
    reg [DEC_P*LANE_W-1:0] tix;
    reg [DEC_MAG_W-1:0] m1;
    reg [DEC_MAG_W-1:0] m2;
    reg [DEC_MAG_W-1:0] b1;
    reg [DEC_MAG_W-1:0] b2;
    reg [DEC_IDX_W-1:0] idx;
    reg qpar;
    reg ppar;
    reg [DEC_MAG_W-1:0] a1;
    reg [DEC_MAG_W-1:0] a2;
    if (s3_valid) begin
      for (i = 0; i < Z; i = i + 1) begin
        qpar = 1'b0;
        ppar = 1'b0;
        for (lane = 0; lane < DEC_P; lane = lane + 1) begin
          t1[lane*DEC_MAG_W+:DEC_MAG_W] = s3_mag[(lane*Z+i)*DEC_MAG_W+:DEC_MAG_W];
          t2[lane*DEC_MAG_W+:DEC_MAG_W] = {DEC_MAG_W{1'b1}};
          tix[lane*LANE_W+:LANE_W] = lane[LANE_W-1:0];
          qpar = qpar ^ s3_qsign[lane*Z+i];
          ppar = ppar ^ s3_psign[lane*Z+i];
        end
        for (step = 1; step < DEC_P; step = step * 2) begin
          for (lane = 0; lane + step < DEC_P; lane = lane + 2 * step) begin
            m1 = t1[lane*DEC_MAG_W+:DEC_MAG_W];
            m2 = t2[lane*DEC_MAG_W+:DEC_MAG_W];
            b1 = t1[(lane+step)*DEC_MAG_W+:DEC_MAG_W];
            b2 = t2[(lane+step)*DEC_MAG_W+:DEC_MAG_W];
            if (b1 < m1) begin
              t1[lane*DEC_MAG_W+:DEC_MAG_W] = b1;
              t2[lane*DEC_MAG_W+:DEC_MAG_W] = (m1 < b2) ? m1 : b2;
              tix[lane*LANE_W+:LANE_W] = tix[(lane+step)*LANE_W+:LANE_W];
            end else begin
              t2[lane*DEC_MAG_W+:DEC_MAG_W] = (b1 < m2) ? b1 : m2;
            end
          end
        end
        m1  = t1[DEC_MAG_W-1:0];
        m2  = t2[DEC_MAG_W-1:0];
        idx = {s3_group, tix[LANE_W-1:0]};
        a1  = acc_min1[i*DEC_MAG_W+:DEC_MAG_W];
        a2  = acc_min2[i*DEC_MAG_W+:DEC_MAG_W];
        if (s3_group == {GROUP_W{1'b0}}) begin
          acc_min1[i*DEC_MAG_W+:DEC_MAG_W] <= m1;
          acc_min2[i*DEC_MAG_W+:DEC_MAG_W] <= m2;
          acc_idx[i*DEC_IDX_W+:DEC_IDX_W]  <= idx;
          acc_qpar[i]                      <= qpar;
          acc_ppar[i]                      <= ppar;
        end else begin
          if (m1 < a1) begin
            acc_min1[i*DEC_MAG_W+:DEC_MAG_W] <= m1;
            acc_min2[i*DEC_MAG_W+:DEC_MAG_W] <= (a1 < m2) ? a1 : m2;
            acc_idx[i*DEC_IDX_W+:DEC_IDX_W]  <= idx;
          end else begin
            acc_min2[i*DEC_MAG_W+:DEC_MAG_W] <= (m1 < a2) ? m1 : a2;
          end
          acc_qpar[i] <= acc_qpar[i] ^ qpar;
          acc_ppar[i] <= acc_ppar[i] ^ ppar;
        end
      end
    end
    if (s3_valid && (s3_group == GROUP_LAST)) begin
      r5_slot <= s3_slot;
      r5_row  <= s3_row;
      r5_iter <= s3_iter;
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

  cw_dec_ram #(
      .WIDTH(Z * DEC_CMSG_W),
      .DEPTH(16)
  ) u_cmsg (
      .clk      (clk),
      .ram_read (issue && (issue_group == {GROUP_W{1'b0}})),
      .ram_raddr({issue_slot, issue_row}),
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

  assign q_read = r5_valid || (wseq_left != {GROUP_W{1'b0}});

  cw_dec_ram #(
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
  // W1: new message and posterior, rotated back to column order

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w3_valid <= 1'b0;
    end else begin
      w3_valid <= w1_valid;
    end
  end

  assign w3_write = w3_valid && !squash_slot[w3_slot];

  always @(*) begin : p_w1
    integer lane;
    integer i;
    reg [4:0] k;
    reg [DEC_MSG_W-1:0] mag;
    reg [PW-1:0] q;
    reg [COLV_W-1:0] post;
    reg sign;
    w1_changed = 1'b0;
    for (lane = 0; lane < DEC_P; lane = lane + 1) begin
      w1_lane_changed[lane] = 1'b0;
      k = {w1_group, lane[LANE_W-1:0]};
      for (i = 0; i < Z; i = i + 1) begin
        q = q_rdata[(lane*Z+i)*QE_W+:PW];
        sign = q[PW-1] ^ wm_qpar[i];
        mag = (k == wm_idx[i*DEC_IDX_W+:DEC_IDX_W]) ? wm_min2[i*DEC_MSG_W+:DEC_MSG_W]
            : wm_min1[i*DEC_MSG_W+:DEC_MSG_W];
        post[i*PW+:PW] = sign ? q - {{(PW - DEC_MSG_W) {1'b0}}, mag}
            : q + {{(PW - DEC_MSG_W) {1'b0}}, mag};
        w1_msign[lane*Z+i] = sign;
        w1_lane_changed[lane] = w1_lane_changed[lane] | (post[i*PW+PW-1] ^ q_rdata[(lane*Z+i)*QE_W+PW]);
      end
      w1_post[lane*COLV_W+:COLV_W] = rotate_up(post, sched_shift(wj_row, k));
      w1_changed = w1_changed | w1_lane_changed[lane];
    end
  end

  always @(posedge clk) begin
    if (w1_valid) begin
      w3_post    <= w1_post;
      w3_msign   <= w1_msign;
      w3_changed <= w1_changed;
      w3_slot    <= wj_slot;
      w3_row     <= wj_row;
      w3_iter    <= wj_iter;
      w3_group   <= w1_group;
      w3_unsat   <= wj_unsat;
    end
  end

endmodule
