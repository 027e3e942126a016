// Ranging testbench classes: messages, ONU agents and the reference model
package rng_env_pkg;

  localparam int UNITS_PER_FRAME = 78125;
  localparam int STATE_FREE = 0;
  localparam int STATE_DISCOVERED = 1;
  localparam int STATE_RANGING = 2;
  localparam int STATE_OPERATION = 3;
  localparam int STATE_LOST = 4;
  localparam int STATE_DISABLED = 5;
  localparam bit [7:0] MSG_PARAMS = 8'h40;
  localparam bit [7:0] MSG_ASSIGN = 8'h41;
  localparam bit [7:0] MSG_EQD = 8'h42;
  localparam bit [7:0] MSG_DEACTIVATE = 8'h43;
  localparam bit [7:0] MSG_DISABLE = 8'h44;
  localparam int EV_SENT = 0;
  localparam int EV_ACKED = 1;
  localparam int EV_FAILED = 2;
  localparam int EV_REFUSED = 3;
  localparam int DELAYS_MAX = 16;

  // register values the model works with
  class rng_settings;
    bit enable = 0;
    bit discovery = 0;
    int quiet_period = 16;
    int quiet_units = 156250;
    int threshold1 = 8;
    int threshold2 = 48;
    int hold = 8;
    int range_timeout = 8;
    int range_retries = 3;
    int range_delay = 3;
    int lob_count = 4;
    int quiet_rate_mode = 0;
    int teqd = 1;
  endclass

  // one ranging message, payload bytes 4 to 15
  class rng_message;
    bit [7:0] onu;
    bit [7:0] kind;
    bit [7:0] bytes[12];

    function new(bit [7:0] onu = 0, bit [7:0] kind = 0);
      this.onu  = onu;
      this.kind = kind;
      foreach (bytes[i]) bytes[i] = 0;
    endfunction

    function void put(int first, int count, longint unsigned value);
      for (int i = 0; i < count; i++) bytes[first+i] = value >> (8 * (count - 1 - i));
    endfunction

    function bit [95:0] payload();
      bit [95:0] p;
      foreach (bytes[i]) p[8*i+:8] = bytes[i];
      return p;
    endfunction

    function string image();
      return $sformatf("onu %02x type %02x payload %024x", onu, kind, payload());
    endfunction
  endclass

  function automatic int bits_per_unit(bit rate);
    return rate ? 40 : 16;
  endfunction

  // transaction-level model of activation, written from the specification
  class rng_model;
    rng_settings settings;
    int onu_count;
    int state[256];
    longint unsigned serial[256];
    longint eqd[256];
    int acc[256];
    int miss[256];
    bit rate[256];
    bit hold[256];
    int stamp[256];
    bit alarm[256];
    bit aged[256];
    int discovered[$];
    // responses waiting in the unit: the one being handed over and four queued
    int pending_seq[$];
    int pending_position[$];
    longint unsigned pending_serial[$];
    longint unsigned pending_delay[$];
    bit pending_rate[$];
    int assigns;
    int frame_count;
    int sweep;
    // ranging context: 0 idle, 1 delay, 2 request, 3 wait
    int ctx;
    int ctx_onu;
    int ctx_timer;
    int ctx_retries;
    bit ctx_sent;
    bit ctx_acked;
    int ctx_last;
    int ctx_asked;
    bit ctx_held;
    int ctx_offset;
    bit ctx_resend;
    int ctx_stale;
    // delay messages out, and whether the engine plays them at once
    bit delay_out[256];
    // deactivates not yet sent: their IDs are not given out
    bit deact_out[256];
    bit auto_ack = 1;
    int auto_pending[$];
    // quiet windows
    bit quiet_req;
    bit quiet_rate;
    bit quiet_next;
    int quiet_wait;
    int quiet_count;
    bit ref_valid;
    int ref_frame;
    int ref_start;
    // acknowledged windows whose first sub-window has not been tapped
    int ack_frame[$];
    int ack_start[$];
    bit sub_valid[256];
    int sub_tag[256];
    int sub_rel[256];
    rng_message expected[$];
    int counters[string];

    function new(rng_settings settings, int onu_count);
      this.settings  = settings;
      this.onu_count = onu_count;
      reset();
    endfunction

    function void reset();
      foreach (state[i]) begin
        state[i] = STATE_FREE;
        alarm[i] = 0;
        aged[i] = 0;
        sub_valid[i] = 0;
        delay_out[i] = 0;
        deact_out[i] = 0;
      end
      ack_frame.delete();
      ack_start.delete();
      auto_pending.delete();
      ctx_stale = 0;
      discovered.delete();
      pending_seq.delete();
      pending_position.delete();
      pending_serial.delete();
      pending_delay.delete();
      pending_rate.delete();
      assigns = 0;
      expected.delete();
      frame_count = 0;
      sweep = 0;
      ctx = 0;
      quiet_req = 0;
      quiet_rate = 0;
      quiet_next = 0;
      quiet_wait = 0;
      quiet_count = 0;
      ref_valid = 0;
      counters.delete();
      foreach (names[i]) counters[names[i]] = 0;
    endfunction

    static string names[12] = '{
        "RESPONSES", "DROPPED", "RANGE_ERROR", "RANGED", "RANGE_RETRY", "RANGE_FAILED",
        "CORRECTIONS", "STOPPED", "LOSS_OF_BURST", "QUIET_WINDOWS", "EVENT_OVERFLOW", "KNOWN"};

    function int delays_out();
      delays_out = 0;
      foreach (delay_out[i]) if (delay_out[i]) delays_out++;
    endfunction

    // A delay message is out until the engine ends it; in auto mode the
    // engine sends and acknowledges it at once.
    function void hand_delay(int onu);
      send(onu, MSG_EQD, 0, 4, eqd[onu]);
      // the engine ends a delay still out before the one that replaces it
      if (delay_out[onu]) ctx_stale++;
      delay_out[onu] = 1;
      if (auto_ack) auto_pending.push_back(onu);
    endfunction

    function void request();
      ctx_resend = 0;
      ctx = 2;
      ctx_asked = frame_count & 255;
    endfunction

    function void start_delay(bit sent);
      ctx_resend = 0;
      ctx = 1;
      ctx_sent = sent;
      ctx_timer = settings.range_delay;
      if (!sent) ctx_acked = 0;
      if (sent && ctx_timer == 0) request();
    endfunction

    // first transmission of a delay
    function void engine_sent(int onu);
      if (ctx == 1 && ctx_onu == onu && !ctx_sent) start_delay(1);
    endfunction

    // the end of a delay message: acknowledged, failed or refused
    function void engine_end(int onu, int kind, int age);
      if (ctx_stale > 0 && ctx_onu == onu) begin
        ctx_stale--;
        return;
      end
      if (!delay_out[onu]) return;
      delay_out[onu] = 0;
      if (state[onu] == STATE_OPERATION) begin
        hold[onu] = 1;
        if (kind == EV_ACKED) begin
          stamp[onu] = (frame_count - age) & 255;
        end else begin
          stamp[onu] = frame_count & 255;
          hand_delay(onu);
        end
      end else if (state[onu] == STATE_RANGING && ctx != 0 && ctx_onu == onu) begin
        if (kind == EV_ACKED) begin
          ctx_acked = 1;
          ctx_last  = (frame_count - age) & 255;
        end else begin
          // sent again after RANGE_TIMEOUT
          ctx = 3;
          ctx_resend = 1;
          ctx_timer = settings.range_timeout;
          if (ctx_timer == 0) timeout();
        end
      end
      settle();
    endfunction

    // a ranging burst counts when its grant was asked for RANGE_DELAY
    // frames or more after the delay's last transmission
    function void judge(int o);
      int onu = ctx_onu;
      int after = (ctx_asked - ctx_last) & 255;
      if (ctx_acked && (after >= 128 || after < settings.range_delay)) begin
        if (ctx_retries >= settings.range_retries) begin
          fail_ranging();
        end else begin
          start_delay(1);
          ctx_retries++;
          counters["RANGE_RETRY"]++;
        end
      end else if (o <= settings.threshold1 && o >= -settings.threshold1) begin
        state[onu] = STATE_OPERATION;
        acc[onu] = 0;
        miss[onu] = 0;
        hold[onu] = 0;
        counters["RANGED"]++;
        ctx = 0;
      end else if (eqd[onu] - o < 0 || ctx_retries >= settings.range_retries) begin
        fail_ranging();
      end else begin
        eqd[onu] -= o;
        hand_delay(onu);
        ctx_retries++;
        counters["RANGE_RETRY"]++;
        start_delay(0);
        ctx_held = 1;
        ctx_offset = o;
      end
    endfunction

    function void send(bit [7:0] onu, bit [7:0] kind, int first = 0, int count = 0,
                       longint unsigned value = 0, int extra_at = -1, bit [7:0] extra = 0);
      rng_message m = new(onu, kind);
      if (count > 0) m.put(first, count, value);
      if (extra_at >= 0) m.bytes[extra_at] = extra;
      expected.push_back(m);
      if (kind == MSG_DEACTIVATE) deact_out[onu] = 1;
    endfunction

    function bit active(int onu);
      return !settings.enable || state[onu] == STATE_OPERATION;
    endfunction

    function bit down(int onu);
      return settings.enable && (state[onu] == STATE_LOST || state[onu] == STATE_DISABLED);
    endfunction

    function bit lob_alarm();
      foreach (alarm[i]) if (i < onu_count && alarm[i]) return 1;
      return 0;
    endfunction

    function void stop(int onu);
      state[onu] = STATE_LOST;
      aged[onu]  = 0;
      send(onu, MSG_DEACTIVATE);
    endfunction

    function void fail_ranging();
      ctx_held = 0;
      send(ctx_onu, MSG_DEACTIVATE);
      state[ctx_onu] = STATE_FREE;
      counters["RANGE_FAILED"]++;
      ctx = 0;
    endfunction

    // delay message for the next discovered ONU, once no older delay of
    // that ONU is out
    function void settle();
      while (auto_pending.size() != 0) begin
        int onu = auto_pending.pop_front();
        engine_sent(onu);
        if (!delay_out[onu]) continue;
        delay_out[onu] = 0;
        if (state[onu] == STATE_OPERATION) begin
          hold[onu] = 1;
          stamp[onu] = frame_count & 255;
        end else if (state[onu] == STATE_RANGING && ctx != 0 && ctx_onu == onu) begin
          ctx_acked = 1;
          ctx_last  = frame_count & 255;
        end
      end
      while (settings.enable && ctx == 0 && discovered.size() > 0) begin
        int onu = discovered[0];
        if (delay_out[onu] || delays_out() >= DELAYS_MAX) break;
        void'(discovered.pop_front());
        if (state[onu] != STATE_DISCOVERED) continue;
        state[onu] = STATE_RANGING;
        ctx_onu = onu;
        ctx_retries = 0;
        ctx_held = 0;
        hand_delay(onu);
        start_delay(0);
        settle();
      end
    endfunction

    // the first transmission of a deactivate, or its end without one
    function void deact_end(int onu);
      deact_out[onu] = 0;
    endfunction

    // allocator side: a window becomes the reference with its first
    // sub-window, not at its acknowledgment
    function void quiet_ack(int frame, int start);
      if (quiet_req) counters["QUIET_WINDOWS"]++;
      quiet_req = 0;
      if (ack_frame.size() < 8) begin
        ack_frame.push_back(frame & 16'hffff);
        ack_start.push_back(start);
      end
    endfunction

    function void tap_quiet(int seq, int frame, int start);
      int frames;
      if (ack_frame.size() > 0 && ack_frame[0] == (frame & 16'hffff) && ack_start[0] == start) begin
        ref_valid = 1;
        ref_frame = ack_frame.pop_front();
        ref_start = ack_start.pop_front();
      end
      frames = (frame - ref_frame) & 16'hffff;
      sub_valid[seq&255] = ref_valid && frames <= 3;
      sub_tag[seq&255] = (seq >> 8) & 255;
      sub_rel[seq&255] = frames * UNITS_PER_FRAME + start - ref_start;
    endfunction

    function void range_ack();
      if (ctx == 4) begin
        ctx = 0;
        settle();
        return;
      end
      ctx = 3;
      ctx_timer = settings.range_timeout;
      if (ctx_timer == 0) timeout();
      settle();
    endfunction

    function void timeout();
      if (ctx_retries < settings.range_retries && ctx_resend) begin
        ctx_retries++;
        counters["RANGE_RETRY"]++;
        hand_delay(ctx_onu);
        start_delay(0);
      end else if (ctx_retries < settings.range_retries) begin
        ctx_retries++;
        counters["RANGE_RETRY"]++;
        request();
      end else begin
        fail_ranging();
      end
    endfunction

    // deframer side
    function void discovery(int seq, int position, longint unsigned sn, longint unsigned delay, bit r);
      if (!settings.enable) return;
      if (pending_seq.size() >= 5) begin
        counters["DROPPED"]++;
        return;
      end
      pending_seq.push_back(seq);
      pending_position.push_back(position);
      pending_serial.push_back(sn);
      pending_delay.push_back(delay);
      pending_rate.push_back(r);
      drain();
    endfunction

    // Responses are taken in order. At most two assign messages go out per
    // frame, so a response that would be given an ID waits for the next one.
    function void drain(bit first_only = 0);
      while (pending_seq.size() > 0) begin
        int seq = pending_seq[0];
        longint arrival, rtt, target;
        bit r = pending_rate[0];
        int b = bits_per_unit(r);
        if (!sub_valid[seq&255] || sub_tag[seq&255] != ((seq >> 8) & 255)) begin
          counters["DROPPED"]++;
        end else begin
          arrival = longint'(sub_rel[seq&255]) * b + pending_position[0];
          rtt = arrival - longint'(pending_delay[0]);
          target = longint'(settings.teqd) * UNITS_PER_FRAME * b;
          if (rtt < 0 || rtt > target) begin
            counters["RANGE_ERROR"]++;
          end else begin
            if (!settings.enable || assigns >= 2) return;
            take(pending_serial[0], target - rtt, r);
          end
        end
        void'(pending_seq.pop_front());
        void'(pending_position.pop_front());
        void'(pending_serial.pop_front());
        void'(pending_delay.pop_front());
        void'(pending_rate.pop_front());
        if (first_only) return;
      end
    endfunction

    function void take(longint unsigned sn, longint eqd_bits, bit r);
      // an ONU already known is never given a second ID
      for (int onu = 0; onu < onu_count; onu++) begin
        if (state[onu] != STATE_FREE && serial[onu] == sn) begin
          counters["KNOWN"]++;
          case (state[onu])
            STATE_DISCOVERED, STATE_RANGING: begin
              send(8'hff, MSG_ASSIGN, 0, 8, sn, 8, onu);
              assigns++;
            end
            STATE_OPERATION: begin
              state[onu] = STATE_LOST;
              aged[onu]  = 0;
              send(onu, MSG_DEACTIVATE);
            end
            STATE_DISABLED: begin
              send(8'hff, MSG_DISABLE, 0, 8, sn, 8, 1);
              assigns++;
            end
            default: ;
          endcase
          return;
        end
      end
      for (int onu = 0; onu < onu_count; onu++) begin
        if (state[onu] == STATE_FREE && !deact_out[onu]) begin
          if (discovered.size() >= 8) break;
          state[onu] = STATE_DISCOVERED;
          serial[onu] = sn;
          eqd[onu] = eqd_bits;
          rate[onu] = r;
          acc[onu] = 0;
          miss[onu] = 0;
          hold[onu] = 0;
          stamp[onu] = 0;
          discovered.push_back(onu);
          assigns++;
          send(8'hff, MSG_ASSIGN, 0, 8, sn, 8, onu);
          counters["RESPONSES"]++;
          settle();
          return;
        end
      end
      counters["DROPPED"]++;
    endfunction

    // aligner side
    function void offset(int onu, int o);
      if (!settings.enable) return;
      if (state[onu] == STATE_OPERATION) begin
        miss[onu] = 0;
        // inside the hold an offset is only checked alone against the second threshold
        if (delay_out[onu] || hold[onu] && ((frame_count - stamp[onu]) & 255) < settings.hold) begin
          int e = o >>> 3;
          if (e > settings.threshold2 || e < -settings.threshold2) begin
            stop(onu);
            counters["STOPPED"]++;
          end
          return;
        end
        hold[onu] = 0;
        begin
          int a = acc[onu] - (acc[onu] >>> 3) + o;
          int e = a >>> 3;
          bit over1 = e > settings.threshold1 || e < -settings.threshold1;
          bit over2 = e > settings.threshold2 || e < -settings.threshold2;
          if (over2 || (over1 && eqd[onu] - e < 0)) begin
            stop(onu);
            counters["STOPPED"]++;
          end else if (over1 && delays_out() < DELAYS_MAX - 1) begin
            eqd[onu] -= e;
            acc[onu] = 0;
            hold[onu] = 1;
            stamp[onu] = frame_count & 255;
            hand_delay(onu);
            counters["CORRECTIONS"]++;
          end else begin
            acc[onu] = a;
          end
        end
      end else if (state[onu] == STATE_RANGING && ctx == 3 && ctx_onu == onu) begin
        // after a correction and without an acknowledgment, an offset nearer
        // the last correction's offset than zero came under the older delay
        int moved = o - ctx_offset;
        bit old_delay = ctx_held && !ctx_acked &&
            (moved < 0 ? -moved : moved) <= (o < 0 ? -o : o);
        if (!old_delay) judge(o);
      end
      settle();
    endfunction

    function void missing(int onu);
      if (!settings.enable || state[onu] != STATE_OPERATION) return;
      if (miss[onu] < 15) miss[onu]++;
      if (miss[onu] >= (settings.lob_count == 0 ? 1 : settings.lob_count)) begin
        alarm[onu] = 1;
        stop(onu);
        counters["LOSS_OF_BURST"]++;
      end
    endfunction

    // register commands
    function void command(int onu, int op);
      if (!settings.enable) return;
      if (op == 1 && state[onu] != STATE_FREE && state[onu] != STATE_DISABLED) begin
        if (ctx != 0 && ctx_onu == onu && ctx != 2) ctx = 0;
        if (ctx == 2 && ctx_onu == onu) ctx = 4;
        state[onu] = STATE_DISABLED;
        alarm[onu] = 0;
        send(8'hff, MSG_DISABLE, 0, 8, serial[onu], 8, 1);
        // a refused disable must not leave the ONU its ID
        if (!deact_out[onu]) send(onu, MSG_DEACTIVATE);
      end else if (op == 2 && state[onu] == STATE_DISABLED) begin
        state[onu] = STATE_FREE;
        send(8'hff, MSG_DISABLE, 0, 8, serial[onu], 8, 0);
      end
      settle();
    endfunction

    // a frame sync: context timers, sweep, quiet window
    function void tick();
      bit ctx_idle;
      assigns = 0;
      if (!settings.enable) begin
        frame_count++;
        quiet_count = 0;
        quiet_wait = 0;
        return;
      end
      frame_count++;
      // A response held for the budget is handed over before the timers act,
      // and a context it starts counts from the next frame sync.
      ctx_idle = (ctx == 0);
      drain(1);
      if (!ctx_idle && ctx == 1 && ctx_sent) begin
        if (ctx_timer > 0) ctx_timer--;
        if (ctx_timer == 0) request();
      end else if (!ctx_idle && ctx == 3) begin
        if (ctx_timer > 0) ctx_timer--;
        if (ctx_timer == 0) timeout();
      end
      settle();
      drain();
      if (state[sweep] == STATE_LOST) begin
        if (aged[sweep]) begin
          state[sweep] = STATE_FREE;
          alarm[sweep] = 0;
          aged[sweep] = 0;
        end else begin
          aged[sweep] = 1;
        end
      end
      sweep = (sweep + 1) % onu_count;
      if (settings.discovery) begin
        if (quiet_wait > 0) begin
          quiet_wait--;
          if (quiet_wait == 0) begin
            // QUIET_RATE: 0 every window at 10 Gb/s, 1 at 25 Gb/s, 2 or 3 alternating
            quiet_req = 1;
            quiet_rate = settings.quiet_rate_mode >= 2 ? quiet_next : settings.quiet_rate_mode[0];
            quiet_next = settings.quiet_rate_mode >= 2 && !quiet_next;
          end
        end
        if (quiet_count == 0) begin
          quiet_count = (settings.quiet_period < 8 ? 8 : settings.quiet_period) - 1;
          if (!quiet_req && quiet_wait == 0) begin
            send(8'hff, MSG_PARAMS, 0, 1, settings.teqd);
            quiet_wait = 3;
          end
        end else begin
          quiet_count--;
        end
      end else begin
        quiet_count = 0;
        quiet_wait = 0;
      end
    endfunction
  endclass

endpackage
