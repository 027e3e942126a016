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

function automatic cw_top_test cw_meet_create(string test_name, cw_env test_env);
  case (test_name)
    "ctl_ds_enable": begin
      cw_ctl_ds_enable_test t = new(test_env, test_name);
      return t;
    end
    default: return null;
  endcase
endfunction
