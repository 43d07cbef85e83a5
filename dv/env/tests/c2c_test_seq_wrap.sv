// c2c_test_seq_wrap: credit fields in replayed flits after sequence-number wrap. Long traffic
// both ways (over two wraps of the 10-bit SEQ, more than 2048 data flits per direction),
// with one data flit corrupted in the middle of each wrap period and one a few flits before
// each wrap, so that those replay runs hold SEQ 1023 and SEQ 0. The model predicts one NACK
// and one replay run per corrupted flit; at quiescence the credit balance is exact, and the
// model's bound (no VC ever holds more credit than the far buffer) is checked every cycle.
// At least two replay runs per direction must straddle a wrap.
class c2c_test_seq_wrap extends c2c_test_base;
  localparam int unsigned WRAPS = 2;

  function new(c2c_env env);
    super.new(env, "seq_wrap");
  endfunction

  // Waits until the next new SEQ of direction d is in [lo, lo + 64).
  task automatic wait_seq(int unsigned d, int unsigned lo);
    longint unsigned t;
    t = 0;
    while (!((env.probe[d].next_seq >= lo) && (env.probe[d].next_seq < lo + 64))) begin
      env.lane_cycles(1);
      t++;
      if (t > 100_000) $fatal(1, "dir %0d: SEQ %0d not reached", d, lo);
    end
  endtask

  task automatic corrupt(int unsigned d, int unsigned seq);
    longint unsigned t;
    env.lane[d].corrupt_seq = seq;
    env.lane[d].corrupt_seq_cnt = 1;
    env.model.episodes[d]++;
    t = 0;
    while (env.lane[d].corrupt_seq_cnt != 0) begin
      env.lane_cycles(1);
      t++;
      if (t > 20_000) $fatal(1, "dir %0d: SEQ %0d never sent", d, seq);
    end
  endtask

  task automatic run_dir(int unsigned d);
    for (int w = 0; w < int'(WRAPS); w++) begin
      wait_seq(d, 400);
      corrupt(d, 500);
      wait_seq(d, 900);
      corrupt(d, 1023 - w);
      wait_seq(d, 100);
    end
  endtask

  virtual task body();
    bring_up(1);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    fork
      run_dir(0);
      run_dir(1);
    join
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s dir%0d_data_flits %0d replays_across_wrap %0d", name, d,
               env.probe[d].n_tx_data, env.probe[d].n_replay_wrap);
      if (env.probe[d].n_replay_wrap < 2) begin
        $fatal(1, "dir %0d: %0d replay runs across the SEQ wrap, at least 2 wanted", d,
               env.probe[d].n_replay_wrap);
      end
    end
  endtask
endclass
