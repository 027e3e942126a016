// Commit check: turns the shadow table into the fixed-grant schedule, the
// list of bursts and their allocations in line-time order. Once the gather
// has linked each ONU's fixed allocations, it gives every ONU a reserved region
// (overhead plus its largest burst) packed from unit 0 in ONU order, with
// burst j at floor(j x 78,125 / K) units after its first. The bursts come out
// of an eight-way merge over the groups of ONUs with 1 to 8 bursts, and every
// burst's region must start after the previous one ends, or the table is
// refused. The free time between regions is written out as the gap list.
module cw_bwa_compile #(
    parameter ONU_COUNT = 128,
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter ONU_AW = $clog2(ONU_COUNT),
    parameter SCHED_DEPTH = 2 * ALLOC_COUNT + 8 * ONU_COUNT,
    parameter SCHED_AW = $clog2(SCHED_DEPTH + 1),
    parameter GAP_AW = $clog2(8 * ONU_COUNT + 2)
) (
    input wire clk,
    input wire rst_n,

    // control and result
    input  wire                cmp_start,
    input  wire                cmp_abort,
    output wire                cmp_busy,
    output reg                 cmp_done,
    output reg                 cmp_placement_error,
    output reg                 cmp_count_error,
    output reg  [SCHED_AW-1:0] cmp_length,
    output reg  [        15:0] cmp_bursts,
    output wire [ALLOC_AW+3:0] cmp_structures,

    // shadow table reads, data one cycle later
    output reg                 cmp_alloc_en,
    output reg  [ALLOC_AW-1:0] cmp_alloc_addr,
    input  wire [        13:0] cmp_alloc_a0,
    input  wire [        16:0] cmp_alloc_size,
    output reg                 cmp_onu_en,
    output reg  [  ONU_AW-1:0] cmp_onu_addr,
    input  wire [        21:0] cmp_onu_rdata,

    // schedule writes into the shadow schedule
    output reg                cmp_sched_write,
    output reg [SCHED_AW-1:0] cmp_sched_addr,
    output reg [        56:0] cmp_sched_wdata,

    // gap list of the shadow schedule, {first unit, end unit}
    output reg              cmp_gap_write,
    output reg [GAP_AW-1:0] cmp_gap_addr,
    output reg [      33:0] cmp_gap_wdata,
    output reg [GAP_AW-1:0] cmp_gaps,

    // every allocation that takes part in the map, as the table is gathered
    output wire                cmp_gather_valid,
    output wire [ALLOC_AW-1:0] cmp_gather_alloc,
    output wire [  ONU_AW-1:0] cmp_gather_onu,
    output wire                cmp_gather_fixed,
    output wire                cmp_gather_end
);

  `include "cw_params.vh"
  `include "cw_bwa_defs.vh"

  localparam [3:0] CMP_IDLE = 4'd0;
  localparam [3:0] CMP_GATHER = 4'd1;
  localparam [3:0] CMP_ONU = 4'd2;
  localparam [3:0] CMP_WALK = 4'd3;
  localparam [3:0] CMP_LEN = 4'd4;
  localparam [3:0] CMP_PLACE = 4'd5;
  localparam [3:0] CMP_HEAD_READ = 4'd6;
  localparam [3:0] CMP_HEAD_LOAD = 4'd7;
  localparam [3:0] CMP_WAIT = 4'd8;
  localparam [3:0] CMP_BURST = 4'd9;
  localparam [3:0] CMP_LIST = 4'd10;
  localparam [3:0] CMP_ENTRY = 4'd12;
  localparam [3:0] CMP_DONE = 4'd14;

  // head advance after each burst, overlapped with the burst's list walk
  localparam [1:0] ADV_READY = 2'd0;
  localparam [1:0] ADV_LOAD = 2'd1;
  localparam [1:0] ADV_PICK = 2'd2;
  localparam [1:0] ADV_PREP = 2'd3;

  localparam PLACE_W = 47;
  // the limits below fit their widths, so the narrowing loses nothing
  /* verilator lint_off WIDTHTRUNC */
  localparam [ONU_AW:0] ONU_END = ONU_COUNT;
  localparam [ALLOC_AW+3:0] STRUCTURE_LIMIT = 2 * ALLOC_COUNT;
  /* verilator lint_on WIDTHTRUNC */
  localparam [31:0] STRUCTURE_WIDE = 2 * ALLOC_COUNT;
  localparam [16:0] UNIT_LIMIT = 17'h1ffff;
  localparam [17:0] FRAME_UNITS = 18'd78125;

  // burst j of a flow with k of its ONU's K bursts: (j * k) mod K < k
  function [511:0] incl_table;
    input integer unused;
    integer bursts, flow, index, residue, step;
    begin
      incl_table = 512'd0;
      for (bursts = 1; bursts <= 8; bursts = bursts + 1) begin
        for (flow = 1; flow <= 8; flow = flow + 1) begin
          residue = 0;
          for (index = 0; index < 8; index = index + 1) begin
            incl_table[(bursts-1)*64+(flow-1)*8+index] = (residue < flow) ? 1'b1 : 1'b0;
            for (step = 0; step < flow; step = step + 1) begin
              residue = residue + 1;
              if (residue == bursts) residue = 0;
            end
          end
        end
      end
      if (unused != 0) incl_table = 512'd0;
    end
  endfunction

  localparam [511:0] INCL = incl_table(0);

  // Start of burst j + 1 after the ONU's first, floor((j + 1) x 78,125 / K),
  // at {K - 1, j}. Each start is rounded down from the exact share, so two
  // ONUs whose burst counts divide one another keep their regions' order
  // in every burst, which a fixed step of floor(78,125 / K) does not.
  function [1087:0] offset_table;
    input integer unused;
    integer bursts, burst;
    begin
      offset_table = 1088'd0;
      for (bursts = 1; bursts <= 8; bursts = bursts + 1) begin
        for (burst = 0; burst < 8; burst = burst + 1) begin
          // every offset is below 2^17, so the narrowing loses nothing
          /* verilator lint_off WIDTHTRUNC */
          offset_table[((bursts-1)*8+burst)*17+:17] = ((burst + 1) * 78125) / bursts;
          /* verilator lint_on WIDTHTRUNC */
        end
      end
      if (unused != 0) offset_table = 1088'd0;
    end
  endfunction

  localparam [1087:0] NEXT_OFFSET = offset_table(0);

  // A select with constant bounds per entry, so that no index can read
  // past the table and leave unknown bits for the formal tools.
  function [16:0] next_offset;
    input [5:0] index;
    integer entry;
    begin
      next_offset = 17'd0;
      for (entry = 0; entry < 64; entry = entry + 1) begin
        if (index == entry[5:0]) next_offset = NEXT_OFFSET[entry*17+:17];
      end
    end
  endfunction

  reg     [          3:0] cmp_state;

  // gather and ONU lists
  wire                    gather_issue;
  wire    [ ALLOC_AW-1:0] gather_addr;
  wire                    gather_v1;
  wire    [   ONU_AW-1:0] gather_onu_s1;
  wire                    gather_idle;
  wire    [ONU_COUNT-1:0] onu_has;
  wire    [ ALLOC_AW-1:0] place_head;
  wire    [ ALLOC_AW-1:0] sel_head;
  reg     [   GAP_AW-1:0] gap_ptr;
  reg                     next_read;
  reg     [ ALLOC_AW-1:0] next_raddr;
  wire    [   ALLOC_AW:0] next_rdata;
  wire                    list_more;
  wire    [ ALLOC_AW-1:0] list_next;

  // placement
  reg     [     ONU_AW:0] place_onu;
  reg     [         11:0] place_overhead;
  reg     [         17:0] place_words;
  reg     [          2:0] place_km1;
  reg     [         16:0] place_cursor;
  reg                     len_valid;
  reg     [         16:0] len_words;
  reg                     len_rate;
  wire                    len_done;
  wire    [         20:0] len_units;
  reg                     place_write;
  reg     [   ONU_AW-1:0] place_waddr;
  reg     [  PLACE_W-1:0] place_wdata;
  reg                     place_read;
  reg     [   ONU_AW-1:0] place_raddr;
  wire    [  PLACE_W-1:0] place_rdata;
  wire    [         17:0] place_region;
  wire    [         17:0] place_end;
  reg     [          7:0] group_has;
  reg     [   ONU_AW-1:0] group_head           [          0:7];
  reg     [   ONU_AW-1:0] group_tail           [          0:7];
  reg     [   ONU_AW-1:0] group_next           [0:ONU_COUNT-1];

  // merge heads, one per burst count
  reg     [          2:0] head_index;
  reg     [          7:0] head_valid;
  reg     [   ONU_AW-1:0] head_onu             [          0:7];
  reg     [          2:0] head_burst           [          0:7];
  reg     [         16:0] head_offset          [          0:7];
  reg     [         16:0] head_region          [          0:7];
  reg     [         16:0] head_length          [          0:7];
  reg     [         11:0] head_overhead        [          0:7];
  reg     [          7:0] head_rate;
  reg     [          2:0] pick_index;
  reg                     pick_any;
  wire    [          2:0] min_index;
  wire                    min_any;

  // burst emission
  reg     [ ALLOC_AW-1:0] burst_head;
  reg                     burst_fits;
  reg     [         17:0] merge_end;
  reg     [ SCHED_AW-1:0] sched_ptr;
  reg     [ SCHED_AW-1:0] burst_addr;
  reg     [         16:0] burst_start;
  reg     [         17:0] burst_words;
  reg     [ ALLOC_AW-1:0] list_alloc;
  reg     [          1:0] adv_state;
  reg     [          2:0] adv_index;
  reg     [   ONU_AW-1:0] burst_onu;
  reg     [          2:0] burst_j;
  reg     [          2:0] burst_km1;
  reg     [         11:0] burst_overhead;
  reg                     burst_rate;
  wire    [          2:0] walk_km1;
  wire                    walk_include;
  wire    [   ONU_AW-1:0] sel_onu;
  wire    [          2:0] sel_burst;

  wire    [         18:0] walk_sum;
  wire    [         18:0] burst_sum;
  // the placement needs only the unit count of the length pipeline
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         16:0] len_unused_words;
  wire    [         20:0] len_unused_bytes;
  wire    [         20:0] len_unused_coded;
  wire    [          9:0] len_unused_codewords;
  wire                    len_unused_rate;
  wire                    len_unused_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         31:0] structures_needed;
  wire    [         16:0] place_limit;
  integer                 index;

  // fixed structures, every gap's sub-window, ranging and one dynamic
  assign structures_needed = {{(32 - ALLOC_AW - 4) {1'b0}}, cmp_structures} +
      {{(32 - GAP_AW) {1'b0}}, gap_ptr} + {31'd0, (merge_end < FRAME_UNITS)} + 32'd2;

  assign cmp_busy = (cmp_state != CMP_IDLE);
  assign walk_sum = {1'b0, place_words} + {2'b00, cmp_alloc_size} + 19'd1;
  assign burst_sum = {1'b0, burst_words} + {2'b00, cmp_alloc_size} + 19'd1;

  // table, list and placement reads, data in the next cycle
  always @(*) begin
    cmp_alloc_en = 1'b0;
    cmp_alloc_addr = gather_addr;
    cmp_onu_en = 1'b0;
    cmp_onu_addr = gather_onu_s1;
    next_read = 1'b0;
    next_raddr = list_next;
    place_read = 1'b0;
    place_raddr = group_head[head_index];
    if (!cmp_abort) begin
      case (cmp_state)
        CMP_GATHER: begin
          cmp_alloc_en = gather_issue;
          cmp_onu_en   = gather_v1;
        end
        CMP_ONU: begin
          if ((place_onu != ONU_END) && onu_has[place_onu[ONU_AW-1:0]]) begin
            cmp_alloc_en = 1'b1;
            cmp_alloc_addr = place_head;
            cmp_onu_en = 1'b1;
            cmp_onu_addr = place_onu[ONU_AW-1:0];
            next_read = 1'b1;
            next_raddr = place_head;
          end
        end
        CMP_WALK, CMP_LIST: begin
          cmp_alloc_en = list_more;
          cmp_alloc_addr = list_next;
          next_read = list_more;
        end
        CMP_HEAD_READ: place_read = group_has[head_index];
        CMP_BURST: begin
          cmp_alloc_en = 1'b1;
          cmp_alloc_addr = burst_head;
          next_read = 1'b1;
          next_raddr = burst_head;
          if (sel_onu != group_tail[pick_index]) begin
            place_read  = 1'b1;
            place_raddr = group_next[sel_onu];
          end else if (sel_burst != pick_index) begin
            place_read  = 1'b1;
            place_raddr = group_head[pick_index];
          end
        end
        default: ;
      endcase
    end
  end

  // gather: link the enabled fixed allocations of enabled ONUs, highest ID first
  cw_bwa_gather #(
      .ONU_COUNT  (ONU_COUNT),
      .ALLOC_COUNT(ALLOC_COUNT)
  ) u_gather (
      .clk             (clk),
      .rst_n           (rst_n),
      .gth_start       ((cmp_state == CMP_IDLE) && cmp_start && !cmp_abort),
      .gth_abort       (cmp_abort),
      .gth_gather_state(cmp_state == CMP_GATHER),
      .gth_structures  (cmp_structures),
      .gth_idle        (gather_idle),
      .gth_issue       (gather_issue),
      .gth_addr        (gather_addr),
      .gth_v1          (gather_v1),
      .gth_onu_s1      (gather_onu_s1),
      .gth_alloc_a0    (cmp_alloc_a0),
      .cmp_onu_rdata   (cmp_onu_rdata),
      .gth_onu_has     (onu_has),
      .gth_place_onu   (place_onu[ONU_AW-1:0]),
      .gth_place_head  (place_head),
      .gth_burst_onu   (sel_onu),
      .gth_burst_head  (sel_head),
      .gth_next_read   (next_read),
      .gth_next_raddr  (next_raddr),
      .gth_next_rdata  (next_rdata),
      .cmp_gather_valid(cmp_gather_valid),
      .cmp_gather_alloc(cmp_gather_alloc),
      .cmp_gather_onu  (cmp_gather_onu),
      .cmp_gather_fixed(cmp_gather_fixed),
      .cmp_gather_end  (cmp_gather_end)
  );

  assign list_more = next_rdata[ALLOC_AW];
  assign list_next = next_rdata[ALLOC_AW-1:0];

  cw_ram_1r1w #(
      .WIDTH(PLACE_W),
      .DEPTH(ONU_COUNT)
  ) u_place (
      .clk      (clk),
      .ram_read (place_read),
      .ram_raddr(place_raddr),
      .ram_rdata(place_rdata),
      .ram_write(place_write),
      .ram_waddr(place_waddr),
      .ram_wdata(place_wdata)
  );

  cw_bwa_len #(
      .TAG_W(1)
  ) u_len (
      .clk              (clk),
      .rst_n            (rst_n),
      .len_in_valid     (len_valid),
      .len_in_words     (len_words),
      .len_in_rate      (len_rate),
      .len_in_tag       (1'b0),
      .len_out_valid    (len_done),
      .len_out_words    (len_unused_words),
      .len_out_units    (len_units),
      .len_out_bytes    (len_unused_bytes),
      .len_out_coded    (len_unused_coded),
      .len_out_codewords(len_unused_codewords),
      .len_out_rate     (len_unused_rate),
      .len_out_tag      (len_unused_tag)
  );

  // reserved region of the ONU being placed, saturated past one frame
  assign place_region = (len_units[20:17] != 4'd0) ? {1'b0, UNIT_LIMIT} :
      {1'b0, len_units[16:0]} + {6'd0, place_overhead};
  assign place_end = {1'b0, place_cursor} + place_region;

  // an ONU's first region must end by its second burst
  assign place_limit = next_offset({place_km1, 3'd0});

  // earliest head of the eight groups
  cw_bwa_min8 u_min (
      .min_valid (head_valid),
      .min_value0(head_region[0]),
      .min_value1(head_region[1]),
      .min_value2(head_region[2]),
      .min_value3(head_region[3]),
      .min_value4(head_region[4]),
      .min_value5(head_region[5]),
      .min_value6(head_region[6]),
      .min_value7(head_region[7]),
      .min_any   (min_any),
      .min_index (min_index)
  );

  assign sel_onu = head_onu[pick_index];
  assign sel_burst = head_burst[pick_index];
  assign walk_km1 = cmp_alloc_a0[BWA_A0_KM1_LO+:3];
  assign walk_include = INCL[{burst_km1, walk_km1, burst_j}];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_state <= CMP_IDLE;
      cmp_done <= 1'b0;
      cmp_placement_error <= 1'b0;
      cmp_count_error <= 1'b0;
      cmp_length <= {SCHED_AW{1'b0}};
      cmp_bursts <= 16'd0;
      cmp_sched_write <= 1'b0;
      cmp_sched_addr <= {SCHED_AW{1'b0}};
      cmp_sched_wdata <= {BWA_S_W{1'b0}};
      gap_ptr <= {GAP_AW{1'b0}};
      cmp_gaps <= {GAP_AW{1'b0}};
      cmp_gap_write <= 1'b0;
      cmp_gap_addr <= {GAP_AW{1'b0}};
      cmp_gap_wdata <= 34'd0;
      place_onu <= {(ONU_AW + 1) {1'b0}};
      place_words <= 18'd0;
      place_overhead <= 12'd0;
      place_km1 <= 3'd0;
      place_cursor <= 17'd0;
      len_valid <= 1'b0;
      len_words <= 17'd0;
      len_rate <= 1'b0;
      place_write <= 1'b0;
      place_waddr <= {ONU_AW{1'b0}};
      place_wdata <= {PLACE_W{1'b0}};
      group_has <= 8'd0;
      head_index <= 3'd0;
      head_valid <= 8'd0;
      head_rate <= 8'd0;
      for (index = 0; index < 8; index = index + 1) begin
        head_onu[index] <= {ONU_AW{1'b0}};
        head_burst[index] <= 3'd0;
        head_offset[index] <= 17'd0;
        head_region[index] <= 17'd0;
        head_length[index] <= 17'd0;
        head_overhead[index] <= 12'd0;
        group_tail[index] <= {ONU_AW{1'b0}};
      end
      pick_index <= 3'd0;
      pick_any <= 1'b0;
      merge_end <= 18'd0;
      burst_head <= {ALLOC_AW{1'b0}};
      burst_fits <= 1'b0;
      sched_ptr <= {SCHED_AW{1'b0}};
      burst_addr <= {SCHED_AW{1'b0}};
      burst_start <= 17'd0;
      burst_words <= 18'd0;
      list_alloc <= {ALLOC_AW{1'b0}};
      adv_state <= ADV_READY;
      adv_index <= 3'd0;
      burst_onu <= {ONU_AW{1'b0}};
      burst_j <= 3'd0;
      burst_km1 <= 3'd0;
      burst_overhead <= 12'd0;
      burst_rate <= 1'b0;
    end else begin
      cmp_done <= 1'b0;
      cmp_sched_write <= 1'b0;
      cmp_gap_write <= 1'b0;
      place_write <= 1'b0;
      len_valid <= 1'b0;

      // head advance: load the new head, pick the earliest, look up its list
      case (adv_state)
        ADV_LOAD: begin
          head_region[adv_index] <= place_rdata[PLACE_W-1-:17] + head_offset[adv_index];
          head_length[adv_index] <= place_rdata[29:13];
          head_overhead[adv_index] <= place_rdata[12:1];
          head_rate[adv_index] <= place_rdata[0];
          adv_state <= ADV_PICK;
        end
        ADV_PICK: begin
          pick_index <= min_index;
          pick_any   <= min_any;
          adv_state  <= ADV_PREP;
        end
        ADV_PREP: begin
          burst_head <= sel_head;
          burst_fits <= ({1'b0, head_region[pick_index]} >= merge_end);
          adv_state  <= ADV_READY;
        end
        default: ;
      endcase

      if (cmp_abort) begin
        cmp_state <= CMP_IDLE;
        adv_state <= ADV_READY;
      end else begin
        case (cmp_state)
          CMP_IDLE: begin
            if (cmp_start) begin
              cmp_state <= CMP_GATHER;
              cmp_placement_error <= 1'b0;
              cmp_count_error <= 1'b0;
              cmp_bursts <= 16'd0;
              group_has <= 8'd0;
              place_onu <= {(ONU_AW + 1) {1'b0}};
              place_cursor <= 17'd0;
              sched_ptr <= {SCHED_AW{1'b0}};
              gap_ptr <= {GAP_AW{1'b0}};
              merge_end <= 18'd0;
            end
          end

          CMP_GATHER: begin
            if (gather_idle) begin
              if (cmp_structures > STRUCTURE_LIMIT) begin
                cmp_count_error <= 1'b1;
                cmp_state <= CMP_DONE;
              end else begin
                cmp_state <= CMP_ONU;
              end
            end
          end

          // placement, one ONU at a time
          CMP_ONU: begin
            if (place_onu == ONU_END) begin
              head_index <= 3'd0;
              head_valid <= 8'd0;
              cmp_state  <= CMP_HEAD_READ;
            end else if (!onu_has[place_onu[ONU_AW-1:0]]) begin
              place_onu <= place_onu + 1'b1;
            end else begin
              place_words <= 18'd0;
              place_km1   <= 3'd0;
              cmp_state   <= CMP_WALK;
            end
          end

          CMP_WALK: begin
            place_words <= (walk_sum > {2'b00, BWA_WORDS_MAX}) ? {1'b0, BWA_WORDS_MAX} : walk_sum[17:0];
            if (walk_km1 > place_km1) begin
              place_km1 <= walk_km1;
            end
            if (list_more) begin
            end else begin
              cmp_state <= CMP_LEN;
            end
          end

          CMP_LEN: begin
            len_valid <= 1'b1;
            len_rate <= cmp_onu_rdata[BWA_P_RATE];
            place_overhead <= cmp_onu_rdata[BWA_P_OVH_LO+:BWA_P_OVH_W];
            if (place_words + 18'd7 > {1'b0, BWA_WORDS_MAX}) begin
              len_words <= BWA_WORDS_MAX;
            end else begin
              len_words <= place_words[16:0] + 17'd1 + BWA_MSG_WORDS;
            end
            cmp_state <= CMP_PLACE;
          end

          CMP_PLACE: begin
            if (len_done) begin
              if (place_end > {1'b0, place_limit}) begin
                cmp_placement_error <= 1'b1;
                cmp_state <= CMP_DONE;
              end else begin
                place_write <= 1'b1;
                place_waddr <= place_onu[ONU_AW-1:0];
                place_wdata <= {place_cursor, place_region[16:0], place_overhead, len_rate};
                group_has[place_km1] <= 1'b1;
                group_tail[place_km1] <= place_onu[ONU_AW-1:0];
                place_cursor <= place_end[16:0];
                place_onu <= place_onu + 1'b1;
                cmp_state <= CMP_ONU;
              end
            end
          end

          // merge start: load the first ONU of every group
          CMP_HEAD_READ: begin
            if (group_has[head_index]) begin
              cmp_state <= CMP_HEAD_LOAD;
            end else if (head_index == 3'd7) begin
              adv_state <= ADV_PICK;
              cmp_state <= CMP_WAIT;
            end else begin
              head_index <= head_index + 1'b1;
            end
          end

          CMP_HEAD_LOAD: begin
            head_valid[head_index] <= 1'b1;
            head_onu[head_index] <= group_head[head_index];
            head_burst[head_index] <= 3'd0;
            head_offset[head_index] <= 17'd0;
            head_region[head_index] <= place_rdata[PLACE_W-1-:17];
            head_length[head_index] <= place_rdata[29:13];
            head_overhead[head_index] <= place_rdata[12:1];
            head_rate[head_index] <= place_rdata[0];
            if (head_index == 3'd7) begin
              adv_state <= ADV_PICK;
              cmp_state <= CMP_WAIT;
            end else begin
              head_index <= head_index + 1'b1;
              cmp_state  <= CMP_HEAD_READ;
            end
          end

          // next burst, once the head advance has picked it
          CMP_WAIT: begin
            if (adv_state == ADV_READY) begin
              if (!pick_any) begin
                cmp_state <= CMP_DONE;
              end else if (!burst_fits) begin
                cmp_placement_error <= 1'b1;
                cmp_state <= CMP_DONE;
              end else begin
                cmp_state <= CMP_BURST;
              end
            end
          end

          // take the burst and start advancing its group's head
          CMP_BURST: begin
            merge_end <= {1'b0, head_region[pick_index]} + {1'b0, head_length[pick_index]};
            if ({1'b0, head_region[pick_index]} > merge_end) begin
              cmp_gap_write <= 1'b1;
              cmp_gap_addr <= gap_ptr;
              cmp_gap_wdata <= {merge_end[16:0], head_region[pick_index]};
              gap_ptr <= gap_ptr + 1'b1;
            end
            burst_addr <= sched_ptr;
            sched_ptr <= sched_ptr + 1'b1;
            burst_start <= head_region[pick_index] + {5'd0, head_overhead[pick_index]};
            burst_words <= 18'd1;
            burst_onu <= sel_onu;
            burst_j <= sel_burst;
            burst_km1 <= pick_index;
            burst_overhead <= head_overhead[pick_index];
            burst_rate <= head_rate[pick_index];
            list_alloc <= burst_head;
            adv_index <= pick_index;
            if (sel_onu != group_tail[pick_index]) begin
              head_onu[pick_index] <= group_next[sel_onu];
              adv_state <= ADV_LOAD;
            end else if (sel_burst == pick_index) begin
              head_valid[pick_index] <= 1'b0;
              adv_state <= ADV_PICK;
            end else begin
              head_onu[pick_index] <= group_head[pick_index];
              head_burst[pick_index] <= sel_burst + 1'b1;
              head_offset[pick_index] <= next_offset({pick_index, sel_burst});
              adv_state <= ADV_LOAD;
            end
            cmp_state <= CMP_LIST;
          end

          // walk the ONU's list and write the allocations of this burst
          CMP_LIST: begin
            if (walk_include) begin
              cmp_sched_write <= 1'b1;
              cmp_sched_addr <= sched_ptr;
              cmp_sched_wdata <= {
                1'b1, 27'd0, cmp_alloc_size, {(12 - ALLOC_AW) {1'b0}}, list_alloc
              };
              sched_ptr <= sched_ptr + 1'b1;
              burst_words <= (burst_sum > {2'b00, BWA_WORDS_MAX}) ? {1'b0, BWA_WORDS_MAX} :
                  burst_sum[17:0];
            end
            if (list_more) begin
              list_alloc <= list_next;
            end else begin
              cmp_state <= CMP_ENTRY;
            end
          end

          // burst entry into the slot kept for it
          CMP_ENTRY: begin
            cmp_sched_write <= 1'b1;
            cmp_sched_addr <= burst_addr;
            cmp_sched_wdata <= {
              1'b0,
              burst_overhead,
              (burst_j == 3'd0),
              burst_words[16:0],
              burst_rate,
              {(8 - ONU_AW) {1'b0}},
              burst_onu,
              burst_start
            };
            cmp_bursts <= cmp_bursts + 1'b1;
            if (adv_state != ADV_READY) begin
              cmp_state <= CMP_WAIT;
            end else if (!pick_any) begin
              cmp_state <= CMP_DONE;
            end else if (!burst_fits) begin
              cmp_placement_error <= 1'b1;
              cmp_state <= CMP_DONE;
            end else begin
              cmp_state <= CMP_BURST;
            end
          end

          // The last gap runs to the end of the frame. Every map must keep
          // room for a ranging structure, a sub-window in every gap and one
          // dynamic structure beside the fixed ones, or the table is refused.
          default: begin
            cmp_done   <= 1'b1;
            cmp_length <= sched_ptr;
            cmp_state  <= CMP_IDLE;
            cmp_gaps   <= gap_ptr;
            if (!cmp_placement_error && !cmp_count_error && (structures_needed > STRUCTURE_WIDE)) begin
              cmp_count_error <= 1'b1;
            end
            if (merge_end < FRAME_UNITS) begin
              cmp_gap_write <= 1'b1;
              cmp_gap_addr <= gap_ptr;
              cmp_gap_wdata <= {merge_end[16:0], FRAME_UNITS[16:0]};
              cmp_gaps <= gap_ptr + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // group links, written without reset
  always @(posedge clk) begin
    if ((cmp_state == CMP_PLACE) && len_done && (place_end <= {1'b0, place_limit})) begin
      if (group_has[place_km1]) begin
        group_next[group_tail[place_km1]] <= place_onu[ONU_AW-1:0];
      end else begin
        group_head[place_km1] <= place_onu[ONU_AW-1:0];
      end
    end
  end

endmodule
