// Register unit testbench: APB master, unit responders and a register model
interface reg_apb_if (
    input logic clk
);
  logic [23:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface reg_cfg_if (
    input logic clk
);
  logic        req;
  logic        write;
  logic [19:0] addr;
  logic [31:0] wdata;
  logic        ack;
  logic [31:0] rdata;
  logic        error;
  logic        init_done;
endinterface

package reg_tb_pkg;

  localparam int UNIT_LAST = 11;
  localparam logic [31:0] ID_VALUE = 32'h4357_0100;
  localparam int ACK_LIMIT = 12;

  // word offsets of the global registers
  localparam int G_ID = 0;
  localparam int G_STATUS = 1;
  localparam int G_CONTROL = 2;
  localparam int G_FRAME = 3;
  localparam int G_TIMEOUTS = 4;
  localparam int G_ALARM = 8;
  localparam int G_ALARM_MASK = 9;
  localparam int G_ALARM_STATUS = 10;
  localparam int ALARM_TIMEOUT_BIT = 6;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // one APB access and its outcome
  class apb_txn;
    rand bit [3:0] unit;
    rand bit [17:0] word;
    rand bit write;
    rand bit [31:0] wdata;
    rand bit [3:0] strb;
    rand bit back_to_back;
    bit [31:0] rdata;
    bit error;
    int wait_cycles;
    longint access_cycle;

    constraint unit_mix {
      unit dist {
        0 := 25,
        [1 : 11] := 60,
        [12 : 15] := 10
      };
    }
    constraint word_mix {
      unit == 0 ->
      word dist {
        [0 :   4] := 70,
        [8 :  10] := 25,
        [5 : 300] := 5
      };
      unit != 0 -> word < 18'h400;
    }
    constraint strb_mix {
      strb dist {
        4'hf := 90,
        [0 : 14] := 10
      };
    }

    function bit [23:0] address();
      return {unit, word, 2'b00};
    endfunction
  endclass

  // request seen by a unit and the answer it chose
  class unit_answer;
    bit write;
    bit [19:0] addr;
    bit [31:0] wdata;
    int delay;
    bit error;
    bit [31:0] rdata;
  endclass

  // Unit model behind one configuration port. It answers after a random
  // delay, sometimes with an error, and sometimes never (delay past 12).
  class unit_responder;
    virtual reg_cfg_if vif;
    int unit;
    bit [31:0] memory[bit [19:0]];
    int error_percent = 10;
    int timeout_percent = 5;
    unit_answer answers[$];

    function new(virtual reg_cfg_if vif, int unit);
      this.vif  = vif;
      this.unit = unit;
    endfunction

    task automatic run();
      unit_answer answer;
      vif.ack   <= 1'b0;
      vif.rdata <= '0;
      vif.error <= 1'b0;
      forever begin
        @(negedge vif.clk);
        if (vif.req !== 1'b1) continue;
        answer = new();
        answer.write = vif.write;
        answer.addr = vif.addr;
        answer.wdata = vif.wdata;
        answer.delay = ($urandom_range(99) < timeout_percent) ? ACK_LIMIT + 1 :
            $urandom_range(ACK_LIMIT);
        answer.error = $urandom_range(99) < error_percent;
        answer.rdata = memory.exists(answer.addr) ?
            memory[answer.addr] : {12'h0c0 + unit[11:0], answer.addr};
        answers.push_back(answer);
        for (int k = 0; k < answer.delay && k <= ACK_LIMIT; k++) begin
          @(negedge vif.clk);
          if (vif.req !== 1'b1) break;
          check(vif.addr == answer.addr && vif.write == answer.write && vif.wdata == answer.wdata,
                $sformatf("unit %0d: request changed while waiting", unit));
        end
        if (answer.delay <= ACK_LIMIT && vif.req === 1'b1) begin
          if (answer.write && !answer.error) memory[answer.addr] = answer.wdata;
          vif.ack   <= 1'b1;
          vif.error <= answer.error;
          vif.rdata <= answer.write ? 32'hdead_beef : answer.rdata;
          @(negedge vif.clk);
          vif.ack   <= 1'b0;
          vif.error <= 1'b0;
          vif.rdata <= '0;
        end else if (answer.delay > ACK_LIMIT) begin
          check(vif.req === 1'b0, $sformatf(
                "unit %0d: request not withdrawn after the timeout", unit));
        end
      end
    endtask
  endclass

  // Global registers and outcome rules, written from the register map
  class reg_model;
    bit [15:0] units_present;
    bit ready;
    bit [1:0] teqd;
    bit hard;
    bit [31:0] frame;
    bit [31:0] timeouts;
    bit [7:0] alarm;
    bit [7:0] mask;
    // alarm inputs held high through an access
    bit [7:0] level;
    // alarm raised in the access cycle of an ALARM write
    bit [7:0] set_in_write_cycle;

    function new(bit [15:0] units_present);
      this.units_present = units_present;
    endfunction

    function void reset();
      set_in_write_cycle = 0;
      ready = 0;
      teqd = 0;
      hard = 0;
      frame = 0;
      timeouts = 0;
      alarm = 0;
      mask = 0;
      level = 0;
    endfunction

    function bit irq();
      return |(alarm & mask);
    endfunction

    // Predicts one access. For a present unit, answer is what the unit did.
    function void predict(apb_txn t, unit_answer answer, output bit error, output bit [31:0] rdata,
                          output int wait_cycles);
      bit status_read = (t.unit == 0) && (t.word == G_STATUS) && !t.write;
      error = 0;
      rdata = 0;
      wait_cycles = 1;
      if (!ready && !status_read) begin
        error = 1;
        return;
      end
      if (t.write && t.strb != 4'hf) begin
        error = 1;
        return;
      end
      if (t.unit == 0) begin
        case (t.word)
          G_ID: rdata = ID_VALUE;
          G_STATUS: rdata = {31'd0, ready};
          G_CONTROL: rdata = {23'd0, hard, 6'd0, teqd};
          G_FRAME: rdata = frame;
          G_TIMEOUTS: rdata = timeouts;
          G_ALARM: rdata = {24'd0, alarm};
          G_ALARM_MASK: rdata = {24'd0, mask};
          G_ALARM_STATUS: rdata = {24'd0, level};
          default: error = 1;
        endcase
        if (t.write && t.word inside {G_ID, G_STATUS, G_FRAME, G_TIMEOUTS, G_ALARM_STATUS}) error = 1;
        if (t.write || error) rdata = 0;
        if (t.write && !error) begin
          case (t.word)
            G_CONTROL: begin
              teqd = t.wdata[1:0];
              hard = t.wdata[8];
            end
            G_ALARM: alarm = (alarm & ~t.wdata[7:0]) | set_in_write_cycle | level;
            G_ALARM_MASK: mask = t.wdata[7:0];
            default: ;
          endcase
        end
        return;
      end
      if (!units_present[t.unit]) begin
        error = 1;
        return;
      end
      if (answer.delay > ACK_LIMIT) begin
        error = 1;
        wait_cycles = ACK_LIMIT + 2;
        timeouts++;
        alarm[ALARM_TIMEOUT_BIT] = 1;
        return;
      end
      error = answer.error;
      rdata = (answer.error || t.write) ? 0 : answer.rdata;
      wait_cycles = answer.delay + 2;
    endfunction
  endclass

endpackage

module tb_reg_env #(
    parameter logic [15:0] UNITS_PRESENT = 16'h00fe
);
  import reg_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  logic [1:0] cfg_teqd;
  logic cfg_hard;
  logic dsf_sync = 1'b0;
  logic [50:0] dsf_sync_frame = '0;
  logic irq;
  // bit 6 is the register unit's own timeout alarm, so alarm_in[6] is unused
  logic [7:0] alarm_in = '0;

  // the highest present unit is the last to finish initialization
  function automatic int last_unit();
    for (int n = UNIT_LAST; n >= 1; n--) if (UNITS_PRESENT[n]) return n;
    return 1;
  endfunction

  localparam int LAST = last_unit();

  always #1 clk = ~clk;

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog: test stalled at cycle %0d", cycle);
  end

  reg_apb_if apb (clk);
  reg_cfg_if cfg[1:UNIT_LAST] (clk);

  cw_reg #(
      .UNITS_PRESENT(UNITS_PRESENT)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (apb.paddr),
      .psel              (apb.psel),
      .penable           (apb.penable),
      .pwrite            (apb.pwrite),
      .pwdata            (apb.pwdata),
      .pstrb             (apb.pstrb),
      .pprot             (apb.pprot),
      .prdata            (apb.prdata),
      .pready            (apb.pready),
      .pslverr           (apb.pslverr),
      .cfg_teqd          (cfg_teqd),
      .cfg_hard          (cfg_hard),
      .dsf_sync          (dsf_sync),
      .dsf_sync_frame    (dsf_sync_frame),
      .irq               (irq),
      .stat_los_alarm    (alarm_in[0]),
      .rng_lob_alarm     (alarm_in[1]),
      .bwa_deadline_alarm(alarm_in[2]),
      .dsq_overflow_alarm(alarm_in[3]),
      .usd_overflow_alarm(alarm_in[4]),
      .dec_overflow_alarm(alarm_in[5]),
      .stat_lost_alarm   (alarm_in[7]),
      .dsq_cfg_req       (cfg[1].req),
      .dsq_cfg_write     (cfg[1].write),
      .dsq_cfg_addr      (cfg[1].addr),
      .dsq_cfg_wdata     (cfg[1].wdata),
      .dsq_cfg_ack       (cfg[1].ack),
      .dsq_cfg_rdata     (cfg[1].rdata),
      .dsq_cfg_error     (cfg[1].error),
      .dsq_init_done     (cfg[1].init_done),
      .dsf_cfg_req       (cfg[2].req),
      .dsf_cfg_write     (cfg[2].write),
      .dsf_cfg_addr      (cfg[2].addr),
      .dsf_cfg_wdata     (cfg[2].wdata),
      .dsf_cfg_ack       (cfg[2].ack),
      .dsf_cfg_rdata     (cfg[2].rdata),
      .dsf_cfg_error     (cfg[2].error),
      .dsf_init_done     (cfg[2].init_done),
      .enc_cfg_req       (cfg[3].req),
      .enc_cfg_write     (cfg[3].write),
      .enc_cfg_addr      (cfg[3].addr),
      .enc_cfg_wdata     (cfg[3].wdata),
      .enc_cfg_ack       (cfg[3].ack),
      .enc_cfg_rdata     (cfg[3].rdata),
      .enc_cfg_error     (cfg[3].error),
      .enc_init_done     (cfg[3].init_done),
      .usa_cfg_req       (cfg[4].req),
      .usa_cfg_write     (cfg[4].write),
      .usa_cfg_addr      (cfg[4].addr),
      .usa_cfg_wdata     (cfg[4].wdata),
      .usa_cfg_ack       (cfg[4].ack),
      .usa_cfg_rdata     (cfg[4].rdata),
      .usa_cfg_error     (cfg[4].error),
      .usa_init_done     (cfg[4].init_done),
      .dec_cfg_req       (cfg[5].req),
      .dec_cfg_write     (cfg[5].write),
      .dec_cfg_addr      (cfg[5].addr),
      .dec_cfg_wdata     (cfg[5].wdata),
      .dec_cfg_ack       (cfg[5].ack),
      .dec_cfg_rdata     (cfg[5].rdata),
      .dec_cfg_error     (cfg[5].error),
      .dec_init_done     (cfg[5].init_done),
      .usd_cfg_req       (cfg[6].req),
      .usd_cfg_write     (cfg[6].write),
      .usd_cfg_addr      (cfg[6].addr),
      .usd_cfg_wdata     (cfg[6].wdata),
      .usd_cfg_ack       (cfg[6].ack),
      .usd_cfg_rdata     (cfg[6].rdata),
      .usd_cfg_error     (cfg[6].error),
      .usd_init_done     (cfg[6].init_done),
      .bwa_cfg_req       (cfg[7].req),
      .bwa_cfg_write     (cfg[7].write),
      .bwa_cfg_addr      (cfg[7].addr),
      .bwa_cfg_wdata     (cfg[7].wdata),
      .bwa_cfg_ack       (cfg[7].ack),
      .bwa_cfg_rdata     (cfg[7].rdata),
      .bwa_cfg_error     (cfg[7].error),
      .bwa_init_done     (cfg[7].init_done),
      .rng_cfg_req       (cfg[8].req),
      .rng_cfg_write     (cfg[8].write),
      .rng_cfg_addr      (cfg[8].addr),
      .rng_cfg_wdata     (cfg[8].wdata),
      .rng_cfg_ack       (cfg[8].ack),
      .rng_cfg_rdata     (cfg[8].rdata),
      .rng_cfg_error     (cfg[8].error),
      .rng_init_done     (cfg[8].init_done),
      .msg_cfg_req       (cfg[9].req),
      .msg_cfg_write     (cfg[9].write),
      .msg_cfg_addr      (cfg[9].addr),
      .msg_cfg_wdata     (cfg[9].wdata),
      .msg_cfg_ack       (cfg[9].ack),
      .msg_cfg_rdata     (cfg[9].rdata),
      .msg_cfg_error     (cfg[9].error),
      .msg_init_done     (cfg[9].init_done),
      .aes_cfg_req       (cfg[10].req),
      .aes_cfg_write     (cfg[10].write),
      .aes_cfg_addr      (cfg[10].addr),
      .aes_cfg_wdata     (cfg[10].wdata),
      .aes_cfg_ack       (cfg[10].ack),
      .aes_cfg_rdata     (cfg[10].rdata),
      .aes_cfg_error     (cfg[10].error),
      .aes_init_done     (cfg[10].init_done),
      .stat_cfg_req      (cfg[11].req),
      .stat_cfg_write    (cfg[11].write),
      .stat_cfg_addr     (cfg[11].addr),
      .stat_cfg_wdata    (cfg[11].wdata),
      .stat_cfg_ack      (cfg[11].ack),
      .stat_cfg_rdata    (cfg[11].rdata),
      .stat_cfg_error    (cfg[11].error),
      .stat_init_done    (cfg[11].init_done)
  );

  virtual reg_cfg_if unit_vif[1:UNIT_LAST];
  unit_responder responders[1:UNIT_LAST];
  reg_model model;

  for (genvar n = 1; n <= UNIT_LAST; n++) begin : g_vif
    initial unit_vif[n] = cfg[n];
  end

  // one APB transfer, starting with its setup phase in the current cycle
  task automatic apb_transfer(apb_txn t);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.paddr <= t.address();
    apb.pwrite <= t.write;
    apb.pwdata <= t.wdata;
    apb.pstrb <= t.strb;
    apb.pprot <= 3'($urandom_range(7));
    @(negedge clk);
    apb.penable <= 1'b1;
    t.access_cycle = cycle;
    t.wait_cycles  = 0;
    do begin
      @(negedge clk);
      t.wait_cycles++;
    end while (apb.pready !== 1'b1 && t.wait_cycles < 40);
    t.rdata = apb.prdata;
    t.error = apb.pslverr;
    // the transfer ends at the next rising edge
    @(negedge clk);
    apb.penable <= 1'b0;
    if (!t.back_to_back) begin
      apb.psel <= 1'b0;
      @(negedge clk);
    end
  endtask

  // run one transfer and compare it with the model
  task automatic access_and_check(apb_txn t);
    bit exp_error;
    bit [31:0] exp_rdata;
    int exp_wait;
    unit_answer answer;
    bit goes_to_unit;
    bit strb_ok;
    bit ready_at_access;
    ready_at_access = model.ready;
    apb_transfer(t);
    strb_ok = !t.write || t.strb == 4'hf;
    goes_to_unit = ready_at_access && strb_ok && t.unit != 0 && UNITS_PRESENT[t.unit];
    answer = null;
    if (goes_to_unit) begin
      check(responders[t.unit].answers.size() == 1, $sformatf(
            "unit %0d saw %0d requests for one access", t.unit, responders[t.unit].answers.size()));
      if (responders[t.unit].answers.size() > 0) answer = responders[t.unit].answers.pop_front();
      responders[t.unit].answers.delete();
      if (answer != null)
        check(
            answer.addr == {t.word, 2'b00} && answer.write == t.write && (!t.write || answer.wdata == t.wdata),
            $sformatf(
            "unit %0d request %h/%0d differs from access %h/%0d",
            t.unit,
            answer.addr,
            answer.write,
            t.address(),
            t.write
            ));
    end
    for (int n = 1; n <= UNIT_LAST; n++) begin
      if (n != t.unit || !goes_to_unit)
        check(responders[n].answers.size() == 0, $sformatf(
              "unit %0d saw a request not meant for it", n));
      responders[n].answers.delete();
    end
    if (goes_to_unit && answer == null) return;
    model.predict(t, answer, exp_error, exp_rdata, exp_wait);
    check(t.error == exp_error && t.rdata == exp_rdata, $sformatf(
          "access %h write %0d strb %h: got err %0d data %h, expected err %0d data %h",
          t.address(),
          t.write,
          t.strb,
          t.error,
          t.rdata,
          exp_error,
          exp_rdata
          ));
    check(t.wait_cycles == exp_wait, $sformatf(
          "access %h: pready after %0d cycles, expected %0d", t.address(), t.wait_cycles, exp_wait
          ));
    check(cfg_teqd == model.teqd && cfg_hard == model.hard,
          "control outputs differ from the model");
    check(irq == model.irq(), $sformatf(
          "irq %0d, expected %0d (model alarm %h mask %h, access %h write %0d data %h)",
          irq,
          model.irq(),
          model.alarm,
          model.mask,
          t.address(),
          t.write,
          t.wdata
          ));
  endtask

  function automatic apb_txn make_txn(bit [3:0] unit, bit [17:0] word, bit write, bit [31:0] wdata);
    apb_txn t = new();
    t.unit = unit;
    t.word = word;
    t.write = write;
    t.wdata = wdata;
    t.strb = 4'hf;
    t.back_to_back = 0;
    return t;
  endfunction

  task automatic pulse_alarms(bit [7:0] bits);
    bits[ALARM_TIMEOUT_BIT] = 1'b0;
    alarm_in <= bits;
    @(negedge clk);
    alarm_in <= '0;
    model.alarm |= bits;
    @(negedge clk);
  endtask

  task automatic pulse_sync(bit [50:0] frame);
    dsf_sync <= 1'b1;
    dsf_sync_frame <= frame;
    @(negedge clk);
    dsf_sync <= 1'b0;
    dsf_sync_frame <= 51'($urandom());
    model.frame = frame[31:0];
  endtask

  task automatic ready_all_but_last();
    for (int n = 1; n <= UNIT_LAST; n++)
      if (UNITS_PRESENT[n] && n != LAST) unit_vif[n].init_done <= 1'b1;
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    alarm_in <= '0;
    dsf_sync <= 1'b0;
    for (int n = 1; n <= UNIT_LAST; n++) unit_vif[n].init_done <= 1'b0;
    repeat (4) begin
      @(negedge clk);
      check(apb.pready === 1'b0 && irq === 1'b0 && cfg_teqd === 2'd0 && cfg_hard === 1'b0,
            "outputs not at reset values during reset");
      for (int n = 1; n <= UNIT_LAST; n++)
      check(unit_vif[n].req === 1'b0, "unit request during reset");
    end
    rst_n <= 1'b1;
    @(negedge clk);
    model.reset();
    for (int n = 1; n <= UNIT_LAST; n++) responders[n].answers.delete();
  endtask

  // Accesses while units initialize, then one whose access phase falls in
  // the last cycle before ready and one in the first cycle of ready.
  task automatic init_sequence();
    apb_txn t;
    for (int n = 0; n < 12; n++) begin
      t = make_txn(4'($urandom_range(15)), 18'($urandom_range(9)), 1'($urandom_range(1)),
                   $urandom());
      if (n % 3 == 0) t = make_txn(0, G_STATUS, 0, 0);
      access_and_check(t);
    end
    // all but the last unit ready, then the last in the access cycle of a
    // CONTROL write
    ready_all_but_last();
    @(negedge clk);
    t = make_txn(0, G_CONTROL, 1, 32'h0000_0103);
    fork
      access_and_check(t);
      begin
        @(negedge clk);
        unit_vif[LAST].init_done <= 1'b1;
      end
    join
    // that access was refused, the model turns ready now
    model.ready = 1;
    t = make_txn(0, G_STATUS, 0, 0);
    access_and_check(t);
  endtask

  task automatic first_cycle_after_ready(bit [3:0] unit, bit [17:0] word, bit write);
    apb_txn t = make_txn(unit, word, write, $urandom());
    // setup phase in the cycle the last unit reports init_done
    fork
      begin
        unit_vif[LAST].init_done <= 1'b1;
        model.ready = 1;
      end
      access_and_check(t);
    join
  endtask

  task automatic random_phase(int count);
    apb_txn t = new();
    for (int n = 0; n < count; n++) begin
      if (!t.randomize()) $fatal(1, "randomize failed");
      if ($urandom_range(9) == 0) pulse_alarms(8'($urandom()));
      if ($urandom_range(19) == 0) pulse_sync({19'($urandom()), 32'($urandom())});
      access_and_check(t);
    end
    apb.psel <= 1'b0;
    @(negedge clk);
  endtask

  task automatic directed_globals();
    apb_txn t;
    access_and_check(make_txn(0, G_ID, 0, 0));
    access_and_check(make_txn(0, G_ID, 1, 32'h1234));
    access_and_check(make_txn(0, G_CONTROL, 1, 32'hffff_ffff));
    access_and_check(make_txn(0, G_CONTROL, 0, 0));
    access_and_check(make_txn(0, G_CONTROL, 1, 32'h0000_0002));
    access_and_check(make_txn(0, G_CONTROL, 0, 0));
    pulse_sync(51'h7_1234_5678_9abc);
    access_and_check(make_txn(0, G_FRAME, 0, 0));
    access_and_check(make_txn(0, G_ALARM_MASK, 1, 32'h0000_0005));
    pulse_alarms(8'b00000010);
    access_and_check(make_txn(0, G_ALARM, 0, 0));
    pulse_alarms(8'b10000100);
    access_and_check(make_txn(0, G_ALARM, 0, 0));
    access_and_check(make_txn(0, G_ALARM, 1, 32'h0000_0004));
    access_and_check(make_txn(0, G_ALARM, 0, 0));
    // a new alarm in the cycle of its W1C clear stays set
    t = make_txn(0, G_ALARM, 1, 32'h0000_00ff);
    fork
      access_and_check(t);
      begin
        @(negedge clk);
        alarm_in <= 8'b00000001;
        model.set_in_write_cycle = 8'b00000001;
        @(negedge clk);
        alarm_in <= '0;
      end
    join
    model.set_in_write_cycle = 0;
    access_and_check(make_txn(0, G_ALARM, 0, 0));
    check(irq == 1'b1, "irq low with an unmasked alarm set");
    // levels held through accesses show in ALARM_STATUS and stay sticky
    alarm_in <= 8'b10100011;
    model.level = 8'b10100011;
    @(negedge clk);
    model.alarm |= model.level;
    access_and_check(make_txn(0, G_ALARM_STATUS, 0, 0));
    access_and_check(make_txn(0, G_ALARM, 1, 32'h0000_00ff));
    access_and_check(make_txn(0, G_ALARM, 0, 0));
    access_and_check(make_txn(0, G_ALARM_STATUS, 1, 32'h0));
    alarm_in <= '0;
    model.level = 0;
    @(negedge clk);
    access_and_check(make_txn(0, G_ALARM_STATUS, 0, 0));
    access_and_check(make_txn(0, G_ALARM, 1, 32'h0000_00ff));
    access_and_check(make_txn(0, G_ALARM, 0, 0));
    // partial strobes and absent units
    t = make_txn(0, G_CONTROL, 1, 32'h1);
    t.strb = 4'h7;
    access_and_check(t);
    t = make_txn(3, 18'h10, 1, 32'h1);
    t.strb = 4'h0;
    access_and_check(t);
    for (int unit = 8; unit < 16; unit++) access_and_check(make_txn(4'(unit), 0, unit[0], 32'h55));
  endtask

  // every present unit answers at every delay, plus one timeout each
  task automatic unit_delays();
    for (int unit = 1; unit <= UNIT_LAST; unit++) begin
      if (!UNITS_PRESENT[unit]) continue;
      responders[unit].error_percent   = 0;
      responders[unit].timeout_percent = 0;
    end
    for (int unit = 1; unit <= UNIT_LAST; unit++) begin
      if (!UNITS_PRESENT[unit]) continue;
      access_and_check(make_txn(4'(unit), 18'h20, 1, 32'h1111_0000 + unit));
      access_and_check(make_txn(4'(unit), 18'h20, 0, 0));
      responders[unit].timeout_percent = 100;
      access_and_check(make_txn(4'(unit), 18'h21, 0, 0));
      responders[unit].timeout_percent = 0;
    end
    access_and_check(make_txn(0, G_TIMEOUTS, 0, 0));
    for (int unit = 1; unit <= UNIT_LAST; unit++) begin
      if (!UNITS_PRESENT[unit]) continue;
      responders[unit].error_percent   = 10;
      responders[unit].timeout_percent = 5;
    end
  endtask

  // back-to-back transfers: psel stays high from one to the next
  task automatic back_to_back(int count);
    apb_txn t = new();
    for (int n = 0; n < count; n++) begin
      if (!t.randomize() with {back_to_back == (n != count - 1);}) $fatal(1, "randomize failed");
      access_and_check(t);
    end
  endtask

  // reset while a unit access waits for its acknowledgment
  task automatic reset_mid_access();
    apb_txn t = make_txn(5, 18'h33, 0, 0);
    responders[5].timeout_percent = 100;
    // the transfer is abandoned by the reset, so it runs in its own fork
    fork
      begin
        fork
          apb_transfer(t);
        join_none
        repeat (6) @(negedge clk);
        check(unit_vif[5].req === 1'b1, "unit 5 request not pending before the reset");
        disable fork;
      end
    join
    apply_reset();
    responders[5].timeout_percent = 5;
    // every global register is back at its reset value
    model.ready = 0;
    access_and_check(make_txn(0, G_STATUS, 0, 0));
    access_and_check(make_txn(5, 18'h33, 0, 0));
    ready_all_but_last();
    repeat (3) @(negedge clk);
  endtask

  initial begin
    model = new(UNITS_PRESENT);
    model.reset();
    apb.psel = 0;
    apb.penable = 0;
    apb.paddr = 0;
    apb.pwrite = 0;
    apb.pwdata = 0;
    apb.pstrb = 0;
    apb.pprot = 0;
    #0;
    for (int n = 1; n <= UNIT_LAST; n++) begin
      unit_vif[n].init_done = 1'b0;
    end
    for (int n = 1; n <= UNIT_LAST; n++) begin
      responders[n] = new(unit_vif[n], n);
      fork
        automatic int unit = n;
        responders[unit].run();
      join_none
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    init_sequence();
    directed_globals();
    unit_delays();
    back_to_back(200);
    random_phase(600);

    reset_mid_access();
    first_cycle_after_ready(0, G_CONTROL, 1);
    access_and_check(make_txn(0, G_CONTROL, 0, 0));
    access_and_check(make_txn(0, G_FRAME, 0, 0));
    access_and_check(make_txn(0, G_TIMEOUTS, 0, 0));
    access_and_check(make_txn(0, G_ALARM, 0, 0));

    // reset again, first access of ready to a unit
    apply_reset();
    ready_all_but_last();
    repeat (2) @(negedge clk);
    first_cycle_after_ready(4'(LAST), 18'h44, 0);
    back_to_back(100);
    random_phase(200);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register unit test failed");
    $finish;
  end

endmodule

module tb_reg;
  tb_reg_env #(.UNITS_PRESENT(16'h00fe)) env ();
endmodule

module tb_reg_all;
  tb_reg_env #(.UNITS_PRESENT(16'h0ffe)) env ();
endmodule
