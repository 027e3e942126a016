// Message engine ingress. CPU transfers and ranging messages are written into
// a pool slot taken at the header, then handed to the queue logic as one
// enqueue request, which accepts, refuses or discards them. A malformed CPU
// transfer still ends in a request, so that its slot comes back. Ranging goes
// first between CPU transfers, and nothing new is taken while a request waits.
module cw_msg_ingress #(
    parameter ONU_COUNT  = 128,
    parameter KEPT_SLOTS = 16
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        msg_ready,
    input  wire        msg_room,
    input  wire        s_cpu_tvalid,
    output wire        s_cpu_tready,
    input  wire [63:0] s_cpu_tdata,
    input  wire        s_cpu_tlast,
    input  wire        rng_msg_valid,
    output wire        rng_msg_ready,
    input  wire [ 7:0] rng_msg_onu,
    input  wire [ 7:0] rng_msg_type,
    input  wire [95:0] rng_msg_payload,
    input  wire        msg_free_valid,
    input  wire [ 8:0] msg_free_count,
    output wire        msg_free_pop,
    input  wire [ 7:0] msg_free_slot,
    output reg         msg_pool_write,
    output reg  [10:0] msg_pool_waddr,
    output reg  [63:0] msg_pool_wdata,
    output reg         msg_enq_valid,
    input  wire        msg_enq_ready,
    output reg  [ 7:0] msg_enq_onu,
    output reg  [ 7:0] msg_enq_slot,
    output reg         msg_enq_noslot,
    output reg         msg_enq_bad,
    output reg         msg_enq_ranging,
    output reg         msg_enq_assign,
    output reg         msg_enq_urgent,
    output reg         msg_enq_bcast,
    output reg         msg_enq_delay,
    output reg         msg_enq_deactivate,
    output reg  [ 7:0] msg_enq_assign_onu
);

  `include "cw_msg_defs.vh"

  localparam [8:0] ONU_LIMIT = ONU_COUNT[8:0];
  localparam [8:0] KEPT = KEPT_SLOTS[8:0];

  localparam [1:0] ING_IDLE = 2'd0;
  localparam [1:0] ING_CPU = 2'd1;
  localparam [1:0] ING_DRAIN = 2'd2;
  localparam [1:0] ING_RNG = 2'd3;

  reg  [ 1:0] ing_state;
  reg  [ 2:0] ing_beat;
  reg         ing_ok;
  reg         ing_have_slot;
  reg  [ 2:0] ing_rng_word;
  reg  [95:0] ing_rng_payload;
  reg  [ 7:0] ing_rng_type;

  wire        ing_open;
  wire        ing_rng_go;
  wire        ing_take_rng;
  wire        ing_take_cpu;
  wire        ing_cpu_beat;
  wire        ing_onu_ok_cpu;
  wire        ing_onu_ok_rng;
  wire        ing_assign;
  wire        ing_bcast_cpu;
  wire        ing_bcast_rng;
  wire        ing_unicast_rng;
  wire        ing_cpu_slot;

  assign ing_open = msg_ready && (ing_state == ING_IDLE) && !msg_enq_valid && msg_room;

  // A ranging message waits for a free slot rather than being refused, so a
  // deactivate is never lost to a full pool. While it waits, CPU transfers
  // are still taken and refused, so the CPU channel never blocks.
  assign ing_rng_go = rng_msg_valid && (msg_free_valid || !ing_onu_ok_rng);
  assign ing_take_rng = ing_open && ing_rng_go;
  assign rng_msg_ready = ing_take_rng;
  assign s_cpu_tready = (ing_open && !ing_rng_go) || (ing_state == ING_CPU) ||
      (ing_state == ING_DRAIN);
  assign ing_cpu_beat = s_cpu_tvalid && s_cpu_tready;
  assign ing_take_cpu = ing_cpu_beat && (ing_state == ING_IDLE);

  // ONU 0xFF is the broadcast address unless header bit 32 asks for ONU 255;
  // ranging's delay and deactivate are always unicast
  assign ing_bcast_cpu = (s_cpu_tdata[55:48] == MSG_ONU_ALL) && !s_cpu_tdata[32];
  assign ing_unicast_rng = (rng_msg_type == MSG_TYPE_DELAY) || (rng_msg_type == MSG_TYPE_DEACTIVATE);
  assign ing_bcast_rng = (rng_msg_onu == MSG_ONU_ALL) && !ing_unicast_rng;
  assign ing_onu_ok_cpu = ing_bcast_cpu || ({1'b0, s_cpu_tdata[55:48]} < ONU_LIMIT);
  assign ing_onu_ok_rng = ing_bcast_rng || ({1'b0, rng_msg_onu} < ONU_LIMIT);
  assign ing_assign = (rng_msg_type == MSG_TYPE_ASSIGN) &&
      ({1'b0, rng_msg_payload[71:64]} < ONU_LIMIT);

  // A slot is taken at the header of every transfer and ranging message. A
  // CPU transfer leaves the last KEPT_SLOTS free slots to ranging.
  assign ing_cpu_slot = (msg_free_count > KEPT);
  assign msg_free_pop = msg_free_valid && ((ing_take_cpu && ing_cpu_slot) ||
      (ing_take_rng && ing_onu_ok_rng));

  // transfer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_state <= ING_IDLE;
      ing_beat <= 3'd0;
      ing_ok <= 1'b0;
      ing_have_slot <= 1'b0;
      ing_rng_word <= 3'd0;
      msg_enq_valid <= 1'b0;
    end else begin
      if (msg_enq_valid && msg_enq_ready) begin
        msg_enq_valid <= 1'b0;
      end

      case (ing_state)
        ING_IDLE: begin
          if (ing_take_rng) begin
            ing_have_slot <= msg_free_pop;
            ing_rng_word  <= 3'd0;
            if (msg_free_pop) begin
              ing_state <= ING_RNG;
            end else begin
              msg_enq_valid <= 1'b1;
            end
          end else if (ing_take_cpu) begin
            ing_have_slot <= msg_free_pop;
            ing_ok <= (s_cpu_tdata[63:56] == MSG_TYPE_SEND) && ing_onu_ok_cpu;
            ing_beat <= 3'd1;
            if (s_cpu_tlast) begin
              msg_enq_valid <= 1'b1;
            end else begin
              ing_state <= ING_CPU;
            end
          end
        end

        // data beats 1 to 6
        ING_CPU: begin
          if (ing_cpu_beat) begin
            ing_beat <= ing_beat + 1'b1;
            if ((ing_beat == 3'd1) && (s_cpu_tdata[15:8] == 8'd0)) begin
              ing_ok <= 1'b0;
            end
            if (s_cpu_tlast) begin
              ing_state <= ING_IDLE;
              msg_enq_valid <= 1'b1;
            end else if (ing_beat == 3'd6) begin
              ing_state <= ING_DRAIN;
            end
          end
        end

        // a transfer longer than seven beats runs to its tlast
        ING_DRAIN: begin
          if (ing_cpu_beat && s_cpu_tlast) begin
            ing_state <= ING_IDLE;
            msg_enq_valid <= 1'b1;
          end
        end

        ING_RNG: begin
          ing_rng_word <= ing_rng_word + 1'b1;
          if (ing_rng_word == MSG_SLOT_WORDS - 1) begin
            ing_state <= ING_IDLE;
            msg_enq_valid <= 1'b1;
          end
        end

        default: ing_state <= ING_IDLE;
      endcase
    end
  end

  // request fields, captured at the header and settled at the end
  always @(posedge clk) begin
    if (ing_take_rng) begin
      msg_enq_onu <= rng_msg_onu;
      msg_enq_slot <= msg_free_slot;
      msg_enq_noslot <= !msg_free_pop;
      msg_enq_bad <= 1'b0;
      msg_enq_ranging <= 1'b1;
      msg_enq_assign <= ing_assign && ing_onu_ok_rng;
      msg_enq_urgent <= ing_unicast_rng;
      msg_enq_bcast <= ing_bcast_rng;
      msg_enq_delay <= (rng_msg_type == MSG_TYPE_DELAY);
      msg_enq_deactivate <= (rng_msg_type == MSG_TYPE_DEACTIVATE);
      msg_enq_assign_onu <= rng_msg_payload[71:64];
      ing_rng_payload <= rng_msg_payload;
      ing_rng_type <= rng_msg_type;
    end else if (ing_take_cpu) begin
      msg_enq_onu <= s_cpu_tdata[55:48];
      msg_enq_slot <= msg_free_slot;
      msg_enq_noslot <= !msg_free_pop;
      msg_enq_bad <= s_cpu_tlast;
      msg_enq_ranging <= 1'b0;
      msg_enq_assign <= 1'b0;
      msg_enq_urgent <= 1'b0;
      msg_enq_bcast <= ing_bcast_cpu;
      msg_enq_delay <= 1'b0;
      msg_enq_deactivate <= 1'b0;
    end else if ((ing_state == ING_CPU) && ing_cpu_beat && s_cpu_tlast) begin
      msg_enq_bad <= !(ing_ok && (ing_beat == 3'd6));
    end else if ((ing_state == ING_DRAIN) && ing_cpu_beat && s_cpu_tlast) begin
      msg_enq_bad <= 1'b1;
    end
  end

  // pool writes: CPU data beats, or the ranging message word by word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_pool_write <= 1'b0;
    end else begin
      msg_pool_write <= ((ing_state == ING_CPU) && ing_cpu_beat && ing_have_slot) ||
          (ing_state == ING_RNG);
    end
  end

  always @(posedge clk) begin
    if (ing_state == ING_RNG) begin
      msg_pool_waddr <= {msg_enq_slot, ing_rng_word};
      case (ing_rng_word)
        3'd0: msg_pool_wdata <= {ing_rng_payload[31:0], 16'd0, ing_rng_type, msg_enq_onu};
        3'd1: msg_pool_wdata <= ing_rng_payload[95:32];
        default: msg_pool_wdata <= 64'd0;
      endcase
    end else begin
      msg_pool_waddr <= {msg_enq_slot, ing_beat - 3'd1};
      msg_pool_wdata <= s_cpu_tdata;
    end
  end

endmodule
