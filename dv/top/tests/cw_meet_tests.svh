// Top-level tests of requests that meet on one resource

// DS_ENABLE written over and over under a backlog of encrypted ports, so
// that some writes fall between two fragments of one frame. The parser
// decrypts each fragment as its own header's key field says, so a fragment
// encrypted against its header leaves a frame that the scoreboard refuses.
class cw_ctl_ds_enable_test extends cw_ctl_test;
  localparam bit [19:0] AesControl = 20'h01C;
  localparam bit [19:0] DsqPortService = 20'h30000;

  int writes;
  longint unsigned first_write_frame;
  longint unsigned last_write_frame;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 150;
    ds_min_length = 1500;
    us_frames = 6;
    run_frames = 6;
  endfunction

  virtual function void setup();
    super.setup();
    env.onus[0].keystream = keystream;
    env.onus[0].key_set = '{1, 1};
    env.onus[0].keys = '{'0, '0};
  endfunction

  virtual task body();
    bit slverr;
    bit enable = 1'b1;

    // every downstream port of the ONU is encrypted under slot 0
    foreach (ds_ports[i]) begin
      env.regs.write(CW_UNIT_DSQ, DsqPortService + 4 * ds_ports[i], {1'b1, 11'd0, 20'd9600},
                     slverr);
      env.check(!slverr, "PORT_SERVICE write refused");
    end
    write_expect(CW_UNIT_AES, AesControl, 32'h1, 0, "CONTROL with DS_ENABLE set");

    queue_ds_traffic(ds_frames);
    queue_us_traffic(us_frames);
    wait_frames(1);

    // toggle under a backlog that a frame of line time cannot empty
    first_write_frame = line_frame();
    for (int frame = 0; frame < 8; frame++) begin
      longint unsigned stop = env.cycle + CW_FRAME_CYCLES;
      queue_ds_traffic(ds_frames);
      while (env.cycle < stop) begin
        enable = !enable;
        write_expect(CW_UNIT_AES, AesControl, {31'd0, enable}, 0, "CONTROL write");
        writes++;
        wait_cycles($urandom_range(16, 400));
      end
    end
    write_expect(CW_UNIT_AES, AesControl, 32'h0, 0, "CONTROL with DS_ENABLE clear");
    last_write_frame = line_frame();

    // more traffic, all of it in the clear
    queue_ds_traffic(ds_frames / 4);
    wait_frames(run_frames);
  endtask

  virtual function void final_checks();
    cw_onu onu = env.onus[0];
    int encrypted_before = 0;
    super.final_checks();
    foreach (onu.ds_key_seen[frame]) begin
      if (frame < first_write_frame) encrypted_before++;

      // the line lags the framer by less than two frames
      env.check(frame < last_write_frame + 2, $sformatf(
                "downstream frame %0d carries key field %b, DS_ENABLE cleared at line frame %0d",
                frame, onu.ds_key_seen[frame], last_write_frame));
    end
    env.check(encrypted_before > 0, "no encrypted downstream frame before the first toggle");
    env.check(onu.ds_decrypted > 0, "no downstream fragment was decrypted");
    $display("crypt: %0d DS_ENABLE writes from line frame %0d to %0d, %0d encrypted fragments",
             writes, first_write_frame, last_write_frame, onu.ds_decrypted);
  endfunction
endclass

// Quiet window commands on the receiver port, by map frame and rate
longint unsigned meet_quiet_frames[$];
bit meet_quiet_rates[$];

always @(posedge clk)
  if (rx_if.win_valid && rx_if.win_quiet) begin
    meet_quiet_frames.push_back(rx_if.win_frame);
    meet_quiet_rates.push_back(rx_if.win_rate);
  end

// Software asks for a 25 Gb/s quiet window again as soon as the last one is
// taken, while ranging asks for 10 Gb/s windows, so that both requests wait
// at the map start after each software window. Ranging must win there: its
// window fills the map alone and the software window follows in the next map.
class cw_ctl_quiet_meet_test extends cw_ctl_test;
  localparam bit [19:0] BwaQuiet = 20'h028;
  localparam bit [19:0] BwaQuietStart = 20'h02C;
  localparam bit [19:0] RngControl = 20'h000;
  localparam bit [19:0] RngQuietPeriod = 20'h004;
  localparam bit [19:0] RngQuietUnits = 20'h008;
  localparam int SoftwareUnits = 100000;
  localparam int RangingUnits = 20000;
  localparam int Frames = 30;

  int requests;
  int waiting_reads;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    ds_frames = 0;
    us_frames = 0;
    stretch_watchdog(Frames + 20);
  endfunction

  virtual task body();
    bit slverr;
    bit [31:0] quiet;
    longint unsigned stop;

    // With ranging enabled only ranged ONUs get grants, so the test's ONU,
    // configured without ranging, leaves the maps. The map check stops once
    // the committed table has been seen on the line.
    wait_frames(3);
    env.onus[0].parser.map_check = null;

    write_expect(CW_UNIT_BWA, BwaQuietStart, 32'h0100_0000, 0, "QUIET_START at 25 Gb/s");
    write_expect(CW_UNIT_RNG, RngQuietUnits, RangingUnits, 0, "QUIET_UNITS");
    write_expect(CW_UNIT_RNG, RngQuietPeriod, 8, 0, "QUIET_PERIOD");
    write_expect(CW_UNIT_RNG, RngControl, 32'h3, 0, "ranging CONTROL with discovery");

    // keep a software request waiting
    stop = env.cycle + longint'(Frames) * CW_FRAME_CYCLES;
    while (env.cycle < stop) begin
      env.regs.read(CW_UNIT_BWA, BwaQuiet, quiet, slverr);
      env.check(!slverr, "QUIET read refused");
      if (!quiet[31]) begin
        write_expect(CW_UNIT_BWA, BwaQuiet, {1'b1, 13'd0, 18'(SoftwareUnits)}, 0, "QUIET request");
        requests++;
      end else begin
        waiting_reads++;
      end
      wait_cycles(500);
    end
    write_expect(CW_UNIT_RNG, RngControl, 32'h0, 0, "ranging CONTROL cleared");
    wait_frames(4);
  endtask

  virtual function void final_checks();
    bit software[longint unsigned];
    bit ranging[longint unsigned];
    longint unsigned last_software = 0;
    int ranging_maps = 0;
    int met = 0;
    super.final_checks();
    foreach (meet_quiet_frames[i]) begin
      if (meet_quiet_rates[i] == CW_RATE_25G) software[meet_quiet_frames[i]] = 1;
      else ranging[meet_quiet_frames[i]] = 1;
    end
    void'(software.last(last_software));
    foreach (ranging[frame]) begin
      ranging_maps++;
      env.check(!software.exists(frame), $sformatf(
                "map %0d carries quiet windows of both requests", frame));

      // A software window just ended, so its next request was waiting too.
      // The requests stop with the test, so the last maps are not judged.
      if (software.exists(frame - 1) && frame < last_software) begin
        met++;
        env.check(software.exists(frame + 1), $sformatf(
                  "ranging's window in map %0d is not followed by the waiting software window",
                  frame));
      end
    end
    env.check(met > 0, $sformatf(
              "no ranging window met a waiting software request (%0d ranging maps, %0d software)",
              ranging_maps, software.size()));
    $display("quiet: %0d software requests, %0d ranging maps, %0d met a software request",
             requests, ranging_maps, met);
  endfunction
endclass

function automatic cw_top_test cw_meet_create(string test_name, cw_env test_env);
  case (test_name)
    "ctl_ds_enable": begin
      cw_ctl_ds_enable_test t = new(test_env, test_name);
      return t;
    end
    "ctl_quiet_meet": begin
      cw_ctl_quiet_meet_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
