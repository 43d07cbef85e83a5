// lane_test_repair: lane repair state across clears, returns and late requests (unit page
// train, Return to full width, Far-end return; registers page, CMD.CLEAR_FAILED). All lanes
// enabled at both ends, traffic both ways (lossy from the first control on).
// * P_STALE_REQ: A's software fails a used lane p; B finds it not trained and reports it, and
//   the bench keeps the report (a sideband still carrying it). A's software clears: both ends
//   take p back (full width, no failed lane). Then the kept request reaches A with the
//   generation B had when it made it: B has changed its failed set since (it took p back), so
//   A ignores the request: no failed lane, no retrain at either end.
// * P_COME_BACK: lanes p and then q from A to B die, one after the other: B fails them (lock
//   lost), A finds them not trained, and the link comes up without them, at a reduced width.
//   While they are dead nothing returns (A's lock on B's lane-off blocks says nothing about
//   the way to B): no retrain at either end for twice the return time. Then p comes back: B's
//   own count returns it RETURN_CYCLES after its lock comes back (cause RETURN), A takes it
//   back on B's training sequences (cause FAR_TS1), and the link is at full width without q.
// * P_CLEAR_TWICE: twice in a row, A's software fails the same used lane p (the spare takes
//   its place), then clears: after each clear both ends train p again, full width on all
//   lanes, no failed lane at either end.
// * P_FAR_SW: B's software fails the unused spare s and a used lane p: A finds them not
//   trained and the link comes up at a reduced width. A lane the far end keeps failed by its
//   software never returns here: no retrain at either end for twice the return time, the
//   failed sets unchanged.
class lane_test_repair extends lane_test_ctl;

  typedef enum int {
    P_STALE_REQ,
    P_COME_BACK,
    P_CLEAR_TWICE,
    P_FAR_SW
  } rep_e;

  rep_e r;

  function new(lane_env e, virtual lane_clk_if v, string n, rep_e mode);
    super.new(e, v, n, M_FORCE);
    r = mode;
  endfunction

  function void none_failed(output bit [3:0] ra[MAXP]);
    for (int q = 0; q < MAXP; q++) ra[q] = R_NONE;
  endfunction

  // No retrain at either end and no change of the failed sets for n cycles.
  task quiet(int unsigned n, bit [3:0] ra[MAXP], bit [3:0] rb[MAXP], string what);
    int unsigned n0;
    int unsigned n1;
    n0 = env.cnt[0].retrain;
    n1 = env.cnt[1].retrain;
    lane_log::phase = what;
    for (int unsigned i = 0; i < n; i += 100) begin
      cycles(100);
      if (env.cnt[0].retrain != n0 || env.cnt[1].retrain != n1) begin
        lane_log::fail($sformatf(
                       "%s: retrain at A %0d (cause %0d) or B %0d (cause %0d) after %0d cycles",
                       what,
                       env.cnt[0].retrain - n0,
                       env.out[0].retrain_cause,
                       env.cnt[1].retrain - n1,
                       env.out[1].retrain_cause,
                       i + 100
                       ));
      end
      check_set(0, ra);
      check_set(1, rb);
    end
  endtask

  // End e's software fails lane p; it retrains at once when p is in use.
  task sw_fail(int e, int unsigned p);
    int unsigned n0;
    n0 = env.cnt[e].retrain;
    lane_log::note($sformatf("software fails lane %0d at end %0d", p, e));
    env.inp[e].force_fail[p] = 1;
    cycles(2);
    wait_retrain(e, n0, 4, "a software failure of a used lane");
    check_cause(e, RC_FORCE_FAIL);
  endtask

  // A's software clears: A retrains for the clear, B for A's training sequences, and both
  // come up on every lane.
  task clear_at_a();
    int unsigned n0;
    int unsigned n1;
    bit [3:0] none[MAXP];
    none_failed(none);
    n0 = env.cnt[0].retrain;
    n1 = env.cnt[1].retrain;
    lane_log::phase = "clear at A";
    env.inp[0].clear_failed = 1;
    cycles(3);
    if (env.out[0].lane_failed != 0) lane_log::fail("A's failed set not clear after the clear");
    wait_retrain(0, n0, 4, "the clear");
    check_cause(0, RC_CLEAR_FAILED);
    wait_retrain(1, n1, 2000, "A's retrain");
    check_cause(1, RC_FAR_TS1);
    follow_map(en);
    wait_up(up_timeout);
    check_trained(en);
    check_set(0, none);
    check_set(1, none);
  endtask

  // Lane p from A to B dies while up: B fails it (lock lost), A finds it not trained, and
  // the link comes up without the lanes in gone.
  task die(int unsigned p, bit [MAXP-1:0] gone);
    lane_log::phase = "lane death";
    lane_log::note($sformatf("lane %0d from A to B dies", p));
    env.chan[0][p].dead = 1;
    wait_failed(1, p, 2000);
    follow_map(en & ~gone);
    wait_up(up_timeout);
    check_trained(en & ~gone);
  endtask

  task stale_req();
    int unsigned p;
    bit [7:0] g;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    none_failed(ra);
    none_failed(rb);
    p = used_lane(-1);
    lane_log::phase = "force fail";
    for (int e = 0; e < 2; e++) env.reports[e].delete();
    sw_fail(0, p);
    follow_map(en & ~(MAXP'(1) << p));
    wait_up(up_timeout);
    check_trained(en & ~(MAXP'(1) << p));
    ra[p] = R_SW_FORCE;
    rb[p] = R_NO_TRAIN;
    check_set(0, ra);
    check_set(1, rb);
    // The report B made for p is kept back, with the generation it carried.
    check_reports(1, MAXP'(1) << p);
    g = env.report_lsg[1][p];
    lane_log::note($sformatf("B's request for lane %0d (generation %0d) held back", p, g));
    cycles(200);
    clear_at_a();
    traffic_check("full width after the clear", 1000);
    none_failed(ra);
    lane_log::phase = "stale request";
    lane_log::note(
        $sformatf(
        "B's request for lane %0d reaches A (generation %0d, B's now %0d)", p, g, env.out[1].lsg));
    env.inp[0].far_fail_valid = 1;
    env.inp[0].far_fail_lane = 4'(p);
    env.inp[0].far_fail_lsg_set = 1;
    env.inp[0].far_fail_lsg = g;
    quiet(2000, ra, ra, "after the stale request");
    traffic_check("still at full width", 1000);
  endtask

  task come_back();
    int unsigned p;
    int unsigned q;
    int unsigned n0;
    int unsigned n1;
    bit [MAXP-1:0] gone;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    none_failed(ra);
    none_failed(rb);
    p = used_lane(-1);
    gone = MAXP'(1) << p;
    die(p, gone);
    q = used_lane(int'(p));
    gone |= MAXP'(1) << q;
    die(q, gone);
    if (env.out[0].tx_width == 2'(log2w(env.nlanes))) begin
      lane_log::fail("two lanes died and the width did not degrade");
    end
    ra[p] = R_NO_TRAIN;
    ra[q] = R_NO_TRAIN;
    rb[p] = R_LOST;
    rb[q] = R_LOST;
    check_set(0, ra);
    check_set(1, rb);
    traffic_check("reduced width", 1000);
    // Both lanes still dead towards B: nothing may come back, whatever A receives on them.
    quiet(2 * RETURN_CYCLES, ra, rb, "lanes dead");
    lane_log::phase = "lane comes back";
    lane_log::note($sformatf("lane %0d from A to B comes back, lane %0d stays dead", p, q));
    n0 = env.cnt[0].retrain;
    n1 = env.cnt[1].retrain;
    env.chan[0][p].dead = 0;
    wait_return(RETURN_CYCLES, n0, n1, "return_after_heal");
    gone = MAXP'(1) << q;
    follow_map(en & ~gone);
    wait_up(up_timeout);
    check_trained(en & ~gone);
    if (env.out[0].tx_width != 2'(log2w(env.nlanes))) lane_log::fail("not back at full width");
    ra[p] = R_NONE;
    rb[p] = R_NONE;
    check_set(0, ra);
    check_set(1, rb);
    if (env.cnt[0].retrain != n0 + 1 || env.cnt[1].retrain != n1 + 1) begin
      lane_log::fail($sformatf(
                     "%0d retrains at A and %0d at B for the return, expected one each",
                     env.cnt[0].retrain - n0,
                     env.cnt[1].retrain - n1
                     ));
    end
    traffic_check("full width without the dead lane", 1000);
  endtask

  task clear_twice();
    int unsigned p;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    p = used_lane(-1);
    for (int k = 1; k <= 2; k++) begin
      none_failed(ra);
      none_failed(rb);
      lane_log::phase = $sformatf("force fail %0d", k);
      sw_fail(0, p);
      follow_map(en & ~(MAXP'(1) << p));
      wait_up(up_timeout);
      check_trained(en & ~(MAXP'(1) << p));
      ra[p] = R_SW_FORCE;
      rb[p] = R_NO_TRAIN;
      check_set(0, ra);
      check_set(1, rb);
      cycles(lane_log::range(600, 1200));
      clear_at_a();
      traffic_check($sformatf("full width after clear %0d", k), 1000);
    end
  endtask

  task far_sw();
    int sp;
    int unsigned s;
    int unsigned p;
    bit [MAXP-1:0] left;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    none_failed(ra);
    none_failed(rb);
    sp = spare_lane();
    if (sp < 0) lane_log::fail("no spare lane in the map");
    s = sp;
    p = used_lane(-1);
    left = en & ~(MAXP'(1) << s) & ~(MAXP'(1) << p);
    lane_log::phase = "software fail at B";
    lane_log::note($sformatf("software fails spare %0d, then used lane %0d at B", s, p));
    env.inp[1].force_fail[s] = 1;
    cycles(100);
    sw_fail(1, p);
    follow_map(left);
    wait_up(up_timeout);
    check_trained(left);
    ra[s] = R_NO_TRAIN;
    ra[p] = R_NO_TRAIN;
    rb[s] = R_SW_FORCE;
    rb[p] = R_SW_FORCE;
    check_set(0, ra);
    check_set(1, rb);
    traffic_check("reduced width", 1000);
    quiet(2 * RETURN_CYCLES, ra, rb, "held by B's software");
    traffic_check("still at the reduced width", 1000);
  endtask

  virtual task run();
    start_up();
    case (r)
      P_STALE_REQ: stale_req();
      P_COME_BACK: come_back();
      P_CLEAR_TWICE: clear_twice();
      P_FAR_SW: far_sw();
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    pass();
  endtask

endclass
