// Encoder codeword counters behind the configuration port
module cw_enc_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enc_cfg_req,
    input  wire        enc_cfg_write,
    input  wire [19:0] enc_cfg_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] enc_cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg         enc_cfg_ack,
    output reg  [31:0] enc_cfg_rdata,
    output reg         enc_cfg_error,
    input  wire        enc_cw_done,
    input  wire        enc_cw_short
);

  `include "cw_params.vh"
  `include "cw_enc_defs.vh"

  reg [ENC_COUNT_W-1:0] enc_codewords;
  reg [ENC_COUNT_W-1:0] enc_shortened;
  reg [CW_REG_W-1:0] enc_count_high;
  reg enc_done_q;
  reg enc_short_q;
  wire enc_access;

  assign enc_access = enc_cfg_req && !enc_cfg_ack;

  // Counters, a cycle behind the event so that the output handshake and the
  // 64-bit carry do not share a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_done_q <= 1'b0;
      enc_short_q <= 1'b0;
      enc_codewords <= {ENC_COUNT_W{1'b0}};
      enc_shortened <= {ENC_COUNT_W{1'b0}};
    end else begin
      enc_done_q  <= enc_cw_done;
      enc_short_q <= enc_cw_done && enc_cw_short;
      if (enc_done_q) begin
        enc_codewords <= enc_codewords + 1'b1;
      end
      if (enc_short_q) begin
        enc_shortened <= enc_shortened + 1'b1;
      end
    end
  end

  // register access, answered in the cycle after the request. A low-word
  // read keeps the high word, so a 64-bit read is atomic.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_cfg_ack <= 1'b0;
      enc_cfg_rdata <= {CW_REG_W{1'b0}};
      enc_cfg_error <= 1'b0;
      enc_count_high <= {CW_REG_W{1'b0}};
    end else begin
      enc_cfg_ack   <= enc_access;
      enc_cfg_rdata <= {CW_REG_W{1'b0}};
      enc_cfg_error <= 1'b0;
      if (enc_access) begin
        if (enc_cfg_write) begin
          enc_cfg_error <= 1'b1;
        end else begin
          case (enc_cfg_addr)
            ENC_REG_CODEWORDS_LO: begin
              enc_cfg_rdata  <= enc_codewords[CW_REG_W-1:0];
              enc_count_high <= enc_codewords[ENC_COUNT_W-1:CW_REG_W];
            end
            ENC_REG_SHORTENED_LO: begin
              enc_cfg_rdata  <= enc_shortened[CW_REG_W-1:0];
              enc_count_high <= enc_shortened[ENC_COUNT_W-1:CW_REG_W];
            end
            ENC_REG_CODEWORDS_HI, ENC_REG_SHORTENED_HI: begin
              enc_cfg_rdata <= enc_count_high;
            end
            default: begin
              enc_cfg_error <= 1'b1;
            end
          endcase
        end
      end
    end
  end

endmodule
