// AES unit testbench: configuration agent, register model, stream agents
`ifndef AES_ONUS
`define AES_ONUS 128
`endif

package aes_tb_pkg;

  localparam int ONU_COUNT = `AES_ONUS;
  localparam int LOCK_EXTRA = 3;

  // register offsets
  localparam bit [19:0] REG_KEY0 = 20'h00000;
  localparam bit [19:0] REG_KEY_WRITE = 20'h00010;
  localparam bit [19:0] REG_SWITCH_FRAME = 20'h00014;
  localparam bit [19:0] REG_SWITCH_ARM = 20'h00018;
  localparam bit [19:0] REG_CONTROL = 20'h0001c;
  localparam bit [19:0] REG_STATUS = 20'h00020;
  localparam bit [19:0] REG_US_UNMATCHED = 20'h00024;
  localparam bit [19:0] REG_ONU_STATE = 20'h01000;

  class aes_scoreboard;
    int passed;
    int failed;

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $error("%s", what);
      end
    endfunction
  endclass

  // Register and key-slot model, written from the register description
  class aes_reg_model;
    bit active[ONU_COUNT];
    bit armed[ONU_COUNT];
    int lock[ONU_COUNT];
    bit [127:0] keys[ONU_COUNT][2];
    bit [31:0] switch_frame;
    bit enable;
    bit [127:0] stage;

    function void reset();
      foreach (active[onu]) begin
        active[onu] = 0;
        armed[onu] = 0;
        lock[onu] = 0;
        keys[onu][0] = '0;
        keys[onu][1] = '0;
      end
      switch_frame = 0;
      enable = 0;
      stage = '0;
    endfunction

    function bit any_armed();
      foreach (armed[onu]) if (armed[onu]) return 1;
      return 0;
    endfunction

    // expected error; applies the write when it is accepted
    function bit write(bit [19:0] addr, bit [31:0] data);
      int onu = data[7:0];
      bit slot = data[8];
      if (addr >= REG_ONU_STATE) return 1;
      case (addr)
        REG_KEY0, REG_KEY0 + 4, REG_KEY0 + 8, REG_KEY0 + 12: begin
          stage[127-32*(addr[3:2])-:32] = data;
          return 0;
        end
        REG_KEY_WRITE: begin
          if (onu >= ONU_COUNT || slot == active[onu] || armed[onu] || lock[onu] != 0) return 1;
          keys[onu][slot] = stage;
          return 0;
        end
        REG_SWITCH_FRAME: begin
          if (any_armed()) return 1;
          switch_frame = data;
          return 0;
        end
        REG_SWITCH_ARM: begin
          if (onu >= ONU_COUNT || armed[onu]) return 1;
          armed[onu] = 1;
          return 0;
        end
        REG_CONTROL: begin
          enable = data[0];
          return 0;
        end
        default: return 1;
      endcase
    endfunction

    function bit read(bit [19:0] addr, int unmatched, output bit [31:0] data);
      data = 0;
      if (addr >= REG_ONU_STATE) begin
        int onu = (addr - REG_ONU_STATE) / 4;
        if (addr >= REG_ONU_STATE + 4 * ONU_COUNT || addr[19:12] != 8'h01) return 1;
        data = {lock[onu][2:0], 1'b0, lock[onu] != 0, armed[onu], active[onu]};
        return 0;
      end
      case (addr)
        REG_KEY0, REG_KEY0 + 4, REG_KEY0 + 8, REG_KEY0 + 12, REG_KEY_WRITE, REG_SWITCH_ARM: return 0;
        REG_SWITCH_FRAME: data = switch_frame;
        REG_CONTROL: data = enable;
        REG_STATUS: data = any_armed();
        REG_US_UNMATCHED: data = unmatched;
        default: return 1;
      endcase
      return 0;
    endfunction

    function bit reached(bit [31:0] frame);
      bit [31:0] distance = frame - switch_frame;
      return !distance[31];
    endfunction

    // slot vector the framer takes when it starts this frame
    function bit [ONU_COUNT-1:0] slots_for(bit [31:0] frame);
      bit [ONU_COUNT-1:0] slots;
      foreach (active[onu]) slots[onu] = active[onu] ^ (armed[onu] && reached(frame));
      return slots;
    endfunction

    function void frame_start(bit [31:0] frame, int teqd);
      bit [ONU_COUNT-1:0] slots = slots_for(frame);
      foreach (active[onu]) begin
        if (slots[onu] != active[onu]) begin
          active[onu] = slots[onu];
          armed[onu] = 0;
          lock[onu] = teqd + LOCK_EXTRA;
        end
      end
    endfunction

    function void sync();
      foreach (lock[onu]) if (lock[onu] != 0) lock[onu]--;
    endfunction
  endclass

  class aes_cfg_agent;
    virtual aes_tb_if vif;
    int timeouts;

    function new(virtual aes_tb_if vif);
      this.vif = vif;
    endfunction

    // starts at a falling edge, ends at the falling edge that saw the answer
    task access(bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit error);
      int wait_cycles = 0;
      vif.cfg_req = 1;
      vif.cfg_write = write;
      vif.cfg_addr = addr;
      vif.cfg_wdata = wdata;
      do begin
        @(negedge vif.clk);
        wait_cycles++;
      end while (!vif.cfg_ack && wait_cycles < 16);
      if (!vif.cfg_ack) timeouts++;
      rdata = vif.cfg_rdata;
      error = vif.cfg_error;
      // the request stays up through the acknowledging cycle, as the register unit holds it
      @(negedge vif.clk);
      vif.cfg_req = 0;
      vif.cfg_write = 0;
    endtask
  endclass

endpackage
