// Discovery responses taken off the decoded stream for ranging
module cw_usd_disc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dec_out_valid,
    input  wire         dec_out_ready,
    // the response's 13 bytes sit in the first word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [255:0] dec_out_data,
    input  wire [ 55:0] dec_out_tag,
    input  wire [ 21:0] dec_out_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         dec_out_sop,
    output reg          usd_disc_valid,
    output reg  [ 15:0] usd_disc_seq,
    output reg  [ 23:0] usd_disc_position,
    output reg  [ 63:0] usd_disc_serial,
    output reg  [ 31:0] usd_disc_delay,
    output reg          usd_disc_rate
);

  `include "cw_params.vh"
  `include "cw_formats.vh"

  wire        disc_take;
  wire [63:0] disc_serial;
  wire [31:0] disc_delay;

  // A response counts only when it decoded; a failed one would give ranging
  // a wrong serial number or delay.
  assign disc_take = dec_out_valid && dec_out_ready && dec_out_sop &&
      (dec_out_tag[CW_TAG_STATUS_LO+:CW_STATUS_W] == CW_STATUS_DISCOVERY) && !dec_out_tag[CW_TAG_EMPTY] &&
      dec_out_result[CW_RES_OK] && !dec_out_result[CW_RES_DROPPED];

  // bytes are most significant first
  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_serial
      assign disc_serial[63-8*k-:8] = dec_out_data[8*k+:8];
    end
    for (k = 0; k < 4; k = k + 1) begin : g_delay
      assign disc_delay[31-8*k-:8] = dec_out_data[64+8*k+:8];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usd_disc_valid <= 1'b0;
      usd_disc_seq <= 16'd0;
      usd_disc_position <= 24'd0;
      usd_disc_serial <= 64'd0;
      usd_disc_delay <= 32'd0;
      usd_disc_rate <= 1'b0;
    end else begin
      usd_disc_valid <= disc_take;
      if (disc_take) begin
        usd_disc_seq <= dec_out_tag[CW_TAG_SEQ_LO+:CW_SEQ_W];
        usd_disc_position <= {
          dec_out_tag[CW_TAG_ONU_LO+:CW_ONU_W], dec_out_tag[CW_TAG_OFFSET_LO+:CW_OFFSET_W]
        };
        usd_disc_serial <= disc_serial;
        usd_disc_delay <= disc_delay;
        usd_disc_rate <= dec_out_data[96];
      end
    end
  end

endmodule
