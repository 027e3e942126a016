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

  // A table whose registers are not yet specified cannot be programmed, and
  // the test that needs it fails.
  function void unspecified(cw_env env, string what);
    foreach (missing[i]) if (missing[i] == what) return;
    missing.push_back(what);
    env.check(0, $sformatf("cannot program the %s: its registers are not specified", what));
  endfunction

  task setup_onu(cw_onu_setup setup, cw_env env);
    if (setup.allocs.size() != 0) unspecified(env, "ONU burst profile");
    if (setup.ds_ports.size() != 0) unspecified(env, "port-ID table of the queue manager");
  endtask

  task add_grant(cw_grant_setup grant, cw_env env);
    unspecified(env, "allocation table");
  endtask

  task commit(cw_env env);
    if (env.grants.size() != 0) unspecified(env, "shadow-bank commit");
  endtask
endclass
