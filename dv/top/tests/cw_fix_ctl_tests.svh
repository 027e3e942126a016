// Activation and message cases where ranging and the CPU meet on the pool,
// the broadcast queue and the quiet window tap

class cw_fix_ctl_test extends cw_act_test;
  localparam bit [19:0] RngOnuCommand = 20'h03C;
  localparam bit [19:0] RngCommandStatus = 20'h040;
  localparam bit [19:0] RngRangeError = 20'h088;
  localparam bit [19:0] MsgRetryLimit = 20'h004;
  localparam bit [19:0] MsgOnuReset = 20'h00C;
  localparam bit [19:0] MsgRefused = 20'h010;
  localparam bit [19:0] MsgFreeSlots = 20'h02C;
  localparam bit [19:0] BwaQuiet = 20'h028;
  localparam bit [19:0] BwaQuietStart = 20'h02C;
  localparam bit [7:0] CpuType = 8'h10;
  localparam int KeptSlots = 16;
  localparam int StateFree = 0;
  localparam int CommandDisable = 1;
  localparam int CommandEnable = 2;

  int first_count;
  int late_count;
  int unsigned next_tag = 1;

  // CPU load run by a thread of its own
  bit flood_broadcast;
  bit flood_unicast;
  int flood_ids[$];

  // cycle at which each line frame began, as the parser saw it
  longint unsigned frame_cycle[longint unsigned];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
    case (test_name)
      "act_lost_pool": begin
        first_count = 16;
        late_count  = 1;
      end
      "ctl_cpu_wait": first_count = 16;
      "act_disable_full": begin
        first_count = 2;
        late_count  = 1;
      end
      "act_quiet_behind": begin
        first_count = 5;
        late_count  = 2;
      end
      default: first_count = 1;
    endcase
    onu_count = first_count;
    stretch_watchdog(activation_bound() + 200);
  endfunction

  // Every ONU at 10 Gb/s on one shared parser, so that 17 of them cost
  // little more than one. ONUs past first_count start dark.
  virtual function void setup();
    env.cpu.closed = 0;
    for (int i = 0; i < first_count + late_count; i++) begin
      cw_onu_setup onu_setup = new;
      cw_onu onu;
      onu_setup.onu_id = 200 + i;
      onu_setup.rate = CW_RATE_10G;
      onu_setup.map_ports = 0;
      onu = env.add_onu(onu_setup);
      if (i > 0) begin
        void'(env.ser.listeners.pop_back());
        env.onus[0].parser.map_listeners.push_back(onu);
        env.onus[0].parser.message_listeners.push_back(onu);
      end
      onu.activation = 1;
      onu.onu_id = cw_onu::Unassigned;
      onu.serial = {32'h4357_4658, i[31:0]};
      onu.rtt_bits = 2000 + 1700 * i;
      onu.distance_cycles = onu.rtt_bits / 55;
      onu.max_delay_bits = quiet_units * 16 - onu.rtt_bits - 4000;
      onu.id_alloc_base = 12'h060;
      onu.id_us_port_base = 12'h200;
      onu.id_ds_port_base = 12'h400;
      onu.dark = i >= first_count;
    end
    env.onus[0].parser.keep_messages = 1;
    env.scoreboard.idle_watcher = -1;
  endfunction

  virtual task start_watchers();
    super.start_watchers();
    fork
      watch_frames();
      run_load();
    join_none
  endtask

  task watch_frames();
    longint unsigned seen = '1;
    forever begin
      wait_cycles(50);
      if (env.onus.size() == 0 || !env.onus[0].parser.counter_known) continue;
      if (line_frame() != seen) begin
        seen = line_frame();
        frame_cycle[seen] = env.cycle;
      end
    end
  endtask

  // Keeps at most two transfers waiting at the agent, broadcasts or unicast
  // messages to the listed IDs in turn
  task run_load();
    int turn = 0;
    forever begin
      wait_cycles(10);
      if (env.cpu.to_block.size() >= 2) continue;
      if (flood_broadcast) env.cpu.send(make_message(8'hff));
      if (flood_unicast && flood_ids.size() != 0) begin
        env.cpu.send(make_message(flood_ids[turn%flood_ids.size()]));
        turn++;
      end
    end
  endtask

  // Bytes 4 and 5 carry a tag that names the message on the line
  function cw_cpu_msg make_message(bit [7:0] onu);
    cw_cpu_msg message = new;
    message.kind = CW_CPU_SEND;
    message.onu  = onu;
    foreach (message.body[i]) message.body[i] = 0;
    message.body[1] = CpuType;
    {message.body[4], message.body[5]} = next_tag[15:0];
    next_tag++;
    return message;
  endfunction

  task write_ok(bit [3:0] unit, bit [19:0] offset, bit [31:0] value, string what);
    bit slverr;
    env.regs.write(unit, offset, value, slverr);
    env.check(!slverr, $sformatf("%s write refused", what));
  endtask

  task read_reg(bit [3:0] unit, bit [19:0] offset, output bit [31:0] value);
    bit slverr;
    env.regs.read(unit, offset, value, slverr);
    env.check(!slverr, $sformatf("read of unit %0d offset 0x%05h refused", unit, offset));
  endtask

  task wait_ranged(int count, int bound, string what);
    bit [31:0] ranged;
    int waited = 0;
    forever begin
      read_reg(CW_UNIT_RNG, RngRanged, ranged);
      if (ranged >= count || waited >= bound) break;
      wait_frames(1);
      waited++;
    end
    $display("activation: RANGED %0d after %0d frames, %s", ranged, waited, what);
    env.check(ranged >= count, $sformatf("RANGED %0d of %0d within %0d frames, %s", ranged, count,
                                         bound, what));
  endtask

  // ONU_STATUS state of one ID, from a fresh snapshot
  task onu_state(int id, output int state);
    bit [31:0] status;
    write_ok(CW_UNIT_RNG, RngOnuSelect, id, "ONU_SELECT");
    wait_cycles(600);
    read_reg(CW_UNIT_RNG, RngOnuStatus, status);
    if (!status[31]) begin
      wait_cycles(2000);
      read_reg(CW_UNIT_RNG, RngOnuStatus, status);
    end
    env.check(status[31], $sformatf("snapshot of ONU %0d not taken", id));
    state = status[2:0];
  endtask

  task command(int id, int kind);
    bit [31:0] busy;
    write_ok(CW_UNIT_RNG, RngOnuCommand, {22'd0, kind[1:0], id[7:0]}, "ONU_COMMAND");
    for (int i = 0; i < 20; i++) begin
      wait_cycles(100);
      read_reg(CW_UNIT_RNG, RngCommandStatus, busy);
      if (!busy[0]) break;
    end
    env.check(!busy[0], $sformatf("command %0d for ONU %0d still waiting", kind, id));
  endtask

  function cw_onu holder_of(int id);
    foreach (env.onus[i]) if (env.onus[i].onu_id == id) return env.onus[i];
    return null;
  endfunction

  function cw_line_message line_log(int index);
    return env.onus[0].parser.line_messages[index];
  endfunction

  function int line_count();
    return env.onus[0].parser.line_messages.size();
  endfunction

  static function bit [63:0] serial_in(cw_line_message message);
    bit [63:0] value = '0;
    for (int i = 0; i < 8; i++) value = {value[55:0], message.body[4+i]};
    return value;
  endfunction

  // An ID may go to a new serial number on the line only after the ONU that
  // held it was sent its deactivate, or a disable for its serial number
  function int check_handovers();
    bit [63:0] owner[int];
    bit cleared[int];
    int handovers = 0;
    for (int i = 0; i < line_count(); i++) begin
      cw_line_message message = line_log(i);
      bit broadcast = message.body[CW_MSG_FLAGS_BYTE][1];
      case (message.body[CW_MSG_TYPE_BYTE])
        cw_onu::MsgAssign:
        if (broadcast) begin
          int id = message.body[12];
          bit [63:0] serial = serial_in(message);
          if (owner.exists(id) && owner[id] != serial) begin
            handovers++;
            env.check(cleared[id], $sformatf(
                      "TC frame %0d assigns ID %0d to serial 0x%016h before the deactivate of its holder 0x%016h reached the line",
                      message.frame, id, serial, owner[id]));
          end
          owner[id]   = serial;
          cleared[id] = 0;
        end
        cw_onu::MsgDeactivate:
        if (!broadcast) cleared[message.body[CW_MSG_ONU_BYTE]] = 1;
        cw_onu::MsgDisable:
        if (broadcast && message.body[12] == 1)
          foreach (owner[id]) if (owner[id] == serial_in(message)) cleared[id] = 1;
        default: ;
      endcase
    end
    return handovers;
  endfunction

  // No two ONUs that hear the line hold one ID
  function void check_one_holder(string when);
    int holder[int];
    int clashes = 0;
    foreach (env.onus[i]) begin
      cw_onu onu = env.onus[i];
      if (onu.dark || onu.onu_id == cw_onu::Unassigned) continue;
      if (holder.exists(onu.onu_id)) begin
        clashes++;
        env.check(0, $sformatf("%s: %s and %s both hold ONU ID %0d", when,
                               env.onus[holder[onu.onu_id]].name, onu.name, onu.onu_id));
      end else holder[onu.onu_id] = i;
    end
    if (clashes == 0) env.check(1, "");
  endfunction

  function int count_status(bit [7:0] kind, bit [7:0] mask, bit [7:0] value, int from = 0);
    count_status = 0;
    for (int i = from; i < env.cpu.from_block.size(); i++)
    if (env.cpu.from_block[i].kind == kind && (env.cpu.from_block[i].status & mask) == value)
      count_status++;
  endfunction

  // A quiet window asked for by software, at the allocator's QUIET_START
  task software_window(int units);
    write_ok(CW_UNIT_BWA, BwaQuiet, {1'b1, 13'd0, units[17:0]}, "allocator QUIET");
  endtask

  // An ONU let in after the ranging parameters went by takes them as heard
  function void let_in(cw_onu onu);
    onu.dark = 0;
    onu.teqd = env.teqd;
    onu.parameters_seen = 1;
    onu.parameters_frame = line_frame();
  endfunction

  // ranging counters and discovery events, for the log
  task show_counters();
    bit [31:0] counts[12];
    for (int i = 0; i < 12; i++) read_reg(CW_UNIT_RNG, 20'h080 + 4 * i, counts[i]);
    $display(
        "activation: RESPONSES %0d DROPPED %0d RANGE_ERROR %0d RANGED %0d RANGE_RETRY %0d RANGE_FAILED %0d KNOWN %0d",
        counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[11]);
    foreach (env.cpu.from_block[i])
    if (env.cpu.from_block[i].kind == CW_CPU_DISCOVERY) begin
      cw_cpu_msg response = env.cpu.from_block[i];
      $display("activation: response of serial %02h, delay %0d, sequence %0d, position %0d",
               response.body[7], {response.body[8], response.body[9], response.body[10],
                                  response.body[11]}, {response.body[14], response.body[15]},
               {response.body[16], response.body[17], response.body[18]});
    end
  endtask

  // ---------------------------------------------------------------- pool

  // The CPU fills every unicast queue of the 16-ONU build to 15. The ONUs
  // lose the CPU's messages, so each queue fails once and is held with the
  // rest queued, and the CPU ends at its 240 slots.
  task fill_pool();
    bit [31:0] free, refused;
    int waited;
    write_ok(CW_UNIT_MSG, MsgQueueDepth, 15, "QUEUE_DEPTH");
    write_ok(CW_UNIT_MSG, MsgTimeout, 1, "TIMEOUT");
    write_ok(CW_UNIT_MSG, MsgRetryLimit, 0, "RETRY_LIMIT");
    foreach (env.onus[i]) env.onus[i].drop_type = CpuType;
    flood_ids.delete();
    for (int id = 0; id < 16; id++) flood_ids.push_back(id);
    flood_unicast = 1;
    for (waited = 0; waited < 20; waited++) begin
      wait_frames(1);
      read_reg(CW_UNIT_MSG, MsgFreeSlots, free);
      read_reg(CW_UNIT_MSG, MsgRefused, refused);
      if (free[8:0] <= KeptSlots && refused > 40) break;
    end
    wait_frames(2);
    flood_unicast = 0;
    wait_cycles(2000);
    env.cpu.to_block.delete();
    read_reg(CW_UNIT_MSG, MsgFreeSlots, free);
    $display("messages: %0d free slots after %0d frames of CPU fill, %0d refused", free[8:0],
             waited, refused);
    env.check(free[8:0] == KeptSlots, $sformatf(
              "the CPU filled the pool down to %0d free slots, the kept slots are %0d", free[8:0],
              KeptSlots));
  endtask

  task wait_free(int slots, int frames, string what);
    bit [31:0] free;
    int waited;
    for (waited = 0; waited < frames; waited++) begin
      read_reg(CW_UNIT_MSG, MsgFreeSlots, free);
      if (free[8:0] == slots) break;
      wait_frames(1);
    end
    $display("messages: %0d free slots %s, after %0d frames", free[8:0], what, waited);
    env.check(free[8:0] == slots, $sformatf("FREE_SLOTS %0d %s, expected %0d", free[8:0], what,
                                            slots));
  endtask

  // Every ONU stops at once, so that ranging finds them all lost
  task cut_feeder(int first, int last);
    for (int i = first; i <= last; i++) env.onus[i].dark = 1;
  endtask

  // Feeder cut with the pool full. ID 0's holder has a correction out that
  // it never acknowledges, the others are cut and their deactivates take
  // the rest of the kept slots, then ID 0 is cut too, so that its
  // deactivate waits. A new ONU answers software windows from then on. The
  // line must carry the deactivate for ID 0 before it assigns ID 0 again.
  task body_lost_pool();
    cw_onu keeper;
    cw_onu newcomer = env.onus[first_count];
    bit [31:0] corrections;
    int state;
    int waited;
    int deactivate_seen;
    int handovers;
    longint unsigned free_frame;
    longint deactivate_frame = -1;
    longint response_frame = -1;
    enable_ranging(ranging_started);
    if (!ranging_started) return;
    provision();
    wait_ranged(first_count, activation_bound(), "before the cut");
    keeper = holder_of(0);
    if (env.failed != 0 || keeper == null) begin
      env.check(0, "no ONU holds ID 0 after activation");
      return;
    end
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    fill_pool();

    // Deactivates and the correction outlive the 16 to 32 frames of a lost
    // ID. The correction and the 15 deactivates go out within a sweep or
    // two of each other, so that they end together and their slots come
    // back in one sweep, to ID 0's deactivate and the next assign at once.
    write_ok(CW_UNIT_MSG, MsgTimeout, 12, "TIMEOUT");
    write_ok(CW_UNIT_MSG, MsgRetryLimit, 3, "RETRY_LIMIT");
    keeper.drop_acks = 1 << 30;
    keeper.step_frame = line_frame() + 1;
    keeper.step_bits = 30;
    foreach (env.onus[i]) if (env.onus[i] != keeper && i < first_count) env.onus[i].dark = 1;

    // the third burst after the step trips the filter, then ID 0 goes dark
    wait_line_frame(keeper.step_frame + 3);
    keeper.dark = 1;
    deactivate_seen = line_count();
    wait_free(0, 12, "with 15 deactivates and the correction out");
    read_reg(CW_UNIT_RNG, RngCorrections, corrections);
    env.check(corrections >= 1, $sformatf("no correction for %s after a 30-bit step", keeper.name));

    // ID 0 is lost after LOB_COUNT missing bursts, and its deactivate waits
    for (int f = 0; f < 8; f++) begin
      bit [31:0] free;
      wait_frames(1);
      read_reg(CW_UNIT_MSG, MsgFreeSlots, free);
      onu_state(0, state);
      $display("activation: line frame %0d, ID 0 in state %0d, %0d free slots", line_frame(),
               state, free[8:0]);
    end

    // ID 0 reads free after one or two sweep passes, whether or not its
    // deactivate has gone out. Only handing it to a new ONU must wait.
    for (waited = 0; waited < 80; waited++) begin
      onu_state(0, state);
      if (state == StateFree) break;
      wait_frames(1);
    end
    free_frame = line_frame();
    env.check(state == StateFree, "ID 0 not freed within 80 frames of its loss");
    let_in(newcomer);
    for (waited = 0; waited < 80 && newcomer.onu_id == cw_onu::Unassigned; waited++) begin
      if (waited % 8 == 0) software_window(quiet_units);
      wait_frames(1);
    end
    $display("activation: %s took ID %0d after %0d frames", newcomer.name, newcomer.onu_id, waited);
    env.check(newcomer.onu_id != cw_onu::Unassigned, $sformatf(
              "%s got no ONU ID in %0d frames of software windows", newcomer.name, waited));
    wait_frames(4);

    // A response taken while ID 0's deactivate still waits must get another
    // free ID. Its 0x82 event names the frame it arose in, and the
    // deactivate reaches the line at most three TC frames after the sweep
    // that sends it.
    for (int i = deactivate_seen; i < line_count(); i++)
    if (deactivate_frame < 0 && line_log(i).body[CW_MSG_TYPE_BYTE] == cw_onu::MsgDeactivate
        && line_log(i).body[CW_MSG_ONU_BYTE] == 0)
      deactivate_frame = line_log(i).frame;
    foreach (env.cpu.from_block[i])
    if (response_frame < 0 && env.cpu.from_block[i].kind == CW_CPU_DISCOVERY) begin
      bit [63:0] serial = '0;
      for (int b = 0; b < 8; b++) serial = {serial[55:0], env.cpu.from_block[i].body[b]};
      if (serial == newcomer.serial) response_frame = env.cpu.from_block[i].frame;
    end
    $display("activation: ID 0 free in line frame %0d, its deactivate in TC frame %0d, %s's response in frame %0d, given ID %0d",
             free_frame, deactivate_frame, newcomer.name, response_frame, newcomer.onu_id);
    if (newcomer.onu_id == 0)
      env.check(deactivate_frame >= 0 && deactivate_frame <= response_frame + 3, $sformatf(
                "%s was given ID 0 for a response of frame %0d while ID 0's deactivate waited until TC frame %0d",
                newcomer.name, response_frame, deactivate_frame));
    handovers = check_handovers();
    $display("activation: %0d IDs went to a new serial number on the line", handovers);
    for (int i = deactivate_seen; i < line_count(); i++) begin
      cw_line_message message = line_log(i);
      bit [7:0] kind = message.body[CW_MSG_TYPE_BYTE];
      if (kind == cw_onu::MsgAssign && message.body[12] == 0
          || kind == cw_onu::MsgDeactivate && message.body[CW_MSG_ONU_BYTE] == 0)
        $display("activation: TC frame %0d carries type 0x%02h for ID 0, message %0d of the log",
                 message.frame, kind, i);
    end
    check_one_holder("after the feeder cut");
  endtask

  // The same cut with every ONU at once: 16 deactivates take the kept
  // slots, and a disable then waits for a slot. The CPU's transfers are
  // still taken meanwhile and refused.
  task body_cpu_wait();
    int refused_before;
    int line_before;
    int disables = 0;
    bit [31:0] free;
    longint unsigned started;
    enable_ranging(ranging_started);
    if (!ranging_started) return;
    provision();
    wait_ranged(first_count, activation_bound(), "before the cut");
    if (env.failed != 0) return;
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    fill_pool();
    write_ok(CW_UNIT_MSG, MsgTimeout, 12, "TIMEOUT");
    write_ok(CW_UNIT_MSG, MsgRetryLimit, 3, "RETRY_LIMIT");
    cut_feeder(0, first_count - 1);
    wait_free(0, 12, "with 16 deactivates out");
    if (env.failed != 0) return;

    line_before = line_count();
    command(3, CommandDisable);
    wait_cycles(3000);
    refused_before = env.cpu.from_block.size();
    env.cpu.longest_wait = 0;
    started = env.cycle;
    for (int i = 0; i < 4; i++) env.cpu.send(make_message(8'd5));
    while ((env.cpu.to_block.size() != 0 || env.cpu.busy)
           && env.cycle - started < 2 * CW_FRAME_CYCLES)
      wait_cycles(10);
    $display("messages: four CPU transfers took %0d cycles with the pool full, longest beat wait %0d",
             env.cycle - started, env.cpu.longest_wait);
    env.check(env.cpu.to_block.size() == 0 && !env.cpu.busy, $sformatf(
              "s_cpu_tready held %0d CPU transfers for two frames while ranging waited for a slot",
              env.cpu.to_block.size() + env.cpu.busy));
    env.check(env.cpu.longest_wait <= 32, $sformatf(
              "a CPU beat waited %0d cycles for s_cpu_tready while ranging waited for a slot",
              env.cpu.longest_wait));
    wait_cycles(2000);
    env.check(count_status(CW_CPU_REFUSED, 8'h11, 8'h00, refused_before) == 4, $sformatf(
              "%0d of 4 CPU transfers refused with a 0x83 event while ranging waited for a slot",
              count_status(CW_CPU_REFUSED, 8'h11, 8'h00, refused_before)));

    // the disable really was waiting all along
    read_reg(CW_UNIT_MSG, MsgFreeSlots, free);
    for (int i = line_before; i < line_count(); i++)
    if (line_log(i).body[CW_MSG_TYPE_BYTE] == cw_onu::MsgDisable) disables++;
    env.check(free[8:0] == 0 && disables == 0, $sformatf(
              "the disable was not waiting for a slot: FREE_SLOTS %0d, %0d disables on the line",
              free[8:0], disables));
    env.cpu.to_block.delete();
  endtask

  // ---------------------------------------------------------- broadcasts

  // The CPU keeps QUEUE_DEPTH broadcasts queued. A disable for one ONU
  // fills the queue to QUEUE_DEPTH + 1, and a disable for the other
  // follows before the sweep. The second ONU is then enabled and a new ONU
  // comes: no ID may end up with two ONUs.
  task body_disable_full();
    cw_onu first, second;
    cw_onu newcomer = env.onus[first_count];
    int refusals_before;
    int ranging_refused;
    int waited;
    int first_id, second_id;
    enable_ranging(ranging_started);
    if (!ranging_started) return;
    provision();
    wait_ranged(first_count, activation_bound(), "before the disables");
    if (env.failed != 0 || !all_first_assigned()) begin
      env.check(0, "both ONUs must be in operation before the disables");
      return;
    end
    first  = env.onus[0];
    second = env.onus[1];
    first_id = first.onu_id;
    second_id = second.onu_id;
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    wait_frames(1);

    // A CPU broadcast refused after the sweep shows the queue at its depth.
    // The commands go in well before the next sweep.
    refusals_before = env.cpu.from_block.size();
    flood_broadcast = 1;
    for (waited = 0; waited < 4 * CW_FRAME_CYCLES; waited += 100) begin
      wait_cycles(100);
      if (count_status(CW_CPU_REFUSED, 8'h11, 8'h10, refusals_before) != 0) break;
    end
    env.check(waited < 4 * CW_FRAME_CYCLES, "no CPU broadcast refused: the queue never filled");
    while (env.cycle - frame_cycle[line_frame()] > 20000) wait_cycles(100);
    wait_cycles(3000);
    refusals_before = env.cpu.from_block.size();
    command(first_id, CommandDisable);
    command(second_id, CommandDisable);
    wait_frames(3);
    flood_broadcast = 0;
    wait_cycles(2000);
    env.cpu.to_block.delete();
    wait_frames(2);
    ranging_refused = count_status(CW_CPU_REFUSED, 8'h11, 8'h11, refusals_before);
    $display("activation: %0d ranging broadcasts refused, %s holds %0d, %s holds %0d",
             ranging_refused, first.name, first.onu_id, second.name, second.onu_id);

    // enable the second ONU, then let a new one find a window
    command(second_id, CommandEnable);
    wait_frames(3);
    let_in(newcomer);
    write_ok(CW_UNIT_RNG, RngControl, 32'h3, "ranging CONTROL");
    for (waited = 0; waited < 60; waited++) begin
      if (newcomer.onu_id != cw_onu::Unassigned && newcomer.ranging_bursts > 0) break;
      wait_frames(1);
    end
    env.check(newcomer.onu_id != cw_onu::Unassigned, $sformatf(
              "%s got no ONU ID within %0d frames of the enable", newcomer.name, waited));
    wait_frames(8);
    $display("activation: %s holds %0d, %s holds %0d, %s holds %0d", first.name, first.onu_id,
             second.name, second.onu_id, newcomer.name, newcomer.onu_id);
    check_one_holder("after the disable, the enable and a new ONU");
    void'(check_handovers());
    env.check(!first.disabled || first.onu_id == cw_onu::Unassigned, $sformatf(
              "%s is disabled and still holds ID %0d", first.name, first.onu_id));
  endtask

  function bit all_first_assigned();
    for (int i = 0; i < first_count; i++)
    if (env.onus[i].onu_id == cw_onu::Unassigned) return 0;
    return 1;
  endfunction

  // The CPU keeps the broadcast queue full for 30 frames while it sends six
  // messages to the ONU and the ONU drifts, so that ranging sends delays.
  // Each message must reach the line within the engine's bound, in order.
  task body_bcast_full();
    cw_onu onu = env.onus[0];
    int tags[$];
    longint unsigned taken_frame[$];
    longint unsigned flood_first, flood_last;
    int bound = ONU_COUNT / 4 + 1;
    int eqd_before;
    longint unsigned step_at;
    enable_ranging(ranging_started);
    if (!ranging_started) return;
    provision();
    wait_ranged(1, activation_bound(), "before the flood");
    if (env.failed != 0 || onu.onu_id == cw_onu::Unassigned) return;
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    write_ok(CW_UNIT_MSG, MsgQueueDepth, 15, "QUEUE_DEPTH");
    flood_broadcast = 1;
    wait_frames(2);
    flood_first = line_frame() + 1;
    eqd_before = onu.eqd_bits.size();
    onu.step_frame = line_frame() + 2;
    onu.step_bits = 24;
    step_at = onu.step_frame;
    for (int m = 0; m < 6; m++) begin
      cw_cpu_msg message = make_message(onu.onu_id);
      tags.push_back({message.body[4], message.body[5]});
      env.cpu.send(message);
      while (message.cycle == 0) wait_cycles(10);
      taken_frame.push_back(line_frame());
      wait_frames(2);
    end
    wait_frames(bound + 10);
    flood_last = line_frame() - 1;
    flood_broadcast = 0;
    wait_cycles(2000);
    env.cpu.to_block.delete();
    // The last message may become sendable late in the flood, and its
    // limit is bound + 3 frames after that.
    wait_frames(bound + 3);

    // each CPU message once on the line in time, in order
    begin
      longint unsigned first_seen[int];
      int order[$];
      for (int i = 0; i < line_count(); i++) begin
        cw_line_message message = line_log(i);
        int tag = {message.body[4], message.body[5]};
        if (message.body[CW_MSG_FLAGS_BYTE][1] || message.body[CW_MSG_TYPE_BYTE] != CpuType)
          continue;
        if (message.body[CW_MSG_ONU_BYTE] != onu.onu_id || first_seen.exists(tag)) continue;
        first_seen[tag] = message.frame;
        order.push_back(tag);
      end
      // A message can be sent once it is taken and the ONU's message before
      // it has ended, by the last 0x84 or 0x85 event of the ONU that arose
      // before the message reached the line. It is requested within the
      // bound, then on the line by the second TC frame after, or the third
      // when the partition was full.
      foreach (tags[m]) begin
        longint unsigned sendable = taken_frame[m];
        longint unsigned limit;
        longint unsigned seen = first_seen.exists(tags[m]) ? first_seen[tags[m]] : '1;
        foreach (env.cpu.from_block[e]) begin
          cw_cpu_msg event_message = env.cpu.from_block[e];
          if (event_message.onu != onu.onu_id || event_message.frame >= seen) continue;
          if (event_message.kind != CW_CPU_ACKED && event_message.kind != CW_CPU_FAILED) continue;
          if (event_message.frame > sendable) sendable = event_message.frame;
        end
        limit = sendable + bound + 3;
        env.check(first_seen.exists(tags[m]) && seen <= limit, $sformatf(
                  "CPU message %0d taken in frame %0d, sendable from %0d, is on the line in frame %0d (-1 never), later than %0d",
                  m, taken_frame[m], sendable, first_seen.exists(tags[m]) ? longint'(seen) : -1,
                  limit));
      end
      env.check(order.size() == tags.size() && order == tags, $sformatf(
                "CPU messages reached the line as %p, sent as %p", order, tags));
    end

    // Ranging's delays went out during the flood and were applied once. The
    // fourth burst after the step trips the filter, its offset is in by sync
    // step + Teqd + 4, and the delay is requested within the bound and on the
    // line three TC frames later at most, for the upstream frame after. Two
    // frames more cover a filter that did not start from zero.
    begin
      bit [31:0] corrections;
      int residual = onu.arrival_offset(line_frame() + 2);
      longint unsigned limit = step_at + env.teqd + 4 + bound + 3 + 1 + 2;
      read_reg(CW_UNIT_RNG, RngCorrections, corrections);
      $display("messages: %0d corrections, %0d delays taken, residual %0d bits",
               corrections, onu.eqd_bits.size() - eqd_before, residual);
      env.check(onu.eqd_bits.size() > eqd_before && onu.eqd_from[eqd_before] <= limit,
                $sformatf("no delay reached %s for upstream frame %0d during the flood", onu.name,
                          limit));
      env.check(corrections == onu.eqd_bits.size() - eqd_before, $sformatf(
                "CORRECTIONS %0d, %0d delays on the line", corrections,
                onu.eqd_bits.size() - eqd_before));
      env.check(residual <= 16 && residual >= -8, $sformatf(
                "%s lands %0d bits off after a 24-bit step and the flood", onu.name, residual));
    end

    // while broadcasts wait, no two unicast messages follow each other
    begin
      int adjacent = 0;
      for (int i = 1; i < line_count(); i++) begin
        cw_line_message message = line_log(i);
        cw_line_message previous = line_log(i - 1);
        if (message.frame < flood_first + 1 || message.frame > flood_last) continue;
        if (message.frame != previous.frame) continue;
        if (!message.body[CW_MSG_FLAGS_BYTE][1] && !previous.body[CW_MSG_FLAGS_BYTE][1]) adjacent++;
      end
      env.check(adjacent == 0, $sformatf(
                "%0d unicast messages followed another unicast message while the CPU kept broadcasts queued",
                adjacent));
    end
  endtask

  // ------------------------------------------------------------- windows

  // Teqd 2 and five ONUs with a fixed flow of eight bursts per frame, so a
  // frame holds about 48 descriptors, bursts and the sub-windows between
  // them. Ranging's window of 156,250 units from unit 60,000 is taken at
  // map m, and a software window asked for while it is in progress follows
  // at map m + 3. One new ONU answers ranging's window in its last frame,
  // another answers the software window. Both must be ranged from their own
  // window's start.
  task body_quiet_behind();
    cw_onu late_one = env.onus[first_count];
    cw_onu software_one = env.onus[first_count+1];
    bit [31:0] value;
    int waited;
    longint unsigned quiet_map = 0;
    int late_unit, software_unit;
    enable_ranging(ranging_started);
    if (!ranging_started) return;
    provision();
    wait_ranged(first_count, activation_bound(), "before the fixed bursts");
    if (env.failed != 0 || !all_first_assigned()) return;
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    multiburst();
    wait_frames(3);

    // aim each response at the middle of a gap between the fixed bursts
    late_unit = widest_gap(200, 59000);
    software_unit = widest_gap(61000, 77000);
    $display("windows: responses aimed at unit %0d of the last frame of ranging's window and unit %0d of the software window's first",
             late_unit, software_unit);
    write_ok(CW_UNIT_BWA, BwaQuietStart, 60000, "allocator QUIET_START");
    write_ok(CW_UNIT_RNG, RngQuietUnits, 156250, "QUIET_UNITS");
    late_one.dark = 0;
    late_one.forced_position = longint'(2 * CW_US_UNITS_PER_FRAME + late_unit) * 16;
    write_ok(CW_UNIT_RNG, RngControl, 32'h3, "ranging CONTROL");

    // the software request goes in once ranging's window is in progress
    for (waited = 0; waited < 30 * CW_FRAME_CYCLES; waited += 500) begin
      read_reg(CW_UNIT_BWA, BwaQuiet, value);
      if (value[30]) break;
      wait_cycles(500);
    end
    env.check(value[30], "ranging's quiet window never started");
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    software_window(30000);
    read_reg(CW_UNIT_BWA, BwaQuiet, value);
    env.check(value[31], $sformatf("software quiet request not waiting: QUIET 0x%08h", value));

    // the other ONU comes in after the last map of ranging's window
    for (waited = 0; waited < 10 * CW_FRAME_CYCLES && quiet_map == 0; waited += 500) begin
      foreach (env.onus[0].parser.last_map[i])
      if (env.onus[0].parser.last_map[i].quiet) quiet_map = env.onus[0].parser.last_map_frame;
      wait_cycles(500);
    end
    env.check(quiet_map != 0, "no map with ranging's window reached the line");
    while (env.onus[0].parser.last_map_frame < quiet_map + 2) wait_cycles(500);
    let_in(software_one);
    software_one.forced_position = longint'(software_unit) * 16;
    for (waited = 0; waited < 60; waited++) begin
      if (late_one.ranging_bursts > 0 && software_one.ranging_bursts > 0) break;
      wait_frames(1);
    end
    wait_frames(4);
    $display("windows: ranging's window from map %0d, %s answered in map %0d, %s in map %0d",
             quiet_map, late_one.name, late_one.window_frame, software_one.name,
             software_one.window_frame);
    show_counters();
    foreach (late_one.response_delays[i])
      $display("windows: %s response %0d with delay %0d bits", late_one.name, i,
               late_one.response_delays[i]);
    foreach (software_one.response_delays[i])
      $display("windows: %s response %0d with delay %0d bits", software_one.name, i,
               software_one.response_delays[i]);
    check_register(CW_UNIT_RNG, RngRangeError, 0, "RANGE_ERROR");
    check_register(CW_UNIT_RNG, RngDropped, 0, "DROPPED");
    for (int i = first_count; i < env.onus.size(); i++) begin
      cw_onu onu = env.onus[i];
      longint expected = longint'(env.teqd) * CW_US_UNITS_PER_FRAME * 16 - onu.rtt_bits;
      // An ONU whose response lands two frames into the window is assigned
      // after its three ignored maps, so it may answer the next window too
      env.check(onu.responses_sent >= 1 && onu.eqd_bits.size() != 0, $sformatf(
                "%s: %0d responses, %0d delays", onu.name, onu.responses_sent,
                onu.eqd_bits.size()));
      if (onu.eqd_bits.size() != 0)
        env.check(onu.eqd_bits[0] - expected <= 24 && expected - onu.eqd_bits[0] <= 24, $sformatf(
                  "%s: first delay %0d bits, its round trip %0d gives %0d", onu.name,
                  onu.eqd_bits[0], onu.rtt_bits, expected));
    end
    check_one_holder("after both windows");
  endtask

  // Eight bursts per frame for each ONU in operation. A fixed allocation
  // reserves its ONU's region whether or not the ONU is active, so IDs
  // without an ONU get no allocation and leave their time to the window.
  // The shadow bank holds the reset table from before the first commit.
  task multiburst();
    bit slverr;
    for (int id = 0; id < 16; id++) begin
      cw_grant_setup grant = new;
      env.regs.write(CW_UNIT_BWA, 20'h30000 + 4 * id, {1'b1, 6'd0, CW_RATE_10G, 8'd0, 4'd0, 12'd44},
                     slverr);
      env.check(!slverr, "ONU profile write refused");
      if (holder_of(id) == null) continue;
      grant.alloc = 12'h060 + id;
      grant.onu_id = id;
      grant.size = 2;
      grant.bursts = 8;
      env.regs.add_grant(grant, env);
    end
    env.regs.commit(env);
  endtask

  // Middle of the widest stretch in [low, high) that no burst of the most
  // recent map comes near
  function int widest_gap(int low, int high);
    int starts[$];
    int best = low, best_length = 0;
    int at = low;
    foreach (env.onus[0].parser.last_map[i]) begin
      cw_map_entry entry = env.onus[0].parser.last_map[i];
      if (entry.burst && !entry.quiet) starts.push_back(entry.start);
    end
    starts.sort();
    foreach (starts[i]) begin
      // overhead and guard in front, a one-codeword burst behind
      int first = starts[i] - 100;
      if (first > at && at < high) begin
        int last = first < high ? first : high;
        if (last - at > best_length) begin
          best_length = last - at;
          best = at;
        end
      end
      if (starts[i] + 400 > at) at = starts[i] + 400;
    end
    if (high - at > best_length) begin
      best_length = high - at;
      best = at;
    end
    $display("windows: %0d bursts in map %0d, widest gap in [%0d, %0d) %0d units from unit %0d",
             starts.size(), env.onus[0].parser.last_map_frame, low, high, best_length, best);
    return best + best_length / 2;
  endfunction

  // ----------------------------------------------------------- late delay

  // Teqd 3, DRIFT_HOLD at its reset value, and one 48-bit step in the
  // round trip, which ranging takes off in about five corrections. The CPU
  // keeps the broadcast queue full until a correction has reached the line
  // behind a TC frame whose message partition was full, so that it went out
  // at least one TC frame late. The burst must still land where the delays
  // put it, with every correction applied once.
  task body_delay_late();
    cw_onu onu = env.onus[0];
    bit [31:0] corrections, stopped, corrections_before;
    int late_seen = 0;
    int eqd_before;
    int residual;
    int worst = 0;
    int quiet_frames = 0;
    int line_mark;
    int per_frame[longint unsigned];
    longint unsigned flood_end = 0;
    enable_ranging(ranging_started);
    if (!ranging_started) return;
    provision();
    wait_ranged(1, activation_bound(), "before the step");
    if (env.failed != 0 || onu.onu_id == cw_onu::Unassigned) return;
    write_ok(CW_UNIT_RNG, RngControl, 32'h1, "ranging CONTROL");
    write_ok(CW_UNIT_MSG, MsgQueueDepth, 15, "QUEUE_DEPTH");
    read_reg(CW_UNIT_RNG, RngCorrections, corrections_before);
    eqd_before = onu.eqd_bits.size();
    line_mark = line_count();
    onu.step_frame = line_frame() + 1;
    onu.step_bits = 48;
    flood_broadcast = 1;

    for (int f = 0; f < 100 && quiet_frames < 12; f++) begin
      wait_frames(1);
      residual = onu.arrival_offset(line_frame() + 2);
      if (residual < worst) worst = residual;
      quiet_frames = residual <= 8 && residual >= -8 ? quiet_frames + 1 : 0;
      if (!flood_broadcast) continue;

      // a delay in TC frame n after a full TC frame n - 1
      per_frame.delete();
      for (int i = line_mark; i < line_count(); i++) per_frame[line_log(i).frame]++;
      for (int i = line_mark; i < line_count(); i++) begin
        cw_line_message message = line_log(i);
        if (message.body[CW_MSG_TYPE_BYTE] == cw_onu::MsgEqd
            && message.body[CW_MSG_ONU_BYTE] == onu.onu_id && per_frame.exists(message.frame - 1)
            && per_frame[message.frame-1] == 16)
          late_seen++;
      end
      if (late_seen != 0 || f >= 40) begin
        flood_broadcast = 0;
        flood_end = line_frame();
      end
    end
    env.cpu.to_block.delete();

    per_frame.delete();
    for (int i = line_mark; i < line_count(); i++) per_frame[line_log(i).frame]++;
    for (int i = line_mark; i < line_count(); i++)
    if (line_log(i).body[CW_MSG_TYPE_BYTE] == cw_onu::MsgEqd
        && line_log(i).body[CW_MSG_ONU_BYTE] == onu.onu_id)
      $display("delay: TC frame %0d carries a delay for the ONU, sequence %0d, %0d messages before it",
               line_log(i).frame, line_log(i).body[CW_MSG_SEQ_BYTE],
               per_frame.exists(line_log(i).frame - 1) ? per_frame[line_log(i).frame-1] : 0);
    read_reg(CW_UNIT_RNG, RngCorrections, corrections);
    read_reg(CW_UNIT_RNG, RngStopped, stopped);
    $display("delay: %0d corrections, %0d new delays taken, flood until line frame %0d, residual %0d bits, lowest %0d",
             corrections - corrections_before, onu.eqd_bits.size() - eqd_before, flood_end,
             residual, worst);
    env.check(late_seen != 0, "no correction reached the line behind a full TC frame");
    env.check(quiet_frames >= 12, $sformatf(
              "%s still lands %0d bits off 100 frames after a 48-bit step", onu.name, residual));
    env.check(worst >= -8, $sformatf("%s overshot to %0d bits", onu.name, worst));
    env.check(stopped == 0, $sformatf("STOPPED %0d", stopped));
    env.check(corrections - corrections_before == onu.eqd_bits.size() - eqd_before, $sformatf(
              "%0d corrections sent, the ONU took %0d new delays",
              corrections - corrections_before, onu.eqd_bits.size() - eqd_before));
  endtask

  virtual task body();
    case (name)
      "act_lost_pool": body_lost_pool();
      "ctl_cpu_wait": body_cpu_wait();
      "act_disable_full": body_disable_full();
      "ctl_bcast_full": body_bcast_full();
      "act_quiet_behind": body_quiet_behind();
      "act_delay_late": body_delay_late();
      default: env.check(0, $sformatf("no body for %s", name));
    endcase
  endtask

  // the receiver model reports any two bursts that overlap
  virtual function void final_checks();
    env.check(env.rx.errors == 0, $sformatf("%0d receiver model errors, overlapping bursts included",
                                            env.rx.errors));
  endfunction
endclass

function automatic cw_top_test cw_fix_ctl_create(string test_name, cw_env test_env);
  cw_fix_ctl_test test;
  case (test_name)
    "act_lost_pool", "ctl_cpu_wait", "act_disable_full", "ctl_bcast_full", "act_quiet_behind",
        "act_delay_late": begin
      if (test_name == "act_quiet_behind") test_env.teqd = 2;
      if (test_name == "act_delay_late") test_env.teqd = 3;
      test = new(test_env, test_name);
      return test;
    end
    default: return null;
  endcase
endfunction
