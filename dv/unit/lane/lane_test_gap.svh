// lane_test_gap: lane failures the other tests leave out, and the transmit bit-flip injection
// (Errors: sync-header error / lock loss, elastic buffer; Protocol, Training; unit pages pcs
// and train). All lanes enabled at both ends, traffic both ways, lossy receive scoreboards
// once errors start.
// * G_HDR: block lock by the PCS rule (locked: windows of 64 words, the 16th bad header of a
//   window drops the lock; header errors counted while locked). 15 bad headers in a row on a
//   used lane from A to B: exactly 15 header errors at B, no lock loss, the lane stays good.
//   Then 31 in a row: one lock loss, 16 to 31 header errors (the window split is not visible),
//   B fails the lane with reason LOCK_LOST, A finds it not trained, and the link comes up on
//   the lanes left.
// * G_SECOND: a used lane dies, the link comes up on the spare; then a second used lane dies:
//   the link comes up at the degraded width of the lanes left, both lanes failed at B (lock
//   lost) and at A (not trained), and traffic flows.
// * G_FLIP: transmit bit-flip injections at A on random used lanes, a header bit (0 or 1) each
//   time: each gives one done event soon after the request and one header error at B on
//   that lane (one bad header never drops the lock); the transmit reference check undoes the
//   flip given with the event. A payload-bit flip gives its event and no header error.
// * G_ALIGN: a used lane from A to B loses one word (its blocks move one block earlier), so at
//   the next AM time it shows its AM while the other lanes still show data: B loses alignment
//   and retrains (cause ALIGN_LOST) without failing a lane. The same again: the deskew names
//   the lane that shows its AM before the AM position at both losses, so B fails it with
//   reason ALIGN (A finds it not trained) and the link comes up without it. This holds at two
//   lanes as well (the AM position, not a majority, picks the lane).
// * G_WATCHDOG: every AM of a used lane from A to B is spoiled from reset, so B never aligns
//   in its first training. The other lanes show their AMs while hunting, so at the alignment
//   watchdog expiry (watchdog set to WD_CYCLES at both ends) B names that lane: B fails it
//   with reason ALIGN, A finds it not trained, and the link comes up on the lanes left (the
//   spare takes its place) with traffic both ways. This holds at two lanes as well: the
//   naming looks for a lane with no AM at all, not for a minority.
class lane_test_gap extends lane_test;

  typedef enum int {
    G_HDR,
    G_SECOND,
    G_FLIP,
    G_ALIGN,
    G_WATCHDOG
  } mode_e;

  localparam int unsigned WD_CYCLES = 4096;

  mode_e            m;
  bit    [MAXP-1:0] en;

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
  endfunction

  function int unsigned used_lane(int x);
    int unsigned p;
    do p = env.tap[0].em[lane_log::rnd(env.tap[0].width)]; while (int'(p) == x);
    return p;
  endfunction

  task start_up();
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    cycles(500);
  endtask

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

  function void expect_n(string what, int unsigned got, int unsigned lo, int unsigned hi);
    if (got < lo || got > hi) begin
      lane_log::fail($sformatf("%s: %0d, expected %0d..%0d", what, got, lo, hi));
    end
  endfunction

  virtual task run();
    int unsigned p;
    int unsigned q;
    bit [MAXP-1:0] left;
    case (m)
      G_HDR: begin
        start_up();
        env.sb[0].lossy = 1;
        env.sb[1].lossy = 1;
        p = used_lane(-1);
        lane_log::phase = "15 bad headers";
        lane_log::note($sformatf("bad sync headers on lane %0d from A to B", p));
        env.clear_counts(1);
        env.chan[0][p].hdr_burst = 15;
        cycles(300);
        expect_n("header errors at B after 15 bad headers", env.cnt[1].hdr_err[p], 15, 15);
        expect_n("lock losses at B after 15 bad headers", env.cnt[1].lock_lost[p], 0, 0);
        check_failed(1, -1, R_NONE);
        // A marker hit by the burst may have broken the alignment: the link retrains.
        wait_up(up_timeout);
        lane_log::phase = "31 bad headers";
        env.clear_counts(1);
        env.chan[0][p].hdr_burst = 31;
        wait_failed(1, p, 2000);
        left = en & ~(MAXP'(1) << p);
        follow_map(left);
        wait_up(up_timeout);
        expect_n("header errors at B after 31 bad headers", env.cnt[1].hdr_err[p], 16, 31);
        expect_n("lock losses at B after 31 bad headers", env.cnt[1].lock_lost[p], 1, 1);
        check_failed(1, p, R_LOST);
        check_failed(0, p, R_NO_TRAIN);
        traffic_check("after the lock loss", 2000);
      end
      G_SECOND: begin
        start_up();
        env.sb[0].lossy = 1;
        env.sb[1].lossy = 1;
        p = used_lane(-1);
        lane_log::phase = "first lane death";
        env.chan[0][p].dead = 1;
        wait_failed(1, p, 2000);
        left = en & ~(MAXP'(1) << p);
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        traffic_check("on the spare", 1000);
        q = used_lane(int'(p));
        lane_log::phase = "second lane death";
        lane_log::note($sformatf("lanes %0d then %0d from A to B die", p, q));
        env.chan[0][q].dead = 1;
        wait_failed(1, q, 2000);
        left = left & ~(MAXP'(1) << q);
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        for (int e = 0; e < 2; e++) begin
          for (int k = 0; k < int'(env.nphy); k++) begin
            bit [3:0] r;
            r = (k == int'(p) || k == int'(q)) ? ((e == 1) ? R_LOST : R_NO_TRAIN) : R_NONE;
            if (env.out[e].lane_fail_reason[k] != r || env.out[e].lane_failed[k] != (r != 0)) begin
              lane_log::fail($sformatf(
                             "end %0d lane %0d: failed %0d reason %0d, expected reason %0d",
                             e,
                             k,
                             env.out[e].lane_failed[k],
                             env.out[e].lane_fail_reason[k],
                             r
                             ));
            end
          end
        end
        traffic_check("degraded width", 2000);
      end
      G_FLIP: begin
        int unsigned n_hdr[MAXP];
        int unsigned n_req[MAXP];
        start_up();
        env.sb[0].lossy = 1;
        env.sb[1].lossy = 1;
        env.clear_counts(1);
        for (int k = 0; k < MAXP; k++) begin
          n_hdr[k] = 0;
          n_req[k] = 0;
          env.inj_evt[0][k] = 0;
        end
        lane_log::phase = "bit flips";
        for (int i = 0; i < 12; i++) begin
          int unsigned ev0;
          p = used_lane(-1);
          env.tap[0].inj_idx = (i == 11) ? 2 + lane_log::rnd(64) : lane_log::rnd(2);
          if (env.tap[0].inj_idx < 2) n_hdr[p]++;
          n_req[p]++;
          ev0 = env.inj_evt[0][p];
          env.inp[0].inj_bit_idx = 7'(env.tap[0].inj_idx);
          env.inp[0].inj_bit_flip[p] = 1;
          // Request taken at one of A's next two edges, the flipped word and its event two
          // cycles later, seen by the bench one cycle after that.
          cycles(5);
          if (env.inj_evt[0][p] != ev0 + 1) begin
            lane_log::fail(
                $sformatf(
                "lane %0d: %0d done events 5 cycles after the request", p, env.inj_evt[0][p] - ev0
                ));
          end
          cycles(300 + lane_log::rnd(300));
          if (!env.out[0].lanes_up || !env.out[1].lanes_up) wait_up(up_timeout);
        end
        cycles(300);
        for (int k = 0; k < int'(env.nphy); k++) begin
          expect_n($sformatf("done events at A, lane %0d", k), env.inj_evt[0][k], n_req[k],
                   n_req[k]);
          expect_n($sformatf("header errors at B, lane %0d", k), env.cnt[1].hdr_err[k], n_hdr[k],
                   n_hdr[k]);
          expect_n($sformatf("lock losses at B, lane %0d", k), env.cnt[1].lock_lost[k], 0, 0);
        end
        check_failed(0, -1, R_NONE);
        check_failed(1, -1, R_NONE);
      end
      G_ALIGN: begin
        int unsigned n1;
        start_up();
        env.sb[0].lossy = 1;
        env.sb[1].lossy = 1;
        p = used_lane(-1);
        for (int k = 0; k < 2; k++) begin
          lane_log::phase = $sformatf("slip %0d", k);
          lane_log::note($sformatf("lane %0d from A to B loses a word", p));
          n1 = env.cnt[1].retrain;
          env.chan[0][p].slip = 1;
          while (env.cnt[1].retrain == n1) begin
            cycles(1);
            if (env.cnt[1].retrain == n1 && lane_log::cyc > 400000)
              lane_log::fail("no retrain after the slip");
          end
          if (env.out[1].retrain_cause != RC_ALIGN_LOST) begin
            lane_log::fail($sformatf(
                           "B retrain cause %0d, expected ALIGN_LOST", env.out[1].retrain_cause));
          end
          if (k == 1) begin
            left = en & ~(MAXP'(1) << p);
            follow_map(left);
            wait_up(up_timeout);
            check_failed(1, p, R_ALIGN);
            check_failed(0, p, R_NO_TRAIN);
          end else begin
            follow_map(en);
            wait_up(up_timeout);
            check_failed(1, -1, R_NONE);
            check_failed(0, -1, R_NONE);
          end
          traffic_check("after the retrain", 1500);
        end
      end
      G_WATCHDOG: begin
        longint unsigned t0;
        en = '0;
        for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
        set_lanes(en, 256, 1024);
        set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
        for (int e = 0; e < 2; e++) env.inp[e].cfg.watchdog = 20'(WD_CYCLES);
        // The expected map is that of all lanes until the lane fails: a used lane of it.
        p = env.tap[0].em[lane_log::rnd(env.tap[0].width)];
        lane_log::note($sformatf("every AM of lane %0d from A to B spoiled", p));
        env.chan[0][p].am_drop = 1;
        env.sb[0].lossy = 1;
        env.sb[1].lossy = 1;
        reset_ends();
        env.src[0].mode = lane_flit_src::SRC_RANDOM;
        env.src[1].mode = lane_flit_src::SRC_RANDOM;
        t0 = lane_log::cyc;
        lane_log::phase = "hunting";
        wait_failed(1, p, 4 * WD_CYCLES + up_timeout);
        if (lane_log::cyc - t0 < WD_CYCLES) begin
          lane_log::fail(
              $sformatf(
              "lane %0d failed %0d cycles after reset, before the watchdog", p, lane_log::cyc - t0
              ));
        end
        if (env.out[1].retrain_cause != RC_WATCHDOG) begin
          lane_log::fail($sformatf(
                         "B restart cause %0d, expected WATCHDOG", env.out[1].retrain_cause));
        end
        if (env.chan[0][p].am_dropped == 0) lane_log::fail("no AM was spoiled");
        left = en & ~(MAXP'(1) << p);
        follow_map(left);
        wait_up(up_timeout);
        check_trained(left);
        check_failed(1, p, R_ALIGN);
        check_failed(0, p, R_NO_TRAIN);
        traffic_check("without the lane", 2000);
      end
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    pass();
  endtask

endclass
