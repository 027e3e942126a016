// Register programming through APB, as the register sections specify

typedef class cw_env;
typedef class cw_onu_setup;
typedef class cw_grant_setup;

class cw_regs;
  cw_apb_agent apb;
  string missing[$];

  function new(cw_apb_agent agent);
    apb = agent;
  endfunction

  static function bit [23:0] address(bit [3:0] unit, bit [19:0] offset);
    return {unit, offset};
  endfunction

  task read(bit [3:0] unit, bit [19:0] offset, output bit [31:0] value, output bit slverr);
    apb.read(address(unit, offset), value, slverr);
  endtask

  task write(bit [3:0] unit, bit [19:0] offset, bit [31:0] value, output bit slverr);
    apb.write(address(unit, offset), value, slverr);
  endtask

  // Shadow-bank words read back as written until the commit
  task write_checked(cw_env env, bit [3:0] unit, bit [19:0] offset, bit [31:0] value, string what);
    bit slverr;
    bit [31:0] back;
    write(unit, offset, value, slverr);
    env.check(!slverr, $sformatf("%s write refused", what));
    read(unit, offset, back, slverr);
    env.check(!slverr && back == value, $sformatf(
              "%s reads 0x%08h, written 0x%08h", what, back, value));
  endtask

  // A table whose registers are not yet specified cannot be programmed, and
  // the test that needs it fails.
  function void unspecified(cw_env env, string what);
    foreach (missing[i]) if (missing[i] == what) return;
    missing.push_back(what);
    env.check(0, $sformatf("cannot program the %s: its registers are not specified", what));
  endfunction

  // Port IDs of an ONU go to it in class 0; its allocation IDs get a
  // burst profile in the allocator's shadow bank.
  task setup_onu(cw_onu_setup setup, cw_env env);
    bit slverr;
    int unit_bytes = setup.rate ? CW_US_BYTES_PER_UNIT_25G : CW_US_BYTES_PER_UNIT_10G;
    int overhead = setup.guard_units + (setup.preamble_bytes + 8 + unit_bytes - 1) / unit_bytes;
    if (setup.map_ports)
      foreach (setup.ds_ports[i]) begin
        write(CW_UNIT_DSQ, 20'h20000 + 4 * setup.ds_ports[i], setup.onu_id, slverr);
        env.check(!slverr, $sformatf("PORT_MAP write for port %0d refused", setup.ds_ports[i]));
      end
    if (setup.allocs.size() != 0) begin
      write(CW_UNIT_BWA, 20'h30000 + 4 * setup.onu_id, {
            1'b1, 6'd0, setup.rate, setup.msg_period[7:0], 4'd0, overhead[11:0]}, slverr);
      env.check(!slverr, $sformatf("ONU profile write for ONU %0d refused", setup.onu_id));
    end
  endtask

  // A fixed flow of the given size in every burst
  task add_grant(cw_grant_setup grant, cw_env env);
    bit slverr;
    bit [19:0] base = 20'h10000 + 16 * grant.alloc;
    bit [2:0] bursts = grant.bursts - 1;
    write(CW_UNIT_BWA, base + 4, grant.size, slverr);
    env.check(!slverr, $sformatf("fixed size write for allocation %0d refused", grant.alloc));
    write(CW_UNIT_BWA, base, {1'b1, 1'b0, 2'd0, 1'b0, bursts, 16'd0, grant.onu_id[7:0]}, slverr);
    env.check(!slverr, $sformatf("allocation %0d write refused", grant.alloc));
  endtask

  // The shadow bank becomes active at a frame sync, unless it is refused
  task commit(cw_env env);
    bit slverr;
    bit [31:0] value;
    int polls = 0;
    write(CW_UNIT_BWA, 20'h000, 32'h1, slverr);
    env.check(!slverr, "allocator COMMIT write refused");
    do begin
      repeat (200) @(posedge env.ds_vif.clk);
      read(CW_UNIT_BWA, 20'h004, value, slverr);
      polls++;
    end while (value[1] && polls < 2 * CW_FRAME_CYCLES / 200);
    env.check(!slverr && !value[1] && !value[2], $sformatf(
              "allocator STATUS 0x%08h after commit", value));
  endtask
endclass
