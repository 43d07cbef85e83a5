// c2c_test_nack_in_replay: a NACK that arrives during a replay. Per direction, under load, the
// lane model corrupts the data flit of SEQ S twice, its original and its first replay, so the
// receiver's episode stays open and the sender's replay timer expires; the timer's replay
// resends every outstanding flit (as many as the replay buffer holds, longer than the round
// trip). The model then corrupts the replayed copy of S+1: a new episode whose NACK reaches
// the sender while that replay is still running and restarts it. The model predicts, per
// direction, two NACKs, one timer expiry and three replay runs; the probe must see a NACK
// received during a replay run.
class c2c_test_nack_in_replay extends c2c_test_base;
  function new(c2c_env env);
    super.new(env, "nack_in_replay");
  endfunction

  task automatic wait_corrupted(int unsigned d, string what);
    longint unsigned t;
    t = 0;
    while (env.lane[d].corrupt_seq_cnt != 0) begin
      env.lane_cycles(1);
      t++;
      if (t > 20_000) $fatal(1, "dir %0d: %s never sent", d, what);
    end
  endtask

  virtual task body();
    bring_up(1);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    for (int d = 0; d < 2; d++) begin
      int s;
      longint unsigned timers;
      longint unsigned t;
      s = (int'(env.probe[d].next_seq) + 16) % 1024;
      env.lane[d].corrupt_seq = s;
      env.lane[d].corrupt_seq_cnt = 2;
      env.model.episodes[d] += 2;
      env.model.timer_episodes[d] += 1;
      timers = env.probe[d].n_timer;
      wait_corrupted(d, $sformatf("SEQ %0d and its replay", s));
      t = 0;
      while (env.probe[d].n_timer == timers) begin
        env.lane_cycles(1);
        t++;
        if (t > 5000) $fatal(1, "dir %0d: no replay-timer expiry after SEQ %0d was lost", d, s);
      end
      env.lane[d].corrupt_seq = (s + 1) % 1024;
      env.lane[d].corrupt_seq_cnt = 1;
      wait_corrupted(d, $sformatf("SEQ %0d replayed", (s + 1) % 1024));
      env.lane_cycles(3000);
      $display("MEASURED %s dir%0d_nacks_received_during_replay %0d", name, d,
               env.probe[d].n_nack_in_replay);
      if (env.probe[d].n_nack_in_replay == 0) begin
        $fatal(1, "dir %0d: no NACK reached the sender during a replay run", d);
      end
    end
    env.stop_feeding();
  endtask
endclass
