// c2c_test_reg_prbs: PRBS-31 on every physical lane of both ends through the lane model
// (TUNE PRBS, applied): each receiver locks on every lane (LANE_STATUS PRBS lock) and counts
// no error; one injected PRBS error (INJ kind PRBS_ERR) on one lane of end A is counted once
// in end B's PRBS_ERR_CNT of that lane and nowhere else; a write clears the count, and the
// read right after it returns zero. PRBS off and a block reset, then the link carries
// traffic. Counters, before that block reset (own events only): PRBS_ERR of every lane (one,
// at B on the injected lane), LOCK_LOST of every lane (each lane in use loses block lock once
// when PRBS replaces the blocks), SKIP corrections of lane 0; then the same events for the
// traffic part (no PRBS error, no lock lost).
class c2c_test_reg_prbs extends c2c_test_reg_base;
  function new(c2c_env env);
    super.new(env, "reg_prbs");
  endfunction

  virtual task body();
    logic [31:0] v;
    logic [31:0] all;
    int unsigned lane;
    bring_up(1);
    all = (32'd1 << env.num_phy) - 1;
    tune(16'h0138, (all << 16) | 32'd2);
    env.lane_cycles(5000);
    for (int d = 0; d < 2; d++) begin
      rd(d, 16'h0404, v);
      if (v[24:16] != all[8:0]) begin
        $fatal(1, "%s: end %0d LANE_STATUS 0x%08h: PRBS lock missing", name, d, v);
      end
      for (int p = 0; p < int'(env.num_phy); p++) env.regs[d].check_wr(16'(16'h0480 + 4 * p), 0);
    end
    env.lane_cycles(2000);
    lane = env.pick(env.num_phy);
    inject(0, gys_reg_pkg::INJ_PRBS_ERR, lane);
    env.lane_cycles(2000);
    for (int p = 0; p < int'(env.num_phy); p++) begin
      logic [31:0] want;
      logic err;
      want = (p == int'(lane)) ? 1 : 0;
      env.regs[1].rd(16'(16'h0480 + 4 * p), v, err);
      if (err || (v[15:0] != want[15:0])) begin
        $fatal(1, "%s: end B PRBS_ERR_CNT[%0d] = %0d, the model predicts %0d", name, p, v[15:0],
               want);
      end
      env.regs[0].check_rd(16'(16'h0480 + 4 * p), v);  // end A: no error
    end
    // Read after write: the read in the next transfer returns the cleared count (WC, and no
    // error injected since).
    env.regs[1].check_wr(16'(16'h0480 + 4 * lane), 0);
    rd(1, 16'(16'h0480 + 4 * lane), v);
    if (v[15:0] != 16'd0) begin
      $fatal(1, "%s: end B PRBS_ERR_CNT[%0d] = %0d right after its clearing write", name, lane,
             v[15:0]);
    end
    $display("MEASURED %s prbs_errors_counted 1", name);
    expect_prbs(lane);
    env.cnt_own_check({name, " (PRBS)"});
    tune(16'h0138, 0);
    bring_up(0);
    env.send_random(0, 40, 1, 5, '1, 10);
    env.send_random(1, 40, 1, 5, '1, 10);
    report_regs();
    expect_traffic();
  endtask

  // The PRBS part. A locked checker counts one error per wrong line bit (pcs page, PRBS
  // checker); the checker locks only on 64 words that follow PRBS-31, and the channel flips no
  // bit, so end B's only error is the injected one on lane, end A has none. Block lock: the
  // lanes in use (the lowest physical lanes after a clean start) were locked with the link up,
  // and the raw PRBS words give a bad header half the time, so each loses lock once (16 bad
  // headers in a window) and cannot gain it again (64 good headers in a row at one position);
  // the spare may or may not have been locked. SKIP: at most the corrections the clocks'
  // offset needs.
  function void expect_prbs(int unsigned lane);
    if (env.cnt == null) return;
    for (int e = 0; e < 2; e++) begin
      env.cnt.xp.range_all(e, P_PRBS_ERR, 0, 0, "no wrong bit on the lane");
      for (int p = 0; p < int'(env.num_phy); p++) begin
        if (p == int'(env.num_phy) - 1)
          env.cnt.xp.range(e, P_LOCK_LOST, p, 0, 1, "the spare: locked before, or never");
        else env.cnt.xp.exact(e, P_LOCK_LOST, p, 1, "PRBS in place of blocks");
      end
      env.cnt.xp.skips_all(e, "200 ppm between the ends");
    end
    env.cnt.xp.exact(1, P_PRBS_ERR, lane, 1, "the injected PRBS error");
  endfunction

  // The traffic part: PRBS off, no lane fault.
  function void expect_traffic();
    if (env.cnt == null) return;
    for (int e = 0; e < 2; e++) begin
      env.cnt.xp.range_all(e, P_PRBS_ERR, 0, 0, "PRBS off");
      env.cnt.xp.range_all(e, P_LOCK_LOST, 0, 0, "no lane fault");
      env.cnt.xp.skips_all(e, "200 ppm between the ends");
    end
  endfunction
endclass
