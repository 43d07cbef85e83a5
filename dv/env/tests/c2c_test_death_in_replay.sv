// c2c_test_death_in_replay: a lane that dies mid-replay. Under load the lane model corrupts one
// data flit of direction A to B; once A's replay run has started, a lane in use of that
// direction dies inside the run. The link must retrain onto the spare within the 8192-cycle
// target, replay again and deliver every message exactly once.
class c2c_test_death_in_replay extends c2c_test_base;
  function new(c2c_env env);
    super.new(env, "death_in_replay");
  endfunction

  virtual task body();
    int unsigned victim;
    longint unsigned took;
    longint unsigned t;
    bit down;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    env.lane[0].corrupt_seq = (int'(env.probe[0].next_seq) + 16) % 1024;
    env.lane[0].corrupt_seq_cnt = 1;
    t = 0;
    while (env.probe[0].replay_active !== 1'b1) begin
      env.lane_cycles(1);
      t++;
      if (t > 5000) $fatal(1, "no replay run after the corrupted flit");
    end
    env.lane_cycles(3);
    if (env.probe[0].replay_active !== 1'b1) $fatal(1, "the replay run ended before the death");
    victim = env.used_lane(0, env.pick(env.num_phy - 1));
    env.lane[0].dead[victim] = 1'b1;
    $display("[%0t] lane %0d of direction 0 dies during a replay run", $time, victim);
    env.cov.sample_race(RACE_DEATH_IN_REPLAY);
    env.wait_relink(2000, 20_000, took, down);
    $display("MEASURED %s lane_%0d_dead_to_link_up_lane_cycles %0d", name, victim, took);
    if (took > env.RESUME_TARGET) begin
      $fatal(1, "link up %0d lane cycles after the death, target %0d", took, env.RESUME_TARGET);
    end
    env.cov.sample_lane(LANE_DEATH, env.expected_width(env.num_phy - 1));
    env.check_traffic_resumes("after the death", 3000);
    env.lane_cycles(2000);
    env.stop_feeding();
  endtask
endclass
