// Record table of the deframer parser. Records stay here from their arrival
// until the walk has passed them, and a FIFO beside the table holds the index
// of every burst's last record. When the rest of a burst is lost, the walk
// moves its head past that last record in one step, and a background engine
// reads the skipped records again and sends each allocation among them to the
// loss counts, while the walk goes on with the next bursts. Each record also
// carries the index of the previous record of its allocation ID, so the walk
// waits only at an allocation whose earlier record is still being counted.
module cw_usd_rtab #(
    parameter ALLOC_COUNT = 1024,
    parameter ALLOC_AW = $clog2(ALLOC_COUNT),
    parameter TABLE_DEPTH = 2 * ALLOC_COUNT,
    parameter TABLE_AW = $clog2(TABLE_DEPTH),
    parameter RANGE_DEPTH = 8
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    rec_valid,
    rec_ready,
    rec_data,
    rec_pending,
    rec_empty,
    init_clear,
    init_addr,
    skip_ready,
    skip_stuck,
    skip,
    lost_valid,
    lost_ready,
    lost_alloc,
    lost_size,
    lost_busy
);

  `include "cw_params.vh"
  `include "cw_formats.vh"

  input wire clk;
  input wire rst_n;
  // records from the prefetch
  input wire in_valid;
  output wire in_ready;
  input wire [CW_REC_W-1:0] in_data;
  // head record to the walk
  output wire rec_valid;
  input wire rec_ready;
  output wire [CW_REC_W-1:0] rec_data;
  output wire rec_pending;
  output wire rec_empty;
  // clearing of the newest-record index after reset
  input wire init_clear;
  input wire [ALLOC_AW-1:0] init_addr;
  // skip of every record up to the next burst's last one
  output wire skip_ready;
  output reg skip_stuck;
  input wire skip;
  // skipped allocations to the loss counts
  output reg lost_valid;
  input wire lost_ready;
  output reg [ALLOC_AW-1:0] lost_alloc;
  output reg [CW_AS_SIZE_W-1:0] lost_size;
  input wire lost_busy;

  localparam PTR_W = TABLE_AW + 1;
  localparam LOST_W = 1 + CW_AS_SIZE_W + ALLOC_AW;
  localparam RANGE_CNT_W = $clog2(RANGE_DEPTH + 1);
  localparam RANGE_AW = $clog2(RANGE_DEPTH);
  localparam RANGE_LAST = RANGE_DEPTH - 1;
  localparam [PTR_W-1:0] TABLE_FULL = TABLE_DEPTH[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [1:0] OUT_DEPTH = 2'd3;
  localparam PREV_W = PTR_W + 1;
  localparam OUT_W = CW_REC_W + PREV_W;

  // arrival stage: the index of the allocation's previous record is read
  // while the record waits here
  wire in_take;
  reg [PTR_W-1:0] in_ptr;
  reg stage_valid;
  reg stage_alloc;
  reg [CW_REC_W-1:0] stage_data;
  wire newest_write;
  wire [ALLOC_AW-1:0] newest_waddr;
  wire [PREV_W-1:0] newest_wdata;
  wire [PREV_W-1:0] newest_rdata;
  wire [PREV_W-1:0] stage_prev;

  // table pointers: write, walk head, next read for the head queue, oldest kept
  reg [PTR_W-1:0] tab_wr_ptr;
  reg [PTR_W-1:0] tab_head_ptr;
  reg [PTR_W-1:0] tab_rd_ptr;
  wire [PTR_W-1:0] tab_tail_ptr;
  wire tab_write;
  wire tab_read;
  wire [CW_REC_W-1:0] tab_rdata;
  wire [PREV_W-1:0] prev_rdata;
  reg tab_read_s1;

  // head queue of three, each record with its previous index
  reg [OUT_W-1:0] out_data[0:2];
  reg [1:0] out_rd;
  reg [1:0] out_wr;
  reg [1:0] out_count;
  reg [OUT_W-1:0] out_head;
  wire [1:0] out_rd_next;
  wire [OUT_W-1:0] out_in;
  wire out_pop;
  wire skip_take;

  // burst ends
  wire bend_push;
  wire bend_pop;
  wire bend_valid;
  wire [PTR_W-1:0] bend_ptr;
  // the FIFO holds a burst end for every record, so it never refuses one
  /* verilator lint_off UNUSEDSIGNAL */
  wire bend_room;
  wire [$clog2(TABLE_DEPTH+4)-1:0] bend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // skipped ranges waiting for the engine
  reg [PTR_W-1:0] range_start[0:RANGE_DEPTH-1];
  reg [PTR_W-1:0] range_end[0:RANGE_DEPTH-1];
  reg [RANGE_CNT_W-1:0] range_count;
  wire range_load;
  reg push_valid;
  reg [PTR_W-1:0] push_start;
  reg [PTR_W-1:0] push_end;
  // the top bit is always 0 where a slot is written
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RANGE_CNT_W-1:0] range_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // hold of the walk
  wire head_prev_valid;
  wire [PTR_W-1:0] head_prev;
  wire [PTR_W-1:0] count_start;
  wire [PTR_W-1:0] count_span;
  wire [PTR_W-1:0] prev_offset;

  // engine
  reg eng_active;
  reg [PTR_W-1:0] eng_first;
  reg [PTR_W-1:0] eng_ptr;
  reg [PTR_W-1:0] eng_end;
  reg eng_have;
  wire eng_move;
  wire eng_read;
  wire [LOST_W-1:0] eng_rdata;
  wire [LOST_W-1:0] eng_wdata;
  wire eng_busy;

  integer i;

  // arrival stage
  assign in_take = in_valid && in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ptr <= {PTR_W{1'b0}};
      stage_valid <= 1'b0;
      stage_alloc <= 1'b0;
    end else begin
      if (in_take) begin
        in_ptr <= in_ptr + PTR_ONE;
      end
      stage_valid <= in_take;
      stage_alloc <= in_take && in_data[CW_REC_KIND] == CW_REC_KIND_ALLOC;
    end
  end

  // record data needs no reset
  always @(posedge clk) begin
    if (in_take) begin
      stage_data <= in_data;
    end
  end

  // Newest record of every allocation ID. The read of an arriving record
  // meets its own write in the same cycle and so returns the previous
  // record, which is what we want.
  assign newest_write = init_clear || (in_take && in_data[CW_REC_KIND] == CW_REC_KIND_ALLOC);
  assign newest_waddr = init_clear ? init_addr : in_data[CW_REC_ALLOC_LO+:ALLOC_AW];
  assign newest_wdata = init_clear ? {PREV_W{1'b0}} : {1'b1, in_ptr};

  cw_ram_1r1w #(
      .WIDTH(PREV_W),
      .DEPTH(ALLOC_COUNT)
  ) u_newest (
      .clk      (clk),
      .ram_read (in_take),
      .ram_raddr(in_data[CW_REC_ALLOC_LO+:ALLOC_AW]),
      .ram_rdata(newest_rdata),
      .ram_write(newest_write),
      .ram_waddr(newest_waddr),
      .ram_wdata(newest_wdata)
  );

  assign stage_prev = stage_alloc ? newest_rdata : {PREV_W{1'b0}};

  // table
  assign tab_tail_ptr = eng_active ? eng_ptr : (range_count != {RANGE_CNT_W{1'b0}}) ?
      range_start[0] : push_valid ? push_start : tab_head_ptr;
  assign in_ready = (in_ptr - tab_tail_ptr) != TABLE_FULL;

  // no record past the head, here or on its way in
  assign rec_empty = (tab_head_ptr == tab_wr_ptr) && !stage_valid && !in_valid;
  assign tab_write = stage_valid;

  cw_ram_1r1w #(
      .WIDTH(CW_REC_W),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk      (clk),
      .ram_read (tab_read),
      .ram_raddr(tab_rd_ptr[TABLE_AW-1:0]),
      .ram_rdata(tab_rdata),
      .ram_write(tab_write),
      .ram_waddr(tab_wr_ptr[TABLE_AW-1:0]),
      .ram_wdata(stage_data)
  );

  cw_ram_1r1w #(
      .WIDTH(PREV_W),
      .DEPTH(TABLE_DEPTH)
  ) u_prev_table (
      .clk      (clk),
      .ram_read (tab_read),
      .ram_raddr(tab_rd_ptr[TABLE_AW-1:0]),
      .ram_rdata(prev_rdata),
      .ram_write(tab_write),
      .ram_waddr(tab_wr_ptr[TABLE_AW-1:0]),
      .ram_wdata(stage_prev)
  );

  // the engine's own copy holds only what the loss counts need
  assign eng_wdata = {
    stage_alloc, stage_data[CW_REC_SIZE_LO+:CW_AS_SIZE_W], stage_data[CW_REC_ALLOC_LO+:ALLOC_AW]
  };

  cw_ram_1r1w #(
      .WIDTH(LOST_W),
      .DEPTH(TABLE_DEPTH)
  ) u_engine_table (
      .clk(clk),
      .ram_read(eng_read),
      .ram_raddr(eng_ptr[TABLE_AW-1:0]),
      .ram_rdata(eng_rdata),
      .ram_write(tab_write),
      .ram_waddr(tab_wr_ptr[TABLE_AW-1:0]),
      .ram_wdata(eng_wdata)
  );

  // Head queue, read ahead one record per cycle. A last record waits until
  // its end has reached the burst-end FIFO, so taking it always pops that
  // FIFO. The queue is a ring with a copy of its head, so the walk's
  // decision selects only the copy and never reaches the ring's registers.
  assign rec_valid = (out_count != 2'd0) && (!out_head[CW_REC_LAST] || bend_valid);
  assign rec_data = out_head[CW_REC_W-1:0];
  assign out_pop = rec_valid && rec_ready;
  assign skip_take = skip && skip_ready;
  // The read enable comes from registers alone. A skip in the same cycle
  // drops the word read.
  assign tab_read = (tab_rd_ptr != tab_wr_ptr) &&
      ({1'b0, out_count} + {2'b00, tab_read_s1} < {1'b0, OUT_DEPTH});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_wr_ptr <= {PTR_W{1'b0}};
      tab_head_ptr <= {PTR_W{1'b0}};
      tab_rd_ptr <= {PTR_W{1'b0}};
      tab_read_s1 <= 1'b0;
      out_rd <= 2'd0;
      out_wr <= 2'd0;
      out_count <= 2'd0;
    end else begin
      if (tab_write) begin
        tab_wr_ptr <= tab_wr_ptr + PTR_ONE;
      end
      // A skip drops the queue and the read in flight, and the head queue
      // refills from the record after the burst's last one.
      if (skip_take) begin
        tab_head_ptr <= bend_ptr + PTR_ONE;
        tab_rd_ptr <= bend_ptr + PTR_ONE;
        tab_read_s1 <= 1'b0;
        out_rd <= 2'd0;
        out_wr <= 2'd0;
        out_count <= 2'd0;
      end else begin
        if (out_pop) begin
          tab_head_ptr <= tab_head_ptr + PTR_ONE;
          out_rd <= out_rd_next;
        end
        if (tab_read) begin
          tab_rd_ptr <= tab_rd_ptr + PTR_ONE;
        end
        if (tab_read_s1) begin
          out_wr <= (out_wr == 2'd2) ? 2'd0 : out_wr + 2'd1;
        end
        tab_read_s1 <= tab_read;
        out_count   <= out_count - {1'b0, out_pop} + {1'b0, tab_read_s1};
      end
    end
  end

  // record data needs no reset
  assign out_rd_next = !out_pop ? out_rd : (out_rd == 2'd2) ? 2'd0 : out_rd + 2'd1;
  assign out_in = {prev_rdata, tab_rdata};

  always @(posedge clk) begin
    if (tab_read_s1) begin
      out_data[out_wr] <= out_in;
    end
    out_head <= (tab_read_s1 && out_wr == out_rd_next) ? out_in : out_data[out_rd_next];
  end

  // burst ends
  assign bend_push = tab_write && stage_data[CW_REC_LAST];
  assign bend_pop  = skip_take || (out_pop && rec_data[CW_REC_LAST]);

  cw_fifo_ram #(
      .WIDTH(PTR_W),
      .DEPTH(TABLE_DEPTH)
  ) u_bend (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (bend_push),
      .fifo_in_ready (bend_room),
      .fifo_in_data  (tab_wr_ptr),
      .fifo_out_valid(bend_valid),
      .fifo_out_ready(bend_pop),
      .fifo_out_data (bend_ptr),
      .fifo_count    (bend_count)
  );

  // ranges
  // A skip's range is held for one cycle before it joins the queue, which
  // keeps the walk's decision off the queue's slot select.
  assign skip_ready = bend_valid && (range_count != RANGE_DEPTH[RANGE_CNT_W-1:0]) &&
      !(push_valid && range_count == RANGE_LAST[RANGE_CNT_W-1:0]);
  // The table is full and the burst's end is not in it. A cycle late is
  // safe both ways: the walk waits one cycle more or skips one structure
  // the slow way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_stuck <= 1'b0;
    end else begin
      skip_stuck <= !in_ready && !bend_valid;
    end
  end

  assign eng_busy   = eng_active || eng_have || lost_valid || lost_busy;
  assign range_load = !eng_busy && (range_count != {RANGE_CNT_W{1'b0}});
  // a new range goes behind the others, below RANGE_DEPTH since skip_ready
  assign range_slot = range_count - {{(RANGE_CNT_W - 1) {1'b0}}, range_load};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      push_start <= {PTR_W{1'b0}};
      push_end   <= {PTR_W{1'b0}};
    end else begin
      push_valid <= skip_take;
      if (skip_take) begin
        push_start <= tab_head_ptr;
        push_end   <= bend_ptr;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_count <= {RANGE_CNT_W{1'b0}};
      for (i = 0; i < RANGE_DEPTH; i = i + 1) begin
        range_start[i] <= {PTR_W{1'b0}};
        range_end[i]   <= {PTR_W{1'b0}};
      end
    end else begin
      if (range_load) begin
        for (i = 0; i < RANGE_DEPTH - 1; i = i + 1) begin
          range_start[i] <= range_start[i+1];
          range_end[i]   <= range_end[i+1];
        end
      end
      if (push_valid) begin
        range_start[range_slot[RANGE_AW-1:0]] <= push_start;
        range_end[range_slot[RANGE_AW-1:0]]   <= push_end;
      end
      range_count <= range_count + {{(RANGE_CNT_W - 1) {1'b0}}, push_valid} -
          {{(RANGE_CNT_W - 1) {1'b0}}, range_load};
    end
  end

  // Engine: one read per cycle. A record read stays in the RAM's output
  // register until the output register is free, and no read is made
  // meanwhile.
  assign eng_move = eng_have && (!lost_valid || lost_ready);
  assign eng_read = eng_active && (!eng_have || eng_move);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_active <= 1'b0;
      eng_first <= {PTR_W{1'b0}};
      eng_ptr <= {PTR_W{1'b0}};
      eng_end <= {PTR_W{1'b0}};
      eng_have <= 1'b0;
      lost_valid <= 1'b0;
      lost_alloc <= {ALLOC_AW{1'b0}};
      lost_size <= {CW_AS_SIZE_W{1'b0}};
    end else begin
      if (range_load) begin
        eng_active <= 1'b1;
        eng_first <= range_start[0];
        eng_ptr <= range_start[0];
        eng_end <= range_end[0];
      end else if (eng_read) begin
        eng_ptr <= eng_ptr + PTR_ONE;
        if (eng_ptr == eng_end) begin
          eng_active <= 1'b0;
        end
      end
      if (eng_read) begin
        eng_have <= 1'b1;
      end else if (eng_move) begin
        eng_have <= 1'b0;
      end
      if (eng_move && eng_rdata[LOST_W-1]) begin
        lost_valid <= 1'b1;
        lost_size  <= eng_rdata[ALLOC_AW+:CW_AS_SIZE_W];
        lost_alloc <= eng_rdata[ALLOC_AW-1:0];
      end else if (lost_ready) begin
        lost_valid <= 1'b0;
      end
    end
  end

  // The walk must not take an allocation record while an earlier record of
  // its ID waits to be counted. Every such record lies between the start of
  // the range being counted (or the oldest queued one) and the head, and so
  // does the allocation's previous record if there is one. The range being
  // counted stays covered up to the cycle of its last write, so a row that
  // the walk reads afterwards is up to date.
  assign count_start = eng_busy ? eng_first : (range_count != {RANGE_CNT_W{1'b0}}) ?
      range_start[0] : push_valid ? push_start : tab_head_ptr;
  assign count_span = tab_head_ptr - count_start;
  assign head_prev_valid = out_head[OUT_W-1];
  assign head_prev = out_head[CW_REC_W+:PTR_W];
  assign prev_offset = head_prev - count_start;
  assign rec_pending = head_prev_valid && (prev_offset < count_span);

endmodule
