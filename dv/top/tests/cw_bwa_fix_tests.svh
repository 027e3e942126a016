// Allocator drains across a change of Teqd and across a reset

// Register writes of the drain test's table, without its tally
class cw_bwa_drain_step_test extends cw_bwa_drain_test;
  localparam bit [19:0] GlobalControl = 20'h008;
  localparam bit [19:0] BwaStaleReports = 20'h038;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  task write_dynamic();
    bit slverr;
    foreach (allocs[a]) begin
      bit [19:0] base = 20'h10000 + 16 * allocs[a];
      bit [1:0] cls = 2'(classes[a]);
      env.regs.write(CW_UNIT_BWA, base + 8, {maximum[a][15:0], 16'd0}, slverr);
      env.check(!slverr, $sformatf("rate write for allocation %0d refused", allocs[a]));
      env.regs.write(CW_UNIT_BWA, base + 12, weight[a], slverr);
      env.check(!slverr, $sformatf("weight write for allocation %0d refused", allocs[a]));
      env.regs.write(CW_UNIT_BWA, base, {1'b1, 1'b0, cls, 20'd0, 8'd3}, slverr);
      env.check(!slverr, $sformatf("allocation %0d write refused", allocs[a]));
    end
    env.regs.write(CW_UNIT_BWA, 20'h020, 32'd400, slverr);
    env.check(!slverr, "QUANTUM write refused");
    env.regs.write(CW_UNIT_BWA, 20'h024, {16'd0, 8'd1, 8'd0}, slverr);
    env.check(!slverr, "AGEING write refused");
  endtask

  // A new backlog on both allocations, counted from here on
  task queue_backlog(int id_base);
    foreach (allocs[a]) begin
      cw_alloc_queue queue = env.onus[0].allocs[allocs[a]];
      for (int i = 0; i < frames_each; i++) begin
        cw_eth_frame frame = new;
        frame.id = id_base + 1000 * a + i;
        frame.max_length = us_max_length;
        if (!frame.randomize() with {port == queue.ports[0];}) $fatal(1, "randomize failed");
        queue.frames.push_back(frame);
      end
      backlog[a] = queue.backlog_words();
      granted_before[a] = tally.words[allocs[a]];
      polls_before[a] = tally.polls[allocs[a]];
    end
    queued_frame = map_check.last_frame;
  endtask

  task set_teqd(int teqd);
    bit slverr;
    env.regs.write(CW_UNIT_GLOBAL, GlobalControl, {env.hard_receiver, 6'd0, 2'(teqd)}, slverr);
    env.check(!slverr, "CONTROL write refused");
    env.teqd = teqd;
    env.rx.teqd = teqd;
  endtask

  // No report of these drains is old enough to be dropped
  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    env.regs.read(CW_UNIT_BWA, BwaStaleReports, value, slverr);
    env.check(!slverr && value == 0, $sformatf("STALE_REPORTS reads %0d, PSLVERR %0d", value, slverr));
  endtask
endclass

// Teqd goes from 1 to 3 halfway through a drain. The windows of bursts
// already granted would move by two frames under the ONU, so, as an
// operator would, we take the table out for a few maps (a commit of the
// empty bank), change Teqd while no burst of the ONU is on the line, and
// commit the table again. Reports then cross five maps instead of three,
// and the maps without grants count as none.
class cw_bwa_teqd_test extends cw_bwa_drain_step_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    drain_frames = 10;
  endfunction

  virtual function void setup();
    super.setup();
    env.teqd = 1;
  endfunction

  // A frame cut by the last grant before the change stays open in the
  // deframer for about ten frames, past its age limit of 8, so the age
  // check is off here
  virtual task configure_more();
    bit slverr;
    super.configure_more();
    env.regs.write(CW_UNIT_USD, 20'h000, 32'd0, slverr);
    env.check(!slverr, "deframer AGE_LIMIT write refused");
  endtask

  virtual task body();
    cw_grant_setup none[$];
    super.body();
    wait_frames(6);

    // the bank after the first commit is the empty one of reset
    map_check.commit(none);
    env.regs.commit(env);
    wait_frames(env.teqd + 4);
    set_teqd(3);
    map_check.commit('{fixed});
    env.regs.commit(env);
    $display("map: Teqd 1 to 3 at map %0d, %0d and %0d words granted before", map_check.last_frame,
             tally.words[allocs[0]] - granted_before[0], tally.words[allocs[1]] - granted_before[1]);
  endtask
endclass

// A reset halfway through a drain at Teqd 3, with reports and grants in
// flight. Everything on the line and in the ONU's queues is lost, so the
// table is written again and a new backlog is queued, which must drain
// within the same bound as the first one would have.
class cw_bwa_reset_drain_test extends cw_bwa_drain_step_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual task body();
    cw_grant_setup kept_grants[$];
    bit ready;
    super.body();
    wait_frames(7);
    repeat ($urandom_range(40000, 0)) @(posedge env.ds_vif.clk);
    $display("map: reset at map %0d, %0d and %0d words granted before", map_check.last_frame,
             tally.words[allocs[0]] - granted_before[0], tally.words[allocs[1]] - granted_before[1]);
    env.assert_reset($urandom_range(40, 2));
    map_check.reset();
    env.release_and_wait(ready);
    if (!ready) return;

    // profiles only, then the whole table in one commit as at the start
    kept_grants = env.grants;
    env.grants.delete();
    env.configure();
    env.grants = kept_grants;
    model_table();
    env.regs.add_grant(fixed, env);
    write_dynamic();
    env.regs.commit(env);
    wait_frames(4);
    queue_backlog(600000);
  endtask
endclass

function automatic cw_top_test cw_bwa_fix_create(string test_name, cw_env test_env);
  case (test_name)
    "bwa_teqd": begin
      cw_bwa_teqd_test t = new(test_env, test_name);
      return t;
    end
    "bwa_reset_drain": begin
      cw_bwa_reset_drain_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
