// Free time of one map and first-fit placement of its dynamic bursts. The
// prepare pass walks the gap list backwards, cuts out the quiet window and
// keeps, for every gap, the longest free interval after it, so a burst that
// fits nowhere is deferred without a search. Placement then moves a cursor
// forwards through the gaps and writes bursts and quiet sub-windows to the
// dynamic burst list in line-time order.
module cw_bwa_place #(
    parameter ONU_COUNT = 128,
    parameter GAP_AW = $clog2(8 * ONU_COUNT + 2),
    parameter DYN_AW = $clog2(17 * ONU_COUNT + 4)
) (
    input wire clk,
    input wire rst_n,

    // prepare: free intervals of the map
    input  wire              pl_prepare,
    input  wire [GAP_AW-1:0] pl_gaps,
    input  wire              pl_window_valid,
    input  wire [      16:0] pl_window_start,
    input  wire [      17:0] pl_window_end,
    input  wire              pl_window_rate,
    output reg               pl_prepared,
    output reg  [      17:0] pl_free,
    output reg  [GAP_AW-1:0] pl_quiet_count,

    // gap list of the active schedule, data in the next cycle
    output wire              pl_gap_read,
    output wire [GAP_AW-1:0] pl_gap_addr,
    input  wire [      33:0] pl_gap_rdata,

    // placement requests, one at a time
    input  wire        pl_begin,
    input  wire        pl_request,
    input  wire [17:0] pl_region,
    input  wire [11:0] pl_overhead,
    input  wire [69:0] pl_entry,
    output reg         pl_answer,
    output reg         pl_placed,
    input  wire        pl_flush,
    output reg         pl_flushed,
    input  wire        pl_abort,

    // longest free interval from the cursor on, and the sub-windows kept
    input  wire              pl_query,
    output reg               pl_longest_valid,
    output reg  [      16:0] pl_longest,
    input  wire [GAP_AW-1:0] pl_quiet_limit,

    // dynamic burst list
    output reg              pl_dyn_write,
    output reg [DYN_AW-1:0] pl_dyn_addr,
    output reg [      69:0] pl_dyn_wdata,
    output reg [  DYN_AW:0] pl_dyn_count,

    // first quiet sub-window of the map
    output reg        pl_quiet_seen,
    output reg [16:0] pl_quiet_first
);

  `include "cw_bwa_defs.vh"

  localparam GAP_DEPTH = 8 * ONU_COUNT + 2;
  localparam IV_W = 85;

  localparam [3:0] PL_IDLE = 4'd0;
  localparam [3:0] PL_LOAD = 4'd2;
  localparam [3:0] PL_DATA = 4'd3;
  localparam [3:0] PL_READY = 4'd4;
  localparam [3:0] PL_MEASURE = 4'd5;
  localparam [3:0] PL_DECIDE = 4'd6;
  localparam [3:0] PL_QUIET = 4'd7;
  localparam [3:0] PL_PLACE = 4'd8;
  localparam [3:0] PL_ADVANCE = 4'd9;
  localparam [3:0] PL_ANSWER = 4'd10;

  reg  [       3:0] pl_state;

  // prepare pass
  reg  [GAP_AW-1:0] prep_index;
  reg               prep_issue;
  reg               prep_valid_s1;
  reg  [GAP_AW-1:0] prep_index_s1;
  reg  [      16:0] longest_after;
  reg               window_valid_q;
  reg  [      16:0] window_start_q;
  reg  [      17:0] window_end_q;
  reg               window_rate_q;
  wire [      16:0] room_first;
  wire [      16:0] gap_start_s1;
  wire [      16:0] gap_end_s1;
  wire              gap_quiet_s1;
  wire [      16:0] quiet_start_s1;
  wire [      16:0] quiet_end_s1;
  wire [      16:0] before_s1;
  wire [      16:0] after_s1;
  wire [      16:0] longest_s1;

  // interval table of the map
  reg               iv_write;
  reg  [GAP_AW-1:0] iv_waddr;
  reg  [  IV_W-1:0] iv_wdata;
  wire              iv_read;
  wire [  IV_W-1:0] iv_rdata;

  // cursor and current gap
  reg  [GAP_AW-1:0] gaps_q;
  reg  [GAP_AW-1:0] gap_index;
  reg  [      16:0] cursor;
  reg               second_half;
  reg               quiet_done;
  reg               flushing;
  reg               querying;
  reg  [GAP_AW-1:0] quiet_sent;
  wire              quiet_allowed;
  reg  [      16:0] cur_start;
  reg  [      16:0] cur_quiet_start;
  reg  [      16:0] cur_quiet_end;
  reg  [      16:0] cur_end;
  reg  [      16:0] cur_longest_after;
  reg  [      17:0] region_q;
  reg  [      11:0] overhead_q;
  // the start unit of a request is filled in here
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      69:0] entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      16:0] pos_before;
  reg  [      16:0] pos_after;
  reg  [      16:0] room_before;
  reg  [      16:0] room_after;
  wire              cur_valid;
  wire              cur_has_quiet;
  wire [      16:0] room_longest;
  wire [      16:0] place_pos;

  // prepare reads run from the last gap down
  assign pl_gap_read = prep_issue;
  assign pl_gap_addr = prep_index;

  assign gap_start_s1 = pl_gap_rdata[33:17];
  assign gap_end_s1 = pl_gap_rdata[16:0];
  assign gap_quiet_s1 = window_valid_q && ({1'b0, window_start_q} < {1'b0, gap_end_s1}) &&
      (window_end_q > {1'b0, gap_start_s1});
  assign quiet_start_s1 = !gap_quiet_s1 ? gap_end_s1 :
      (window_start_q > gap_start_s1) ? window_start_q : gap_start_s1;
  assign quiet_end_s1 = !gap_quiet_s1 ? gap_end_s1 :
      (window_end_q < {1'b0, gap_end_s1}) ? window_end_q[16:0] : gap_end_s1;
  assign before_s1 = quiet_start_s1 - gap_start_s1;
  assign after_s1 = gap_end_s1 - quiet_end_s1;
  assign longest_s1 = (before_s1 > after_s1) ? before_s1 : after_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_index <= {GAP_AW{1'b0}};
      prep_issue <= 1'b0;
      prep_valid_s1 <= 1'b0;
      prep_index_s1 <= {GAP_AW{1'b0}};
      longest_after <= 17'd0;
      window_valid_q <= 1'b0;
      window_start_q <= 17'd0;
      window_end_q <= 18'd0;
      window_rate_q <= 1'b0;
      gaps_q <= {GAP_AW{1'b0}};
      pl_prepared <= 1'b0;
      pl_free <= 18'd0;
      pl_quiet_count <= {GAP_AW{1'b0}};
      iv_write <= 1'b0;
      iv_waddr <= {GAP_AW{1'b0}};
      iv_wdata <= {IV_W{1'b0}};
    end else begin
      pl_prepared <= 1'b0;
      iv_write <= 1'b0;
      prep_valid_s1 <= prep_issue && !pl_abort;
      prep_index_s1 <= prep_index;
      if (pl_abort) begin
        prep_issue <= 1'b0;
      end else if (pl_prepare) begin
        window_valid_q <= pl_window_valid;
        window_start_q <= pl_window_start;
        window_end_q <= pl_window_end;
        window_rate_q <= pl_window_rate;
        gaps_q <= pl_gaps;
        longest_after <= 17'd0;
        pl_free <= 18'd0;
        pl_quiet_count <= {GAP_AW{1'b0}};
        if (pl_gaps == {GAP_AW{1'b0}}) begin
          pl_prepared <= 1'b1;
        end else begin
          prep_index <= pl_gaps - 1'b1;
          prep_issue <= 1'b1;
        end
      end else if (prep_issue) begin
        if (prep_index == {GAP_AW{1'b0}}) begin
          prep_issue <= 1'b0;
        end else begin
          prep_index <= prep_index - 1'b1;
        end
      end
      if (prep_valid_s1) begin
        iv_write <= 1'b1;
        iv_waddr <= prep_index_s1;
        iv_wdata <= {gap_start_s1, quiet_start_s1, quiet_end_s1, gap_end_s1, longest_after};
        if (longest_s1 > longest_after) begin
          longest_after <= longest_s1;
        end
        pl_free <= pl_free + {1'b0, before_s1} + {1'b0, after_s1};
        if (quiet_start_s1 != quiet_end_s1) begin
          pl_quiet_count <= pl_quiet_count + 1'b1;
        end
        if (prep_index_s1 == {GAP_AW{1'b0}}) begin
          pl_prepared <= 1'b1;
        end
      end
    end
  end

  cw_ram_1r1w #(
      .WIDTH(IV_W),
      .DEPTH(GAP_DEPTH)
  ) u_intervals (
      .clk      (clk),
      .ram_read (iv_read),
      .ram_raddr(gap_index),
      .ram_rdata(iv_rdata),
      .ram_write(iv_write),
      .ram_waddr(iv_waddr),
      .ram_wdata(iv_wdata)
  );

  assign iv_read = (pl_state == PL_LOAD);
  assign quiet_allowed = (quiet_sent != pl_quiet_limit);
  assign cur_valid = (gap_index != gaps_q);
  assign cur_has_quiet = (cur_quiet_start != cur_quiet_end);
  assign room_first = (!second_half && (room_before > room_after)) ? room_before : room_after;
  assign room_longest = (room_first > cur_longest_after) ? room_first : cur_longest_after;
  assign place_pos = (!second_half && ({1'b0, room_before} >= region_q)) ? pos_before : pos_after;

  // placement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_state <= PL_IDLE;
      gap_index <= {GAP_AW{1'b0}};
      cursor <= 17'd0;
      second_half <= 1'b0;
      quiet_done <= 1'b0;
      flushing <= 1'b0;
      querying <= 1'b0;
      quiet_sent <= {GAP_AW{1'b0}};
      pl_longest_valid <= 1'b0;
      pl_longest <= 17'd0;
      cur_start <= 17'd0;
      cur_quiet_start <= 17'd0;
      cur_quiet_end <= 17'd0;
      cur_end <= 17'd0;
      cur_longest_after <= 17'd0;
      region_q <= 18'd0;
      overhead_q <= 12'd0;
      entry_q <= 70'd0;
      pos_before <= 17'd0;
      pos_after <= 17'd0;
      room_before <= 17'd0;
      room_after <= 17'd0;
      pl_answer <= 1'b0;
      pl_placed <= 1'b0;
      pl_flushed <= 1'b0;
      pl_dyn_write <= 1'b0;
      pl_dyn_addr <= {DYN_AW{1'b0}};
      pl_dyn_wdata <= 70'd0;
      pl_dyn_count <= {(DYN_AW + 1) {1'b0}};
      pl_quiet_seen <= 1'b0;
      pl_quiet_first <= 17'd0;
    end else begin
      pl_answer <= 1'b0;
      pl_flushed <= 1'b0;
      pl_longest_valid <= 1'b0;
      pl_dyn_write <= 1'b0;

      if (pl_abort) begin
        pl_state <= PL_IDLE;
      end else if (pl_begin) begin
        region_q <= 18'd0;
        gap_index <= {GAP_AW{1'b0}};
        cursor <= 17'd0;
        flushing <= 1'b0;
        pl_dyn_count <= {(DYN_AW + 1) {1'b0}};
        pl_quiet_seen <= 1'b0;
        quiet_sent <= {GAP_AW{1'b0}};
        querying <= 1'b0;
        pl_state <= (gaps_q == {GAP_AW{1'b0}}) ? PL_READY : PL_LOAD;
      end else begin
        case (pl_state)
          PL_LOAD: pl_state <= PL_DATA;

          PL_DATA: begin
            cur_start <= iv_rdata[84:68];
            cur_quiet_start <= iv_rdata[67:51];
            cur_quiet_end <= iv_rdata[50:34];
            cur_end <= iv_rdata[33:17];
            cur_longest_after <= iv_rdata[16:0];
            second_half <= 1'b0;
            quiet_done <= 1'b0;
            // gaps from the window's end on hold no sub-window
            if (flushing && ({1'b0, iv_rdata[84:68]} >= window_end_q)) begin
              pl_flushed <= 1'b1;
              flushing   <= 1'b0;
              pl_state   <= PL_READY;
            end else begin
              pl_state <= flushing ? PL_ADVANCE : (region_q != 18'd0) ? PL_MEASURE : PL_READY;
            end
          end

          PL_READY: begin
            if (pl_request) begin
              region_q <= pl_region;
              overhead_q <= pl_overhead;
              entry_q <= pl_entry;
              pl_state <= cur_valid ? PL_MEASURE : PL_DECIDE;
            end else if (pl_query && !cur_valid) begin
              pl_longest_valid <= 1'b1;
              pl_longest <= 17'd0;
            end else if (pl_query) begin
              querying <= 1'b1;
              pl_state <= PL_MEASURE;
            end else if (pl_flush && !window_valid_q) begin
              pl_flushed <= 1'b1;
            end else if (pl_flush) begin
              flushing <= 1'b1;
              pl_state <= PL_ADVANCE;
            end
          end

          // room in both halves of the gap, from the cursor on
          PL_MEASURE: begin
            pos_before <= (cursor > cur_start) ? cursor : cur_start;
            pos_after <= (cursor > cur_quiet_end) ? cursor : cur_quiet_end;
            room_before <= (cursor > cur_start) ?
                ((cur_quiet_start > cursor) ? cur_quiet_start - cursor : 17'd0) :
                cur_quiet_start - cur_start;
            room_after <= (cursor > cur_quiet_end) ?
                ((cur_end > cursor) ? cur_end - cursor : 17'd0) : cur_end - cur_quiet_end;
            pl_state <= querying ? PL_ANSWER : PL_DECIDE;
          end

          PL_ANSWER: begin
            pl_longest_valid <= 1'b1;
            pl_longest <= room_longest;
            querying <= 1'b0;
            pl_state <= PL_READY;
          end

          PL_DECIDE: begin
            if (!cur_valid || ({1'b0, room_longest} < region_q)) begin
              pl_answer <= 1'b1;
              pl_placed <= 1'b0;
              region_q  <= 18'd0;
              pl_state  <= PL_READY;
            end else if (!second_half && ({1'b0, room_before} >= region_q)) begin
              pl_state <= PL_PLACE;
            end else if ({1'b0, room_after} >= region_q) begin
              second_half <= 1'b1;
              pl_state <= (cur_has_quiet && !quiet_done && quiet_allowed) ? PL_QUIET : PL_PLACE;
              quiet_done <= quiet_done || cur_has_quiet;
            end else begin
              pl_state <= PL_ADVANCE;
            end
          end

          // quiet sub-window of the current gap, before anything after it
          PL_QUIET: begin
            pl_dyn_write <= 1'b1;
            pl_dyn_addr <= pl_dyn_count[DYN_AW-1:0];
            pl_dyn_count <= pl_dyn_count + 1'b1;
            pl_dyn_wdata <= {
              12'd0,
              1'b1,
              2'b00,
              {BWA_D_COUNT_W{1'b0}},
              cur_quiet_end - cur_quiet_start,
              window_rate_q,
              BWA_QUIET_ONU,
              cur_quiet_start
            };
            quiet_done <= 1'b1;
            quiet_sent <= quiet_sent + 1'b1;
            pl_quiet_seen <= 1'b1;
            if (!pl_quiet_seen) begin
              pl_quiet_first <= cur_quiet_start;
            end
            pl_state <= PL_PLACE;
          end

          PL_PLACE: begin
            pl_dyn_write <= 1'b1;
            pl_dyn_addr <= pl_dyn_count[DYN_AW-1:0];
            pl_dyn_count <= pl_dyn_count + 1'b1;
            pl_dyn_wdata <= {entry_q[69:17], place_pos + {5'd0, overhead_q}};
            cursor <= place_pos + region_q[16:0];
            pl_answer <= 1'b1;
            pl_placed <= 1'b1;
            region_q <= 18'd0;
            pl_state <= PL_READY;
          end

          // leave the gap, sending its quiet sub-window if still owed
          PL_ADVANCE: begin
            if (!cur_valid) begin
              if (flushing) begin
                pl_flushed <= 1'b1;
                flushing   <= 1'b0;
              end
              pl_state <= PL_READY;
            end else if (cur_has_quiet && !quiet_done && quiet_allowed) begin
              pl_dyn_write <= 1'b1;
              pl_dyn_addr <= pl_dyn_count[DYN_AW-1:0];
              pl_dyn_count <= pl_dyn_count + 1'b1;
              pl_dyn_wdata <= {
                12'd0,
                1'b1,
                2'b00,
                {BWA_D_COUNT_W{1'b0}},
                cur_quiet_end - cur_quiet_start,
                window_rate_q,
                BWA_QUIET_ONU,
                cur_quiet_start
              };
              quiet_done <= 1'b1;
              quiet_sent <= quiet_sent + 1'b1;
              pl_quiet_seen <= 1'b1;
              if (!pl_quiet_seen) begin
                pl_quiet_first <= cur_quiet_start;
              end
            end else begin
              gap_index <= gap_index + 1'b1;
              pl_state  <= ((gap_index + 1'b1) == gaps_q) ? (flushing ? PL_ADVANCE : PL_DECIDE) :
                  PL_LOAD;
            end
          end

          default: ;
        endcase
      end
    end
  end

endmodule
