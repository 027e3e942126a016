// Top-level tests of the upstream deframer and the encoder's counters

// Longest run of cycles in which the decoder offers an item and the deframer
// holds it off
longint unsigned usd_hold_cycles;
longint unsigned usd_hold_longest;

always @(posedge clk)
  if (reset_if.rst_n !== 1'b1) usd_hold_cycles <= 0;
  else if (u_olt.dec_out_valid === 1'b1 && u_olt.dec_out_ready !== 1'b1) begin
    usd_hold_cycles <= usd_hold_cycles + 1;
    if (usd_hold_cycles + 1 > usd_hold_longest) usd_hold_longest <= usd_hold_cycles + 1;
  end else usd_hold_cycles <= 0;

// Design review R44. ONU 0 has a burst of size-0 allocations (every ID but
// one per busy ONU), about nine codewords of allocation headers, and eight
// 25 Gb/s ONUs with traffic follow it back to back. In three frames the
// window of ONU 0 closes at the leading edge of its codeword 1, so the rest
// of the burst reaches the deframer as rest tokens with no line time behind
// them while the next bursts keep arriving. No codeword may be dropped at the
// decoder input, and every loss count must still match the model.
class cw_usd_skip_test extends cw_loss_test;
  int busy_onus = 8;
  int size0_allocs;
  int cut_frames[3] = '{2, 3, 4};
  cw_onu size0_onu;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 20;
    us_max_length = 3000;
    ds_frames = 20;
    run_frames = 8;
  endfunction

  virtual function void setup();
    cw_onu_setup onu = new;
    size0_allocs = alloc_count - busy_onus;
    onu.onu_id = 0;
    onu.rate = CW_RATE_25G;
    onu.guard_units = 16;
    onu.ds_ports = '{12'h010, 12'h011};
    ds_ports = onu.ds_ports;
    for (int a = 0; a < size0_allocs; a++) begin
      onu.allocs.push_back(a);
      onu.us_ports.push_back(a);
    end
    size0_onu = add_quiet_onu(onu);
    for (int a = 0; a < size0_allocs; a++) begin
      cw_grant_setup grant = new;
      size0_onu.allocs[a].no_traffic = 1;
      grant.alloc = a;
      grant.onu_id = 0;
      grant.size = 0;
      env.grants.push_back(grant);
    end
    for (int o = 1; o <= busy_onus; o++) begin
      cw_onu_setup   busy = new;
      cw_grant_setup grant = new;
      busy.onu_id = o;
      busy.rate = CW_RATE_25G;
      busy.guard_units = 16;
      busy.allocs = '{size0_allocs + o - 1};
      busy.us_ports = '{12'hA00 + o};
      void'(add_quiet_onu(busy));
      grant.alloc = busy.allocs[0];
      grant.onu_id = o;
      grant.size = 900;
      env.grants.push_back(grant);
    end
  endfunction

  virtual function void add_faults();
    foreach (cut_frames[i]) begin
      cw_rx_fault fault = new;
      fault.frame = cut_frames[i];
      fault.burst_index = 0;
      fault.stop_codeword = 1;
      fault.stop_words = 0;
      size0_onu.faults.push_back(fault);
    end
  endfunction

  virtual task check_more();
    int cut = 0;
    foreach (env.rx.burst_record[i])
      if (env.rx.burst_record[i].onu == 0 && env.rx.burst_record[i].any_loss()) cut++;
    $display("upstream: %0d cut bursts of %0d size-0 allocations, longest deframer hold %0d cycles",
             cut, size0_allocs, usd_hold_longest);
    env.check(cut == $size(cut_frames), $sformatf(
              "%0d bursts of ONU 0 lost codewords, %0d planned", cut, $size(cut_frames)));
    check_allocations();
    check_ports();
    check_missing(0);
  endtask
endclass

// The encoder's counters against the codewords and TC frames that the line
// parser found. Between the encoder and the line sit the output slice, the
// PSBd stage and the gearbox FIFO (256 words of 20 bytes, under three
// codewords), so CODEWORDS may lead the parser by up to four codewords.
class cw_enc_count_test extends cw_top_test;
  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
  endfunction

  virtual task check_more();
    bit [31:0] low, high;
    bit error_low, error_high;
    int unsigned codewords = env.onus[0].parser.codewords;
    int unsigned frames = env.onus[0].parser.frames_seen;
    longint unsigned value;
    env.regs.read(CW_UNIT_ENC, 20'h000, low, error_low);
    env.regs.read(CW_UNIT_ENC, 20'h004, high, error_high);
    value = {high, low};
    $display("downstream: encoder CODEWORDS %0d, %0d codewords and %0d frames parsed", value,
             codewords, frames);
    env.check(!error_low && !error_high && value >= codewords && value <= codewords + 4,
              $sformatf("encoder CODEWORDS %0d, %0d parsed from the line", value, codewords));
    env.regs.read(CW_UNIT_ENC, 20'h008, low, error_low);
    env.regs.read(CW_UNIT_ENC, 20'h00C, high, error_high);
    value = {high, low};
    env.check(!error_low && !error_high && value >= frames && value <= frames + 1, $sformatf(
              "encoder SHORTENED %0d, %0d TC frames parsed from the line", value, frames));
    env.regs.write(CW_UNIT_ENC, 20'h000, 32'h0, error_low);
    env.check(error_low, "write to encoder CODEWORDS accepted");
  endtask
endclass

function automatic cw_top_test cw_usd_create(string test_name, cw_env test_env);
  case (test_name)
    "usd_skip": begin
      cw_usd_skip_test t = new(test_env, test_name);
      return t;
    end
    "enc_counters": begin
      cw_enc_count_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
