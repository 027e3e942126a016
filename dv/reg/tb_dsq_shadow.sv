// Queue manager table banks: direct and shadow writes, commit against frame
// sync, and the datapath lookups of the active bank, against a bank model
module tb_dsq_shadow;

  localparam int PORT_COUNT = 4096;
  localparam int ONU_COUNT = 128;
  localparam int ACK_LIMIT = 12;
  localparam bit [19:0] REG_CONTROL = 20'h00000;
  localparam bit [19:0] REG_STATUS = 20'h00004;
  localparam bit [19:0] REG_COMMIT = 20'h00020;
  localparam bit [19:0] TAB_LIMIT = 20'h10000;
  localparam bit [19:0] TAB_MAP = 20'h20000;
  localparam bit [19:0] TAB_SERVICE = 20'h30000;
  localparam bit [19:0] TAB_ONU = 20'h40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  logic init_busy = 1'b0;
  logic [11:0] init_index = '0;
  logic init_done = 1'b0;
  logic dsf_sync = 1'b0;
  logic cfg_hold;
  logic cfg_req = 1'b0;
  logic cfg_write = 1'b0;
  logic [19:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_error;
  logic in_lookup_read = 1'b0;
  logic [11:0] in_lookup_port = '0;
  logic in_lookup_enable;
  logic [19:0] in_lookup_thresh;
  logic [6:0] in_lookup_onu;
  logic [1:0] in_lookup_class;
  logic sv_read = 1'b0;
  logic [11:0] sv_port = '0;
  logic [19:0] sv_quantum;
  logic sv_crypt;
  logic oq_read = 1'b0;
  logic [6:0] oq_onu = '0;
  logic [19:0] oq_quantum;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog: test stalled at cycle %0d", cycle);
  end

  cw_dsq_cfg #(
      .PORT_COUNT(PORT_COUNT),
      .ONU_COUNT (ONU_COUNT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_busy       (init_busy),
      .init_index      (init_index),
      .init_done       (init_done),
      .free_cells      (14'd100),
      .dsf_sync        (dsf_sync),
      .cfg_hold        (cfg_hold),
      .cfg_req         (cfg_req),
      .cfg_write       (cfg_write),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_ack         (cfg_ack),
      .cfg_rdata       (cfg_rdata),
      .cfg_error       (cfg_error),
      .in_lookup_read  (in_lookup_read),
      .in_lookup_port  (in_lookup_port),
      .in_lookup_enable(in_lookup_enable),
      .in_lookup_thresh(in_lookup_thresh),
      .in_lookup_onu   (in_lookup_onu),
      .in_lookup_class (in_lookup_class),
      .sv_read         (sv_read),
      .sv_port         (sv_port),
      .sv_quantum      (sv_quantum),
      .sv_crypt        (sv_crypt),
      .oq_read         (oq_read),
      .oq_onu          (oq_onu),
      .oq_quantum      (oq_quantum),
      .ev_drop         (1'b0),
      .ev_length_error (1'b0),
      .ev_port         (12'd0),
      .ev_accept       (1'b0)
  );

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Bank model, written from the register map. Entries hold the register
  // word as read back; absent entries hold the reset value.
  bit [31:0] bank_word[2][bit [19:0]];
  bit active = 0;
  bit pending = 0;
  bit shadow = 0;
  bit hold = 0;
  bit write_in_flight = 0;

  function automatic bit [31:0] reset_word(bit [19:0] addr);
    int index = addr[15:2];
    case (addr[19:16])
      4'h1: return 32'h800f_ffff;
      4'h2: return 32'(index % ONU_COUNT);
      4'h3: return 32'd9600;
      default: return 32'd9600;
    endcase
  endfunction

  function automatic bit [31:0] entry(bit bank, bit [19:0] addr);
    return bank_word[bank].exists(addr) ? bank_word[bank][addr] : reset_word(addr);
  endfunction

  function automatic bit [31:0] masked(bit [19:0] addr, bit [31:0] data);
    case (addr[19:16])
      4'h1: return data & 32'h800f_ffff;
      4'h2: return data & 32'h0000_037f;
      4'h3: return data & 32'h800f_ffff;
      default: return data & 32'h000f_ffff;
    endcase
  endfunction

  // commits count in the cycle their request arrives; a pending commit swaps
  // the banks at a frame sync
  logic req_before = 1'b0;
  always @(posedge clk) begin
    bit arrive;
    arrive = cfg_req && !req_before && cfg_write && cfg_addr == REG_COMMIT && cfg_wdata[0] &&
        init_done && rst_n;
    req_before <= cfg_req;
    if (rst_n) begin
      if (dsf_sync && pending) active = !active;
      pending = arrive || (pending && !dsf_sync);
    end
  end

  // one configuration access as the register unit makes it
  task automatic cfg_access(bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    int waited = 0;
    write_in_flight = write;
    cfg_req <= 1'b1;
    cfg_write <= write;
    cfg_addr <= addr;
    cfg_wdata <= wdata;
    @(posedge clk);
    while (cfg_ack !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > ACK_LIMIT) break;
    end
    check(waited <= ACK_LIMIT, $sformatf("access %h not acknowledged within 12 cycles", addr));
    rdata = cfg_rdata;
    error = cfg_error;
    @(negedge clk);
    cfg_req <= 1'b0;
    @(negedge clk);
    write_in_flight = 0;
  endtask

  // predicted outcome of a table or register access, applied to the model
  task automatic access_and_check(bit write, bit [19:0] addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit error;
    bit exp_error = 0;
    bit [31:0] exp_rdata = 0;
    bit is_table = addr[19:16] inside {4'h1, 4'h2, 4'h3, 4'h4};
    bit was_pending = pending;
    bit was_active = active;
    cfg_access(write, addr, wdata, rdata, error);
    if (is_table) begin
      if (was_pending) exp_error = 1;
      else if (write && addr[19:16] == 4'h2 && wdata[7:0] >= ONU_COUNT) exp_error = 1;
      else if (write) begin
        if (!shadow || was_active) bank_word[0][addr] = masked(addr, wdata);
        if (!shadow || !was_active) bank_word[1][addr] = masked(addr, wdata);
      end else begin
        exp_rdata = entry(shadow ? !was_active : was_active, addr);
      end
    end else if (addr == REG_CONTROL) begin
      if (write) begin
        hold = wdata[0];
        shadow = wdata[1];
      end else exp_rdata = {30'd0, shadow, hold};
    end else if (addr == REG_STATUS) begin
      exp_error = write;
      if (!write) exp_rdata = {29'd0, active, pending, 1'b1};
    end else if (addr == REG_COMMIT) begin
      if (!write) exp_rdata = {31'd0, pending};
    end
    check(error == exp_error && rdata == exp_rdata, $sformatf(
          "access %h write %0d data %h: got error %0d data %h, expected %0d %h (shadow %0d active %0d pending %0d)",
          addr,
          write,
          wdata,
          error,
          rdata,
          exp_error,
          exp_rdata,
          shadow,
          was_active,
          was_pending
          ));
  endtask

  // datapath lookups of the active bank, never two in a row
  bit lookups_on = 0;
  int lookups_checked = 0;
  task automatic lookups();
    forever begin
      bit [11:0] port;
      bit [6:0] onu;
      bit bank;
      bit check_now;
      @(negedge clk);
      in_lookup_read <= 1'b0;
      sv_read <= 1'b0;
      oq_read <= 1'b0;
      if (!lookups_on || $urandom_range(1)) continue;
      port = ($urandom_range(1)) ? 12'($urandom_range(3)) : 12'($urandom());
      onu = 7'($urandom_range(3));
      in_lookup_read <= 1'b1;
      in_lookup_port <= port;
      sv_read <= 1'b1;
      sv_port <= port;
      oq_read <= 1'b1;
      oq_onu <= onu;
      @(posedge clk);
      bank = active;
      check_now = !write_in_flight && !dsf_sync;
      @(negedge clk);
      in_lookup_read <= 1'b0;
      sv_read <= 1'b0;
      oq_read <= 1'b0;
      if (check_now) begin
        bit [31:0] limit = entry(bank, TAB_LIMIT + 20'(4 * port));
        bit [31:0] map = entry(bank, TAB_MAP + 20'(4 * port));
        bit [31:0] service = entry(bank, TAB_SERVICE + 20'(4 * port));
        bit [31:0] quantum = entry(bank, TAB_ONU + 20'(4 * onu));
        check({in_lookup_enable, in_lookup_thresh} == {limit[31], limit[19:0]} &&
                  {in_lookup_class, in_lookup_onu} == {map[9:8], map[6:0]} &&
                  {sv_crypt, sv_quantum} == {service[31], service[19:0]} &&
                  oq_quantum == quantum[19:0], $sformatf(
              "lookup of port %0d, ONU %0d in bank %0d differs from the model", port, onu, bank));
        lookups_checked++;
      end
    end
  endtask

  task automatic pulse_sync();
    @(negedge clk);
    dsf_sync <= 1'b1;
    @(negedge clk);
    dsf_sync <= 1'b0;
  endtask

  function automatic bit [19:0] random_table_addr();
    bit [19:0] tables[4] = '{TAB_LIMIT, TAB_MAP, TAB_SERVICE, TAB_ONU};
    int table_index = $urandom_range(3);
    int index = (table_index == 3) ? $urandom_range(3) : $urandom_range(3);
    return tables[table_index] + 20'(4 * index);
  endfunction

  // A commit whose request arrives in cycle R against a frame sync in cycle
  // S = R + distance: it swaps the banks at S when distance > 0, else at the
  // sync after.
  task automatic commit_near_sync(int distance);
    bit [31:0] rdata;
    bit error;
    bit active_before = active;
    fork
      begin
        if (distance < 0) repeat (-distance) @(negedge clk);
        cfg_access(1, REG_COMMIT, 32'd1, rdata, error);
      end
      begin
        if (distance > 0) repeat (distance) @(negedge clk);
        dsf_sync <= 1'b1;
        @(negedge clk);
        dsf_sync <= 1'b0;
      end
    join
    check(!error, "commit answered an error");
    repeat (3) @(negedge clk);
    check(active == (distance > 0 ? !active_before : active_before), $sformatf(
          "the test missed its aim: commit %0d cycles before the sync", distance));
    access_and_check(0, REG_STATUS, 0);
    if (pending) begin
      pulse_sync();
      repeat (2) @(negedge clk);
      access_and_check(0, REG_STATUS, 0);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    init_busy <= 1'b1;
    for (int n = 0; n < PORT_COUNT; n++) begin
      init_index <= 12'(n);
      @(negedge clk);
    end
    init_busy <= 1'b0;
    init_done <= 1'b1;
    @(negedge clk);
    fork
      lookups();
    join_none

    // direct mode: writes reach both banks at once
    lookups_on = 1;
    access_and_check(0, REG_STATUS, 0);
    access_and_check(1, TAB_LIMIT + 20'd4, 32'h8000_1234);
    access_and_check(1, TAB_MAP + 20'd4, 32'h0000_0203);
    access_and_check(0, TAB_LIMIT + 20'd4, 0);
    access_and_check(1, REG_COMMIT, 32'd1);
    access_and_check(0, REG_COMMIT, 0);
    access_and_check(0, TAB_LIMIT + 20'd4, 0);
    pulse_sync();
    access_and_check(0, REG_STATUS, 0);

    // shadow mode: writes reach the inactive bank, lookups keep the active one
    access_and_check(1, REG_CONTROL, 32'd2);
    access_and_check(0, REG_CONTROL, 0);
    access_and_check(1, TAB_LIMIT + 20'd4, 32'h0000_0077);
    access_and_check(1, TAB_SERVICE + 20'd8, 32'h8000_4000);
    access_and_check(1, TAB_ONU + 20'd4, 32'h0000_1111);
    access_and_check(0, TAB_LIMIT + 20'd4, 0);
    repeat (40) @(negedge clk);
    access_and_check(1, REG_COMMIT, 32'd1);
    access_and_check(1, TAB_LIMIT + 20'd4, 32'h1);
    access_and_check(0, TAB_MAP + 20'd4, 0);
    access_and_check(1, REG_COMMIT, 32'd1);
    repeat (40) @(negedge clk);
    pulse_sync();
    repeat (40) @(negedge clk);
    access_and_check(0, REG_STATUS, 0);
    access_and_check(0, TAB_LIMIT + 20'd4, 0);

    // a commit against the frame sync, from three cycles before to two after
    lookups_on = 0;
    for (int distance = 3; distance >= -2; distance--) commit_near_sync(distance);
    lookups_on = 1;

    // random accesses, commits and syncs in both modes
    for (int n = 0; n < 600; n++) begin
      automatic int draw = $urandom_range(99);
      if (draw < 60) access_and_check($urandom_range(1), random_table_addr(), $urandom());
      else if (draw < 70) access_and_check(1, REG_COMMIT, 32'd1);
      else if (draw < 75) access_and_check(1, REG_CONTROL, {30'd0, 1'($urandom_range(3) != 0), 1'b0});
      else if (draw < 85) access_and_check(0, REG_STATUS, 0);
      else pulse_sync();
    end
    lookups_on = 0;
    repeat (4) @(negedge clk);

    check(lookups_checked > 300, $sformatf("only %0d lookups checked", lookups_checked));
    $display("%0d lookups checked", lookups_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "queue manager bank test failed");
    $finish;
  end

endmodule
