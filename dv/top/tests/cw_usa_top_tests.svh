// Top-level tests of the upstream burst aligner

typedef class cw_usa_chain_test;
typedef class cw_usa_mismatch_test;

function automatic cw_top_test cw_usa_create(string test_name, cw_env test_env);
  case (test_name)
    "usa_chain": begin
      cw_usa_chain_test t = new(test_env, test_name);
      return t;
    end
    "usa_mismatch": begin
      cw_usa_mismatch_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction

// Most items waiting in the aligner's stream queue, and bursts found while it
// was crowded, which then went out as rest tokens
int usa_most_waiting;
int usa_crowded_finds;

always @(posedge clk)
  if (reset_if.rst_n === 1'b1) begin
    if (u_olt.u_usa.u_cut.usa_queue_count > usa_most_waiting)
      usa_most_waiting <= u_olt.u_usa.u_cut.usa_queue_count;
    if (u_olt.u_usa.u_cut.usa_found === 1'b1 && u_olt.u_usa.u_cut.usa_crowded === 1'b1)
      usa_crowded_finds <= usa_crowded_finds + 1;
  end

// Two windows closed early by the next rx_start, then a burst on time. ONU 5
// has three bursts a frame. With MARGIN at 1 unit every delimiter ends in its
// window's first word. In frames 2 and 4 the receiver stops burst 0 inside
// codeword 0 and starts burst 1 in the next cycle, sends burst 1 a word per
// cycle, stops it the same way and starts burst 2, which it sends whole, a
// word per cycle. The close of burst 1 leaves three items waiting in the slot
// where burst 2 is found, and burst 2 must still be cut and decoded. In frame
// 6 the words of burst 0 stop right after its delimiter word, so that burst
// leaves the aligner as one rest token and must still count in BURSTS.
class cw_usa_chain_test extends cw_loss_test;
  localparam int Margin = 1;
  int chain_frames[2] = '{2, 4};

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 16;
    us_max_length = 3000;
    run_frames = 8;
  endfunction

  virtual function void setup();
    super.setup();
    env.grants[0].size = 500;
    env.grants[0].bursts = 3;
    env.grants[1].size = 300;
    env.usa_margin = Margin;
    env.rx.chain_fast = 1;
  endfunction

  virtual function void add_faults();
    foreach (chain_frames[f])
    for (int index = 0; index < 2; index++) begin
      cw_rx_fault fault = new;
      fault.frame = chain_frames[f];
      fault.burst_index = index;
      fault.stop_codeword = 0;
      fault.stop_words = 30;
      fault.cut_by_next = 1;
      env.onus[0].faults.push_back(fault);
    end
    begin
      cw_rx_fault fault = new;
      fault.frame = 6;
      fault.burst_index = 0;
      fault.stop_codeword = 0;
      fault.stop_words = 0;
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  // Bursts of the ONU found by the receiver model before a cycle: all of
  // them, or only those long done
  function int bursts_found(longint unsigned now, bit done);
    int count = 0;
    foreach (env.rx.burst_record[i]) begin
      cw_line_burst burst = env.rx.burst_record[i];
      longint unsigned arrival = env.rx.burst_arrival[i];
      if (burst.onu != env.onus[0].onu_id || !env.rx.burst_found[i] || arrival >= now) continue;
      if (!done || arrival + burst.bits / 16 + 2000 < now) count++;
    end
    return count;
  endfunction

  // BURSTS of the ONU, read while no burst is near the line so that the
  // count is exact
  task check_bursts();
    longint unsigned value;
    bit slverr;
    int low, high;
    for (int attempt = 0; attempt < 40; attempt++) begin
      if (bursts_found(env.rx.cycle, 1) == bursts_found(env.rx.cycle, 0)) break;
      repeat (1000) @(posedge env.ds_vif.clk);
    end
    low = bursts_found(env.rx.cycle, 1);
    read_stat(20'h80000 + 64 * env.onus[0].onu_id, value, slverr);
    high = bursts_found(env.rx.cycle, 0);
    env.check(!slverr && value >= low && value <= high, $sformatf(
              "statistics BURSTS of ONU %0d is %0d, %0d to %0d bursts found", env.onus[0].onu_id,
              value, low, high));
    $display("upstream: BURSTS %0d, %0d to %0d bursts found", value, low, high);
  endtask

  virtual task configure_more();
    bit [31:0] value;
    bit slverr;
    env.regs.write(CW_UNIT_USA, 20'h008, Margin, slverr);
    env.check(!slverr, "MARGIN write refused");
    env.regs.read(CW_UNIT_USA, 20'h008, value, slverr);
    env.check(!slverr && value == Margin, $sformatf("MARGIN reads %0d", value));
  endtask

  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    env.rx.classify_close(env.rx.cycle, 1);
    $display("upstream: %0d windows stopped, %0d cut by the next window, %0d codewords closed",
             env.rx.windows_stopped, env.rx.closes_cut, env.rx.closed_codewords);
    env.check(env.rx.windows_stopped == 5 && env.rx.closes_cut == 4
                && env.rx.closes_timed_out == 1, $sformatf(
              "the receiver model stopped %0d windows, cut %0d and timed out %0d, expected 5, 4 and 1",
              env.rx.windows_stopped, env.rx.closes_cut, env.rx.closes_timed_out));
    env.check(usa_most_waiting >= 2 && usa_crowded_finds == 0, $sformatf(
              "at most %0d items waited and %0d bursts were found crowded, expected 2 or more and 0",
              usa_most_waiting, usa_crowded_finds));
    env.regs.read(CW_UNIT_USA, 20'h024, value, slverr);
    env.check(!slverr && value == 4, $sformatf("aligner CUT_SHORT %0d, expected 4", value));
    env.regs.read(CW_UNIT_USA, 20'h02C, value, slverr);
    env.check(!slverr && value == 1, $sformatf("aligner TIMED_OUT %0d, expected 1", value));
    env.regs.read(CW_UNIT_USA, 20'h030, value, slverr);
    env.check(!slverr && value == env.rx.closed_codewords, $sformatf(
              "aligner CLOSED_CW %0d, expected %0d", value, env.rx.closed_codewords));
    check_bursts();
    check_allocations();
    check_ports();
    check_missing(0);
  endtask
endclass

// A delimiter hit by errors. MISMATCH is 8 after reset, so a burst whose
// delimiter has 8 bit errors is found and one with 9 is missing. Frames 2 and
// 4 carry 8 errors, frames 3 and 5 carry 9; +US_RATE=25 runs it at 25 Gb/s.
class cw_usa_mismatch_test extends cw_top_test;
  localparam int Mismatch = 8;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    run_frames = 8;
  endfunction

  virtual function void add_faults();
    for (int frame = 2; frame <= 5; frame++) begin
      cw_burst_fault fault = new;
      fault.frame = frame;
      fault.burst_index = 0;
      fault.delimiter_errors = (frame % 2 == 0) ? Mismatch : Mismatch + 1;
      fault.expect_loss = frame % 2;
      env.onus[0].faults.push_back(fault);
    end
  endfunction

  virtual task check_more();
    bit [31:0] value;
    bit slverr;
    env.regs.read(CW_UNIT_USA, 20'h000, value, slverr);
    env.check(!slverr && value == Mismatch, $sformatf("MISMATCH reads %0d, expected %0d", value,
                                                       Mismatch));
    env.regs.read(CW_UNIT_USA, 20'h018, value, slverr);
    env.check(!slverr && value == 2, $sformatf(
              "aligner MISSING %0d, expected 2 (the bursts with MISMATCH + 1 errors)", value));
    env.regs.read(CW_UNIT_USA, 20'h014, value, slverr);
    env.check(!slverr && value == 0, $sformatf("aligner LATE %0d, expected 0", value));
  endtask
endclass
