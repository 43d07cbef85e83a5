// link_test_ct: gys_rx_check in cut-through (cut-through page, slot stream), run by +test=ct
// after the link init. The receive mode changes only in a link reset of both ends with the lanes
// down, as at the top level (RX_CTRL.CUT_THROUGH is a link-reset field); each receiving end in
// cut-through has its slot stream checked by link_ct_mon (tentative entries, one verdict entry
// per data flit, good exactly for the flits the model accepts, flit_tgl, the cycle of every
// entry) and its committed entries by the scoreboard, which must equal the slots store-and-
// forward delivers (every accepted flit's slots once, in order); every other check of the bench
// runs as in store-and-forward (receiver rules, events, ACK, credits, replays).
// * directed: B in cut-through, A in store-and-forward (the ends may differ); A to B at light
//   load with corrupted and dropped data flits (CRC failures, sequence gaps, replays).
// * random: both ends in cut-through, random delays, pace and alignment markers, random bit
//   errors and dropped flits both ways.
// * cut: both ends in cut-through at full load, retrains the bench starts with a drain shorter
//   than a flit, which cut flits in the middle (the verdict of a cut flit).
// * back: both ends in store-and-forward again, clean traffic.
// * episode (+test=ct_episode, run alone): both ends in cut-through at full load both ways,
//   round trip 100: one A-to-B data flit corrupted on its first sending, the next on its
//   second (in the replay, whose NACK reaches A while it is still replaying at SOCKET). Only
//   the two corrupted flits stream and get a bad verdict; every flit of the two episodes after
//   them is discarded and streams nothing; the lane-to-core FIFO model behind B sees exactly
//   two rollbacks and stays within the cut-through page's bound.
class link_test_ct;

  link_env env;
  link_test t;
  bit socket;
  // Write-side level of the lane-to-core FIFO during an error episode at full load: that of a
  // clean stream at one entry per lane cycle (cut-through page, sizing of the FIFO).
  localparam int unsigned CT_EPISODE_BOUND = 5;
  // Monitor counts at the start of a phase
  int unsigned c0[2][6];

  function new(link_env env_i, link_test t_i);
    env = env_i;
    t = t_i;
    socket = (env.g.rows == 4);
  endfunction

  function void expect_ge(string what, int unsigned got, int unsigned lo);
    if (got < lo) link_log::fail($sformatf("%s: %0d, expected at least %0d", what, got, lo));
  endfunction

  function void expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) link_log::fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endfunction

  // Mode change: both ends in a link reset with the lanes down, then the link init again.
  task automatic set_mode(bit ct_a, bit ct_b);
    env.link_reset(2'b11, 1'b1, 40);
    env.ct[0] = ct_a;
    env.ct[1] = ct_b;
    t.wait_cycles(2);
    t.wait_init();
  endtask

  function void snap();
    for (int y = 0; y < 2; y++) begin
      c0[y][0] = env.ctm[y].n_good;
      c0[y][1] = env.ctm[y].n_bad;
      c0[y][2] = env.ctm[y].n_tent;
      c0[y][3] = env.ctm[y].n_cut_verdict;
      c0[y][4] = env.ctm[y].n_commit_ent;
      c0[y][5] = env.ctm[y].n_data;
    end
  endfunction

  // After end_phase: the monitor of each end in cut-through has nothing left open, its good
  // verdicts are the flits the model accepted and its committed entries the entries they hold.
  function void check_ct(string ph);
    for (int y = 0; y < 2; y++) begin
      link_ct_mon c;
      string who;
      if (!env.ct[y]) continue;
      c   = env.ctm[y];
      who = (y == 0) ? "A" : "B";
      $display("  %s rx cut-through: data flits %0d, verdicts good %0d bad %0d (cut %0d), %s", who,
               c.n_data - c0[y][5], c.n_good - c0[y][0], c.n_bad - c0[y][1],
               c.n_cut_verdict - c0[y][3],
               $sformatf("tentative entries %0d, committed entries %0d, odd headers %0d",
                         c.n_tent - c0[y][2], c.n_commit_ent - c0[y][4], c.n_odd_hdr));
      if (!c.idle()) link_log::fail($sformatf("%s rx: flits left without their verdict", who));
      expect_eq({who, " good verdicts against flits accepted (model)"}, c.n_good - c0[y][0],
                env.m[1-y].r_acc - env.m[1-y].r_bad_slot);
      expect_eq({who, " committed entries against store-and-forward entries"},
                c.n_commit_ent - c0[y][4], env.sb[1-y].n_entries);
    end
  endfunction

  task automatic t_directed();
    int unsigned s0;
    int unsigned silent0;
    t.begin_phase("ct_directed");
    t.set_delay(8, 8);
    t.set_tuning(1024, 4, 4, 32);
    set_mode(1'b0, 1'b1);
    snap();
    silent0 = env.ctm[1].n_silent;
    s0 = env.m[0].next_new;
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(s0, 5), 1);
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(s0, 12), 1);
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(s0, 13), 1);
    env.ch[0].add_rule(link_channel::FATE_DROP, FK_DATA, seq_add(s0, 25), 1);
    env.gen[0].budget  = socket ? 120 : 60;
    env.gen[0].p_start = 400;
    env.gen[1].budget  = socket ? 40 : 20;
    env.gen[1].p_start = 200;
    for (int x = 0; x < 2; x++) env.cr[x].grow_en = 1'b1;
    t.end_phase();
    check_ct("ct_directed");
    // Flits 5 and 12 stream (SEQ = E) and get the verdict 0; so does 13 if it comes after 12's
    // replay, else it is discarded in 12's episode and streams nothing, as 26 does after the
    // dropped 25 (SEQ not E).
    expect_ge("B bad verdicts", env.ctm[1].n_bad - c0[1][1], 2);
    expect_ge("B data flits streaming nothing", env.ctm[1].n_silent - silent0, 1);
    expect_ge("A replays", env.c[0].replay, 3);
    expect_ge("B error episodes (model)", env.m[0].r_episode, 3);
  endtask

  task automatic t_random();
    int unsigned silent0[2];
    t.begin_phase("ct_random");
    t.set_delay(link_log::range(1, 60), link_log::range(1, 60));
    env.ch[0].pace = (!socket || link_log::chance(500)) ? 1 : 2;
    env.ch[1].pace = env.ch[0].pace;
    env.ch[0].am_every = link_log::chance(500) ? 8 : 0;
    env.ch[1].am_every = env.ch[0].am_every;
    t.set_tuning(link_log::range(600, 1200), 4, link_log::range(1, 16), link_log::range(8, 64));
    set_mode(1'b1, 1'b1);
    snap();
    for (int y = 0; y < 2; y++) silent0[y] = env.ctm[y].n_silent;
    for (int d = 0; d < 2; d++) begin
      env.ch[d].p_corrupt = 10;
      env.ch[d].corrupt_null = 1'b1;
      env.ch[d].p_drop_data = 4;
      env.ch[d].p_drop_ctrl = 20;
      env.gen[d].p_start = link_log::range(300, 1000);
      env.gen[d].p_bubble = 30;
      env.cr[d].grow_en = 1'b1;
    end
    env.gen[0].budget = socket ? 500 : 200;
    env.gen[1].budget = socket ? 300 : 120;
    t.end_phase();
    check_ct("ct_random");
    // A bad verdict needs a bit error in a flit that streams (SEQ = E): at one end the errors
    // may all fall on control or null flits or inside episodes, so the count is for both ends.
    expect_ge("bad verdicts (both ends)", env.ctm[0].n_bad + env.ctm[1].n_bad - c0[0][1] - c0[1][1],
              1);
    for (int y = 0; y < 2; y++) begin
      expect_ge("tentative entries", env.ctm[y].n_tent - c0[y][2], 1);
      expect_ge("data flits streaming nothing", env.ctm[y].n_silent - silent0[y], 1);
    end
    env.ch[0].pace = 1;
    env.ch[1].pace = 1;
    env.ch[0].am_every = 0;
    env.ch[1].am_every = 0;
    t.set_tuning(1024, 4, 4, 32);
  endtask

  // Retrains the bench starts with a drain shorter than a flit time, under traffic both ways and
  // without other faults: the flit on the wire is cut at the receiver, which must give the
  // verdict of a cut flit when it sent an entry of it.
  task automatic t_cut();
    int unsigned n_rt;
    t.begin_phase("ct_cut");
    t.set_delay(link_log::range(4, 30), link_log::range(4, 30));
    set_mode(1'b1, 1'b1);
    snap();
    for (int d = 0; d < 2; d++) begin
      env.gen[d].full_load = 1'b1;
      env.gen[d].budget = socket ? 400 : 160;
      env.cr[d].grow_en = 1'b1;
    end
    n_rt = 6;
    for (int i = 0; i < n_rt; i++) begin
      longint unsigned t0;
      int unsigned n_first0;
      t0 = env.t;
      while (env.m[0].s_new < (i + 1) * (socket ? 50 : 20)) begin
        @(env.tick_ev);
        if (env.t > t0 + t.phase_limit) link_log::fail("ct_cut: traffic stopped");
      end
      // A first row of A on the wire, then a few cycles into its flit.
      n_first0 = env.ch[0].n_first;
      while (env.ch[0].n_first == n_first0) begin
        @(env.tick_ev);
        if (env.t > t0 + t.phase_limit) link_log::fail("ct_cut: no flit started on the wire");
      end
      t.wait_cycles(link_log::range(0, env.g.rows - 1));
      env.train_time = 40 + link_log::range(0, 100);
      env.start_retrain(1'b1, link_log::range(0, env.g.rows - 1));
      while (env.rt_state != link_env::RT_IDLE) @(env.tick_ev);
    end
    t.end_phase();
    env.train_time = 200;
    check_ct("ct_cut");
    expect_eq("retrains", env.n_retrains, n_rt);
    expect_ge("verdicts of cut flits",
              env.ctm[0].n_cut_verdict + env.ctm[1].n_cut_verdict - c0[0][3] - c0[1][3], 1);
  endtask

  task automatic t_back();
    t.begin_phase("ct_back");
    t.set_delay(link_log::range(1, 40), link_log::range(1, 40));
    set_mode(1'b0, 1'b0);
    for (int d = 0; d < 2; d++) begin
      env.gen[d].budget  = socket ? 100 : 40;
      env.gen[d].p_start = 500;
      env.cr[d].grow_en  = 1'b1;
    end
    t.end_phase();
  endtask

  task automatic t_episode();
    int unsigned s0;
    int unsigned k;
    int unsigned silent0;
    int unsigned rb0;
    t.begin_phase("ct_episode");
    t.set_delay(50, 50);
    t.set_tuning(1024, 4, 4, 32);
    set_mode(1'b1, 1'b1);
    snap();
    silent0 = env.ctm[1].n_silent;
    rb0 = env.l2c[1].n_rollback;
    env.l2c[0].clear_counts();
    env.l2c[1].clear_counts();
    // The cut-through page's bound for an error episode at full load: the level of a clean
    // stream, since nothing streams behind a rollback until the replay.
    env.l2c[0].bound = CT_EPISODE_BOUND;
    env.l2c[1].bound = CT_EPISODE_BOUND;
    k = socket ? 40 : 20;
    s0 = env.m[0].next_new;
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(s0, k), 1);
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(s0, k + 1), 2);
    for (int d = 0; d < 2; d++) begin
      env.gen[d].full_load = 1'b1;
      env.gen[d].budget = socket ? 160 : 60;
      env.cr[d].grow_en = 1'b1;
    end
    t.end_phase();
    check_ct("ct_episode");
    for (int y = 0; y < 2; y++) begin
      link_log::measured($sformatf("ct_episode_l2c_level_max_%s", y ? "B" : "A"),
                         longint'(env.l2c[y].max_level), "entries", $sformatf(
                         "<= %0d of %0d", CT_EPISODE_BOUND, link_l2c_mon::DEPTH));
      $display("  %s rx FIFO model: entries %0d, rollbacks %0d (longest %0d core cycles)",
               y ? "B" : "A", env.l2c[y].n_entries, env.l2c[y].n_rollback, env.l2c[y].max_block);
    end
    link_log::measured("ct_episode_silent_flits_B", longint'(env.ctm[1].n_silent - silent0),
                       "flits", "streaming nothing");
    expect_eq("B bad verdicts", env.ctm[1].n_bad - c0[1][1], 2);
    expect_eq("B rollbacks (FIFO model)", env.l2c[1].n_rollback - rb0, 2);
    expect_eq("A bad verdicts", env.ctm[0].n_bad - c0[0][1], 0);
    expect_ge("B data flits discarded, streaming nothing", env.ctm[1].n_silent - silent0,
              socket ? 20 : 5);
    expect_eq("B error episodes (model)", env.m[0].r_episode, 2);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 2);
    // At TESTCHIP the replay (at most the 8 flits of the replay buffer, 16 lane cycles each) is
    // over before the second NACK is back.
    expect_eq("NACKs received during a replay", env.m[0].s_nack_in_replay, socket ? 1 : 0);
    expect_eq("A timer expiries", env.c[0].timer, 0);
    for (int y = 0; y < 2; y++) env.l2c[y].bound = link_l2c_mon::DEPTH;
  endtask

  task automatic run_episode();
    t_episode();
  endtask

  task automatic run();
    t_directed();
    t_random();
    t_cut();
    t_back();
  endtask

endclass
