// Skid buffer: a ready/valid register slice at full throughput whose outputs,
// ready included, all come straight from registers, so that no logic of the
// sender and the receiver meets on one path. A word waits in the spare
// register while the receiver holds ready low; the sender sees ready fall one
// cycle later, which the spare covers.
module cw_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             skid_in_valid,
    output wire             skid_in_ready,
    input  wire [WIDTH-1:0] skid_in_data,
    output wire             skid_out_valid,
    input  wire             skid_out_ready,
    output wire [WIDTH-1:0] skid_out_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              spare_valid_q;
  reg  [WIDTH-1:0] spare_data_q;
  reg              in_ready_q;

  // the output register takes a new word whenever it is empty or read
  wire             out_load = !out_valid_q || skid_out_ready;
  wire             in_take = skid_in_valid && skid_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      in_ready_q    <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q   <= spare_valid_q || in_take;
        spare_valid_q <= 1'b0;
        in_ready_q    <= 1'b1;
      end else if (in_take) begin
        spare_valid_q <= 1'b1;
        in_ready_q    <= 1'b0;
      end else begin
        in_ready_q <= !spare_valid_q;
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_data_q <= spare_valid_q ? spare_data_q : skid_in_data;
    end
    if (!out_load && in_take) begin
      spare_data_q <= skid_in_data;
    end
  end

  assign skid_in_ready  = in_ready_q;
  assign skid_out_valid = out_valid_q;
  assign skid_out_data  = out_data_q;

endmodule
