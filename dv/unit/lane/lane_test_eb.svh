// lane_test_eb: elastic-buffer overflow and underflow recovery (Errors: elastic buffer over/
// underflow: count, restart that buffer; gys_pcs unit page, elastic buffer). End B's lane clock
// runs PPM faster than A's, AM and SKIP every 256 blocks (SKIPs cover about 3,900 ppm), all
// lanes enabled, bip_thresh 8, random traffic both ways, strict scoreboards until the fault.
// Then one end stops sending SKIPs (skip_interval 0) until the first buffer error at the other
// end, and sends them again from then on. Every lane of a direction runs on the same clocks,
// so the buffers of several lanes may fail within a few cycles.
// * E_OVF: B sends no SKIP, so A's buffers fill: overflow at A. An overflowed lane drops blocks
//   until its buffer is back at its middle level. Lanes that dropped different counts are out
//   of step: A loses alignment and retrains (cause ALIGN_LOST). Lanes in use that all dropped
//   the same count stay aligned; each then shows a BIP error at the next AM.
// * E_UNF: A sends no SKIP, so B's buffers drain: underflow at B. The buffer restarts with a
//   few blocks: the lane falls behind by that many, which the deskew absorbs when the skew
//   leaves room (no flit lost), else B loses alignment and retrains.
// Checks: the buffer error is counted at the receiving end within ERR_WAIT cycles and never at
// the other end; no lane failed at either end; the flits lost or corrupted at the receiving end
// are at most those the sender put on the lanes from the error until both ends were up again
// (plus LOSS_WINDOW block times in flight), or those of one AM interval without a retrain;
// once each end has a data flit again the scoreboards are strict; then STEADY_CYCLES of traffic
// with no receive error of any kind: the buffers restarted and SKIPs hold them.
class lane_test_eb extends lane_test;

  typedef enum int {
    E_OVF,
    E_UNF
  } mode_e;

  localparam int PPM = 2000;
  localparam int unsigned INTERVAL = 256;
  localparam int unsigned ERR_WAIT = 20000;
  localparam int unsigned SETTLE_CYCLES = 3000;
  localparam int unsigned STEADY_CYCLES = 8000;
  // Blocks in flight between the sender and the deskew (lane skew, receive stages, buffer)
  localparam int unsigned LOSS_WINDOW = 64;

  mode_e m;

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
  endfunction

  function longint unsigned eb_errs(int e);
    longint unsigned n;
    n = 0;
    for (int p = 0; p < int'(env.nphy); p++) n += env.cnt[e].eb_err[p];
    return n;
  endfunction

  function longint unsigned sent(int e);
    return env.tap[e].n_data + env.tap[e].n_null;
  endfunction

  task resync(int e);
    longint unsigned n0;
    int unsigned c;
    n0 = env.sb[e].n_data;
    c  = 0;
    while (env.sb[e].n_data == n0) begin
      cycles(1);
      c++;
      if (c > 4000) lane_log::fail($sformatf("end %0d received no data flit after the fault", e));
    end
    env.sb[e].lossy = 0;
  endtask

  virtual task run();
    bit [MAXP-1:0] en;
    int snd;  // end that stops sending SKIPs
    int rcv;  // end whose buffers fail
    longint unsigned t0;
    longint unsigned sent0;
    longint unsigned sent1;
    longint unsigned bad[2];
    longint unsigned flit_cyc;
    int unsigned rt[2];
    int unsigned err_lane;
    bit retrained;
    bit went_down;
    longint unsigned t1;
    longint unsigned up_cyc;
    longint unsigned limit;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    snd = (m == E_OVF) ? 1 : 0;
    rcv = 1 - snd;
    env.period[1] = env.period[0] / (1.0 + real'(PPM) * 1.0e-6);
    set_lanes(en, INTERVAL, INTERVAL);
    // Blocks dropped at an overflow may leave the lanes aligned and show as BIP errors; the
    // highest threshold keeps such a lane in use (a BIP failure is another test's subject).
    for (int e = 0; e < 2; e++) env.inp[e].cfg.bip_thresh = 8'd8;
    set_skew((env.deskew >= 8) ? 4 : 0);
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    env.clear_counts(0);
    env.clear_counts(1);
    lane_log::phase = "traffic";
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    cycles(2000);
    check_clean("before the fault");
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    for (int e = 0; e < 2; e++) begin
      bad[e] = env.sb[e].n_lost + env.sb[e].n_corrupt;
      rt[e]  = env.cnt[e].retrain;
    end
    lane_log::phase = $sformatf("end %0d sends no SKIP", snd);
    env.inp[snd].cfg.skip_interval = 16'd0;
    t0 = lane_log::cyc;
    while (eb_errs(
        rcv
    ) == 0) begin
      cycles(1);
      if (lane_log::cyc - t0 > ERR_WAIT) begin
        lane_log::fail($sformatf("no buffer error at end %0d after %0d cycles", rcv, ERR_WAIT));
      end
    end
    sent0 = sent(snd);
    err_lane = 0;
    for (int p = 0; p < int'(env.nphy); p++) if (env.cnt[rcv].eb_err[p] != 0) err_lane = p;
    lane_log::measured((m == E_OVF) ? "skips_off_to_overflow" : "skips_off_to_underflow",
                       longint'(lane_log::cyc - t0), "cycles", "none");
    lane_log::note($sformatf("buffer error at end %0d on lane %0d", rcv, err_lane));
    t1 = lane_log::cyc;
    // SKIPs again; the transmit reference restarts its SKIP spacing check at the change.
    env.inp[snd].cfg.skip_interval = 16'(INTERVAL);
    env.tap[snd].skip_seen = 0;
    lane_log::phase = "recovery";
    // The flits the sender puts on the lanes until the receiving end is up again may be lost.
    sent1 = sent0;
    went_down = 0;
    up_cyc = 0;
    for (int i = 0; i < int'(SETTLE_CYCLES); i++) begin
      cycles(1);
      // Up again: lanes up and the retrain over (lanes_up alone also shows in the drain).
      if (!env.out[rcv].lanes_up || env.out[rcv].retrain) went_down = 1;
      if (went_down && up_cyc == 0 && env.out[0].lanes_up && env.out[1].lanes_up &&
          !env.out[0].retrain && !env.out[1].retrain) begin
        sent1  = sent(snd);
        up_cyc = lane_log::cyc - t1;
      end
    end
    if (!env.out[0].lanes_up || !env.out[1].lanes_up) begin
      wait_up(up_timeout);
      sent1  = sent(snd);
      up_cyc = lane_log::cyc - t1;
    end
    retrained = (env.cnt[0].retrain != rt[0]) || (env.cnt[1].retrain != rt[1]);
    if (went_down) begin
      lane_log::measured((m == E_OVF) ? "overflow_to_up" : "underflow_to_up", longint'(up_cyc),
                         "cycles", "none");
    end
    if (retrained && env.cnt[rcv].retrain != rt[rcv] &&
        env.out[rcv].retrain_cause != RC_ALIGN_LOST) begin
      lane_log::fail(
          $sformatf(
          "end %0d retrain cause %0d, expected ALIGN_LOST", rcv, env.out[rcv].retrain_cause));
    end
    // Without a retrain, an overflow on a lane in use is reported by that lane's BIP check at
    // the next AM (blocks dropped), since every lane in use dropped as many blocks.
    if (m == E_OVF && !retrained) begin
      for (int l = 0; l < int'(env.tap[snd].width); l++) begin
        if (env.cnt[rcv].eb_err[env.tap[snd].em[l]] != 0 && env.cnt[rcv].bip_err[l] == 0) begin
          lane_log::fail($sformatf(
                         "lane %0d overflowed at end %0d without a retrain or a BIP error",
                         env.tap[snd].em[l],
                         rcv
                         ));
        end
      end
    end
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    if (eb_errs(snd) != 0) begin
      lane_log::fail($sformatf("%0d buffer errors at end %0d", eb_errs(snd), snd));
    end
    resync(0);
    resync(1);
    // Flits a sender puts on the lanes in LOSS_WINDOW block times, and in one AM interval.
    flit_cyc = (FLIT_BLOCKS / env.tap[snd].width);
    for (int e = 0; e < 2; e++) bad[e] = env.sb[e].n_lost + env.sb[e].n_corrupt - bad[e];
    lane_log::note($sformatf(
                   {
                     "retrains %0d and %0d, alignment lost %0d, buffer errors %0d; flits lost %0d ",
                     "and corrupted %0d at end %0d (%0d sent meanwhile), %0d at the other"
                   },
                   env.cnt[0].retrain - rt[0],
                   env.cnt[1].retrain - rt[1],
                   env.cnt[rcv].align_lost,
                   eb_errs(
                       rcv
                   ),
                   env.sb[rcv].n_lost,
                   env.sb[rcv].n_corrupt,
                   rcv,
                   sent1 - sent0,
                   bad[snd]
                   ));
    if (m == E_UNF && !retrained && (bad[0] != 0 || bad[1] != 0)) begin
      lane_log::fail("flits lost after an underflow without a retrain");
    end
    limit = retrained ? sent1 - sent0 + LOSS_WINDOW / flit_cyc + 2 : INTERVAL / flit_cyc + 4;
    if (bad[rcv] > limit) begin
      lane_log::fail(
          $sformatf(
          "%0d flits lost or corrupted at end %0d, at most %0d expected", bad[rcv], rcv, limit));
    end
    if (bad[snd] > LOSS_WINDOW / flit_cyc + 2) begin
      lane_log::fail($sformatf("%0d flits lost or corrupted at end %0d", bad[snd], snd));
    end
    // Steady again: the buffers hold with SKIPs, nothing is lost.
    env.clear_counts(0);
    env.clear_counts(1);
    lane_log::phase = "steady after the recovery";
    traffic(lane_flit_src::SRC_RANDOM, STEADY_CYCLES);
    drain();
    check_clean("after the recovery");
    pass();
  endtask

endclass
