// lane_test_loopback: near-end loopback (i_loopback) on one lane of A whose incoming pair
// carries only random bits (a dead lane), so anything A's lane receives can only come from
// its own transmitter. Phase 1, PRBS-31 on that lane: A's checker must lock and count the
// injected error pulses exactly. Phase 2, PRBS off: the lane must gain block lock on its own
// training blocks, which must decode as A's TS (A's physical lane number and configuration).
// Phase 3, loopback off: with the dead pair the lane must lose lock. In phases 1 and 2 A's
// PHY word on the looped lane must be all zeros (the transmit tap checks every word after the
// switch; here the count of words so checked must cover the phase) and B's lane p, which
// receives that word, must not be locked (the far end sees the lane lose lock).
class lane_test_loopback extends lane_test;

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  virtual task run();
    bit [MAXP-1:0] en;
    int unsigned p;
    int unsigned inj;
    int unsigned base;
    longint unsigned mute0;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 1024, 1024);
    set_skew(1);
    p = lane_log::rnd(env.nphy);
    env.chan[1][p].dead = 1;
    env.inp[0].cfg.loopback[p] = 1;
    env.inp[0].cfg.prbs_mode = PRBS_31;
    env.inp[0].cfg.prbs_lanes = '0;
    env.inp[0].cfg.prbs_lanes[p] = 1;
    reset_ends();
    lane_log::phase = "loopback PRBS-31";
    cycles(600);
    if (!env.out[0].prbs_locked[p]) lane_log::fail($sformatf("lane %0d: no PRBS lock", p));
    check_muted(p, 600 - 2 * LB_SWITCH_CYC);
    base = env.cnt[0].prbs_err[p];
    if (base != 0) lane_log::fail($sformatf("lane %0d: %0d PRBS errors in loopback", p, base));
    inj = 0;
    for (int c = 0; c < 200; c++) begin
      env.inp[0].prbs_err_inject[p] = lane_log::chance(30);
      inj += int'(env.inp[0].prbs_err_inject[p]);
      cycles(1);
    end
    env.inp[0].prbs_err_inject = '0;
    cycles(100);
    if (env.cnt[0].prbs_err[p] != inj) begin
      lane_log::fail($sformatf(
                     "lane %0d: %0d PRBS errors counted in loopback, %0d injected",
                     p,
                     env.cnt[0].prbs_err[p],
                     inj
                     ));
    end
    lane_log::phase = "loopback blocks";
    env.inp[0].cfg.prbs_mode = PRBS_OFF;
    env.inp[0].cfg.prbs_lanes = '0;
    env.ts_seen[0][p] = 0;
    mute0 = env.tap[0].mute_words[p];
    cycles(2000);
    if (!env.out[0].rx_locked[p]) lane_log::fail($sformatf("lane %0d: no block lock", p));
    if (env.ts_seen[0][p] == 0) lane_log::fail($sformatf("lane %0d: no TS of its own", p));
    if (env.tap[0].mute_words[p] - mute0 != 2000) begin
      lane_log::fail($sformatf(
                     "lane %0d: %0d of 2000 PHY words checked muted in loopback",
                     p,
                     env.tap[0].mute_words[p] - mute0
                     ));
    end
    check_muted(p, 0);
    lane_log::phase = "loopback off";
    env.inp[0].cfg.loopback[p] = 0;
    // A's lane p now receives only random bits: it loses lock and is failed, and the retrain
    // maps the logical lanes over the other lanes (Protocol, Training, step 3).
    en[p] = 0;
    env.expect_map(en);
    cycles(2000);
    if (env.out[0].rx_locked[p]) begin
      lane_log::fail($sformatf("lane %0d: still locked on a dead pair without loopback", p));
    end
    pass();
  endtask

  // A's PHY words on lane p checked muted (at least min_words since the reset), and B's lane
  // p, which receives them, not locked.
  task check_muted(int unsigned p, longint unsigned min_words);
    if (env.tap[0].mute_words[p] < min_words) begin
      lane_log::fail($sformatf(
                     "lane %0d: %0d PHY words checked muted in loopback, expected at least %0d",
                     p,
                     env.tap[0].mute_words[p],
                     min_words
                     ));
    end
    if (env.out[1].rx_locked[p]) begin
      lane_log::fail($sformatf("lane %0d: far end locked to a lane in near-end loopback", p));
    end
  endtask

endclass
