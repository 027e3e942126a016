// OLT line model for testbench self-tests: builds downstream PHY frames and
// receives upstream windows, so the agents can run without the design.

class cw_grant;
  bit [11:0] alloc;
  int unsigned start;
  int unsigned size;
  bit rate;
  int onu;
endclass

class cw_ds_builder;
  virtual cw_ser_if vif;
  cw_eth_frame frames[$];
  cw_grant grants[$];
  cw_eth_frame carry;
  int carry_offset;
  longint unsigned frame_counter;
  bit [31:0] pon_id;
  bit [7:0] profile;
  u8 phy[];
  int phy_at;
  u8 tc[];

  function new(virtual cw_ser_if ser_vif);
    vif = ser_vif;
    tc  = new[CW_TC_FRAME_BYTES];
  endfunction

  function int put_header(int at, int length, bit [11:0] port, bit first, bit last, bit idle);
    bit [50:0] fields = {length[13:0], port, first, last, CW_KEY_CLEAR, idle, 20'd0};
    cw_util::put_u64(tc, at, cw_util::make_struct(fields));
    return at + 8;
  endfunction

  function void build_tc();
    int at;
    bit [50:0] fields;
    foreach (tc[i]) tc[i] = 0;
    fields = {13'(grants.size()), 8'd0, frame_counter[15:0], 14'd0};
    cw_util::put_u64(tc, 0, cw_util::make_struct(fields));
    at = 8;
    foreach (grants[g]) begin
      fields = {
        grants[g].alloc, 1'b1, 1'b0, 1'b0, 1'b0, grants[g].start[16:0], grants[g].size[16:0], 1'b0
      };
      cw_util::put_u64(tc, at, cw_util::make_struct(fields));
      at += 8;
    end
    while (at < CW_TC_FRAME_BYTES) begin
      int room = CW_TC_FRAME_BYTES - at - 8;
      cw_eth_frame frame = carry;
      int offset = carry_offset;
      if (room < 8 || (frame == null && frames.size() == 0)) begin
        int length = room > 8192 ? 8192 : room;
        at = put_header(at, length, 0, 0, 0, 1) + cw_util::round_up8(length);
        continue;
      end
      if (frame == null) begin
        frame  = frames.pop_front();
        offset = 0;
      end
      begin
        int left = frame.data.size() - offset;
        int take = left < room ? left : room;
        at = put_header(at, take, frame.port, offset == 0, take == left, 0);
        for (int i = 0; i < take; i++) tc[at+i] = frame.data[offset+i];
        at += cw_util::round_up8(take);
        if (take == left) carry = null;
        else begin
          carry = frame;
          carry_offset = offset + take;
        end
      end
    end
  endfunction

  function void build_phy();
    u8 parity[];
    bit [57:0] scrambler = {frame_counter[50:0], CW_SCR_DS_FILL};
    int at = CW_PSBD_BYTES;
    build_tc();
    phy = new[CW_PHY_FRAME_BYTES];
    for (int i = 0; i < CW_PSYNC_BYTES; i++) phy[i] = CW_PSYNC[79-8*i-:8];
    cw_util::put_u64(phy, 10, cw_util::make_struct(frame_counter[50:0]));
    cw_util::put_u64(phy, 18, cw_util::make_struct({pon_id, 19'd0}));
    cw_util::put_u64(phy, 26, cw_util::make_struct({profile, 43'd0}));
    for (int c = 0; c <= CW_TC_FULL_CWS; c++) begin
      int k = c < CW_TC_FULL_CWS ? CW_INFO_BYTES : CW_SHORT_INFO_BYTES;
      cw_ldpc::parity(tc, c * CW_INFO_BYTES, k, parity);
      for (int i = 0; i < k; i++) phy[at+i] = tc[c*CW_INFO_BYTES+i];
      for (int i = 0; i < CW_PARITY_BYTES; i++) phy[at+k+i] = parity[i];
      at += k + CW_PARITY_BYTES;
    end
    for (int i = CW_PSBD_BYTES; i < CW_PHY_FRAME_BYTES; i++)
    phy[i] ^= cw_util::scramble_byte(scrambler);
    phy_at = 0;
    frame_counter++;
  endfunction

  function bit [159:0] next_word();
    bit [159:0] word;
    for (int i = 0; i < CW_SER_BYTES; i++) begin
      if (phy.size() == 0 || phy_at == CW_PHY_FRAME_BYTES) build_phy();
      word[8*i+:8] = phy[phy_at++];
    end
    return word;
  endfunction

  task run();
    vif.valid <= 0;
    vif.data  <= '0;
    repeat (10) @(posedge vif.clk);
    vif.valid <= 1;
    vif.data  <= next_word();
    forever begin
      @(posedge vif.clk);
      if (vif.ready === 1'b1) vif.data <= next_word();
    end
  endtask
endclass

// Upstream side of the line model: issues windows and parses what arrives
class cw_us_receiver;
  virtual cw_rx_if vif;
  cw_scoreboard scoreboard;
  cw_grant pending[$];
  longint unsigned pending_frame[$];
  int margin_units = 40;
  int tolerance = 8;
  int unsigned errors;
  int unsigned bursts_found;
  int unsigned bursts_missing;
  int unsigned codewords_good;
  int unsigned codewords_bad;
  cw_eth_frame partial[int];

  function new(virtual cw_rx_if rx_vif);
    vif = rx_vif;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("line model: %s", text);
  endfunction

  static function int coded_length(int size, bit rate);
    int unit_bytes = rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
    int info = 16 + 8 * size;
    int codewords = (info + CW_INFO_BYTES - 1) / CW_INFO_BYTES;
    int coded = info + CW_PARITY_BYTES * codewords;
    return (coded + unit_bytes - 1) / unit_bytes * unit_bytes;
  endfunction

  task issue(longint unsigned frame, cw_grant grant);
    int unit_bytes = grant.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
    int length = coded_length(grant.size, grant.rate) / unit_bytes;
    vif.win_valid  <= 1;
    vif.win_quiet  <= 0;
    vif.win_frame  <= frame[15:0];
    vif.win_start  <= grant.start - margin_units;
    vif.win_length <= length + 2 * margin_units;
    vif.win_rate   <= grant.rate;
    @(posedge vif.clk);
    vif.win_valid <= 0;
    pending.push_back(grant);
    pending_frame.push_back(frame);
  endtask

  task run();
    bit [3:0] samples[$];
    forever begin
      @(posedge vif.clk);
      if (vif.rx_valid !== 1'b1) continue;
      if (vif.rx_start === 1'b1 && samples.size() != 0) error("window cut short");
      if (vif.rx_start === 1'b1) samples.delete();
      for (int i = 0; i < 160; i++) samples.push_back(vif.rx_data[4*i+:4]);
      if (pending.size() != 0) begin
        cw_grant grant = pending[0];
        int bpu = grant.rate ? 40 : 16;
        int words = ((coded_length(
            grant.size, grant.rate
        ) / (bpu / 8) + 2 * margin_units) * bpu + 159) / 160;
        if (samples.size() == 160 * words) begin
          receive(pending_frame.pop_front(), pending.pop_front(), samples);
          samples.delete();
        end
      end
    end
  endtask

  function void receive(longint unsigned frame, cw_grant grant, bit [3:0] samples[$]);
    int bpu = grant.rate ? 40 : 16;
    int length = coded_length(grant.size, grant.rate);
    int found = -1;
    u8 fec[];
    bit [57:0] scrambler = {frame[23:0], grant.start[16:0], CW_SCR_US_FILL};
    for (int at = 0; at + 64 + 8 * length <= samples.size() && found < 0; at++) begin
      int mismatches = 0;
      for (int i = 0; i < 64 && mismatches <= tolerance; i++)
      if (samples[at+i][3] != CW_DELIM_DATA[63-i]) mismatches++;
      if (mismatches <= tolerance) found = at + 64;
    end
    if (found < 0) begin
      bursts_missing++;
      foreach (partial[port]) partial[port].errored = 1;
      return;
    end
    bursts_found++;
    fec = new[length];
    foreach (fec[i]) begin
      u8 value;
      for (int b = 0; b < 8; b++) value[7-b] = samples[found+8*i+b][3];
      fec[i] = value ^ cw_util::scramble_byte(scrambler);
    end
    parse(grant, fec);
  endfunction

  function void parse(cw_grant grant, u8 fec[]);
    u8 info[];
    int codewords = (fec.size() + CW_CW_BYTES - 1) / CW_CW_BYTES;
    int at = 0;
    bit lost = 0;
    info = new[0];
    for (int c = 0; c < codewords; c++) begin
      int bytes = c < codewords - 1 ? CW_CW_BYTES : fec.size() - c * CW_CW_BYTES;
      int k = bytes - CW_PARITY_BYTES;
      int old = info.size();
      if (cw_ldpc::check(fec, at, k)) codewords_good++;
      else begin
        codewords_bad++;
        lost = 1;
      end
      info = new[old + k] (info);
      for (int i = 0; i < k; i++) info[old+i] = fec[at+i];
      at += bytes;
    end
    parse_info(grant, info, lost);
  endfunction

  function void parse_info(cw_grant grant, u8 info[], bit lost);
    bit [63:0] value;
    bit corrected;
    int at = 16;
    int stop = 16 + 8 * grant.size;
    value = cw_util::get_u64(info, 0);
    if (!cw_util::check_struct(value, corrected)) error("burst header HEC bad");
    value = cw_util::get_u64(info, 8);
    if (!cw_util::check_struct(value, corrected)) error("allocation header HEC bad");
    if (value[CW_AH_ALLOC_HI:CW_AH_ALLOC_LO] != grant.alloc) error("allocation ID differs");
    while (at < stop) begin
      int length;
      bit [11:0] port;
      value = cw_util::get_u64(info, at);
      if (!cw_util::check_struct(value, corrected)) begin
        if (!lost) error("encapsulation HEC bad");
        foreach (partial[open_port]) partial[open_port].errored = 1;
        return;
      end
      length = value[CW_EH_LEN_HI:CW_EH_LEN_LO];
      port   = value[CW_EH_PORT_HI:CW_EH_PORT_LO];
      if (!value[CW_EH_IDLE]) begin
        cw_eth_frame frame;
        int old;
        if (value[CW_EH_FIRST]) begin
          if (partial.exists(port)) begin
            partial[port].errored = 1;
            if (scoreboard != null) scoreboard.us_received(partial[port], 0);
          end
          frame = new;
          frame.port = port;
          frame.data = new[0];
          partial[port] = frame;
        end
        if (partial.exists(port)) begin
          frame = partial[port];
          if (lost) frame.errored = 1;
          old = frame.data.size();
          frame.data = new[old + length] (frame.data);
          for (int i = 0; i < length; i++) frame.data[old+i] = info[at+8+i];
          if (value[CW_EH_LAST]) begin
            partial.delete(port);
            if (scoreboard != null) scoreboard.us_received(frame, 0);
          end
        end
      end
      at += 8 + cw_util::round_up8(length);
    end
  endfunction
endclass
