// Message engine testbench
module tb_msg #(
    parameter int ONU_COUNT = 16
);
  import msg_tb_pkg::*;

  localparam int FRAME = 600;
  localparam int RTT = 2;
  localparam int WATCHDOG = 3000000;

  localparam logic [19:0] REG_TIMEOUT = 20'h00;
  localparam logic [19:0] REG_RETRY_LIMIT = 20'h04;
  localparam logic [19:0] REG_QUEUE_DEPTH = 20'h08;
  localparam logic [19:0] REG_ONU_RESET = 20'h0c;
  localparam logic [19:0] REG_REFUSED = 20'h10;
  localparam logic [19:0] REG_FAILED = 20'h14;
  localparam logic [19:0] REG_UP_DROPPED = 20'h18;
  localparam logic [19:0] REG_CPU_BAD = 20'h1c;
  localparam logic [19:0] REG_SENT = 20'h20;
  localparam logic [19:0] REG_ACKED = 20'h24;
  localparam logic [19:0] REG_UP_SENT = 20'h28;
  localparam logic [19:0] REG_FREE_SLOTS = 20'h2c;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FATAL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // DUT ports
  logic s_cpu_tvalid = 1'b0;
  logic s_cpu_tready;
  logic [63:0] s_cpu_tdata = '0;
  logic s_cpu_tlast = 1'b0;
  logic m_cpu_tvalid;
  logic m_cpu_tready = 1'b0;
  logic [63:0] m_cpu_tdata;
  logic m_cpu_tlast;
  logic engine_ds_valid;
  logic engine_ds_ready;
  logic [255:0] engine_ds_data;
  logic [7:0] engine_ds_count;
  logic msg_ds_taken;
  logic msg_ds_valid;
  logic msg_ds_ready = 1'b0;
  logic [255:0] msg_ds_data;
  logic [7:0] msg_ds_count;
  logic dsf_sync = 1'b0;
  logic [50:0] dsf_sync_frame = '0;
  logic usd_bh_valid = 1'b0;
  logic [7:0] usd_bh_onu = '0;
  logic [7:0] usd_bh_ack = '0;
  logic usd_bh_ack_valid = 1'b0;
  logic usd_msg_valid = 1'b0;
  logic usd_msg_ready;
  logic [63:0] usd_msg_data = '0;
  logic [7:0] usd_msg_onu = '0;
  logic usd_msg_last = 1'b0;
  logic usd_disc_valid = 1'b0;
  logic [15:0] usd_disc_seq = '0;
  logic [23:0] usd_disc_position = '0;
  logic [63:0] usd_disc_serial = '0;
  logic [31:0] usd_disc_delay = '0;
  logic usd_disc_rate = 1'b0;
  logic msg_rng_valid;
  logic [7:0] msg_rng_onu;
  logic [1:0] msg_rng_event;
  logic msg_rng_kind;
  logic [3:0] msg_rng_age;
  logic rng_msg_valid = 1'b0;
  logic rng_msg_ready;
  logic [7:0] rng_msg_onu = '0;
  logic [7:0] rng_msg_type = '0;
  logic [95:0] rng_msg_payload = '0;
  logic msg_cfg_req = 1'b0;
  logic msg_cfg_write = 1'b0;
  logic [19:0] msg_cfg_addr = '0;
  logic [31:0] msg_cfg_wdata = '0;
  logic msg_cfg_ack;
  logic [31:0] msg_cfg_rdata;
  logic msg_cfg_error;
  logic msg_init_done;

  cw_msg #(
      .ONU_COUNT(ONU_COUNT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cpu_tvalid     (s_cpu_tvalid),
      .s_cpu_tready     (s_cpu_tready),
      .s_cpu_tdata      (s_cpu_tdata),
      .s_cpu_tlast      (s_cpu_tlast),
      .m_cpu_tvalid     (m_cpu_tvalid),
      .m_cpu_tready     (m_cpu_tready),
      .m_cpu_tdata      (m_cpu_tdata),
      .m_cpu_tlast      (m_cpu_tlast),
      .msg_ds_valid     (engine_ds_valid),
      .msg_ds_ready     (engine_ds_ready),
      .msg_ds_data      (engine_ds_data),
      .msg_ds_count     (engine_ds_count),
      .msg_ds_taken     (msg_ds_taken),
      .dsf_sync         (dsf_sync),
      .dsf_sync_frame   (dsf_sync_frame),
      .usd_bh_valid     (usd_bh_valid),
      .usd_bh_onu       (usd_bh_onu),
      .usd_bh_ack       (usd_bh_ack),
      .usd_bh_ack_valid (usd_bh_ack_valid),
      .usd_msg_valid    (usd_msg_valid),
      .usd_msg_ready    (usd_msg_ready),
      .usd_msg_data     (usd_msg_data),
      .usd_msg_onu      (usd_msg_onu),
      .usd_msg_last     (usd_msg_last),
      .usd_disc_valid   (usd_disc_valid),
      .usd_disc_seq     (usd_disc_seq),
      .usd_disc_position(usd_disc_position),
      .usd_disc_serial  (usd_disc_serial),
      .usd_disc_delay   (usd_disc_delay),
      .usd_disc_rate    (usd_disc_rate),
      .rng_msg_valid    (rng_msg_valid),
      .rng_msg_ready    (rng_msg_ready),
      .rng_msg_onu      (rng_msg_onu),
      .rng_msg_type     (rng_msg_type),
      .rng_msg_payload  (rng_msg_payload),
      .msg_rng_valid    (msg_rng_valid),
      .msg_rng_onu      (msg_rng_onu),
      .msg_rng_event    (msg_rng_event),
      .msg_rng_kind     (msg_rng_kind),
      .msg_rng_age      (msg_rng_age),
      .msg_cfg_req      (msg_cfg_req),
      .msg_cfg_write    (msg_cfg_write),
      .msg_cfg_addr     (msg_cfg_addr),
      .msg_cfg_wdata    (msg_cfg_wdata),
      .msg_cfg_ack      (msg_cfg_ack),
      .msg_cfg_rdata    (msg_cfg_rdata),
      .msg_cfg_error    (msg_cfg_error),
      .msg_init_done    (msg_init_done)
  );

  // Skid buffer and count to the framer, built as the top builds them, so
  // one message can wait between the engine and the framer.
  logic engine_in_second;
  logic framer_in_second;
  logic [1:0] skid_messages;
  logic [1:0] skid_messages_next;
  logic engine_end;
  logic framer_end;

  cw_skid #(
      .WIDTH(256)
  ) u_ds_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (engine_ds_valid),
      .skid_in_ready (engine_ds_ready),
      .skid_in_data  (engine_ds_data),
      .skid_out_valid(msg_ds_valid),
      .skid_out_ready(msg_ds_ready),
      .skid_out_data (msg_ds_data)
  );

  assign engine_end = engine_ds_valid && engine_ds_ready && engine_in_second;
  assign framer_end = msg_ds_valid && msg_ds_ready && framer_in_second;
  assign skid_messages_next = skid_messages + 2'(engine_end) - 2'(framer_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_in_second <= 1'b0;
      framer_in_second <= 1'b0;
      skid_messages <= '0;
      msg_ds_count <= '0;
      msg_ds_taken <= 1'b0;
    end else begin
      if (engine_ds_valid && engine_ds_ready) engine_in_second <= !engine_in_second;
      if (msg_ds_valid && msg_ds_ready) framer_in_second <= !framer_in_second;
      skid_messages <= skid_messages_next;
      msg_ds_count <= engine_ds_count - 8'(engine_end) + 8'(skid_messages_next);
      msg_ds_taken <= framer_end;
    end
  end

  // environment state
  msg_item items[int];
  msg_onu onus[ONU_COUNT];
  int next_id;
  int frame_no;
  int timeout_frames;
  int retry_limit;
  int errors;
  bit bursting[ONU_COUNT];
  int burst_period[ONU_COUNT];
  bit mute_down[ONU_COUNT];
  bit mute_up[ONU_COUNT];
  int loss_down_pct;
  int loss_up_pct;
  int m_ready_pct;
  int framer_gap_pct;
  bit restart_due[ONU_COUNT];
  int expect_seq[ONU_COUNT];
  int flight_id[ONU_COUNT];
  bit flight_acked[ONU_COUNT];
  int seq_owner[ONU_COUNT][256];
  int refused_seen[ONU_COUNT + 1];
  int sent_count;
  int bad_count;
  int acked_count;
  int failed_count;
  int last_delivered[ONU_COUNT];
  int line_position;
  msg_transfer events[$];
  msg_transfer uplinks[$];
  msg_transfer discoveries[$];
  // events to ranging per ONU and event, for delays and for deactivates
  int rng_events[ONU_COUNT][4];
  int deactivate_events[ONU_COUNT][4];
  bit sync_off;
  // unicast messages that followed another unicast on the line
  bit pair_watch;
  bit last_unicast;
  int unicast_pairs;
  int bcast_on_line;
  // frame of each ONU's latest delay first-transmission event
  int delay_sent_frame[ONU_COUNT];
  // The broadcast filler is stopped through module variables, because a
  // forked process under Verilator keeps its own copy of a task's locals.
  bit flooding;
  bit flood_done;

  typedef struct {
    int frame;
    int onu;
    bit valid;
    byte unsigned ack;
  } header_t;
  header_t headers[$];
  // messages named by each frame's header
  int header_count[int];

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR: %s (cycle %0d)", what, cycle);
    end
  endtask

  // frame syncs
  initial begin
    forever begin
      repeat (FRAME - 1) @(posedge clk);
      if (rst_n && !sync_off) begin
        dsf_sync <= 1'b1;
        dsf_sync_frame <= 51'(frame_no);
        @(posedge clk);
        dsf_sync <= 1'b0;
        frame_no++;
      end else begin
        @(posedge clk);
      end
    end
  end

  // framer: samples the count after each sync and takes exactly that many
  // Handshakes are sampled at the falling edge, where every signal has
  // settled, so the testbench reads the same values in every simulator.
  initial begin
    logic [255:0] first;
    logic [255:0] beat;
    bit taken;
    int count;
    forever begin
      @(posedge clk);
      if (dsf_sync && rst_n) begin
        automatic int frame = frame_no;
        repeat (3) @(posedge clk);
        count = msg_ds_count;
        header_count[frame] = count;
        check(count <= 16, $sformatf("frame %0d header names %0d messages", frame, count));
        for (int m = 0; m < count; m++) begin
          for (int b = 0; b < 2; b++) begin
            msg_ds_ready <= ($urandom_range(0, 99) >= framer_gap_pct);
            do begin
              @(negedge clk);
              taken = msg_ds_valid && msg_ds_ready;
              beat = msg_ds_data;
              @(posedge clk);
              if (!taken) msg_ds_ready <= ($urandom_range(0, 99) >= framer_gap_pct);
            end while (!taken && rst_n);
            if (!rst_n) break;
            if (b == 0) first = beat;
            else take_downstream(first, beat, frame);
          end
        end
        msg_ds_ready <= 1'b0;
      end
    end
  end

  // one downstream message on the line
  task automatic take_downstream(input logic [255:0] beat0, input logic [255:0] beat1,
                                 input int frame);
    byte unsigned b[48];
    int onu;
    int seq;
    bit restart_flag;
    int id;
    msg_item item;
    take_t result;
    for (int i = 0; i < 32; i++) b[i] = beat0[8*i+:8];
    for (int i = 0; i < 16; i++) b[32+i] = beat1[8*i+:8];
    check(beat1[255:128] == '0, "second beat not zero past byte 15");
    onu = b[0];
    seq = b[2];
    restart_flag = b[3][0];
    check(b[3][7:2] == 0, "unused flag bits set");
    id = {b[7], b[6], b[5], b[4]};
    if (!items.exists(id)) begin
      check(1'b0, $sformatf("message with unknown id %0d", id));
      return;
    end
    item = items[id];
    line_position++;
    if (pair_watch && !item.bcast && last_unicast) unicast_pairs++;
    last_unicast = !item.bcast;
    if (item.bcast) bcast_on_line++;
    if (item.transmissions == 0) item.line_position = line_position;
    for (int i = 4; i < 48; i++) begin
      if (b[i] != item.bytes[i]) begin
        check(1'b0, $sformatf("id %0d byte %0d is %0h, expected %0h", id, i, b[i], item.bytes[i]));
        break;
      end
    end
    check(b[1] == item.bytes[1], "message type changed");
    check(b[3][1] == item.bcast, $sformatf("id %0d broadcast flag %0d", id, b[3][1]));
    if (item.bcast) begin
      check(onu == 8'hff && seq == 0 && b[3] == 8'h02, "broadcast header fields");
      check(item.transmissions == 0, "broadcast sent twice");
      item.transmissions++;
      item.delivered = 1'b1;
      return;
    end
    check(onu == item.onu, $sformatf("id %0d sent to ONU %0d, queued for %0d", id, onu, item.onu));
    if (item.transmissions == 0) begin
      if (flight_id[onu] != 0) begin
        msg_item previous = items[flight_id[onu]];
        check(flight_acked[onu] || previous.transmissions == retry_limit + 1 || previous.fate != 0,
              $sformatf("ONU %0d: new message while id %0d is in flight", onu, flight_id[onu]));
      end
      check(seq == expect_seq[onu], $sformatf("ONU %0d: sequence %0d, expected %0d", onu, seq,
                                              expect_seq[onu]));
      check(restart_flag == restart_due[onu], $sformatf("ONU %0d: restart flag %0d, expected %0d",
                                                         onu, restart_flag, restart_due[onu]));
      expect_seq[onu] = (seq + 1) % 256;
      restart_due[onu] = 1'b0;
      item.seq = seq;
      item.restart_flag = restart_flag;
      seq_owner[onu][seq] = id;
      flight_id[onu] = id;
      flight_acked[onu] = 1'b0;
    end else begin
      check(seq == item.seq && restart_flag == item.restart_flag, "retransmission differs");
      check(frame - item.last_frame >= timeout_frames - 1,
            $sformatf("id %0d sent again after %0d frames", id, frame - item.last_frame));
      check(item.transmissions <= retry_limit, $sformatf("id %0d sent past the retry limit", id));
    end
    item.transmissions++;
    item.last_frame = frame;

    // the line, then the ONU
    if (mute_down[onu] || $urandom_range(0, 99) < loss_down_pct) return;
    result = onus[onu].take(8'(seq), restart_flag, id);
    check(result != TAKE_ERROR, $sformatf("ONU %0d meets unexpected sequence %0d", onu, seq));
    if (result == TAKE_DELIVERED) begin
      check(!item.delivered, $sformatf("id %0d delivered twice", id));
      // ranging delays and deactivates may pass CPU messages
      if (!item.ranging) begin
        check(id > last_delivered[onu], $sformatf("ONU %0d: id %0d delivered after id %0d", onu,
                                                  id, last_delivered[onu]));
        last_delivered[onu] = id;
      end
      item.delivered = 1'b1;
    end
  endtask

  // burst headers: the ONU's state at frame k arrives at frame k + RTT
  initial begin
    forever begin
      @(posedge clk);
      if (dsf_sync && rst_n) begin
        for (int n = 0; n < ONU_COUNT; n++) begin
          if (bursting[n] && frame_no % burst_period[n] == 0) begin
            header_t h;
            h.frame = frame_no + RTT;
            h.onu = n;
            h.valid = onus[n].synced;
            h.ack = onus[n].last;
            headers.push_back(h);
          end
        end
        repeat (20) @(posedge clk);
        while (headers.size() > 0 && headers[0].frame <= frame_no) begin
          automatic header_t h = headers.pop_front();
          if (!mute_up[h.onu] && $urandom_range(0, 99) >= loss_up_pct) begin
            usd_bh_valid <= 1'b1;
            usd_bh_onu <= 8'(h.onu);
            usd_bh_ack <= h.ack;
            usd_bh_ack_valid <= h.valid;
            if (h.valid && flight_id[h.onu] != 0 && items[flight_id[h.onu]].seq == h.ack) begin
              flight_acked[h.onu] = 1'b1;
            end
            @(posedge clk);
            usd_bh_valid <= 1'b0;
            repeat ($urandom_range(8, 30)) @(posedge clk);
          end
        end
      end
    end
  end

  // events to ranging: only for ranging's delays and deactivates
  always @(negedge clk) begin
    if (rst_n && msg_rng_valid) begin
      check(msg_rng_onu < ONU_COUNT, $sformatf("ranging event for ONU %0d", msg_rng_onu));
      check(msg_rng_event == 2'd1 || msg_rng_age == 0, "age on an event other than an acknowledgment");
      check(!(msg_rng_kind && msg_rng_event == 2'd1), "acknowledgment event for a deactivate");
      if (msg_rng_onu < ONU_COUNT && msg_rng_kind) deactivate_events[msg_rng_onu][msg_rng_event]++;
      else if (msg_rng_onu < ONU_COUNT) rng_events[msg_rng_onu][msg_rng_event]++;
      if (msg_rng_onu < ONU_COUNT && !msg_rng_kind && msg_rng_event == 2'd0)
        delay_sent_frame[msg_rng_onu] = frame_no;
    end
  end

  // transfers to the CPU
  initial begin
    msg_transfer t;
    int beat;
    beat = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        beat = 0;
      end else if (m_cpu_tvalid && m_cpu_tready) begin
        if (beat == 0) t = new();
        t.beats[beat] = m_cpu_tdata;
        beat++;
        if (m_cpu_tlast) begin
          check(beat == 7, "transfer to the CPU not seven beats");
          beat = 0;
          take_transfer(t);
        end
      end
      @(posedge clk);
      m_cpu_tready <= ($urandom_range(0, 99) < m_ready_pct);
    end
  end

  task automatic take_transfer(msg_transfer t);
    int onu;
    case (t.kind())
      8'h81: uplinks.push_back(t);
      8'h82: discoveries.push_back(t);
      8'h83, 8'h84, 8'h85: begin
        events.push_back(t);
        for (int i = 1; i < 7; i++) check(t.beats[i] == 0, "event data beat not zero");
        onu = t.onu();
        if (t.kind() == 8'h83) begin
          refused_seen[t.status()[4] ? ONU_COUNT : onu]++;
        end else if (t.kind() == 8'h84 && t.status()[2]) begin
          // given up before its first transmission: the oldest still queued
          int oldest = 0;
          check(t.seq() == 0 && t.status()[1], "unsent failure fields");
          foreach (items[id]) begin
            if (oldest == 0 && items[id].onu == onu && items[id].transmissions == 0 &&
                items[id].fate == 0)
              oldest = id;
          end
          check(oldest != 0, $sformatf("unsent failure for ONU %0d with nothing queued", onu));
          if (oldest != 0) begin
            items[oldest].fate = 8'h84;
            check(t.status()[0] == items[oldest].ranging, "event ranging bit");
            failed_count++;
          end
        end else if (onu >= ONU_COUNT || seq_owner[onu][t.seq()] == 0) begin
          check(1'b0, $sformatf("event %0h for ONU %0d sequence %0d never sent", t.kind(), onu,
                                t.seq()));
        end else begin
          msg_item item = items[seq_owner[onu][t.seq()]];
          check(item.fate == 0, $sformatf("second event for id %0d", item.id));
          item.fate = t.kind();
          check(t.status()[0] == item.ranging, "event ranging bit");
          if (flight_id[onu] == item.id) flight_id[onu] = 0;
          if (t.kind() == 8'h85) begin
            acked_count++;
            check(item.delivered, $sformatf("id %0d acknowledged but never delivered", item.id));
          end else begin
            failed_count++;
            if (!t.status()[1] && !t.status()[3]) begin
              check(item.transmissions == retry_limit + 1,
                    $sformatf("id %0d failed after %0d transmissions", item.id,
                              item.transmissions));
            end
          end
        end
      end
      default: check(1'b0, $sformatf("transfer of unknown type %0h", t.kind()));
    endcase
  endtask

  // CPU driver: mode 0 good, 1 short, 2 long, 3 tlast on header
  task automatic cpu_send(input int onu, input int mode = 0, input logic [7:0] kind = 8'h01,
                          input bit zero_type = 1'b0, input bit to_255 = 1'b0);
    msg_item item;
    int beats;
    bit taken;
    logic [63:0] data[$];
    item = new(next_id, onu);
    item.bcast = (onu == 8'hff) && !to_255;
    if (to_255) item.onu = 255;
    if (zero_type) item.bytes[1] = 0;
    next_id++;
    data.push_back({kind, 8'(onu), 15'd0, to_255, 32'd0});
    for (int k = 0; k < 6; k++) begin
      logic [63:0] w;
      for (int i = 0; i < 8; i++) w[8*i+:8] = item.bytes[8*k+i];
      data.push_back(w);
    end
    if (mode == 2) begin
      data.push_back(64'h1);
      data.push_back(64'h2);
    end
    beats = (mode == 1) ? 5 : (mode == 3) ? 1 : data.size();
    if (mode == 0 && kind == 8'h01 && !zero_type && (item.bcast || item.onu < ONU_COUNT)) begin
      items[item.id] = item;
      sent_count++;
    end else begin
      bad_count++;
    end
    for (int k = 0; k < beats; k++) begin
      while ($urandom_range(0, 3) == 0) begin
        s_cpu_tvalid <= 1'b0;
        @(posedge clk);
      end
      s_cpu_tvalid <= 1'b1;
      s_cpu_tdata <= data[k];
      s_cpu_tlast <= (k == beats - 1);
      do begin
        @(negedge clk);
        taken = s_cpu_tready;
        @(posedge clk);
      end while (!taken);
    end
    // one idle cycle, so that no two assignments to valid share a time step
    s_cpu_tvalid <= 1'b0;
    s_cpu_tlast <= 1'b0;
    @(posedge clk);
  endtask

  // ranging message
  task automatic rng_send(input int onu, input logic [7:0] kind, input logic [95:0] payload);
    msg_item item;
    bit taken;
    item = new(next_id, onu);
    next_id++;
    item.ranging = 1'b1;
    item.bcast = (onu == 8'hff) && kind != 8'h42 && kind != 8'h43;
    item.bytes[1] = kind;
    for (int i = 0; i < 12; i++) item.bytes[4+i] = payload[8*i+:8];
    {item.bytes[7], item.bytes[6], item.bytes[5], item.bytes[4]} = item.id;
    for (int i = 16; i < 48; i++) item.bytes[i] = 0;
    for (int i = 0; i < 12; i++) payload[8*i+:8] = item.bytes[4+i];
    items[item.id] = item;
    sent_count++;
    rng_msg_valid <= 1'b1;
    rng_msg_onu <= 8'(onu);
    rng_msg_type <= kind;
    rng_msg_payload <= payload;
    do begin
      @(negedge clk);
      taken = rng_msg_ready;
      @(posedge clk);
    end while (!taken);
    rng_msg_valid <= 1'b0;
    @(posedge clk);
  endtask

  // upstream message from the deframer
  task automatic up_send(input int onu, ref byte unsigned b[48]);
    for (int k = 0; k < 6; k++) begin
      usd_msg_valid <= 1'b1;
      usd_msg_onu <= 8'(onu);
      for (int i = 0; i < 8; i++) usd_msg_data[8*i+:8] <= b[8*k+i];
      usd_msg_last <= (k == 5);
      @(negedge clk);
      check(usd_msg_ready, "usd_msg_ready low");
      @(posedge clk);
    end
    usd_msg_valid <= 1'b0;
    usd_msg_last <= 1'b0;
    @(posedge clk);
  endtask

  task automatic cfg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles;
    bit got;
    msg_cfg_req <= 1'b1;
    msg_cfg_write <= write;
    msg_cfg_addr <= addr;
    msg_cfg_wdata <= wdata;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      got = msg_cfg_ack;
      rdata = msg_cfg_rdata;
      error = msg_cfg_error;
      @(posedge clk);
      wait_cycles++;
    end while (!got);
    check(wait_cycles <= 13, $sformatf("register access took %0d cycles", wait_cycles));
    msg_cfg_req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic cfg_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    cfg_access(1'b1, addr, data, rdata, error);
    check(!error, $sformatf("write to %0h answered with an error", addr));
  endtask

  task automatic cfg_read(input logic [19:0] addr, output logic [31:0] data);
    bit error;
    cfg_access(1'b0, addr, 32'd0, data, error);
    check(!error, $sformatf("read of %0h answered with an error", addr));
  endtask

  task automatic onu_reset(input int onu);
    cfg_write(REG_ONU_RESET, onu);
    restart_due[onu] = 1'b1;
    flight_id[onu] = 0;
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    s_cpu_tvalid <= 1'b0;
    rng_msg_valid <= 1'b0;
    usd_msg_valid <= 1'b0;
    usd_disc_valid <= 1'b0;
    repeat (5) @(posedge clk);
    items.delete();
    events.delete();
    uplinks.delete();
    discoveries.delete();
    headers.delete();
    header_count.delete();
    next_id = 1;
    frame_no = 0;
    line_position = 0;
    timeout_frames = 8;
    retry_limit = 3;
    errors = 0;
    loss_down_pct = 0;
    loss_up_pct = 0;
    m_ready_pct = 100;
    framer_gap_pct = 10;
    sent_count = 0;
    bad_count = 0;
    acked_count = 0;
    failed_count = 0;
    for (int n = 0; n < ONU_COUNT; n++) begin
      onus[n] = new();
      // a large build keeps the header stream to the ONUs its tests use
      bursting[n] = (ONU_COUNT <= 16) || (n < 8) || (n == ONU_COUNT - 1);
      burst_period[n] = 1;
      mute_down[n] = 1'b0;
      mute_up[n] = 1'b0;
      restart_due[n] = 1'b1;
      expect_seq[n] = 0;
      flight_id[n] = 0;
      flight_acked[n] = 1'b0;
      last_delivered[n] = 0;
      for (int s = 0; s < 256; s++) seq_owner[n][s] = 0;
      for (int k = 0; k < 4; k++) begin
        rng_events[n][k] = 0;
        deactivate_events[n][k] = 0;
      end
    end
    sync_off = 1'b0;
    pair_watch = 1'b0;
    last_unicast = 1'b0;
    unicast_pairs = 0;
    bcast_on_line = 0;
    foreach (delay_sent_frame[n]) delay_sent_frame[n] = -1;
    foreach (refused_seen[n]) refused_seen[n] = 0;
    rst_n <= 1'b1;
    @(negedge clk);
    check(!s_cpu_tready && !m_cpu_tvalid && !usd_msg_ready, "ports open in reset");
    while (!msg_init_done) @(negedge clk);
    check(s_cpu_tready && usd_msg_ready, "ports closed in the first ready cycle");
    @(posedge clk);
  endtask

  task automatic set_protocol(input int timeout, input int retries);
    cfg_write(REG_TIMEOUT, timeout);
    cfg_write(REG_RETRY_LIMIT, retries);
    timeout_frames = timeout;
    retry_limit = retries;
  endtask

  // wait until every message has its event, or fail after a bound
  task automatic wait_settled(input int max_frames);
    int start = frame_no;
    bit open;
    do begin
      int bcast_open = 0;
      repeat (FRAME) @(posedge clk);
      open = (unresolved() > 0);
      foreach (items[id]) begin
        if (items[id].bcast && !items[id].delivered) bcast_open++;
      end
      if (bcast_open > refused_seen[ONU_COUNT]) open = 1;
    end while (open && frame_no - start < max_frames);
    check(!open, "messages still open at the end of the wait");
    repeat (4 * FRAME) @(posedge clk);
  endtask

  // every message ends in one event, and the counters agree
  task automatic final_checks(input string name, input bit counters = 1'b1);
    int sent_per_onu[ONU_COUNT + 1];
    int ended_per_onu[ONU_COUNT + 1];
    logic [31:0] value;
    foreach (sent_per_onu[n]) begin
      sent_per_onu[n] = 0;
      ended_per_onu[n] = 0;
    end
    foreach (items[id]) begin
      int q = items[id].bcast ? ONU_COUNT : items[id].onu;
      sent_per_onu[q]++;
      if (items[id].fate != 0 || (q == ONU_COUNT && items[id].delivered)) ended_per_onu[q]++;
    end
    for (int n = 0; n <= ONU_COUNT; n++) begin
      check(sent_per_onu[n] == ended_per_onu[n] + refused_seen[n],
            $sformatf("ONU %0d: %0d messages, %0d ended, %0d refused", n, sent_per_onu[n],
                      ended_per_onu[n], refused_seen[n]));
    end
    for (int n = 0; n < ONU_COUNT; n++) begin
      check(onus[n].errors == 0, $sformatf("ONU %0d protocol errors", n));
    end
    // one sent event per delay put on the line, one end event per delay
    for (int n = 0; n < ONU_COUNT; n++) begin
      int sent = 0, acked = 0, failed = 0, total = 0;
      foreach (items[id]) begin
        if (!items[id].ranging || items[id].bytes[1] != 8'h42 || items[id].onu != n) continue;
        total++;
        if (items[id].transmissions > 0) sent++;
        if (items[id].fate == 8'h85) acked++;
        if (items[id].fate == 8'h84) failed++;
      end
      check(rng_events[n][0] == sent && rng_events[n][1] == acked && rng_events[n][2] == failed &&
            rng_events[n][1] + rng_events[n][2] + rng_events[n][3] == total, $sformatf(
            "ONU %0d ranging events sent %0d acked %0d failed %0d refused %0d for %0d delays (%0d sent, %0d acked, %0d failed)",
            n, rng_events[n][0], rng_events[n][1], rng_events[n][2], rng_events[n][3], total, sent,
            acked, failed));
    end
    // a deactivate gives its first transmission, or its end if never sent
    for (int n = 0; n < ONU_COUNT; n++) begin
      int sent = 0, unsent_failed = 0, total = 0;
      foreach (items[id]) begin
        if (!items[id].ranging || items[id].bytes[1] != 8'h43 || items[id].onu != n) continue;
        total++;
        if (items[id].transmissions > 0) sent++;
        else if (items[id].fate == 8'h84) unsent_failed++;
      end
      check(deactivate_events[n][0] == sent && deactivate_events[n][2] == unsent_failed &&
            deactivate_events[n][0] + deactivate_events[n][2] + deactivate_events[n][3] == total,
            $sformatf(
            "ONU %0d deactivate events sent %0d failed %0d refused %0d for %0d deactivates (%0d sent, %0d failed unsent)",
            n, deactivate_events[n][0], deactivate_events[n][2], deactivate_events[n][3], total,
            sent, unsent_failed));
    end
    if (counters) begin
      int refused_total = 0;
      foreach (refused_seen[n]) refused_total += refused_seen[n];
      cfg_read(REG_REFUSED, value);
      check(value == refused_total, $sformatf("REFUSED %0d, expected %0d", value, refused_total));
      cfg_read(REG_ACKED, value);
      check(value == acked_count, $sformatf("ACKED %0d, expected %0d", value, acked_count));
      cfg_read(REG_FAILED, value);
      check(value == failed_count, $sformatf("FAILED %0d, expected %0d", value, failed_count));
      cfg_read(REG_CPU_BAD, value);
      check(value == bad_count, $sformatf("CPU_BAD %0d, expected %0d", value, bad_count));
      cfg_read(REG_FREE_SLOTS, value);
      check(value + queued_left() == 256, $sformatf("FREE_SLOTS %0d with %0d queued", value,
                                                    queued_left()));
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  function automatic int queued_left();
    int left = 0;
    foreach (items[id]) begin
      if (!items[id].bcast && items[id].fate == 0 && items[id].transmissions == 0) left++;
    end
    for (int n = 0; n < ONU_COUNT; n++) left -= refused_seen[n];
    return left;
  endfunction

  // tests

  // A deactivate still queued for an ID that ranging assigns again is given
  // up with the other queued messages, so the new ONU never receives it.
  // Syncs are held off while the three messages arrive, so no sweep can send
  // the deactivate before the assignment is accepted.
  task automatic test_assign_drops_deactivate();
    int deactivate_id;
    int queued_id;
    int assign_id;
    int later_id;
    int delay_id;
    int unsent_events;
    reset_dut();
    set_protocol(3, 3);
    bursting[5] = 1'b0;
    sync_off = 1'b1;
    repeat (FRAME) @(posedge clk);
    deactivate_id = next_id;
    rng_send(5, 8'h43, 96'd0);
    queued_id = next_id;
    cpu_send(5);
    assign_id = next_id;
    rng_send(8'hff, 8'h41, {24'd0, 8'd5, 64'h0bad_cafe_0000_0005});
    later_id = next_id;
    cpu_send(5);
    flight_id[5] = 0;
    restart_due[5] = 1'b1;
    onus[5].restart();
    bursting[5] = 1'b1;
    repeat (50) @(posedge clk);
    unsent_events = 0;
    foreach (events[e]) begin
      if (events[e].kind() == 8'h84 && events[e].onu() == 5 && events[e].status()[2:1] == 2'b11)
        unsent_events++;
    end
    check(unsent_events == 2, $sformatf("%0d events with status bits 1 and 2 for ONU 5, 2 expected",
                                        unsent_events));
    sync_off = 1'b0;
    delay_id = next_id;
    rng_send(5, 8'h42, {64'd0, 32'd2468});
    wait_settled(30);
    check(items[deactivate_id].fate == 8'h84 && items[deactivate_id].transmissions == 0,
          $sformatf("stale deactivate: event %0h after %0d transmissions",
                    items[deactivate_id].fate, items[deactivate_id].transmissions));
    check(items[queued_id].fate == 8'h84 && items[queued_id].transmissions == 0,
          "message queued before the assignment given up unsent");
    check(items[assign_id].delivered, "assignment broadcast sent");
    check(items[later_id].fate == 8'h85 && items[later_id].delivered,
          $sformatf("message queued after the assignment: event %0h, restart %0d",
                    items[later_id].fate, items[later_id].restart_flag));
    check(items[delay_id].fate == 8'h85 && items[delay_id].restart_flag,
          "delay to the new ONU sent first with restart and acknowledged");
    final_checks("assign_drops_deactivate");
  endtask

  // An acknowledgment and an ONU reset of the same ONU, with the reset's
  // request from 20 cycles before to 4 after the header. Each offset must end
  // the message in exactly one event. A reset whose access completed two or
  // more cycles before the header must win, and one requested two or more
  // cycles after it must lose.
  task automatic test_ack_meets_reset();
    int message_id;
    int reset_done;
    int header_cycle;
    int reset_start;
    int outcome_84;
    int outcome_85;
    reset_dut();
    set_protocol(8, 3);
    for (int n = 0; n < ONU_COUNT; n++) bursting[n] = 1'b0;
    outcome_84 = 0;
    outcome_85 = 0;
    for (int offset = -20; offset <= 4; offset++) begin
      int guard = 0;
      message_id = next_id;
      cpu_send(6);
      while (!items[message_id].delivered && guard < 6 * FRAME) begin
        @(posedge clk);
        guard++;
      end
      check(items[message_id].delivered, "message delivered before the header");
      repeat (100) @(posedge clk);
      fork
        begin
          repeat (24 + offset) @(posedge clk);
          reset_start = cycle;
          onu_reset(6);
          reset_done = cycle;
        end
        begin
          repeat (24) @(posedge clk);
          header_cycle = cycle;
          usd_bh_valid <= 1'b1;
          usd_bh_onu <= 8'd6;
          usd_bh_ack <= onus[6].last;
          usd_bh_ack_valid <= 1'b1;
          flight_acked[6] = 1'b1;
          @(posedge clk);
          usd_bh_valid <= 1'b0;
        end
      join
      repeat (2 * FRAME) @(posedge clk);
      check(items[message_id].fate == 8'h84 || items[message_id].fate == 8'h85,
            $sformatf("offset %0d: message ends with %0h", offset, items[message_id].fate));
      if (items[message_id].fate == 8'h84) outcome_84++;
      if (items[message_id].fate == 8'h85) outcome_85++;
      if (reset_done <= header_cycle - 2)
        check(items[message_id].fate == 8'h84, $sformatf(
              "offset %0d: reset done at %0d, header at %0d, acknowledged", offset, reset_done,
              header_cycle));
      if (reset_start >= header_cycle + 2)
        check(items[message_id].fate == 8'h85, $sformatf(
              "offset %0d: reset asked at %0d, header at %0d, given up", offset, reset_start,
              header_cycle));
    end
    $display("ack_meets_reset: %0d given up, %0d acknowledged", outcome_84, outcome_85);
    check(outcome_84 > 0 && outcome_85 > 0, "both outcomes seen over the offsets");
    final_checks("ack_meets_reset");
  endtask

  // ONU 2 keeps the grant rule of Acknowledgment and retry, with a burst
  // every TIMEOUT - Teqd - 3 frames for Teqd 1, which the header delay of RTT
  // frames stands for, and gets every message acknowledged at the first
  // transmission. ONU 3 is idle with no burst at all, and its delivered
  // message fails at the retry limit.
  task automatic test_burst_period_rule();
    int kept_ids[$];
    int idle_id;
    reset_dut();
    set_protocol(8, 3);
    burst_period[2] = timeout_frames - 1 - 3;
    bursting[3] = 1'b0;
    idle_id = next_id;
    cpu_send(3);
    for (int m = 0; m < 4; m++) begin
      kept_ids.push_back(next_id);
      cpu_send(2);
      repeat ($urandom_range(FRAME, 3 * FRAME)) @(posedge clk);
    end
    wait_settled(60);
    check(refused_seen[2] == 0, "ONU 2 message refused");
    foreach (kept_ids[k]) begin
      check(items[kept_ids[k]].fate == 8'h85 && items[kept_ids[k]].transmissions == 1, $sformatf(
            "ONU 2 with a burst every %0d frames: id %0d ends %0h after %0d transmissions",
            burst_period[2], kept_ids[k], items[kept_ids[k]].fate,
            items[kept_ids[k]].transmissions));
    end
    check(items[idle_id].delivered && items[idle_id].fate == 8'h84 &&
          items[idle_id].transmissions == retry_limit + 1,
          "idle ONU's delivered message fails at the retry limit");
    final_checks("burst_period_rule");
  endtask

  task automatic test_round_trip();
    reset_dut();
    for (int r = 0; r < 3; r++) begin
      for (int n = 0; n < 4; n++) cpu_send(n);
    end
    cpu_send(8'hff);
    wait_settled(40);
    for (int n = 0; n < 4; n++) check(onus[n].delivered_ids.size() == 3, "delivered count");
    check(acked_count == 12 && failed_count == 0, "every message acknowledged");
    final_checks("round_trip");
  endtask

  task automatic test_random_loss(input int messages);
    int seen;
    int start;
    reset_dut();
    set_protocol(3, 3);
    loss_down_pct = 20;
    loss_up_pct = 20;
    m_ready_pct = 60;
    framer_gap_pct = 30;
    seen = 0;
    for (int m = 0; m < messages; m++) begin
      cpu_send($urandom_range(0, ONU_COUNT - 1));
      repeat ($urandom_range(0, 200)) @(posedge clk);
      reset_failed(seen);
    end
    start = frame_no;
    while (unresolved() > 0 && frame_no - start < 300) begin
      repeat (FRAME) @(posedge clk);
      reset_failed(seen);
    end
    check(unresolved() == 0, $sformatf("%0d messages unresolved", unresolved()));
    repeat (4 * FRAME) @(posedge clk);
    final_checks("random_loss");
  endtask

  // the CPU resets an ONU after each failure at the retry limit
  task automatic reset_failed(inout int seen);
    while (seen < events.size()) begin
      msg_transfer t = events[seen];
      seen++;
      if (t.kind() == 8'h84 && !t.status()[1]) onu_reset(t.onu());
    end
  endtask

  function automatic int unresolved();
    int open = 0;
    foreach (items[id]) if (items[id].fate == 0 && !items[id].bcast) open++;
    for (int n = 0; n < ONU_COUNT; n++) open -= refused_seen[n];
    return open;
  endfunction

  task automatic test_full_queue();
    reset_dut();
    set_protocol(2, 1);
    bursting[5] = 1'b0;
    for (int m = 0; m < 6; m++) cpu_send(5);
    repeat (FRAME) @(posedge clk);
    check(refused_seen[5] == 2, $sformatf("%0d refusals, expected 2", refused_seen[5]));
    // the in-flight message fails; each reset lets the next one go
    for (int m = 0; m < 4; m++) begin
      int earlier = failed_count;
      int guard = 0;
      while (failed_count == earlier && guard < 20) begin
        repeat (FRAME) @(posedge clk);
        guard++;
      end
      check(failed_count == earlier + 1, "failure event after the retry limit");
      onu_reset(5);
    end
    repeat (4 * FRAME) @(posedge clk);
    final_checks("full_queue");
  endtask

  // a failed ONU is held until reset, and the sequence goes on after it
  task automatic test_retry_failure();
    int first_id;
    reset_dut();
    set_protocol(2, 2);
    mute_down[3] = 1'b1;
    first_id = next_id;
    cpu_send(3);
    cpu_send(3);
    repeat (12 * FRAME) @(posedge clk);
    check(items[first_id].fate == 8'h84, "failure event");
    check(items[first_id].transmissions == 3, "three transmissions at retry limit 2");
    repeat (6 * FRAME) @(posedge clk);
    check(items[first_id+1].transmissions == 0, "held ONU sent a message");
    mute_down[3] = 1'b0;
    onu_reset(3);
    wait_settled(20);
    check(items[first_id+1].fate == 8'h85 && items[first_id+1].seq == 1 &&
          items[first_id+1].restart_flag, "message after the reset: sequence 1 with restart");
    final_checks("retry_failure");
  endtask

  // model counterexample: a sequence set back to 0 gets a false acknowledgment
  task automatic test_reset_keeps_sequence();
    int first_id;
    reset_dut();
    set_protocol(6, 1);
    mute_up[2] = 1'b1;
    first_id = next_id;
    cpu_send(2);
    repeat (16 * FRAME) @(posedge clk);
    check(onus[2].synced && onus[2].last == 0, "ONU took sequence 0");
    check(items[first_id].fate == 8'h84, "failure with acknowledgments lost");
    mute_up[2] = 1'b0;
    onu_reset(2);
    cpu_send(2);
    wait_settled(20);
    check(items[first_id+1].seq == 1 && items[first_id+1].restart_flag, "sequence kept over reset");
    check(items[first_id+1].fate == 8'h85 && items[first_id+1].delivered,
          $sformatf("delivered and acked: fate %0h delivered %0d transmissions %0d",
                    items[first_id+1].fate, items[first_id+1].delivered,
                    items[first_id+1].transmissions));
    final_checks("reset_keeps_sequence");
  endtask

  // model counterexample: a restarted ONU only follows a restart message
  task automatic test_onu_restart();
    int first_id;
    reset_dut();
    set_protocol(6, 1);
    cpu_send(6);
    wait_settled(10);
    check(items[1].fate == 8'h85, "first message acknowledged");
    onus[6].restart();
    first_id = next_id;
    cpu_send(6);
    repeat (20 * FRAME) @(posedge clk);
    check(items[first_id].fate == 8'h84 && !items[first_id].delivered,
          $sformatf("restarted ONU ignores a message without restart: fate %0h delivered %0d tx %0d",
                    items[first_id].fate, items[first_id].delivered, items[first_id].transmissions));
    onu_reset(6);
    cpu_send(6);
    wait_settled(20);
    check(items[first_id+1].restart_flag && items[first_id+1].fate == 8'h85, "restart delivered");
    final_checks("onu_restart");
  endtask

  // ranging assigns an ONU ID: the ONU's sequence restarts, and ranging goes
  // ahead of a waiting CPU transfer
  task automatic test_assign_reset();
    int first_id;
    int assign_id;
    reset_dut();
    set_protocol(2, 3);
    bursting[4] = 1'b0;
    first_id = next_id;
    cpu_send(4);
    repeat (2 * FRAME) @(posedge clk);
    check(items[first_id].transmissions >= 1, "message in flight");
    cpu_send(4);
    cpu_send(4);
    assign_id = next_id;
    fork
      rng_send(8'hff, 8'h41, {24'd0, 8'd4, 64'h0123_4567_89ab_cdef});
      begin
        @(posedge clk);
        cpu_send(4);
      end
    join
    flight_id[4] = 0;
    bursting[4] = 1'b1;
    onus[4].restart();
    restart_due[4] = 1'b1;
    wait_settled(30);
    check(items[first_id].fate == 8'h84, "in-flight message failed by the assignment");
    check(items[first_id+1].fate == 8'h84 && items[first_id+2].fate == 8'h84 &&
          items[first_id+1].transmissions == 0 && items[first_id+2].transmissions == 0,
          "queued messages given up by the assignment");
    check(items[assign_id].delivered, "assignment broadcast sent");
    check(items[assign_id+1].restart_flag && items[assign_id+1].fate == 8'h85,
          "next message restarts the sequence");
    rng_send(4, 8'h42, 96'h1234);
    wait_settled(20);
    check(items[next_id-1].fate == 8'h85, "ranging message acknowledged");
    final_checks("assign_reset");
  endtask

  // a ranging delay supersedes an unacknowledged message and passes queued ones
  task automatic test_supersede();
    int first_id;
    int delay_id;
    reset_dut();
    set_protocol(3, 3);
    bursting[7] = 1'b0;
    first_id = next_id;
    cpu_send(7);
    repeat (2 * FRAME) @(posedge clk);
    check(items[first_id].transmissions >= 1 && items[first_id].delivered, "message in flight");
    cpu_send(7);
    delay_id = next_id;
    rng_send(7, 8'h42, 96'h0000_0000_0000_0000_0000_1234);
    flight_id[7] = 0;
    restart_due[7] = 1'b1;
    repeat (3 * FRAME) @(posedge clk);
    check(items[first_id].fate == 8'h84, "superseded message failed");
    check(items[delay_id].transmissions >= 1 && items[first_id+1].transmissions == 0,
          "delay sent ahead of the queued message");
    check(items[delay_id].restart_flag && items[delay_id].delivered, "delay restarts and arrives");
    bursting[7] = 1'b1;
    wait_settled(30);
    check(items[delay_id].fate == 8'h85 && items[first_id+1].fate == 8'h85,
          $sformatf("delay and queued message acknowledged: %0h %0h, queued tx %0d seq %0d",
                    items[delay_id].fate, items[first_id+1].fate,
                    items[first_id+1].transmissions, items[first_id+1].seq));
    final_checks("supersede");
  endtask

  // an assignment that arrives behind the sweep's broadcast visit still
  // reaches the line before the delay that follows it
  task automatic test_assign_order();
    int assign_id;
    int delay_id;
    reset_dut();
    set_protocol(3, 3);
    for (int round = 0; round < 2; round++) begin
      @(posedge dsf_sync);
      repeat (40 + 20 * round) @(posedge clk);
      if (round == 1) begin
        cpu_send(8'hff);
        cpu_send(8'hff);
      end
      assign_id = next_id;
      rng_send(8'hff, 8'h41, {24'd0, 8'(9 + round), 64'h1111_2222_3333_4444});
      delay_id = next_id;
      rng_send(9 + round, 8'h42, 96'h5678);
      onus[9+round].restart();
      restart_due[9+round] = 1'b1;
      flight_id[9+round] = 0;
      wait_settled(20);
      check(items[assign_id].line_position > 0 &&
            items[assign_id].line_position < items[delay_id].line_position,
            $sformatf("round %0d: assignment at %0d, delay at %0d", round,
                      items[assign_id].line_position, items[delay_id].line_position));
      check(items[delay_id].fate == 8'h85, "delay acknowledged");
    end
    final_checks("assign_order");
  endtask

  // rst_n in the middle of traffic in both directions, then a clean start
  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    reset_dut();
    set_protocol(3, 3);
    loss_up_pct = 30;
    m_ready_pct = 30;
    fork
      begin
        for (int m = 0; m < 40; m++) cpu_send($urandom_range(0, ONU_COUNT - 1));
      end
      begin
        for (int m = 0; m < 30; m++) begin
          byte unsigned b[48];
          foreach (b[i]) b[i] = $urandom_range(0, 255);
          b[1] = 8'h20;
          up_send(m % ONU_COUNT, b);
          repeat ($urandom_range(0, 40)) @(posedge clk);
        end
      end
      repeat (2 * FRAME + 217) @(posedge clk);
    join_any
    disable fork;
    s_cpu_tvalid <= 1'b0;
    usd_msg_valid <= 1'b0;
    reset_dut();
    check(msg_ds_count == 0 && !msg_ds_valid, "framer stream empty after reset");
    cfg_read(REG_FREE_SLOTS, value);
    check(value == 256, $sformatf("FREE_SLOTS %0d after reset", value));
    cfg_read(REG_SENT, value);
    check(value == 0, "SENT cleared by reset");
    cfg_read(REG_UP_SENT, value);
    check(value == 0, "UP_SENT cleared by reset");
    repeat (2 * FRAME) @(posedge clk);
    check(events.size() == 0 && uplinks.size() == 0, "nothing from before the reset reaches the CPU");
    for (int n = 0; n < 3; n++) cpu_send(n);
    wait_settled(20);
    for (int n = 0; n < 3; n++) check(onus[n].delivered_ids.size() == 1, "delivered after reset");
    final_checks("reset_mid_traffic");
  endtask

  task automatic test_bad_transfers();
    logic [31:0] value;
    reset_dut();
    cpu_send(1, 1);
    cpu_send(1, 2);
    cpu_send(1, 3);
    cpu_send(1, 0, 8'h02);
    cpu_send(1, 0, 8'h01, 1'b1);
    cpu_send(ONU_COUNT + 3);
    cpu_send(1);
    wait_settled(20);
    check(events.size() == 1, "malformed transfers make no event");
    final_checks("bad_transfers");
  endtask

  task automatic test_upstream_backpressure();
    byte unsigned sent[$][48];
    logic [31:0] value;
    int kept;
    reset_dut();
    m_ready_pct = 0;
    for (int m = 0; m < 20; m++) begin
      byte unsigned b[48];
      foreach (b[i]) b[i] = $urandom_range(0, 255);
      b[1] = 8'h10 + m;
      up_send(m % ONU_COUNT, b);
      sent.push_back(b);
    end
    for (int r = 0; r < 6; r++) begin
      usd_disc_valid <= 1'b1;
      usd_disc_serial <= {32'hfeed_0000 + r, 32'h1234_5678};
      usd_disc_delay <= 32'h0a0b_0c0d + r;
      usd_disc_rate <= r[0];
      usd_disc_seq <= 16'h0102 + r;
      usd_disc_position <= 24'h030405 + r;
      @(posedge clk);
      usd_disc_valid <= 1'b0;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    m_ready_pct = 50;
    repeat (2000) @(posedge clk);
    kept = uplinks.size();
    check(kept == 16, $sformatf("%0d upstream messages kept, expected 16", kept));
    for (int m = 0; m < kept; m++) begin
      check(uplinks[m].onu() == m % ONU_COUNT, "upstream ONU");
      for (int k = 0; k < 6; k++) begin
        logic [63:0] w;
        for (int i = 0; i < 8; i++) w[8*i+:8] = sent[m][8*k+i];
        check(uplinks[m].beats[k+1] == w, $sformatf("upstream message %0d beat %0d", m, k));
      end
    end
    check(discoveries.size() == 4, $sformatf("%0d discovery responses", discoveries.size()));
    for (int r = 0; r < discoveries.size(); r++) begin
      msg_transfer t = discoveries[r];
      logic [63:0] serial = {32'hfeed_0000 + r, 32'h1234_5678};
      logic [31:0] delay = 32'h0a0b_0c0d + r;
      logic [15:0] seq = 16'h0102 + r;
      logic [23:0] position = 24'h030405 + r;
      byte unsigned b[48];
      foreach (b[i]) b[i] = 0;
      for (int i = 0; i < 8; i++) b[i] = serial[63-8*i-:8];
      for (int i = 0; i < 4; i++) b[8+i] = delay[31-8*i-:8];
      b[12] = r[0];
      b[14] = seq[15:8];
      b[15] = seq[7:0];
      for (int i = 0; i < 3; i++) b[16+i] = position[23-8*i-:8];
      check(t.onu() == 8'hff, "discovery ONU field");
      for (int k = 0; k < 6; k++) begin
        logic [63:0] w;
        for (int i = 0; i < 8; i++) w[8*i+:8] = b[8*k+i];
        check(t.beats[k+1] == w, $sformatf("discovery response %0d beat %0d", r, k));
      end
    end
    cfg_read(REG_UP_DROPPED, value);
    check(value == 6, $sformatf("UP_DROPPED %0d, expected 6", value));
    cfg_read(REG_UP_SENT, value);
    check(value == 20, $sformatf("UP_SENT %0d, expected 20", value));
    final_checks("upstream_backpressure");
  endtask


  // CPU messages until the pool is down to its 16 kept slots, unicast to
  // every ONU but the last, then broadcasts
  task automatic fill_pool_to_kept();
    int offered = 0;
    for (int n = 0; n < ONU_COUNT - 1 && offered < 256 - 16; n++) begin
      for (int m = 0; m < 15 && offered < 256 - 16; m++) begin
        cpu_send(n);
        offered++;
      end
    end
    while (offered < 256 - 16) begin
      cpu_send(8'hff);
      offered++;
    end
  endtask

  // CPU transfers leave MSG_KEPT_SLOTS (16) slots to ranging: with no sweep
  // running, the CPU fills the pool to 16 free slots and is refused there,
  // while a ranging delay still finds a slot
  task automatic test_kept_slots();
    logic [31:0] value;
    reset_dut();
    cfg_write(REG_QUEUE_DEPTH, 15);
    sync_off = 1'b1;
    repeat (2 * FRAME) @(posedge clk);
    fill_pool_to_kept();
    repeat (50) @(posedge clk);
    cfg_read(REG_FREE_SLOTS, value);
    check(value == 16, $sformatf("FREE_SLOTS %0d after 240 CPU messages", value));
    cpu_send(8'hff);
    cpu_send(ONU_COUNT - 1);
    repeat (50) @(posedge clk);
    check(refused_seen[ONU_COUNT] == 1 && refused_seen[ONU_COUNT - 1] == 1, $sformatf(
          "CPU messages past the kept slots: %0d and %0d refused, 1 each expected",
          refused_seen[ONU_COUNT], refused_seen[ONU_COUNT - 1]));
    rng_send(ONU_COUNT - 1, 8'h42, {64'd0, 32'd1234});
    repeat (50) @(posedge clk);
    cfg_read(REG_FREE_SLOTS, value);
    check(value == 15, $sformatf("FREE_SLOTS %0d after a ranging delay in a kept slot", value));
    check(rng_events[ONU_COUNT - 1][3] == 0, "ranging delay refused with kept slots free");
    // ranging takes the other 15 kept slots, and its next message waits for
    // a free slot instead of being refused
    for (int n = 0; n < 15; n++) rng_send(n, 8'h43, 96'd0);
    repeat (50) @(posedge clk);
    cfg_read(REG_FREE_SLOTS, value);
    check(value == 0, $sformatf("FREE_SLOTS %0d with the pool full", value));
    begin
      bit waiting = 1'b1;
      fork
        begin
          rng_send(ONU_COUNT - 2, 8'h43, 96'd0);
          waiting = 1'b0;
        end
      join_none
      repeat (2000) @(posedge clk);
      check(waiting, "a ranging message was taken with no free slot");
      sync_off = 1'b0;
      for (int f = 0; f < 80 && waiting; f++) repeat (FRAME) @(posedge clk);
      check(!waiting, "a ranging message still waits for a slot");
    end
    check(refused_seen[ONU_COUNT] == 1 && refused_seen[ONU_COUNT - 1] == 1 &&
          refused_seen[ONU_COUNT - 2] == 0, "a ranging message was refused for want of a slot");
    begin
      int seen = 0;
      for (int f = 0; f < 80 && unresolved() > 0; f++) begin
        repeat (FRAME) @(posedge clk);
        reset_failed(seen);
      end
    end
    wait_settled(80);
    final_checks("kept_slots");
  endtask

  // A ranging message that waits for a pool slot leaves the CPU ingress
  // open: a CPU transfer in that state is taken at once and refused
  task automatic test_ranging_wait_open();
    logic [31:0] value;
    int open_cycles;
    bit waiting;
    bit cpu_done;
    reset_dut();
    cfg_write(REG_QUEUE_DEPTH, 15);
    sync_off = 1'b1;
    repeat (2 * FRAME) @(posedge clk);
    fill_pool_to_kept();
    for (int n = 0; n < 16; n++) rng_send(n % ONU_COUNT, 8'h43, 96'd0);
    repeat (50) @(posedge clk);
    cfg_read(REG_FREE_SLOTS, value);
    check(value == 0, $sformatf("FREE_SLOTS %0d with the pool full", value));
    waiting = 1'b1;
    cpu_done = 1'b0;
    open_cycles = 0;
    fork
      begin
        rng_send(ONU_COUNT - 2, 8'h43, 96'd0);
        waiting = 1'b0;
      end
      begin
        repeat (100) @(posedge clk);
        cpu_send(3);
        cpu_done = 1'b1;
      end
      begin
        repeat (400) begin
          @(negedge clk);
          if (rng_msg_valid && !rng_msg_ready && s_cpu_tready) open_cycles++;
        end
      end
    join_none
    repeat (400) @(posedge clk);
    check(waiting, "a ranging message was taken with no free slot");
    check(open_cycles > 0, "s_cpu_tready low while a ranging message waits for a slot");
    check(cpu_done, "CPU transfer held behind a ranging message that waits for a slot");
    check(refused_seen[3] == 1, $sformatf("%0d refusals for ONU 3, 1 expected", refused_seen[3]));
    sync_off = 1'b0;
    for (int f = 0; f < 80 && (waiting || !cpu_done); f++) repeat (FRAME) @(posedge clk);
    check(!waiting && cpu_done, "ranging message or CPU transfer still waiting");
    begin
      int seen = 0;
      for (int f = 0; f < 80 && unresolved() > 0; f++) begin
        repeat (FRAME) @(posedge clk);
        reset_failed(seen);
      end
    end
    wait_settled(80);
    final_checks("ranging_wait_open");
  endtask

  // In the 256-ONU build ONU 255 is reached by a CPU transfer to 0xFF with
  // header bit 32 set and by ranging's delay; broadcasts carry flag bit 1
  task automatic test_onu_255();
    reset_dut();
    cpu_send(8'hff, 0, 8'h01, 1'b0, 1'b1);
    cpu_send(8'hff);
    rng_send(255, 8'h42, {64'd0, 32'd777});
    rng_send(8'hff, 8'h40, {88'd0, 8'd1});
    cpu_send(8'hff, 0, 8'h01, 1'b0, 1'b1);
    wait_settled(40);
    check(onus[255].delivered_ids.size() == 3, $sformatf(
          "ONU 255 took %0d unicast messages, 3 expected", onus[255].delivered_ids.size()));
    check(rng_events[255][1] == 1, "ranging delay to ONU 255 not acknowledged");
    final_checks("onu_255");
  endtask


  // Ranging hears of each deactivate once: its first transmission, or its
  // failure when an assignment gives it up before the sweep sends it. A
  // deactivate that is never acknowledged gives no second event.
  task automatic test_deactivate_events();
    int silent_id;
    int flushed_id;
    reset_dut();
    set_protocol(2, 1);
    bursting[8] = 1'b0;
    silent_id = next_id;
    rng_send(8, 8'h43, 96'd0);
    repeat (3 * FRAME) @(posedge clk);
    check(deactivate_events[8][0] == 1 && items[silent_id].transmissions >= 1,
          $sformatf("deactivate to ONU 8: %0d first-transmission events after %0d transmissions",
                    deactivate_events[8][0], items[silent_id].transmissions));
    sync_off = 1'b1;
    repeat (2 * FRAME) @(posedge clk);
    flushed_id = next_id;
    rng_send(11, 8'h43, 96'd0);
    rng_send(8'hff, 8'h41, {24'd0, 8'd11, 64'h0a0b_0c0d_0e0f_1011});
    repeat (50) @(posedge clk);
    check(deactivate_events[11][2] == 1 && deactivate_events[11][0] == 0,
          $sformatf("deactivate given up by an assignment: %0d failed, %0d sent events",
                    deactivate_events[11][2], deactivate_events[11][0]));
    onus[11].restart();
    restart_due[11] = 1'b1;
    sync_off = 1'b0;
    wait_settled(30);
    check(items[silent_id].fate == 8'h84 && items[flushed_id].transmissions == 0,
          "silent ONU's deactivate fails, the given-up one never leaves");
    check(deactivate_events[8][0] == 1 && deactivate_events[8][2] == 0,
          "a deactivate that was sent gives no end event");
    final_checks("deactivate_events");
  endtask

  // The CPU keeps the broadcast queue full. The sweep still alternates, so
  // each delay is sent within ONU_COUNT / 4 + 1 frame syncs of its
  // acceptance and no two unicast messages meet on the line.
  task automatic test_broadcast_flood();
    int bound;
    int flood_start;
    int flood_bcast;
    bound = ONU_COUNT / 4 + 1;
    reset_dut();
    cfg_write(REG_QUEUE_DEPTH, 15);
    framer_gap_pct = 0;
    flooding = 1'b1;
    flood_done = 1'b0;
    fork
      begin
        while (flooding) cpu_send(8'hff);
        flood_done = 1'b1;
      end
    join_none
    repeat (3 * FRAME) @(posedge clk);
    pair_watch = 1'b1;
    flood_start = frame_no;
    flood_bcast = bcast_on_line;
    for (int r = 0; r < 8; r++) begin
      int onu = (r * 5 + 3) % ONU_COUNT;
      int accepted;
      @(posedge dsf_sync);
      repeat ($urandom_range(10, FRAME - 60)) @(posedge clk);
      rng_send(onu, 8'h42, {64'd0, 32'(1000 + r)});
      accepted = frame_no;
      fork
        begin
          int guard = 0;
          while (delay_sent_frame[onu] < accepted && guard < (bound + 2) * FRAME) begin
            @(posedge clk);
            guard++;
          end
          check(delay_sent_frame[onu] >= accepted && delay_sent_frame[onu] - accepted <= bound,
                $sformatf("delay to ONU %0d accepted in frame %0d, sent in frame %0d, bound %0d",
                          onu, accepted, delay_sent_frame[onu], bound));
        end
      join_none
    end
    repeat ((bound + 3) * FRAME) @(posedge clk);
    check(unicast_pairs == 0, $sformatf("%0d unicast messages followed another on the line",
                                        unicast_pairs));
    check(bcast_on_line - flood_bcast >= 8 * (frame_no - flood_start - 1), $sformatf(
          "%0d broadcasts in %0d frames of flood", bcast_on_line - flood_bcast,
          frame_no - flood_start));
    pair_watch = 1'b0;
    flooding = 1'b0;
    while (!flood_done) @(posedge clk);
    wait_settled(40);
    final_checks("broadcast_flood");
  endtask

  // a ranging delay is refused only for want of a slot, never for depth
  task automatic test_delay_past_depth();
    reset_dut();
    cfg_write(REG_QUEUE_DEPTH, 2);
    set_protocol(2, 1);
    bursting[6] = 1'b0;
    cpu_send(6);
    cpu_send(6);
    cpu_send(6);
    rng_send(6, 8'h42, {64'd0, 32'd4321});
    repeat (FRAME) @(posedge clk);
    check(refused_seen[6] == 1 && rng_events[6][3] == 0, $sformatf(
          "%0d CPU messages refused, delay refused %0d times, at a depth of 2",
          refused_seen[6], rng_events[6][3]));
    bursting[6] = 1'b1;
    begin
      int seen = 0;
      for (int f = 0; f < 60 && unresolved() > 0; f++) begin
        repeat (FRAME) @(posedge clk);
        reset_failed(seen);
      end
    end
    wait_settled(60);
    final_checks("delay_past_depth");
  endtask

  // Eighteen messages wait for the first sweep. A TC frame names at most 16,
  // so the next frame carries the other two, although one message can wait
  // in the skid buffer outside the engine.
  task automatic test_stage_limit();
    int first;
    reset_dut();
    sync_off = 1'b1;
    repeat (FRAME) @(posedge clk);
    for (int n = 0; n < 16; n++) cpu_send(n % ONU_COUNT);
    cpu_send(8'hff);
    cpu_send(8'hff);
    sync_off = 1'b0;
    repeat (4 * FRAME) @(posedge clk);
    first = -1;
    foreach (header_count[f]) begin
      if (first < 0 && header_count[f] > 0) first = f;
    end
    check(first >= 0 && header_count.exists(first + 1), "no frame named a message");
    if (first >= 0 && header_count.exists(first + 1)) begin
      check(header_count[first] == 16 && header_count[first+1] == 2, $sformatf(
            "frames %0d and %0d named %0d and %0d messages, expected 16 and 2", first,
            first + 1, header_count[first], header_count[first+1]));
    end
    wait_settled(20);
    final_checks("stage_limit");
  endtask

  task automatic test_registers();
    logic [31:0] value;
    bit error;
    reset_dut();
    cfg_read(REG_TIMEOUT, value);
    check(value == 8, "TIMEOUT reset value");
    cfg_read(REG_RETRY_LIMIT, value);
    check(value == 3, "RETRY_LIMIT reset value");
    cfg_read(REG_QUEUE_DEPTH, value);
    check(value == 4, "QUEUE_DEPTH reset value");
    cfg_read(REG_FREE_SLOTS, value);
    check(value == 256, "FREE_SLOTS after reset");
    cfg_access(1'b1, REG_ACKED, 32'd1, value, error);
    check(error, "write to a counter answers with an error");
    cfg_access(1'b0, 20'h100, 32'd0, value, error);
    check(error, "unmapped read answers with an error");
    cfg_access(1'b1, REG_ONU_RESET, ONU_COUNT, value, error);
    check(error, "reset of an ONU past the last answers with an error");
    final_checks("registers", 1'b0);
  endtask

  initial begin
    int seed;
    string name;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // one named test alone, for a target of its own
    if ($value$plusargs("test=%s", name)) begin
      case (name)
        "stage_limit": test_stage_limit();
        default: $fatal(1, "unknown test %s", name);
      endcase
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    test_registers();
    if (ONU_COUNT == 256) begin
      // the large build runs the tests that need its ID range
      test_onu_255();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    test_round_trip();
    test_bad_transfers();
    test_full_queue();
    test_retry_failure();
    test_reset_keeps_sequence();
    test_onu_restart();
    test_assign_reset();
    test_supersede();
    test_assign_order();
    test_upstream_backpressure();
    test_reset_mid_traffic();
    test_kept_slots();
    test_delay_past_depth();
    test_deactivate_events();
    test_ranging_wait_open();
    test_broadcast_flood();
    test_assign_drops_deactivate();
    test_ack_meets_reset();
    test_burst_period_rule();
    test_random_loss(80);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
