// Statistics unit testbench: stream drivers, a counter model and a
// configuration-port master
package stat_tb_pkg;

  localparam int ACK_LIMIT = 12;
  localparam int PORT_SLOTS = 6;
  localparam int ONU_SLOT_BASE = 8;
  localparam int BANK_COUNT = 6;

  // codeword status and tag fields, from the architecture document
  localparam bit [1:0] STATUS_NORMAL = 2'd0;
  localparam bit [1:0] STATUS_LATE = 2'd1;
  localparam bit [1:0] STATUS_MISSING = 2'd2;
  localparam bit [1:0] STATUS_DISCOVERY = 2'd3;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic bit [55:0] make_tag(bit [7:0] onu, bit first, bit empty, bit [1:0] status);
    bit [55:0] tag = '0;
    tag[47:40] = 8'($urandom());
    tag[39:32] = onu;
    tag[31] = first;
    tag[30] = $urandom_range(1);
    tag[29] = empty;
    tag[28:18] = 11'($urandom());
    tag[17:16] = status;
    tag[15:0] = 16'($urandom());
    return tag;
  endfunction

  function automatic bit [55:0] make_tag_seq(bit [7:0] onu, bit first, bit empty, bit [1:0] status,
                                             bit [15:0] seq);
    bit [55:0] tag = make_tag(onu, first, empty, status);
    tag[55:40] = seq;
    return tag;
  endfunction

  // Every update of one counter, in order, with the cycle its event completed
  // on the stream. A read must return one of the running totals.
  class counter_history;
    longint cycles[$];
    longint unsigned totals[$];
    longint unsigned base;

    function new(longint unsigned base = 0);
      this.base = base;
    endfunction

    function longint unsigned total();
      return (totals.size() == 0) ? base : totals[$];
    endfunction

    function void add(longint cycle, longint unsigned amount);
      longint unsigned next = total() + amount;
      cycles.push_back(cycle);
      totals.push_back(next);
    endfunction

    // total of the events completed up to and including a cycle
    function longint unsigned total_at(longint cycle);
      longint unsigned value = base;
      foreach (cycles[k]) if (cycles[k] <= cycle) value = totals[k];
      return value;
    endfunction

    // the read returned one of the totals between the two cycles
    function bit allowed(longint unsigned value, longint first, longint last);
      if (value == total_at(first)) return 1;
      foreach (cycles[k]) if (cycles[k] > first && cycles[k] <= last && totals[k] == value) return 1;
      return 0;
    endfunction
  endclass

  class stat_model;
    int onu_count;
    counter_history counters[int];
    int events_sent[BANK_COUNT];

    function new(int onu_count);
      this.onu_count = onu_count;
    endfunction

    function void reset();
      counters.delete();
      foreach (events_sent[b]) events_sent[b] = 0;
    endfunction

    static function int key(int slot, int index);
      return slot * 4096 + index;
    endfunction

    function counter_history get(int slot, int index);
      int k = key(slot, index);
      if (!counters.exists(k)) counters[k] = new();
      return counters[k];
    endfunction

    function void count(longint cycle, int slot, int index, longint unsigned amount);
      get(slot, index).add(cycle, amount);
    endfunction
  endclass

endpackage

