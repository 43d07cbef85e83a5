// c2c_test_skip_at_am: SKIP removal on one lane in the block where another lane carries an AM.
// Direction A to B runs 200 ppm fast into B's elastic buffers, which delete SKIPs. The AM
// interval is 32 data blocks and the SKIP interval 32 blocks (forced: the register unit is not
// there yet): a SKIP period one block shorter than the AM period, so the SKIP drifts onto the AM
// and then stays in the block time right after it on every lane. With the lanes of that
// direction skewed by whole blocks, 0, 1, 2, ... blocks, lane p's SKIP leaves the lane model in
// the block time of lane p + 1's AM. The bench counts the SKIPs that B's elastic buffers delete
// among them; the test fails if there is none. Under load both ways every message must be
// delivered exactly once with no replay (the deletion changes nothing downstream).
class c2c_test_skip_at_am extends c2c_test_base;
  function new(c2c_env env);
    super.new(env, "skip_at_am");
  endfunction

  virtual task body();
    longint unsigned cycles;
    longint unsigned coinc;
    longint unsigned dels;
    int unsigned spread;
    // The lane model's and the tuning interface's initial values are set at time 0: the
    // test's settings come after them.
    env.lane_cycles(1);
    env.tune.am_interval = 16'd32;
    env.tune.skip_interval = 16'd32;
    env.tune.en = 1'b1;
    // Whole-block skews within the deskew FIFO (less one block for the elastic-buffer phases).
    spread = (env.deskew_depth > 4) ? env.num_phy : 3;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < int'(env.num_phy); p++) env.lane[d].skew_bits[p] = 66 * (p % spread);
      env.lane[d].invert = '0;
    end
    cycles = (env.num_phy - 1 == 8) ? 10_000 : 20_000;
    bring_up(0);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(cycles);
    env.stop_feeding();
    coinc = 0;
    dels  = 0;
    for (int p = 0; p < int'(env.num_phy); p++) begin
      coinc += env.lane[0].skip_at_am[p];
      dels += env.probe[1].n_skip_del[p];
    end
    $display("MEASURED %s skips_at_am %0d skips_deleted %0d deleted_at_am %0d", name, coinc, dels,
             env.skip_at_am_deleted(0));
    if (env.skip_at_am_deleted(0) == 0) begin
      $fatal(1, "no SKIP deleted in another lane's AM block time (%0d such SKIPs, %0d %s)", coinc,
             dels, "deletions");
    end
  endtask
endclass
