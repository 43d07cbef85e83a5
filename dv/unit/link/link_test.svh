// link_test: the test sequences, run one after the other in every run (the test plan in the
// link test page lists them): link init, clean traffic, the error-cost measurement at full
// load with a 100-cycle channel round trip, a lost NACK recovered by the timer followed by a
// NACK during the replay, a retrain after the replay limit with the channel dropping
// everything, long random traffic with errors across a sequence-number wrap, slot overflow,
// a far-end reset and a link reset under traffic. +test=<name> runs link init and one
// directed test instead (retrain_end: link_test_rt; fec: link_test_fec; ct: link_test_ct;
// init_race, init_lost_seen1: link_test_init; retrain_flush: link_test_flush).
class link_test;

  link_env         env;
  geom_t           g;
  bit              socket;
  longint unsigned phase_limit = 150000;

  function new(link_env env_i);
    env = env_i;
    g = env.g;
    socket = (g.rows == 4);
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(env.tick_ev);
  endtask

  task automatic wait_init();
    longint unsigned t0;
    t0 = env.t;
    while (env.init_t[0] == env.NEVER || env.init_t[1] == env.NEVER) begin
      @(env.tick_ev);
      if (env.t > t0 + env.init_bound + 1000) link_log::fail("link init did not complete");
    end
  endtask

  task automatic wait_quiet();
    longint unsigned t0;
    int unsigned     n;
    t0 = env.t;
    n  = 0;
    while (n < 80) begin
      @(env.tick_ev);
      n = env.quiet() ? n + 1 : 0;
      if (env.t > t0 + phase_limit) begin
        env.report(link_log::phase);
        link_log::fail($sformatf(
                       "link not quiet after %0d cycles (A bodies %0d/%0d, B %0d/%0d)",
                       phase_limit,
                       env.sb[0].exp_bodies.size(),
                       env.sb[0].exp_entries.size(),
                       env.sb[1].exp_bodies.size(),
                       env.sb[1].exp_entries.size()
                       ));
      end
    end
  endtask

  function void begin_phase(string name);
    link_log::phase = name;
    link_log::note("begins");
    env.clear_counts();
    for (int d = 0; d < 2; d++) begin
      env.ch[d].rules.delete();
      env.ch[d].p_corrupt = 0;
      env.ch[d].p_drop_data = 0;
      env.ch[d].p_drop_ctrl = 0;
      env.ch[d].drop_all = 1'b0;
      env.ch[d].corrupt_null = 1'b0;
      env.ch[d].corrupt_seen1 = 1'b0;
      env.m[d].strict_retrain = 1'b0;
      env.gen[d].full_load = 1'b0;
      env.gen[d].p_bubble = 0;
      env.gen[d].p_start = 300;
      env.cr[d].grow_en = 1'b0;
      env.slot_ready[d] = 1'b1;
    end
  endfunction

  task automatic end_phase();
    // Random faults stop once the traffic is through, so that nothing is in error at the end.
    while (!env.gen[0].idle() || !env.gen[1].idle() || env.sb[0].exp_bodies.size() > 0 ||
           env.sb[1].exp_bodies.size() > 0)
      @(env.tick_ev);
    for (int d = 0; d < 2; d++) begin
      env.ch[d].p_corrupt = 0;
      env.ch[d].p_drop_data = 0;
      env.ch[d].p_drop_ctrl = 0;
      env.cr[d].grow_en = 1'b0;
    end
    wait_quiet();
    env.check_counts(link_log::phase);
    for (int x = 0; x < 2; x++) begin
      if (!env.cr[x].fe_suspend) env.cr[x].check_quiet(env.out[1-x].fe_credit);
      if (!env.ch[x].rules_done())
        link_log::fail($sformatf("channel %0d: a directed fault never found its flit", x));
    end
    env.report(link_log::phase);
    link_log::note("passed");
  endtask

  // Applies delays and tuning values; only while the channels are empty.
  function void set_delay(int unsigned d_ab, int unsigned d_ba);
    env.ch[0].delay = d_ab;
    env.ch[1].delay = d_ba;
    env.set_win();
  endfunction

  function void set_tuning(int unsigned timer, int unsigned limit, int unsigned cc,
                           int unsigned ct);
    env.replay_timer   = timer;
    env.replay_limit   = limit;
    env.ack_coal_count = cc;
    env.ack_coal_timer = ct;
    env.set_win();
  endfunction

  task automatic fresh_link();
    env.link_reset(2'b11, 1'b1, 40);
    wait_cycles(2);
    wait_init();
  endtask

  function void expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) link_log::fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endfunction

  // From a NACK flit's last row at the sender's gys_rx_check to the first row of the replay
  // taken by the channel: 3 cycles of receive check, up to ROWS_PER_FLIT - 1 cycles of wait
  // for the framer boundary, 2 cycles from the decision to the row output (pace 1).
  function void check_nack_to_replay(string name);
    int unsigned lat_bound;
    lat_bound = 3 + (g.rows - 1) + 2;
    link_log::measured(name, env.m[0].lat_max, "lane_cycles", $sformatf("<= %0d", lat_bound));
    if (env.m[0].lat_n == 0) link_log::fail($sformatf("%s: no replay after a NACK", name));
    if (env.m[0].lat_max > lat_bound)
      link_log::fail($sformatf("%s: %0d lane cycles, bound %0d", name, env.m[0].lat_max, lat_bound
                     ));
  endfunction

  // ---------------------------------------------------------------------------------------
  task automatic t_init();
    begin_phase("init");
    set_delay(link_log::range(1, 60), link_log::range(1, 60));
    fresh_link();
    end_phase();
    for (int x = 0; x < 2; x++) if (env.kinds[x][FK_INIT] == 0) link_log::fail("no CK_INIT sent");
  endtask

  task automatic t_basic();
    begin_phase("basic");
    for (int x = 0; x < 2; x++) begin
      env.gen[x].budget   = socket ? 300 : 100;
      env.gen[x].p_start  = 250;
      env.gen[x].p_bubble = 60;
      env.cr[x].grow_en   = 1'b1;
    end
    end_phase();
    for (int x = 0; x < 2; x++) begin
      expect_eq("replays without errors", env.c[x].replay, 0);
      expect_eq("NACKs without errors", env.c[x].nack_req, 0);
      expect_eq("timer expiries without errors", env.c[x].timer, 0);
    end
  endtask

  // Full load both ways, channel round trip 100 lane cycles; returns the cycles from the
  // link reset to the last slot of the N-th A-to-B flit at B.
  task automatic perf_run(bit with_err, int unsigned n, int unsigned bad_seq,
                          output longint unsigned cycles);
    longint unsigned t0;
    set_delay(50, 50);
    set_tuning(1024, 4, 4, 32);
    env.link_reset(2'b11, 1'b1, 40);
    t0 = env.t;
    for (int x = 0; x < 2; x++) begin
      env.gen[x].full_load = 1'b1;
      env.gen[x].budget = n;
      env.cr[x].grow_en = 1'b0;
    end
    if (with_err) env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, bad_seq, 1);
    wait_cycles(2);
    while (env.sb[0].n_accepted < n || env.sb[0].exp_entries.size() > 0) begin
      @(env.tick_ev);
      if (env.t > t0 + phase_limit) link_log::fail("full-load run did not finish");
    end
    cycles = env.sb[0].last_entry_t - t0;
    end_phase();
  endtask

  task automatic t_perf();
    longint unsigned c_clean;
    longint unsigned c_err;
    longint signed   cost;
    int unsigned     n;
    int unsigned     bound;
    int unsigned     rate_bound;
    longint unsigned rate;
    n = socket ? 300 : 100;
    begin_phase("perf_clean");
    perf_run(1'b0, n, 0, c_clean);
    // One flit per ROWS_PER_FLIT lane cycles, plus the link init and one round trip spread over
    // the run. At TESTCHIP the 8-flit replay window is shorter than the ACK round trip, so the
    // sender waits on the window: about one window per round trip of 200 lane cycles.
    rate = (c_clean * 1000) / n;
    rate_bound = socket ? 5000 : 30000;
    link_log::measured("full_load_cycles_per_1000_flits", rate, "lane_cycles", $sformatf(
                       "<= %0d", rate_bound));
    if (rate > rate_bound)
      link_log::fail($sformatf(
                     "full load took %0d lane cycles per 1000 flits, bound %0d", rate, rate_bound));
    begin_phase("perf_err");
    perf_run(1'b1, n, socket ? 60 : 30, c_err);
    cost = longint'(c_err) - longint'(c_clean);
    check_nack_to_replay("nack_to_replay_cycles");
    expect_eq("B error episodes", env.m[0].r_episode, 1);
    expect_eq("B NACK requests", env.c[1].nack_req, 1);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 1);
    expect_eq("A replays", env.c[0].replay, 1);
    expect_eq("A timer expiries", env.c[0].timer, 0);
    expect_eq("retrain requests", env.c[0].retrain_req + env.c[1].retrain_req, 0);
    // Target: 100 + 40 lane cycles at the 4-row flit. A 16-row flit adds its longer flit
    // time at the two flit boundaries and the two CRC checks of the NACK loop.
    bound = 140 + 4 * (g.rows - 4);
    link_log::measured("corrupt_flit_cost_cycles", cost, "lane_cycles", $sformatf(
                       "<= %0d, round trip 100 + %0d", bound, bound - 100));
    if (cost > longint'(bound))
      link_log::fail($sformatf("one corrupted flit cost %0d lane cycles, bound %0d", cost, bound));
  endtask

  // A data flit lost, the NACK for it lost: the replay timer recovers. In the timer's replay
  // the next flit is corrupted: its NACK reaches A while A is still replaying.
  task automatic t_lost_nack();
    begin_phase("lost_nack");
    set_delay(8, 8);
    set_tuning(400, 4, 4, 32);
    fresh_link();
    env.gen[0].full_load = 1'b1;
    env.gen[0].budget = socket ? 200 : 60;
    env.ch[0].add_rule(link_channel::FATE_DROP, FK_DATA, 20, 1);
    env.ch[1].add_rule(link_channel::FATE_DROP, FK_NACK, 0, 1);
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, 21, 2);
    end_phase();
    expect_eq("B error episodes", env.m[0].r_episode, 2);
    expect_eq("B NACKs sent", env.c[1].nack_sent, 2);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 1);
    expect_eq("A timer expiries", env.c[0].timer, 1);
    expect_eq("A replays", env.c[0].replay, 2);
    expect_eq("A replays started by the timer", env.m[0].s_runs_timer, 1);
    expect_eq("NACKs received during a replay", env.m[0].s_nack_in_replay, 1);
    check_nack_to_replay("lost_nack_nack_to_replay_cycles");
  endtask

  // The channel drops everything: the replay count reaches replay_limit, a retrain follows,
  // CK_RESYNC first, then the replay.
  task automatic t_retrain();
    int unsigned limit;
    begin_phase("retrain");
    limit = 3;
    set_delay(20, 20);
    set_tuning(400, limit, 4, 32);
    fresh_link();
    env.m[0].strict_retrain = 1'b1;
    env.gen[0].full_load = 1'b1;
    env.gen[0].budget = socket ? 150 : 50;
    while (env.m[0].s_new < (socket ? 30 : 12)) @(env.tick_ev);
    env.ch[0].drop_all = 1'b1;
    env.ch[1].drop_all = 1'b1;
    while (env.rt_state == link_env::RT_IDLE) begin
      @(env.tick_ev);
      if (env.t > env.lanes_up_t + phase_limit) link_log::fail("no retrain requested");
    end
    env.ch[0].drop_all = 1'b0;
    env.ch[1].drop_all = 1'b0;
    end_phase();
    expect_eq("A retrain requests", env.c[0].retrain_req, 1);
    expect_eq("B retrain requests", env.c[1].retrain_req, 0);
    expect_eq("A timer expiries", env.c[0].timer, limit);
    expect_eq("retrains", env.n_retrains, 1);
    expect_eq("A CK_RESYNC sent", env.kinds[0][FK_RESYNC], 1);
    expect_eq("B CK_RESYNC sent", env.kinds[1][FK_RESYNC], 1);
    expect_eq("A replays after the retrain", env.m[0].s_runs_resync, 1);
  endtask

  // Long random traffic with every fault, across the sequence-number wrap.
  task automatic t_random();
    begin_phase("random");
    set_delay(link_log::range(1, 80), link_log::range(1, 80));
    env.ch[0].pace = (!socket || link_log::chance(500)) ? 1 : 2;
    env.ch[1].pace = env.ch[0].pace;
    env.ch[0].am_every = link_log::chance(500) ? 8 : 0;
    env.ch[1].am_every = env.ch[0].am_every;
    set_tuning(link_log::range(600, 1200), 4, link_log::range(1, 16), link_log::range(8, 64));
    link_log::note($sformatf(
                   "delays %0d %0d pace %0d am %0d timer %0d coal %0d/%0d",
                   env.ch[0].delay,
                   env.ch[1].delay,
                   env.ch[0].pace,
                   env.ch[0].am_every,
                   env.replay_timer,
                   env.ack_coal_count,
                   env.ack_coal_timer
                   ));
    for (int d = 0; d < 2; d++) begin
      env.ch[d].p_corrupt = 8;
      env.ch[d].corrupt_null = 1'b1;
      env.ch[d].p_drop_data = 4;
      env.ch[d].p_drop_ctrl = 20;
      env.gen[d].p_start = link_log::range(200, 1000);
      env.gen[d].p_bubble = 30;
      env.cr[d].grow_en = 1'b1;
    end
    env.gen[0].budget = 1300;
    env.gen[1].budget = socket ? 600 : 250;
    // One flit 1100 SEQs ahead (after the wrap) is always corrupted on its first sending.
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(env.m[0].next_new, 1100), 1);
    end_phase();
    if (env.m[0].new_total <= SEQ_MOD) link_log::fail("sequence numbers did not wrap");
    if (env.m[0].s_wrap_runs == 0) link_log::fail("no replay after the sequence-number wrap");
    env.ch[0].pace = 1;
    env.ch[1].pace = 1;
    env.ch[0].am_every = 0;
    env.ch[1].am_every = 0;
    set_tuning(1024, 4, 4, 32);
  endtask

  // i_slot_ready low while entries are offered: each is lost and counted.
  task automatic t_overflow();
    begin_phase("overflow");
    set_delay(10, 10);
    env.gen[0].full_load = 1'b1;
    env.gen[0].budget = 40;
    while (env.sb[0].n_entries < 10) @(env.tick_ev);
    // Low for six cycles, and on until an entry was offered meanwhile: a 16-row flit with few
    // slots leaves gaps longer than six cycles between entries.
    env.slot_ready[1] = 1'b0;
    wait_cycles(6);
    for (int n = 0; n < 40 * g.rows && env.ovf_exp[1] == 0; n++) @(env.tick_ev);
    env.slot_ready[1] = 1'b1;
    end_phase();
    if (env.ovf_exp[1] == 0) link_log::fail("no entry offered while i_slot_ready was low");
    link_log::measured("overflow_entries", env.ovf_exp[1], "entries", $sformatf(
                       "equal to o_evt_slot_overflow, %0d", env.c[1].ovf));
  endtask

  // B alone takes a link reset under traffic: A sees CK_INIT with SEEN = 0, reports a far-end
  // reset and is reset in turn; the link initializes again and traffic resumes.
  task automatic t_far_reset();
    begin_phase("far_reset");
    set_delay(link_log::range(5, 40), link_log::range(5, 40));
    for (int x = 0; x < 2; x++) begin
      env.gen[x].budget  = socket ? 200 : 60;
      env.gen[x].p_start = 500;
      env.cr[x].grow_en  = 1'b1;
    end
    while (env.m[0].s_new < 30) @(env.tick_ev);
    env.link_reset(2'b10, 1'b0, 0);
    end_phase();
    expect_eq("A far-end resets", env.c[0].far_reset, 1);
    expect_eq("B far-end resets", env.c[1].far_reset, 0);
  endtask

  task automatic t_reset_traffic();
    begin_phase("reset_traffic");
    for (int x = 0; x < 2; x++) begin
      env.gen[x].budget   = socket ? 200 : 60;
      env.gen[x].p_start  = 600;
      env.cr[x].grow_en   = 1'b1;
      env.ch[x].p_corrupt = 10;
    end
    while (env.m[0].s_new < 40) @(env.tick_ev);
    env.link_reset(2'b11, 1'b1, 60);
    wait_cycles(2);
    wait_init();
    end_phase();
    expect_eq("far-end resets", env.c[0].far_reset + env.c[1].far_reset, 0);
  endtask

  // +skip=<name> leaves one sequence out (a debugging aid; the runs use none).
  function bit skip(string name);
    string s;
    if ($value$plusargs("skip=%s", s)) return s == name;
    return 1'b0;
  endfunction

  // +test=<name> runs link init and then that directed test only; without it every sequence
  // runs in order.
  task automatic run();
    string name;
    if ($value$plusargs("test=%s", name)) begin
      t_init();
      case (name)
        "fec": begin
          // The FEC-mode verdict test alone (link_test_fec).
          link_test_fec fec;
          fec = new(env, this);
          fec.run();
        end
        "fec_lanes_down": begin
          // FEC mode, the lanes going down at a copy's last row (link_test_fec).
          link_test_fec fec;
          fec = new(env, this);
          fec.run_lanes_down();
        end
        "retrain_end": begin
          link_test_rt rt;
          rt = new(env, this);
          rt.run();
        end
        "ct": begin
          // The receive check in cut-through (link_test_ct).
          link_test_ct ct;
          ct = new(env, this);
          ct.run();
        end
        "ct_episode": begin
          // Cut-through, error episodes at full load (link_test_ct).
          link_test_ct ct;
          ct = new(env, this);
          ct.run_episode();
        end
        "init_race": begin
          // Link-init handshake after a link reset on an idle link (link_test_init).
          link_test_init ir;
          ir = new(env, this);
          ir.run();
        end
        "init_lost_seen1": begin
          // A initialized, B not (A's CK_INIT with SEEN = 1 lost), then a retrain
          // (link_test_init).
          link_test_init ir;
          ir = new(env, this);
          ir.run_lost_seen1();
        end
        "retrain_flush": begin
          // Flit events at retrains under load (link_test_flush).
          link_test_flush fl;
          fl = new(env, this);
          fl.run();
        end
        default: link_log::fail($sformatf("unknown test %s", name));
      endcase
      return;
    end
    t_init();
    if (!skip("basic")) t_basic();
    if (!skip("perf")) t_perf();
    if (!skip("lost_nack")) t_lost_nack();
    if (!skip("retrain")) t_retrain();
    if (!skip("random")) t_random();
    if (!skip("overflow")) t_overflow();
    if (!skip("far_reset")) t_far_reset();
    if (!skip("reset_traffic")) t_reset_traffic();
    if (!skip("inject")) begin
      link_test_inj inj;
      inj = new(env, this);
      inj.run();
    end
  endtask

endclass
