// Loss-of-signal detection over frame periods. Each period between frame
// syncs notes missing and found bursts from the aligner's first codewords and
// tokens, and whether any receiver word came. A window command for upstream
// frame F marks period F + Teqd as due, since its words arrive then, so a due
// period without a word is dark too. A dark period counts up, a light one
// clears the count, and loss of signal holds while the count is at or above
// the configured number of periods.
module cw_stat_los (
    input wire clk,
    input wire rst_n,

    input wire       dsf_sync,
    input wire [2:0] dsf_sync_frame,
    input wire [1:0] cfg_teqd,
    input wire [7:0] los_frames,

    // aligner codeword starts, already qualified by first and not discovery
    input wire los_burst_found,
    input wire los_burst_missing,

    input wire       win_valid,
    input wire [2:0] win_frame,
    input wire       rx_valid,

    output reg       los_active,
    output reg [7:0] los_dark_count
);

  localparam [7:0] DARK_MAX = 8'hff;

  reg        period_found;
  reg        period_missing;
  reg        period_word;
  reg  [7:0] window_due;
  wire [2:0] ending_slot;
  wire [7:0] window_set;
  wire       period_dark;
  wire [7:0] dark_next;

  // The sync of frame Q ends period Q - 1, which holds the words of upstream
  // frame Q - 1 - Teqd. Slots are reused after eight frames, while commands
  // come at most Teqd + 1 periods ahead.
  assign ending_slot = dsf_sync_frame - 3'd1 - {1'b0, cfg_teqd};
  assign window_set = win_valid ? (8'd1 << win_frame) : 8'd0;

  assign period_dark = (period_missing && !period_found) || (window_due[ending_slot] && !period_word);
  assign dark_next = period_dark ? ((los_dark_count == DARK_MAX) ? DARK_MAX : los_dark_count + 1'b1) :
      period_found ? 8'd0 : los_dark_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_found <= 1'b0;
      period_missing <= 1'b0;
      period_word <= 1'b0;
      window_due <= 8'd0;
      los_active <= 1'b0;
      los_dark_count <= 8'd0;
    end else if (dsf_sync) begin
      period_found <= los_burst_found;
      period_missing <= los_burst_missing;
      period_word <= rx_valid;
      window_due <= (window_due & ~(8'd1 << ending_slot)) | window_set;
      los_dark_count <= dark_next;
      los_active <= (los_frames != 8'd0) && (dark_next >= los_frames);
    end else begin
      period_found <= period_found || los_burst_found;
      period_missing <= period_missing || los_burst_missing;
      period_word <= period_word || rx_valid;
      window_due <= window_due | window_set;
    end
  end

endmodule
