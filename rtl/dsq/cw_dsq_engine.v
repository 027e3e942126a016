// Queue manager scheduler and queue tables. Work runs in rounds of four
// cycles: each round can link one finished frame into its queue (read in
// phase 2, register in phase 3, write in phase 0) and take one scheduling
// decision (read in phases 0 to 2, write in phase 3). Decisions pick the head ONU of the ONU
// ring, its highest backlogged class, and the head port ID of that class
// ring, then send that port ID's head frame and charge both deficits.
module cw_dsq_engine #(
    parameter PORT_COUNT = 4096,
    parameter ONU_COUNT = 128,
    parameter CELLS = 8192,
    parameter PORT_IDX_W = $clog2(PORT_COUNT),
    parameter ONU_IDX_W = $clog2(ONU_COUNT),
    parameter CELL_W = $clog2(CELLS),
    parameter ENQ_W = PORT_IDX_W + CELL_W + 14 + ONU_IDX_W + 2,
    parameter CMD_W = CELL_W + 14 + PORT_IDX_W + ONU_IDX_W + 1
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [           1:0] phase,
    input wire                  init_busy,
    input wire [PORT_IDX_W-1:0] init_index,
    input wire                  init_done,
    input wire                  hold,

    // finished frames from ingress
    input  wire             enq_valid,
    output wire             enq_ready,
    input  wire [ENQ_W-1:0] enq_data,

    // queue byte counts for admission
    input  wire                  in_lookup_read,
    input  wire [PORT_IDX_W-1:0] in_lookup_port,
    output wire [          19:0] in_lookup_bytes,

    // quantum lookups
    output wire                  sv_read,
    output wire [PORT_IDX_W-1:0] sv_port,
    input  wire [          19:0] sv_quantum,
    input  wire                  sv_crypt,
    output wire                  oq_read,
    output wire [ ONU_IDX_W-1:0] oq_onu,
    input  wire [          19:0] oq_quantum,

    // frames to send
    input  wire             cmd_room,
    output wire             cmd_push,
    output wire [CMD_W-1:0] cmd_data
);

  `include "cw_dsq_defs.vh"

  localparam RING_W = ONU_IDX_W + DSQ_CLASS_W;
  localparam RING_COUNT = ONU_COUNT * DSQ_CLASS_COUNT;
  localparam QT_W = CELL_W + DSQ_LEN_W + CELL_W + DSQ_BYTES_W;
  localparam FR_W = CELL_W + DSQ_LEN_W;
  localparam CR_W = 2 * PORT_IDX_W;
  localparam signed [DSQ_DEF_W-1:0] DEF_FLOOR = DSQ_DEF_FLOOR;
  localparam [DSQ_DEF_W-1:0] DEF_FLOOR_LOW = -DEF_FLOOR;

  wire phase_0 = (phase == 2'd0);
  wire phase_1 = (phase == 2'd1);
  wire phase_2 = (phase == 2'd2);
  wire phase_3 = (phase == 2'd3);

  // rings above the port level
  reg [DSQ_CLASS_COUNT-1:0] sch_mask[0:ONU_COUNT-1];
  reg [ONU_IDX_W-1:0] sch_onu_next[0:ONU_COUNT-1];
  reg [ONU_IDX_W-1:0] sch_onu_head;
  reg [ONU_IDX_W-1:0] sch_onu_tail;
  reg sch_onu_any;
  integer onu_index;

  // table ports
  wire qt_read;
  wire [PORT_IDX_W-1:0] qt_raddr;
  wire [QT_W-1:0] qt_rdata;
  wire qt_write;
  wire [PORT_IDX_W-1:0] qt_waddr;
  wire [QT_W-1:0] qt_wdata;
  wire cr_read;
  wire [RING_W-1:0] cr_raddr;
  wire [CR_W-1:0] cr_rdata;
  wire cr_write;
  wire [RING_W-1:0] cr_waddr;
  wire [CR_W-1:0] cr_wdata;
  wire nxt_write;
  wire [PORT_IDX_W-1:0] nxt_waddr;
  wire [PORT_IDX_W-1:0] nxt_wdata;
  wire [PORT_IDX_W-1:0] nxt_rdata;
  wire def_write;
  wire [PORT_IDX_W-1:0] def_waddr;
  wire [DSQ_DEF_W-1:0] def_wdata;
  wire [DSQ_DEF_W-1:0] def_rdata;
  wire onu_def_write;
  wire [ONU_IDX_W-1:0] onu_def_waddr;
  wire [DSQ_DEF_W-1:0] onu_def_wdata;
  wire [DSQ_DEF_W-1:0] onu_def_rdata;
  wire fr_write;
  wire [CELL_W-1:0] fr_waddr;
  wire [FR_W-1:0] fr_wdata;
  wire [FR_W-1:0] fr_rdata;

  // ---------------------------------------------------------------------
  // enqueue: read in phase 2, register the words in phase 3, link in phase 0

  wire [PORT_IDX_W-1:0] enq_port_e0;
  wire [CELL_W-1:0] enq_cell_e0;
  wire [DSQ_LEN_W-1:0] enq_len_e0;
  wire [ONU_IDX_W-1:0] enq_onu_e0;
  wire [DSQ_CLASS_W-1:0] enq_class_e0;
  wire enq_start_e0;

  reg enq_valid_e1;
  reg [PORT_IDX_W-1:0] enq_port_e1;
  reg [CELL_W-1:0] enq_cell_e1;
  reg [DSQ_LEN_W-1:0] enq_len_e1;
  reg [ONU_IDX_W-1:0] enq_onu_e1;
  reg [DSQ_CLASS_W-1:0] enq_class_e1;

  // The words read in phase 2 miss the decision's writes of phase 3, so
  // phase 3 takes those instead where they hit, and registers the result.
  // The link then works from registers alone.
  wire enq_qt_hit_e1;
  wire enq_cr_hit_e1;
  wire [RING_W-1:0] enq_ring_e1;
  wire [QT_W-1:0] enq_qt_e1;
  wire [CELL_W-1:0] enq_qt_head_e1;
  wire [DSQ_LEN_W-1:0] enq_qt_len_e1;
  wire [CELL_W-1:0] enq_qt_tail_e1;
  wire [DSQ_BYTES_W-1:0] enq_qt_bytes_e1;

  reg enq_valid_e2;
  reg [PORT_IDX_W-1:0] enq_port_e2;
  reg [CELL_W-1:0] enq_cell_e2;
  reg [DSQ_LEN_W-1:0] enq_len_e2;
  reg [ONU_IDX_W-1:0] enq_onu_e2;
  reg [DSQ_CLASS_W-1:0] enq_class_e2;
  reg [CELL_W-1:0] enq_qt_head_e2;
  reg [DSQ_LEN_W-1:0] enq_qt_len_e2;
  reg [CELL_W-1:0] enq_qt_tail_e2;
  reg [DSQ_BYTES_W-1:0] enq_bytes_e2;
  reg enq_empty_e2;
  reg [CR_W-1:0] enq_cr_e2;

  // enqueue ring writes of phase 0, forwarded to the decision read of that cycle
  reg enq_cr_wr_q;
  reg [RING_W-1:0] enq_cr_waddr_q;
  reg [CR_W-1:0] enq_cr_wdata_q;

  wire [RING_W-1:0] enq_ring_e2;
  wire enq_ring_busy_e2;
  wire enq_onu_idle_e2;
  wire [QT_W-1:0] enq_qt_new_e2;
  wire [CR_W-1:0] enq_cr_new_e2;
  wire enq_join_e2;

  assign {enq_port_e0, enq_cell_e0, enq_len_e0, enq_onu_e0, enq_class_e0} = enq_data;
  assign enq_start_e0 = phase_2 && enq_valid && init_done;
  assign enq_ready = enq_start_e0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_e1 <= 1'b0;
      enq_port_e1  <= {PORT_IDX_W{1'b0}};
      enq_cell_e1  <= {CELL_W{1'b0}};
      enq_len_e1   <= {DSQ_LEN_W{1'b0}};
      enq_onu_e1   <= {ONU_IDX_W{1'b0}};
      enq_class_e1 <= {DSQ_CLASS_W{1'b0}};
    end else begin
      enq_valid_e1 <= enq_start_e0;
      if (enq_start_e0) begin
        enq_port_e1  <= enq_port_e0;
        enq_cell_e1  <= enq_cell_e0;
        enq_len_e1   <= enq_len_e0;
        enq_onu_e1   <= enq_onu_e0;
        enq_class_e1 <= enq_class_e0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // decision: ring in phase 0, queue in phase 1, frame record in phase 2,
  // write back in phase 3

  wire dec_go_s0;
  // class 3 is chosen when no other bit is set, so its bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DSQ_CLASS_COUNT-1:0] dec_mask_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DSQ_CLASS_W-1:0] dec_class_s0;

  reg dec_valid_s1;
  reg [ONU_IDX_W-1:0] dec_onu_s1;
  reg [DSQ_CLASS_W-1:0] dec_class_s1;
  wire [CR_W-1:0] dec_cr_s1;

  reg dec_valid_s2;
  reg [ONU_IDX_W-1:0] dec_onu_s2;
  reg [DSQ_CLASS_W-1:0] dec_class_s2;
  reg [PORT_IDX_W-1:0] dec_port_s2;
  reg [PORT_IDX_W-1:0] dec_ring_tail_s2;
  reg [DSQ_DEF_W-1:0] dec_onu_def_s2;
  reg [DSQ_QUANTUM_W-1:0] dec_onu_quantum_s2;
  wire [CELL_W-1:0] dec_head_s2;
  wire [DSQ_LEN_W-1:0] dec_len_s2;
  wire [CELL_W-1:0] dec_tail_s2;
  wire [DSQ_BYTES_W-1:0] dec_bytes_s2;
  wire [DSQ_BYTES_W-1:0] dec_left_s2;
  wire signed [DSQ_DEF_W-1:0] dec_len_ext_s2;
  wire signed [DSQ_DEF_W-1:0] dec_port_def_s2;
  wire signed [DSQ_DEF_W-1:0] dec_port_sent_s2;
  wire signed [DSQ_DEF_W-1:0] dec_onu_def_ext_s2;
  wire signed [DSQ_DEF_W-1:0] dec_onu_sent_s2;

  reg dec_valid_s3;
  reg [ONU_IDX_W-1:0] dec_onu_s3;
  reg [DSQ_CLASS_W-1:0] dec_class_s3;
  reg [PORT_IDX_W-1:0] dec_port_s3;
  reg [PORT_IDX_W-1:0] dec_port_next_s3;
  reg [PORT_IDX_W-1:0] dec_ring_tail_s3;
  reg [CELL_W-1:0] dec_head_s3;
  reg [DSQ_LEN_W-1:0] dec_len_s3;
  reg [CELL_W-1:0] dec_tail_s3;
  reg [DSQ_BYTES_W-1:0] dec_left_s3;
  reg dec_empty_s3;
  reg dec_port_end_s3;
  reg [DSQ_DEF_W-1:0] dec_port_sent_s3;
  reg dec_port_floor_s3;
  reg [DSQ_QUANTUM_W-1:0] dec_port_quantum_s3;
  wire [DSQ_DEF_W-1:0] dec_port_rot_s3;
  reg dec_onu_end_s3;
  reg [DSQ_DEF_W-1:0] dec_onu_sent_s3;
  reg dec_onu_floor_s3;
  reg [DSQ_QUANTUM_W-1:0] dec_onu_quantum_s3;
  wire [DSQ_DEF_W-1:0] dec_onu_rot_s3;
  reg dec_crypt_s3;
  wire [CELL_W-1:0] dec_next_head_s3;
  wire [DSQ_LEN_W-1:0] dec_next_len_s3;
  wire dec_ring_alone_s3;
  wire dec_onu_empty_s3;
  wire [DSQ_CLASS_COUNT-1:0] dec_other_classes_s3;
  wire [QT_W-1:0] dec_qt_new_s3;
  wire dec_cr_write_s3;
  wire [CR_W-1:0] dec_cr_new_s3;
  wire [RING_W-1:0] dec_ring_s3;

  // s0: highest backlogged class of the head ONU, class 0 first
  assign dec_go_s0 = phase_0 && sch_onu_any && !hold && cmd_room && init_done;
  assign dec_mask_s0 = sch_mask[sch_onu_head];
  assign dec_class_s0 = dec_mask_s0[0] ? 2'd0 : dec_mask_s0[1] ? 2'd1 :
      dec_mask_s0[2] ? 2'd2 : 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s1 <= 1'b0;
      dec_onu_s1   <= {ONU_IDX_W{1'b0}};
      dec_class_s1 <= {DSQ_CLASS_W{1'b0}};
    end else begin
      dec_valid_s1 <= dec_go_s0;
      if (dec_go_s0) begin
        dec_onu_s1   <= sch_onu_head;
        dec_class_s1 <= dec_class_s0;
      end
    end
  end

  // s1: head port ID of the class ring
  assign dec_cr_s1 = (enq_cr_wr_q && enq_cr_waddr_q == {dec_onu_s1, dec_class_s1}) ?
      enq_cr_wdata_q : cr_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s2 <= 1'b0;
      dec_onu_s2 <= {ONU_IDX_W{1'b0}};
      dec_class_s2 <= {DSQ_CLASS_W{1'b0}};
      dec_port_s2 <= {PORT_IDX_W{1'b0}};
      dec_ring_tail_s2 <= {PORT_IDX_W{1'b0}};
      dec_onu_def_s2 <= {DSQ_DEF_W{1'b0}};
      dec_onu_quantum_s2 <= {DSQ_QUANTUM_W{1'b0}};
    end else begin
      dec_valid_s2 <= dec_valid_s1;
      if (dec_valid_s1) begin
        dec_onu_s2 <= dec_onu_s1;
        dec_class_s2 <= dec_class_s1;
        dec_port_s2 <= dec_cr_s1[CR_W-1-:PORT_IDX_W];
        dec_ring_tail_s2 <= dec_cr_s1[PORT_IDX_W-1:0];
        dec_onu_def_s2 <= onu_def_rdata;
        dec_onu_quantum_s2 <= oq_quantum;
      end
    end
  end

  // s2: charge the frame to both deficits
  assign {dec_head_s2, dec_len_s2, dec_tail_s2, dec_bytes_s2} = qt_rdata;
  assign dec_left_s2 = dec_bytes_s2 - {{(DSQ_BYTES_W - DSQ_LEN_W) {1'b0}}, dec_len_s2};
  assign dec_len_ext_s2 = {{(DSQ_DEF_W - DSQ_LEN_W) {1'b0}}, dec_len_s2};
  assign dec_port_def_s2 = def_rdata;
  assign dec_onu_def_ext_s2 = dec_onu_def_s2;
  assign dec_port_sent_s2 = dec_port_def_s2 - dec_len_ext_s2;
  assign dec_onu_sent_s2 = dec_onu_def_ext_s2 - dec_len_ext_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s3 <= 1'b0;
      dec_onu_s3 <= {ONU_IDX_W{1'b0}};
      dec_class_s3 <= {DSQ_CLASS_W{1'b0}};
      dec_port_s3 <= {PORT_IDX_W{1'b0}};
      dec_port_next_s3 <= {PORT_IDX_W{1'b0}};
      dec_ring_tail_s3 <= {PORT_IDX_W{1'b0}};
      dec_head_s3 <= {CELL_W{1'b0}};
      dec_len_s3 <= {DSQ_LEN_W{1'b0}};
      dec_tail_s3 <= {CELL_W{1'b0}};
      dec_left_s3 <= {DSQ_BYTES_W{1'b0}};
      dec_empty_s3 <= 1'b0;
      dec_port_end_s3 <= 1'b0;
      dec_port_sent_s3 <= {DSQ_DEF_W{1'b0}};
      dec_port_floor_s3 <= 1'b0;
      dec_port_quantum_s3 <= {DSQ_QUANTUM_W{1'b0}};
      dec_onu_end_s3 <= 1'b0;
      dec_onu_sent_s3 <= {DSQ_DEF_W{1'b0}};
      dec_onu_floor_s3 <= 1'b0;
      dec_onu_quantum_s3 <= {DSQ_QUANTUM_W{1'b0}};
      dec_crypt_s3 <= 1'b0;
    end else begin
      dec_valid_s3 <= dec_valid_s2;
      if (dec_valid_s2) begin
        dec_onu_s3 <= dec_onu_s2;
        dec_class_s3 <= dec_class_s2;
        dec_port_s3 <= dec_port_s2;
        dec_port_next_s3 <= nxt_rdata;
        dec_ring_tail_s3 <= dec_ring_tail_s2;
        dec_head_s3 <= dec_head_s2;
        dec_len_s3 <= dec_len_s2;
        dec_tail_s3 <= dec_tail_s2;
        dec_left_s3 <= dec_left_s2;
        dec_empty_s3 <= (dec_left_s2 == {DSQ_BYTES_W{1'b0}});
        dec_port_end_s3 <= (dec_port_sent_s2 <= 0);
        dec_port_sent_s3 <= dec_port_sent_s2;
        dec_port_floor_s3 <= (dec_port_sent_s2 < -DEF_FLOOR);
        dec_port_quantum_s3 <= sv_quantum;
        dec_onu_end_s3 <= (dec_onu_sent_s2 <= 0);
        dec_onu_sent_s3 <= dec_onu_sent_s2;
        dec_onu_floor_s3 <= (dec_onu_sent_s2 < -DEF_FLOOR);
        dec_onu_quantum_s3 <= dec_onu_quantum_s2;
        dec_crypt_s3 <= sv_crypt;
      end
    end
  end

  // s3: move the head, update the rings, send the frame
  // At the end of a turn the deficit is raised to the floor if below it and
  // the quantum is added. Phase 2 only subtracts and compares, so neither
  // RAM output feeds more than one carry chain.
  assign dec_port_rot_s3 = (dec_port_floor_s3 ? DEF_FLOOR_LOW : dec_port_sent_s3) +
      {{(DSQ_DEF_W - DSQ_QUANTUM_W) {1'b0}}, dec_port_quantum_s3};
  assign dec_onu_rot_s3 = (dec_onu_floor_s3 ? DEF_FLOOR_LOW : dec_onu_sent_s3) +
      {{(DSQ_DEF_W - DSQ_QUANTUM_W) {1'b0}}, dec_onu_quantum_s3};
  assign {dec_next_head_s3, dec_next_len_s3} = fr_rdata;
  assign dec_ring_s3 = {dec_onu_s3, dec_class_s3};
  assign dec_ring_alone_s3 = (dec_port_s3 == dec_ring_tail_s3);
  assign dec_other_classes_s3 = sch_mask[dec_onu_s3] & ~(4'b0001 << dec_class_s3);
  assign dec_onu_empty_s3 = dec_empty_s3 && dec_ring_alone_s3 &&
      (dec_other_classes_s3 == {DSQ_CLASS_COUNT{1'b0}});
  assign dec_qt_new_s3 = dec_empty_s3 ?
      {dec_head_s3, dec_len_s3, dec_tail_s3, {DSQ_BYTES_W{1'b0}}} :
      {dec_next_head_s3, dec_next_len_s3, dec_tail_s3, dec_left_s3};
  assign dec_cr_write_s3 = dec_valid_s3 && !dec_ring_alone_s3 && (dec_empty_s3 || dec_port_end_s3);
  assign dec_cr_new_s3 = dec_empty_s3 ? {dec_port_next_s3, dec_ring_tail_s3} :
      {dec_port_next_s3, dec_port_s3};

  assign cmd_push = phase_3 && dec_valid_s3;
  assign cmd_data = {dec_head_s3, dec_len_s3, dec_port_s3, dec_onu_s3, dec_crypt_s3};

  // ---------------------------------------------------------------------
  // enqueue words and link

  assign enq_ring_e1 = {enq_onu_e1, enq_class_e1};
  assign enq_qt_hit_e1 = phase_3 && dec_valid_s3 && (dec_port_s3 == enq_port_e1);
  assign enq_cr_hit_e1 = phase_3 && dec_cr_write_s3 && (dec_ring_s3 == enq_ring_e1);
  assign enq_qt_e1 = enq_qt_hit_e1 ? dec_qt_new_s3 : qt_rdata;
  assign {enq_qt_head_e1, enq_qt_len_e1, enq_qt_tail_e1, enq_qt_bytes_e1} = enq_qt_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_e2 <= 1'b0;
      enq_port_e2 <= {PORT_IDX_W{1'b0}};
      enq_cell_e2 <= {CELL_W{1'b0}};
      enq_len_e2 <= {DSQ_LEN_W{1'b0}};
      enq_onu_e2 <= {ONU_IDX_W{1'b0}};
      enq_class_e2 <= {DSQ_CLASS_W{1'b0}};
      enq_qt_head_e2 <= {CELL_W{1'b0}};
      enq_qt_len_e2 <= {DSQ_LEN_W{1'b0}};
      enq_qt_tail_e2 <= {CELL_W{1'b0}};
      enq_bytes_e2 <= {DSQ_BYTES_W{1'b0}};
      enq_empty_e2 <= 1'b0;
      enq_cr_e2 <= {CR_W{1'b0}};
    end else begin
      enq_valid_e2 <= enq_valid_e1;
      if (enq_valid_e1) begin
        enq_port_e2 <= enq_port_e1;
        enq_cell_e2 <= enq_cell_e1;
        enq_len_e2 <= enq_len_e1;
        enq_onu_e2 <= enq_onu_e1;
        enq_class_e2 <= enq_class_e1;
        enq_qt_head_e2 <= enq_qt_head_e1;
        enq_qt_len_e2 <= enq_qt_len_e1;
        enq_qt_tail_e2 <= enq_qt_tail_e1;
        enq_bytes_e2 <= enq_qt_bytes_e1 + {{(DSQ_BYTES_W - DSQ_LEN_W) {1'b0}}, enq_len_e1};
        enq_empty_e2 <= (enq_qt_bytes_e1 == {DSQ_BYTES_W{1'b0}});
        enq_cr_e2 <= enq_cr_hit_e1 ? dec_cr_new_s3 : cr_rdata;
      end
    end
  end

  assign enq_ring_e2 = {enq_onu_e2, enq_class_e2};
  assign enq_ring_busy_e2 = sch_mask[enq_onu_e2][enq_class_e2];
  assign enq_onu_idle_e2 = (sch_mask[enq_onu_e2] == {DSQ_CLASS_COUNT{1'b0}});
  assign enq_join_e2 = enq_valid_e2 && enq_empty_e2;
  assign enq_qt_new_e2 = enq_empty_e2 ?
      {enq_cell_e2, enq_len_e2, enq_cell_e2, enq_bytes_e2} :
      {enq_qt_head_e2, enq_qt_len_e2, enq_cell_e2, enq_bytes_e2};
  assign enq_cr_new_e2 = enq_ring_busy_e2 ? {enq_cr_e2[CR_W-1-:PORT_IDX_W], enq_port_e2} :
      {enq_port_e2, enq_port_e2};

  // ---------------------------------------------------------------------
  // ONU ring and class masks

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (onu_index = 0; onu_index < ONU_COUNT; onu_index = onu_index + 1) begin
        sch_mask[onu_index] <= {DSQ_CLASS_COUNT{1'b0}};
        sch_onu_next[onu_index] <= {ONU_IDX_W{1'b0}};
      end
      sch_onu_head <= {ONU_IDX_W{1'b0}};
      sch_onu_tail <= {ONU_IDX_W{1'b0}};
      sch_onu_any  <= 1'b0;
    end else begin
      // enqueue joins in phase 0
      if (phase_0 && enq_join_e2) begin
        sch_mask[enq_onu_e2][enq_class_e2] <= 1'b1;
        if (enq_onu_idle_e2) begin
          sch_onu_tail <= enq_onu_e2;
          if (sch_onu_any) begin
            sch_onu_next[sch_onu_tail] <= enq_onu_e2;
          end else begin
            sch_onu_head <= enq_onu_e2;
            sch_onu_any  <= 1'b1;
          end
        end
      end

      // decisions leave or rotate in phase 3
      if (phase_3 && dec_valid_s3) begin
        if (dec_empty_s3 && dec_ring_alone_s3) begin
          sch_mask[dec_onu_s3][dec_class_s3] <= 1'b0;
        end
        if (dec_onu_empty_s3) begin
          if (sch_onu_head == sch_onu_tail) begin
            sch_onu_any <= 1'b0;
          end else begin
            sch_onu_head <= sch_onu_next[sch_onu_head];
          end
        end else if (dec_onu_end_s3 && (sch_onu_head != sch_onu_tail)) begin
          sch_onu_next[sch_onu_tail] <= dec_onu_s3;
          sch_onu_tail <= dec_onu_s3;
          sch_onu_head <= sch_onu_next[dec_onu_s3];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // forwarding registers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_cr_wr_q <= 1'b0;
      enq_cr_waddr_q <= {RING_W{1'b0}};
      enq_cr_wdata_q <= {CR_W{1'b0}};
    end else begin
      enq_cr_wr_q <= phase_0 && enq_join_e2;
      enq_cr_waddr_q <= enq_ring_e2;
      enq_cr_wdata_q <= enq_cr_new_e2;
    end
  end

  // ---------------------------------------------------------------------
  // tables

  assign qt_read = enq_start_e0 || (phase_1 && dec_valid_s1);
  assign qt_raddr = phase_2 ? enq_port_e0 : dec_cr_s1[CR_W-1-:PORT_IDX_W];
  assign qt_write = init_busy || (phase_0 && enq_valid_e2) || (phase_3 && dec_valid_s3);
  assign qt_waddr = init_busy ? init_index : phase_0 ? enq_port_e2 : dec_port_s3;
  assign qt_wdata = init_busy ? {QT_W{1'b0}} : phase_0 ? enq_qt_new_e2 : dec_qt_new_s3;

  assign cr_read = enq_start_e0 || dec_go_s0;
  assign cr_raddr = phase_2 ? {enq_onu_e0, enq_class_e0} : {sch_onu_head, dec_class_s0};
  assign cr_write = (phase_0 && enq_join_e2) || (phase_3 && dec_cr_write_s3);
  assign cr_waddr = phase_0 ? enq_ring_e2 : dec_ring_s3;
  assign cr_wdata = phase_0 ? enq_cr_new_e2 : dec_cr_new_s3;

  assign nxt_write = (phase_0 && enq_join_e2 && enq_ring_busy_e2) ||
      (phase_3 && dec_valid_s3 && !dec_empty_s3 && dec_port_end_s3 && !dec_ring_alone_s3);
  assign nxt_waddr = phase_0 ? enq_cr_e2[PORT_IDX_W-1:0] : dec_ring_tail_s3;
  assign nxt_wdata = phase_0 ? enq_port_e2 : dec_port_s3;

  assign def_write = (phase_0 && enq_join_e2) || (phase_3 && dec_valid_s3 && !dec_empty_s3);
  assign def_waddr = phase_0 ? enq_port_e2 : dec_port_s3;
  assign def_wdata = phase_0 ? {DSQ_DEF_W{1'b0}} :
      dec_port_end_s3 ? dec_port_rot_s3 : dec_port_sent_s3;

  assign onu_def_write = (phase_0 && enq_join_e2 && enq_onu_idle_e2) ||
      (phase_3 && dec_valid_s3 && !dec_onu_empty_s3);
  assign onu_def_waddr = phase_0 ? enq_onu_e2 : dec_onu_s3;
  assign onu_def_wdata = phase_0 ? {DSQ_DEF_W{1'b0}} :
      dec_onu_end_s3 ? dec_onu_rot_s3 : dec_onu_sent_s3;

  assign fr_write = phase_0 && enq_valid_e2 && !enq_empty_e2;
  assign fr_waddr = enq_qt_tail_e2;
  assign fr_wdata = {enq_cell_e2, enq_len_e2};

  assign sv_read = phase_1 && dec_valid_s1;
  assign sv_port = dec_cr_s1[CR_W-1-:PORT_IDX_W];
  assign oq_read = dec_go_s0;
  assign oq_onu = sch_onu_head;

  cw_ram_1r1w #(
      .WIDTH(QT_W),
      .DEPTH(PORT_COUNT)
  ) u_queue (
      .clk      (clk),
      .ram_read (qt_read),
      .ram_raddr(qt_raddr),
      .ram_rdata(qt_rdata),
      .ram_write(qt_write),
      .ram_waddr(qt_waddr),
      .ram_wdata(qt_wdata)
  );

  // byte counts for admission, written with every queue update
  cw_ram_1r1w #(
      .WIDTH(DSQ_BYTES_W),
      .DEPTH(PORT_COUNT)
  ) u_bytes (
      .clk      (clk),
      .ram_read (in_lookup_read),
      .ram_raddr(in_lookup_port),
      .ram_rdata(in_lookup_bytes),
      .ram_write(qt_write),
      .ram_waddr(qt_waddr),
      .ram_wdata(qt_wdata[DSQ_BYTES_W-1:0])
  );

  cw_ram_1r1w #(
      .WIDTH(CR_W),
      .DEPTH(RING_COUNT)
  ) u_class_ring (
      .clk      (clk),
      .ram_read (cr_read),
      .ram_raddr(cr_raddr),
      .ram_rdata(cr_rdata),
      .ram_write(cr_write),
      .ram_waddr(cr_waddr),
      .ram_wdata(cr_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(PORT_IDX_W),
      .DEPTH(PORT_COUNT)
  ) u_port_next (
      .clk      (clk),
      .ram_read (sv_read),
      .ram_raddr(sv_port),
      .ram_rdata(nxt_rdata),
      .ram_write(nxt_write),
      .ram_waddr(nxt_waddr),
      .ram_wdata(nxt_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(DSQ_DEF_W),
      .DEPTH(PORT_COUNT)
  ) u_port_deficit (
      .clk      (clk),
      .ram_read (sv_read),
      .ram_raddr(sv_port),
      .ram_rdata(def_rdata),
      .ram_write(def_write),
      .ram_waddr(def_waddr),
      .ram_wdata(def_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(DSQ_DEF_W),
      .DEPTH(ONU_COUNT)
  ) u_onu_deficit (
      .clk      (clk),
      .ram_read (dec_go_s0),
      .ram_raddr(sch_onu_head),
      .ram_rdata(onu_def_rdata),
      .ram_write(onu_def_write),
      .ram_waddr(onu_def_waddr),
      .ram_wdata(onu_def_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(FR_W),
      .DEPTH(CELLS)
  ) u_frame_record (
      .clk      (clk),
      .ram_read (phase_2 && dec_valid_s2),
      .ram_raddr(dec_head_s2),
      .ram_rdata(fr_rdata),
      .ram_write(fr_write),
      .ram_waddr(fr_waddr),
      .ram_wdata(fr_wdata)
  );

endmodule
