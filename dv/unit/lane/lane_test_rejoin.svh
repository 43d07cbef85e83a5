// lane_test_rejoin: lanes failed at both ends, and when they come back without software (unit
// page train, Enabled lanes, Return to full width, Far-end return; registers page, LANE_ENABLE).
// Random traffic both ways, lossy scoreboards; the sources idle at a far-end reset.
// * J_ENABLE (enable_far_reset): B enables fewer lanes than A (TESTCHIP 0x001 against 0x007,
//   SOCKET 0x1CF against 0x1FF), transmit ready low at both ends for TXR_LOW cycles first. Up
//   on B's lanes, A fails the others NO_TRAIN, no retrain for twice the return time. B takes a
//   far-end reset (one-cycle i_far_reset), its enabled set becoming A's in its o_link_rst_n low
//   window with the lanes up: B retrains from S_UP with LANE_ENABLE, generation one step on; A
//   with FAR_TS1; full width, no lane failed within ENABLE_MAX, no retrain for QUIET_CYCLES.
// * J_BOTH_WAIT (both_wait): spare disabled, full width. TS of a used lane p unreadable both
//   ways (pattern spoiled, lock kept); A's software retrains and both fail p (NO_TRAIN or
//   FAR_REQ). Healed, p returns without a clear: the first end to retrain names RETURN, at least
//   RETURN_CYCLES after it came up, the other RETURN or FAR_TS1; full width within HEAL_MAX.
//   After clears at both ends p is spoiled again: over HOLD_WINDOW each end retrains HOLD_MIN
//   to HOLD_MAX times (RETURN or FAR_TS1); healed, p is back within HEAL2_MAX.
// * J_DISABLE (disable_failed): spare disabled. B's software fails p, A fails it NO_TRAIN; A
//   takes p out of its enabled set at a far-end reset (retrain LANE_ENABLE), then B clears and
//   fails p NO_TRAIN: A sends the plain LIDLE on its disabled lane, so no retrain at either end
//   for QUIET_CYCLES + 2 x RETURN_CYCLES.
class lane_test_rejoin extends lane_test_ctl;

  typedef enum int {
    J_ENABLE,
    J_BOTH_WAIT,
    J_DISABLE
  } rejoin_e;

  localparam bit [3:0] S_UP = 4'd8;
  localparam bit [3:0] S_DRAIN = 4'd9;
  // Samples of S_DRAIN after its entry at which the retrain cause (registered with the retrain
  // event) is read.
  localparam int unsigned CAUSE_AGE = 4;
  // B's change of its enabled set to its retrain: a few registers (the bench's input register,
  // the change flag, the state machine); room for one that waits for the end of the 16-cycle
  // link-reset window.
  localparam int unsigned RETRAIN_LAT = 40;
  // B's change to both ends up at full width: B's retrain, A's on B's TS1 and one training
  // (about 700 lane cycles: unit page, latency from each retrain cause to lanes up).
  localparam int unsigned ENABLE_MAX = 6000;
  localparam int unsigned QUIET_CYCLES = 3000;
  // Transmit ready low at both ends after the block reset: every lane sends LIDLE, so each end
  // has block lock on every lane before training starts and A finds B's disabled lanes locked
  // but not trained (NO_TRAIN). Without it A's lock on them may come after its join end (a lock
  // search over the 66 bit offsets): NO_LOCK, an own-wire reason, returned by A's count.
  localparam int unsigned TXR_LOW = 2000;
  // Heal to full width in both_wait: the count runs from the lanes up before the heal, so at
  // most RETURN_CYCLES of it (the first return since the block reset: no hold-off), the lock
  // allowance and one retrain with its training. Well below a second round, which needs 8,192
  // more cycles of count.
  localparam int unsigned HEAL_MAX = 12000;
  // The spoiled lane after the clear: rounds of return and new failure. Each round is one
  // retrain from S_UP at each end (the first count at RETURN_CYCLES retrains with RETURN, the
  // other end retrains on its TS1 and, its count past half, takes the lane in the same retrain).
  // The k-th return of an end needs 4096 x 2^min(k-1, 3) cycles of its count after the clear.
  // Fastest rounds (a lane taken at the far end's return not raising that end's hold-off):
  // 4096, 4096, 8192, 8192, 16384 cycles of count, 24,576 for four rounds and 40,960 for five;
  // so at most four in HOLD_WINDOW. Slowest (every round raising both): 4096, 8192 and 16384,
  // 28,672 for three rounds plus three trainings; at least two.
  localparam int unsigned HOLD_WINDOW = 40000;
  localparam int unsigned HOLD_MIN = 2;
  localparam int unsigned HOLD_MAX = 4;
  // Heal to full width after the window: the count at the slowest hold-off (every eighth
  // cycle, 32,768 cycles) and one retrain with its training.
  localparam int unsigned HEAL2_MAX = 8 * RETURN_CYCLES + 3000;

  rejoin_e j;
  // Monitor of both ends at each cycle of A: every entry to S_DRAIN (a retrain from S_UP) with
  // its cycle, the cycles spent in S_UP before it, the retrain cause and the end's generation.
  bit mon_on;
  bit [3:0] prev_st[2];
  longint unsigned up_t[2];
  int unsigned age[2];
  longint unsigned drain_t[2][$];
  longint unsigned drain_dwell[2][$];
  bit [3:0] drain_cause[2][$];
  bit [7:0] drain_lsg[2][$];

  function new(lane_env e, virtual lane_clk_if v, string n, rejoin_e mode);
    super.new(e, v, n, M_FORCE);
    j = mode;
  endfunction

  function void watch_end(int e);
    bit [3:0] st;
    st = env.out[e].state;
    if (st == S_DRAIN && prev_st[e] != S_DRAIN) begin
      drain_t[e].push_back(lane_log::cyc);
      drain_dwell[e].push_back(lane_log::cyc - up_t[e]);
      drain_cause[e].push_back(RC_NONE);
      drain_lsg[e].push_back(env.out[e].lsg);
      age[e] = 0;
    end
    if (st == S_DRAIN && age[e] < CAUSE_AGE) begin
      age[e]++;
      if (age[e] == CAUSE_AGE) begin
        drain_cause[e][drain_cause[e].size()-1] = env.out[e].retrain_cause;
        drain_lsg[e][drain_lsg[e].size()-1] = env.out[e].lsg;
        lane_log::note($sformatf(
                       "end %0d retrains from S_UP (%0d cycles up), cause %0d, generation %0d",
                       e,
                       drain_dwell[e][drain_dwell[e].size()-1],
                       env.out[e].retrain_cause,
                       env.out[e].lsg
                       ));
      end
    end
    if (st == S_UP && prev_st[e] != S_UP) up_t[e] = lane_log::cyc;
    prev_st[e] = st;
  endfunction

  task monitor();
    for (int e = 0; e < 2; e++) begin
      prev_st[e] = env.out[e].state;
      up_t[e] = lane_log::cyc;
      age[e] = CAUSE_AGE;
    end
    while (mon_on) begin
      cycles(1);
      for (int e = 0; e < 2; e++) watch_end(e);
    end
  endtask

  // Up in S_UP at the widest width of the enabled lanes both ways, no lane failed.
  function bit full_clean(int e);
    bit [1:0] w;
    w = 2'(log2w(env.nlanes));
    return env.out[e].lanes_up && env.out[e].state == S_UP && env.out[e].tx_width == w &&
        env.out[e].rx_width == w && env.out[e].lane_failed == '0;
  endfunction

  function bit both_full();
    return full_clean(0) && full_clean(1);
  endfunction

  function string end_str(int e);
    return $sformatf(
        "%s state %0d up %0d x%0d/x%0d failed %b reasons %h, %0d retrains from S_UP, cause %0d",
        (e == 0) ? "A" : "B",
        env.out[e].state,
        env.out[e].lanes_up,
        1 << env.out[e].tx_width,
        1 << env.out[e].rx_width,
        env.out[e].lane_failed,
        env.out[e].lane_fail_reason,
        drain_t[e].size(),
        env.out[e].retrain_cause
    );
  endfunction

  // Waits at most lim cycles until both ends are up at full width with no lane failed. The
  // expected map becomes the full set once both ends have retrained since the marks k0 and k1
  // (retrains from S_UP) and both transmit taps have left data mode.
  task wait_full(int unsigned lim, int unsigned k0, int unsigned k1, string what);
    bit mapped;
    int unsigned c;
    mapped = 0;
    c = 0;
    while (!(mapped && both_full())) begin
      cycles(1);
      c++;
      if (!mapped && drain_t[0].size() > k0 && drain_t[1].size() > k1 && !env.tap[0].in_data &&
          !env.tap[1].in_data) begin
        env.expect_map(en);
        mapped = 1;
      end
      if (c > lim) begin
        lane_log::fail($sformatf(
                       "not up at full width with no lane failed %0d cycles after %s: %s; %s",
                       lim,
                       what,
                       end_str(
                           0
                       ),
                       end_str(
                           1
                       )
                       ));
      end
    end
  endtask

  // No retrain at either end and the failed sets as given, for n cycles.
  task quiet(int unsigned n, bit [3:0] ra[MAXP], bit [3:0] rb[MAXP], string what);
    int unsigned k[2];
    int unsigned r[2];
    lane_log::phase = what;
    for (int e = 0; e < 2; e++) begin
      k[e] = drain_t[e].size();
      r[e] = env.cnt[e].retrain;
    end
    for (int unsigned i = 0; i < n; i += 100) begin
      cycles(100);
      for (int e = 0; e < 2; e++) begin
        if (drain_t[e].size() != k[e] || env.cnt[e].retrain != r[e]) begin
          lane_log::fail($sformatf("%s: retrain within %0d cycles: %s", what, i + 100, end_str(e)));
        end
      end
      check_set(0, ra);
      check_set(1, rb);
    end
  endtask

  // Each end holds exactly lane p failed, with a reason that waits on the far end.
  function void check_waiting(int unsigned p, string what);
    bit bad;
    for (int e = 0; e < 2; e++) begin
      for (int q = 0; q < int'(env.nphy); q++) begin
        if (q == int'(p)) begin
          bad = !env.out[e].lane_failed[q] || (env.out[e].lane_fail_reason[q] != R_NO_TRAIN &&
                                               env.out[e].lane_fail_reason[q] != R_FAR_REQ);
        end else begin
          bad = env.out[e].lane_failed[q];
        end
        if (bad) begin
          lane_log::fail($sformatf(
                         "%s: lane %0d: %s; expected only lane %0d failed, NO_TRAIN or FAR_REQ",
                         what,
                         q,
                         end_str(
                             e
                         ),
                         p
                         ));
        end
      end
    end
  endfunction

  // Spoiled TS on both wires of p; A's software retrains: both ends fail p and come up
  // without it.
  task spoil_retrain(int unsigned p, string what);
    int unsigned n0;
    bit [MAXP-1:0] left;
    left = en & ~(MAXP'(1) << p);
    lane_log::phase = what;
    lane_log::note($sformatf("TS on lane %0d spoiled both ways; software retrain at A", p));
    for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit.spoil = 1;
    n0 = env.cnt[0].retrain;
    env.inp[0].sw_retrain = 1;
    cycles(2);
    wait_retrain(0, n0, 8, "the software retrain");
    check_cause(0, RC_SW);
    env.inp[0].sw_retrain = 0;
    follow_map(left);
    wait_up(up_timeout);
    check_trained(left);
    check_waiting(p, what);
  endtask

  // The first retrain of each end since the marks k0 and k1: the end that retrains first names
  // RETURN, having been up for at least RETURN_CYCLES; the other RETURN or FAR_TS1 (its TS1
  // retrain it). One retrain each.
  function void check_return(int unsigned k0, int unsigned k1, string what);
    int f;
    int unsigned k[2];
    k[0] = k0;
    k[1] = k1;
    for (int e = 0; e < 2; e++) begin
      if (drain_t[e].size() != k[e] + 1) begin
        lane_log::fail($sformatf(
                       "%s: %0d retrains from S_UP at %s, expected one",
                       what,
                       drain_t[e].size() - k[e],
                       (e == 0) ? "A" : "B"
                       ));
      end
    end
    f = (drain_t[1][k1] < drain_t[0][k0]) ? 1 : 0;
    // Retrains seen in the same cycle of A: either may have asked.
    if (drain_t[1][k1] == drain_t[0][k0] && drain_cause[0][k0] != RC_RETURN) f = 1;
    lane_log::measured(what, longint'(drain_dwell[f][k[f]]), "cycles", $sformatf(
                       "at least %0d", RETURN_CYCLES));
    if (drain_cause[f][k[f]] != RC_RETURN) begin
      lane_log::fail($sformatf(
                     "%s: the first end to retrain (%s) names cause %0d, expected RETURN",
                     what,
                     (f == 0) ? "A" : "B",
                     drain_cause[f][k[f]]
                     ));
    end
    if (drain_dwell[f][k[f]] < RETURN_CYCLES) begin
      lane_log::fail($sformatf(
                     "%s: %s returned after %0d cycles up, before %0d",
                     what,
                     (f == 0) ? "A" : "B",
                     drain_dwell[f][k[f]],
                     RETURN_CYCLES
                     ));
    end
    if (drain_cause[1-f][k[1-f]] != RC_RETURN && drain_cause[1-f][k[1-f]] != RC_FAR_TS1) begin
      lane_log::fail($sformatf(
                     "%s: %s names cause %0d, expected RETURN or FAR_TS1",
                     what,
                     (f == 0) ? "B" : "A",
                     drain_cause[1-f][k[1-f]]
                     ));
    end
  endfunction

  // End e takes the link-init handshake's link reset (a one-cycle i_far_reset) with its lanes
  // up, and its enabled set becomes en_new in its o_link_rst_n low window, as the register
  // unit applies a link-reset field; t_chg is the cycle of the change. The sources idle around
  // it: the bench's stand-in for gys_replay drops the flit it offers at a link reset, and
  // gys_mlane, still in data mode, takes no flit part-way.
  task far_reset_enable(int e, bit [MAXP-1:0] en_new, output longint unsigned t_chg);
    int unsigned c;
    string who;
    who = (e == 0) ? "A" : "B";
    env.src[0].mode = lane_flit_src::SRC_OFF;
    env.src[1].mode = lane_flit_src::SRC_OFF;
    c = 0;
    while (env.src[0].busy || env.src[1].busy) begin
      cycles(1);
      c++;
      if (c > 200) lane_log::fail("a source still busy 200 cycles after it was stopped");
    end
    cycles(8);
    if (env.out[e].state != S_UP)
      lane_log::fail($sformatf("%s not in S_UP before its far-end reset", who));
    env.inp[e].far_reset = 1;
    c = 0;
    while (env.out[e].link_rst_n) begin
      if (e == 1) cycles_b(1);
      else cycles(1);
      c++;
      if (c > 8) begin
        lane_log::fail($sformatf(
                       "%s's o_link_rst_n not low within 8 cycles of its i_far_reset %s",
                       who,
                       "(the bench's far_reset drives gys_train's i_far_reset)"
                       ));
      end
    end
    if (env.out[e].state != S_UP || !env.out[e].lanes_up) begin
      lane_log::fail($sformatf("%s left S_UP at its far-end reset: %s", who, end_str(e)));
    end
    env.inp[e].cfg.lane_enable[MAXP-1:0] = en_new;
    t_chg = lane_log::cyc;
    lane_log::note($sformatf("%s's enabled lanes become %b in its link-reset window", who, en_new));
    if (e == 1) cycles_b(2);
    else cycles(2);
    if (env.out[e].link_rst_n) begin
      lane_log::fail($sformatf("%s's change came after its link-reset window", who));
    end
    // Traffic again once the link reset is over (gys_replay starts no flit in its reset).
    c = 0;
    while (!env.out[e].link_rst_n) begin
      if (e == 1) cycles_b(1);
      else cycles(1);
      c++;
      if (c > 64) begin
        lane_log::fail($sformatf(
                       "%s's o_link_rst_n still low 64 cycles after its far-end reset", who));
      end
    end
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
  endtask

  // B's enabled lanes in enable_far_reset until its far-end reset.
  function bit [MAXP-1:0] b_enabled();
    if (env.nlanes == 2) return MAXP'(9'h001);
    if (env.nlanes != 8) lane_log::fail("enable_far_reset: no enabled set for this configuration");
    return MAXP'(9'h1CF);
  endfunction

  task enable_far_reset();
    bit [MAXP-1:0] en_b;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    bit [7:0] g0;
    int unsigned c;
    int unsigned k0;
    int unsigned k1;
    longint unsigned t_chg;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    en_b = b_enabled();
    set_lanes(en, 256, 1024);
    env.inp[1].cfg.lane_enable = '0;
    env.inp[1].cfg.lane_enable[MAXP-1:0] = en_b;
    env.expect_map(en_b);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    env.inp[0].phy_tx_ready = '0;
    env.inp[1].phy_tx_ready = '0;
    reset_ends();
    lane_log::phase = "transmit ready low";
    cycles(TXR_LOW);
    for (int e = 0; e < 2; e++) begin
      if (env.out[e].lanes_up || env.out[e].link_rst_n) begin
        lane_log::fail($sformatf("end %0d out of link reset with transmit ready low", e));
      end
      env.inp[e].phy_tx_ready = '1;
    end
    wait_up(up_timeout);
    check_trained(en_b);
    for (int q = 0; q < MAXP; q++) begin
      ra[q] = (en[q] && !en_b[q]) ? R_NO_TRAIN : R_NONE;
      rb[q] = R_NONE;
    end
    check_set(0, ra);
    check_set(1, rb);
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    traffic_check("reduced width", 1000);
    // A lane the far end has disabled is not counted for a return: no retrain.
    quiet(2 * RETURN_CYCLES, ra, rb, "B's lanes disabled");
    lane_log::phase = "far-end reset at B";
    g0 = env.out[1].lsg;
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    far_reset_enable(1, en, t_chg);
    wait_full(ENABLE_MAX, k0, k1, "B's change of its enabled lanes");
    lane_log::measured("enable_to_full_width", longint'(lane_log::cyc - t_chg), "cycles", $sformatf(
                       "at most %0d", ENABLE_MAX));
    // B: a retrain from S_UP at the change, cause LANE_ENABLE, generation one step on from the
    // one A recorded for its failed lanes (B sent no TS since the first training).
    if (drain_t[1][k1] > t_chg + RETRAIN_LAT) begin
      lane_log::fail($sformatf(
                     "B retrained %0d cycles after its change, expected within %0d",
                     drain_t[1][k1] - t_chg,
                     RETRAIN_LAT
                     ));
    end
    if (drain_cause[1][k1] != RC_LANE_ENABLE) begin
      lane_log::fail($sformatf(
                     "B's retrain at its change names cause %0d, expected LANE_ENABLE (%0d)",
                     drain_cause[1][k1],
                     RC_LANE_ENABLE
                     ));
    end
    if (drain_lsg[1][k1] != 8'(g0 + 8'd1) || env.out[1].lsg != 8'(g0 + 8'd1)) begin
      lane_log::fail($sformatf(
                     "B's generation %0d at its retrain and %0d now, expected %0d (one step on)",
                     drain_lsg[1][k1],
                     env.out[1].lsg,
                     8'(g0 + 8'd1)
                     ));
    end
    // A: retrained by B's TS1 on its lane in use, after B.
    if (drain_t[0][k0] < drain_t[1][k1] || drain_cause[0][k0] != RC_FAR_TS1) begin
      lane_log::fail($sformatf(
                     "A's retrain %0d cycles after B's, cause %0d, expected after it with FAR_TS1",
                     longint'(drain_t[0][k0]) - longint'(drain_t[1][k1]),
                     drain_cause[0][k0]
                     ));
    end
    check_trained(en);
    for (int q = 0; q < MAXP; q++) ra[q] = R_NONE;
    quiet(QUIET_CYCLES, ra, rb, "full width after the change");
    traffic_check("full width", 1000);
  endtask

  task both_wait();
    int unsigned p;
    int unsigned k0;
    int unsigned k1;
    int unsigned n[2];
    longint unsigned t0;
    int unsigned c;
    bit [3:0] none[MAXP];
    for (int q = 0; q < MAXP; q++) none[q] = R_NONE;
    // The spare disabled: a failed lane takes the link below its widest width, where the
    // return count runs.
    en = '0;
    for (int q = 0; q < int'(env.nlanes); q++) en[q] = 1;
    p = lane_log::rnd(env.nlanes);
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit = new();
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    cycles(500);
    // Part 1: both ends wait on each other; the wires heal and p comes back by itself.
    spoil_retrain(p, "TS spoiled");
    lane_log::phase = "healed";
    lane_log::note($sformatf("lane %0d healed", p));
    for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit.spoil = 0;
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    t0 = lane_log::cyc;
    wait_full(HEAL_MAX, k0, k1, "the heal");
    lane_log::measured("heal_to_full_width", longint'(lane_log::cyc - t0), "cycles", $sformatf(
                       "at most %0d", HEAL_MAX));
    check_return(k0, k1, "up_to_return");
    check_trained(en);
    quiet(QUIET_CYCLES, none, none, "full width after the heal");
    traffic_check("full width after the heal", 1000);
    // Part 2: the hold-off, from level zero (a clear at both ends), bounds the retrains while
    // the TS stay spoiled.
    lane_log::phase = "clear at both ends";
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    env.inp[0].clear_failed = 1;
    env.inp[1].clear_failed = 1;
    wait_full(ENABLE_MAX, k0, k1, "the clears");
    if (drain_cause[0][k0] != RC_CLEAR_FAILED || drain_cause[1][k1] != RC_CLEAR_FAILED) begin
      lane_log::fail($sformatf(
                     "clears: causes %0d at A and %0d at B, expected CLEAR_FAILED",
                     drain_cause[0][k0],
                     drain_cause[1][k1]
                     ));
    end
    cycles(500);
    spoil_retrain(p, "TS spoiled again");
    lane_log::phase = "hold-off window";
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    cycles(HOLD_WINDOW);
    n[0] = drain_t[0].size() - k0;
    n[1] = drain_t[1].size() - k1;
    for (int e = 0; e < 2; e++) begin
      lane_log::measured($sformatf("retrains_in_hold_window_%s", (e == 0) ? "A" : "B"),
                         longint'(n[e]), "retrains", $sformatf("%0d to %0d", HOLD_MIN, HOLD_MAX));
      if (n[e] < HOLD_MIN || n[e] > HOLD_MAX) begin
        lane_log::fail($sformatf(
                       "%0d retrains from S_UP at %s in %0d cycles, expected %0d to %0d",
                       n[e],
                       (e == 0) ? "A" : "B",
                       HOLD_WINDOW,
                       HOLD_MIN,
                       HOLD_MAX
                       ));
      end
      for (int unsigned i = ((e == 0) ? k0 : k1); i < drain_cause[e].size(); i++) begin
        if (drain_cause[e][i] != RC_RETURN && drain_cause[e][i] != RC_FAR_TS1) begin
          lane_log::fail($sformatf(
                         "%s retrained with cause %0d in the window, expected RETURN or FAR_TS1",
                         (e == 0) ? "A" : "B",
                         drain_cause[e][i]
                         ));
        end
      end
    end
    // Both back in S_UP with p failed again (each round fails it anew), then healed.
    c = 0;
    while (env.out[0].state != S_UP || env.out[1].state != S_UP) begin
      cycles(1);
      c++;
      if (c > up_timeout) lane_log::fail("not both in S_UP after the window");
    end
    check_waiting(p, "end of the window");
    lane_log::phase = "healed again";
    lane_log::note($sformatf("lane %0d healed again", p));
    for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit.spoil = 0;
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    t0 = lane_log::cyc;
    wait_full(HEAL2_MAX, k0, k1, "the second heal");
    lane_log::measured("second_heal_to_full_width", longint'(lane_log::cyc - t0), "cycles",
                       $sformatf("at most %0d", HEAL2_MAX));
    check_return(k0, k1, "up_to_second_return");
    check_trained(en);
    traffic_check("full width after the second heal", 1000);
  endtask

  // A lane failed at A as not trained (B's software failed it), then removed from A's enabled
  // set at a far-end reset with the lanes up: A retrains without it and sends it the plain
  // LIDLE (a disabled lane, whatever its failed bit), so B, which after its own clear finds
  // the lane not trained there and fails it NO_TRAIN, does not count it: no retrain at either
  // end for QUIET_CYCLES + 2 x RETURN_CYCLES, and B holds the lane failed NO_TRAIN.
  task disable_failed();
    int unsigned p;
    int unsigned k0;
    int unsigned k1;
    int unsigned n0;
    int unsigned r[2];
    longint unsigned t_chg;
    bit [MAXP-1:0] left;
    // The spare disabled: with the lane out, B is below its widest width, where its return
    // count would run.
    en = '0;
    for (int q = 0; q < int'(env.nlanes); q++) en[q] = 1;
    p = lane_log::rnd(env.nlanes);
    left = en & ~(MAXP'(1) << p);
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    cycles(500);
    lane_log::phase = "B fails the lane";
    lane_log::note($sformatf("B's software fails lane %0d", p));
    n0 = env.cnt[1].retrain;
    env.inp[1].force_fail[p] = 1;
    wait_retrain(1, n0, 8, "B's force fail");
    follow_map(left);
    wait_up(up_timeout);
    check_failed(0, p, R_NO_TRAIN);
    check_failed(1, p, R_SW_FORCE);
    lane_log::phase = "A disables the lane";
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    far_reset_enable(0, left, t_chg);
    // A's retrain on its new set; B follows on A's TS1 and both come up without the lane.
    wait_drain(0, k0, "A's change of its enabled lanes");
    follow_map(left);
    wait_up(up_timeout);
    if (drain_cause[0][k0] != RC_LANE_ENABLE) begin
      lane_log::fail($sformatf(
                     "A's retrain at its change: %s, expected cause LANE_ENABLE (%0d)",
                     end_str(
                         0
                     ),
                     RC_LANE_ENABLE
                     ));
    end
    traffic_check("without the lane", 1000);
    lane_log::phase = "B clears";
    k1 = drain_t[1].size();
    env.inp[1].clear_failed = 1;
    wait_drain(1, k1, "B's clear");
    follow_map(left);
    wait_up(up_timeout);
    check_failed(1, p, R_NO_TRAIN);
    // Nothing waits on B at A (the lane is disabled there): B's count does not run.
    lane_log::phase = "B holds the lane";
    for (int e = 0; e < 2; e++) r[e] = env.cnt[e].retrain;
    for (int unsigned i = 0; i < QUIET_CYCLES + 2 * RETURN_CYCLES; i += 100) begin
      cycles(100);
      for (int e = 0; e < 2; e++) begin
        if (env.cnt[e].retrain != r[e]) begin
          lane_log::fail($sformatf("a retrain %0d cycles after B's clear: %s", i + 100, end_str(e)
                         ));
        end
      end
      if (!env.out[1].lane_failed[p] || env.out[1].lane_fail_reason[p] != R_NO_TRAIN) begin
        lane_log::fail($sformatf("B no longer holds lane %0d failed NO_TRAIN: %s", p, end_str(1)));
      end
    end
    traffic_check("B holds the lane", 1000);
  endtask

  // Waits at most RETRAIN_LAT cycles for a retrain of end e from S_UP after the mark k.
  task wait_drain(int e, int unsigned k, string what);
    int unsigned c;
    c = 0;
    while (drain_t[e].size() <= k) begin
      cycles(1);
      c++;
      if (c > RETRAIN_LAT) begin
        lane_log::fail($sformatf(
                       "end %0d: no retrain from S_UP within %0d cycles of %s", e, RETRAIN_LAT, what
                       ));
        return;
      end
    end
  endtask

  virtual task run();
    mon_on = 1;
    fork
      monitor();
    join_none
    case (j)
      J_ENABLE: enable_far_reset();
      J_BOTH_WAIT: both_wait();
      J_DISABLE: disable_failed();
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    mon_on = 0;
    pass();
  endtask

endclass
