// One bank of 64-bit statistics counters, FIELDS counters to a RAM word,
// updated by a read-modify-write pipeline that takes one event or software
// read per cycle. The RAM is read in s0, its word arrives in s1, is summed in
// s2 and written in s3. The three writes a read cannot see yet are forwarded,
// so back-to-back updates of one word all count.
// Events wait in a small queue; a software read goes after the queued events
// unless it has waited READ_WAIT cycles, and an event that finds the queue
// full is dropped and reported.
module cw_stat_bank #(
    parameter DEPTH    = 4096,
    parameter FIELDS   = 3,
    parameter AMOUNT_W = 16,
    parameter INDEX_W  = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    // events
    input  wire                       bank_event_valid,
    input  wire [        INDEX_W-1:0] bank_event_index,
    input  wire [FIELDS*AMOUNT_W-1:0] bank_event_amount,
    output reg                        bank_lost,

    // software read, one outstanding
    input  wire                 bank_read_req,
    input  wire [  INDEX_W-1:0] bank_read_index,
    output reg                  bank_read_valid,
    output reg  [FIELDS*64-1:0] bank_read_data,

    output reg bank_init_done
);

  localparam COUNT_W = 64;
  localparam WORD_W = FIELDS * COUNT_W;
  localparam TOTAL_W = AMOUNT_W + 1;
  localparam HIGH_W = COUNT_W - TOTAL_W;
  localparam QUEUE_W = INDEX_W + FIELDS * AMOUNT_W;
  localparam QUEUE_DEPTH = 4;
  localparam READ_WAIT_W = 3;
  localparam [READ_WAIT_W-1:0] READ_WAIT = 3'd4;
  localparam [INDEX_W-1:0] LAST_INDEX = DEPTH[INDEX_W-1:0] - 1'b1;

  // clearing
  reg     [           INDEX_W-1:0] init_index;

  // event queue
  wire                             queue_in_ready;
  wire                             queue_out_valid;
  wire    [           QUEUE_W-1:0] queue_out_data;
  wire                             queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                   2:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // read request
  reg                              read_pending;
  reg     [           INDEX_W-1:0] read_index;
  reg     [       READ_WAIT_W-1:0] read_wait;
  wire                             read_take;

  // pipeline
  wire                             op_valid_s0;
  wire    [           INDEX_W-1:0] op_index_s0;
  reg                              op_valid_s1;
  reg                              op_read_s1;
  reg     [           INDEX_W-1:0] op_index_s1;
  reg     [   FIELDS*AMOUNT_W-1:0] op_amount_s1;
  reg                              op_valid_s2;
  reg                              op_read_s2;
  reg     [           INDEX_W-1:0] op_index_s2;
  wire                             hit_near_s1;
  wire                             hit_mid_s1;
  wire                             hit_far_s1;
  reg     [    FIELDS*TOTAL_W-1:0] total_next_s1;
  reg     [   FIELDS*AMOUNT_W-1:0] op_amount_s2;
  reg     [            WORD_W-1:0] base_next_s1;
  reg     [            WORD_W-1:0] base_s2;
  reg     [FIELDS*(TOTAL_W+1)-1:0] low_sum_s2;
  reg     [            WORD_W-1:0] partial_s3;
  reg     [            FIELDS-1:0] carry_s3;
  reg                              read_s3;
  reg     [    FIELDS*TOTAL_W-1:0] total_s2;
  reg                              write_s3;
  reg     [           INDEX_W-1:0] index_s3;
  reg     [            WORD_W-1:0] value_s3;
  reg                              write_w1;
  reg     [           INDEX_W-1:0] index_w1;
  reg     [            WORD_W-1:0] value_w1;

  wire    [            WORD_W-1:0] ram_rdata;
  wire                             ram_write;
  wire    [           INDEX_W-1:0] ram_waddr;
  wire    [            WORD_W-1:0] ram_wdata;

  integer                          field;

  // event queue
  cw_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (bank_event_valid && bank_init_done),
      .fifo_in_ready (queue_in_ready),
      .fifo_in_data  ({bank_event_index, bank_event_amount}),
      .fifo_out_valid(queue_out_valid),
      .fifo_out_ready(queue_pop),
      .fifo_out_data (queue_out_data),
      .fifo_count    (queue_count)
  );

  // issue: queued events first, a read that has waited long enough goes ahead
  assign read_take   = read_pending && (!queue_out_valid || (read_wait == READ_WAIT));
  assign queue_pop   = queue_out_valid && !read_take;
  assign op_valid_s0 = read_take || queue_pop;
  assign op_index_s0 = read_take ? read_index : queue_out_data[QUEUE_W-1-:INDEX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_lost <= 1'b0;
      read_pending <= 1'b0;
      read_index <= {INDEX_W{1'b0}};
      read_wait <= {READ_WAIT_W{1'b0}};
    end else begin
      bank_lost <= bank_event_valid && bank_init_done && !queue_in_ready;
      if (bank_read_req) begin
        read_pending <= 1'b1;
        read_index <= bank_read_index;
        read_wait <= {READ_WAIT_W{1'b0}};
      end else if (read_take) begin
        read_pending <= 1'b0;
      end else if (read_pending) begin
        read_wait <= read_wait + 1'b1;
      end
    end
  end

  // s1: RAM word on its way; hits against the ops ahead
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1  <= 1'b0;
      op_read_s1   <= 1'b0;
      op_index_s1  <= {INDEX_W{1'b0}};
      op_amount_s1 <= {(FIELDS * AMOUNT_W) {1'b0}};
    end else begin
      op_valid_s1 <= op_valid_s0;
      op_read_s1 <= read_take;
      op_index_s1 <= op_index_s0;
      op_amount_s1 <= read_take ? {(FIELDS * AMOUNT_W) {1'b0}} : queue_out_data[FIELDS*AMOUNT_W-1:0];
    end
  end

  // The older two writes this op cannot see (the one in s3 now and the one
  // written now) are picked in s1 together with the RAM word. The write one
  // cycle ahead is still being summed, so an op that hits it takes that op's
  // own base (or, when the op before that also hit, its finished sum) and adds
  // both amounts. Base and amounts are registers, so the hit never reaches
  // the sum.
  assign hit_near_s1 = op_valid_s2 && !op_read_s2 && (op_index_s2 == op_index_s1);
  assign hit_mid_s1  = write_s3 && (index_s3 == op_index_s1);
  assign hit_far_s1  = write_w1 && (index_w1 == op_index_s1);

  always @(*) begin
    base_next_s1 = hit_mid_s1 ? value_s3 : hit_far_s1 ? value_w1 : ram_rdata;
    for (field = 0; field < FIELDS; field = field + 1) begin
      total_next_s1[field*TOTAL_W+:TOTAL_W] = {1'b0, op_amount_s1[field*AMOUNT_W+:AMOUNT_W]} +
          (hit_near_s1 ? {1'b0, op_amount_s2[field*AMOUNT_W+:AMOUNT_W]} : {TOTAL_W{1'b0}});
    end
  end

  // The total is at most TOTAL_W bits wide, so s2 adds only the low part and
  // keeps the carry. The high part takes the carry in s3, from registers,
  // because the carry chain through all 64 bits does not fit one cycle after
  // the forwarding select.
  always @(*) begin
    for (field = 0; field < FIELDS; field = field + 1) begin
      low_sum_s2[field*(TOTAL_W+1)+:TOTAL_W+1] = {1'b0, base_s2[field*COUNT_W+:TOTAL_W]} +
          {1'b0, total_s2[field*TOTAL_W+:TOTAL_W]};
    end
  end

  always @(*) begin
    for (field = 0; field < FIELDS; field = field + 1) begin
      value_s3[field*COUNT_W+:TOTAL_W] = partial_s3[field*COUNT_W+:TOTAL_W];
      value_s3[field*COUNT_W+TOTAL_W+:HIGH_W] = partial_s3[field*COUNT_W+TOTAL_W+:HIGH_W] +
          {{(HIGH_W - 1) {1'b0}}, carry_s3[field]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2  <= 1'b0;
      op_read_s2   <= 1'b0;
      op_index_s2  <= {INDEX_W{1'b0}};
      op_amount_s2 <= {(FIELDS * AMOUNT_W) {1'b0}};
      base_s2      <= {WORD_W{1'b0}};
      total_s2     <= {(FIELDS * TOTAL_W) {1'b0}};
    end else begin
      op_valid_s2  <= op_valid_s1;
      op_read_s2   <= op_read_s1;
      op_index_s2  <= op_index_s1;
      op_amount_s2 <= op_amount_s1;
      total_s2     <= total_next_s1;
      if (hit_mid_s1 || !hit_near_s1) begin
        base_s2 <= base_next_s1;
      end
    end
  end

  // s3 write, the one behind it, and read results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s3 <= 1'b0;
      index_s3 <= {INDEX_W{1'b0}};
      partial_s3 <= {WORD_W{1'b0}};
      carry_s3 <= {FIELDS{1'b0}};
      read_s3 <= 1'b0;
      write_w1 <= 1'b0;
      index_w1 <= {INDEX_W{1'b0}};
      value_w1 <= {WORD_W{1'b0}};
      bank_read_valid <= 1'b0;
      bank_read_data <= {WORD_W{1'b0}};
    end else begin
      write_s3 <= op_valid_s2 && !op_read_s2;
      index_s3 <= op_index_s2;
      for (field = 0; field < FIELDS; field = field + 1) begin
        partial_s3[field*COUNT_W+:TOTAL_W] <= low_sum_s2[field*(TOTAL_W+1)+:TOTAL_W];
        partial_s3[field*COUNT_W+TOTAL_W+:HIGH_W] <= base_s2[field*COUNT_W+TOTAL_W+:HIGH_W];
        carry_s3[field] <= low_sum_s2[field*(TOTAL_W+1)+TOTAL_W];
      end
      read_s3 <= op_valid_s2 && op_read_s2;
      write_w1 <= write_s3;
      index_w1 <= index_s3;
      value_w1 <= value_s3;
      bank_read_valid <= read_s3;
      if (read_s3) begin
        bank_read_data <= value_s3;
      end
    end
  end

  // clearing after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= {INDEX_W{1'b0}};
      bank_init_done <= 1'b0;
    end else if (!bank_init_done) begin
      init_index <= init_index + 1'b1;
      if (init_index == LAST_INDEX) begin
        bank_init_done <= 1'b1;
      end
    end
  end

  assign ram_write = !bank_init_done || write_s3;
  assign ram_waddr = bank_init_done ? index_s3 : init_index;
  assign ram_wdata = bank_init_done ? value_s3 : {WORD_W{1'b0}};

  // one RAM of 64-bit words per counter field, sharing the addresses
  genvar ram_field;
  generate
    for (ram_field = 0; ram_field < FIELDS; ram_field = ram_field + 1) begin : g_ram
      cw_ram_1r1w #(
          .WIDTH(COUNT_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk      (clk),
          .ram_read (op_valid_s0),
          .ram_raddr(op_index_s0),
          .ram_rdata(ram_rdata[ram_field*COUNT_W+:COUNT_W]),
          .ram_write(ram_write),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_wdata[ram_field*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

endmodule