module tb_stat_env #(
    parameter int ONU_COUNT = 128
);
  import stat_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  logic cfg_req = 1'b0;
  logic cfg_write = 1'b0;
  logic [19:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_error;
  logic init_done;

  logic dsf_sync = 1'b0;
  logic [50:0] dsf_sync_frame = '0;
  logic [1:0] cfg_teqd = 2'd1;
  logic m_us_tvalid = 1'b0;
  logic m_us_tready = 1'b0;
  logic [31:0] m_us_tkeep = '0;
  logic m_us_tlast = 1'b0;
  logic [12:0] m_us_tuser = '0;
  logic dsq_ds_valid = 1'b0;
  logic dsq_ds_ready = 1'b0;
  logic dsq_ds_last = 1'b0;
  logic [11:0] dsq_ds_port = '0;
  logic [13:0] dsq_ds_length = '0;
  logic dsq_drop_valid = 1'b0;
  logic [11:0] dsq_drop_port = '0;
  logic usa_cw_valid = 1'b0;
  logic usa_cw_sop = 1'b0;
  logic [55:0] usa_cw_tag = '0;
  logic dec_out_valid = 1'b0;
  logic dec_out_ready = 1'b0;
  logic dec_out_sop = 1'b0;
  logic [55:0] dec_out_tag = '0;
  logic [21:0] dec_out_result = '0;
  logic usd_hec_valid = 1'b0;
  logic [7:0] usd_hec_onu = '0;
  logic usd_hec_fixed = 1'b0;
  logic usd_hec_failed = 1'b0;
  logic win_valid = 1'b0;
  logic [15:0] win_frame = '0;
  logic rx_valid = 1'b0;
  logic los_alarm;
  logic lost_alarm;
  logic dec_overflow_alarm;

  stat_model model;
  bit traffic_on = 0;
  // off while the model knowingly counts events that a bank drops
  bit check_history = 1;
  // longest run of back-to-back events on the ONU streams
  int onu_run_limit = 3;
  int lost_pulses = 0;
  int overflow_pulses = 0;
  int dropped_sent = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2000000) $fatal(1, "watchdog: test stalled at cycle %0d", cycle);
  end

  cw_stat #(
      .ONU_COUNT(ONU_COUNT)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stat_cfg_req           (cfg_req),
      .stat_cfg_write         (cfg_write),
      .stat_cfg_addr          (cfg_addr),
      .stat_cfg_wdata         (cfg_wdata),
      .stat_cfg_ack           (cfg_ack),
      .stat_cfg_rdata         (cfg_rdata),
      .stat_cfg_error         (cfg_error),
      .stat_init_done         (init_done),
      .dsf_sync               (dsf_sync),
      .dsf_sync_frame         (dsf_sync_frame),
      .cfg_teqd               (cfg_teqd),
      .m_us_tvalid            (m_us_tvalid),
      .m_us_tready            (m_us_tready),
      .m_us_tkeep             (m_us_tkeep),
      .m_us_tlast             (m_us_tlast),
      .m_us_tuser             (m_us_tuser),
      .dsq_ds_valid           (dsq_ds_valid),
      .dsq_ds_ready           (dsq_ds_ready),
      .dsq_ds_last            (dsq_ds_last),
      .dsq_ds_port            (dsq_ds_port),
      .dsq_ds_length          (dsq_ds_length),
      .dsq_drop_valid         (dsq_drop_valid),
      .dsq_drop_port          (dsq_drop_port),
      .usa_cw_valid           (usa_cw_valid),
      .usa_cw_sop             (usa_cw_sop),
      .usa_cw_tag             (usa_cw_tag),
      .dec_out_valid          (dec_out_valid),
      .dec_out_ready          (dec_out_ready),
      .dec_out_sop            (dec_out_sop),
      .dec_out_tag            (dec_out_tag),
      .dec_out_result         (dec_out_result),
      .usd_hec_valid          (usd_hec_valid),
      .usd_hec_onu            (usd_hec_onu),
      .usd_hec_fixed          (usd_hec_fixed),
      .usd_hec_failed         (usd_hec_failed),
      .win_valid              (win_valid),
      .win_frame              (win_frame),
      .rx_valid               (rx_valid),
      .stat_los_alarm         (los_alarm),
      .stat_lost_alarm        (lost_alarm),
      .stat_dec_overflow_alarm(dec_overflow_alarm)
  );

  // port IDs and ONUs that get most of the traffic, so reads meet updates
  int hot_ports[$] = '{0, 1, 5, 77, 4095};
  int hot_onus[$];

  function automatic int pick_port();
    return ($urandom_range(3) != 0) ? hot_ports[$urandom_range(hot_ports.size() - 1)] :
        $urandom_range(4095);
  endfunction

  function automatic int pick_onu();
    return ($urandom_range(4) != 0) ? hot_onus[$urandom_range(hot_onus.size() - 1)] :
        $urandom_range(255);
  endfunction

  // stream monitor: the counting rules of the register map
  int us_bytes = 0;
  always @(posedge clk) begin
    if (!rst_n) us_bytes = 0;
    if (rst_n && init_done) begin
      if (m_us_tvalid && m_us_tready) begin
        us_bytes += $countones(m_us_tkeep);
        if (m_us_tlast) begin
          model.count(cycle, 0, m_us_tuser[11:0], 1);
          model.count(cycle, 1, m_us_tuser[11:0], us_bytes);
          model.count(cycle, 2, m_us_tuser[11:0], m_us_tuser[12]);
          model.events_sent[0]++;
          us_bytes = 0;
        end
      end
      if (dsq_ds_valid && dsq_ds_ready && dsq_ds_last) begin
        model.count(cycle, 3, dsq_ds_port, 1);
        model.count(cycle, 4, dsq_ds_port, dsq_ds_length);
        model.events_sent[1]++;
      end
      if (dsq_drop_valid) begin
        model.count(cycle, 5, dsq_drop_port, 1);
        model.events_sent[2]++;
      end
      // a rest token of a sequence number new on the stream is a whole burst
      // found, which sent no first codeword
      if (usa_cw_valid && usa_cw_sop && (usa_cw_tag[31] || usa_whole_rest()) &&
          usa_cw_tag[17:16] != STATUS_DISCOVERY && usa_cw_tag[39:32] < ONU_COUNT) begin
        model.count(cycle, 8, usa_cw_tag[39:32], usa_whole_rest() ||
                    (usa_cw_tag[31] && usa_cw_tag[17:16] == STATUS_NORMAL));
        model.count(cycle, 9, usa_cw_tag[39:32], usa_cw_tag[31] && usa_cw_tag[17:16] == STATUS_MISSING);
        model.count(cycle, 10, usa_cw_tag[39:32], usa_cw_tag[31] && usa_cw_tag[17:16] == STATUS_LATE);
        model.events_sent[3]++;
      end
      // a dropped item counts whatever its empty bit, with no corrected bits
      if (dec_out_valid && dec_out_ready && dec_out_sop && (!dec_out_tag[29] || dec_out_result[21]) &&
          dec_out_tag[17:16] != STATUS_DISCOVERY && dec_out_tag[39:32] < ONU_COUNT) begin
        model.count(cycle, 11, dec_out_tag[39:32], 1);
        model.count(cycle, 12, dec_out_tag[39:32], dec_out_result[21] ? 0 : dec_out_result[18:4]);
        model.count(cycle, 13, dec_out_tag[39:32], !dec_out_result[19]);
        model.events_sent[4]++;
      end
      if (usd_hec_valid && (usd_hec_fixed || usd_hec_failed) && usd_hec_onu < ONU_COUNT) begin
        model.count(cycle, 14, usd_hec_onu, usd_hec_fixed);
        model.count(cycle, 15, usd_hec_onu, usd_hec_failed);
        model.events_sent[5]++;
      end
      if (dec_out_valid && dec_out_ready && dec_out_sop && dec_out_result[21]) dropped_sent++;
    end
    if (!rst_n) usa_seq_seen = 0;
    else if (usa_cw_valid) begin
      usa_seq_seen = 1;
      usa_prev_seq = usa_cw_tag[55:40];
    end
    if (rst_n) begin
      if (lost_alarm) lost_pulses++;
      if (dec_overflow_alarm) overflow_pulses++;
    end
  end

  // sequence number of the aligner's previous item
  bit usa_seq_seen = 0;
  bit [15:0] usa_prev_seq = '0;

  function automatic bit usa_whole_rest();
    return usa_cw_valid && usa_cw_sop && !usa_cw_tag[31] && usa_cw_tag[29] &&
        (!usa_seq_seen || usa_cw_tag[55:40] != usa_prev_seq);
  endfunction

  // Drivers own their stream while traffic is on. Each finishes its frame
  // after traffic stops, then leaves the stream idle for the directed tests.
  bit us_busy = 0;
  bit ds_busy = 0;
  bit onu_busy = 0;

  // upstream fabric frames
  task automatic drive_us();
    int left = 0;
    int port = 0;
    bit errored = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        if (us_busy) begin
          m_us_tvalid <= 1'b0;
          m_us_tlast  <= 1'b0;
        end
        left = 0;
        us_busy = 0;
        continue;
      end
      if (left > 0 && m_us_tvalid && m_us_tready) left -= 32;
      if (left <= 0) begin
        if (us_busy) begin
          m_us_tvalid <= 1'b0;
          m_us_tlast <= 1'b0;
          m_us_tready <= 1'b0;
          us_busy = 0;
        end
        if (!(traffic_on && init_done && $urandom_range(2) == 0)) continue;
        left = ($urandom_range(9) == 0) ? $urandom_range(64, 9600) : $urandom_range(64, 200);
        port = pick_port();
        errored = ($urandom_range(3) == 0);
        us_busy = 1;
      end
      m_us_tvalid <= (m_us_tvalid && !m_us_tready) ? 1'b1 : ($urandom_range(4) != 0);
      m_us_tlast <= (left <= 32);
      m_us_tkeep <= (left >= 32) ? 32'hffff_ffff : 32'((64'd1 << left) - 1);
      m_us_tuser <= {errored, 12'(port)};
      m_us_tready <= ($urandom_range(4) != 0);
    end
  endtask

  // queue manager to framer frames
  task automatic drive_ds();
    int left = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        if (ds_busy) begin
          dsq_ds_valid <= 1'b0;
          dsq_ds_last  <= 1'b0;
        end
        left = 0;
        ds_busy = 0;
        continue;
      end
      if (left > 0 && dsq_ds_valid && dsq_ds_ready) left -= 32;
      if (left <= 0) begin
        if (ds_busy) begin
          dsq_ds_valid <= 1'b0;
          dsq_ds_last <= 1'b0;
          dsq_ds_ready <= 1'b0;
          ds_busy = 0;
        end
        if (!(traffic_on && init_done && $urandom_range(2) == 0)) continue;
        left = $urandom_range(64, 300);
        dsq_ds_port <= 12'(pick_port());
        dsq_ds_length <= 14'(left);
        ds_busy = 1;
      end
      dsq_ds_valid <= 1'b1;
      dsq_ds_last  <= (left <= 32);
      dsq_ds_ready <= ($urandom_range(3) != 0);
    end
  endtask

  function automatic bit [1:0] pick_status();
    int draw = $urandom_range(9);
    return (draw < 6) ? STATUS_NORMAL : (draw < 8) ? STATUS_MISSING : (draw < 9) ? STATUS_LATE :
        STATUS_DISCOVERY;
  endfunction

  // Drops (at most every other cycle, as the queue manager sends them),
  // aligner starts, decoder output and header checks. The ONU streams come in
  // runs of at most onu_run_limit back-to-back events.
  task automatic drive_events();
    int usa_run = 0;
    bit usa_valid;
    bit [55:0] usa_tag;
    bit [15:0] driven_seq = '0;
    int dec_run = 0;
    int hec_run = 0;
    bit [21:0] result;
    forever begin
      @(negedge clk);
      if (!(rst_n && traffic_on && init_done)) begin
        if (onu_busy) begin
          dsq_drop_valid <= 1'b0;
          usa_cw_valid <= 1'b0;
          usa_cw_sop <= 1'b0;
          dec_out_valid <= 1'b0;
          dec_out_sop <= 1'b0;
          usd_hec_valid <= 1'b0;
          onu_busy = 0;
        end
        continue;
      end
      onu_busy = 1;

      dsq_drop_valid <= !dsq_drop_valid && ($urandom_range(4) == 0);
      dsq_drop_port  <= 12'(pick_port());

      if (usa_run < onu_run_limit && $urandom_range(2) == 0) begin
        usa_cw_valid <= 1'b1;
        usa_cw_sop <= 1'b1;
        if ($urandom_range(4) == 0) begin
          usa_tag = make_tag_seq(8'(pick_onu()), 0, 1, STATUS_MISSING,
                                 ($urandom_range(1) == 0) ? driven_seq : 16'($urandom()));
        end else begin
          usa_tag = make_tag(8'(pick_onu()), $urandom_range(3) != 0, 0, pick_status());
        end
        usa_cw_tag <= usa_tag;
        driven_seq = usa_tag[55:40];
        usa_run++;
      end else begin
        usa_valid = $urandom_range(1);
        usa_tag = make_tag(8'(pick_onu()), 1, 0, STATUS_NORMAL);
        usa_cw_valid <= usa_valid;
        usa_cw_sop <= 1'b0;
        usa_cw_tag <= usa_tag;
        if (usa_valid) driven_seq = usa_tag[55:40];
        usa_run = 0;
      end

      result = '0;
      result[3:0] = 4'($urandom_range(12));
      result[18:4] = ($urandom_range(3) == 0) ? 15'($urandom()) : 15'($urandom_range(40));
      result[19] = ($urandom_range(5) != 0);
      // dropped item: corrected holds a codeword count, not corrected bits
      if ($urandom_range(15) == 0) begin
        result = '0;
        result[21] = 1'b1;
        result[18:4] = 15'($urandom_range(180, 1));
      end
      dec_out_valid <= $urandom_range(3) != 0;
      dec_out_ready <= $urandom_range(3) != 0;
      dec_out_sop <= (dec_run < onu_run_limit) && ($urandom_range(1) == 0);
      dec_out_tag <= make_tag(8'(pick_onu()), 1, $urandom_range(7) == 0, pick_status());
      dec_out_result <= result;
      dec_run = (dec_out_valid && dec_out_ready && dec_out_sop) ? dec_run + 1 : 0;

      usd_hec_valid <= (hec_run < onu_run_limit) && ($urandom_range(3) == 0);
      usd_hec_onu <= 8'(pick_onu());
      usd_hec_fixed <= $urandom_range(1);
      usd_hec_failed <= $urandom_range(1);
      hec_run = usd_hec_valid ? hec_run + 1 : 0;
    end
  endtask

  // one configuration access as the register unit makes it
  task automatic cfg_access(bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error, output longint rise, output longint ack_cycle);
    int waited = 0;
    cfg_req <= 1'b1;
    cfg_write <= write;
    cfg_addr <= addr;
    cfg_wdata <= wdata;
    @(posedge clk);
    rise = cycle;
    while (cfg_ack !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > ACK_LIMIT) break;
    end
    check(waited <= ACK_LIMIT, $sformatf("access %h not acknowledged within 12 cycles", addr));
    ack_cycle = cycle;
    rdata = cfg_rdata;
    error = cfg_error;
    @(negedge clk);
    cfg_req <= 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  function automatic bit [19:0] counter_addr(int slot, int index, bit high);
    if (slot < ONU_SLOT_BASE) return 20'h40000 + 20'(index * 64 + slot * 8 + high * 4);
    return 20'h80000 + 20'(index * 64 + (slot - ONU_SLOT_BASE) * 8 + high * 4);
  endfunction

  // a 64-bit read, low word then high word, checked against the history
  task automatic read_counter(int slot, int index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    bit error;
    longint rise;
    longint ack_cycle;
    longint rise_high;
    longint ack_high;
    counter_history history = model.get(slot, index);
    cfg_access(0, counter_addr(slot, index, 0), 0, low, error, rise, ack_cycle);
    check(!error, $sformatf("counter read slot %0d index %0d answered an error", slot, index));
    cfg_access(0, counter_addr(slot, index, 1), 0, high, error, rise_high, ack_high);
    check(!error, $sformatf("high word of slot %0d index %0d answered an error", slot, index));
    value = {high, low};
    if (check_history)
      check(history.allowed(value, rise, ack_cycle), $sformatf(
          "slot %0d index %0d read %0d, allowed %0d (request cycle) to %0d (acknowledgment)",
          slot,
          index,
          value,
          history.total_at(rise),
          history.total_at(ack_cycle)
          ));
  endtask

  task automatic expect_access(bit write, bit [19:0] addr, bit [31:0] wdata, bit exp_error,
                               bit [31:0] exp_rdata, string what);
    bit [31:0] rdata;
    bit error;
    longint rise;
    longint ack_cycle;
    cfg_access(write, addr, wdata, rdata, error, rise, ack_cycle);
    check(error == exp_error && rdata == exp_rdata, $sformatf(
          "%s: access %h write %0d got error %0d data %h, expected %0d %h",
          what,
          addr,
          write,
          error,
          rdata,
          exp_error,
          exp_rdata
          ));
  endtask

  task automatic read_all_hot();
    longint unsigned value;
    foreach (hot_ports[k]) for (int slot = 0; slot < PORT_SLOTS; slot++) read_counter(slot, hot_ports[k], value);
    foreach (hot_onus[k])
    if (hot_onus[k] < ONU_COUNT)
      for (int slot = ONU_SLOT_BASE; slot < ONU_SLOT_BASE + 8; slot++) read_counter(slot, hot_onus[k], value);
  endtask

  task automatic quiesce();
    traffic_on = 0;
    while (us_busy || ds_busy || onu_busy) @(negedge clk);
    repeat (10) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    check(init_done === 1'b0 && cfg_ack === 1'b0 && lost_alarm === 1'b0 && los_alarm === 1'b0,
          "outputs not at reset values during reset");
    model.reset();
    rst_n <= 1'b1;
  endtask

  // clearing time, then a read in the first cycle of init_done
  task automatic check_init();
    longint start = cycle;
    bit [31:0] rdata;
    bit error;
    longint rise;
    longint ack_cycle;
    cfg_access(0, 20'h00000, 0, rdata, error, rise, ack_cycle);
    check(!error && rdata == 0, "STATUS not 0 while clearing");
    while (init_done !== 1'b1) @(posedge clk);
    check(cycle - start <= 4100, $sformatf("clearing took %0d cycles", cycle - start));
    @(negedge clk);
    expect_access(0, 20'h00000, 0, 0, 1, "STATUS in the first cycle of ready");
  endtask

  // every counter of a few entries starts at zero after clearing
  task automatic check_zero();
    longint unsigned value;
    for (int slot = 0; slot < PORT_SLOTS; slot++) begin
      read_counter(slot, 0, value);
      read_counter(slot, 4095, value);
      check(value == 0, "port counter not cleared");
    end
    for (int slot = ONU_SLOT_BASE; slot < ONU_SLOT_BASE + 8; slot++) begin
      read_counter(slot, ONU_COUNT - 1, value);
      check(value == 0, "ONU counter not cleared");
    end
  endtask

  // registers, errors and address checks
  task automatic directed_registers();
    expect_access(0, 20'h00004, 0, 0, 4, "LOS_FRAMES reset");
    expect_access(1, 20'h00004, 32'h1234_5607, 0, 0, "LOS_FRAMES write");
    expect_access(0, 20'h00004, 0, 0, 7, "LOS_FRAMES readback");
    expect_access(1, 20'h00000, 1, 1, 0, "STATUS write");
    expect_access(1, 20'h00008, 1, 1, 0, "LOS_STATUS write");
    expect_access(1, 20'h0000c, 1, 1, 0, "COUNTER_HIGH write");
    expect_access(1, 20'h00010, 1, 1, 0, "EVENTS_LOST write");
    expect_access(0, 20'h00028, 0, 1, 0, "past EVENTS_LOST");
    expect_access(0, 20'h3fffc, 0, 1, 0, "unmapped direct offset");
    expect_access(1, counter_addr(0, 5, 0), 0, 1, 0, "counter write");
    expect_access(1, counter_addr(9, 5, 1), 0, 1, 0, "counter high write");
    expect_access(0, 20'h40000 + 20'(3 * 64 + 6 * 8), 0, 1, 0, "port field 6");
    expect_access(0, 20'h40000 + 20'(3 * 64 + 7 * 8 + 4), 0, 1, 0, "port field 7 high");
    expect_access(0, counter_addr(8, ONU_COUNT, 0), 0, 1, 0, "ONU past ONU_COUNT");
    expect_access(0, 20'h84000, 0, 1, 0, "ONU region past 256");
    expect_access(0, 20'hc0000, 0, 1, 0, "region 3");
    for (int bank = 0; bank < BANK_COUNT; bank++)
    expect_access(0, 20'h00010 + 20'(bank * 4), 0, 0, 0, "EVENTS_LOST at zero");
  endtask

  // A burst cut after codeword 0 sends its first codeword, a word and a rest
  // token of its own sequence number, which is one burst. A burst whose window
  // closed right after the delimiter word sends only a rest token, which is a
  // burst found too.
  task automatic directed_rest_tokens();
    longint unsigned bursts_before;
    longint unsigned missing_before;
    longint unsigned bursts_after;
    longint unsigned missing_after;
    int onu = hot_onus[1];
    read_counter(8, onu, bursts_before);
    read_counter(9, onu, missing_before);
    @(negedge clk);
    usa_cw_valid <= 1'b1;
    usa_cw_sop <= 1'b1;
    usa_cw_tag <= make_tag_seq(8'(onu), 1, 0, STATUS_NORMAL, 16'd500);
    @(negedge clk);
    usa_cw_sop <= 1'b0;
    usa_cw_tag <= make_tag_seq(8'(onu), 0, 0, STATUS_NORMAL, 16'd500);
    @(negedge clk);
    usa_cw_sop <= 1'b1;
    usa_cw_tag <= make_tag_seq(8'(onu), 0, 1, STATUS_MISSING, 16'd500);
    @(negedge clk);
    usa_cw_tag <= make_tag_seq(8'(onu), 0, 1, STATUS_MISSING, 16'd501);
    @(negedge clk);
    usa_cw_valid <= 1'b0;
    usa_cw_sop <= 1'b0;
    repeat (10) @(negedge clk);
    read_counter(8, onu, bursts_after);
    read_counter(9, onu, missing_after);
    check(bursts_after - bursts_before == 2, $sformatf(
          "BURSTS rose by %0d for a cut burst and a burst sent as one rest token, expected 2",
          bursts_after - bursts_before));
    check(missing_after == missing_before, "a rest token counted as a missing burst");
  endtask

  // back-to-back updates of one counter, and reads in the update cycle
  task automatic directed_back_to_back();
    longint unsigned value;
    counter_history history;
    // three aligner starts of one ONU in consecutive cycles
    @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      usa_cw_valid <= 1'b1;
      usa_cw_sop <= 1'b1;
      usa_cw_tag <= make_tag(8'(hot_onus[0]), 1, 0, STATUS_MISSING);
      @(negedge clk);
    end
    usa_cw_valid <= 1'b0;
    usa_cw_sop <= 1'b0;
    // two-beat frames of one port ID back to back
    for (int k = 0; k < 4; k++) begin
      m_us_tvalid <= 1'b1;
      m_us_tready <= 1'b1;
      m_us_tuser <= {1'b1, 12'd77};
      m_us_tkeep <= 32'hffff_ffff;
      m_us_tlast <= 1'b0;
      @(negedge clk);
      m_us_tkeep <= 32'hffff_ffff >> k;
      m_us_tlast <= 1'b1;
      @(negedge clk);
    end
    m_us_tvalid <= 1'b0;
    m_us_tlast <= 1'b0;
    // a long run of decoder codewords of one ONU in consecutive cycles
    for (int k = 0; k < 20; k++) begin
      dec_out_valid <= 1'b1;
      dec_out_ready <= 1'b1;
      dec_out_sop <= 1'b1;
      dec_out_tag <= make_tag(8'(hot_onus[0]), 1, 0, STATUS_NORMAL);
      dec_out_result <= {3'b000, 15'(100 + k), 4'd3};
      @(negedge clk);
    end
    dec_out_valid <= 1'b0;
    dec_out_sop <= 1'b0;
    repeat (10) @(negedge clk);
    read_counter(9, hot_onus[0], value);
    check(value == model.get(9, hot_onus[0]).total(), "back-to-back MISSING updates lost");
    read_counter(1, 77, value);
    check(value == model.get(1, 77).total(), "back-to-back US_BYTES updates lost");
    read_counter(2, 77, value);
    check(value == model.get(2, 77).total(), "back-to-back US_ERRORED updates lost");
    read_counter(12, hot_onus[0], value);
    check(value == model.get(12, hot_onus[0]).total(), "back-to-back CORRECTED_BITS updates lost");

    // a read whose request rises in the cycle of an update of its counter,
    // and in the cycles around it
    for (int offset = -3; offset <= 4; offset++) begin
      history = model.get(0, 5);
      fork
        read_counter(0, 5, value);
        begin
          // the request rises at the next posedge; the frame's last beat
          // completes offset cycles from it
          if (offset > 0) repeat (offset) @(negedge clk);
          m_us_tvalid <= 1'b1;
          m_us_tready <= 1'b1;
          m_us_tuser  <= 13'd5;
          m_us_tkeep  <= 32'hffff_ffff;
          m_us_tlast  <= 1'b1;
          @(negedge clk);
          m_us_tvalid <= 1'b0;
          m_us_tlast  <= 1'b0;
        end
      join
      repeat (8) @(negedge clk);
      read_counter(0, 5, value);
      check(value == history.total(), "US_FRAMES of port 5 lost an update met by a read");
    end
  endtask

  // RAM preload
  // The banks sit in 128x64 register-file macros, the upstream bank in tiles
  // of 128 words, so its word 9 is a row of tile 0. The burst bank of a
  // 16-ONU build is small enough to be a register array instead.
  if (ONU_COUNT * 64 > 4096) begin : g_preload
    task automatic burst_word(input int word, input logic [63:0] value);
      dut.u_bank_burst.g_ram[0].u_ram.g_macros.g_tile[0].g_slice[0].g_128x64.u_macro.mem[word] = value;
    endtask
  end else begin : g_preload
    task automatic burst_word(input int word, input logic [63:0] value);
      dut.u_bank_burst.g_ram[0].u_ram.g_registers.ram_mem[word] = value;
    endtask
  end

  // preload counters near 2^32 through the RAM model, then cross it
  task automatic directed_wide();
    bit [31:0] rdata;
    bit error;
    longint rise;
    longint ack_cycle;
    longint unsigned value;
    longint unsigned base = 64'h0000_0001_ffff_ffc0;
    // US_BYTES of port 9 is field 1 of word 9 in the upstream bank
    dut.u_bank_us.g_ram[1].u_ram.g_macros.g_tile[0].g_slice[0].g_128x64.u_macro.mem[9] = base;
    model.counters[stat_model::key(1, 9)] = new(base);
    g_preload.burst_word(2, 64'hffff_ffff_ffff_fffe);
    model.counters[stat_model::key(8, 2)] = new(64'hffff_ffff_ffff_fffe);
    read_counter(1, 9, value);
    check(value == base, "preloaded US_BYTES misread");
    // low word, then a frame that carries the counter past 2^33, then high
    cfg_access(0, counter_addr(1, 9, 0), 0, rdata, error, rise, ack_cycle);
    check(!error && rdata == 32'hffff_ffc0, "low word of US_BYTES");
    m_us_tvalid <= 1'b1;
    m_us_tready <= 1'b1;
    m_us_tuser  <= 13'd9;
    m_us_tkeep  <= 32'hffff_ffff;
    m_us_tlast  <= 1'b0;
    @(negedge clk);
    m_us_tlast <= 1'b1;
    @(negedge clk);
    m_us_tvalid <= 1'b0;
    m_us_tlast  <= 1'b0;
    repeat (8) @(negedge clk);
    cfg_access(0, counter_addr(1, 9, 1), 0, rdata, error, rise, ack_cycle);
    check(!error && rdata == 32'h1, "high word not the one latched by the low-word read");
    expect_access(0, 20'h0000c, 0, 0, 1, "COUNTER_HIGH after the low-word read");
    read_counter(1, 9, value);
    check(value == 64'h2_0000_0000, "US_BYTES after crossing 2^33");
    // BURSTS wraps at 2^64
    for (int k = 0; k < 3; k++) begin
      usa_cw_valid <= 1'b1;
      usa_cw_sop <= 1'b1;
      usa_cw_tag <= make_tag(8'd2, 1, 0, STATUS_NORMAL);
      @(negedge clk);
    end
    usa_cw_valid <= 1'b0;
    usa_cw_sop <= 1'b0;
    repeat (8) @(negedge clk);
    read_counter(8, 2, value);
    check(value == 64'd1, "BURSTS did not wrap at 2^64");
  endtask

  // random traffic with reads of hot counters
  task automatic random_phase(int reads);
    longint unsigned value;
    traffic_on = 1;
    for (int n = 0; n < reads; n++) begin
      if ($urandom_range(1)) read_counter($urandom_range(PORT_SLOTS - 1), pick_port(), value);
      else if (ONU_COUNT > 0) read_counter(ONU_SLOT_BASE + $urandom_range(7), pick_onu() % ONU_COUNT, value);
    end
    quiesce();
    read_all_hot();
  endtask

  // Unbroken runs on two ONU streams while software reads those banks. What
  // a bank drops is counted in EVENTS_LOST and pulses the alarm, and the rest
  // is counted, so counted plus lost equals sent.
  task automatic overload();
    longint unsigned value;
    longint unsigned before_bursts;
    longint unsigned before_hec;
    longint unsigned after_bursts;
    bit [31:0] lost[BANK_COUNT];
    bit [31:0] rdata;
    bit error;
    longint rise;
    longint ack_cycle;
    int lost_before = lost_pulses;
    int slots[] = '{8, 9, 10, 14, 15};
    before_bursts = model.get(8, 0).total() + model.get(8, 1).total();
    before_hec = model.get(14, 1).total();
    check_history = 0;
    fork
      begin
        @(negedge clk);
        for (int k = 0; k < 300; k++) begin
          usa_cw_valid <= 1'b1;
          usa_cw_sop <= 1'b1;
          usa_cw_tag <= make_tag(8'(k % 2), 1, 0, STATUS_NORMAL);
          usd_hec_valid <= 1'b1;
          usd_hec_onu <= 8'd1;
          usd_hec_fixed <= 1'b1;
          usd_hec_failed <= 1'b0;
          @(negedge clk);
        end
        usa_cw_valid <= 1'b0;
        usa_cw_sop <= 1'b0;
        usd_hec_valid <= 1'b0;
      end
      for (int k = 0; k < 24; k++) begin
        read_counter(ONU_SLOT_BASE + (k % 3), k % 2, value);
        read_counter(ONU_SLOT_BASE + 6, 1, value);
      end
    join
    repeat (10) @(negedge clk);
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      cfg_access(0, 20'h00010 + 20'(bank * 4), 0, rdata, error, rise, ack_cycle);
      lost[bank] = rdata;
    end
    check(lost[3] > 0 && lost[5] > 0, $sformatf(
          "an unbroken run with reads dropped nothing (burst bank %0d, header bank %0d)", lost[3], lost[5]));
    check(lost[0] == 0 && lost[1] == 0 && lost[2] == 0 && lost[4] == 0,
          "a bank without overload dropped events");
    check(lost_pulses - lost_before == lost[3] + lost[5], $sformatf(
          "%0d lost-event alarm pulses for %0d lost events", lost_pulses - lost_before, lost[3] + lost[5]));
    read_counter(ONU_SLOT_BASE, 0, value);
    after_bursts = value;
    read_counter(ONU_SLOT_BASE, 1, value);
    after_bursts += value;
    check(after_bursts - before_bursts + lost[3] == 300, $sformatf(
          "BURSTS rose by %0d with %0d lost, of 300 sent", after_bursts - before_bursts, lost[3]));
    read_counter(ONU_SLOT_BASE + 6, 1, value);
    check(value - before_hec + lost[5] == 300, $sformatf(
          "HEC_CORRECTED rose by %0d with %0d lost, of 300 sent", value - before_hec, lost[5]));
    // the model counted the dropped events too, so it restarts from the RAM
    foreach (slots[k]) begin
      for (int onu = 0; onu < 2; onu++) begin
        read_counter(slots[k], onu, value);
        model.counters[stat_model::key(slots[k], onu)] = new(value);
      end
    end
    check_history = 1;
  endtask

  // Loss of signal over frame periods, against a model of the rule. Frame Q's
  // sync ends period Q - 1; a window command for upstream frame F makes
  // period F + Teqd due.
  int los_dark = 0;
  bit los_on = 0;
  bit los_due[8];
  longint los_frame = 0;

  // one period: commands for later frames, words, aligner starts, then the
  // sync that ends it, checked against the model. With rest 1 the burst found
  // is a rest token standing for a whole burst, and with rest 2 a rest token
  // behind a codeword of its own burst is added, which finds nothing.
  task automatic los_period(int frames, bit missing, bit found, int command_ahead, bit words,
                            int rest = 0);
    bit [31:0] rdata;
    bit error;
    longint rise;
    longint ack_cycle;
    int slot;
    bit dark;
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      usa_cw_valid <= 1'b0;
      usa_cw_sop <= 1'b0;
      win_valid <= 1'b0;
      rx_valid <= 1'b0;
      if (k == 10 && missing) begin
        usa_cw_valid <= 1'b1;
        usa_cw_sop <= 1'b1;
        usa_cw_tag <= make_tag(8'd0, 1, 1, STATUS_MISSING);
      end
      if (k == 19 && found && rest == 1) begin
        usa_cw_valid <= 1'b1;
        usa_cw_tag <= make_tag_seq(8'd0, 0, 0, STATUS_NORMAL, 16'h1111);
      end
      if (k == 20 && found) begin
        usa_cw_valid <= 1'b1;
        usa_cw_sop <= 1'b1;
        if (rest == 1) usa_cw_tag <= make_tag_seq(8'd0, 0, 1, STATUS_MISSING, 16'h2222);
        else usa_cw_tag <= make_tag(8'd0, 1, 0, ($urandom_range(1) == 0) ? STATUS_NORMAL : STATUS_LATE);
      end
      if (k == 29 && rest == 2) begin
        usa_cw_valid <= 1'b1;
        usa_cw_tag <= make_tag_seq(8'd0, 0, 0, STATUS_NORMAL, 16'h3333);
      end
      if (k == 30 && rest == 2) begin
        usa_cw_valid <= 1'b1;
        usa_cw_sop <= 1'b1;
        usa_cw_tag <= make_tag_seq(8'd0, 0, 1, STATUS_MISSING, 16'h3333);
      end
      if (k == 5 && command_ahead >= 0) begin
        // the period now running is los_frame; its upstream frame is
        // los_frame - Teqd, and the command is for a later one
        win_valid <= 1'b1;
        win_frame <= 16'(los_frame - cfg_teqd + command_ahead);
        los_due[3'(los_frame - cfg_teqd + command_ahead)] = 1;
      end
      if (k == 25 && words) rx_valid <= 1'b1;
    end
    @(negedge clk);
    usa_cw_valid <= 1'b0;
    usa_cw_sop <= 1'b0;
    los_frame++;
    dsf_sync <= 1'b1;
    dsf_sync_frame <= 51'(los_frame);
    @(negedge clk);
    dsf_sync <= 1'b0;
    slot = 3'(los_frame - 1 - cfg_teqd);
    dark = (missing && !found) || (los_due[slot] && !words);
    los_due[slot] = 0;
    if (dark) los_dark = (los_dark < 255) ? los_dark + 1 : 255;
    else if (found) los_dark = 0;
    los_on = (frames != 0) && (los_dark >= frames);
    @(negedge clk);
    check(los_alarm == los_on, $sformatf("frame %0d: LOS %0d, expected %0d", los_frame, los_alarm,
                                         los_on));
    cfg_access(0, 20'h00008, 0, rdata, error, rise, ack_cycle);
    check(!error && rdata == {16'd0, 8'(los_dark), 7'd0, los_on}, $sformatf(
          "frame %0d: LOS_STATUS %h, expected dark %0d active %0d", los_frame, rdata, los_dark, los_on));
  endtask

  task automatic directed_los();
    int frames = 3;
    foreach (los_due[k]) los_due[k] = 0;
    expect_access(1, 20'h00004, frames, 0, 0, "LOS_FRAMES write");
    // the period since reset had bursts found, so the first sync clears the count
    @(negedge clk);
    los_frame = 0;
    dsf_sync <= 1'b1;
    dsf_sync_frame <= '0;
    @(negedge clk);
    dsf_sync <= 1'b0;
    expect_access(0, 20'h00008, 0, 0, 0, "LOS_STATUS after the first period");

    for (int teqd = 0; teqd < 4; teqd++) begin
      cfg_teqd = 2'(teqd);
      // start of traffic: commands run Teqd + 1 frames ahead, and words come
      // only once a period is due, so nothing is dark
      for (int period = 0; period < 8; period++) los_period(frames, 0, period >= teqd + 1, teqd + 1,
                                                           los_due[3'(los_frame - teqd)]);
      // the receiver goes quiet while commands go on
      for (int period = 0; period < 6; period++) los_period(frames, 0, 0, teqd + 1, 0);
      // bursts missing, then found again
      for (int period = 0; period < 5; period++) los_period(frames, 1, 0, -1, 1);
      los_period(frames, 1, 1, -1, 1);
      for (int period = 0; period < 3; period++) los_period(frames, 0, 0, -1, 0);
      // bursts missing with rest tokens of cut bursts only, then one found as
      // a single rest token, which clears the count
      for (int period = 0; period < 5; period++) los_period(frames, 1, 0, -1, 1, 2);
      los_period(frames, 1, 1, -1, 1, 1);
      // random periods
      for (int period = 0; period < 12; period++)
      los_period(frames, $urandom_range(1), $urandom_range(3) == 0,
                 $urandom_range(2) == 0 ? -1 : $urandom_range(teqd + 1, 1), $urandom_range(1),
                 $urandom_range(2));
      // let the due periods pass with words, and clear the count with a burst
      for (int period = 0; period < 5; period++) los_period(frames, 0, 1, -1, 1);
    end
    cfg_teqd = 2'd1;

    // LOS_FRAMES 0 turns detection off at the next sync
    for (int period = 0; period < 4; period++) los_period(frames, 1, 0, -1, 1);
    expect_access(1, 20'h00004, 0, 0, 0, "LOS_FRAMES off");
    frames = 0;
    los_period(frames, 1, 0, -1, 1);
    check(los_alarm == 1'b0, "LOS still high with LOS_FRAMES 0");
    expect_access(1, 20'h00004, 4, 0, 0, "LOS_FRAMES back to 4");
  endtask

  // reset while traffic runs, then traffic in the first cycle of ready
  task automatic reset_mid_traffic();
    longint unsigned value;
    traffic_on = 1;
    repeat (500) @(negedge clk);
    apply_reset(3);
    traffic_on = 1;
    while (init_done !== 1'b1) @(negedge clk);
    repeat (200) @(negedge clk);
    quiesce();
    read_all_hot();
  endtask

  initial begin
    bit [31:0] rdata;
    bit error;
    longint rise;
    longint ack_cycle;
    model = new(ONU_COUNT);
    model.reset();
    hot_onus = '{0, 3, ONU_COUNT - 1, ONU_COUNT % 256, 255};
    fork
      drive_us();
      drive_ds();
      drive_events();
    join_none
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    check_init();
    check_zero();
    directed_registers();
    directed_back_to_back();
    directed_rest_tokens();
    directed_wide();
    directed_los();
    random_phase(300);
    check(overflow_pulses == dropped_sent, $sformatf(
          "%0d decoder overflow pulses for %0d dropped placeholders", overflow_pulses, dropped_sent));
    overload();
    reset_mid_traffic();
    check_zero_after_reset();
    onu_run_limit = 3;
    random_phase(100);

    $display("events since the last reset, by bank: %0d %0d %0d %0d %0d %0d", model.events_sent[0],
             model.events_sent[1], model.events_sent[2], model.events_sent[3], model.events_sent[4],
             model.events_sent[5]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "statistics unit test failed");
    $finish;
  end

  // after the reset every counter without traffic since reads zero
  task automatic check_zero_after_reset();
    longint unsigned value;
    read_counter(5, 1234, value);
    check(value == 0, "drop counter not cleared by the reset");
  endtask

endmodule

module tb_stat;
  tb_stat_env #(.ONU_COUNT(128)) env ();
endmodule

module tb_stat_16;
  tb_stat_env #(.ONU_COUNT(16)) env ();
endmodule
