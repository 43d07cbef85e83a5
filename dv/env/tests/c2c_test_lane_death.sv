// c2c_test_lane_death: both directions under load; one active lane of direction A to B dies
// (no signal, garbage). Both ends must retrain onto the spare lane, replay what was lost and
// deliver every message exactly once and in order, with the credit balanced at the end.
// Counters: LOCK_LOST and LOCK_GAINED of every lane at both ends (below).
class c2c_test_lane_death extends c2c_test_base;
  localparam int unsigned RECOVER_CYCLES = 20_000;  // lane cycles allowed to be up again

  function new(c2c_env env);
    super.new(env, "lane_death");
  endfunction

  virtual task body();
    int unsigned num_lanes;
    int unsigned victim;
    longint unsigned took;
    num_lanes = env.num_phy - 1;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    // Logical lanes sit on the lowest physical lanes after a clean initialization: the victim
    // is an active lane, the spare (the highest physical lane) is idle.
    victim = env.pick(num_lanes);
    $display("[%0t] lane %0d of direction 0 dies", $time, victim);
    env.lane[0].dead[victim] = 1'b1;
    env.lane_cycles(200);
    env.wait_link_up(RECOVER_CYCLES, took);
    $display("MEASURED %s lane_%0d_dead_to_link_up_lane_cycles %0d", name, victim, took + 200);
    env.lane_cycles(3000);
    env.stop_feeding();
    if ((env.probe[0].n_retrain == 0) && (env.probe[1].n_retrain == 0)) begin
      $fatal(1, "lane %0d died and no end retrained", victim);
    end
    expect_counters(victim);
  endtask

  // The victim's signal detect drops (the lane model's dead lane): end B's lane loses block
  // lock once and stays unlocked while the signal is gone (pcs page, block lock); no other
  // lane of either end meets a fault, so none loses lock. Every lane gains lock at most once
  // since the clear: the far end sends valid blocks from its block reset on (LIDLE in
  // S_RESET), so a lane may have locked while the counters were being programmed, or after.
  function void expect_counters(int unsigned victim);
    if (env.cnt == null) return;
    for (int e = 0; e < 2; e++) begin
      env.cnt.xp.range_all(e, P_LOCK_LOST, 0, 0, "no lane fault");
      env.cnt.xp.range_all(e, P_LOCK_GAINED, 0, 1, "locked before the clear or after it");
    end
    env.cnt.xp.exact(1, P_LOCK_LOST, victim, 1, "the dead lane's signal detect dropped");
  endfunction
endclass
