// Transaction-level OLT model and scoreboard: frames per port ID, both ways

class cw_scoreboard;
  int unsigned passed;
  int unsigned failed;
  int idle_watcher;

  // downstream model
  cw_eth_frame ds_expected[int][$];
  longint unsigned ds_backlog_bytes[int];
  longint unsigned ds_total_backlog;
  longint unsigned ds_threshold_bytes = 20'hfffff;
  longint unsigned ds_port_threshold[int];
  bit idle_check = 1;
  int unsigned ds_length_errors[int];
  int unsigned ds_lost[int];
  longint unsigned ds_buffer_cells = 8192;
  longint unsigned ds_cells_used;
  longint unsigned idle_margin_cycles = 2 * CW_FRAME_CYCLES;
  int unsigned ds_accepted_frames;
  int unsigned ds_length_drops;
  int unsigned ds_predicted_drops;
  int unsigned ds_threshold_drops_seen;
  int unsigned ds_delivered;
  int unsigned ds_idle_violations;
  longint unsigned ds_frame_payload[$];
  longint unsigned ds_frame_idle[$];
  int ds_frame_map[$];

  // upstream model
  cw_eth_frame us_expected[int][$];
  int unsigned us_sent_frames;
  int unsigned us_delivered;
  int unsigned us_errored;
  int unsigned us_lost;
  int unsigned us_in_flight;
  int unsigned us_doomed_errored;
  int unsigned us_port_sent[int];
  int unsigned us_port_good[int];
  int unsigned us_port_errored[int];
  bit us_all_at_risk;
  bit us_early_close;
  int unsigned us_closed_early;

  function void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 30) $error("scoreboard: %s", text);
    end
  endfunction

  function void reset();
    ds_expected.delete();
    ds_backlog_bytes.delete();
    ds_total_backlog = 0;
    ds_cells_used = 0;
    us_expected.delete();
  endfunction

  // A frame taken from the fabric is expected on the line unless its length
  // is out of range, or its queue is over threshold, which is counted.
  function void ds_accepted(cw_eth_frame frame, longint unsigned cycle);
    int length = frame.data.size();
    frame.sent_cycle = cycle;
    frame.length = length;
    if (length < CW_FRAME_MIN_BYTES || length > CW_FRAME_MAX_BYTES) begin
      ds_length_drops++;
      ds_length_errors[frame.port]++;
      return;
    end
    if (!ds_backlog_bytes.exists(frame.port)) ds_backlog_bytes[frame.port] = 0;
    // The block decides at the first beat, against a reserve of one maximum
    // frame, and its byte count may miss five frames not yet linked. The
    // model sees the last beat, so it allows for both.
    if (ds_backlog_bytes[frame.port] + 5 * CW_FRAME_MAX_BYTES >= threshold(
            frame.port
        ) || ds_cells_used + 3 * cells(
            CW_FRAME_MAX_BYTES
        ) >= ds_buffer_cells) begin
      frame.at_risk = 1;
      ds_predicted_drops++;
    end
    ds_backlog_bytes[frame.port] += length;
    ds_total_backlog += length;
    ds_cells_used += cells(length);
    ds_expected[frame.port].push_back(frame);
    ds_accepted_frames++;
  endfunction

  function longint unsigned threshold(int port);
    return ds_port_threshold.exists(port) ? ds_port_threshold[port] : ds_threshold_bytes;
  endfunction

  static function int cells(int bytes);
    return (bytes + 63) / 64;
  endfunction

  function void ds_take(cw_eth_frame frame);
    ds_backlog_bytes[frame.port] -= frame.data.size();
    ds_total_backlog -= frame.data.size();
    ds_cells_used -= cells(frame.data.size());
  endfunction

  function void ds_received(cw_eth_frame frame, longint unsigned cycle);
    if (!ds_expected.exists(frame.port) || ds_expected[frame.port].size() == 0) begin
      check(0, $sformatf(
            "downstream frame on port %0d (length %0d) that the fabric never sent",
            frame.port,
            frame.data.size()
            ));
      return;
    end
    while (ds_expected[frame.port].size() > 1 && ds_expected[frame.port][0].at_risk
           && !ds_expected[frame.port][0].same(
        frame
    )) begin
      ds_take(ds_expected[frame.port].pop_front());
      ds_threshold_drops_seen++;
      ds_lost[frame.port]++;
    end
    begin
      cw_eth_frame head = ds_expected[frame.port].pop_front();
      ds_take(head);
      check(head.same(frame), $sformatf(
            "downstream port %0d: got length %0d, expected %s",
            frame.port,
            frame.data.size(),
            head.describe()
            ));
      ds_delivered++;
    end
  endfunction

  // Idle filler is allowed only when no queue holds a frame. The builder runs
  // ahead of the line, so only frames accepted two frames before count.
  function void ds_idle(longint unsigned frame_number, int offset, int length,
                        longint unsigned cycle);
    if (!idle_check) return;
    foreach (ds_expected[port]) begin
      if (ds_expected[port].size() != 0 && !ds_expected[port][0].at_risk
          && ds_expected[port][0].sent_cycle + idle_margin_cycles < cycle) begin
        ds_idle_violations++;
        check(0, $sformatf(
              "idle filler in frame %0d while port %0d has held a frame since cycle %0d",
              frame_number,
              port,
              ds_expected[port][0].sent_cycle
              ));
        return;
      end
    end
  endfunction

  function void ds_frame_done(longint unsigned frame_number, longint unsigned payload,
                              longint unsigned idle, int map_count, longint unsigned cycle);
    ds_frame_map.push_back(map_count);
    ds_frame_payload.push_back(payload);
    ds_frame_idle.push_back(idle);
  endfunction

  // upstream: a frame is expected once its last fragment is on the line
  function void us_sent(cw_eth_frame frame);
    if (us_all_at_risk) frame.at_risk = 1;
    us_expected[frame.port].push_back(frame);
    us_sent_frames++;
    us_port_sent[frame.port]++;
  endfunction

  function void us_received(cw_eth_frame frame, longint unsigned cycle);
    cw_eth_frame head;
    // The age sweep may close a frame, errored, while its ONU is still sending it
    if (us_early_close && frame.errored
        && (!us_expected.exists(frame.port) || us_expected[frame.port].size() == 0)) begin
      us_closed_early++;
      us_errored++;
      us_port_errored[frame.port]++;
      return;
    end
    if (!us_expected.exists(frame.port) || us_expected[frame.port].size() == 0) begin
      check(
          0, $sformatf(
          "upstream frame on port %0d (length %0d) that no ONU sent", frame.port, frame.data.size()
          ));
      return;
    end
    if (frame.errored) begin
      head = us_expected[frame.port].pop_front();
      us_errored++;
      us_port_errored[frame.port]++;
      if (head.doomed) us_doomed_errored++;
      check(head.at_risk, $sformatf(
            "upstream port %0d: errored flag on %s, which lost nothing", frame.port, head.describe()
            ));
      return;
    end
    while (us_expected[frame.port].size() > 1 && us_expected[frame.port][0].at_risk
           && !us_expected[frame.port][0].same(
        frame
    )) begin
      void'(us_expected[frame.port].pop_front());
      us_lost++;
    end
    head = us_expected[frame.port].pop_front();
    us_delivered++;
    us_port_good[frame.port]++;
    check(!head.doomed, $sformatf(
          "upstream %s left without the errored flag, though part of it sat in an uncorrectable codeword",
          head.describe()
          ));
    check(head.same(frame), $sformatf(
          "upstream port %0d: got length %0d, expected %s",
          frame.port,
          frame.data.size(),
          head.describe()
          ));
  endfunction

  // Whatever is still expected after the drain was lost, except what the
  // line has not yet carried to the block
  function void final_check(longint unsigned until_cycle);
    foreach (ds_expected[port, i]) begin
      if (ds_expected[port][i].at_risk) begin
        ds_threshold_drops_seen++;
        ds_lost[port]++;
      end else check(0, $sformatf("downstream %s never arrived", ds_expected[port][i].describe()));
    end
    foreach (us_expected[port, i]) begin
      if (us_expected[port][i].at_risk) us_lost++;
      else if (us_expected[port][i].due_cycle > until_cycle) us_in_flight++;
      else check(0, $sformatf("upstream %s never arrived", us_expected[port][i].describe()));
    end
  endfunction

  function void report();
    $display(
        "downstream: %0d accepted, %0d delivered, %0d length drops, %0d possible threshold drops, %0d missing at risk",
        ds_accepted_frames, ds_delivered, ds_length_drops, ds_predicted_drops,
        ds_threshold_drops_seen);
    $display("upstream: %0d sent, %0d delivered, %0d errored, %0d lost, %0d still on the line",
             us_sent_frames, us_delivered, us_errored, us_lost, us_in_flight);
  endfunction
endclass
