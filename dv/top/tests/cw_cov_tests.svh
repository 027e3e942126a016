// Control-plane tests for the alarms and counter words that the other tests leave out

// A unit acknowledgment held low by the testbench. Every unit answers within
// 12 cycles by design, so the force stands for a unit that does not.
bit cfg_ack_blocked;

always @(cfg_ack_blocked)
  if (cfg_ack_blocked) force u_olt.dec_cfg_ack = 1'b0;
  else release u_olt.dec_cfg_ack;

// The header bank's event queue held full. A bank gets at most one event
// every other cycle from the ports, which its queue absorbs even under
// back-to-back reads, so the force stands for a burst of events it cannot take.
bit stat_queue_blocked;

always @(stat_queue_blocked)
  if (stat_queue_blocked) force u_olt.u_stat.u_bank_hec.queue_in_ready = 1'b0;
  else release u_olt.u_stat.u_bank_hec.queue_in_ready;

// The allocator's map deadline pulsed by the testbench. Every map of every
// table that the configuration checks accept finishes within 36,000 cycles of
// its frame, far inside the 45,000-cycle deadline, so no stimulus can make a
// map miss, and the force stands for an allocator that does.
bit map_deadline_forced;

always @(map_deadline_forced)
  if (map_deadline_forced) force u_olt.bwa_deadline_alarm = 1'b1;
  else release u_olt.bwa_deadline_alarm;

