// Directed tests: messages per TC frame, bad burst headers, reassembly age

typedef class cw_msg_frame_test;
typedef class cw_bad_header_test;
typedef class cw_age_sweep_test;

// A frame's worth of messages queued at once. Every ONU gets one unicast
// message and the broadcast queue four, all accepted in one line frame, so
// the next sweep stages them together. At most 16 may go into a TC frame, in
// the sweep's order, each exactly once, and the rest go into the next one.
class cw_msg_frame_test extends cw_ctl_test;
  localparam bit [19:0] MsgQueueDepth = 20'h008;
  localparam int MsgPerFrame = 16;
  int broadcasts = 4;
  cw_cpu_msg unicast[int];
  cw_cpu_msg broadcast[$];

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
    drain_frames = 1;
  endfunction

  // one ONU model reads the line for every ONU
  virtual function void setup();
    cw_onu_setup onu = new;
    onu.onu_id = 0;
    onu.rate = us_rate;
    void'(env.add_onu(onu));
    env.onus[0].parser.keep_messages = 1;
    env.cpu.closed = 0;
  endfunction

  function cw_cpu_msg make_message(int onu, int tag);
    cw_cpu_msg message = new;
    message.kind = CW_CPU_SEND;
    message.onu  = onu;
    foreach (message.body[i]) message.body[i] = $urandom;
    message.body[1] = 8'h10;
    {message.body[4], message.body[5]} = tag[15:0];
    return message;
  endfunction

  // The 48 bytes the ONU must see: the engine writes bytes 0, 2 and 3
  function bit same_body(cw_line_message line, cw_cpu_msg sent, bit is_broadcast);
    bit [7:0] onu = is_broadcast ? 8'hff : sent.onu;
    bit [7:0] flags = is_broadcast ? 8'h02 : 8'h01;
    if (line.body[0] != onu || line.body[2] != 0 || line.body[3] != flags) return 0;
    for (int i = 4; i < CW_MSG_BYTES; i++) if (line.body[i] != sent.body[i]) return 0;
    return line.body[1] == sent.body[1];
  endfunction

  virtual task body();
    bit slverr;
    longint unsigned frame;
    longint unsigned sweep_frame;
    int start;
    cw_cpu_msg expected[$];
    bit expected_broadcast[$];
    int per_frame[longint unsigned];
    cw_line_message seen[$];
    longint unsigned first_frame;

    env.regs.write(CW_UNIT_MSG, MsgQueueDepth, 4, slverr);
    env.check(!slverr, "QUEUE_DEPTH write refused");

    // Send early in a line frame, well after that frame's own sweep
    wait_line_frame(line_frame() + 1);
    frame = line_frame();
    wait_cycles(5000);
    for (int b = 0; b < broadcasts; b++) begin
      broadcast.push_back(make_message(8'hff, 1000 + b));
      env.cpu.send(broadcast[b]);
    end
    for (int o = 0; o < onu_count; o++) begin
      unicast[o] = make_message(o, o + 1);
      env.cpu.send(unicast[o]);
    end
    while (env.cpu.to_block.size() != 0 || env.cpu.busy) wait_cycles(10);
    wait_cycles(200);
    env.check(line_frame() == frame, $sformatf(
              "messages taken in line frame %0d, sent from frame %0d", line_frame(), frame));
    env.check(env.cpu.from_block.size() == 0, $sformatf(
              "%0d transfers from the block, no refusal expected", env.cpu.from_block.size()));

    // Sweep order: a broadcast step, then ONU s + k, from s of that sync
    sweep_frame = frame + 1;
    start = sweep_frame % onu_count;
    for (int k = 0; k < onu_count; k++) begin
      if (k < broadcasts) begin
        expected.push_back(broadcast[k]);
        expected_broadcast.push_back(1);
      end
      expected.push_back(unicast[(start+k)%onu_count]);
      expected_broadcast.push_back(0);
    end

    wait_line_frame(sweep_frame + 4);
    foreach (env.onus[0].parser.line_messages[i]) begin
      cw_line_message line = env.onus[0].parser.line_messages[i];
      per_frame[line.frame]++;
      if (line.frame > frame) seen.push_back(line);
    end
    foreach (per_frame[f])
    env.check(per_frame[f] <= MsgPerFrame, $sformatf(
              "TC frame %0d carries %0d messages, at most %0d allowed", f, per_frame[f],
              MsgPerFrame));
    foreach (per_frame[f])
    $display("messages: TC frame %0d carries %0d messages", f, per_frame[f]);

    // sweep of frame t: on the line by TC frame t + 1 or t + 2
    first_frame = seen.size() != 0 ? seen[0].frame : 0;
    env.check(first_frame == sweep_frame + 1 || first_frame == sweep_frame + 2, $sformatf(
              "first messages in TC frame %0d, sweep of frame %0d", first_frame, sweep_frame));
    env.check(seen.size() == expected.size(), $sformatf(
              "%0d messages on the line after frame %0d, %0d sent", seen.size(), frame,
              expected.size()));
    foreach (seen[i]) begin
      longint unsigned due = first_frame + (i < MsgPerFrame ? 0 : 1);
      if (i >= expected.size()) break;
      env.check(same_body(seen[i], expected[i], expected_broadcast[i]), $sformatf(
                "message %0d of the sweep (ONU %0d type 0x%02h) differs from the one sent to %0d",
                i, seen[i].body[0], seen[i].body[1], expected_broadcast[i] ? 255 :
                expected[i].onu));
      env.check(seen[i].frame == due, $sformatf(
                "message %0d of the sweep in TC frame %0d, expected %0d", i, seen[i].frame, due));
    end
  endtask
endclass

// Two ONUs with a message slot in every burst. In the second granted frame
// one burst header has two bit errors and the other names the first ONU
// under a good HEC. Neither slot may reach the CPU, the others must.
class cw_bad_header_test extends cw_top_test;
  localparam bit [19:0] UsdBhBad = 20'h00C;
  localparam bit [19:0] UsdMsgSent = 20'h014;
  localparam bit [19:0] UsdMsgDiscarded = 20'h018;
  localparam bit [19:0] MsgUpSent = 20'h028;
  localparam int Messages = 3;
  localparam int BadFrame = 1;
  int onu_ids[2] = '{3, 7};

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
  endfunction

  virtual function void setup();
    foreach (onu_ids[o]) begin
      cw_onu_setup onu = new;
      cw_grant_setup grant = new;
      cw_onu model;
      onu.onu_id = onu_ids[o];
      onu.rate = us_rate;
      onu.msg_period = 1;
      onu.allocs = '{12'h050 + o};
      onu.us_ports = '{12'h350 + o};
      model = add_quiet_onu(onu);
      model.allocs[onu.allocs[0]].no_traffic = 1;
      grant.alloc = onu.allocs[0];
      grant.onu_id = onu.onu_id;
      grant.size = 20;
      env.grants.push_back(grant);
    end
    env.cpu.closed = 0;
  endfunction

  // The reset empties the ONUs' queues, so the messages wait until here
  virtual task configure_more();
    foreach (env.onus[o])
    for (int m = 0; m < Messages; m++) begin
      cw_up_message up = new;
      foreach (up.body[b]) up.body[b] = $urandom;
      up.body[1] = 8'h20 + m;
      env.onus[o].up_queue.push_back(up);
    end
  endtask

  virtual function void add_faults();
    cw_burst_fault bad_hec = new;
    cw_burst_fault other_onu = new;
    bad_hec.frame = BadFrame;
    bad_hec.header_errors = 2;
    env.onus[0].faults.push_back(bad_hec);
    other_onu.frame = BadFrame;
    other_onu.header_onu = onu_ids[0];
    env.onus[1].faults.push_back(other_onu);
  endfunction

  virtual task body();
    int waited = 0;
    while ((env.onus[0].up_queue.size() != 0 || env.onus[1].up_queue.size() != 0) && waited < 8)
    begin
      wait_frames(1);
      waited++;
    end
    wait_frames(env.teqd + 3);
  endtask

  function bit same_body(cw_cpu_msg transfer, cw_up_message up);
    foreach (up.body[i]) if (transfer.body[i] != up.body[i]) return 0;
    return 1;
  endfunction

  task check_counter(bit [3:0] unit, bit [19:0] offset, int expected, string what);
    bit [31:0] value;
    bit slverr;
    env.regs.read(unit, offset, value, slverr);
    env.check(!slverr && value == expected, $sformatf("%s %0d, expected %0d", what, value, expected
              ));
  endtask

  virtual task check_more();
    int delivered = 0;
    int kept = 0;
    foreach (env.onus[o]) begin
      cw_onu onu = env.onus[o];
      env.check(onu.up_sent.size() == Messages, $sformatf(
                "%s put %0d of %0d messages in its slots", onu.name, onu.up_sent.size(), Messages));
      foreach (onu.up_sent[m]) begin
        cw_up_message up = onu.up_sent[m];
        int copies = 0;
        bit dropped = up.frame == onu.first_frame + BadFrame;
        foreach (env.cpu.from_block[i]) begin
          cw_cpu_msg transfer = env.cpu.from_block[i];
          if (transfer.kind != CW_CPU_UP_MESSAGE || !same_body(transfer, up)) continue;
          copies++;
          env.check(transfer.onu == onu.onu_id, $sformatf(
                    "message of %s from frame %0d reached the CPU as ONU %0d", onu.name,
                    up.frame, transfer.onu));
        end
        $display("messages: %s slot of frame %0d%s reached the CPU %0d times", onu.name, up.frame,
                 dropped ? " (bad header)" : "", copies);
        env.check(copies == (dropped ? 0 : 1), $sformatf(
                  "message of %s in the burst of frame %0d%s reached the CPU %0d times", onu.name,
                  up.frame, dropped ? " with a bad header" : "", copies));
        if (dropped) kept++;
        else delivered++;
      end
    end
    foreach (env.cpu.from_block[i])
    env.check(env.cpu.from_block[i].kind == CW_CPU_UP_MESSAGE, $sformatf(
              "unexpected transfer %s", env.cpu.from_block[i].describe()));
    env.check(kept == 2, $sformatf("%0d slots behind a bad header, 2 planned", kept));
    check_counter(CW_UNIT_USD, UsdBhBad, kept, "deframer BH_BAD");
    check_counter(CW_UNIT_USD, UsdMsgSent, delivered, "deframer MSG_SENT");
    check_counter(CW_UNIT_USD, UsdMsgDiscarded, kept, "deframer MSG_DISCARDED");
    check_counter(CW_UNIT_MSG, MsgUpSent, delivered, "message UP_SENT");
  endtask
