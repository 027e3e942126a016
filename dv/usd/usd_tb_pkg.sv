// Upstream deframer testbench: burst generator, reference receiver, scoreboard
package usd_tb_pkg;

  // codeword status in a test plan
  localparam int CW_GOOD = 0;
  localparam int CW_UNCORRECTABLE = 1;
  localparam int CW_DROPPED = 2;

  // items of the decoded stream, and arrivals at the decoder
  localparam int ITEM_CODEWORD = 0;
  localparam int ITEM_BURST_TOKEN = 1;
  localparam int ITEM_REST = 2;
  localparam int ITEM_DROPPED = 3;
  localparam int ITEM_DISCOVERY = 4;

  localparam int INFO_BYTES = 1824;
  localparam int CW_LANES = 228;
  localparam int ALL_LANES = 1 << 20;
  localparam int PARITY_BYTES = 336;
  localparam int FRAME_MAX = 9600;

  // CRC-13 of the 51 field bits, g(x) = x^13 + x^4 + x^3 + x + 1
  function automatic logic [63:0] make_struct(input logic [50:0] fields);
    logic [12:0] crc;
    logic feedback;
    crc = '0;
    for (int i = 50; i >= 0; i--) begin
      feedback = crc[12] ^ fields[i];
      crc = {crc[11:0], 1'b0} ^ (feedback ? 13'h001b : 13'h0000);
    end
    return {fields, crc};
  endfunction

  // HEC check as the receiver does it: 0 clean, 1 one bit corrected, 2 bad
  function automatic int hec_class(input logic [63:0] word);
    logic [12:0] syndrome;
    logic [12:0] single;
    logic feedback;
    syndrome = '0;
    for (int i = 63; i >= 0; i--) begin
      feedback = syndrome[12];
      syndrome = {syndrome[11:0], word[i]} ^ (feedback ? 13'h001b : 13'h0000);
    end
    if (syndrome == 0) return 0;
    for (int p = 0; p < 64; p++) begin
      logic [63:0] one = 64'd1 << p;
      single = '0;
      for (int i = 63; i >= 0; i--) begin
        feedback = single[12];
        single = {single[11:0], one[i]} ^ (feedback ? 13'h001b : 13'h0000);
      end
      if (single == syndrome) return 1;
    end
    return 2;
  endfunction

  class usd_item;
    bit idle;
    int port;
    bit first;
    bit last;
    int key;
    int len;
    byte payload[$];
    int header_lane;
  endclass

  class usd_alloc;
    int id;
    int size;
    int report;
    int header_lane;
    usd_item items[$];
  endclass

  class usd_burst;
    int seq;
    int onu;
    // the ONU that the burst header names, when it is not the record's
    int header_onu = -1;
    bit msg;
    byte msg_bytes[48];
    int ack;
    bit ack_valid;
    bit pending;
    usd_alloc allocs[$];
    bit missing;
    // the aligner closed the window at codeword cut_at: inside it (its words
    // come uncorrectable) or at its start, and a rest token stands for the
    // codewords after that
    int cut_at = -1;
    bit cut_inside;
    int cw_status[$];
    int flips[int];
    byte info[$];
    int info_size;
    int pad;
    // lanes lost by the model's reading of the decoded stream, [lo, hi)
    int lost_lo[$];
    int lost_hi[$];

    function void lose(int from, int to);
      lost_lo.push_back(from);
      lost_hi.push_back(to);
    endfunction

    function bit names_other_onu();
      return header_onu >= 0 && header_onu != onu;
    endfunction

    function int codewords();
      return (info_size + INFO_BYTES - 1) / INFO_BYTES;
    endfunction

    function bit lane_bad(int lane);
      logic [63:0] word;
      for (int i = 0; i < 8; i++) word[63-8*i-:8] = info[lane*8+i];
      return hec_class(word) == 2;
    endfunction

    function int lane_status(int lane);
      int index = lane * 8 / INFO_BYTES;
      foreach (lost_lo[i]) if (lane >= lost_lo[i] && lane < lost_hi[i]) return CW_DROPPED;
      if (index < cw_status.size() && cw_status[index] == CW_UNCORRECTABLE) return CW_UNCORRECTABLE;
      return CW_GOOD;
    endfunction

    function void put_struct(logic [63:0] value);
      for (int i = 7; i >= 0; i--) info.push_back(value[8*i+:8]);
    endfunction

    // serialize the burst and place the planned bit errors
    function void build();
      logic [50:0] fields;
      info.delete();
      lost_lo.delete();
      lost_hi.delete();
      fields = '0;
      fields[50:43] = names_other_onu() ? header_onu : onu;
      fields[42:35] = ack;
      fields[34] = ack_valid;
      fields[33] = pending;
      put_struct(make_struct(fields));
      if (msg) foreach (msg_bytes[i]) info.push_back(msg_bytes[i]);
      foreach (allocs[a]) begin
        allocs[a].header_lane = info.size() / 8;
        fields = '0;
        fields[50:39] = allocs[a].id;
        fields[38:15] = allocs[a].report;
        put_struct(make_struct(fields));
        foreach (allocs[a].items[k]) begin
          usd_item item = allocs[a].items[k];
          item.header_lane = info.size() / 8;
          fields = '0;
          fields[50:37] = item.len;
          fields[36:25] = item.port;
          fields[24] = item.first;
          fields[23] = item.last;
          fields[22:21] = item.key;
          fields[20] = item.idle;
          put_struct(make_struct(fields));
          for (int i = 0; i < item.len; i++) info.push_back(item.idle ? 8'h00 : item.payload[i]);
          while (info.size() % 8 != 0) info.push_back(8'h00);
        end
      end
      info_size = info.size();
      pad = (5 - ((info_size + PARITY_BYTES * codewords()) % 5)) % 5;
      repeat (pad) info.push_back(8'h00);
      while (cw_status.size() < codewords()) cw_status.push_back(CW_GOOD);
      // one flip is always corrected; for two, take the first pair of bits
      // that the HEC reports as bad rather than miscorrecting
      foreach (flips[lane]) begin
        if (flips[lane] == 1) info[lane*8+3] ^= 8'h10;
        else begin
          for (int second = 1; second < 64; second++) begin
            info[lane*8] ^= 8'h01;
            info[lane*8+second/8] ^= 8'(1 << (second % 8));
            if (lane_bad(lane)) break;
            info[lane*8] ^= 8'h01;
            info[lane*8+second/8] ^= 8'(1 << (second % 8));
          end
        end
      end
    endfunction
  endclass

  // one arrival at the decoder: a codeword, a burst or rest token, or a
  // discovery codeword of a quiet window
  class usd_arrival;
    usd_burst b;
    int kind;
    int seq;
    int index;
    int count;
    logic [55:0] tag;
  endclass

  // random traffic with fragmentation at allocation ends
  class usd_gen;
    int onu;
    int next_seq;
    int open_port[int];
    byte open_rest[int][$];
    bit open_first[int];
    int max_frame;
    int idle_percent;

    function new(int onu_id, int first_seq);
      onu = onu_id;
      next_seq = first_seq;
      max_frame = 1500;
      idle_percent = 0;
    endfunction

    function int port_of(int alloc_id, int which);
      return (alloc_id * 2 + which) % 4096;
    endfunction

    function void new_frame(int alloc_id, int port, int length);
      open_port[alloc_id] = port;
      open_rest[alloc_id].delete();
      for (int i = 0; i < length; i++) open_rest[alloc_id].push_back(8'($urandom));
      open_first[alloc_id] = 1'b1;
    endfunction

    // fill an allocation of `size` words
    function usd_alloc fill(int alloc_id, int size);
      usd_alloc alloc = new();
      int room = size * 8;
      alloc.id = alloc_id;
      alloc.size = size;
      alloc.report = $urandom_range(0, 24'hffffff);
      while (room >= 16) begin
        usd_item item = new();
        int take;
        if (!open_port.exists(alloc_id)) begin
          if ($urandom_range(0, 99) < idle_percent) break;
          new_frame(alloc_id, port_of(alloc_id, $urandom_range(0, 1)), $urandom_range(64, max_frame));
        end
        item.port = open_port[alloc_id];
        item.first = open_first[alloc_id];
        item.key = 0;
        take = open_rest[alloc_id].size();
        if (take + 8 > room) take = room - 8;
        if (take < open_rest[alloc_id].size()) take -= take % 8;
        item.len = take;
        repeat (take) item.payload.push_back(open_rest[alloc_id].pop_front());
        item.last = (open_rest[alloc_id].size() == 0);
        open_first[alloc_id] = 1'b0;
        if (item.last) open_port.delete(alloc_id);
        room -= 8 + ((take + 7) / 8) * 8;
        alloc.items.push_back(item);
      end
      if (room >= 8) begin
        usd_item item = new();
        item.idle = 1'b1;
        item.len = room - 8;
        alloc.items.push_back(item);
      end
      return alloc;
    endfunction

    function usd_burst burst(int alloc_ids[$], int sizes[$], bit with_msg);
      usd_burst b = new();
      b.seq = next_seq;
      next_seq = (next_seq + 1) % 65536;
      b.onu = onu;
      b.msg = with_msg;
      foreach (b.msg_bytes[i]) b.msg_bytes[i] = 8'($urandom);
      b.msg_bytes[0] = 8'(onu);
      b.ack = $urandom_range(0, 255);
      b.ack_valid = $urandom_range(0, 1);
      b.pending = $urandom_range(0, 1);
      foreach (alloc_ids[i]) b.allocs.push_back(fill(alloc_ids[i], sizes[i]));
      return b;
    endfunction
  endclass

  class usd_frame;
    int port;
    bit errored;
    byte data[$];
  endclass

  // receiver model written from the interface specification
  class usd_ref;
    int loss[int];
    longint skipped[int];
    bit open[int];
    bit errored[int];
    int snap[int];
    int snap_alloc[int];
    byte buffer[int][$];
    usd_frame expected[int][$];
    int count_ok[int];
    int count_errored[int];
    int count_discarded[int];
    int reports[$];
    int report_allocs[$];
    int report_seqs[$];
    logic [23:0] bh_events[$];
    byte messages[$][$];
    int message_onus[$];
    int ports_seen[int];
    int allocs_seen[int];
    // the walk over the decoded stream
    usd_burst waiting[$];
    usd_burst walked;
    int position;
    int bursts_matched;
    int bh_bad;
    int msg_sent;
    int msg_discarded;
    int unmatched;
    int discovered;
    int plan_errors;
    // frame syncs seen, and the count at each open frame's first fragment
    int syncs;
    int open_sync[int];

    // a frame that closes with no payload is counted as discarded, not sent
    function void emit(int port, bit is_errored);
      usd_frame frame = new();
      open[port] = 1'b0;
      if (buffer[port].size() == 0) begin
        count_discarded[port]++;
        return;
      end
      frame.port = port;
      frame.errored = is_errored;
      frame.data = buffer[port];
      expected[port].push_back(frame);
      if (is_errored) count_errored[port]++;
      else count_ok[port]++;
    endfunction

    function void touch_port(int port);
      if (!ports_seen.exists(port)) begin
        ports_seen[port] = 1;
        open[port] = 0;
        count_ok[port] = 0;
        count_errored[port] = 0;
        count_discarded[port] = 0;
      end
    endfunction

    function void touch_alloc(int id);
      if (!allocs_seen.exists(id)) begin
        allocs_seen[id] = 1;
        loss[id] = 0;
        skipped[id] = 0;
      end
    endfunction

    // fragment header; returns whether its payload is kept
    function bit header(usd_item item, bit bad, int loss_now, int alloc_id);
      touch_port(item.port);
      if (item.first) begin
        if (open[item.port]) emit(item.port, 1'b1);
        open[item.port] = 1'b1;
        open_sync[item.port] = syncs;
        errored[item.port] = bad;
        snap[item.port] = loss_now;
        snap_alloc[item.port] = alloc_id;
        buffer[item.port].delete();
        return 1'b1;
      end
      if (open[item.port] && buffer[item.port].size() + item.len > FRAME_MAX) begin
        emit(item.port, 1'b1);
        count_discarded[item.port]++;
        return 1'b0;
      end
      if (open[item.port]) begin
        if (bad) errored[item.port] = 1'b1;
        return 1'b1;
      end
      count_discarded[item.port]++;
      return 1'b0;
    endfunction

    function void finish(usd_item item, int loss_now, int alloc_id);
      if (item.last && open[item.port]) begin
        bit is_errored = errored[item.port] || loss_now != snap[item.port] ||
            alloc_id != snap_alloc[item.port];
        if (buffer[item.port].size() == 0) begin
          count_discarded[item.port]++;
          open[item.port] = 1'b0;
        end else emit(item.port, is_errored);
      end
    endfunction

    // Decoded stream, read as the specification's Decoded stream and Missing
    // codewords sections describe. A burst is handed to burst() once the walk
    // has left it, with the lanes it lost marked.
    function void records(usd_burst b);
      waiting.push_back(b);
    endfunction

    function bit older(int first, int second);
      int distance = (second - first) & 16'hffff;
      return distance != 0 && distance < 32768;
    endfunction

    function void end_walk();
      if (walked == null) return;
      walked.lose(position, ALL_LANES);
      burst(walked);
      walked = null;
    endfunction

    // records older than seq: their bursts never came or were dropped whole
    function void skip_before(int seq);
      while (waiting.size() > 0 && older(waiting[0].seq, seq)) begin
        usd_burst b = waiting.pop_front();
        b.lose(0, ALL_LANES);
        burst(b);
      end
    endfunction

    function bit enter(int seq);
      if (waiting.size() == 0 || waiting[0].seq != seq) return 1'b0;
      walked = waiting.pop_front();
      position = 0;
      return 1'b1;
    endfunction

    // one item: for a dropped item seq is S, oldest F and count n
    function void item(int kind, int seq, bit last, int info_len, bit ok, int oldest = 0,
                       int count = 0, int tokens = 0);
      int lanes = (info_len + 7) / 8;
      if (kind == ITEM_DISCOVERY) begin
        unmatched++;
        if (ok) discovered++;
        return;
      end
      if (kind == ITEM_DROPPED) begin
        // the run's burst tokens are missing bursts all the same
        bursts_matched += tokens;
        bh_bad += tokens;
        if (walked != null && walked.seq == seq) begin
          if (oldest != seq) plan_errors++;
          walked.lose(position, position + count * CW_LANES);
          position += count * CW_LANES;
          if (last) end_walk();
          return;
        end
        if (walked != null && walked.seq != oldest) plan_errors++;
        end_walk();
        skip_before(seq);
        if (enter(seq)) begin
          walked.lose(0, count * CW_LANES);
          position = count * CW_LANES;
          if (last) end_walk();
        end
        return;
      end
      if (walked != null && walked.seq != seq) end_walk();
      if (walked == null) begin
        skip_before(seq);
        if (!enter(seq)) begin
          unmatched++;
          return;
        end
        bursts_matched++;
        if (kind != ITEM_CODEWORD || !ok || walked.lane_bad(0) || walked.names_other_onu()) bh_bad++;
      end
      if (kind == ITEM_BURST_TOKEN) walked.lose(position, ALL_LANES);
      else if (kind == ITEM_REST) walked.lose(position, position + lanes);
      position += lanes;
      if (last) end_walk();
    endfunction

    function void burst(usd_burst b);
      int lane;
      bit header_good;
      foreach (b.allocs[a]) touch_alloc(b.allocs[a].id);

      // burst header and message
      header_good = b.lane_status(0) == CW_GOOD && !b.lane_bad(0) && !b.names_other_onu();
      if (header_good) bh_events.push_back({8'(b.onu), 8'(b.ack), b.ack_valid, b.pending, 6'd0});
      if (b.msg && b.lane_status(1) == CW_UNCORRECTABLE) msg_discarded++;
      else if (b.msg && b.lane_status(1) == CW_GOOD && b.msg_bytes[1] != 0) begin
        if (header_good) begin
          byte message[$];
          foreach (b.msg_bytes[i]) message.push_back(b.msg_bytes[i]);
          messages.push_back(message);
          message_onus.push_back(b.onu);
          msg_sent++;
        end else msg_discarded++;
      end

      foreach (b.allocs[a]) begin
        usd_alloc alloc = b.allocs[a];
        int loss_now = loss[alloc.id];
        int end_lane = alloc.header_lane + 1 + alloc.size;
        bit lost = 1'b0;
        bit hit = 1'b0;
        lane = alloc.header_lane;
        if (b.lane_status(lane) == CW_DROPPED || b.lane_bad(lane)) begin
          lost = 1'b1;
        end else if (b.lane_status(lane) == CW_UNCORRECTABLE) begin
          hit = 1'b1;
        end else begin
          reports.push_back(alloc.report);
          report_allocs.push_back(alloc.id);
          report_seqs.push_back(b.seq);
        end
        lane++;
        foreach (alloc.items[k]) begin
          usd_item item = alloc.items[k];
          int lanes = (item.len + 7) / 8;
          bit keep;
          // a header is refused when its padded item does not fit the rest of
          // the allocation, or a fragment is over 9,600 bytes, or a fragment
          // other than the last is not a whole number of lanes
          bit refused = lanes >= end_lane - lane ||
              (!item.idle && (item.len > FRAME_MAX || (!item.last && item.len % 8 != 0)));
          if (lost) break;
          if (b.lane_status(lane) == CW_DROPPED || b.lane_bad(lane) || refused) begin
            lost = 1'b1;
            break;
          end
          if (b.lane_status(lane) == CW_UNCORRECTABLE) hit = 1'b1;
          if (item.idle) begin
            for (int i = 1; i <= lanes; i++) begin
              if (b.lane_status(lane + i) == CW_DROPPED) begin
                lost = 1'b1;
                lane = lane + i;
                break;
              end
              if (b.lane_status(lane + i) == CW_UNCORRECTABLE) hit = 1'b1;
            end
            if (lost) break;
            lane += 1 + lanes;
            continue;
          end
          keep = header(item, b.lane_status(lane) == CW_UNCORRECTABLE, loss_now, alloc.id);
          lane++;
          for (int i = 0; i < lanes; i++) begin
            if (b.lane_status(lane) == CW_DROPPED) begin
              lost = 1'b1;
              break;
            end
            if (b.lane_status(lane) == CW_UNCORRECTABLE) begin
              hit = 1'b1;
              if (keep && open[item.port]) errored[item.port] = 1'b1;
            end
            if (keep && open[item.port]) begin
              for (int j = 0; j < 8; j++) begin
                if (i * 8 + j < item.len) buffer[item.port].push_back(item.payload[i*8+j]);
              end
            end
            lane++;
          end
          if (lost) begin
            // the fragment was cut: its frame is errored and, if last, closed
            if (keep && open[item.port]) begin
              errored[item.port] = 1'b1;
              if (item.last) emit(item.port, 1'b1);
            end
            break;
          end
          if (keep) finish(item, loss_now, alloc.id);
        end
        if (lost) begin
          skipped[alloc.id] += (end_lane - lane) * 8;
          hit = 1'b1;
        end
        if (hit) loss[alloc.id]++;
      end
    endfunction

    function int pending(int port);
      if (!expected.exists(port)) return 0;
      return expected[port].size();
    endfunction

    function usd_frame pop(int port);
      return expected[port].pop_front();
    endfunction

    function usd_frame peek(int port);
      usd_frame frame = expected[port].pop_front();
      expected[port].push_front(frame);
      return frame;
    endfunction

    // the sweep closes every frame still open
    function void flush();
      foreach (open[port]) if (open[port]) emit(port, 1'b1);
    endfunction

    function void frame_sync();
      syncs++;
    endfunction

    // A sweep round with an age limit of `limit` frames. The frames that have
    // seen more than `limit` syncs since their first fragment have been open
    // longer than the limit and leave errored.
    function void age_sweep(int limit);
      if (limit == 0) return;
      foreach (open[port]) if (open[port] && syncs - open_sync[port] > limit) emit(port, 1'b1);
    endfunction
  endclass

  // compares what the deframer sends with the model, in order
  class usd_scoreboard;
    usd_ref model;
    bit allow_drops;
    int drops_seen;
    int passed;
    int failed;

    function void check(bit condition, string what);
      if (condition) passed++;
      else begin
        failed++;
        $error("%s", what);
      end
    endfunction

    // a whole fabric frame; with drops allowed, good frames missing ahead
    // of it are taken as dropped
    function void frame(int port, bit is_errored, byte data[$]);
      usd_frame expected;
      if (model.pending(port) == 0) begin
        check(0, $sformatf("unexpected frame on port %0d, %0d bytes", port, data.size()));
        return;
      end
      expected = model.peek(port);
      if (allow_drops && !is_errored) begin
        while (model.pending(port) > 1 && (expected.errored || expected.data != data)) begin
          void'(model.pop(port));
          drops_seen++;
          expected = model.peek(port);
        end
      end
      void'(model.pop(port));
      check(expected.errored == is_errored, $sformatf(
            "port %0d: errored %0d, expected %0d", port, is_errored, expected.errored));
      if (!is_errored && !expected.errored)
        check(expected.data == data, $sformatf(
              "port %0d: %0d bytes differ from the %0d expected", port, data.size(),
              expected.data.size()));
    endfunction

    function void report(int alloc_id, int words, int report_seq);
      if (model.reports.size() == 0) begin
        check(0, "unexpected report");
        return;
      end
      check(alloc_id == model.report_allocs[0] && words == model.reports[0] &&
            report_seq == model.report_seqs[0], $sformatf(
            "report %0d:%h of burst %0d, expected %0d:%h of burst %0d", alloc_id, words, report_seq,
            model.report_allocs[0], model.reports[0], model.report_seqs[0]));
      void'(model.reports.pop_front());
      void'(model.report_allocs.pop_front());
      void'(model.report_seqs.pop_front());
    endfunction

    function void header(logic [23:0] fields);
      if (model.bh_events.size() == 0) begin
        check(0, "unexpected burst-header event");
        return;
      end
      check(fields == model.bh_events[0], "burst-header event differs");
      void'(model.bh_events.pop_front());
    endfunction

    function void message(byte data[$], int onu);
      if (model.messages.size() == 0) begin
        check(0, "unexpected message");
        return;
      end
      check(data == model.messages[0] && onu == model.message_onus[0], "message differs");
      void'(model.messages.pop_front());
      void'(model.message_onus.pop_front());
    endfunction

    // everything the model expects has arrived
    function void finish(string name);
      foreach (model.ports_seen[port])
        if (!allow_drops)
          check(model.pending(port) == 0, $sformatf(
                "%s: port %0d still expects %0d frames", name, port, model.pending(port)));
      check(model.reports.size() == 0, $sformatf("%s: %0d reports missing", name,
                                                  model.reports.size()));
      check(model.bh_events.size() == 0, $sformatf("%s: burst-header events missing", name));
      check(model.messages.size() == 0, $sformatf("%s: messages missing", name));
    endfunction
  endclass

endpackage
