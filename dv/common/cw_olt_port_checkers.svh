// Stream rules on cw_olt's upstream fabric and serializer ports
  cw_stream_checker #(
      .WIDTH(256 + 32 + 1 + 13),
      .NAME ("m_us")
  ) u_us_checker (
      .clk  (clk),
      .rst_n(reset_if.rst_n),
      .valid(us_if.tvalid),
      .ready(us_if.tready),
      .data ({us_if.tdata, us_if.tkeep, us_if.tlast, us_if.tuser})
  );

  cw_stream_checker #(
      .WIDTH(160),
      .NAME ("ser")
  ) u_ser_checker (
      .clk  (clk),
      .rst_n(reset_if.rst_n),
      .valid(ser_if.valid),
      .ready(ser_if.ready),
      .data (ser_if.data)
  );
