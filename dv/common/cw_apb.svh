// APB4 master and CPU-channel watcher

`include "cw_cpu.svh"

class cw_apb_agent;
  virtual cw_apb_if vif;
  int unsigned errors;
  int unsigned accesses;

  function new(virtual cw_apb_if apb_vif);
    vif = apb_vif;
  endfunction

  task idle();
    vif.psel    <= 0;
    vif.penable <= 0;
    vif.pwrite  <= 0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '1;
    vif.pprot   <= '0;
  endtask

  // PREADY must come within 16 cycles of the access phase
  task access (bit write, bit [23:0] address, bit [31:0] wdata, output bit [31:0] rdata,
               output bit slverr);
    int waited = 0;
    vif.psel    <= 1;
    vif.penable <= 0;
    vif.pwrite  <= write;
    vif.paddr   <= address;
    vif.pwdata  <= wdata;
    vif.pstrb   <= '1;
    @(posedge vif.clk);
    vif.penable <= 1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited <= 64);
    if (waited > CW_CFG_TIMEOUT) begin
      errors++;
      $error("APB %s of 0x%06h: PREADY after %0d cycles", write ? "write" : "read", address,
             waited);
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    accesses++;
    idle();
  endtask

  task write(bit [23:0] address, bit [31:0] value, output bit slverr);
    bit [31:0] unused;
    access (1, address, value, unused, slverr);
  endtask

  task read(bit [23:0] address, output bit [31:0] value, output bit slverr);
    access (0, address, '0, value, slverr);
  endtask
endclass

// The message channels are closed in this landing: both must stay quiet.
class cw_cpu_watch;
  virtual cw_cpu_if vif;
  int unsigned errors;
  int unsigned offers;

  function new(virtual cw_cpu_if cpu_vif);
    vif = cpu_vif;
  endfunction

  task run();
    vif.s_tvalid <= 0;
    vif.s_tdata  <= '0;
    vif.s_tlast  <= 0;
    vif.m_tready <= 1;
    forever begin
      @(posedge vif.clk);
      if (vif.s_tready === 1'b1 || vif.m_tvalid === 1'b1) begin
        errors++;
        if (errors <= 5)
          $error("CPU channel active: s_cpu_tready %b m_cpu_tvalid %b", vif.s_tready, vif.m_tvalid);
      end
    end
  endtask

  // One message offered to a closed channel: it must not be taken
  task offer();
    vif.s_tvalid <= 1;
    vif.s_tdata  <= {CW_CPU_SEND, 56'd0};
    repeat (20) @(posedge vif.clk);
    vif.s_tvalid <= 0;
    offers++;
  endtask
endclass
