// Discovery responses to equalization delays. Every quiet sub-window that the
// aligner accepts leaves its distance from the window's first unit in a table
// indexed by sequence number. Each response then goes through a six-stage
// pipeline, one at a time, that turns its position and random delay into the
// round-trip time and the equalization delay for the sequencer.
module cw_rng_disc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rng_enable,
    input  wire [ 1:0] cfg_teqd,
    input  wire        bwa_desc_valid,
    input  wire        bwa_desc_ready,
    // only the kind, start, frame and sequence fields are tapped
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [80:0] bwa_desc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        bwa_quiet_ack,
    input  wire [15:0] bwa_quiet_frame,
    input  wire [16:0] bwa_quiet_start,
    input  wire        usd_disc_valid,
    input  wire [15:0] usd_disc_seq,
    input  wire [23:0] usd_disc_position,
    input  wire [63:0] usd_disc_serial,
    input  wire [31:0] usd_disc_delay,
    input  wire        usd_disc_rate,
    output reg         rng_res_valid,
    input  wire        rng_res_ready,
    output reg  [63:0] rng_res_serial,
    output reg         rng_res_rate,
    output reg  [31:0] rng_res_eqd,
    output reg         rng_count_full,
    output reg         rng_count_stale,
    output reg         rng_count_range_error,
    output reg         rng_init_done
);

  `include "cw_params.vh"
  `include "cw_formats.vh"
  `include "cw_rng.vh"

  localparam SUB_TAG_W = CW_SEQ_W - RNG_SUB_ADDR_W;
  localparam [RNG_REL_W-1:0] FRAME_UNITS_1 = 20'd78125;
  localparam [RNG_REL_W-1:0] FRAME_UNITS_2 = 20'd156250;
  localparam [RNG_REL_W-1:0] FRAME_UNITS_3 = 20'd234375;

  // window reference
  reg         [          CW_FRAME_W-1:0] rng_ref_frame;
  reg         [           CW_UNIT_W-1:0] rng_ref_start;
  reg                                    rng_ref_valid;

  // acknowledged windows
  wire                                   rng_ack_valid;
  wire        [CW_FRAME_W+CW_UNIT_W-1:0] rng_ack_head;
  wire                                   rng_ack_match;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                   rng_ack_ready;
  wire        [                     3:0] rng_ack_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // tap stages
  reg                                    rng_t0_valid;
  reg         [            CW_SEQ_W-1:0] rng_t0_seq;
  reg         [          CW_FRAME_W-1:0] rng_t0_frame;
  reg         [           CW_UNIT_W-1:0] rng_t0_start;
  reg                                    rng_t1_valid;
  reg                                    rng_t1_ref;
  reg         [      RNG_SUB_ADDR_W-1:0] rng_t1_addr;
  reg         [           SUB_TAG_W-1:0] rng_t1_tag;
  reg         [          CW_FRAME_W-1:0] rng_t1_frames;
  reg         [           RNG_REL_W-1:0] rng_t1_units;
  reg                                    rng_t2_valid;
  reg         [      RNG_SUB_ADDR_W-1:0] rng_t2_addr;
  reg         [           RNG_SUB_W-1:0] rng_t2_data;
  reg         [           RNG_REL_W-1:0] rng_t1_frame_units;
  wire                                   rng_tap;

  // table and initialization
  reg         [      RNG_SUB_ADDR_W-1:0] rng_init_addr;
  wire                                   rng_sub_write;
  wire        [      RNG_SUB_ADDR_W-1:0] rng_sub_waddr;
  wire        [           RNG_SUB_W-1:0] rng_sub_wdata;
  wire                                   rng_sub_read;
  wire        [           RNG_SUB_W-1:0] rng_sub_rdata;

  // response queue
  wire                                   rng_q_ready;
  wire                                   rng_q_valid;
  wire        [          RNG_DISC_W-1:0] rng_q_data;
  wire                                   rng_q_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [                     2:0] rng_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                    rng_busy;

  // pipeline
  reg                                    rng_d1_valid;
  reg         [           SUB_TAG_W-1:0] rng_d1_tag;
  reg         [      RNG_POSITION_W-1:0] rng_d1_position;
  reg         [    RNG_DELAY_BITS_W-1:0] rng_d1_delay;
  reg         [        RNG_SERIAL_W-1:0] rng_d1_serial;
  reg                                    rng_d1_rate;
  reg                                    rng_d2_valid;
  reg                                    rng_d2_hit;
  reg signed  [       RNG_ARRIVAL_W-1:0] rng_d2_scaled;
  reg                                    rng_d3_valid;
  reg                                    rng_d3_hit;
  reg signed  [       RNG_ARRIVAL_W-1:0] rng_d3_arrival;
  reg                                    rng_d4_valid;
  reg                                    rng_d4_hit;
  reg signed  [           RNG_RTT_W-1:0] rng_d4_rtt;
  reg signed  [           RNG_RTT_W-1:0] rng_d4_target;
  reg                                    rng_d5_valid;
  reg                                    rng_d5_hit;
  reg                                    rng_d5_ok;
  // the range check leaves the top bits zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [           RNG_RTT_W-1:0] rng_d5_eqd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [       RNG_ARRIVAL_W-1:0] rng_d1_rel;
  wire signed [       RNG_ARRIVAL_W-1:0] rng_d1_times16;
  wire signed [       RNG_ARRIVAL_W-1:0] rng_d1_times40;

  assign rng_tap = bwa_desc_valid && bwa_desc_ready &&
      (bwa_desc_data[CW_DESC_KIND_LO+:2] == CW_DESC_KIND_QUIET);

  // Windows wait here from their acknowledgment until the aligner accepts
  // their first sub-window, because the sub-windows of the window before
  // can still be accepted after a later window's acknowledgment.
  cw_fifo #(
      .WIDTH(CW_FRAME_W + CW_UNIT_W),
      .DEPTH(RNG_ACKS_MAX)
  ) u_acks (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (bwa_quiet_ack),
      .fifo_in_ready (rng_ack_ready),
      .fifo_in_data  ({bwa_quiet_frame, bwa_quiet_start}),
      .fifo_out_valid(rng_ack_valid),
      .fifo_out_ready(rng_ack_match),
      .fifo_out_data (rng_ack_head),
      .fifo_count    (rng_ack_count)
  );

  // tapped descriptor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_t0_valid <= 1'b0;
      rng_t0_seq   <= {CW_SEQ_W{1'b0}};
      rng_t0_frame <= {CW_FRAME_W{1'b0}};
      rng_t0_start <= {CW_UNIT_W{1'b0}};
    end else begin
      rng_t0_valid <= rng_tap;
      rng_t0_seq   <= bwa_desc_data[CW_DESC_SEQ_LO+:CW_SEQ_W];
      rng_t0_frame <= bwa_desc_data[CW_DESC_FRAME_LO+:CW_FRAME_W];
      rng_t0_start <= bwa_desc_data[CW_DESC_START_LO+:CW_UNIT_W];
    end
  end

  assign rng_ack_match = rng_t0_valid && rng_ack_valid && ({rng_t0_frame, rng_t0_start} == rng_ack_head);

  // the window's first sub-window moves the reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_ref_valid <= 1'b0;
      rng_ref_frame <= {CW_FRAME_W{1'b0}};
      rng_ref_start <= {CW_UNIT_W{1'b0}};
    end else if (rng_ack_match) begin
      rng_ref_valid <= 1'b1;
      rng_ref_frame <= rng_t0_frame;
      rng_ref_start <= rng_t0_start;
    end
  end

  // tap: distance of each sub-window from the window start
  always @* begin
    case (rng_t1_frames[1:0])
      2'd1: rng_t1_frame_units = FRAME_UNITS_1;
      2'd2: rng_t1_frame_units = FRAME_UNITS_2;
      2'd3: rng_t1_frame_units = FRAME_UNITS_3;
      default: rng_t1_frame_units = {RNG_REL_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_t1_valid <= 1'b0;
      rng_t1_ref <= 1'b0;
      rng_t1_addr <= {RNG_SUB_ADDR_W{1'b0}};
      rng_t1_tag <= {SUB_TAG_W{1'b0}};
      rng_t1_frames <= {CW_FRAME_W{1'b0}};
      rng_t1_units <= {RNG_REL_W{1'b0}};
      rng_t2_valid <= 1'b0;
      rng_t2_addr <= {RNG_SUB_ADDR_W{1'b0}};
      rng_t2_data <= {RNG_SUB_W{1'b0}};
    end else begin
      rng_t1_valid <= rng_t0_valid;
      rng_t1_ref   <= rng_ref_valid || rng_ack_match;
      rng_t1_addr  <= rng_t0_seq[RNG_SUB_ADDR_W-1:0];
      rng_t1_tag   <= rng_t0_seq[RNG_SUB_ADDR_W+:SUB_TAG_W];
      if (rng_ack_match) begin
        rng_t1_frames <= {CW_FRAME_W{1'b0}};
        rng_t1_units  <= {RNG_REL_W{1'b0}};
      end else begin
        rng_t1_frames <= rng_t0_frame - rng_ref_frame;
        rng_t1_units  <= {{(RNG_REL_W - CW_UNIT_W) {1'b0}}, rng_t0_start} -
            {{(RNG_REL_W - CW_UNIT_W) {1'b0}}, rng_ref_start};
      end
      rng_t2_valid <= rng_t1_valid;
      rng_t2_addr <= rng_t1_addr;
      rng_t2_data <= {
        rng_t1_ref && (rng_t1_frames[CW_FRAME_W-1:2] == {(CW_FRAME_W - 2) {1'b0}}),
        rng_t1_tag,
        rng_t1_frame_units + rng_t1_units
      };
    end
  end

  // clear the table after reset, then take tap writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_init_addr <= {RNG_SUB_ADDR_W{1'b0}};
      rng_init_done <= 1'b0;
    end else if (!rng_init_done) begin
      rng_init_addr <= rng_init_addr + 1'b1;
      if (rng_init_addr == {RNG_SUB_ADDR_W{1'b1}}) begin
        rng_init_done <= 1'b1;
      end
    end
  end

  assign rng_sub_write = !rng_init_done || rng_t2_valid;
  assign rng_sub_waddr = rng_init_done ? rng_t2_addr : rng_init_addr;
  assign rng_sub_wdata = rng_init_done ? rng_t2_data : {RNG_SUB_W{1'b0}};

  cw_ram_1r1w #(
      .WIDTH(RNG_SUB_W),
      .DEPTH(RNG_SUB_DEPTH)
  ) u_sub (
      .clk      (clk),
      .ram_read (rng_sub_read),
      .ram_raddr(rng_q_data[RNG_DISC_W-CW_SEQ_W+:RNG_SUB_ADDR_W]),
      .ram_rdata(rng_sub_rdata),
      .ram_write(rng_sub_write),
      .ram_waddr(rng_sub_waddr),
      .ram_wdata(rng_sub_wdata)
  );

  // response queue, packed {seq, position, serial, delay, rate}
  cw_fifo #(
      .WIDTH(RNG_DISC_W),
      .DEPTH(4)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(usd_disc_valid && rng_enable),
      .fifo_in_ready(rng_q_ready),
      .fifo_in_data({
        usd_disc_seq, usd_disc_position, usd_disc_serial, usd_disc_delay, usd_disc_rate
      }),
      .fifo_out_valid(rng_q_valid),
      .fifo_out_ready(rng_q_pop),
      .fifo_out_data(rng_q_data),
      .fifo_count(rng_q_count)
  );

  assign rng_q_pop = rng_q_valid && !rng_busy && rng_init_done;
  assign rng_sub_read = rng_q_pop;

  // scale the sub-window distance by 16 or 40 bits per unit
  assign rng_d1_rel = {
    {(RNG_ARRIVAL_W - RNG_REL_W) {rng_sub_rdata[RNG_REL_W-1]}}, rng_sub_rdata[RNG_REL_W-1:0]
  };
  assign rng_d1_times16 = rng_d1_rel <<< 4;
  assign rng_d1_times40 = (rng_d1_rel <<< 5) + (rng_d1_rel <<< 3);

  // pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_busy <= 1'b0;
      rng_d1_valid <= 1'b0;
      rng_d1_tag <= {SUB_TAG_W{1'b0}};
      rng_d1_position <= {RNG_POSITION_W{1'b0}};
      rng_d1_delay <= {RNG_DELAY_BITS_W{1'b0}};
      rng_d1_serial <= {RNG_SERIAL_W{1'b0}};
      rng_d1_rate <= 1'b0;
      rng_d2_valid <= 1'b0;
      rng_d2_hit <= 1'b0;
      rng_d2_scaled <= {RNG_ARRIVAL_W{1'b0}};
      rng_d3_valid <= 1'b0;
      rng_d3_hit <= 1'b0;
      rng_d3_arrival <= {RNG_ARRIVAL_W{1'b0}};
      rng_d4_valid <= 1'b0;
      rng_d4_hit <= 1'b0;
      rng_d4_rtt <= {RNG_RTT_W{1'b0}};
      rng_d4_target <= {RNG_RTT_W{1'b0}};
      rng_d5_valid <= 1'b0;
      rng_d5_hit <= 1'b0;
      rng_d5_ok <= 1'b0;
      rng_d5_eqd <= {RNG_RTT_W{1'b0}};
      rng_res_valid <= 1'b0;
      rng_res_serial <= {RNG_SERIAL_W{1'b0}};
      rng_res_rate <= 1'b0;
      rng_res_eqd <= {RNG_EQD_W{1'b0}};
      rng_count_full <= 1'b0;
      rng_count_stale <= 1'b0;
      rng_count_range_error <= 1'b0;
    end else begin
      rng_count_full <= usd_disc_valid && rng_enable && !rng_q_ready;
      rng_count_stale <= 1'b0;
      rng_count_range_error <= 1'b0;

      // d1: table read, fields
      rng_d1_valid <= rng_q_pop;
      if (rng_q_pop) begin
        rng_busy <= 1'b1;
        rng_d1_tag <= rng_q_data[RNG_DISC_W-1-:SUB_TAG_W];
        rng_d1_position <= rng_q_data[RNG_DISC_W-CW_SEQ_W-1-:RNG_POSITION_W];
        rng_d1_serial <= rng_q_data[RNG_DELAY_BITS_W+1+:RNG_SERIAL_W];
        rng_d1_delay <= rng_q_data[1+:RNG_DELAY_BITS_W];
        rng_d1_rate <= rng_q_data[0];
      end

      // d2: sequence check and scaling
      rng_d2_valid <= rng_d1_valid;
      rng_d2_hit <= rng_sub_rdata[RNG_SUB_W-1] &&
          (rng_sub_rdata[RNG_REL_W+:SUB_TAG_W] == rng_d1_tag);
      rng_d2_scaled <= rng_d1_rate ? rng_d1_times40 : rng_d1_times16;

      // d3: arrival position
      rng_d3_valid <= rng_d2_valid;
      rng_d3_hit <= rng_d2_hit;
      rng_d3_arrival <= rng_d2_scaled + $signed(
          {{(RNG_ARRIVAL_W - RNG_POSITION_W) {1'b0}}, rng_d1_position}
      );

      // d4: round-trip time and target
      rng_d4_valid <= rng_d3_valid;
      rng_d4_hit <= rng_d3_hit;
      rng_d4_rtt <= {{(RNG_RTT_W - RNG_ARRIVAL_W) {rng_d3_arrival[RNG_ARRIVAL_W-1]}}, rng_d3_arrival} -
          $signed(
          {{(RNG_RTT_W - RNG_DELAY_BITS_W) {1'b0}}, rng_d1_delay}
      );
      case ({
        rng_d1_rate, cfg_teqd
      })
        3'b001:  rng_d4_target <= 34'sd1250000;
        3'b010:  rng_d4_target <= 34'sd2500000;
        3'b011:  rng_d4_target <= 34'sd3750000;
        3'b101:  rng_d4_target <= 34'sd3125000;
        3'b110:  rng_d4_target <= 34'sd6250000;
        3'b111:  rng_d4_target <= 34'sd9375000;
        default: rng_d4_target <= 34'sd0;
      endcase

      // d5: equalization delay and range
      rng_d5_valid <= rng_d4_valid;
      rng_d5_hit <= rng_d4_hit;
      rng_d5_ok <= !rng_d4_rtt[RNG_RTT_W-1] && (rng_d4_rtt <= rng_d4_target);
      rng_d5_eqd <= rng_d4_target - rng_d4_rtt;

      // d6: hand-off
      if (rng_d5_valid) begin
        if (!rng_d5_hit) begin
          rng_count_stale <= 1'b1;
          rng_busy <= 1'b0;
        end else if (!rng_d5_ok) begin
          rng_count_range_error <= 1'b1;
          rng_busy <= 1'b0;
        end else begin
          rng_res_valid <= 1'b1;
          rng_res_serial <= rng_d1_serial;
          rng_res_rate <= rng_d1_rate;
          rng_res_eqd <= rng_d5_eqd[RNG_EQD_W-1:0];
        end
      end
      if (rng_res_valid && rng_res_ready) begin
        rng_res_valid <= 1'b0;
        rng_busy <= 1'b0;
      end
    end
  end

endmodule
