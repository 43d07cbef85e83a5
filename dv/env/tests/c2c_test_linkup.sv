// c2c_test_linkup: link up from reset with random skew per lane, one inverted pair per
// direction and the two ends' clocks 200 ppm apart; then a little traffic both ways. Counters:
// the per-lane block-lock, header, elastic-buffer and SKIP events of every lane (below).
class c2c_test_linkup extends c2c_test_base;
  function new(c2c_env env);
    super.new(env, "linkup");
  endfunction

  virtual task body();
    bring_up(1);
    for (int d = 0; d < 2; d++) env.send_random(d, 40, 1, 5, '1, 10);
    expect_counters();
  endtask

  // No lane fault: each lane gains block lock at most once since the clear (the far end sends
  // valid blocks from its block reset on, LIDLE in S_RESET, so a lane may lock while the
  // counters are being programmed, or after) and never loses it; a locked lane counts no bad
  // header (an inverted pair still has valid headers); the elastic buffers correct the 200
  // ppm without an error, with at most the SKIP corrections the offset needs.
  function void expect_counters();
    if (env.cnt == null) return;
    for (int e = 0; e < 2; e++) begin
      env.cnt.xp.range_all(e, P_LOCK_GAINED, 0, 1, "locked before the clear or after it");
      env.cnt.xp.range_all(e, P_LOCK_LOST, 0, 0, "no lane fault");
      env.cnt.xp.range_all(e, P_HDR_ERR, 0, 0, "no lane fault");
      env.cnt.xp.range_all(e, P_EB_ERR, 0, 0, "no lane fault, 200 ppm");
      env.cnt.xp.skips_all(e, "200 ppm between the ends");
    end
  endfunction
endclass
