// link_test_rt: retrain ends at every phase of the flit grid (+test=retrain_end). Both ends send at
// full load over a short channel; the bench starts each retrain itself, k lane cycles after the
// first row of a flit of A on the wire, keeps the lanes up for a drain time and down for a down
// time, then raises them with i_retrain low. Per repetition the fall of i_retrain comes at every
// offset of the flit time from that first row (k drawn, drain 0 to a flit time + 2, drain + down up
// to two flit times), so it falls inside and after the drain of a new flit cut by the lanes going
// down; then one retrain per offset k with a drain of a flit time + 2 and 200 cycles down. Two
// sequences: full width (the bodies come in at the rate the rows leave) and half width (the stage
// fills). Before each retrain A holds unacknowledged flits and both ends' grants grow past the
// credit-flit threshold, so a credit request, the replay, staged new data (every retrain at half
// width) and an ACK all compete with CK_RESYNC for the first boundary. Checks, from the wire: after
// each retrain the first non-null flit of each end is CK_RESYNC (link_env), within the replay
// bound; the replay of every outstanding flit comes before any new SEQ (link_ref_model); no error
// episode, NACK or timer expiry (the receiver drops the partial flit and go-back-N leaves no gap);
// one CK_RESYNC per retrain and end, and a replay after every retrain that left flits outstanding
// unless ACKs released them first; every body taken sent once as a new flit and accepted once,
// every slot delivered once in order (scoreboards, counts at the end of each sequence).
class link_test_rt;

  link_env         env;
  link_test        t;
  bit              socket;
  // Per sequence: flit time, retrains, retrains with flits outstanding (per end), with the
  // credit request, flits outstanding and new data at A, offsets hit, slowest CK_RESYNC.
  int unsigned     fl;
  int unsigned     bodies_min;  // bodies taken and not sent before a retrain starts
  int unsigned     n_rt;
  int unsigned     n_out                                                            [2];
  int unsigned     n_req;
  int unsigned     n_out_a;
  int unsigned     n_data;
  bit              phase_hit                                                        [$];
  longint unsigned resync_max;

  function new(link_env env_i, link_test t_i);
    env = env_i;
    t = t_i;
    socket = (env.g.rows == 4);
  endfunction

  function void expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) link_log::fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endfunction

  // Waits until settled(), failing after limit cycles.
  task automatic wait_settled(string what, int unsigned limit);
    longint unsigned t0;
    t0 = env.t;
    while (!settled()) begin
      @(env.tick_ev);
      if (env.t > t0 + limit)
        link_log::fail($sformatf("%s: not settled after %0d cycles", what, limit));
    end
  endtask

  // The retrain is over at both ends: CK_RESYNC seen, the replay after it started or not
  // needed, no replay under way.
  function bit settled();
    if (env.rt_state != link_env::RT_IDLE || env.retrain || !env.lanes_up) return 1'b0;
    for (int x = 0; x < 2; x++) begin
      if (env.resync_wait[x] || env.m[x].pend_resync || env.m[x].in_run) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Unacknowledged flits of A, and bodies taken beyond the flits on their way to the wire.
  function bit ready_to_cut();
    return (env.m[0].outstanding() > 0) && (env.sb[0].exp_bodies.size() >= bodies_min);
  endfunction

  // One retrain: k cycles after a first row of A on the wire, drain cycles with the lanes up,
  // down cycles with the lanes down.
  task automatic one_retrain(int unsigned k, int drain, int unsigned down);
    longint unsigned t0;
    longint unsigned t_first;
    int unsigned     n_first0;
    int unsigned     queued;
    t0 = env.t;
    while (!ready_to_cut()) begin
      @(env.tick_ev);
      if (env.t > t0 + 20 * fl + 400)
        link_log::fail($sformatf(
                       "A: no flit outstanding with %0d bodies queued (%0d outstanding, %0d)",
                       bodies_min,
                       env.m[0].outstanding(),
                       env.sb[0].exp_bodies.size()
                       ));
    end
    // Align on the next first row of A on the wire, then k cycles.
    n_first0 = env.ch[0].n_first;
    while (env.ch[0].n_first == n_first0) begin
      @(env.tick_ev);
      if (env.t > t0 + 40 * fl + 800) link_log::fail("A: no flit started on the wire");
    end
    t_first = env.t;
    t.wait_cycles(k);
    env.train_time = down;
    for (int x = 0; x < 2; x++) env.cr[x].bump(env.t + 2, env.cr[x].thresh + 16);
    env.start_retrain(1'b1, drain);
    if (env.rt_state == link_env::RT_IDLE) link_log::fail("retrain did not start");
    while (env.rt_state != link_env::RT_IDLE) @(env.tick_ev);
    n_rt++;
    phase_hit[(env.rt_end_t-t_first)%fl] = 1'b1;
    for (int x = 0; x < 2; x++) if (env.rt_out[x] > 0) n_out[x]++;
    // What competes with CK_RESYNC at A at the end of the retrain: the credit request, the
    // replay of the flits outstanding, and new data: bodies taken beyond the flits the retrain
    // cut on the wire or discarded before it (those hold a SEQ already), a lower bound.
    queued = (env.rt_bodies[0] > env.rt_cut[0] + env.rt_lost[0]) ?
        (env.rt_bodies[0] - env.rt_cut[0] - env.rt_lost[0]) : 0;
    if (env.rt_req[0]) n_req++;
    // Unacknowledged flits in A's replay buffer: seen whole on the wire and not acknowledged
    // (model), or a data flit cut on the wire (it holds a SEQ).
    if ((env.rt_out[0] > 0) || (env.rt_cut_data[0] > 0)) n_out_a++;
    if (queued > 0) n_data++;
    if (link_log::verbose > 0)
      link_log::note($sformatf(
                     "k %0d drain %0d down %0d: A out %0d bodies %0d cut %0d lost %0d req %0d",
                     k,
                     drain,
                     down,
                     env.rt_out[0],
                     env.rt_bodies[0],
                     env.rt_cut[0],
                     env.rt_lost[0],
                     env.rt_req[0]
                     ));
    wait_settled("retrain end", 2 * env.m[0].rep_bound + 8 * fl);
    for (int x = 0; x < 2; x++) begin
      if (env.resync_t[x] < env.rt_end_t) link_log::fail("CK_RESYNC time before the retrain end");
      if (env.resync_t[x] - env.rt_end_t > resync_max) resync_max = env.resync_t[x] - env.rt_end_t;
    end
  endtask

  // One sequence at channel pace p (1: full width, 2: half width, which pulls rows at half the
  // rate the bodies come in, so the stage fills): reps retrains per offset of the fall; with
  // long_down, one per start offset k with the lanes down for 200 cycles. With full,
  // every retrain must find new data queued at A.
  task automatic sweep(string name, int unsigned p, int unsigned reps, bit long_down, bit full);
    int unsigned taken0[2];
    t.begin_phase(name);
    env.ch[0].pace = p;
    env.ch[1].pace = p;
    t.set_delay(link_log::range(4, 24), link_log::range(4, 24));
    t.set_tuning(4000, 4, 2, 16);
    t.fresh_link();
    fl = env.g.rows * p;
    bodies_min = full ? 3 : 1;
    link_log::note(
        $sformatf("delays %0d %0d, pace %0d, flit time %0d", env.ch[0].delay, env.ch[1].delay, p, fl
        ));
    for (int x = 0; x < 2; x++) begin
      taken0[x] = env.gen[x].n_taken;
      env.gen[x].full_load = 1'b1;
      env.gen[x].budget = 1_000_000;
      n_out[x] = 0;
    end
    phase_hit.delete();
    for (int i = 0; i < fl; i++) phase_hit.push_back(1'b0);
    n_rt = 0;
    n_req = 0;
    n_out_a = 0;
    n_data = 0;
    resync_max = 0;
    while (env.m[0].s_new < 20 || env.m[1].s_new < 20) @(env.tick_ev);
    // The fall comes k + drain + down + 2 cycles after the first row the retrain is aligned
    // on: per repetition every offset f of the flit time, from a start offset k drawn, with
    // drain + down of f - k - 2 modulo the flit time, plus a flit time in half of them.
    for (int r = 0; r < reps; r++) begin
      for (int unsigned f = 0; f < fl; f++) begin
        int unsigned k;
        int unsigned len;
        int unsigned drain;
        k = link_log::rnd(fl);
        len = ((f + 2 * fl - k - 2) % fl) + fl * link_log::rnd(2);
        drain = link_log::range(0, (len < fl + 2) ? len : fl + 2);
        one_retrain(k, drain, len - drain);
      end
    end
    // Retrains as gys_train makes them: the lanes down once the flit on the wire is done (a
    // flit time and two cycles: one started as i_retrain rises may be cut), training time down.
    if (long_down) for (int unsigned k = 0; k < fl; k++) one_retrain(k, fl + 2, 200);
    env.train_time = 200;
    for (int x = 0; x < 2; x++) env.gen[x].budget = 0;
    t.end_phase();
    // Counts: every retrain, its CK_RESYNC at both ends, its replay.
    expect_eq("retrains", env.n_retrains, n_rt);
    for (int x = 0; x < 2; x++) begin
      string who;
      who = (x == 0) ? "A" : "B";
      expect_eq({who, " CK_RESYNC sent"}, env.kinds[x][FK_RESYNC], n_rt);
      expect_eq({who, " replays after a retrain (or outstanding flits released by ACKs)"},
                env.m[x].s_runs_resync + env.m[x].s_resync_acked, n_out[x]);
      expect_eq({who, " replays started by a NACK"}, env.m[x].s_runs_nack, 0);
      expect_eq({who, " timer expiries"}, env.c[x].timer, 0);
      expect_eq({who, " retrain requests"}, env.c[x].retrain_req, 0);
      expect_eq({who, " error episodes at the far end (model)"}, env.m[x].r_episode, 0);
      expect_eq({who, " bodies taken, sent as new flits"}, env.sb[x].n_new,
                env.gen[x].n_taken - taken0[x]);
      expect_eq({who, " new flits, accepted at the far end"}, env.sb[x].n_accepted,
                env.sb[x].n_new);
    end
    // Every retrain had a credit request and flits outstanding at A, and new data queued at
    // half width (at full width in some of them: the bodies come in at the pull rate); the
    // falls hit every offset of the flit time.
    expect_eq("retrains with a credit request at A", n_req, n_rt);
    expect_eq("retrains with flits outstanding at A", n_out_a, n_rt);
    if (full) expect_eq("retrains with new data queued at A", n_data, n_rt);
    else if (n_data == 0) link_log::fail("no retrain with new data queued at A");
    foreach (phase_hit[i])
      if (!phase_hit[i]) link_log::fail($sformatf("no retrain fell at offset %0d of the flit", i));
    link_log::measured({name, "_retrains"}, n_rt, "retrains", $sformatf(
                       "falls at each of %0d offsets, %0d with new data queued", fl, n_data));
    link_log::measured({name, "_resync_max_cycles"}, resync_max, "lane_cycles", $sformatf(
                       "<= %0d", env.m[0].rep_bound));
    for (int x = 0; x < 2; x++)
      link_log::measured($sformatf("%s_replays_%s", name, (x == 0) ? "A" : "B"),
                         env.m[x].s_runs_resync, "replays", $sformatf(
                         "%0d retrains with flits outstanding, %0d released by ACKs first",
                         n_out[x],
                         env.m[x].s_resync_acked
                         ));
    env.ch[0].pace = 1;
    env.ch[1].pace = 1;
    t.set_tuning(1024, 4, 4, 32);
  endtask

  task automatic run();
    sweep("retrain_end", 1, socket ? 10 : 3, 1'b1, 1'b0);
    sweep("retrain_end_half", 2, socket ? 10 : 3, 1'b0, 1'b1);
  endtask

endclass
