// c2c_test_am_watchdog: alignment watchdog. The lane model corrupts every AM of one lane of
// direction A to B from reset, so B's deskew never aligns; traffic is queued at both ends
// before link up. The watchdog (its reset value, 65536 lane cycles; 8192 forced at SOCKET and
// in the second variant to keep the run short) must restart the lanes. In the first variant
// the lane's AMs are good again after the restart and the link comes up at full width; in the
// second they stay bad and the link must come up without that lane, on the spare, the lane
// failed at B with reason ALIGN. Every message is delivered exactly once.
class c2c_test_am_watchdog extends c2c_test_base;
  bit stuck;
  localparam int unsigned S_ALIGN = 7;  // gys_train state code (the unit page's state table)
  localparam int unsigned R_ALIGN = 6;  // lane failure reason ALIGN (the unit page's table)

  static function string variant_name(bit stuck);
    if (stuck) return "am_watchdog_stuck";
    return "am_watchdog";
  endfunction

  function new(c2c_env env, bit stuck);
    super.new(env, variant_name(stuck));
    this.stuck = stuck;
  endfunction

  virtual task body();
    int unsigned bad;
    int unsigned full;
    longint unsigned took;
    longint unsigned wd;
    bit seen_align;
    bit restarted;
    logic [3:0] st[2];
    // The lane model's and the tuning interface's initial values are set at time 0: the
    // test's settings come after them.
    env.lane_cycles(1);
    full = env.expected_width(env.num_phy - 1);
    wd   = 65536;
    // The stuck variant forces 8192 at both configurations too: it waits for several watchdog
    // periods.
    if ((env.num_phy - 1 == 8) || stuck) begin
      wd = 8192;
      env.tune.watchdog = 20'(wd);
      env.tune.en = 1'b1;
    end
    env.random_lanes();
    bad = env.pick(env.num_phy - 1);
    env.lane[0].am_corrupt[bad] = 1'b1;
    env.model.unpredicted_errors = 1;  // the restart may retrain the far end
    env.model.lane_loss = 1;
    env.reset_both();
    for (int d = 0; d < 2; d++) env.send_stream(d, 20);
    took = 0;
    st[0] = 4'hF;
    st[1] = 4'hF;
    seen_align = 0;
    restarted = 0;
    while (!env.link_up()) begin
      env.lane_cycles(1);
      took++;
      for (int e = 0; e < 2; e++) begin
        if (env.probe[e].train_state != st[e]) begin
          st[e] = env.probe[e].train_state;
          $display("[%0t] end %s: training state %0d, failed %b", $time, e ? "B" : "A", st[e],
                   env.probe[e].lane_failed);
        end
      end
      if (env.probe[1].train_state == 4'(S_ALIGN)) seen_align = 1;
      else if (seen_align && !restarted) begin
        restarted = 1;
        $display("[%0t] B left alignment after %0d lane cycles", $time, took);
        if (!stuck) env.lane[0].am_corrupt[bad] = 1'b0;
      end
      if (took > 4 * wd + 20_000) $fatal(1, "link not up %0d lane cycles after reset", took);
    end
    $display("MEASURED %s link_up_lane_cycles %0d (AMs of lane %0d corrupted: %0d)", name, took,
             bad, env.lane[0].am_corrupted[bad]);
    if (!restarted || (took < wd)) begin
      $fatal(1, "link up after %0d lane cycles without an alignment watchdog restart", took);
    end
    env.cov.sample_lane(LANE_WATCHDOG, full);
    if (!env.width_is(full)) begin
      $fatal(1, "link up at width codes %0d/%0d, expected %0d", env.probe[0].tx_width,
             env.probe[1].tx_width, full);
    end
    if (stuck && !env.probe[1].lane_failed[bad]) begin
      $fatal(1, "lane %0d with bad AMs still in use at B", bad);
    end
    // The watchdog names the lane that never showed an AM while the others did (gys_train
    // unit page, failure reasons): B fails it for alignment.
    if (stuck && (env.probe[1].lane_fail_reason[bad] != 4'(R_ALIGN))) begin
      $fatal(1, "lane %0d with bad AMs failed at B with reason %0d, expected ALIGN (%0d)", bad,
             env.probe[1].lane_fail_reason[bad], R_ALIGN);
    end
    env.lane[0].am_corrupt[bad] = 1'b0;
    for (int d = 0; d < 2; d++) env.send_random(d, 60, 1, 5, '1, 5);
  endtask
endclass