// Alarm bits 2 (map deadline), 5 (decoder overflow), 6 (unit timeout) and 7 (statistics
// events lost), and 64-bit counter reads whose high words are not zero. The counters cannot pass 2^32
// in a simulation, so four of them are loaded just below a carry through the
// RAM behind them before traffic starts, and the model adds what it sees.
class cw_ctl_alarm_bits_test extends cw_ctl_test;
  localparam bit [19:0] GlobalCfgTimeouts = 20'h010;
  localparam int EmptyAllocs = 60;
  localparam int HecBank = 5;
  int corrupt_from = 4;
  int corrupt_frames = 4;
  int hec_reads;
  longint unsigned us_frames_base = 64'h0000_0001_FFFF_FFF0;
  longint unsigned us_bytes_base = 64'h0000_0000_FFFF_FF80;
  longint unsigned ds_frames_base = 64'h0000_0002_FFFF_FFFE;
  longint unsigned ds_bytes_base = 64'h0000_0003_FFFF_8000;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 12;
    us_max_length = 300;
    ds_frames = 30;
    ds_max_length = 1500;
    stretch_watchdog(60);
  endfunction

  // One ONU whose burst holds a small data allocation and many empty ones,
  // so that a damaged codeword gives a header check in cycle after cycle
  virtual function void setup();
    cw_onu_setup   onu = new;
    cw_grant_setup grant;
    cw_onu         model;
    onu.onu_id = 5;
    onu.rate = us_rate;
    onu.allocs = '{12'h040};
    onu.us_ports = '{12'h300};
    for (int a = 1; a <= EmptyAllocs; a++) begin
      onu.allocs.push_back(12'h040 + a);
      onu.us_ports.push_back(12'h400 + a);
    end
    onu.ds_ports = '{12'h010, 12'h011};
    ds_ports = onu.ds_ports;
    model = env.add_onu(onu);
    foreach (onu.allocs[a]) begin
      grant = new;
      grant.alloc = onu.allocs[a];
      grant.onu_id = onu.onu_id;
      grant.size = a == 0 ? 40 : 0;
      env.grants.push_back(grant);
      if (a != 0) model.allocs[onu.allocs[a]].no_traffic = 1;
    end
  endfunction

  virtual function void add_faults();
    for (int frame = corrupt_from; frame < corrupt_from + corrupt_frames; frame++) begin
      cw_burst_fault fault = new;
      fault.frame = frame;
      fault.burst_index = 0;
      fault.corrupt_codeword = 0;
      fault.corrupt_ber = 0.05;
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  task read_alarm(output bit [31:0] value);
    bit slverr;
    env.regs.read(CW_UNIT_GLOBAL, GlobalAlarm, value, slverr);
    env.check(!slverr, "ALARM read refused");
  endtask

  task check_irq(bit expected, string when);
    @(posedge env.apb_vif.clk);
    env.check(env.apb_vif.irq === expected, $sformatf("irq %b %s", env.apb_vif.irq, when));
  endtask

  // Raised, held masked, into irq when unmasked, and gone after its clear
  task check_alarm_bit(int index, string what);
    bit [31:0] value;
    bit slverr;
    read_alarm(value);
    env.check(value[index], $sformatf("%s alarm (bit %0d) not set: ALARM 0x%02h", what, index, value));
    check_irq(0, $sformatf("with %s set and masked", what));
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h1 << index, slverr);
    check_irq(1, $sformatf("with %s unmasked", what));
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarm, 32'h1 << index, slverr);
    env.check(!slverr, "ALARM clear refused");
    read_alarm(value);
    env.check(!value[index], $sformatf("%s alarm still set after its clear", what));
    check_irq(0, $sformatf("after the %s clear", what));
    env.regs.write(CW_UNIT_GLOBAL, GlobalAlarmMask, 32'h0, slverr);
  endtask

  // Counter RAM words, written while nothing counts on them. The banks are
  // 4,096 words tiled from 128 x 64 register-file macros, so port 0x300 is
  // row 0 of tile 6 and port 0x010 row 16 of tile 0.
  task preload();
    if (ds_ports[0] != 12'h010) $fatal(1, "preload expects downstream port 0x010");
    tb_top.u_olt.u_stat.u_bank_us.g_ram[0].u_ram.g_macros.g_tile[6].g_slice[0].g_128x64.u_macro.mem[0] =
        us_frames_base;
    tb_top.u_olt.u_stat.u_bank_us.g_ram[1].u_ram.g_macros.g_tile[6].g_slice[0].g_128x64.u_macro.mem[0] =
        us_bytes_base;
    tb_top.u_olt.u_stat.u_bank_ds.g_ram[0].u_ram.g_macros.g_tile[0].g_slice[0].g_128x64.u_macro.mem[16] =
        ds_frames_base;
    tb_top.u_olt.u_stat.u_bank_ds.g_ram[1].u_ram.g_macros.g_tile[0].g_slice[0].g_128x64.u_macro.mem[16] =
        ds_bytes_base;
  endtask

  // Unit timeout: one decoder access with its acknowledgment held off
  task map_deadline();
    bit [31:0] value;
    read_alarm(value);
    env.check(!value[2], $sformatf("map deadline alarm set before the deadline: ALARM 0x%02h", value));
    @(posedge env.ds_vif.clk);
    map_deadline_forced = 1;
    @(posedge env.ds_vif.clk);
    map_deadline_forced = 0;
    check_alarm_bit(2, "map deadline");
  endtask

  task unit_timeout();
    bit [31:0] value;
    bit slverr;
    check_register(CW_UNIT_GLOBAL, GlobalCfgTimeouts, 0, "CFG_TIMEOUTS before the timeout");
    cfg_ack_blocked = 1;
    env.regs.read(CW_UNIT_DEC, 20'h000, value, slverr);
    cfg_ack_blocked = 0;
    env.check(slverr, "decoder access without an acknowledgment answered without PSLVERR");
    check_register(CW_UNIT_GLOBAL, GlobalCfgTimeouts, 1, "CFG_TIMEOUTS after the timeout");
    check_alarm_bit(6, "unit timeout");
    env.regs.read(CW_UNIT_DEC, 20'h000, value, slverr);
    env.check(!slverr, "decoder access refused after the timeout");
  endtask

  // Software keeps reading the header bank while the damaged codewords are
  // checked. From the second damaged burst on, the bank's queue is also held
  // full for a while around each header check, so those events are lost.
  int blocked_checks;

  task read_hec_bank(int frames);
    longint unsigned stop_cycle = env.cycle + longint'(frames) * CW_FRAME_CYCLES;
    fork
      while (env.cycle < stop_cycle) begin
        bit [31:0] value;
        bit slverr;
        env.regs.read(CW_UNIT_STAT, onu_counter(5, OnuHecFailed), value, slverr);
        hec_reads++;
      end
      begin
        wait_frames(1);
        while (env.cycle < stop_cycle) begin
          @(posedge env.ds_vif.clk);
          if (tb_top.u_olt.usd_hec_valid === 1'b1 && blocked_checks < 8) begin
            stat_queue_blocked = 1;
            repeat (2) @(posedge env.ds_vif.clk);
            stat_queue_blocked = 0;
            blocked_checks++;
          end
        end
      end
    join
  endtask

  // Decoder overflow: the decoded stream held for twelve frames once upstream
  // traffic is over. Each frame brings one codeword, and the ninth finds no
  // input slot, so arrivals of bursts without frames are dropped.
  task decoder_overflow();
    bit [31:0] dropped;
    bit slverr;
    int waited = 0;
    while (!us_idle() && waited < 20) begin
      wait_frames(1);
      waited++;
    end
    wait_frames(2);
    dec_out_stall = 1;
    wait_frames(12);
    dec_out_stall = 0;
    wait_frames(1);
    env.regs.read(CW_UNIT_DEC, 20'h024, dropped, slverr);
    env.check(!slverr && dropped > 0, $sformatf("decoder DROPPED %0d after a stalled output", dropped));
    $display("alarms: decoder dropped %0d arrivals while its output was held", dropped);
    check_alarm_bit(5, "decoder overflow");
  endtask

  task check_lost_events();
    bit [31:0] lost, fixed_low, failed_low, word;
    bit slverr;
    env.regs.read(CW_UNIT_STAT, 20'h00010 + 4 * HecBank, lost, slverr);
    env.check(!slverr && lost > 0 && lost <= 3 * blocked_checks, $sformatf(
              "EVENTS_LOST of the header bank is %0d after %0d reads and %0d held queues",
              lost, hec_reads, blocked_checks));
    env.regs.read(CW_UNIT_STAT, onu_counter(5, OnuHecCorrected), fixed_low, slverr);
    env.regs.read(CW_UNIT_STAT, onu_counter(5, OnuHecFailed), failed_low, slverr);
    // every damaged header is counted once, or lost
    env.check(fixed_low + failed_low + lost <= corrupt_frames * (EmptyAllocs + 2) + 64, $sformatf(
              "%0d corrected, %0d failed and %0d lost header checks from %0d damaged bursts",
              fixed_low, failed_low, lost, corrupt_frames));
    $display("alarms: %0d header checks lost, %0d corrected, %0d failed, %0d reads", lost,
             fixed_low, failed_low, hec_reads);
    for (int bank = 0; bank < 6; bank++)
      if (bank != HecBank)
        check_register(CW_UNIT_STAT, 20'h00010 + 4 * bank, 0, $sformatf("EVENTS_LOST of bank %0d",
                                                                         bank));
    check_alarm_bit(7, "statistics events lost");
  endtask

  // Low word, then high word and COUNTER_HIGH, against the load plus the model
  task check_word(bit [19:0] offset, longint unsigned expected, string what);
    bit [31:0] low, high, latched;
    bit slverr_low, slverr_high, slverr_latched;
    env.regs.read(CW_UNIT_STAT, offset, low, slverr_low);
    env.regs.read(CW_UNIT_STAT, offset + 4, high, slverr_high);
    env.regs.read(CW_UNIT_STAT, StatCounterHigh, latched, slverr_latched);
    env.check(!slverr_low && !slverr_high && {high, low} == expected && high != 0, $sformatf(
              "%s reads 0x%08h_%08h, expected 0x%016h", what, high, low, expected));
    env.check(!slverr_latched && latched == expected[63:32], $sformatf(
              "COUNTER_HIGH 0x%08h after %s", latched, what));
  endtask

  task check_high_words();
    bit [11:0] us_port = 12'h300;
    bit [11:0] ds_port = ds_ports[0];
    cw_onu onu = env.onus[0];
    longint unsigned ds_frames_seen = onu.ds_port_frames.exists(ds_port) ? onu.ds_port_frames[ds_port] : 0;
    longint unsigned ds_bytes_seen = onu.ds_port_bytes.exists(ds_port) ? onu.ds_port_bytes[ds_port] : 0;
    check_word(port_counter(us_port, PortUsFrames), us_frames_base + us_watch.frames[us_port],
               "US_FRAMES");
    check_word(port_counter(us_port, PortUsBytes), us_bytes_base + us_watch.bytes[us_port],
               "US_BYTES");
    check_word(port_counter(ds_port, PortDsFrames), ds_frames_base + ds_frames_seen, "DS_FRAMES");
    check_word(port_counter(ds_port, PortDsBytes), ds_bytes_base + ds_bytes_seen, "DS_BYTES");

    // the high word of another counter returns the latched word
    begin
      bit [31:0] low, high;
      bit slverr;
      env.regs.read(CW_UNIT_STAT, port_counter(us_port, PortUsBytes), low, slverr);
      env.regs.read(CW_UNIT_STAT, port_counter(ds_port, PortDsFrames) + 4, high, slverr);
      env.check(high == (us_bytes_base + us_watch.bytes[us_port]) >> 32, $sformatf(
                "high word of DS_FRAMES after a US_BYTES low read is 0x%08h", high));
    end
  endtask

  virtual task body();
    bit [31:0] value;
    read_alarm(value);
    env.check(value == 0, $sformatf("ALARM 0x%02h after configuration", value));
    preload();
    map_deadline();
    unit_timeout();
    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_line_frame(env.onus[0].first_frame + corrupt_from - 1);
    read_hec_bank(corrupt_frames + 2);
    decoder_overflow();
  endtask

  virtual task run();
    start_watchers();
    setup();
    add_faults();
    env.start_agents();
    begin
      bit ready;
      env.reset_and_wait(ready);
      if (!ready) begin
        env.final_report(env.cycle);
        $fatal(1, "%s failed: the block never became ready", name);
      end
    end
    env.configure();
    body();
    drain();
    env.close_scoreboard(env.cycle - (drain_frames - 1) * CW_FRAME_CYCLES);
    check_lost_events();
    check_high_words();
    final_checks();
    env.check_registers();
    env.final_report(env.cycle);
    if (env.failed != 0) $fatal(1, "%s failed", name);
    $finish;
  endtask
endclass

function automatic cw_top_test cw_cov_create(string test_name, cw_env test_env);
  case (test_name)
    "ctl_alarm_bits": begin
      cw_ctl_alarm_bits_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
