// Decoder testbench: streams a vector file at receiver pace, sinks the output
// under random backpressure and writes what it decoded for the Python scorer
interface dec_if (
    input logic clk
);
  logic         rst_n;
  logic         cfg_hard;
  logic         cw_valid;
  logic [639:0] cw_data;
  logic [  7:0] cw_count;
  logic         cw_sop;
  logic         cw_eop;
  logic [ 55:0] cw_tag;
  logic         out_valid;
  logic         out_ready;
  logic [255:0] out_data;
  logic [  5:0] out_bytes;
  logic         out_sop;
  logic         out_eop;
  logic [ 55:0] out_tag;
  logic [ 21:0] out_result;
  logic         cfg_req;
  logic         cfg_write;
  logic [ 19:0] cfg_addr;
  logic [ 31:0] cfg_wdata;
  logic         cfg_ack;
  logic [ 31:0] cfg_rdata;
  logic         cfg_error;
  logic         init_done;
endinterface

package tb_dec_pkg;

  localparam int TAG_INFO_LEN_LO = 18;
  localparam int TAG_EMPTY = 29;
  localparam int TAG_LAST = 30;
  localparam int TAG_FIRST = 31;
  localparam int TAG_SEQ_LO = 40;
  localparam int RES_CORR_LO = 4;
  localparam int RES_OK = 19;
  localparam int RES_FORCED = 20;
  localparam int RES_DROPPED = 21;
  localparam int FULL_INFO = 1824;

  // one arrival: a codeword, a burst token (rest 0) or a rest token
  class dec_item;
    int           index;
    bit           empty;
    int           rest;
    int           seq;
    int           info_len;
    bit           first;
    bit           last;
    int           status;
    int           gap;
    int           actions  [$];
    int           counts   [$];
    logic [639:0] words    [$];
    logic [ 55:0] tag;

    function void make_tag(int onu, int offset);
      tag = '0;
      tag[TAG_SEQ_LO+:16] = seq[15:0];
      tag[32+:8] = onu[7:0];
      tag[TAG_FIRST] = first;
      tag[TAG_LAST] = last;
      tag[TAG_EMPTY] = empty;
      tag[TAG_INFO_LEN_LO+:11] = info_len[10:0];
      tag[16+:2] = empty ? 2'd2 : status[1:0];
      tag[15:0] = empty ? 16'd0 : offset[15:0];
    endfunction

    // codewords of its burst that an arrival stands for, none for a
    // discovery response
    function int codewords();
      if (status == 3) return 0;
      return (empty && rest > 0) ? rest : 1;
    endfunction
  endclass

  // layers an engine codeword finished, from its load on
  class dec_load;
    int layers;
  endclass

  // Scoreboard: a model of the decoded stream rules, fed with the arrivals in
  // order and checking every item that leaves
  class dec_scoreboard;
    int passed;
    int failed;
    dec_item expected[$];
    int rest_sent;
    int outputs;
    int codewords;
    int dropped;
    int forced;
    int lost;
    int uncorrectable;
    longint iterations;
    longint corrected;
    string runs_seen[$];
    int fd;

    function new(string path);
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot write %s", path);
    endfunction

    function void check(bit condition, string what);
      if (condition) passed++;
      else begin
        failed++;
        $error("%s", what);
      end
    endfunction

    function void expect_item(dec_item item);
      expected.push_back(item);
    endfunction

    // a reset loses everything not yet out, and clears the unit's counters
    function void reset_flush();
      foreach (expected[i]) $fdisplay(fd, "L %0d", expected[i].index);
      expected.delete();
      rest_sent = 0;
      codewords = 0;
      dropped = 0;
      forced = 0;
      lost = 0;
      uncorrectable = 0;
      iterations = 0;
      corrected = 0;
    endfunction

    function void write_line(string kind, dec_item item, logic [55:0] tag, logic [21:0] result,
                             byte unsigned data[$]);
      string text;
      text = "";
      foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
      $fdisplay(fd, "%s %0d %0d %0d %0d %0d %0d %0d %0d %0d %s", kind, item.index, item.seq,
                item.empty, result[RES_DROPPED], result[3:0], result[RES_CORR_LO+:15],
                result[RES_OK], result[RES_FORCED], data.size(), text);
    endfunction

    // A dropped item stands for the arrivals from the oldest, whose sequence
    // number is in the offset field, to the newest, whose tag it carries
    // otherwise. Its count is the newest burst's codewords in the run, and
    // its iteration field the burst tokens in the run, at most 15. The run
    // ends on the arrival whose tag the item carries, so two discovery
    // responses of one quiet window, which both count 0, are told apart by
    // their positions.
    function void take_run(logic [55:0] tag, logic [21:0] result, byte unsigned data[$]);
      int newest;
      int count;
      int counted;
      int tokens;
      bit found;
      dec_item run[$];
      newest = tag[TAG_SEQ_LO+:16];
      count = result[RES_CORR_LO+:15];
      runs_seen.push_back($sformatf("%0d %0d %0d %0d", newest, tag[15:0], count, result[3:0]));
      check(data.size() == 0 && !result[RES_OK] && !result[RES_FORCED],
            $sformatf("dropped item %0d carries data or a decoding result", newest));
      check(rest_sent == 0, $sformatf("dropped item %0d inside a rest token", newest));
      check(expected.size() != 0 && (expected[0].seq & 16'hffff) == tag[15:0], $sformatf(
            "dropped item %0d starts at %0d, oldest arrival waiting is %0d", newest, tag[15:0],
            expected.size() ? expected[0].seq & 16'hffff : -1));
      counted = 0;
      found = 0;
      while (expected.size() != 0 && !found) begin
        dec_item item = expected.pop_front();
        run.push_back(item);
        counted = ((item.seq & 16'hffff) == newest) ? counted + item.codewords() : 0;
        if (counted > count) break;
        if (counted == count && item.tag[55:16] == tag[55:16]) found = 1;
      end
      check(found, $sformatf(
            "dropped item %0d: no run ends with %0d codewords of its burst", newest, count));
      tokens = 0;
      foreach (run[i]) if (run[i].empty && run[i].rest == 0 && tokens < 15) tokens++;
      check(result[3:0] == tokens, $sformatf(
            "dropped item %0d: %0d burst tokens, the run has %0d", newest, result[3:0], tokens));
      if (run.size() != 0) begin
        logic [55:0] want;
        want = run[$].tag;
        want[15:0] = tag[15:0];
        check(tag == want, $sformatf("dropped item tag %h, newest arrival of its run %h", tag,
                                     run[$].tag));
      end
      foreach (run[i]) begin
        write_line(i == run.size() - 1 ? "O" : "M", run[i], tag, result, data);
        dropped++;
        outputs++;
      end
    endfunction

    // returns the arrival index of a codeword item, -1 for anything else
    function int take(logic [55:0] tag, logic [21:0] result, byte unsigned data[$]);
      dec_item item;
      logic [55:0] want;
      bit last_word;
      int seq;
      seq = tag[TAG_SEQ_LO+:16];
      if (result[RES_DROPPED]) begin
        take_run(tag, result, data);
        return -1;
      end
      if (expected.size() == 0) begin
        check(0, $sformatf("output %0d with nothing expected", seq));
        return -1;
      end
      item = expected[0];
      want = item.tag;
      last_word = 1;
      if (item.empty && item.rest > 1 && rest_sent < item.rest - 1) begin
        last_word = 0;
        want[TAG_INFO_LEN_LO+:11] = FULL_INFO;
        want[TAG_LAST] = 0;
      end
      check(tag == want, $sformatf("output tag %h, expected %h", tag, want));
      if (!last_word) begin
        rest_sent++;
        check(result == 0 && data.size() == 0, $sformatf("rest token %0d word came out wrong", seq));
        return -1;
      end
      void'(expected.pop_front());
      rest_sent = 0;
      outputs++;
      if (item.empty) begin
        check(result == 0 && data.size() == 0, $sformatf("empty token %0d came out wrong", seq));
      end else begin
        codewords++;
        check(data.size() == item.info_len, $sformatf(
              "codeword %0d: %0d bytes, expected %0d", seq, data.size(), item.info_len));
        check(result[3:0] >= 1 || result[RES_FORCED], $sformatf("codeword %0d: no iteration", seq));
        check(result[3:0] <= 12, $sformatf("codeword %0d: %0d iterations", seq, result[3:0]));
        iterations += result[3:0];
        corrected += result[RES_CORR_LO+:15];
        if (!result[RES_OK]) uncorrectable++;
        if (result[RES_FORCED]) forced++;
        if (result[RES_FORCED] && !result[RES_OK]) lost++;
      end
      write_line("O", item, tag, result, data);
      return item.empty ? -1 : item.index;
    endfunction
  endclass

  class dec_env;
    virtual dec_if vif;
    dec_item items[$];
    dec_scoreboard board;
    real rate_bits;
    int ready_pct;
    longint cycle;
    longint last_progress;
    longint watchdog;
    longint first_in;
    longint last_out;
    int reset_item;
    int lost_items;
    int stall_items;
    int driven;
    // output hold from the stimulus: H holds, W n lets n items through, U ends it
    bit hold;
    int hold_allowed;
    int items_out;
    string runs_expected[$];
    int final_actions[$];
    int rest_bubbles;
    // engine codewords in load order, and the one each output entry holds
    dec_load loads[$];
    dec_load entry_load[4];

    function new(virtual dec_if vif, string out_path);
      this.vif = vif;
      board = new(out_path);
    endfunction

    function void read_stim(string path);
      int fd;
      string kind;
      int a, b, c, d, e, f;
      int gap;
      int actions[$];
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot read %s", path);
      gap = 0;
      while ($fscanf(
          fd, "%s", kind
      ) == 1) begin
        dec_item item;
        if (kind == "G") begin
          void'($fscanf(fd, "%d", a));
          gap = a;
          continue;
        end
        if (kind == "X") begin
          void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
          runs_expected.push_back($sformatf("%0d %0d %0d %0d", a, b, c, d));
          continue;
        end
        if (kind == "H" || kind == "U") begin
          actions.push_back(kind == "H" ? -1 : 0);
          continue;
        end
        if (kind == "W") begin
          void'($fscanf(fd, "%d", a));
          actions.push_back(a);
          continue;
        end
        item = new();
        item.gap = gap;
        item.actions = actions;
        actions.delete();
        gap = 0;
        if (kind == "E") begin
          void'($fscanf(fd, "%d", a));
          item.empty = 1;
          item.seq = a;
          item.first = 1;
          item.last = 1;
          item.info_len = 0;
        end else if (kind == "R") begin
          void'($fscanf(fd, "%d %d %d", a, b, c));
          item.empty = 1;
          item.seq = a;
          item.rest = b;
          item.info_len = c;
          item.last = 1;
        end else begin
          void'($fscanf(fd, "%d %d %d %d %d %d", a, b, c, d, e, f));
          item.empty = 0;
          item.status = f;
          item.seq = a;
          item.info_len = b;
          item.first = d[0];
          item.last = e[0];
          for (int w = 0; w < c; w++) begin
            int count;
            logic [639:0] data;
            void'($fscanf(fd, "%d %h", count, data));
            item.counts.push_back(count);
            item.words.push_back(data);
          end
        end
        item.make_tag($urandom_range(127), $urandom_range(65535));
        item.index = items.size();
        items.push_back(item);
      end
      $fclose(fd);
      final_actions = actions;
    endfunction

    task automatic apply_actions(int actions[$]);
      foreach (actions[i]) begin
        @(negedge vif.clk);
        vif.cw_valid = 0;
        if (actions[i] < 0) begin
          hold = 1;
          hold_allowed = items_out;
        end else if (actions[i] == 0) begin
          hold = 0;
        end else begin
          hold_allowed = items_out + actions[i];
          while (items_out < hold_allowed) @(negedge vif.clk);
          repeat (4) @(negedge vif.clk);
        end
      end
    endtask

    task automatic drive();
      real credit;
      credit = 0.0;
      foreach (items[n]) begin
        dec_item item = items[n];
        if (item.actions.size() != 0) begin
          apply_actions(item.actions);
          credit = 0.0;
        end
        if (item.gap > 0) begin
          @(negedge vif.clk);
          vif.cw_valid = 0;
          repeat (item.gap) @(negedge vif.clk);
          credit = 0.0;
        end
        board.expect_item(item);
        driven++;
        if (item.empty) begin
          @(negedge vif.clk);
          vif.cw_valid = 1;
          vif.cw_sop   = 1;
          vif.cw_eop   = 1;
          vif.cw_count = item.rest[7:0];
          vif.cw_data  = '0;
          vif.cw_tag   = item.tag;
          continue;
        end
        foreach (item.words[w]) begin
          if (n == reset_item && w == item.words.size() / 2) begin
            reset_in_traffic();
            break;
          end
          // receiver pace: a word leaves once the line has carried its samples
          @(negedge vif.clk);
          credit += rate_bits;
          while (credit < item.counts[w]) begin
            vif.cw_valid = 0;
            @(negedge vif.clk);
            credit += rate_bits;
          end
          credit -= item.counts[w];
          vif.cw_valid = 1;
          vif.cw_sop   = (w == 0);
          vif.cw_eop   = (w == item.words.size() - 1);
          vif.cw_count = item.counts[w];
          vif.cw_data  = item.words[w];
          vif.cw_tag   = item.tag;
          if (first_in < 0) first_in = cycle;
        end
      end
      @(negedge vif.clk);
      vif.cw_valid = 0;
      apply_actions(final_actions);
    endtask

    // reset in mid-codeword, then a register read and traffic in the first
    // cycle after the reset ends
    task automatic reset_in_traffic();
      logic [31:0] value;
      bit error;
      @(negedge vif.clk);
      vif.cw_valid = 0;
      vif.rst_n = 0;
      lost_items = board.expected.size();
      board.reset_flush();
      loads.delete();
      repeat (3) @(negedge vif.clk);
      vif.rst_n = 1;
      vif.cfg_req = 1;
      vif.cfg_write = 0;
      vif.cfg_addr = 20'h010;
      do @(posedge vif.clk); while (!vif.cfg_ack);
      value = vif.cfg_rdata;
      error = vif.cfg_error;
      @(negedge vif.clk);
      vif.cfg_req = 0;
      board.check(!error && value == 0, $sformatf("CODEWORDS %0d right after reset", value));
      board.check(vif.init_done, "decoder not ready in the first cycles after reset");
    endtask

    // A forced codeword is written with the layers it finished, so that the
    // scorer can run the fixed-point model to the same point.
    task automatic sink();
      byte unsigned data[$];
      int index;
      forever begin
        @(posedge vif.clk);
        // the words of a rest token follow each other while ready is high
        if (board.rest_sent > 0 && vif.out_ready && !vif.out_valid) rest_bubbles++;
        if (vif.out_valid && vif.out_ready) begin
          if (vif.out_sop) data.delete();
          for (int b = 0; b < vif.out_bytes; b++) data.push_back(vif.out_data[8*b+:8]);
          last_progress = cycle;
          if (vif.out_eop) begin
            items_out++;
            index = board.take(vif.out_tag, vif.out_result, data);
            if (index >= 0) begin
              board.check(loads.size() != 0, $sformatf("codeword %0d left without a load", index));
              if (loads.size() != 0) begin
                dec_load load = loads.pop_front();
                if (vif.out_result[RES_FORCED]) $fdisplay(board.fd, "F %0d %0d", index, load.layers);
              end
            end
            last_out = cycle;
          end
        end
      end
    endtask

    task automatic backpressure();
      forever begin
        @(negedge vif.clk);
        vif.out_ready = ($urandom_range(99) < ready_pct) &&
            (driven >= (stall_items < 0 ? items.size() : stall_items)) &&
            (!hold || items_out < hold_allowed);
      end
    endtask

    task automatic count_cycles();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.cw_valid) last_progress = cycle;
        if (cycle - last_progress > watchdog)
          $fatal(1, "watchdog: no decoder progress for %0d cycles", watchdog);
      end
    endtask

    task automatic cfg_read(input logic [19:0] addr, output logic [31:0] data, output bit error);
      @(negedge vif.clk);
      vif.cfg_req   = 1;
      vif.cfg_write = 0;
      vif.cfg_addr  = addr;
      do @(posedge vif.clk); while (!vif.cfg_ack);
      data  = vif.cfg_rdata;
      error = vif.cfg_error;
      @(negedge vif.clk);
      vif.cfg_req = 0;
    endtask

    task automatic check_registers();
      logic [31:0] value;
      bit error;
      cfg_read(20'h010, value, error);
      board.check(!error && value == board.codewords, $sformatf(
                  "CODEWORDS %0d, counted %0d", value, board.codewords));
      cfg_read(20'h014, value, error);
      board.check(value == 32'(board.corrected), $sformatf(
                  "CORRECTED %0d, counted %0d", value, board.corrected));
      cfg_read(20'h018, value, error);
      board.check(value == board.uncorrectable, $sformatf(
                  "UNCORRECTABLE %0d, counted %0d", value, board.uncorrectable));
      cfg_read(20'h01c, value, error);
      board.check(value == board.forced, $sformatf("FORCED %0d, counted %0d", value, board.forced));
      cfg_read(20'h020, value, error);
      board.check(value == board.lost, $sformatf("LOST %0d, counted %0d", value, board.lost));
      cfg_read(20'h024, value, error);
      board.check(value == board.dropped, $sformatf("DROPPED %0d, counted %0d", value, board.dropped
                  ));
      cfg_read(20'h028, value, error);
      board.check(value == 32'(board.iterations), $sformatf(
                  "ITERATIONS %0d, counted %0d", value, board.iterations));
      cfg_read(20'h0fc, value, error);
      board.check(error, "unmapped register answered without error");
      cfg_read(20'h000, value, error);
      board.check(!error && value[31:16] == 16'hdec0, $sformatf("ID %h", value));

      // counters are read-only, and CONTROL bit 0 clears them
      cfg_write(20'h010, 32'h1, error);
      board.check(error, "write to CODEWORDS answered without error");
      cfg_write(20'h008, 32'h1, error);
      board.check(!error, "write to CONTROL answered with an error");
      cfg_read(20'h010, value, error);
      board.check(value == 0, $sformatf("CODEWORDS %0d after the clear", value));
      cfg_read(20'h028, value, error);
      board.check(value == 0, $sformatf("ITERATIONS %0d after the clear", value));
    endtask

    // dropped items the stimulus names, in order
    function void check_runs();
      board.check(rest_bubbles == 0, $sformatf("%0d idle cycles inside rest tokens", rest_bubbles));
      if (runs_expected.size() == 0) return;
      board.check(board.runs_seen == runs_expected, $sformatf(
                  "dropped items (newest, oldest, codewords, burst tokens) %p, expected %p", board.runs_seen,
                  runs_expected));
    endfunction

    task automatic cfg_write(input logic [19:0] addr, input logic [31:0] data, output bit error);
      @(negedge vif.clk);
      vif.cfg_req   = 1;
      vif.cfg_write = 1;
      vif.cfg_addr  = addr;
      vif.cfg_wdata = data;
      do @(posedge vif.clk); while (!vif.cfg_ack);
      error = vif.cfg_error;
      @(negedge vif.clk);
      vif.cfg_req   = 0;
      vif.cfg_write = 0;
    endtask
  endclass

endpackage

module tb_dec;
  import tb_dec_pkg::*;

  parameter int DEC_P = 8;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  dec_if dif (.clk(clk));

  cw_dec #(
      .DEC_P(DEC_P)
  ) u_dut (
      .clk           (clk),
      .rst_n         (dif.rst_n),
      .cfg_hard      (dif.cfg_hard),
      .usa_cw_valid  (dif.cw_valid),
      .usa_cw_data   (dif.cw_data),
      .usa_cw_count  (dif.cw_count),
      .usa_cw_sop    (dif.cw_sop),
      .usa_cw_eop    (dif.cw_eop),
      .usa_cw_tag    (dif.cw_tag),
      .dec_out_valid (dif.out_valid),
      .dec_out_ready (dif.out_ready),
      .dec_out_data  (dif.out_data),
      .dec_out_bytes (dif.out_bytes),
      .dec_out_sop   (dif.out_sop),
      .dec_out_eop   (dif.out_eop),
      .dec_out_tag   (dif.out_tag),
      .dec_out_result(dif.out_result),
      .dec_cfg_req   (dif.cfg_req),
      .dec_cfg_write (dif.cfg_write),
      .dec_cfg_addr  (dif.cfg_addr),
      .dec_cfg_wdata (dif.cfg_wdata),
      .dec_cfg_ack   (dif.cfg_ack),
      .dec_cfg_rdata (dif.cfg_rdata),
      .dec_cfg_error (dif.cfg_error),
      .dec_init_done (dif.init_done)
  );

  initial begin
    dec_env env;
    string stim;
    string out;
    int rate;
    int hard;
    int ready;
    int reset_item;
    int stall_items;
    longint busy;
    longint layers;
    longint stalls;
    longint force_at;
    longint both_busy;
    longint both_layers;
    longint both_decoding;
    longint both_started;
    longint both_stalls;
    longint both_holding;
    bit holding;
    longint force_worst;

    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out)) $fatal(1, "no +out");
    if (!$value$plusargs("rate=%d", rate)) rate = 25;
    if (!$value$plusargs("hard=%d", hard)) hard = 1;
    if (!$value$plusargs("ready=%d", ready)) ready = 100;
    if (!$value$plusargs("reset_item=%d", reset_item)) reset_item = -1;
    if (!$value$plusargs("stall_items=%d", stall_items)) stall_items = 0;

    dif.rst_n = 0;
    dif.cfg_hard = hard[0];
    dif.cw_valid = 0;
    dif.cw_sop = 0;
    dif.cw_eop = 0;
    dif.cw_count = 0;
    dif.cw_data = '0;
    dif.cw_tag = '0;
    dif.out_ready = 0;
    dif.cfg_req = 0;
    dif.cfg_write = 0;
    dif.cfg_addr = '0;
    dif.cfg_wdata = '0;

    env = new(dif, out);
    env.rate_bits = rate * 1.0e9 / 360.0e6;
    env.ready_pct = ready;
    env.reset_item = reset_item;
    env.stall_items = stall_items;
    env.watchdog = 30000;
    env.first_in = -1;
    env.read_stim(stim);

    repeat (5) @(posedge clk);
    dif.rst_n = 1;
    wait (dif.init_done);
    busy = 0;
    layers = 0;
    stalls = 0;
    force_at = -1;
    force_worst = 0;
    both_busy = 0;
    both_layers = 0;
    both_decoding = 0;
    both_started = 0;
    both_stalls = 0;
    both_holding = 0;
    fork
      env.sink();
      env.backpressure();
      env.count_cycles();
      forever begin
        @(posedge clk);
        if (u_dut.u_core.core_layer_done)
          env.entry_load[u_dut.u_core.slot_entry[u_dut.u_core.w3_slot]].layers++;
        if (u_dut.load_start) begin
          automatic dec_load load = new();
          env.loads.push_back(load);
          env.entry_load[u_dut.out_alloc_entry] = load;
        end
        if (|u_dut.u_core.slot_active) busy++;
        if (u_dut.u_core.core_layer_done) layers++;
        if (u_dut.u_core.core_stall) stalls++;
        if (&u_dut.u_core.slot_active) begin
          both_busy++;
          if (u_dut.u_core.core_layer_done) both_layers++;
        end
        // both slots still decoding: groups issued and idle cycles, apart
        // from idle cycles in which a codeword that could start holds for its
        // stop decision
        if (&(u_dut.u_core.slot_runnable | u_dut.u_core.slot_waiting)) begin
          holding = 0;
          for (int x = 0; x < 2; x++) begin
            if (u_dut.u_core.stop_pending[x] && ((u_dut.u_core.slot_age[x] == 64 / DEC_P)
                || (u_dut.u_core.slot_age[x] == 64 / DEC_P + 2 && u_dut.u_core.in_step[x])))
              holding = 1;
          end
          if (u_dut.u_core.core_stall && holding) begin
            both_holding++;
          end else begin
            both_decoding++;
            if (u_dut.u_core.issue) both_started++;
            if (u_dut.u_core.core_stall) both_stalls++;
          end
        end
        // forced stop to the input slot it frees
        if (u_dut.u_in.in_force && force_at < 0) force_at = env.cycle;
        if (u_dut.u_in.load_last && force_at >= 0) begin
          if (env.cycle - force_at > force_worst) force_worst = env.cycle - force_at;
          force_at = -1;
        end
      end
    join_none
    env.drive();
    while (env.board.outputs + env.lost_items != env.items.size()) @(posedge clk);
    repeat (10) @(posedge clk);
    env.check_registers();
    env.check_runs();
    $display(
        "tb_dec: P=%0d, %0d items, %0d codewords, %0d dropped, %0d forced, %0d lost, %0d uncorrectable",
        DEC_P, env.board.outputs, env.board.codewords, env.board.dropped, env.board.forced,
        env.board.lost, env.board.uncorrectable);
    if (layers > 0)
      $display(
          "tb_dec: mean iterations %0.3f, engine busy %0d cycles, %0d layers, %0.1f cycles per iteration, %0d stall cycles, %0d cycles in all",
          real'(env.board.iterations) / (env.board.codewords > 0 ? env.board.codewords : 1),
          busy,
          layers,
          real'(busy) * 7.0 / real'(layers),
          stalls,
          env.cycle - env.first_in
      );
    $display("tb_dec: longest forced stop to a free input slot %0d cycles", force_worst);
    if (both_layers > 0)
      $display(
          "tb_dec: with both engine slots busy, %0d cycles, %0d layers, %0.1f cycles per iteration",
          both_busy,
          both_layers,
          real'(both_busy) * 7.0 / real'(both_layers)
      );
    if (both_started > 0)
      $display(
          "tb_dec: with both engine slots decoding, %0d cycles, %0d groups issued, %0.1f cycles per iteration, %0d stall cycles, %0d cycles held for a stop decision",
          both_decoding,
          both_started,
          real'(both_decoding) * (224.0 / DEC_P) / real'(both_started),
          both_stalls,
          both_holding
      );
    $fclose(env.board.fd);
    $display("%0d passed, %0d failed", env.board.passed, env.board.failed);
    if (env.board.failed != 0) $fatal(1, "tb_dec failed");
    $finish;
  end

endmodule
