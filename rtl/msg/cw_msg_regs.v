// Message engine registers and counters
module cw_msg_regs #(
    parameter ONU_COUNT = 128
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        msg_cfg_req,
    input  wire        msg_cfg_write,
    input  wire [19:0] msg_cfg_addr,
    input  wire [31:0] msg_cfg_wdata,
    output reg         msg_cfg_ack,
    output reg  [31:0] msg_cfg_rdata,
    output reg         msg_cfg_error,
    output reg  [ 7:0] msg_timeout,
    output reg  [ 3:0] msg_retry_limit,
    output reg  [ 3:0] msg_queue_depth,
    output reg         msg_reset_valid,
    input  wire        msg_reset_ready,
    output reg  [ 7:0] msg_reset_onu,
    input  wire [ 8:0] msg_free_count,
    input  wire        msg_cnt_refused,
    input  wire        msg_cnt_failed,
    input  wire        msg_cnt_up_dropped,
    input  wire        msg_cnt_bad,
    input  wire        msg_cnt_sent,
    input  wire        msg_cnt_acked,
    input  wire        msg_cnt_up_sent
);

  `include "cw_msg_defs.vh"

  localparam [8:0] ONU_LIMIT = ONU_COUNT[8:0];

  // counters
  reg [31:0] count_refused;
  reg [31:0] count_failed;
  reg [31:0] count_up_dropped;
  reg [31:0] count_bad;
  reg [31:0] count_sent;
  reg [31:0] count_acked;
  reg [31:0] count_up_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_refused <= 32'd0;
      count_failed <= 32'd0;
      count_up_dropped <= 32'd0;
      count_bad <= 32'd0;
      count_sent <= 32'd0;
      count_acked <= 32'd0;
      count_up_sent <= 32'd0;
    end else begin
      count_refused <= count_refused + msg_cnt_refused;
      count_failed <= count_failed + msg_cnt_failed;
      count_up_dropped <= count_up_dropped + msg_cnt_up_dropped;
      count_bad <= count_bad + msg_cnt_bad;
      count_sent <= count_sent + msg_cnt_sent;
      count_acked <= count_acked + msg_cnt_acked;
      count_up_sent <= count_up_sent + msg_cnt_up_sent;
    end
  end

  // access decode
  reg         cfg_done;
  reg  [31:0] read_value;
  reg         read_error;
  wire        cfg_start;
  wire        reset_write;
  wire        reset_onu_ok;

  assign cfg_start = msg_cfg_req && !msg_cfg_ack && !cfg_done && !msg_reset_valid;
  assign reset_write = msg_cfg_write && (msg_cfg_addr == MSG_REG_ONU_RESET);
  assign reset_onu_ok = ({1'b0, msg_cfg_wdata[7:0]} < ONU_LIMIT) && (msg_cfg_wdata[31:8] == 24'd0);

  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b0;
    case (msg_cfg_addr)
      MSG_REG_TIMEOUT: read_value = {24'd0, msg_timeout};
      MSG_REG_RETRY_LIMIT: read_value = {28'd0, msg_retry_limit};
      MSG_REG_QUEUE_DEPTH: read_value = {28'd0, msg_queue_depth};
      MSG_REG_ONU_RESET: read_value = 32'd0;
      MSG_REG_REFUSED: read_value = count_refused;
      MSG_REG_FAILED: read_value = count_failed;
      MSG_REG_UP_DROPPED: read_value = count_up_dropped;
      MSG_REG_CPU_BAD: read_value = count_bad;
      MSG_REG_SENT: read_value = count_sent;
      MSG_REG_ACKED: read_value = count_acked;
      MSG_REG_UP_SENT: read_value = count_up_sent;
      MSG_REG_FREE_SLOTS: read_value = {23'd0, msg_free_count};
      default: read_error = 1'b1;
    endcase
  end

  // The request may still be high in the cycle after the ack, so cfg_done
  // keeps it from starting a second access.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_cfg_ack <= 1'b0;
      msg_cfg_rdata <= 32'd0;
      msg_cfg_error <= 1'b0;
      cfg_done <= 1'b0;
      msg_timeout <= 8'd8;
      msg_retry_limit <= 4'd3;
      msg_queue_depth <= 4'd4;
      msg_reset_valid <= 1'b0;
      msg_reset_onu <= 8'd0;
    end else begin
      msg_cfg_ack <= 1'b0;
      msg_cfg_error <= 1'b0;
      cfg_done <= msg_cfg_ack;
      if (msg_reset_valid && msg_reset_ready) begin
        msg_reset_valid <= 1'b0;
        msg_cfg_ack <= 1'b1;
        msg_cfg_rdata <= 32'd0;
      end else if (cfg_start) begin
        if (reset_write && reset_onu_ok) begin
          msg_reset_valid <= 1'b1;
          msg_reset_onu   <= msg_cfg_wdata[7:0];
        end else begin
          msg_cfg_ack   <= 1'b1;
          msg_cfg_rdata <= msg_cfg_write ? 32'd0 : read_value;
          if (msg_cfg_write) begin
            case (msg_cfg_addr)
              MSG_REG_TIMEOUT: msg_timeout <= msg_cfg_wdata[7:0];
              MSG_REG_RETRY_LIMIT: msg_retry_limit <= msg_cfg_wdata[3:0];
              MSG_REG_QUEUE_DEPTH: msg_queue_depth <= msg_cfg_wdata[3:0];
              default: msg_cfg_error <= 1'b1;
            endcase
          end else begin
            msg_cfg_error <= read_error;
          end
        end
      end
    end
  end

endmodule
