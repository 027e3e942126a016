// Port cover points of cw_olt: backpressure, resets in traffic, first access after ready
module cw_olt_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        s_ds_tvalid,
    input logic        s_ds_tready,
    input logic        s_ds_tlast,
    input logic [11:0] s_ds_tuser,
    input logic        m_us_tvalid,
    input logic        m_us_tready,
    input logic        ser_valid,
    input logic        ser_ready,
    input logic        rx_valid,
    input logic        rx_start,
    input logic        win_valid,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic        s_cpu_tvalid,
    input logic        s_cpu_tready,
    input logic        m_cpu_tvalid,
    input logic        m_cpu_tready,
    input logic [63:0] m_cpu_tdata,
    input logic        m_cpu_tlast,
    input logic        block_ready
);

  // backpressure on every ready/valid port
  s_ds_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_ds_tvalid && !s_ds_tready);
  m_us_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_us_tvalid && !m_us_tready);
  ser_held :
  cover property (@(posedge clk) disable iff (!rst_n) ser_valid && !ser_ready);
  s_cpu_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_cpu_tvalid && !s_cpu_tready);
  m_cpu_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_cpu_tvalid && !m_cpu_tready);
  apb_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  // reset in mid-traffic, per port
  logic ds_busy, us_busy, ser_busy, rx_busy, cpu_in_busy, cpu_out_busy, apb_busy;
  always_ff @(posedge clk) begin
    ds_busy <= s_ds_tvalid;
    us_busy <= m_us_tvalid;
    ser_busy <= ser_valid && ser_ready;
    rx_busy <= rx_valid;
    cpu_in_busy <= s_cpu_tvalid;
    cpu_out_busy <= m_cpu_tvalid;
    apb_busy <= psel;
  end

  reset_in_ds_traffic :
  cover property (@(posedge clk) $fell(rst_n) && ds_busy);
  reset_in_us_traffic :
  cover property (@(posedge clk) $fell(rst_n) && us_busy);
  reset_in_line_traffic :
  cover property (@(posedge clk) $fell(rst_n) && ser_busy);
  reset_in_burst :
  cover property (@(posedge clk) $fell(rst_n) && rx_busy);
  reset_in_cpu_transfer :
  cover property (@(posedge clk) $fell(rst_n) && cpu_in_busy);
  reset_in_cpu_event :
  cover property (@(posedge clk) $fell(rst_n) && cpu_out_busy);
  reset_in_apb_transfer :
  cover property (@(posedge clk) $fell(rst_n) && apb_busy);
  reset_before_ready :
  cover property (@(posedge clk) $fell(rst_n) && !block_ready);

  // Accesses in the first cycle that each port can take one after a reset.
  // A port that never opened since the reset has its flag still set.
  logic ds_closed, cpu_closed, apb_closed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_closed  <= 1'b1;
      cpu_closed <= 1'b1;
      apb_closed <= 1'b1;
    end else begin
      if (s_ds_tready) ds_closed <= 1'b0;
      if (s_cpu_tready) cpu_closed <= 1'b0;
      if (block_ready) apb_closed <= 1'b0;
    end
  end

  ds_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ds_closed && s_ds_tready && s_ds_tvalid);
  cpu_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) cpu_closed && s_cpu_tready && s_cpu_tvalid);
  apb_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) apb_closed && block_ready && psel && !penable);

  // serializer gaps, counted in cycles of ready low after the first word
  int  gap;
  logic line_started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= 0;
      line_started <= 1'b0;
    end else begin
      if (ser_valid && ser_ready) line_started <= 1'b1;
      gap <= ser_ready ? 0 : gap + 1;
    end
  end

  ser_gap_1 :
  cover property (@(posedge clk) disable iff (!rst_n) line_started && ser_ready && gap == 1);
  ser_gap_32 :
  cover property (@(posedge clk) disable iff (!rst_n) line_started && ser_ready && gap == 32);
  ser_gap_64 :
  cover property (@(posedge clk) disable iff (!rst_n) line_started && ser_ready && gap == 64);

  // Window commands ahead of the receiver, counted as the aligner's checker
  // does: one per command, less one per burst start
  int windows;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) windows <= 0;
    else windows <= windows + (win_valid ? 1 : 0) - ((rx_valid && rx_start && windows > 0) ? 1 : 0);
  end

  windows_1 :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && windows == 0);
  windows_32 :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && windows == 31);
  windows_64 :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && windows == 63);

  // two frames of one port ID in a row from the fabric
  logic ds_first;
  logic ds_seen;
  logic [11:0] ds_port;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_first <= 1'b1;
      ds_seen  <= 1'b0;
      ds_port  <= '0;
    end else if (s_ds_tvalid && s_ds_tready) begin
      ds_first <= s_ds_tlast;
      if (ds_first) begin
        ds_seen <= 1'b1;
        ds_port <= s_ds_tuser;
      end
    end
  end

  port_frames_in_a_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_ds_tvalid && s_ds_tready && ds_first && ds_seen && s_ds_tuser == ds_port);

  // CPU events that answer requests that meet
  logic m_cpu_header;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_cpu_header <= 1'b1;
    else if (m_cpu_tvalid && m_cpu_tready) m_cpu_header <= m_cpu_tlast;
  end

  queue_full_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_cpu_tvalid && m_cpu_tready && m_cpu_header && m_cpu_tdata[63:56] == 8'h83);
  failed_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_cpu_tvalid && m_cpu_tready && m_cpu_header && m_cpu_tdata[63:56] == 8'h84);
  acknowledged_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_cpu_tvalid && m_cpu_tready && m_cpu_header && m_cpu_tdata[63:56] == 8'h85);
endmodule

bind cw_olt cw_olt_cover u_olt_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_ds_tvalid (s_ds_tvalid),
    .s_ds_tready (s_ds_tready),
    .s_ds_tlast  (s_ds_tlast),
    .s_ds_tuser  (s_ds_tuser),
    .m_us_tvalid (m_us_tvalid),
    .m_us_tready (m_us_tready),
    .ser_valid   (ser_valid),
    .ser_ready   (ser_ready),
    .rx_valid    (rx_valid),
    .rx_start    (rx_start),
    .win_valid   (win_valid),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .s_cpu_tvalid(s_cpu_tvalid),
    .s_cpu_tready(s_cpu_tready),
    .m_cpu_tvalid(m_cpu_tvalid),
    .m_cpu_tready(m_cpu_tready),
    .m_cpu_tdata (m_cpu_tdata),
    .m_cpu_tlast (m_cpu_tlast),
    .block_ready (u_reg.reg_ready_q)
);
