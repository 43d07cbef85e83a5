// lane_test_gen: several lane-state changes at one end between two of its TS (unit page train,
// Far-end return, Lane-state generation). All lanes enabled at both ends, traffic both ways
// (lossy from the first control on). Five rounds; in round k (1 to 5):
// * B's software clears, so that every round starts with no lane failed and with this round's
//   generations; then A's software fails the unused spare s and a used lane p: B finds both
//   not trained (NO_TRAIN), with A's generation of A's last TS recorded for them.
// * A's software clears k times, CLEAR_GAP cycles apart: the first while A is up, the others
//   in the drain that follows. A is in data mode from before the first clear to after the
//   last (checked at each clear), so the k changes fall between two of A's TS.
// * A's TS1 after its drain must return s and p at B: both ends up at full width on all
//   lanes, no failed lane at either end, no fail report, traffic both ways.
// A generation that moves once per change and wraps after four (two bits) comes back to the
// value B recorded in round 4, and B keeps s and p failed; the generation of the design moves
// once between two TS sent, whatever the number of changes.
class lane_test_gen extends lane_test_ctl;

  localparam int unsigned ROUNDS = 5;
  localparam int unsigned CLEAR_GAP = 8;  // cycles between clears: all inside the 64-cycle drain
  localparam bit [3:0] S_UP = 4'd8;
  localparam bit [3:0] S_DRAIN = 4'd9;

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n, M_FORCE);
  endfunction

  // B's software clear with no lane failed: both ends retrain and come up on all lanes.
  task clear_at_b();
    lane_log::phase = "clear at B";
    env.inp[1].clear_failed = 1;
    wait_retrain(1, env.cnt[1].retrain, 4, "B's clear");
    follow_map(en);
    wait_up(up_timeout);
    check_trained(en);
  endtask

  // A's software fails the unused spare s and a used lane p together: A retrains, B finds
  // both not trained and the link comes up without them.
  task fail_two(output int unsigned s, output int unsigned p);
    bit [3:0] ra[MAXP];
    bit [3:0] rb[MAXP];
    bit [MAXP-1:0] left;
    int unsigned n0;
    int sp;
    lane_log::phase = "force fail";
    sp = spare_lane();
    if (sp < 0) lane_log::fail("no spare lane in the map");
    s = sp;
    p = used_lane(-1);
    left = en & ~(MAXP'(1) << s) & ~(MAXP'(1) << p);
    lane_log::note($sformatf("software fails spare %0d and used lane %0d at A", s, p));
    for (int e = 0; e < 2; e++) env.reports[e].delete();
    n0 = env.cnt[0].retrain;
    env.inp[0].force_fail[s] = 1;
    env.inp[0].force_fail[p] = 1;
    cycles(2);
    wait_retrain(0, n0, 4, "a software failure of a used lane");
    check_cause(0, RC_FORCE_FAIL);
    follow_map(left);
    wait_up(up_timeout);
    check_trained(left);
    for (int q = 0; q < MAXP; q++) begin
      ra[q] = R_NONE;
      rb[q] = R_NONE;
    end
    ra[s] = R_SW_FORCE;
    ra[p] = R_SW_FORCE;
    rb[s] = R_NO_TRAIN;
    rb[p] = R_NO_TRAIN;
    check_set(0, ra);
    check_set(1, rb);
    check_reports(0, (MAXP'(1) << s) | (MAXP'(1) << p));
    check_reports(1, (MAXP'(1) << s) | (MAXP'(1) << p));
  endtask

  // A's software clears k times while A sends no TS.
  task clears_at_a(int unsigned k);
    int unsigned n0;
    n0 = env.cnt[0].retrain;
    for (int e = 0; e < 2; e++) env.reports[e].delete();
    lane_log::phase = $sformatf("%0d clears at A", k);
    for (int unsigned i = 0; i < k; i++) begin
      if (env.out[0].state != S_UP && env.out[0].state != S_DRAIN) begin
        lane_log::fail($sformatf(
                       "A in state %0d at clear %0d: not in data mode", env.out[0].state, i + 1));
      end
      env.inp[0].clear_failed = 1;
      cycles(CLEAR_GAP);
    end
    if (env.out[0].state != S_DRAIN) begin
      lane_log::fail($sformatf("A in state %0d after the clears, drain expected", env.out[0].state
                     ));
    end
    if (env.out[0].lane_failed != 0) lane_log::fail("A's failed set not clear after the clears");
    wait_retrain(0, n0, 4, "the clears");
    check_cause(0, RC_CLEAR_FAILED);
  endtask

  virtual task run();
    int unsigned s;
    int unsigned p;
    int unsigned n1;
    bit [3:0] none[MAXP];
    for (int q = 0; q < MAXP; q++) none[q] = R_NONE;
    start_up();
    for (int unsigned k = 1; k <= ROUNDS; k++) begin
      lane_log::note($sformatf("round %0d: %0d clears at A between two of its TS", k, k));
      clear_at_b();
      cycles(200);
      fail_two(s, p);
      cycles(200);
      n1 = env.cnt[1].retrain;
      clears_at_a(k);
      wait_retrain(1, n1, 2000, "A's retrain after its clears");
      check_cause(1, RC_FAR_TS1);
      follow_map(en);
      wait_up(up_timeout);
      check_trained(en);
      check_set(0, none);
      check_set(1, none);
      check_reports(0, '0);
      check_reports(1, '0);
      traffic_check($sformatf("full width after %0d clears", k), 1000);
      check_set(0, none);
      check_set(1, none);
    end
    drain();
    pass();
  endtask

endclass
