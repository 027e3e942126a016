// Aligner cover points: burst kinds on the codeword stream, each followed by a good burst of its ONU
module cw_usa_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        first,
    input logic [55:0] tag,
    input logic        drift_valid,
    input logic [15:0] drift_offset
);

  localparam int TagStatusLo = 16;
  localparam int TagInfoLo = 18;
  localparam int TagEmpty = 29;
  localparam int TagLast = 30;
  localparam int TagOnuLo = 32;
  localparam logic [1:0] Normal = 2'd0;
  localparam logic [1:0] Late = 2'd1;
  localparam logic [1:0] Missing = 2'd2;
  localparam logic [1:0] Discovery = 2'd3;
  // burst header, one allocation header and up to 4 pad bytes
  localparam int SmallestInfo = 20;

  logic [1:0] status;
  logic [7:0] onu;
  logic [1:0] last_status[256];
  assign status = tag[TagStatusLo+:2];
  assign onu = tag[TagOnuLo+:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 256; index++) last_status[index] <= Normal;
    end else if (first && status != Discovery) begin
      last_status[onu] <= status;
    end
  end

  late_burst :
  cover property (@(posedge clk) disable iff (!rst_n) first && status == Late);
  missing_burst :
  cover property (@(posedge clk) disable iff (!rst_n) first && status == Missing);
  discovery_response :
  cover property (@(posedge clk) disable iff (!rst_n) first && status == Discovery);
  good_after_missing :
  cover property (@(posedge clk) disable iff (!rst_n) first && status == Normal && last_status[onu] == Missing);
  good_after_late :
  cover property (@(posedge clk) disable iff (!rst_n) first && status == Normal && last_status[onu] == Late);
  one_codeword_burst_at_minimum :
  cover property (@(posedge clk) disable iff (!rst_n)
      first && tag[TagLast] && !tag[TagEmpty] && status == Normal && tag[TagInfoLo+:11] <= SmallestInfo);

  // an ONU that drifted between its map and its burst
  burst_off_its_time :
  cover property (@(posedge clk) disable iff (!rst_n) drift_valid && drift_offset != '0);
endmodule

bind cw_usa cw_usa_cover u_usa_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .first(usa_cw_valid && usa_cw_sop && usa_cw_tag[31]),
    .tag  (usa_cw_tag),
    .drift_valid (usa_drift_valid),
    .drift_offset(usa_drift_offset)
);
