// Queue manager testbench classes: frames, fabric source, frame-stream sink,
// config agent, scoreboard and the reference scheduler model
package tb_dsq_pkg;

  localparam int FRAME_MIN = 64;
  localparam int FRAME_MAX = 9600;
  localparam int RESERVE_CELLS = 150;
  localparam int DEFICIT_FLOOR = 9600;
  localparam int CLASS_COUNT = 4;

  // register map
  localparam bit [19:0] REG_CONTROL = 20'h00000;
  localparam bit [19:0] REG_STATUS = 20'h00004;
  localparam bit [19:0] REG_FREE_CELLS = 20'h00008;
  localparam bit [19:0] REG_ACCEPTED = 20'h0000c;
  localparam bit [19:0] TAB_PORT_LIMIT = 20'h10000;
  localparam bit [19:0] TAB_PORT_MAP = 20'h20000;
  localparam bit [19:0] TAB_PORT_SERVICE = 20'h30000;
  localparam bit [19:0] TAB_ONU_QUANTUM = 20'h40000;
  localparam bit [19:0] TAB_DROPS = 20'h50000;
  localparam bit [19:0] TAB_LENGTH_ERRORS = 20'h60000;

  typedef enum int {
    FATE_EITHER,
    FATE_ACCEPT,
    FATE_DROP,
    FATE_LENGTH
  } fate_e;

  // check counting shared by every component
  class dsq_checks;
    int passed = 0;
    int failed = 0;

    function void check(bit condition, string what);
      if (condition) passed++;
      else begin
        failed++;
        if (failed <= 20) $error("%s", what);
      end
    endfunction
  endclass

  // one fabric frame
  class dsq_frame;
    rand int unsigned pick;
    rand int unsigned length;
    rand int unsigned size_kind;
    int unsigned port_choices[$];
    int unsigned bad_length_pct = 0;
    int unsigned small_pct = 30;
    int unsigned port;
    int unsigned serial;
    int unsigned onu;
    bit crypt;
    fate_e fate = FATE_EITHER;
    bit onu_checked = 1;
    byte unsigned data[];

    constraint c_pick {pick < port_choices.size();}
    constraint c_kind {
      size_kind dist {
        0 := bad_length_pct,
        1 := bad_length_pct,
        2 := small_pct,
        3 := 100 - small_pct
      };
    }
    constraint c_length {
      size_kind == 0 -> length inside {[1 : FRAME_MIN - 1]};
      size_kind == 1 -> length inside {[FRAME_MAX + 1 : FRAME_MAX + 200]};
      size_kind == 2 -> length inside {[FRAME_MIN : 200]};
      size_kind == 3 -> length inside {[FRAME_MIN : FRAME_MAX]};
    }

    function void post_randomize();
      port = port_choices[pick];
      fill();
    endfunction

    // payload: serial number and port ID up front, then random bytes
    function void fill();
      data = new[length];
      for (int i = 0; i < length; i += 4) begin
        int unsigned word = $urandom;
        for (int j = 0; j < 4 && i + j < length; j++) data[i+j] = word[8*j+:8];
      end
      for (int j = 0; j < 4 && j < length; j++) data[j] = serial[8*j+:8];
      if (length > 5) begin
        data[4] = port[7:0];
        data[5] = {4'd0, port[11:8]};
      end
    endfunction

    function bit legal();
      return length >= FRAME_MIN && length <= FRAME_MAX;
    endfunction

    function int beats();
      return (length + 31) / 32;
    endfunction

    function int cells();
      return (length + 63) / 64;
    endfunction
  endclass

  // randomizes one frame per call
  class dsq_generator;
    function dsq_frame create(int unsigned ports[$], int bad_pct, int small_pct,
                              int unsigned serial);
      dsq_frame frame = new();
      frame.port_choices = ports;
      frame.bad_length_pct = bad_pct;
      frame.small_pct = small_pct;
      frame.serial = serial;
      if (!frame.randomize()) $fatal(1, "frame randomization failed");
      return frame;
    endfunction
  endclass

  // a frame seen on dsq_ds
  class dsq_out_frame;
    int unsigned port;
    int unsigned onu;
    bit crypt;
    int unsigned length;
    byte unsigned data[$];
    longint cycle;
  endclass

  // fabric agent: drives s_ds with random gaps between beats
  class dsq_source;
    virtual dsq_if vif;
    int idle_pct = 0;
    int unsigned beats_taken = 0;
    bit abort = 0;

    function new(virtual dsq_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.s_tvalid <= 1'b0;
      vif.s_tlast  <= 1'b0;
    endtask

    // returns 0 if a reset cut the frame short
    task automatic send(dsq_frame frame, output bit done);
      int beats = frame.beats();
      done = 0;
      for (int b = 0; b < beats; b++) begin
        logic [255:0] word = '0;
        logic [ 31:0] keep = '0;
        while (idle_pct != 0 && $urandom_range(
            99
        ) < idle_pct) begin
          vif.s_tvalid <= 1'b0;
          @(posedge vif.clk);
          if (abort) return;
        end
        for (int k = 0; k < 32; k++) begin
          if (32 * b + k < frame.length) begin
            word[8*k+:8] = frame.data[32*b+k];
            keep[k] = 1'b1;
          end else begin
            word[8*k+:8] = 8'($urandom);
          end
        end
        vif.s_tvalid <= 1'b1;
        vif.s_tdata  <= word;
        vif.s_tkeep  <= keep;
        vif.s_tlast  <= (b == beats - 1);
        vif.s_tuser  <= 12'(frame.port);
        do begin
          @(posedge vif.clk);
          if (abort) return;
        end while (!vif.s_tready);
        beats_taken++;
      end
      done = 1;
    endtask
  endclass

  // frame-stream agent: random ready, collects beats into frames
  class dsq_sink;
    virtual dsq_if vif;
    dsq_checks checks;
    int ready_pct = 100;
    dsq_out_frame frames[$];
    dsq_out_frame current;
    int unsigned beats_out = 0;
    longint cycle = 0;

    function new(virtual dsq_if vif, dsq_checks checks);
      this.vif = vif;
      this.checks = checks;
    endfunction

    function void flush();
      frames.delete();
      current = null;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          current = null;
        end else if (vif.o_valid && vif.o_ready) begin
          beats_out++;
          if (current == null) begin
            current = new();
            current.port = vif.o_port;
            current.onu = vif.o_onu;
            current.crypt = vif.o_crypt;
            current.length = vif.o_length;
            current.cycle = cycle;
          end
          for (int k = 0; k < 32; k++) begin
            if (current.data.size() < current.length) current.data.push_back(vif.o_data[8*k+:8]);
            else
              checks.check(vif.o_data[8*k+:8] == 8'd0, $sformatf(
                           "port %0d: byte past the frame end is not zero", current.port));
          end
          if (vif.o_last) begin
            checks.check(current.data.size() == current.length, $sformatf(
                         "port %0d: last beat after %0d of %0d bytes",
                         current.port,
                         current.data.size(),
                         current.length
                         ));
            frames.push_back(current);
            current = null;
          end else begin
            checks.check(current.data.size() < current.length, $sformatf(
                         "port %0d: frame runs past its length %0d", current.port, current.length));
          end
        end
        vif.o_ready <= ($urandom_range(99) < ready_pct);
      end
    endtask
  endclass

  // config port agent
  class dsq_cfg_agent;
    virtual dsq_if vif;
    dsq_checks checks;
    int longest_wait = 0;

    function new(virtual dsq_if vif, dsq_checks checks);
      this.vif = vif;
      this.checks = checks;
    endfunction

    task automatic access (bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                           output bit error);
      int wait_cycles = 0;
      vif.cfg_req   <= 1'b1;
      vif.cfg_write <= write;
      vif.cfg_addr  <= addr;
      vif.cfg_wdata <= wdata;
      do begin
        @(posedge vif.clk);
        wait_cycles++;
      end while (!vif.cfg_ack && wait_cycles < 40);
      checks.check(vif.cfg_ack == 1'b1, $sformatf("no config ack for address %h", addr));
      if (wait_cycles > longest_wait) longest_wait = wait_cycles;
      rdata = vif.cfg_rdata;
      error = vif.cfg_error;
      vif.cfg_req <= 1'b0;
    endtask

    task automatic write(bit [19:0] addr, bit [31:0] wdata);
      bit [31:0] rdata;
      bit error;
      access (1'b1, addr, wdata, rdata, error);
      checks.check(!error, $sformatf("config write to %h refused", addr));
    endtask

    task automatic read(bit [19:0] addr, output bit [31:0] rdata);
      bit error;
      access (1'b0, addr, 32'd0, rdata, error);
      checks.check(!error, $sformatf("config read of %h refused", addr));
    endtask

    task automatic set_port(int port, int onu, int class_id, int quantum, bit crypt);
      write(TAB_PORT_MAP + 20'(4 * port), 32'((class_id << 8) | onu));
      write(TAB_PORT_SERVICE + 20'(4 * port), {crypt, 11'd0, 20'(quantum)});
    endtask

    task automatic set_limit(int port, bit enable, int threshold);
      write(TAB_PORT_LIMIT + 20'(4 * port), {enable, 11'd0, 20'(threshold)});
    endtask
  endclass

  // Frames leave once, intact and in order per port ID; a frame that does not
  // leave must be counted.
  class dsq_scoreboard;
    dsq_checks checks;
    dsq_frame pending[int][$];
    int unsigned drops[int];
    int unsigned length_errors[int];
    int unsigned port_onu[int];
    bit port_crypt[int];
    int unsigned matched = 0;
    longint unsigned bytes_matched = 0;

    function new(dsq_checks checks);
      this.checks = checks;
    endfunction

    function void flush();
      pending.delete();
      drops.delete();
      length_errors.delete();
    endfunction

    function void sent(dsq_frame frame);
      if (!frame.legal()) begin
        frame.fate = FATE_LENGTH;
        length_errors[frame.port]++;
      end else if (frame.fate == FATE_DROP) begin
        drops[frame.port]++;
      end else begin
        pending[frame.port].push_back(frame);
      end
    endfunction

    function void received(dsq_out_frame out);
      int port = out.port;
      bit found = 0;
      if (!pending.exists(port)) begin
        checks.check(0, $sformatf("frame on port %0d that was never sent", port));
        return;
      end
      while (pending[port].size() != 0) begin
        dsq_frame expected = pending[port].pop_front();
        int unsigned serial = {out.data[3], out.data[2], out.data[1], out.data[0]};
        if (expected.serial == serial) begin
          found = 1;
          check_frame(expected, out);
          break;
        end
        // an earlier frame of this port ID was dropped
        checks.check(
            expected.fate != FATE_ACCEPT, $sformatf(
            "port %0d: frame %0d missing, frame %0d came instead", port, expected.serial, serial));
        drops[port]++;
      end
      checks.check(found, $sformatf("port %0d: frame out of order or duplicated", port));
    endfunction

    function void check_frame(dsq_frame expected, dsq_out_frame out);
      bit same = (out.length == expected.length) && (out.data.size() == expected.length);
      for (int i = 0; same && i < expected.length; i++) same = (out.data[i] == expected.data[i]);
      checks.check(same, $sformatf("port %0d frame %0d: bytes differ", out.port, expected.serial));
      checks.check(
          (out.onu == expected.onu || !expected.onu_checked) && out.crypt == expected.crypt,
          $sformatf(
          "port %0d frame %0d: ONU %0d crypt %0d, expected %0d %0d",
          out.port,
          expected.serial,
          out.onu,
          out.crypt,
          expected.onu,
          expected.crypt
          ));
      matched++;
      bytes_matched += expected.length;
    endfunction

    // frames still pending at the end were dropped, unless they had to leave
    function void finish();
      foreach (pending[port]) begin
        while (pending[port].size() != 0) begin
          dsq_frame frame = pending[port].pop_front();
          checks.check(frame.fate != FATE_ACCEPT, $sformatf(
                       "port %0d: frame %0d never left", port, frame.serial));
          drops[port]++;
        end
      end
    endfunction
  endclass

  // Reference scheduler written from the description: deficit round robin
  // over ONUs, strict priority over classes, deficit round robin over port
  // IDs. Every visit sends one frame and charges its length to the port ID
  // and the ONU; a member whose deficit is no longer positive ends its turn,
  // is raised to the floor if below it, gains its quantum and moves to the
  // ring's tail. A member joins at the tail with a deficit of zero.
  class dsq_sched_model;
    int unsigned port_quantum[int];
    int unsigned port_onu[int];
    int unsigned port_class[int];
    int unsigned onu_quantum[int];
    int port_deficit[int];
    int onu_deficit[int];
    int unsigned queue[int][$];
    int unsigned queue_length[int][$];
    int unsigned class_ring[int][$];
    int unsigned ring_of_port[int];
    int unsigned onu_ring[$];

    function int unsigned ring_index(int unsigned onu, int unsigned class_id);
      return onu * CLASS_COUNT + class_id;
    endfunction

    function bit onu_backlogged(int unsigned onu);
      for (int c = 0; c < CLASS_COUNT; c++)
      if (class_ring.exists(ring_index(onu, c)) && class_ring[ring_index(onu, c)].size() != 0)
        return 1;
      return 0;
    endfunction

    function void enqueue(int unsigned serial, int unsigned port, int unsigned length);
      if (!queue.exists(port) || queue[port].size() == 0) begin
        int unsigned onu = port_onu[port];
        int unsigned ring = ring_index(onu, port_class[port]);
        if (!onu_backlogged(onu)) begin
          onu_ring.push_back(onu);
          onu_deficit[onu] = 0;
        end
        class_ring[ring].push_back(port);
        ring_of_port[port] = ring;
        port_deficit[port] = 0;
      end
      queue[port].push_back(serial);
      queue_length[port].push_back(length);
    endfunction

    function bit empty();
      return onu_ring.size() == 0;
    endfunction

    // next frame out as {port, serial}
    function void decide(output int unsigned port, output int unsigned serial);
      int unsigned onu = onu_ring[0];
      int unsigned ring = 0;
      int unsigned length;
      int sent;
      for (int c = CLASS_COUNT - 1; c >= 0; c--)
      if (class_ring.exists(ring_index(onu, c)) && class_ring[ring_index(onu, c)].size() != 0)
        ring = ring_index(onu, c);
      port   = class_ring[ring][0];
      serial = queue[port].pop_front();
      length = queue_length[port].pop_front();

      sent   = port_deficit[port] - int'(length);
      if (queue[port].size() == 0) begin
        void'(class_ring[ring].pop_front());
      end else if (sent <= 0) begin
        port_deficit[port] = (sent < -DEFICIT_FLOOR ? -DEFICIT_FLOOR : sent) +
            int'(port_quantum[port]);
        class_ring[ring].push_back(class_ring[ring].pop_front());
      end else begin
        port_deficit[port] = sent;
      end

      sent = onu_deficit[onu] - int'(length);
      if (!onu_backlogged(onu)) begin
        void'(onu_ring.pop_front());
      end else if (sent <= 0) begin
        onu_deficit[onu] = (sent < -DEFICIT_FLOOR ? -DEFICIT_FLOOR : sent) + int'(onu_quantum[onu]);
        onu_ring.push_back(onu_ring.pop_front());
      end else begin
        onu_deficit[onu] = sent;
      end
    endfunction
  endclass

endpackage
