// Allocation ID moved to another ONU at the deframer

// cycles in which the deframer's walk waits for skipped records
longint unsigned usd_count_wait;

always @(posedge clk)
  if (reset_if.rst_n !== 1'b1) usd_count_wait <= 0;
  else if (u_olt.u_usd.u_parse.rec_valid === 1'b1 && u_olt.u_usd.u_parse.rec_pending === 1'b1)
    usd_count_wait <= usd_count_wait + 1;

// Allocation 1900 moves from ONU 4 to ONU 1 by a shadow-table commit while
// records of both owners are in flight. ONU 4 has four bursts a frame, each
// with its own allocation, 800 size-0 allocations and allocation 1900 last.
// ONU 3 has four bursts of three codewords, each right ahead of one of ONU
// 4's, and ONU 2's idle flow of 8,560 words places ONU 4's regions so that
// its burst 3 ends about 220 units before the frame does. ONU 1's burst
// opens the next frame, with allocation 1900 near its start once the move
// is in force.
//
// In every frame the three codewords of ONU 3's burst 3 are made
// uncorrectable, so the decoder spends twelve iterations on each, and ONU
// 4's burst 3 is cut after its codeword 0. The walk reaches that cut late,
// and the count of the 579 records it skips then runs past the arrival of
// ONU 1's first codeword. The walk must wait at allocation 1900 until its
// skipped record is counted. Both ONUs fill allocation 1900 from one queue,
// so frames that lost a fragment in the cut continue in ONU 1's bursts, and
// every frame must leave once and in order, or errored.
class cw_usd_move_test extends cw_loss_test;
  localparam int MovedAlloc = 1900;
  localparam int Size0Base = 1000;
  int size0_allocs = 800;
  int move_frame = 5;
  cw_onu new_owner;
  cw_onu filler;
  cw_onu noisy;
  cw_onu old_owner;
  cw_grant_setup moved;
  int races = 0;
  longint unsigned hold_min = 0;
  longint unsigned hold_max = 0;

  function new(cw_env test_env, string test_name);
    super.new(test_env, test_name);
    us_frames = 0;
    ds_frames = 20;
    run_frames = 6;
  endfunction

  function cw_onu_setup onu_setup(int onu_id);
    cw_onu_setup onu = new;
    onu.onu_id = onu_id;
    onu.rate = CW_RATE_25G;
    onu.guard_units = 16;
    return onu;
  endfunction

  function void add_fixed(int alloc, int onu_id, int size, int bursts);
    cw_grant_setup grant = new;
    grant.alloc = alloc;
    grant.onu_id = onu_id;
    grant.size = size;
    grant.bursts = bursts;
    env.grants.push_back(grant);
    if (alloc == MovedAlloc) moved = grant;
  endfunction

  virtual function void setup();
    cw_onu_setup first = onu_setup(1);
    cw_onu_setup second = onu_setup(2);
    cw_onu_setup third = onu_setup(3);
    cw_onu_setup fourth = onu_setup(4);
    first.ds_ports = '{12'h010};
    ds_ports = first.ds_ports;
    first.allocs = '{10};
    first.us_ports = '{12'h00A};
    new_owner = add_quiet_onu(first);
    new_owner.allocs[10].no_traffic = 1;
    second.allocs = '{20};
    second.us_ports = '{12'h014};
    filler = add_quiet_onu(second);
    filler.allocs[20].no_traffic = 1;
    third.allocs = '{25};
    third.us_ports = '{12'h019};
    noisy = add_quiet_onu(third);
    noisy.allocs[25].no_traffic = 1;
    fourth.allocs = '{30};
    fourth.us_ports = '{12'h01E};
    for (int a = 0; a < size0_allocs; a++) begin
      fourth.allocs.push_back(Size0Base + a);
      fourth.us_ports.push_back(Size0Base + a);
    end
    fourth.allocs.push_back(MovedAlloc);
    fourth.us_ports.push_back(12'h76C);
    old_owner = add_quiet_onu(fourth);
    old_owner.allocs[30].no_traffic = 1;
    for (int a = 0; a < size0_allocs; a++) old_owner.allocs[Size0Base+a].no_traffic = 1;

    add_fixed(10, 1, 4, 1);
    add_fixed(20, 2, 8560, 1);
    add_fixed(25, 3, 668, 4);
    add_fixed(30, 4, 4, 4);
    for (int a = 0; a < size0_allocs; a++) add_fixed(Size0Base + a, 4, 0, 4);
    add_fixed(MovedAlloc, 4, 16, 4);
  endfunction

  virtual function void add_faults();
    for (int frame = 2; frame <= move_frame + 8; frame++) begin
      cw_rx_fault cut = new;
      cw_rx_fault slow = new;
      cut.frame = frame;
      cut.burst_index = 3;
      cut.stop_codeword = 1;
      cut.stop_words = 0;
      old_owner.faults.push_back(cut);
      slow.frame = frame;
      slow.burst_index = 3;
      slow.corrupt_codeword = 0;
      slow.corrupt_more = '{1, 2};
      noisy.faults.push_back(slow);
    end
  endfunction

  // frames of 64 to 400 bytes on allocation 1900 only
  function void queue_moved_traffic(int count);
    cw_alloc_queue queue = old_owner.allocs[MovedAlloc];
    for (int i = 0; i < count; i++) begin
      cw_eth_frame frame = new;
      frame.id = 700000 + i;
      frame.min_length = 64;
      frame.max_length = 400;
      if (!frame.randomize() with {port == queue.ports[0];}) $fatal(1, "randomize failed");
      queue.frames.push_back(frame);
    end
  endfunction

  // The race itself: the walk holds at the header of allocation 1900 in a
  // burst of ONU 1 while the count of skipped records has still to write row
  // 1900. Each such write ends one race, and the test fails without one.
  task watch_race();
    longint unsigned hold = 0;
    forever begin
      @(posedge env.ds_vif.clk);
      if (tb_top.u_olt.u_usd.u_parse.u_walk.mode === tb_top.u_olt.u_usd.u_parse.u_walk.USD_MODE_RUN
          && tb_top.u_olt.u_usd.u_parse.u_walk.bst_active === 1'b1
          && tb_top.u_olt.u_usd.u_parse.u_walk.bst_recs_done === 1'b0
          && tb_top.u_olt.u_usd.u_parse.u_walk.item === tb_top.u_olt.u_usd.u_parse.u_walk.USD_ITEM_AH
          && tb_top.u_olt.u_usd.u_parse.u_walk.bst_onu == new_owner.onu_id
          && tb_top.u_olt.u_usd.u_parse.u_walk.bwa_rec_valid === 1'b1
          && tb_top.u_olt.u_usd.u_parse.u_walk.rec_alloc == MovedAlloc
          && tb_top.u_olt.u_usd.u_parse.u_walk.rec_pending === 1'b1) begin
        hold++;
        if (tb_top.u_olt.u_usd.u_parse.u_loss.lost_write === 1'b1
            && tb_top.u_olt.u_usd.u_parse.u_loss.lost_s2_addr == MovedAlloc) begin
          races++;
          if (races == 1 || hold < hold_min) hold_min = hold;
          if (hold > hold_max) hold_max = hold;
        end
      end else hold = 0;
    end
  endtask

  virtual task body();
    queue_ds_traffic(ds_frames);
    queue_moved_traffic(24);
    fork
      watch_race();
    join_none
    wait_frames(move_frame);

    // One queue for both owners, so frames go on where ONU 4 stopped. The
    // shadow bank still holds the table from before the last commit, so the
    // profiles and every grant are written again.
    new_owner.allocs[MovedAlloc] = old_owner.allocs[MovedAlloc];
    moved.onu_id = 1;
    moved.bursts = 1;
    moved.size = 60;
    foreach (env.onu_setups[i]) env.regs.setup_onu(env.onu_setups[i], env);
    foreach (env.grants[i]) env.regs.add_grant(env.grants[i], env);
    env.regs.commit(env);
    map_check.commit(env.grants);
    $display("upstream: allocation %0d moved to ONU 1 at cycle %0d", MovedAlloc, env.cycle);
    wait_frames(run_frames);
  endtask

  virtual task check_more();
    int cut = 0;
    int moved_bursts = 0;
    foreach (env.rx.burst_record[i]) begin
      if (env.rx.burst_record[i].onu == 4 && env.rx.burst_record[i].any_loss()) cut++;
      if (env.rx.burst_record[i].onu == 1)
        foreach (env.rx.burst_record[i].report_allocs[g])
          if (env.rx.burst_record[i].report_allocs[g] == MovedAlloc) moved_bursts++;
    end
    $display("upstream: %0d cut bursts of ONU 4, %0d bursts of ONU 1 with allocation %0d", cut,
             moved_bursts, MovedAlloc);
    $display("upstream: the deframer's walk waited %0d cycles for skipped records",
             usd_count_wait);
    env.check(cut >= 3, $sformatf("only %0d bursts of ONU 4 lost codewords", cut));
    env.check(moved_bursts > 0, "allocation 1900 never reached ONU 1");
    $display(
        "upstream: the walk held at allocation %0d in %0d bursts of ONU 1 until its skipped record was counted (%0d to %0d cycles)",
        MovedAlloc, races, hold_min, hold_max);
    env.check(races > 0, $sformatf(
              "the walk never held at allocation %0d for a skipped record of ONU 4", MovedAlloc));

    // The loss model follows closed windows only, so the codewords made
    // uncorrectable here are marked in it before the loss counts are checked.
    foreach (env.rx.burst_record[i]) begin
      cw_line_burst burst = env.rx.burst_record[i];
      if (burst.onu == 3 && burst.uncorrectable && burst.cw_state.size() == 0)
        foreach (burst.cw_info[c]) burst.cw_state.push_back(burst.CwShort);
    end
    check_allocations();
    check_ports();
  endtask
endclass

function automatic cw_top_test cw_usd_move_create(string test_name, cw_env test_env);
  if (test_name == "usd_move") begin
    cw_usd_move_test t = new(test_env, test_name);
    return t;
  end
  return null;
endfunction
