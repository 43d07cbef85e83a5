// lane_test_fail: lane failures and their reasons (Errors: sync-header error / lock loss;
// Protocol, Training, step 2; gys_train lane failures). All lanes enabled at both ends.
// * F_DEAD: under traffic in both directions one used lane from A to B starts carrying random
//   bits with signal detect high. B must lose lock and fail that lane with the reason "lock
//   lost"; B then sends only LIDLE on it, so A must fail it as locked but not trained at its
//   join end; the link comes back up without the lane and carries traffic.
// * F_SIG_LOST: as F_DEAD, with B's signal detect of the lane going low at the same time: the
//   reason at B is "signal lost".
// * F_NO_LOCK: one lane from A to B carries random bits from reset, init_timeout 2000 and
//   join_hold 8000, so the attempt timer ends the first attempt: B must fail the lane with the
//   reason "no lock", A as not trained, and the link must come up without it and carry traffic
//   without loss. Then the lane is repaired and B alone takes a link reset: B's failed set
//   and reasons must be clear in the link reset; B trains every lane from the reset, so A,
//   still up, sees TS1 on its failed lane and takes it back (far-end return): the link comes
//   up on every lane with no failed lane at either end.
// On every other lane the reason stays zero; the reasons are checked again after the traffic.
class lane_test_fail extends lane_test;

  typedef enum int {
    F_DEAD,
    F_SIG_LOST,
    F_NO_LOCK
  } fail_e;

  fail_e f;

  function new(lane_env e, virtual lane_clk_if v, string n, fail_e m);
    super.new(e, v, n);
    f = m;
  endfunction

  virtual task run();
    bit [MAXP-1:0] en;
    bit [MAXP-1:0] left;
    bit [3:0] reason;
    int unsigned p;
    longint unsigned t0;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    if (f == F_NO_LOCK) begin
      p = lane_log::rnd(env.nphy);
      left = en & ~(MAXP'(1) << p);
      for (int e = 0; e < 2; e++) begin
        env.inp[e].cfg.init_timeout = 20'd2000;
        env.inp[e].cfg.join_hold = 16'd8000;
      end
      env.chan[0][p].dead = 1;
      env.expect_map(left);
      lane_log::note($sformatf("lane %0d from A to B without signal from reset", p));
      reset_ends();
      wait_up(up_timeout);
      check_failed(1, p, R_NO_LOCK);
      check_failed(0, p, R_NO_TRAIN);
      env.clear_counts(0);
      env.clear_counts(1);
      lane_log::phase = "random traffic";
      traffic(lane_flit_src::SRC_RANDOM, 3000);
      drain();
      for (int e = 0; e < 2; e++) begin
        if (env.cnt[e].retrain != 0 || env.cnt[e].align_lost != 0) begin
          lane_log::fail($sformatf(
                         "end %0d: %0d retrains, alignment lost %0d after link up",
                         e,
                         env.cnt[e].retrain,
                         env.cnt[e].align_lost
                         ));
        end
      end
      check_failed(1, p, R_NO_LOCK);
      check_failed(0, p, R_NO_TRAIN);
      // The lane is repaired and B takes a link reset (transmit ready low on one lane): the
      // reset clears B's failed set and reasons; B's TS1 on the lane reach A while A is still
      // up, so A takes the lane back and both ends train it.
      lane_log::phase = "link reset";
      env.sb[0].lossy = 1;
      env.sb[1].lossy = 1;
      env.chan[0][p].dead = 0;
      env.inp[1].phy_tx_ready[(p+1)%env.nphy] = 0;
      cycles(100);
      if (env.out[1].link_rst_n) lane_log::fail("B not in link reset with transmit ready low");
      check_failed(1, -1, R_NONE);
      env.inp[1].phy_tx_ready[(p+1)%env.nphy] = 1;
      follow_map(en);
      wait_up(up_timeout);
      for (int e = 0; e < 2; e++) begin
        if (env.out[e].tx_width != 2'(log2w(
                env.nlanes
            )) || env.out[e].rx_width != 2'(log2w(
                env.nlanes
            ))) begin
          lane_log::fail($sformatf("end %0d not back at full width after the link reset", e));
        end
      end
      check_failed(1, -1, R_NONE);
      check_failed(0, -1, R_NONE);
      env.sb[0].n_data = 0;
      env.sb[1].n_data = 0;
      traffic(lane_flit_src::SRC_RANDOM, 2000);
      if (env.sb[0].n_data == 0 || env.sb[1].n_data == 0) begin
        lane_log::fail("no traffic after the link reset");
      end
      drain();
      pass();
      return;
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
    cycles(1000);
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    lane_log::phase = "lane death";
    p = env.tap[0].em[lane_log::rnd(env.tap[0].width)];
    left = en & ~(MAXP'(1) << p);
    reason = (f == F_SIG_LOST) ? R_SIG_LOST : R_LOST;
    lane_log::note($sformatf("lane %0d from A to B dies, signal detect %0d", p, f != F_SIG_LOST));
    t0 = lane_log::cyc;
    env.chan[0][p].dead = 1;
    if (f == F_SIG_LOST) env.inp[1].sig_det[p] = 0;
    wait_failed(1, p, 2000);
    if (env.out[1].lane_fail_reason[p] != reason) begin
      lane_log::fail($sformatf(
                     "end 1 lane %0d failed with reason %0d, %0d predicted",
                     p,
                     env.out[1].lane_fail_reason[p],
                     reason
                     ));
    end
    follow_map(left);
    wait_up(up_timeout);
    lane_log::measured("lane_death_to_up", longint'(lane_log::cyc - t0), "cycles", "8192");
    check_failed(1, p, reason);
    check_failed(0, p, R_NO_TRAIN);
    lane_log::phase  = "after repair";
    env.sb[0].n_data = 0;
    env.sb[1].n_data = 0;
    cycles(3000);
    if (env.sb[0].n_data == 0 || env.sb[1].n_data == 0) begin
      lane_log::fail(
          $sformatf(
          "after the repair: %0d flits received at A, %0d at B", env.sb[0].n_data, env.sb[1].n_data
          ));
    end
    drain();
    check_failed(1, p, reason);
    check_failed(0, p, R_NO_TRAIN);
    pass();
  endtask

endclass
