// lane_test_silent: a far end silent on every lane while the link is up (Errors: alignment
// lost; gys_mlane unit page, alignment timeouts). All lanes enabled, AM every 256 data blocks,
// SKIP every 1024, random traffic both ways, strict scoreboards until the fault. Then every
// lane from A to B stops carrying A's blocks, for QUIET_CYCLES:
// * S_MUTE: nothing is delivered (receive valid low, the words of that time lost). B's deskew
//   sees no pop for its stall bound of 128 lane cycles: alignment lost no earlier than 128 and
//   no later than MUTE_BOUND cycles after the stop.
// * S_STUCK: every word is one constant data block (valid header, so block lock holds). B pops
//   data and no AM: alignment lost by the AM timeout, 2 x 256 + 64 data blocks after the last
//   AM, so no earlier than STUCK_MIN and no later than STUCK_MAX cycles after the stop.
// In both B retrains with cause ALIGN_LOST; when the channel carries A's blocks again both ends
// come up on all lanes with no lane failed. The flits lost or corrupted at B are at most those
// A sent from the stop until A left data mode, plus the few in flight (LOSS_SLACK); those at A
// at most LOSS_SLACK. Once each end has received a new data flit the scoreboards are strict
// again, and every flit sent from then on must arrive exactly once.
class lane_test_silent extends lane_test;

  typedef enum int {
    S_MUTE,
    S_STUCK
  } mode_e;

  localparam int unsigned AM_INT = 256;
  localparam int unsigned QUIET_CYCLES = 2000;
  localparam int unsigned STALL_CYCLES = 128;  // the deskew's stall bound (unit page)
  // Stop to B's alignment-lost event: the buffered words (receive stages, elastic buffer, lane
  // skew) drain before the stall count starts.
  localparam int unsigned MUTE_BOUND = STALL_CYCLES + 40;
  // AM timeout at 2 x AM_INT + 64 data pops since the last AM; the last AM came at most AM_INT
  // data blocks before the first constant block reached the deskew.
  localparam int unsigned STUCK_MIN = AM_INT + 64 - 8;
  localparam int unsigned STUCK_MAX = 2 * AM_INT + 64 + 48;
  localparam int unsigned LOSS_SLACK = 16;

  mode_e m;

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
  endfunction

  function longint unsigned sent(int e);
    return env.tap[e].n_data + env.tap[e].n_null;
  endfunction

  // Lossy until end e has received a data flit again, then strict.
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
    longint unsigned t0;
    longint unsigned dt;
    longint unsigned sent0;
    longint unsigned sent1;
    longint unsigned bad[2];
    int unsigned n_al;
    int unsigned n_rt;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, AM_INT, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    env.clear_counts(0);
    env.clear_counts(1);
    lane_log::phase = "traffic";
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    cycles(1500 + lane_log::rnd(AM_INT * 2));
    check_clean("before the fault");
    // From the fault on flits go missing; the scoreboards count them.
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    for (int e = 0; e < 2; e++) bad[e] = env.sb[e].n_lost + env.sb[e].n_corrupt;
    lane_log::phase = (m == S_MUTE) ? "far end muted" : "far end stuck";
    n_al = env.cnt[1].align_lost;
    n_rt = env.cnt[1].retrain;
    sent0 = sent(0);
    t0 = lane_log::cyc;
    for (int p = 0; p < int'(env.nphy); p++) begin
      if (m == S_MUTE) env.chan[0][p].mute = 1;
      else env.chan[0][p].stuck = 1;
    end
    while (env.cnt[1].align_lost == n_al) begin
      cycles(1);
      if (lane_log::cyc - t0 > 4 * STUCK_MAX) lane_log::fail("B never lost alignment");
    end
    dt = lane_log::cyc - t0;
    lane_log::measured((m == S_MUTE) ? "mute_to_align_lost" : "stuck_to_align_lost", longint'(dt),
                       "cycles", (m == S_MUTE) ? $sformatf("%0d..%0d", STALL_CYCLES, MUTE_BOUND
                       ) : $sformatf("%0d..%0d", STUCK_MIN, STUCK_MAX));
    if (m == S_MUTE && (dt < STALL_CYCLES || dt > MUTE_BOUND)) begin
      lane_log::fail($sformatf(
                     "alignment lost %0d cycles after the stop, expected %0d..%0d",
                     dt,
                     STALL_CYCLES,
                     MUTE_BOUND
                     ));
    end
    if (m == S_STUCK && (dt < STUCK_MIN || dt > STUCK_MAX)) begin
      lane_log::fail(
          $sformatf(
          "alignment lost %0d cycles after the stop, expected %0d..%0d", dt, STUCK_MIN, STUCK_MAX));
    end
    while (env.cnt[1].retrain == n_rt) begin
      cycles(1);
      if (lane_log::cyc - t0 > 4 * STUCK_MAX) lane_log::fail("B did not retrain");
    end
    if (env.out[1].retrain_cause != RC_ALIGN_LOST) begin
      lane_log::fail($sformatf("B retrain cause %0d, expected ALIGN_LOST", env.out[1].retrain_cause
                     ));
    end
    // A leaves data mode once B's TS1 reaches it; what A sent until then is lost.
    while (env.tap[0].in_data) begin
      cycles(1);
      if (lane_log::cyc - t0 > QUIET_CYCLES) lane_log::fail("A still in data mode");
    end
    sent1 = sent(0);
    if (lane_log::cyc - t0 < QUIET_CYCLES) cycles(int'(QUIET_CYCLES - (lane_log::cyc - t0)));
    lane_log::phase = "resumed";
    for (int p = 0; p < int'(env.nphy); p++) begin
      env.chan[0][p].mute  = 0;
      env.chan[0][p].stuck = 0;
    end
    wait_up(up_timeout);
    for (int e = 0; e < 2; e++) begin
      if (env.out[e].tx_width != 2'(log2w(
              env.tap[e].width
          )) || env.out[e].rx_width != 2'(log2w(
              env.tap[e].width
          ))) begin
        lane_log::fail($sformatf("end %0d not back at the full width", e));
      end
    end
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    resync(0);
    resync(1);
    for (int e = 0; e < 2; e++) bad[e] = env.sb[e].n_lost + env.sb[e].n_corrupt - bad[e];
    lane_log::note($sformatf(
                   "flits lost or corrupted: %0d at B (%0d sent by A meanwhile), %0d at A",
                   bad[1],
                   sent1 - sent0,
                   bad[0]
                   ));
    if (bad[1] > sent1 - sent0 + LOSS_SLACK) begin
      lane_log::fail($sformatf(
                     "%0d flits lost or corrupted at B, at most %0d expected",
                     bad[1],
                     sent1 - sent0 + LOSS_SLACK
                     ));
    end
    if (bad[0] > LOSS_SLACK) begin
      lane_log::fail($sformatf("%0d flits lost or corrupted at A", bad[0]));
    end
    lane_log::phase = "after the recovery";
    traffic(lane_flit_src::SRC_RANDOM, 3000);
    drain();
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    pass();
  endtask

endclass
