// CPU message channel agent: seven-beat transfers both ways
`ifndef CW_CPU_SVH
`define CW_CPU_SVH

class cw_cpu_msg;
  bit [7:0] kind;
  bit [7:0] onu;
  bit [7:0] seq;
  bit [7:0] status;
  bit [31:0] frame;
  u8 body[CW_MSG_BYTES];
  longint unsigned cycle;

  // A transfer with tlast on another beat, which the block must discard
  int last_beat = 6;

  function bit [63:0] header();
    return {kind, onu, seq, status, frame};
  endfunction

  function bit [63:0] beat(int index);
    bit [63:0] value = '0;
    if (index == 0) return header();
    for (int i = 0; i < 8; i++) value[8*i+:8] = body[8*(index-1)+i];
    return value;
  endfunction

  function string describe();
    return $sformatf("type 0x%02h ONU %0d seq %0d frame %0d", kind, onu, seq, frame);
  endfunction
endclass

class cw_cpu_agent;
  virtual cw_cpu_if vif;

  // A build without the message engine keeps both channels closed, and a
  // test of such a build sets this to check it
  bit closed = 0;
  int gap_percent = 0;
  int ready_percent = 100;

  cw_cpu_msg to_block[$];
  cw_cpu_msg from_block[$];
  int unsigned sent;
  int unsigned received;
  int unsigned errors;
  int unsigned offers;
  longint unsigned cycle;
  longint unsigned longest_wait;
  bit busy;

  function new(virtual cw_cpu_if cpu_vif);
    vif = cpu_vif;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 10) $error("CPU channel: %s", text);
  endfunction

  // A transfer cut by rst_n is given up; the block forgets its beats
  bit aborted;

  function void reset();
    to_block.delete();
    if (busy) aborted = 1;
    beats.delete();
  endfunction

  task run();
    vif.s_tvalid <= 0;
    vif.s_tdata  <= '0;
    vif.s_tlast  <= 0;
    vif.m_tready <= 1;
    fork
      drive();
      collect();
    join_none
  endtask

  // to the block, one transfer after another, with random valid gaps
  task drive();
    forever begin
      cw_cpu_msg message;
      @(posedge vif.clk);
      cycle++;
      if (closed) begin
        if (vif.s_tready === 1'b1) error("s_cpu_tready high while the channel should be closed");
        continue;
      end
      if (to_block.size() == 0) continue;
      message = to_block.pop_front();
      busy = 1;
      for (int beat = 0; beat < 7; beat++) begin
        longint unsigned waited = 0;
        while (gap_percent != 0 && $urandom_range(99, 0) < gap_percent) begin
          vif.s_tvalid <= 0;
          @(posedge vif.clk);
          cycle++;
        end
        vif.s_tvalid <= 1;
        vif.s_tdata  <= message.beat(beat);
        vif.s_tlast  <= beat == message.last_beat;
        do begin
          @(posedge vif.clk);
          cycle++;
          waited++;
        end while (vif.s_tready !== 1'b1 && !aborted);
        if (aborted) break;
        if (waited > longest_wait) longest_wait = waited;
      end
      vif.s_tvalid <= 0;
      vif.s_tlast  <= 0;
      message.cycle = cycle;
      if (!aborted) sent++;
      aborted = 0;
      busy = 0;
    end
  endtask

  // from the block, with m_cpu_tready at its own rate
  bit [63:0] beats[$];

  task collect();
    forever begin
      @(posedge vif.clk);
      if (vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) begin
        if (closed) error("m_cpu_tvalid high while the channel should be closed");
        beats.push_back(vif.m_tdata);
        if (vif.m_tlast === 1'b1) take(beats);
        else if (beats.size() >= 7) begin
          error($sformatf("transfer from the block without tlast on beat 7"));
          beats.delete();
        end
      end else if (closed && vif.m_tvalid === 1'b1) error("m_cpu_tvalid high on a closed channel");
      vif.m_tready <= ready_percent >= 100 || $urandom_range(99, 0) < ready_percent;
    end
  endtask

  function void take(ref bit [63:0] beats[$]);
    cw_cpu_msg message = new;
    if (beats.size() != 7) begin
      error($sformatf("transfer from the block of %0d beats", beats.size()));
      beats.delete();
      return;
    end
    {message.kind, message.onu, message.seq, message.status, message.frame} = beats[0];
    for (int i = 0; i < CW_MSG_BYTES; i++) message.body[i] = beats[1+i/8][8*(i%8)+:8];
    message.cycle = cycle;

    check_header(message);
    from_block.push_back(message);
    received++;
    beats.delete();
  endfunction

  // Header rules of the transfers to the CPU, by type
  function void check_header(cw_cpu_msg message);
    bit [7:0] allowed;
    bit empty_body = 1;
    foreach (message.body[i]) if (message.body[i] != 0) empty_body = 0;
    case (message.kind)
      CW_CPU_UP_MESSAGE, CW_CPU_DISCOVERY: allowed = 8'h00;
      CW_CPU_REFUSED: allowed = 8'h11;
      CW_CPU_ACKED: allowed = 8'h01;
      CW_CPU_FAILED: allowed = 8'h0f;
      default: begin
        error($sformatf("%s: unknown type", message.describe()));
        return;
      end
    endcase
    if ((message.status & ~allowed) != 0)
      error($sformatf("%s: status byte 0x%02h", message.describe(), message.status));
    if (message.kind inside {CW_CPU_UP_MESSAGE, CW_CPU_DISCOVERY} && message.seq != 0)
      error($sformatf("%s: sequence number on an upstream transfer", message.describe()));
    if (message.kind inside {CW_CPU_REFUSED, CW_CPU_FAILED, CW_CPU_ACKED} && !empty_body)
      error($sformatf("%s: data beats not zero", message.describe()));
  endfunction

  function void send(cw_cpu_msg message);
    to_block.push_back(message);
  endfunction

  // One message offered to a closed channel: it must not be taken
  task offer();
    vif.s_tvalid <= 1;
    vif.s_tdata  <= {CW_CPU_SEND, 56'd0};
    repeat (20) @(posedge vif.clk);
    vif.s_tvalid <= 0;
    offers++;
  endtask
endclass
`endif
