// Design review cases that need exact register timing at the top level

// Key writes at the frame sync that ends a lock, and switch arms near the
// frame sync of S - 1. Each write's access phase is taken from the APB
// signals, so the expected outcome follows from the cycle the write counts
// in (A + 1) rather than from when the testbench asked for it.
class cw_review_key_timing_test extends cw_ctl_shadow_test;
  localparam bit [19:0] AesKey0 = 20'h000;
  localparam bit [19:0] AesKeyWrite = 20'h010;
  localparam bit [19:0] AesSwitchFrame = 20'h014;
  localparam bit [19:0] AesSwitchArm = 20'h018;
  localparam bit [19:0] AesOnuState = 20'h1000;

  int lock_offsets[$];
  int arm_offsets[$];
  int arm_late;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 4;
    ds_frames = 10;
    stretch_watchdog(60);
  endfunction

  task load_key(int onu, bit slot, bit refused, string what);
    bit slverr;
    for (int i = 0; i < 4; i++) begin
      env.regs.write(CW_UNIT_AES, AesKey0 + 4 * i, $urandom, slverr);
      env.check(!slverr, $sformatf("KEY%0d write refused", i));
    end
    write_expect(CW_UNIT_AES, AesKeyWrite, {23'd0, slot, onu[7:0]}, refused, what);
  endtask

  // First cycle of the next access phase, numbered as sync_cycle numbers
  // the serializer's handshakes
  task timed_write(bit [19:0] offset, bit [31:0] value, output longint unsigned access,
                   output bit slverr);
    fork
      begin
        @(negedge env.ds_vif.clk);
        while (!(env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1 &&
                 env.apb_vif.paddr === env.regs.address(CW_UNIT_AES, offset)))
          @(negedge env.ds_vif.clk);
        access = env.ser.cycle + 1;
      end
      env.regs.write(CW_UNIT_AES, offset, value, slverr);
    join
  endtask

  task wait_until(longint target);
    while (longint'(env.ser.cycle) + 2 < target) @(negedge env.ds_vif.clk);
  endtask

  // One switch frame S for four ONUs. Two are armed early and their old
  // slot is written at the frame sync that ends the lock. The other two are
  // armed around the frame sync of S - 1, and a write to their old slot
  // in frame S + Teqd + 2 tells whether their switch came at S or S + 1.
  task round(int aim, int base_onu);
    int early[2] = '{base_onu, base_onu + 1};
    int late[2] = '{base_onu + 2, base_onu + 3};
    longint unsigned switch_frame, lock_frame, sync, access;
    bit slverr;
    bit [31:0] state;
    bit must_switch_at_s[2];
    bit probe_refused[2];

    foreach (early[i]) load_key(early[i], 1, 0, "KEY_WRITE to the inactive slot");
    foreach (late[i]) load_key(late[i], 1, 0, "KEY_WRITE to the inactive slot");
    switch_frame = line_frame() + 3;
    lock_frame = switch_frame + env.teqd + 2;
    $display("keys: round at frame %0d, switch frame %0d, lock ends at frame %0d", line_frame(),
             switch_frame, lock_frame);
    write_expect(CW_UNIT_AES, AesSwitchFrame, switch_frame[31:0], 0, "SWITCH_FRAME");
    foreach (early[i]) write_expect(CW_UNIT_AES, AesSwitchArm, early[i], 0, "SWITCH_ARM");

    // arms around the frame sync of S - 1
    @(negedge env.ds_vif.clk);
    sync = sync_cycle(switch_frame - 1);
    if (sync == 0) begin
      env.check(0, $sformatf("frame %0d sync cannot be predicted", switch_frame - 1));
      return;
    end
    fork
      check_sync(switch_frame - 1, sync);
    join_none
    wait_until(longint'(sync) + aim - 1);
    foreach (late[i]) begin
      timed_write(AesSwitchArm, late[i], access, slverr);
      env.check(!slverr, $sformatf("SWITCH_ARM of ONU %0d refused", late[i]));
      arm_offsets.push_back(int'(longint'(access) - longint'(sync)));
      must_switch_at_s[i] = access + 1 < sync;
    end

    // old slots at the frame sync that ends the lock
    wait_line_frame(lock_frame - 2);
    foreach (early[i]) begin
      bit [31:0] key = $urandom;
      for (int w = 0; w < 4; w++) begin
        env.regs.write(CW_UNIT_AES, AesKey0 + 4 * w, key, slverr);
        env.check(!slverr, "KEY write refused");
      end
    end
    @(negedge env.ds_vif.clk);
    sync = sync_cycle(lock_frame);
    if (sync == 0) begin
      env.check(0, $sformatf("frame %0d sync cannot be predicted", lock_frame));
      return;
    end
    fork
      check_sync(lock_frame, sync);
    join_none
    wait_until(longint'(sync) + aim);
    foreach (early[i]) begin
      bit locked;
      timed_write(AesKeyWrite, {23'd0, 1'b0, 8'(early[i])}, access, slverr);
      locked = access + 1 <= sync;
      lock_offsets.push_back(int'(longint'(access) - longint'(sync)));
      env.check(slverr == locked, $sformatf(
                "KEY_WRITE of ONU %0d counting %0d cycles from the sync that ends the lock: PSLVERR %0d, expected %0d",
                early[i], longint'(access) + 1 - longint'(sync), slverr, locked));
    end

    // the late arms took effect at S or S + 1
    while (env.ser.cycle < sync + 3000) @(negedge env.ds_vif.clk);
    foreach (late[i]) begin
      env.regs.read(CW_UNIT_AES, AesOnuState + 4 * late[i], state, slverr);
      env.check(!slverr && state[0] && !state[1], $sformatf(
                "ONU %0d state 0x%02h in frame %0d, two frames after the switch", late[i], state,
                lock_frame));
      for (int w = 0; w < 4; w++) begin
        env.regs.write(CW_UNIT_AES, AesKey0 + 4 * w, $urandom, slverr);
        env.check(!slverr, "KEY write refused");
      end
      env.regs.write(CW_UNIT_AES, AesKeyWrite, {23'd0, 1'b0, 8'(late[i])}, probe_refused[i]);
      env.check(!(must_switch_at_s[i] && probe_refused[i]), $sformatf(
                "ONU %0d armed before the sync of S - 1 is still locked in frame S + Teqd + 2",
                late[i]));
      if (probe_refused[i]) arm_late++;
    end

    // a switch at S + 1 ends its lock a frame later
    wait_line_frame(lock_frame + 1);
    wait_cycles(3000);
    foreach (late[i]) begin
      if (!probe_refused[i]) continue;
      write_expect(CW_UNIT_AES, AesKeyWrite, {23'd0, 1'b0, 8'(late[i])}, 0, $sformatf(
                   "KEY_WRITE of ONU %0d in frame S + 1 + Teqd + 2", late[i]));
    end
  endtask

  virtual task body();
    queue_ds_traffic(ds_frames);
    round(-1, 8);
    round(0, 12);
    queue_us_traffic(us_frames);
    wait_frames(2);
  endtask

  function string offsets_text(int offsets[$]);
    string text = "";
    foreach (offsets[i]) text = {text, $sformatf(" %0d", offsets[i])};
    return text;
  endfunction

  virtual function void final_checks();
    super.final_checks();
    env.check(lock_offsets.size() == 4 && arm_offsets.size() == 4,
              "a round of the key timing test did not finish");
    env.check(lock_offsets.find_first_index(x) with (x == -1) .size() == 1 &&
              lock_offsets.find_first_index(x) with (x == 0) .size() == 1,
              "no KEY_WRITE counted in the sync cycle that ends the lock and in the cycle after");
    $display("keys: KEY_WRITE access phases at%s cycles from the sync that ends the lock",
             offsets_text(lock_offsets));
    $display("keys: SWITCH_ARM access phases at%s cycles from the sync of S - 1, %0d switches at S + 1",
             offsets_text(arm_offsets), arm_late);
  endfunction
endclass

// Two ONUs are ranged, and the first is disabled and enabled by command. It
// holds an ONU ID, so it takes the disable message only by its serial
// number, forgets the ID, and must be found and ranged again after the
// enable without sharing an ID with the other ONU.
class cw_review_disable_test extends cw_ctl_activation_test;
  localparam bit [19:0] RngOnuCommand = 20'h03C;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    onu_count = 2;
    still = 1;
  endfunction

  task check_state_of(int id, int expected, string what);
    bit [31:0] status;
    bit slverr;
    env.regs.write(CW_UNIT_RNG, RngOnuSelect, id, slverr);
    wait_cycles(1000);
    env.regs.read(CW_UNIT_RNG, RngOnuStatus, status, slverr);
    env.check(!slverr && status[2:0] == expected, $sformatf(
              "ONU ID %0d %s: ONU_STATUS 0x%08h, state %0d expected", id, what, status, expected));
  endtask

  virtual task body();
    cw_onu onu;
    int first_id;
    int waited = 0;
    int bound = activation_bound();
    bit [31:0] ranged_before, ranged;
    bit slverr;
    enable_ranging(ranging_started);
    provision();
    activate();
    if (!all_assigned()) return;
    onu = env.onus[0];
    first_id = onu.onu_id;
    check_onu_state(onu, 3);
    env.regs.read(CW_UNIT_RNG, RngRanged, ranged_before, slverr);

    // disable
    write_expect(CW_UNIT_RNG, RngOnuCommand, {22'd0, 2'd1, 8'(first_id)}, 0,
                 "ONU_COMMAND disable");
    wait_frames(4);
    env.check(onu.disabled && onu.onu_id == cw_onu::Unassigned, $sformatf(
              "%s in operation with ID %0d after its disable: disabled %0d, ONU ID %0d",
              onu.name, first_id, onu.disabled, onu.onu_id));
    check_state_of(first_id, 5, "after the disable");

    // enable, then discovery and ranging again
    write_expect(CW_UNIT_RNG, RngOnuCommand, {22'd0, 2'd2, 8'(first_id)}, 0,
                 "ONU_COMMAND enable");
    do begin
      wait_frames(1);
      waited++;
      env.regs.read(CW_UNIT_RNG, RngRanged, ranged, slverr);
    end while ((onu.onu_id == cw_onu::Unassigned || ranged <= ranged_before) && waited < bound);
    $display("activation: %s ranged again as ONU ID %0d after %0d frames (bound %0d), RANGED %0d",
             onu.name, onu.onu_id, waited, bound, ranged);
    env.check(!onu.disabled && onu.onu_id != cw_onu::Unassigned && ranged > ranged_before,
              $sformatf("%s not ranged again within %0d frames of its enable", onu.name, bound));
    env.check(onu.onu_id != env.onus[1].onu_id, $sformatf(
              "both ONUs hold ONU ID %0d", onu.onu_id));
    if (onu.onu_id != cw_onu::Unassigned) check_onu_state(onu, 3);
    check_onu_state(env.onus[1], 3);

    // traffic both ways under the new ID
    foreach (env.onus[i]) if (env.onus[i].onu_id != cw_onu::Unassigned) adopt(env.onus[i]);
    ds_frames = 8 * onu_ids.size();
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(5);
  endtask
endclass

// The drain of the allocator test at Teqd 3, with the ONU's fixed region
// stretched to unit 77,000 or so. Its dynamic burst then takes the end of
// the frame, and the report in its first codeword reaches the allocator
// after map F + Teqd + 2 has started, so it counts in map F + Teqd + 3 with
// the grants of all five kept maps taken off.
class cw_review_report_distance_test extends cw_bwa_drain_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    frames_each = 4;
    fixed_size = 16200;
  endfunction

  virtual function void final_checks();
    super.final_checks();
    env.check(env.grant_model.longest_distance == env.teqd + 3, $sformatf(
              "reports counted at most %0d maps after their burst's map, Teqd + 3 = %0d expected",
              env.grant_model.longest_distance, env.teqd + 3));
  endfunction
endclass

function automatic cw_top_test cw_review_create(string test_name, cw_env test_env);
  case (test_name)
    "ctl_review_key_timing": begin
      cw_review_key_timing_test t = new(test_env, test_name);
      return t;
    end
    "review_report_distance": begin
      cw_review_report_distance_test t = new(test_env, test_name);
      return t;
    end
    "ctl_review_disable": begin
      cw_review_disable_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
