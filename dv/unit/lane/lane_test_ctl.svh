// lane_test_ctl: software and sideband lane controls of gys_train (Unit interfaces, gys_train;
// unit page train, Lane controls). All lanes enabled at both ends, traffic both ways; the
// receive scoreboards are lossy from the first control on (a retrain drops the flit in flight).
// * M_FORCE: software fails the unused spare at A: it fails with reason SW_FORCE, reported
//   once, no retrain. Then a used lane p at A: A retrains at once (cause FORCE_FAIL); B finds
//   both lanes locked but not trained at its join end (NO_TRAIN) and reports them; the link
//   comes back at the degraded width of the lanes left, with the map of the training rules.
// * M_CLEAR: M_FORCE, then software clears the failed lanes at both ends: the sets clear at
//   once, both retrain (cause CLEAR_FAILED) and the link is back at full width on all lanes.
// * M_DISABLE: A's link disabled for 20,000 cycles after the spare was failed by software:
//   link reset asserted and every lane off at A throughout (cause LINK_DISABLE), its failed
//   set clear; B, receiving no block, loses alignment and is not up at the end; on release
//   both train from the start and come up on all lanes.
// * M_FAR: a repair request with a lane number out of range is ignored; one for a used lane p
//   fails it at B with reason FAR_REQ and B retrains at once (cause FAR_REQ) without reporting
//   it; A fails p as not trained and reports it.
// * M_REPORT: the bench acts as the sideband (each fail report goes to the other end as a
//   repair request). Lane p from A to B dies: B fails it (lock lost) and reports p once no
//   lane has failed for 64 cycles (the lost-link hold); A fails p with reason FAR_REQ at once
//   (cause FAR_REQ) and the link comes up without it.
// * M_RETURN: lanes p and q from A to B die (degraded width; B fails them, lock lost, A finds
//   them not trained) and are repaired right after the link is up again. B counts its own
//   wires from their lock on A's lane-off blocks: 4096 cycles (the unit's return time) after
//   the repair B retrains (cause RETURN) and takes them in, A takes them back on B's TS1
//   (cause FAR_TS1; A's lock on B's lane-off blocks counts for nothing): full width on all
//   lanes, no failed lane. Then p and q die again and are repaired: the second return comes
//   twice the return time after the repair (the hold-off halves the count's rate per return).
// Every fail report is checked against the failures the model predicts (far end's transmit
// lane on the wire: the same lane number, wiring being straight).
class lane_test_ctl extends lane_test;

  typedef enum int {
    M_FORCE,
    M_CLEAR,
    M_DISABLE,
    M_FAR,
    M_REPORT,
    M_RETURN
  } mode_e;

  localparam int unsigned RETURN_CYCLES = 4096;
  // Lane cycles the PCS may take to regain block lock on a lane that comes back, with the
  // elastic buffer's restart and the count's prescaler phase, before the return count starts.
  localparam int unsigned LOCK_ALLOW = 300;

  mode_e            m;
  bit    [MAXP-1:0] en;

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
  endfunction

  // A used lane of A's transmit map other than the excluded one.
  function int unsigned used_lane(int x);
    int unsigned p;
    do p = env.tap[0].em[lane_log::rnd(env.tap[0].width)]; while (int'(p) == x);
    return p;
  endfunction

  // The enabled lane that the current map does not use (the spare), or -1.
  function int spare_lane();
    for (int q = 0; q < int'(env.nphy); q++) begin
      bit used;
      used = 0;
      for (int l = 0; l < int'(env.tap[0].width); l++) used |= (env.tap[0].em[l] == q);
      if (!used && en[q]) return q;
    end
    return -1;
  endfunction

  // End e has failed exactly the lanes with a nonzero expected reason.
  function void check_set(int e, bit [3:0] r[MAXP]);
    for (int q = 0; q < int'(env.nphy); q++) begin
      if (env.out[e].lane_failed[q] != (r[q] != R_NONE) || env.out[e].lane_fail_reason[q] != r[q])
      begin
        lane_log::fail($sformatf(
                       "end %0d lane %0d: failed %0d reason %0d, expected reason %0d",
                       e,
                       q,
                       env.out[e].lane_failed[q],
                       env.out[e].lane_fail_reason[q],
                       r[q]
                       ));
      end
    end
  endfunction

  // The reports of end e since the last clear are exactly the lanes in exp, in any order.
  function void check_reports(int e, bit [MAXP-1:0] exp);
    bit [MAXP-1:0] got;
    got = '0;
    foreach (env.reports[e][i]) begin
      if (got[env.reports[e][i]])
        lane_log::fail($sformatf("end %0d reported lane %0d twice", e, env.reports[e][i]));
      got[env.reports[e][i]] = 1;
    end
    if (got != exp) begin
      lane_log::fail($sformatf("end %0d reported lanes %b, expected %b", e, got, exp));
    end
  endfunction

  function void check_cause(int e, bit [3:0] c);
    if (env.out[e].retrain_cause != c) begin
      lane_log::fail($sformatf(
                     "end %0d: retrain cause %0d, expected %0d", e, env.out[e].retrain_cause, c));
    end
  endfunction

  // Waits until end e shows a retrain count above n0, at most lim cycles.
  task wait_retrain(int e, int unsigned n0, int unsigned lim, string what);
    int unsigned c;
    c = 0;
    while (env.cnt[e].retrain <= n0) begin
      cycles(1);
      c++;
      if (c > lim) begin
        lane_log::fail($sformatf("end %0d: no retrain %0d cycles after %s", e, lim, what));
        return;
      end
    end
  endtask

  task start_up();
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    if (m == M_DISABLE) begin
      for (int e = 0; e < 2; e++) env.inp[e].cfg.init_timeout = 20'd4000;
    end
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
    for (int e = 0; e < 2; e++) env.reports[e].delete();
  endtask

  // Traffic must reach both ends after a change.
  task traffic_check(string what, int unsigned n);
    env.sb[0].n_data = 0;
    env.sb[1].n_data = 0;
    lane_log::phase  = what;
    env.src[0].mode  = lane_flit_src::SRC_RANDOM;
    env.src[1].mode  = lane_flit_src::SRC_RANDOM;
    cycles(n);
    if (env.sb[0].n_data == 0 || env.sb[1].n_data == 0) begin
      lane_log::fail(
          $sformatf(
          "%s: %0d flits received at A, %0d at B", what, env.sb[0].n_data, env.sb[1].n_data));
    end
  endtask

  // M_FORCE: the spare, then a used lane, failed by software at A.
  task force_two(output int unsigned s, output int unsigned p);
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    int unsigned n0;
    int sp;
    lane_log::phase = "force fail";
    sp = spare_lane();
    if (sp < 0) lane_log::fail("no spare lane in the map");
    s = sp;
    n0 = env.cnt[0].retrain;
    env.inp[0].force_fail[s] = 1;
    cycles(3);
    for (int q = 0; q < MAXP; q++) begin
      ra[q] = R_NONE;
      rb[q] = R_NONE;
    end
    ra[s] = R_SW_FORCE;
    check_set(0, ra);
    check_set(1, rb);
    cycles(1000);
    if (env.cnt[0].retrain != n0 || env.cnt[1].retrain != 0 || !env.out[0].lanes_up ||
        !env.out[1].lanes_up) begin
      lane_log::fail("a software failure of the unused spare retrained the link");
    end
    check_reports(0, MAXP'(1) << s);
    check_reports(1, '0);
    p = used_lane(-1);
    lane_log::note($sformatf("software fails spare %0d, then used lane %0d at A", s, p));
    env.inp[0].force_fail[p] = 1;
    cycles(2);
    wait_retrain(0, n0, 4, "a software failure of a used lane");
    check_cause(0, RC_FORCE_FAIL);
    follow_map(en & ~(MAXP'(1) << s) & ~(MAXP'(1) << p));
    wait_up(up_timeout);
    check_trained(en & ~(MAXP'(1) << s) & ~(MAXP'(1) << p));
    ra[p] = R_SW_FORCE;
    rb[s] = R_NO_TRAIN;
    rb[p] = R_NO_TRAIN;
    check_set(0, ra);
    check_set(1, rb);
    check_cause(0, RC_FORCE_FAIL);
    check_reports(0, (MAXP'(1) << s) | (MAXP'(1) << p));
    check_reports(1, (MAXP'(1) << s) | (MAXP'(1) << p));
    traffic_check("degraded width", 2000);
  endtask

  // The lanes that came back at n0 / n1 retrains: B, whose receive wires they are, returns
  // them (cause RETURN) t to t + LOCK_ALLOW cycles after they came back and not before; A takes
  // them back on B's training sequences (cause FAR_TS1).
  task wait_return(int unsigned t, int unsigned n0, int unsigned n1, string what);
    int unsigned d;
    lane_log::phase = "return to width";
    d = 0;
    while (env.cnt[1].retrain == n1) begin
      cycles(1);
      d++;
      if (env.cnt[0].retrain != n0) begin
        lane_log::fail($sformatf("A retrained %0d cycles after the lanes came back, before B", d));
      end
      if (d > t + LOCK_ALLOW) begin
        lane_log::fail($sformatf("no return %0d cycles after the lanes came back", d));
      end
    end
    lane_log::measured(what, longint'(d), "cycles", $sformatf("%0d to %0d", t, t + LOCK_ALLOW));
    if (d < t) begin
      lane_log::fail($sformatf("B returned %0d cycles after the lanes came back, before %0d", d, t
                     ));
    end
    check_cause(1, RC_RETURN);
    wait_retrain(0, n0, 2000, "B's return");
    check_cause(0, RC_FAR_TS1);
  endtask

  virtual task run();
    int unsigned s;
    int unsigned p;
    int unsigned q;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    int unsigned n0;
    int unsigned n1;
    longint unsigned t0;
    start_up();
    for (int k = 0; k < MAXP; k++) begin
      ra[k] = R_NONE;
      rb[k] = R_NONE;
    end
    case (m)
      M_FORCE: begin
        force_two(s, p);
      end
      M_CLEAR: begin
        force_two(s, p);
        lane_log::phase = "clear failed";
        n0 = env.cnt[0].retrain;
        n1 = env.cnt[1].retrain;
        env.inp[0].clear_failed = 1;
        env.inp[1].clear_failed = 1;
        cycles(3);
        check_set(0, ra);
        check_set(1, ra);
        wait_retrain(0, n0, 4, "the clear");
        wait_retrain(1, n1, 4, "the clear");
        check_cause(0, RC_CLEAR_FAILED);
        check_cause(1, RC_CLEAR_FAILED);
        follow_map(en);
        wait_up(up_timeout);
        check_trained(en);
        check_set(0, ra);
        check_set(1, ra);
        traffic_check("full width again", 2000);
      end
      M_DISABLE: begin
        s = spare_lane();
        env.inp[0].force_fail[s] = 1;
        cycles(3);
        lane_log::phase = "link disabled";
        env.inp[0].link_disable = 1;
        cycles(3);
        for (int i = 0; i < 20000; i++) begin
          cycles(1);
          if (env.out[0].link_rst_n || env.out[0].lanes_up || env.out[0].lane_failed != 0) begin
            lane_log::fail("A disabled but out of link reset, up or with a failed lane");
          end
          for (int k = 0; k < int'(env.nphy); k++) begin
            if (env.out[0].tx_mode[k] != 3'd4) begin
              lane_log::fail($sformatf(
                             "A disabled, lane %0d driven in mode %0d", k, env.out[0].tx_mode[k]));
            end
          end
        end
        check_cause(0, RC_LINK_DISABLE);
        // No block reaches B while A is off: B's deskew times out, B retrains and waits in
        // training for A.
        if (env.out[1].lanes_up) lane_log::fail("B still up with every lane of A off");
        env.expect_map(en);
        // What B sent before it saw the loss is lost: A's scoreboard starts again.
        env.tap[1].log.delete();
        env.tap[1].log_t.delete();
        env.tap[1].log_in_t.delete();
        env.sb[0].synced = 0;
        env.inp[0].link_disable = 0;
        lane_log::phase = "released";
        wait_up(up_timeout);
        check_trained(en);
        check_set(0, ra);
        check_set(1, ra);
        check_cause(0, RC_LINK_DISABLE);
        traffic_check("after the release", 2000);
      end
      M_FAR: begin
        lane_log::phase = "far-end request";
        env.inp[1].far_fail_valid = 1;
        env.inp[1].far_fail_lane = 4'hE;
        cycles(200);
        check_set(1, rb);
        if (env.cnt[1].retrain != 0) lane_log::fail("a request for no lane retrained B");
        p = used_lane(-1);
        lane_log::note($sformatf("repair request for lane %0d at B", p));
        env.inp[1].far_fail_valid = 1;
        env.inp[1].far_fail_lane  = 4'(p);
        cycles(5);
        rb[p] = R_FAR_REQ;
        check_set(1, rb);
        wait_retrain(1, 0, 4, "the repair request");
        check_cause(1, RC_FAR_REQ);
        follow_map(en & ~(MAXP'(1) << p));
        wait_up(up_timeout);
        check_trained(en & ~(MAXP'(1) << p));
        ra[p] = R_NO_TRAIN;
        check_set(0, ra);
        check_set(1, rb);
        check_reports(0, MAXP'(1) << p);
        check_reports(1, '0);
        traffic_check("after the repair", 2000);
      end
      M_REPORT: begin
        env.sb_link = 1;
        p = used_lane(-1);
        lane_log::phase = "lane death";
        lane_log::note($sformatf("lane %0d from A to B dies, the sideband carries the report", p));
        env.chan[0][p].dead = 1;
        wait_failed(1, p, 2000);
        wait_failed(0, p, 100);  // the report's hold of 64 cycles, then at once
        rb[p] = R_LOST;
        ra[p] = R_FAR_REQ;
        check_set(0, ra);
        check_set(1, rb);
        check_cause(0, RC_FAR_REQ);
        follow_map(en & ~(MAXP'(1) << p));
        wait_up(up_timeout);
        check_trained(en & ~(MAXP'(1) << p));
        check_set(0, ra);
        check_set(1, rb);
        check_reports(1, MAXP'(1) << p);
        check_reports(0, '0);
        traffic_check("after the repair", 2000);
      end
      M_RETURN: begin
        // Two lanes fail and are repaired. At TESTCHIP the second is the spare, so that one
        // lane A uses stays: B's training sequences on it restart A (with every used lane off
        // at B, A would see no alignment marker and no TS on its used lanes).
        p = used_lane(-1);
        if (env.nlanes == 2) q = spare_lane();
        else q = used_lane(int'(p));
        for (int k = 0; k < 2; k++) begin
          lane_log::phase = (k == 0) ? "two lanes die" : "second failure";
          lane_log::note($sformatf("lanes %0d and %0d from A to B die", p, q));
          env.chan[0][p].dead = 1;
          env.chan[0][q].dead = 1;
          wait_failed(1, p, 2000);
          follow_map(en & ~(MAXP'(1) << p) & ~(MAXP'(1) << q));
          wait_up(up_timeout);
          check_trained(en & ~(MAXP'(1) << p) & ~(MAXP'(1) << q));
          ra[p] = R_NO_TRAIN;
          ra[q] = R_NO_TRAIN;
          check_set(0, ra);
          ra[p] = R_NONE;
          ra[q] = R_NONE;
          // The wires heal while both ends are up: B counts from its lock on A's lane-off
          // blocks, at half the rate the second time (one return of each lane before).
          n0 = env.cnt[0].retrain;
          n1 = env.cnt[1].retrain;
          env.chan[0][p].dead = 0;
          env.chan[0][q].dead = 0;
          wait_return(k == 0 ? RETURN_CYCLES : 2 * RETURN_CYCLES, n0, n1,
                      (k == 0) ? "return_after_heal" : "second_return_after_heal");
          follow_map(en);
          wait_up(up_timeout);
          check_trained(en);
          check_set(0, ra);
          check_set(1, ra);
          traffic_check("full width again", 1000);
        end
      end
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    pass();
  endtask

endclass