endclass

// AGE_LIMIT 1 and one fixed flow of eight bursts a frame. Frame A opens in
// the last burst of a frame and closes in the seventh burst of the next, so
// it is open for less than a frame but across a frame sync, and must leave
// intact. Frame B stays open for three frames: it leaves errored and its
// rest is discarded. Short frames C and D follow on the same port ID.
// The ONU holds its payload back in the bursts between.
class cw_age_sweep_test extends cw_top_test;
  localparam bit [19:0] UsdAgeLimit = 20'h000;
  localparam int Bursts = 8;
  localparam int GrantWords = 40;
  localparam bit [11:0] Port = 12'h360;
  cw_eth_frame frame_a, frame_b, frame_c, frame_d;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
  endfunction

  function cw_eth_frame make_frame(int id, int length);
    cw_eth_frame frame = new;
    frame.id = id;
    frame.fill(length, Port);
    return frame;
  endfunction

  // With 312 bytes a grant for a fragment, A and B need two grants each, and
  // A's rest and C fill one grant exactly, so B starts in the grant after.
  virtual function void setup();
    cw_onu_setup onu = new;
    cw_grant_setup grant = new;
    onu.onu_id = 5;
    onu.rate = CW_RATE_10G;
    onu.allocs = '{12'h060};
    onu.us_ports = '{Port};
    void'(env.add_onu(onu));
    grant.alloc = onu.allocs[0];
    grant.onu_id = onu.onu_id;
    grant.size = GrantWords;
    grant.bursts = Bursts;
    env.grants.push_back(grant);
    frame_a = make_frame(1, 500);
    frame_c = make_frame(2, 8 * GrantWords - 200 - 8);
    frame_b = make_frame(3, 500);
    frame_d = make_frame(4, 64);
    frame_b.at_risk = 1;
    frame_b.doomed = 1;
    env.scoreboard.us_early_close = 1;
  endfunction

  function void hold(int frame, int first, int last);
    for (int b = first; b <= last; b++) begin
      cw_burst_fault fault = new;
      fault.frame = frame;
      fault.burst_index = b;
      fault.hold_payload = 1;
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  // A: last burst of frame 1 to burst 6 of frame 2 (C behind it)
  // B: last burst of frame 2 to the last of frame 5 (D behind it)
  virtual function void add_faults();
    hold(0, 0, Bursts - 1);
    hold(1, 0, Bursts - 2);
    hold(2, 0, Bursts - 3);
    hold(3, 0, Bursts - 1);
    hold(4, 0, Bursts - 1);
    hold(5, 0, Bursts - 2);
  endfunction

  virtual task configure_more();
    bit slverr;
    bit [31:0] value;
    env.regs.write(CW_UNIT_USD, UsdAgeLimit, 1, slverr);
    env.check(!slverr, "AGE_LIMIT write refused");
    env.regs.read(CW_UNIT_USD, UsdAgeLimit, value, slverr);
    env.check(!slverr && value == 1, $sformatf("AGE_LIMIT reads %0d, written 1", value));

    // the reset empties the ONU's queues; the first granted frame is held
    env.onus[0].allocs[12'h060].frames = '{frame_a, frame_c, frame_b, frame_d};
  endtask

  virtual task body();
    int waited = 0;
    while (!us_idle() && waited < 12) begin
      wait_frames(1);
      waited++;
    end
    wait_frames(env.teqd + 3);
  endtask

  // Upstream frame and start unit of the first and last burst that carry a
  // fragment of the frame
  function void span(cw_eth_frame frame, output longint first, output longint last);
    first = -1;
    last  = -1;
    foreach (env.rx.burst_record[r]) begin
      cw_line_burst burst = env.rx.burst_record[r];
      foreach (burst.places[p])
      if (burst.places[p].frame == frame) begin
        longint at = longint'(burst.frame) * CW_US_UNITS_PER_FRAME + burst.start;
        if (first < 0) first = at;
        last = at;
      end
    end
  endfunction

  virtual task check_more();
    longint first, last;
    bit [31:0] value[4];
    bit slverr;
    string names[4] = '{"FRAMES_GOOD", "FRAMES_ERRORED", "FRAMES_DROPPED", "FRAGS_DISCARDED"};
    int expected[4] = '{3, 1, 0, 1};

    span(frame_a, first, last);
    $display("upstream: frame A open from unit %0d of frame %0d to unit %0d of frame %0d",
             first % CW_US_UNITS_PER_FRAME, first / CW_US_UNITS_PER_FRAME,
             last % CW_US_UNITS_PER_FRAME, last / CW_US_UNITS_PER_FRAME);
    env.check(first >= 0 && last - first < CW_US_UNITS_PER_FRAME
              && last / CW_US_UNITS_PER_FRAME == first / CW_US_UNITS_PER_FRAME + 1, $sformatf(
              "frame A not open for less than a frame across one sync: units %0d to %0d", first,
              last));
    span(frame_b, first, last);
    $display("upstream: frame B open from unit %0d of frame %0d to unit %0d of frame %0d",
             first % CW_US_UNITS_PER_FRAME, first / CW_US_UNITS_PER_FRAME,
             last % CW_US_UNITS_PER_FRAME, last / CW_US_UNITS_PER_FRAME);
    env.check(first >= 0 && last - first >= 3 * CW_US_UNITS_PER_FRAME, $sformatf(
              "frame B open for less than three frames: units %0d to %0d", first, last));

    for (int i = 0; i < 4; i++) begin
      env.regs.read(CW_UNIT_USD, 20'h10000 + 16 * Port + 4 * i, value[i], slverr);
      env.check(!slverr && value[i] == expected[i], $sformatf(
                "port %0d %s %0d, expected %0d", Port, names[i], value[i], expected[i]));
    end
    env.check(env.scoreboard.us_delivered == 3, $sformatf(
              "%0d frames delivered whole, expected A, C and D", env.scoreboard.us_delivered));
    // B's close can come before or after the ONU has built its rest
    env.check(env.scoreboard.us_errored == 1, $sformatf(
              "%0d frames errored, expected B alone", env.scoreboard.us_errored));
  endtask
endclass

function automatic cw_top_test cw_ver1_create(string test_name, cw_env test_env);
  case (test_name)
    "msg_frame": begin
      cw_msg_frame_test t = new(test_env, test_name);
      return t;
    end
    "bad_header": begin
      cw_bad_header_test t = new(test_env, test_name);
      return t;
    end
    "age_sweep": begin
      cw_age_sweep_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
