// Message engine. Downstream messages from the CPU and from ranging are kept
// in per-ONU queues in a shared pool of 256 slots, sent to the framer with at
// most one unacknowledged message per ONU, retired by the acknowledgment in
// the burst header and retried after a time-out. Upstream messages, discovery
// responses and the engine's events leave on the CPU channel.
module cw_msg #(
    parameter ONU_COUNT = 128
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_cpu_tvalid,
    output wire         s_cpu_tready,
    input  wire [ 63:0] s_cpu_tdata,
    input  wire         s_cpu_tlast,
    output wire         m_cpu_tvalid,
    input  wire         m_cpu_tready,
    output wire [ 63:0] m_cpu_tdata,
    output wire         m_cpu_tlast,
    output wire         msg_ds_valid,
    input  wire         msg_ds_ready,
    output wire [255:0] msg_ds_data,
    output wire [  7:0] msg_ds_count,
    input  wire         msg_ds_taken,
    input  wire         dsf_sync,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 50:0] dsf_sync_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         usd_bh_valid,
    input  wire [  7:0] usd_bh_onu,
    input  wire [  7:0] usd_bh_ack,
    input  wire         usd_bh_ack_valid,
    input  wire         usd_msg_valid,
    output wire         usd_msg_ready,
    input  wire [ 63:0] usd_msg_data,
    input  wire [  7:0] usd_msg_onu,
    input  wire         usd_msg_last,
    input  wire         usd_disc_valid,
    input  wire [ 15:0] usd_disc_seq,
    input  wire [ 23:0] usd_disc_position,
    input  wire [ 63:0] usd_disc_serial,
    input  wire [ 31:0] usd_disc_delay,
    input  wire         usd_disc_rate,
    input  wire         rng_msg_valid,
    output wire         rng_msg_ready,
    input  wire [  7:0] rng_msg_onu,
    input  wire [  7:0] rng_msg_type,
    input  wire [ 95:0] rng_msg_payload,
    output wire         msg_rng_valid,
    output wire [  7:0] msg_rng_onu,
    output wire [  1:0] msg_rng_event,
    output wire         msg_rng_kind,
    output wire [  3:0] msg_rng_age,
    input  wire         msg_cfg_req,
    input  wire         msg_cfg_write,
    input  wire [ 19:0] msg_cfg_addr,
    input  wire [ 31:0] msg_cfg_wdata,
    output wire         msg_cfg_ack,
    output wire [ 31:0] msg_cfg_rdata,
    output wire         msg_cfg_error,
    output wire         msg_init_done
);

  `include "cw_msg_defs.vh"

  localparam EVENT_DEPTH = MSG_EVENT_DEPTH;
  localparam EVENT_COUNT_W = $clog2(EVENT_DEPTH + 4);

  // frame of the last sync
  reg [31:0] msg_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_frame <= 32'd0;
    end else if (dsf_sync) begin
      msg_frame <= dsf_sync_frame[31:0];
    end
  end

  // registers
  wire [7:0] msg_timeout;
  wire [3:0] msg_retry_limit;
  wire [3:0] msg_queue_depth;
  wire       msg_reset_valid;
  wire       msg_reset_ready;
  wire [7:0] msg_reset_onu;
  wire [8:0] msg_free_count;
  wire       msg_cnt_refused;
  wire       msg_cnt_failed;
  wire       msg_cnt_up_dropped;
  wire       msg_cnt_bad;
  wire       msg_cnt_sent;
  wire       msg_cnt_acked;
  wire       msg_cnt_up_sent;

  cw_msg_regs #(
      .ONU_COUNT(ONU_COUNT)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .msg_cfg_req       (msg_cfg_req),
      .msg_cfg_write     (msg_cfg_write),
      .msg_cfg_addr      (msg_cfg_addr),
      .msg_cfg_wdata     (msg_cfg_wdata),
      .msg_cfg_ack       (msg_cfg_ack),
      .msg_cfg_rdata     (msg_cfg_rdata),
      .msg_cfg_error     (msg_cfg_error),
      .msg_timeout       (msg_timeout),
      .msg_retry_limit   (msg_retry_limit),
      .msg_queue_depth   (msg_queue_depth),
      .msg_reset_valid   (msg_reset_valid),
      .msg_reset_ready   (msg_reset_ready),
      .msg_reset_onu     (msg_reset_onu),
      .msg_free_count    (msg_free_count),
      .msg_cnt_refused   (msg_cnt_refused),
      .msg_cnt_failed    (msg_cnt_failed),
      .msg_cnt_up_dropped(msg_cnt_up_dropped),
      .msg_cnt_bad       (msg_cnt_bad),
      .msg_cnt_sent      (msg_cnt_sent),
      .msg_cnt_acked     (msg_cnt_acked),
      .msg_cnt_up_sent   (msg_cnt_up_sent)
  );

  // message pool
  wire        msg_pool_write;
  wire [10:0] msg_pool_waddr;
  wire [63:0] msg_pool_wdata;
  wire        msg_pool_read;
  wire [10:0] msg_pool_raddr;
  wire [63:0] msg_pool_rdata;

  cw_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(MSG_POOL_SLOTS * 8)
  ) u_pool_ram (
      .clk      (clk),
      .ram_read (msg_pool_read),
      .ram_raddr(msg_pool_raddr),
      .ram_rdata(msg_pool_rdata),
      .ram_write(msg_pool_write),
      .ram_waddr(msg_pool_waddr),
      .ram_wdata(msg_pool_wdata)
  );

  // ingress
  wire       msg_room;
  wire       msg_free_valid;
  wire       msg_free_pop;
  wire [7:0] msg_free_slot;
  wire       msg_enq_valid;
  wire       msg_enq_ready;
  wire [7:0] msg_enq_onu;
  wire [7:0] msg_enq_slot;
  wire       msg_enq_noslot;
  wire       msg_enq_bad;
  wire       msg_enq_ranging;
  wire       msg_enq_assign;
  wire       msg_enq_urgent;
  wire       msg_enq_bcast;
  wire       msg_enq_delay;
  wire       msg_enq_deactivate;
  wire [7:0] msg_enq_assign_onu;

  cw_msg_ingress #(
      .ONU_COUNT (ONU_COUNT),
      .KEPT_SLOTS(MSG_KEPT_SLOTS)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .msg_ready         (msg_init_done),
      .msg_room          (msg_room),
      .s_cpu_tvalid      (s_cpu_tvalid),
      .s_cpu_tready      (s_cpu_tready),
      .s_cpu_tdata       (s_cpu_tdata),
      .s_cpu_tlast       (s_cpu_tlast),
      .rng_msg_valid     (rng_msg_valid),
      .rng_msg_ready     (rng_msg_ready),
      .rng_msg_onu       (rng_msg_onu),
      .rng_msg_type      (rng_msg_type),
      .rng_msg_payload   (rng_msg_payload),
      .msg_free_valid    (msg_free_valid),
      .msg_free_count    (msg_free_count),
      .msg_free_pop      (msg_free_pop),
      .msg_free_slot     (msg_free_slot),
      .msg_pool_write    (msg_pool_write),
      .msg_pool_waddr    (msg_pool_waddr),
      .msg_pool_wdata    (msg_pool_wdata),
      .msg_enq_valid     (msg_enq_valid),
      .msg_enq_ready     (msg_enq_ready),
      .msg_enq_onu       (msg_enq_onu),
      .msg_enq_slot      (msg_enq_slot),
      .msg_enq_noslot    (msg_enq_noslot),
      .msg_enq_bad       (msg_enq_bad),
      .msg_enq_ranging   (msg_enq_ranging),
      .msg_enq_assign    (msg_enq_assign),
      .msg_enq_urgent    (msg_enq_urgent),
      .msg_enq_bcast     (msg_enq_bcast),
      .msg_enq_delay     (msg_enq_delay),
      .msg_enq_deactivate(msg_enq_deactivate),
      .msg_enq_assign_onu(msg_enq_assign_onu)
  );

  // queues
  wire                     msg_tx_room;
  wire                     msg_tx_valid;
  wire [              7:0] msg_tx_slot;
  wire [              7:0] msg_tx_onu;
  wire [              7:0] msg_tx_seq;
  wire [              7:0] msg_tx_flags;
  wire [EVENT_COUNT_W-1:0] msg_ev_count;
  wire                     msg_ev_valid;
  wire [     MSG_EV_W-1:0] msg_ev_data;

  cw_msg_queue #(
      .ONU_COUNT  (ONU_COUNT),
      .EVENT_DEPTH(EVENT_DEPTH),
      .POOL_SLOTS (MSG_POOL_SLOTS),
      .FREE_DELAY (MSG_FREE_DELAY)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .msg_init_done     (msg_init_done),
      .msg_timeout       (msg_timeout),
      .msg_retry_limit   (msg_retry_limit),
      .msg_queue_depth   (msg_queue_depth),
      .msg_reset_valid   (msg_reset_valid),
      .msg_reset_ready   (msg_reset_ready),
      .msg_reset_onu     (msg_reset_onu),
      .dsf_sync          (dsf_sync),
      .msg_frame         (dsf_sync ? dsf_sync_frame[31:0] : msg_frame),
      .msg_enq_valid     (msg_enq_valid),
      .msg_enq_ready     (msg_enq_ready),
      .msg_enq_onu       (msg_enq_onu),
      .msg_enq_slot      (msg_enq_slot),
      .msg_enq_noslot    (msg_enq_noslot),
      .msg_enq_bad       (msg_enq_bad),
      .msg_enq_ranging   (msg_enq_ranging),
      .msg_enq_assign    (msg_enq_assign),
      .msg_enq_urgent    (msg_enq_urgent),
      .msg_enq_bcast     (msg_enq_bcast),
      .msg_enq_delay     (msg_enq_delay),
      .msg_enq_deactivate(msg_enq_deactivate),
      .msg_enq_assign_onu(msg_enq_assign_onu),
      .usd_bh_valid      (usd_bh_valid),
      .usd_bh_onu        (usd_bh_onu),
      .usd_bh_ack        (usd_bh_ack),
      .usd_bh_ack_valid  (usd_bh_ack_valid),
      .msg_free_valid    (msg_free_valid),
      .msg_free_pop      (msg_free_pop),
      .msg_free_slot     (msg_free_slot),
      .msg_free_count    (msg_free_count),
      .msg_tx_room       (msg_tx_room),
      .msg_tx_valid      (msg_tx_valid),
      .msg_tx_slot       (msg_tx_slot),
      .msg_tx_onu        (msg_tx_onu),
      .msg_tx_seq        (msg_tx_seq),
      .msg_tx_flags      (msg_tx_flags),
      .msg_ev_count      (msg_ev_count),
      .msg_ev_valid      (msg_ev_valid),
      .msg_ev_data       (msg_ev_data),
      .msg_rng_valid     (msg_rng_valid),
      .msg_rng_onu       (msg_rng_onu),
      .msg_rng_event     (msg_rng_event),
      .msg_rng_kind      (msg_rng_kind),
      .msg_rng_age       (msg_rng_age),
      .msg_room          (msg_room),
      .msg_cnt_refused   (msg_cnt_refused),
      .msg_cnt_failed    (msg_cnt_failed),
      .msg_cnt_bad       (msg_cnt_bad),
      .msg_cnt_sent      (msg_cnt_sent),
      .msg_cnt_acked     (msg_cnt_acked)
  );

  // egress to the framer
  cw_msg_egress u_egress (
      .clk           (clk),
      .rst_n         (rst_n),
      .msg_tx_valid  (msg_tx_valid),
      .msg_tx_slot   (msg_tx_slot),
      .msg_tx_onu    (msg_tx_onu),
      .msg_tx_seq    (msg_tx_seq),
      .msg_tx_flags  (msg_tx_flags),
      .msg_tx_room   (msg_tx_room),
      .msg_pool_read (msg_pool_read),
      .msg_pool_raddr(msg_pool_raddr),
      .msg_pool_rdata(msg_pool_rdata),
      .msg_ds_valid  (msg_ds_valid),
      .msg_ds_ready  (msg_ds_ready),
      .msg_ds_data   (msg_ds_data),
      .msg_ds_count  (msg_ds_count),
      .msg_ds_taken  (msg_ds_taken)
  );

  // transfers to the CPU
  cw_msg_cpu_out #(
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_cpu_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .msg_ready         (msg_init_done),
      .msg_frame         (msg_frame),
      .msg_ev_valid      (msg_ev_valid),
      .msg_ev_data       (msg_ev_data),
      .msg_ev_count      (msg_ev_count),
      .usd_msg_valid     (usd_msg_valid),
      .usd_msg_ready     (usd_msg_ready),
      .usd_msg_data      (usd_msg_data),
      .usd_msg_onu       (usd_msg_onu),
      .usd_msg_last      (usd_msg_last),
      .usd_disc_valid    (usd_disc_valid),
      .usd_disc_seq      (usd_disc_seq),
      .usd_disc_position (usd_disc_position),
      .usd_disc_serial   (usd_disc_serial),
      .usd_disc_delay    (usd_disc_delay),
      .usd_disc_rate     (usd_disc_rate),
      .m_cpu_tvalid      (m_cpu_tvalid),
      .m_cpu_tready      (m_cpu_tready),
      .m_cpu_tdata       (m_cpu_tdata),
      .m_cpu_tlast       (m_cpu_tlast),
      .msg_cnt_up_dropped(msg_cnt_up_dropped),
      .msg_cnt_up_sent   (msg_cnt_up_sent)
  );

endmodule
