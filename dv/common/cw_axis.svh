// Fabric agents: AXI4-Stream source, sink and monitors

typedef class cw_scoreboard;

class cw_axis_source;
  virtual cw_axis_if vif;
  cw_eth_frame pending[$];
  int gap_percent = 20;
  int unsigned frames_sent;
  longint unsigned bytes_sent;
  bit active = 1;
  bit busy;

  function new(virtual cw_axis_if axis_vif);
    vif = axis_vif;
  endfunction

  function void reset();
    pending.delete();
  endfunction

  task idle();
    vif.tvalid <= 0;
    vif.tlast  <= 0;
    vif.tkeep  <= '0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
  endtask

  // Beats go out with random valid gaps; a beat stays until tready.
  task run();
    idle();
    forever begin
      if (!active || pending.size() == 0) begin
        @(posedge vif.clk);
        continue;
      end
      busy = 1;
      send(pending.pop_front());
      busy = 0;
    end
  endtask

  task send(cw_eth_frame frame);
    int beats = (frame.data.size() + 31) / 32;
    for (int b = 0; b < beats; b++) begin
      bit [255:0] data = '0;
      bit [ 31:0] keep = '0;
      while (gap_percent > 0 && $urandom_range(
          99, 0
      ) < gap_percent) begin
        vif.tvalid <= 0;
        @(posedge vif.clk);
      end
      for (int i = 0; i < 32; i++)
      if (32 * b + i < frame.data.size()) begin
        data[8*i+:8] = frame.data[32*b+i];
        keep[i] = 1;
      end
      vif.tvalid <= 1;
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= b == beats - 1;
      vif.tuser  <= {1'b0, frame.port};
      do @(posedge vif.clk); while (vif.tready !== 1'b1);
    end
    vif.tvalid <= 0;
    vif.tlast  <= 0;
    frames_sent++;
    bytes_sent += frame.data.size();
  endtask
endclass

// Rebuilds frames from the beats that were transferred
class cw_axis_monitor;
  virtual cw_axis_if vif;
  string name;
  bit upstream;
  cw_scoreboard scoreboard;
  u8_q bytes;
  bit [12:0] user;
  bit in_frame;
  int unsigned frames;
  int unsigned errors;
  longint unsigned cycle;

  function new(string monitor_name, virtual cw_axis_if axis_vif, bit is_upstream);
    name = monitor_name;
    vif = axis_vif;
    upstream = is_upstream;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $error("%s: %s", name, text);
  endfunction

  function void reset();
    bytes.delete();
    in_frame = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) take_beat();
    end
  endtask

  function void take_beat();
    bit seen_gap = 0;
    if (in_frame && vif.tuser != user) error("TUSER changed inside a frame");
    if (!in_frame) user = vif.tuser;
    in_frame = 1;
    for (int i = 0; i < 32; i++) begin
      if (vif.tkeep[i]) begin
        if (seen_gap) error("TKEEP not contiguous from byte 0");
        bytes.push_back(vif.tdata[8*i+:8]);
      end else seen_gap = 1;
    end
    if (!vif.tlast && vif.tkeep != '1) error("partial TKEEP before TLAST");
    if (vif.tlast) begin
      cw_eth_frame frame = new;
      frame.port = user[11:0];
      frame.errored = upstream ? user[12] : 1'b0;
      frame.data = new[bytes.size()];
      foreach (bytes[i]) frame.data[i] = bytes[i];
      bytes.delete();
      in_frame = 0;
      frames++;
      if (scoreboard != null) begin
        if (upstream) scoreboard.us_received(frame, cycle);
        else scoreboard.ds_accepted(frame, cycle);
      end
    end
  endfunction
endclass

// Drives m_us_tready: always, random, or bursty
class cw_axis_sink;
  virtual cw_axis_if vif;
  int mode;
  int ready_percent = 70;
  int run_left;

  localparam int ModeAlways = 0;
  localparam int ModeRandom = 1;
  localparam int ModeBursty = 2;

  function new(virtual cw_axis_if axis_vif);
    vif = axis_vif;
  endfunction

  task run();
    bit ready = 1;
    vif.tready <= 1;
    forever begin
      @(posedge vif.clk);
      case (mode)
        ModeRandom: ready = $urandom_range(99, 0) < ready_percent;
        ModeBursty: begin
          if (run_left == 0) begin
            ready = !ready;
            run_left = ready ? $urandom_range(200, 1) : $urandom_range(300, 1);
          end
          run_left--;
        end
        default: ready = 1;
      endcase
      vif.tready <= ready;
    end
  endtask
endclass
