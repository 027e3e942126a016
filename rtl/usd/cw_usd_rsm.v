// Reassembly of the upstream deframer. Parser events run through a three-stage
// pipeline: S0 reads the port-ID state, S2 decides, and the RAM is written a
// cycle later from the first write-back register. The state of the fragment in
// flight stays in the working register in between. Reads at S0 miss the writes
// of the three events ahead, so S2 forwards from three write-back registers.
// Sweep visits and register reads take free S0 slots.
module cw_usd_rsm #(
    parameter PORT_COUNT = 4096,
    parameter ONU_COUNT = 128,
    parameter USR_CELLS = 65536,
    parameter PORT_AW = $clog2(PORT_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT),
    parameter CELL_W = $clog2(USR_CELLS)
) (
    clk,
    rst_n,
    init_clear,
    init_addr,
    rsm_enable,
    ev_hold,
    ev_valid,
    ev_kind,
    ev_port,
    ev_first,
    ev_last,
    ev_fin,
    ev_bad,
    ev_loss,
    ev_alloc,
    ev_len,
    ev_data,
    ev_onu,
    frame_tick,
    age_limit,
    onu_down,
    port_cfg_req,
    port_cfg_addr,
    port_cfg_ack,
    port_cfg_data,
    free_valid,
    free_cell,
    free_pop,
    free_mark,
    cell_take,
    cell_taken,
    cell_frame_start,
    cell_port,
    cellw_en,
    cellw_bank,
    cellw_addr,
    cellw_data,
    linkw_en,
    linkw_addr,
    linkw_data,
    egq_push,
    rsm_drop,
    egq_data
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_usd_defs.vh"

  localparam EGQ_W = 2 + CW_PORT_W + CW_FRAME_LEN_W + CELL_W;

  input wire clk;
  input wire rst_n;
  input wire init_clear;
  input wire [PORT_AW-1:0] init_addr;
  input wire rsm_enable;
  // parser events
  output reg ev_hold;
  input wire ev_valid;
  input wire [2:0] ev_kind;
  input wire [CW_PORT_W-1:0] ev_port;
  input wire ev_first;
  input wire ev_last;
  input wire ev_fin;
  input wire ev_bad;
  input wire [USD_LOSS_W-1:0] ev_loss;
  input wire [CW_ALLOC_W-1:0] ev_alloc;
  input wire [CW_FRAME_LEN_W-1:0] ev_len;
  input wire [63:0] ev_data;
  input wire [CW_ONU_W-1:0] ev_onu;
  // sweep
  input wire frame_tick;
  input wire [USD_AGE_W-1:0] age_limit;
  input wire [ONU_COUNT-1:0] onu_down;
  // register reads of the per-port-ID counters
  input wire port_cfg_req;
  input wire [PORT_AW-1:0] port_cfg_addr;
  output reg port_cfg_ack;
  output reg [4*USD_PCNT_W-1:0] port_cfg_data;
  // free cells
  input wire free_valid;
  input wire [CELL_W-1:0] free_cell;
  output reg free_pop;
  output wire [CELL_W:0] free_mark;
  output wire cell_take;
  output wire cell_frame_start;
  output wire [CW_PORT_W-1:0] cell_port;
  output wire [CELL_W-1:0] cell_taken;
  // cell buffer and link writes
  output reg cellw_en;
  output reg [1:0] cellw_bank;
  output reg [CELL_W:0] cellw_addr;
  output reg [63:0] cellw_data;
  output reg linkw_en;
  output reg [CELL_W-1:0] linkw_addr;
  output reg [CELL_W-1:0] linkw_data;
  // egress queue
  output reg egq_push;
  // pulse per frame dropped because the cell buffer is full
  output reg rsm_drop;
  output reg [EGQ_W-1:0] egq_data;


  // port-ID state, packed
  localparam PS_CNT_LO = 0;
  localparam PS_START_LO = PS_CNT_LO + 4 * USD_PCNT_W;
  localparam PS_ONU_LO = PS_START_LO + USD_FRAME_NUM_W;
  localparam PS_ALLOC_LO = PS_ONU_LO + CW_ONU_W;
  localparam PS_SNAP_LO = PS_ALLOC_LO + CW_ALLOC_W;
  localparam PS_LEN_LO = PS_SNAP_LO + USD_LOSS_W;
  localparam PS_TAIL_LO = PS_LEN_LO + CW_FRAME_LEN_W;
  localparam PS_HEAD_LO = PS_TAIL_LO + CELL_W;
  localparam PS_ERRORED = PS_HEAD_LO + CELL_W;
  localparam PS_DROPPING = PS_ERRORED + 1;
  localparam PS_OPEN = PS_DROPPING + 1;
  localparam PS_W = PS_OPEN + 1;
  localparam [CW_FRAME_LEN_W-1:0] FRAME_MAX = CW_FRAME_MAX_BYTES;
  localparam [CELL_W:0] CELLS_TOTAL = USR_CELLS[CELL_W:0];
  localparam CNT_OK = 0;
  localparam CNT_ERRORED = 1;
  localparam CNT_DROPPED = 2;
  localparam CNT_DISCARDED = 3;

  // S0: parser event or an injected sweep visit or register read
  reg [PORT_AW-1:0] sweep_port;
  reg [7:0] sweep_wait;
  reg read_pending;
  wire sweep_due = sweep_wait >= USD_SWEEP_GAP;
  wire inject_read = !ev_valid && read_pending && rsm_enable;
  wire inject_sweep = !ev_valid && !read_pending && sweep_due && rsm_enable;
  wire [             2:0] s0_kind = ev_valid ? ev_kind :
      (inject_read ? USD_EV_READ : (inject_sweep ? USD_EV_SWEEP : USD_EV_NONE));
  wire [   CW_PORT_W-1:0] s0_port = ev_valid ? ev_port :
      (inject_read ? {{(CW_PORT_W - PORT_AW) {1'b0}}, port_cfg_addr} :
      {{(CW_PORT_W - PORT_AW) {1'b0}}, sweep_port});
  wire s0_read = s0_kind == USD_EV_HDR || s0_kind == USD_EV_SWEEP || s0_kind == USD_EV_READ;

  // S1 and S2 event registers
  reg [2:0] s1_kind;
  reg [CW_PORT_W-1:0] s1_port;
  reg s1_first;
  reg s1_last;
  reg s1_fin;
  reg s1_bad;
  reg [USD_LOSS_W-1:0] s1_loss;
  reg [CW_ALLOC_W-1:0] s1_alloc;
  reg [CW_FRAME_LEN_W-1:0] s1_len;
  reg [63:0] s1_data;
  reg [CW_ONU_W-1:0] s1_onu;
  reg [2:0] s2_kind;
  reg [CW_PORT_W-1:0] s2_port;
  reg s2_first;
  reg s2_last;
  reg s2_fin;
  reg s2_bad;
  reg [USD_LOSS_W-1:0] s2_loss;
  reg [CW_ALLOC_W-1:0] s2_alloc;
  reg [CW_FRAME_LEN_W-1:0] s2_len;
  reg [63:0] s2_data;
  reg [CW_ONU_W-1:0] s2_onu;
  wire [PS_W-1:0] ram_rdata;
  reg [PS_W-1:0] s2_rd;
  reg s2_match_wb1;
  reg s2_match_wb2;
  reg s2_match_wb3;
  reg s2_match_work;

  // write-back registers
  reg wb1_valid;
  reg [CW_PORT_W-1:0] wb1_port;
  reg [PS_W-1:0] wb1_state;
  reg wb2_valid;
  reg [CW_PORT_W-1:0] wb2_port;
  reg [PS_W-1:0] wb2_state;
  reg wb3_valid;
  reg [PS_W-1:0] wb3_state;

  // working register
  reg work_active;
  reg [CW_PORT_W-1:0] work_port;
  reg work_store;
  reg work_last;
  reg [CW_FRAME_LEN_W-1:0] work_end;
  reg [PS_W-1:0] work_state;

  // S2 decision
  reg [PS_W-1:0] fwd_state;
  reg [PS_W-1:0] st;
  reg work_active_n;
  reg work_store_n;
  reg work_last_n;
  reg [CW_FRAME_LEN_W-1:0] work_end_n;
  reg wr_en;
  reg push_n;
  reg push_final_n;
  reg drop_n;
  reg cellw_en_n;
  reg [CELL_W-1:0] cell_n;
  reg linkw_en_n;
  reg read_done;
  reg take_mark;
  reg finish;
  reg [USD_FRAME_NUM_W-1:0] age_now;
  reg [CELL_W:0] mark;

  // egress queue write stage
  reg push_s3;
  reg push_final_s3;
  reg push_discard_s3;
  reg [CW_FRAME_LEN_W-1:0] push_len_s3;
  reg [CELL_W-1:0] push_head_s3;

  wire cell_avail = free_valid || mark != CELLS_TOTAL;
  wire [CELL_W-1:0] new_cell = free_valid ? free_cell : mark[CELL_W-1:0];
  wire work_hit = work_active && s2_match_work;
  reg fwd_aged;
  wire st_aged = age_limit != {USD_AGE_W{1'b0}} && fwd_aged;
  wire [CW_ONU_W-1:0] st_onu = fwd_state[PS_ONU_LO+:CW_ONU_W];
  wire st_down = {24'd0, st_onu} < ONU_COUNT && onu_down[st_onu[ONU_AW-1:0]];

  assign free_mark = mark;
  assign cell_take = free_pop || take_mark;
  assign cell_taken = new_cell;
  assign cell_frame_start = work_state[PS_LEN_LO+:CW_FRAME_LEN_W] == {CW_FRAME_LEN_W{1'b0}};
  assign cell_port = s2_port;

  // counter field update
  function [PS_W-1:0] bump;
    input [PS_W-1:0] state;
    input integer which;
    begin
      bump = state;
      bump[PS_CNT_LO+which*USD_PCNT_W+:USD_PCNT_W] =
          state[PS_CNT_LO+which*USD_PCNT_W+:USD_PCNT_W] + 1'b1;
    end
  endfunction

  function [EGQ_W-1:0] egress_entry;
    input discard;
    input errored;
    input [CW_PORT_W-1:0] port;
    input [CW_FRAME_LEN_W-1:0] length;
    input [CELL_W-1:0] head;
    begin
      egress_entry = {discard, errored, port, length, head};
    end
  endfunction

  // More syncs than the limit since the first fragment mean the frame has
  // been open longer than the limit, while as many as the limit may take
  // less. Frame numbers wrap at 256, far beyond the longest sweep round.
  function older_than_limit;
    input [USD_FRAME_NUM_W-1:0] start;
    input [USD_FRAME_NUM_W-1:0] frame_now;
    input [USD_AGE_W-1:0] limit;
    reg [USD_FRAME_NUM_W-1:0] age;
    begin
      age = frame_now - start;
      older_than_limit = age > {{(USD_FRAME_NUM_W - USD_AGE_W) {1'b0}}, limit};
    end
  endfunction

  // forwarding: the newest write wins
  // The age is compared on every source before the pick, which keeps the
  // subtraction off the path from the write-back compares.
  always @(*) begin
    fwd_state = s2_rd;
    fwd_aged  = older_than_limit(s2_rd[PS_START_LO+:USD_FRAME_NUM_W], age_now, age_limit);
    if (wb3_valid && s2_match_wb3) begin
      fwd_state = wb3_state;
      fwd_aged  = older_than_limit(wb3_state[PS_START_LO+:USD_FRAME_NUM_W], age_now, age_limit);
    end
    if (wb2_valid && s2_match_wb2) begin
      fwd_state = wb2_state;
      fwd_aged  = older_than_limit(wb2_state[PS_START_LO+:USD_FRAME_NUM_W], age_now, age_limit);
    end
    if (wb1_valid && s2_match_wb1) begin
      fwd_state = wb1_state;
      fwd_aged  = older_than_limit(wb1_state[PS_START_LO+:USD_FRAME_NUM_W], age_now, age_limit);
    end
  end

  always @(*) begin
    st = work_state;
    work_active_n = work_active;
    work_store_n = work_store;
    work_last_n = work_last;
    work_end_n = work_end;
    wr_en = 1'b0;
    push_n = 1'b0;
    push_final_n = 1'b0;
    drop_n = 1'b0;
    cellw_en_n = 1'b0;
    cell_n = new_cell;
    linkw_en_n = 1'b0;
    free_pop = 1'b0;
    take_mark = 1'b0;
    read_done = 1'b0;
    finish = 1'b0;

    case (s2_kind)
      USD_EV_HDR: begin
        st = fwd_state;
        work_active_n = 1'b1;
        work_last_n = s2_last;
        if (s2_first) begin
          // a new first fragment closes an open frame as errored
          if (st[PS_OPEN]) begin
            if (st[PS_LEN_LO+:CW_FRAME_LEN_W] != {CW_FRAME_LEN_W{1'b0}}) begin
              push_n = 1'b1;
              st = bump(st, CNT_ERRORED);
            end else begin
              st = bump(st, CNT_DISCARDED);
            end
          end
          st[PS_OPEN] = 1'b1;
          st[PS_DROPPING] = 1'b0;
          st[PS_ERRORED] = s2_bad;
          st[PS_LEN_LO+:CW_FRAME_LEN_W] = {CW_FRAME_LEN_W{1'b0}};
          st[PS_SNAP_LO+:USD_LOSS_W] = s2_loss;
          st[PS_ALLOC_LO+:CW_ALLOC_W] = s2_alloc;
          st[PS_ONU_LO+:CW_ONU_W] = s2_onu;
          st[PS_START_LO+:USD_FRAME_NUM_W] = age_now;
          work_store_n = 1'b1;
        end else if (st[PS_OPEN] && {1'b0, st[PS_LEN_LO+:CW_FRAME_LEN_W]} + {1'b0, s2_len} >
                     {1'b0, FRAME_MAX}) begin
          // Too long: close what we have and discard the fragment. The sum has a
          // carry bit because two lengths of up to 9,600 can pass 16,383.
          if (st[PS_LEN_LO+:CW_FRAME_LEN_W] != {CW_FRAME_LEN_W{1'b0}}) begin
            push_n = 1'b1;
            st = bump(st, CNT_ERRORED);
          end
          st[PS_OPEN] = 1'b0;
          st = bump(st, CNT_DISCARDED);
          work_store_n = 1'b0;
        end else if (st[PS_OPEN]) begin
          st[PS_ERRORED] = st[PS_ERRORED] || s2_bad;
          work_store_n   = 1'b1;
        end else begin
          // no open frame: the fragment is discarded and counted
          if (!st[PS_DROPPING]) begin
            st = bump(st, CNT_DISCARDED);
          end
          work_store_n = 1'b0;
        end
        work_end_n = st[PS_LEN_LO+:CW_FRAME_LEN_W] + s2_len;
        finish = s2_fin;
      end

      USD_EV_DATA: begin
        if (work_store && st[PS_OPEN]) begin
          if (st[PS_LEN_LO+:6] == 6'd0 && !cell_avail) begin
            // buffer full: the frame is dropped and counted
            if (st[PS_LEN_LO+:CW_FRAME_LEN_W] != {CW_FRAME_LEN_W{1'b0}}) begin
              push_n = 1'b1;
            end
            st = bump(st, CNT_DROPPED);
            drop_n = 1'b1;
            st[PS_OPEN] = 1'b0;
            st[PS_DROPPING] = 1'b1;
            work_store_n = 1'b0;
          end else begin
            if (st[PS_LEN_LO+:6] == 6'd0) begin
              free_pop   = free_valid;
              take_mark  = !free_valid;
              linkw_en_n = st[PS_LEN_LO+:CW_FRAME_LEN_W] != {CW_FRAME_LEN_W{1'b0}};
              if (st[PS_LEN_LO+:CW_FRAME_LEN_W] == {CW_FRAME_LEN_W{1'b0}}) begin
                st[PS_HEAD_LO+:CELL_W] = new_cell;
              end
              st[PS_TAIL_LO+:CELL_W] = new_cell;
            end else begin
              cell_n = st[PS_TAIL_LO+:CELL_W];
            end
            cellw_en_n = 1'b1;
            st[PS_LEN_LO+:CW_FRAME_LEN_W] = st[PS_LEN_LO+:CW_FRAME_LEN_W] + 14'd8;
            st[PS_ERRORED] = st[PS_ERRORED] || s2_bad;
          end
        end
        finish = s2_fin;
      end

      USD_EV_CUT: begin
        st[PS_ERRORED] = 1'b1;
        finish = 1'b1;
      end

      USD_EV_SWEEP: begin
        // the port of the fragment in flight is left for the next round
        if (!work_hit) begin
          st = fwd_state;
          if ((st[PS_OPEN] || st[PS_DROPPING]) && (st_aged || st_down)) begin
            if (st[PS_OPEN] && st[PS_LEN_LO+:CW_FRAME_LEN_W] != {CW_FRAME_LEN_W{1'b0}}) begin
              push_n = 1'b1;
              st = bump(st, CNT_ERRORED);
            end else if (st[PS_OPEN]) begin
              st = bump(st, CNT_DISCARDED);
            end
            st[PS_OPEN] = 1'b0;
            st[PS_DROPPING] = 1'b0;
            wr_en = 1'b1;
          end
        end
      end

      USD_EV_READ: begin
        read_done = 1'b1;
      end

      default: begin
      end
    endcase

    // end of a fragment: complete the frame if it was the last
    if (finish) begin
      if (work_store_n && st[PS_OPEN] && s2_kind != USD_EV_CUT) begin
        st[PS_LEN_LO+:CW_FRAME_LEN_W] = work_end_n;
      end
      if (work_last_n && st[PS_OPEN]) begin
        st[PS_ERRORED] = st[PS_ERRORED] || s2_loss != st[PS_SNAP_LO+:USD_LOSS_W] ||
            s2_alloc != st[PS_ALLOC_LO+:CW_ALLOC_W];
        if (st[PS_LEN_LO+:CW_FRAME_LEN_W] != {CW_FRAME_LEN_W{1'b0}}) begin
          push_n = 1'b1;
          push_final_n = 1'b1;
          // A fixed counter in each branch lets both increments run beside
          // the loss and allocation compares instead of after them.
          if (st[PS_ERRORED]) begin
            st = bump(st, CNT_ERRORED);
          end else begin
            st = bump(st, CNT_OK);
          end
        end else begin
          st = bump(st, CNT_DISCARDED);
        end
        st[PS_OPEN] = 1'b0;
      end else if (work_last_n) begin
        st[PS_DROPPING] = 1'b0;
      end
      wr_en = 1'b1;
      work_active_n = 1'b0;
    end
  end

  // S0 to S2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_kind <= USD_EV_NONE;
      s1_port <= {CW_PORT_W{1'b0}};
      s1_first <= 1'b0;
      s1_last <= 1'b0;
      s1_fin <= 1'b0;
      s1_bad <= 1'b0;
      s1_loss <= {USD_LOSS_W{1'b0}};
      s1_alloc <= {CW_ALLOC_W{1'b0}};
      s1_len <= {CW_FRAME_LEN_W{1'b0}};
      s1_data <= 64'd0;
      s1_onu <= {CW_ONU_W{1'b0}};
      s2_kind <= USD_EV_NONE;
      s2_port <= {CW_PORT_W{1'b0}};
      s2_first <= 1'b0;
      s2_last <= 1'b0;
      s2_fin <= 1'b0;
      s2_bad <= 1'b0;
      s2_loss <= {USD_LOSS_W{1'b0}};
      s2_alloc <= {CW_ALLOC_W{1'b0}};
      s2_len <= {CW_FRAME_LEN_W{1'b0}};
      s2_data <= 64'd0;
      s2_onu <= {CW_ONU_W{1'b0}};
      s2_rd <= {PS_W{1'b0}};
      s2_match_wb1 <= 1'b0;
      s2_match_wb2 <= 1'b0;
      s2_match_wb3 <= 1'b0;
      s2_match_work <= 1'b0;
    end else begin
      s1_kind <= s0_kind;
      s1_port <= s0_port;
      s1_first <= ev_first;
      s1_last <= ev_last;
      s1_fin <= ev_fin;
      s1_bad <= ev_bad;
      s1_loss <= ev_loss;
      s1_alloc <= ev_alloc;
      s1_len <= ev_len;
      s1_data <= ev_data;
      s1_onu <= ev_onu;
      s2_kind <= s1_kind;
      s2_port <= s1_port;
      s2_first <= s1_first;
      s2_last <= s1_last;
      s2_fin <= s1_fin;
      s2_bad <= s1_bad;
      s2_loss <= s1_loss;
      s2_alloc <= s1_alloc;
      s2_len <= s1_len;
      s2_data <= s1_data;
      s2_onu <= s1_onu;
      s2_rd <= ram_rdata;
      // Port matches for S2 are compared a cycle early, against the ports that
      // the write-back and working registers will hold, to keep the compare off
      // the decision path.
      s2_match_wb1 <= s1_port == s2_port;
      s2_match_wb2 <= s1_port == wb1_port;
      s2_match_wb3 <= s1_port == wb2_port;
      s2_match_work <= s1_port == ((s2_kind == USD_EV_HDR) ? s2_port : work_port);
    end
  end

  // write-back, working register and S3 outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb1_valid <= 1'b0;
      wb1_port <= {CW_PORT_W{1'b0}};
      wb1_state <= {PS_W{1'b0}};
      wb2_valid <= 1'b0;
      wb2_port <= {CW_PORT_W{1'b0}};
      wb2_state <= {PS_W{1'b0}};
      wb3_valid <= 1'b0;
      wb3_state <= {PS_W{1'b0}};
      work_active <= 1'b0;
      work_port <= {CW_PORT_W{1'b0}};
      work_store <= 1'b0;
      work_last <= 1'b0;
      work_end <= {CW_FRAME_LEN_W{1'b0}};
      work_state <= {PS_W{1'b0}};
      mark <= {(CELL_W + 1) {1'b0}};
      cellw_en <= 1'b0;
      cellw_bank <= 2'd0;
      cellw_addr <= {(CELL_W + 1) {1'b0}};
      cellw_data <= 64'd0;
      linkw_en <= 1'b0;
      linkw_addr <= {CELL_W{1'b0}};
      linkw_data <= {CELL_W{1'b0}};
      push_s3 <= 1'b0;
      push_final_s3 <= 1'b0;
      push_discard_s3 <= 1'b0;
      push_len_s3 <= {CW_FRAME_LEN_W{1'b0}};
      push_head_s3 <= {CELL_W{1'b0}};
      egq_push <= 1'b0;
      rsm_drop <= 1'b0;
      egq_data <= {EGQ_W{1'b0}};
      port_cfg_ack <= 1'b0;
      port_cfg_data <= {(4 * USD_PCNT_W) {1'b0}};
    end else begin
      wb1_valid <= wr_en;
      wb1_port <= s2_port;
      wb1_state <= st;
      wb2_valid <= wb1_valid;
      wb2_port <= wb1_port;
      wb2_state <= wb1_state;
      wb3_valid <= wb2_valid;
      wb3_state <= wb2_state;
      work_active <= work_active_n;
      if (s2_kind == USD_EV_HDR) begin
        work_port <= s2_port;
      end
      work_store <= work_store_n;
      work_last  <= work_last_n;
      work_end   <= work_end_n;
      if (s2_kind == USD_EV_HDR || s2_kind == USD_EV_DATA || s2_kind == USD_EV_CUT) begin
        work_state <= st;
      end
      if (take_mark) begin
        mark <= mark + 1'b1;
      end
      cellw_en <= cellw_en_n;
      cellw_bank <= work_state[PS_LEN_LO+3+:2];
      cellw_addr <= {cell_n, work_state[PS_LEN_LO+5]};
      cellw_data <= s2_data;
      linkw_en <= linkw_en_n;
      linkw_addr <= work_state[PS_TAIL_LO+:CELL_W];
      linkw_data <= new_cell;
      rsm_drop <= drop_n;

      // Egress queue entries are written a cycle late, from registers, to keep
      // the forwarding select off the entry path. A frame that completes takes
      // its entry from wb1_state, any other from the state it was read with.
      push_s3 <= push_n;
      push_final_s3 <= push_final_n;
      push_discard_s3 <= s2_kind == USD_EV_DATA;
      push_len_s3 <= s2_kind == USD_EV_DATA ? work_state[PS_LEN_LO+:CW_FRAME_LEN_W] :
          fwd_state[PS_LEN_LO+:CW_FRAME_LEN_W];
      push_head_s3 <= s2_kind == USD_EV_DATA ? work_state[PS_HEAD_LO+:CELL_W] :
          fwd_state[PS_HEAD_LO+:CELL_W];
      egq_push <= push_s3;
      egq_data <= push_final_s3 ? egress_entry(
          1'b0,
          wb1_state[PS_ERRORED],
          wb1_port,
          wb1_state[PS_LEN_LO+:CW_FRAME_LEN_W],
          wb1_state[PS_HEAD_LO+:CELL_W]
      ) : egress_entry(
          push_discard_s3, 1'b1, wb1_port, push_len_s3, push_head_s3
      );
      port_cfg_ack <= read_done;
      if (read_done) begin
        port_cfg_data <= work_hit ? work_state[PS_CNT_LO+:4*USD_PCNT_W] :
            fwd_state[PS_CNT_LO+:4*USD_PCNT_W];
      end
    end
  end

  // sweep, injection and frame age
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_port <= {PORT_AW{1'b0}};
      sweep_wait <= 8'd0;
      read_pending <= 1'b0;
      ev_hold <= 1'b0;
      age_now <= {USD_FRAME_NUM_W{1'b0}};
    end else begin
      if (frame_tick) begin
        age_now <= age_now + 1'b1;
      end
      if (inject_sweep) begin
        sweep_port <= sweep_port + 1'b1;
        sweep_wait <= 8'd0;
      end else if (sweep_wait != 8'hff) begin
        sweep_wait <= sweep_wait + 1'b1;
      end
      if (inject_read) begin
        read_pending <= 1'b0;
      end else if (port_cfg_req && !port_cfg_ack && !read_done && s1_kind != USD_EV_READ &&
                   s2_kind != USD_EV_READ) begin
        read_pending <= 1'b1;
      end
      // hold the parser for one cycle so that a starved visit or a read gets a slot
      ev_hold <= !ev_hold && rsm_enable &&
          ((read_pending && !inject_read) || (sweep_wait >= USD_SWEEP_FORCE && !inject_sweep));
    end
  end

  // port-ID state RAM, written from a register to keep the decision off its pins
  cw_ram_1r1w #(
      .WIDTH(PS_W),
      .DEPTH(PORT_COUNT)
  ) u_state_ram (
      .clk      (clk),
      .ram_read (s0_read),
      .ram_raddr(s0_port[PORT_AW-1:0]),
      .ram_rdata(ram_rdata),
      .ram_write(wb1_valid || init_clear),
      .ram_waddr(init_clear ? init_addr : wb1_port[PORT_AW-1:0]),
      .ram_wdata(init_clear ? {PS_W{1'b0}} : wb1_state)
  );

endmodule
