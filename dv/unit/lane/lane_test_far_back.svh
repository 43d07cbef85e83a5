// lane_test_far_back: far-end return of a failed lane (unit page train, Far-end return). All
// lanes enabled at both ends, traffic both ways (lossy from the first control on). Each mode
// starts with software failing lanes at one end; then only A's software acts:
// * B_CLEAR_ONE: A fails the spare s and a used lane p by software (B finds both not
//   trained); A alone clears its failed set. A retrains (cause CLEAR_FAILED), B sees A's TS1
//   on s and p while still up, takes them back and retrains (cause FAR_TS1): full width on
//   all lanes, no failed lane at either end, no fail report.
// * B_SW_HELD: B's software fails a used lane p (A finds it not trained); A alone clears. B
//   keeps p failed by software (a software failure is never returned), A fails it again as
//   not trained and reports it again; the link comes up without p.
// * B_ONE_WAY: as B_CLEAR_ONE, with the wire of p from B to A dead before the clear. B takes
//   s and p back; A finds p without lock at its hold end (NO_LOCK), B then finds it not trained
//   (NO_TRAIN); both report it; the link comes up without p. A clears a second time: B takes
//   p back again (a far-end return follows every change of A's generation), A fails it again
//   (NO_LOCK), B finds it not trained again; both report it again, and the link comes up
//   without p.
class lane_test_far_back extends lane_test_ctl;

  typedef enum int {
    B_CLEAR_ONE,
    B_SW_HELD,
    B_ONE_WAY
  } back_e;

  back_e b;

  function new(lane_env e, virtual lane_clk_if v, string n, back_e mode);
    super.new(e, v, n, M_FORCE);
    b = mode;
  endfunction

  // A alone clears its failed set: A retrains for the clear, B for A's TS1.
  task clear_at_a();
    int unsigned n0;
    int unsigned n1;
    n0 = env.cnt[0].retrain;
    n1 = env.cnt[1].retrain;
    for (int e = 0; e < 2; e++) env.reports[e].delete();
    env.inp[0].clear_failed = 1;
    cycles(3);
    if (env.out[0].lane_failed != 0) lane_log::fail("A's failed set not clear after the clear");
    wait_retrain(0, n0, 4, "the clear");
    check_cause(0, RC_CLEAR_FAILED);
    wait_retrain(1, n1, 2000, "A's retrain");
    check_cause(1, RC_FAR_TS1);
  endtask

  virtual task run();
    int unsigned s;
    int unsigned p;
    bit [MAXP-1:0] left;
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    start_up();
    for (int k = 0; k < MAXP; k++) begin
      ra[k] = R_NONE;
      rb[k] = R_NONE;
    end
    case (b)
      B_CLEAR_ONE: begin
        force_two(s, p);
        lane_log::phase = "clear at A only";
        clear_at_a();
        follow_map(en);
        wait_up(up_timeout);
        check_trained(en);
        check_set(0, ra);
        check_set(1, rb);
        check_reports(0, '0);
        check_reports(1, '0);
        traffic_check("full width again", 2000);
        check_set(0, ra);
        check_set(1, rb);
      end
      B_SW_HELD: begin
        p = used_lane(-1);
        left = en & ~(MAXP'(1) << p);
        lane_log::phase = "software fail at B";
        lane_log::note($sformatf("software fails used lane %0d at B", p));
        env.inp[1].force_fail[p] = 1;
        cycles(2);
        wait_retrain(1, 0, 4, "a software failure of a used lane");
        check_cause(1, RC_FORCE_FAIL);
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        ra[p] = R_NO_TRAIN;
        rb[p] = R_SW_FORCE;
        check_set(0, ra);
        check_set(1, rb);
        traffic_check("without the lane", 2000);
        lane_log::phase = "clear at A only";
        clear_at_a();
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        check_set(0, ra);
        check_set(1, rb);
        check_reports(0, MAXP'(1) << p);
        check_reports(1, '0);
        traffic_check("still without the lane", 2000);
      end
      B_ONE_WAY: begin
        force_two(s, p);
        left = en & ~(MAXP'(1) << p);
        lane_log::phase = "wire from B to A dies";
        lane_log::note($sformatf("lane %0d from B to A dies, then A alone clears", p));
        env.chan[1][p].dead = 1;
        cycles(500);
        lane_log::phase = "clear at A only";
        clear_at_a();
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        ra[p] = R_NO_LOCK;
        rb[p] = R_NO_TRAIN;
        check_set(0, ra);
        check_set(1, rb);
        check_reports(0, MAXP'(1) << p);
        check_reports(1, MAXP'(1) << p);
        traffic_check("without the lane", 2000);
        lane_log::phase = "second clear at A";
        clear_at_a();
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        check_set(0, ra);
        check_set(1, rb);
        check_reports(0, MAXP'(1) << p);
        check_reports(1, MAXP'(1) << p);
        traffic_check("still without the lane", 2000);
      end
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    pass();
  endtask

endclass
