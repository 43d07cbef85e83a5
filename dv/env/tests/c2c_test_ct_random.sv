// c2c_test_ct_random: the random test's constrained-random streams both ways over random lane
// skew and random egress backpressure, with both ends in cut-through and random bit errors on
// every active lane (BER_PPM per lane while the streams run). The errors hit data and control
// blocks alike, so the model predicts no episode count (as the ber test); aborts are allowed
// from the lane model's records (failed copies, faults it cannot place). Expected: every
// message once and in order, the credit balanced (clean traffic on every VC after the errors),
// each end replayed at least once (the errors go on at full load until each has).
class c2c_test_ct_random extends c2c_test_ct_base;
  localparam int unsigned MSGS_PER_ROUND = 150;
  localparam int unsigned MAX_GAP_PCT = 40;
  localparam int unsigned BER_PPM = 2;
  localparam int unsigned MAX_EXTRA = 16;

  function new(c2c_env env);
    super.new(env, "ct_random");
  endfunction

  // Each receiver has seen a CRC error and each sender has replayed.
  function bit errors_seen();
    for (int d = 0; d < 2; d++) begin
      if ((env.probe[d].n_crc_err == 0) || (env.probe[d].n_replay == 0)) return 0;
    end
    return 1;
  endfunction

  virtual task body();
    int unsigned num_lanes;
    int unsigned extra;
    num_lanes = env.num_phy - 1;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    for (int d = 0; d < 2; d++) env.mon[d].stall_pct = $urandom_range(60, 0);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < int'(num_lanes); p++) env.lane[d].ber_ppm[p] = BER_PPM;
    end
    for (int round = 0; round < 4; round++) begin
      for (int d = 0; d < 2; d++) begin
        int unsigned queued;
        queued = env.drv[d].backlog();
        while (env.drv[d].backlog() < queued + MSGS_PER_ROUND) env.send_stream(d, MAX_GAP_PCT);
      end
      env.lane_cycles($urandom_range(3000, 500));
    end
    // The errors go on until each receiver has seen a CRC error and each sender has replayed
    // (the replay checks need both), with the link at full load: a NACK that arrives with
    // nothing outstanding starts no replay (replay unit page), and at x8 the streams leave the
    // link idle so often that every error of a direction may hit a flit sent with nothing
    // outstanding.
    extra = 0;
    if (!errors_seen()) begin
      fork
        begin
          env.keep_fed(4, 1, 5, '1, 5);
        end
      join_none
      while ((extra < MAX_EXTRA) && !errors_seen()) begin
        env.lane_cycles(2000);
        extra++;
      end
      env.stop_feeding();
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < int'(num_lanes); p++) env.lane[d].ber_ppm[p] = 0;
    end
    // Clean traffic on every VC both ways after the errors: a credit value is repaired only by
    // a later flit that carries it (protocol page, Credits: unreturned credit is counted against
    // the last control flit sent, hit or not), so a credit flit lost at the end of the errors
    // would leave the balance short at quiescence.
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(env.num_vcs); v++) env.send_random(d, 10, 1, 5, 1 << v, 0);
    end
  endtask
endclass
