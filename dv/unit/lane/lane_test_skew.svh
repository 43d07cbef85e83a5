// lane_test_skew: lanes skewed beyond the deskew FIFOs (Lane format, Deskew: "A FIFO that
// fills before alignment marks the skew too large for that lane"; Protocol, Training: a lane
// failure is a retrain cause and the spare replaces a failed lane, narrower widths follow). All
// lanes enabled at both ends, AM interval 256, alignment watchdog WD_CYCLES and attempt timeout
// INIT_CYCLES at both ends, equal receive clock phases, random traffic both ways (lossy
// scoreboards). The lanes of the skewed direction have no bit offset and, but for the late
// lanes, no delay; the other direction has a small skew.
// * K_RESET (skew_beyond): two cases, each from a block reset with the spare free. One used
//   lane from A to B late by LATE_BLOCKS whole blocks (TESTCHIP 14, SOCKET 24; +skew_blocks=N),
//   then one used lane from B to A late by exactly DESKEW_DEPTH blocks.
// * K_UP (skew_late_up): the link up on all lanes with no skew; then, with traffic, one used
//   lane from A to B (at SOCKET two, the second more than a FIFO later than the first) grows
//   a delay beyond the FIFO (its block lock kept): B loses alignment and retrains, and in that
//   retrain the late lanes are found.
// Checks of every case:
// * The bench measures the skew at the receiving end from its blocks into gys_mlane: at each
//   AM of the (first) late lane, the kept blocks (not SKIP) that each other used lane took
//   after its own AM up to that block time, the blocks its FIFO must hold; the case fails
//   unless every measurement is at least DESKEW_DEPTH (exactly that in the exact case), so
//   the set-up is the one meant.
// * The receiving end fails the late lanes, all in one cycle, with reason ALIGN at the
//   alignment watchdog expiry of the training that cannot align (WD_CYCLES to WD_CYCLES +
//   WD_SLACK cycles after it last entered S_ALIGN; in K_RESET that is its first training,
//   restart cause WATCHDOG); no other lane fails; the sender finds them not trained
//   (NO_TRAIN). From the set-up to the failure DESKEW_OVF counts at the receiving end on the
//   late lanes' logical lanes only (each at least once), never at the sender.
// * The link comes up within INIT_CYCLES of the failure (the attempt timeout of the retrain)
//   at the width of the lanes left with the map of the training rules (full width on the
//   spare with one late lane), with no further deskew overflow or alignment loss, and flits
//   flow both ways.
class lane_test_skew extends lane_test;

  typedef enum int {
    K_RESET,
    K_UP
  } mode_e;

  localparam int unsigned WD_CYCLES = 4096;
  localparam int unsigned WD_SLACK = 8;  // the watchdog's registered compare and the failure
  localparam int unsigned INIT_CYCLES = 16000;
  localparam int unsigned AM_INT = 256;
  localparam bit [3:0] S_ALIGN = 4'd7;  // gys_train state: data mode, waiting for alignment
  localparam int unsigned NONE = 100_000;

  mode_e m;
  bit [MAXP-1:0] en;
  // Skew measurement and S_ALIGN entry at the receiving end
  bit mon_on;
  int mon_rx;
  int unsigned mon_late;
  int unsigned cnt_after[MAXP];  // kept blocks since the lane's last AM (saturating)
  bit am_seen[MAXP];
  int unsigned n_meas;
  int unsigned meas_min;
  int unsigned meas_max;
  bit [3:0] prev_state;
  longint t_align;  // last cycle the receiving end entered S_ALIGN, -1 before
  int unsigned ovf_at[2][MAXL];  // DESKEW_OVF counts at the set-up, then at the failure
  int unsigned al_at_up[2];  // alignment losses at link up after the failure

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
  endfunction

  function void mon_start(int rx, int unsigned p);
    mon_rx = rx;
    mon_late = p;
    n_meas = 0;
    meas_min = NONE;
    meas_max = 0;
    t_align = -1;
    prev_state = env.out[rx].state;
    for (int q = 0; q < MAXP; q++) begin
      cnt_after[q] = 0;
      am_seen[q]   = 0;
    end
  endfunction

  // One block time of the receiving end, sampled after its clock edge.
  function void measure();
    end_out_t s;
    bit [MAXP-1:0] am;
    bit [MAXP-1:0] kept;
    int unsigned sk;
    int unsigned q;
    s = env.out[mon_rx];
    if (s.state == S_ALIGN && prev_state != S_ALIGN) t_align = longint'(lane_log::cyc);
    prev_state = s.state;
    for (int p = 0; p < int'(env.nphy); p++) begin
      am[p] = s.rx_blk_valid[p] && s.rx_blk_hdr[p] == H_CTRL && s.rx_blk_data[p][7:0] == T_AM;
      kept[p] = s.rx_blk_valid[p] &&
          !(s.rx_blk_hdr[p] == H_CTRL && s.rx_blk_data[p][7:0] == T_SKIP);
    end
    // The blocks of this block time count for the other lanes before the late AM is taken.
    for (int l = 0; l < int'(env.tap[1-mon_rx].width); l++) begin
      q = env.tap[1-mon_rx].em[l];
      if (am[q]) begin
        cnt_after[q] = 0;
        am_seen[q]   = 1;
      end else if (kept[q] && cnt_after[q] < NONE) begin
        cnt_after[q]++;
      end
    end
    if (!am[mon_late]) return;
    sk = NONE;
    for (int l = 0; l < int'(env.tap[1-mon_rx].width); l++) begin
      q = env.tap[1-mon_rx].em[l];
      if (q == mon_late || !am_seen[q]) continue;
      // Another lane's AM within half an AM interval is the one of the same period.
      if (cnt_after[q] < AM_INT / 2 && cnt_after[q] < sk) sk = cnt_after[q];
    end
    if (sk == NONE) return;
    n_meas++;
    if (sk < meas_min) meas_min = sk;
    if (sk > meas_max) meas_max = sk;
  endfunction

  task monitor();
    while (mon_on) begin
      if (mon_rx == 0) @(posedge vif.clk_a);
      else @(posedge vif.clk_b);
      #1;
      measure();
    end
  endtask

  function void set_up();
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, AM_INT, 1024);
    for (int e = 0; e < 2; e++) begin
      env.inp[e].cfg.watchdog = 20'(WD_CYCLES);
      env.inp[e].cfg.init_timeout = 20'(INIT_CYCLES);
    end
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
  endfunction

  // Distinct used lanes of the sender's map, at random: their logical lanes.
  function void pick_late(int tx, int unsigned n, output int unsigned lg[2]);
    lg[0] = lane_log::rnd(env.tap[tx].width);
    lg[1] = lg[0];
    if (n > 1) begin
      do lg[1] = lane_log::rnd(env.tap[tx].width); while (lg[1] == lg[0]);
    end
  endfunction

  // The checks from the late lanes' failure on (lanes in late, logical lanes lg[0..n-1] of the
  // map at the set-up).
  task check_fail_up(int rx, bit [MAXP-1:0] late, int unsigned lg[2], int unsigned n, bit exact,
                     bit first_train);
    int tx;
    longint unsigned t_fail;
    bit [MAXP-1:0] left;
    bit [MAXL-1:0] late_lg;
    tx = 1 - rx;
    late_lg = '0;
    for (int k = 0; k < int'(n); k++) late_lg[lg[k]] = 1;
    lane_log::phase = "hunting";
    wait_failed(rx, mon_late, INIT_CYCLES + WD_CYCLES);
    t_fail = lane_log::cyc;
    mon_on = 0;
    cycles(2);
    if (n_meas == 0) lane_log::fail("no AM of the late lane measured");
    if (meas_min < env.deskew || (exact && meas_max != env.deskew)) begin
      lane_log::fail($sformatf(
                     "skew measured %0d to %0d blocks, expected %s %0d",
                     meas_min,
                     meas_max,
                     exact ? "exactly" : "at least",
                     env.deskew
                     ));
    end
    lane_log::note($sformatf(
                   "skew %0d to %0d blocks (%0d AMs); end %0d in S_ALIGN at %0d, failed at %0d",
                   meas_min,
                   meas_max,
                   n_meas,
                   rx,
                   t_align,
                   t_fail
                   ));
    if (t_align < 0) begin
      lane_log::fail("receiving end never in S_ALIGN");
    end else if (t_fail < longint'(t_align) + WD_CYCLES ||
                 t_fail > longint'(t_align) + WD_CYCLES + WD_SLACK) begin
      lane_log::fail($sformatf(
                     "lanes failed %0d cycles after S_ALIGN, expected %0d to %0d",
                     longint'(t_fail) - t_align,
                     WD_CYCLES,
                     WD_CYCLES + WD_SLACK
                     ));
    end
    for (int q = 0; q < int'(env.nphy); q++) begin
      bit [3:0] r;
      r = late[q] ? R_ALIGN : R_NONE;
      if (env.out[rx].lane_failed[q] != late[q] || env.out[rx].lane_fail_reason[q] != r) begin
        lane_log::fail($sformatf(
                       "end %0d lane %0d at the failure: failed %0d reason %0d, expected %0d",
                       rx,
                       q,
                       env.out[rx].lane_failed[q],
                       env.out[rx].lane_fail_reason[q],
                       r
                       ));
      end
    end
    if (first_train && env.out[rx].retrain_cause != RC_WATCHDOG) begin
      lane_log::fail(
          $sformatf("end %0d restart cause %0d, expected WATCHDOG", rx, env.out[rx].retrain_cause));
    end
    for (int l = 0; l < int'(env.nlanes); l++) begin
      int unsigned got;
      got = env.cnt[rx].deskew_ovf[l] - ovf_at[rx][l];
      if (late_lg[l] ? (got == 0) : (got != 0)) begin
        lane_log::fail($sformatf(
                       "end %0d logical lane %0d: %0d deskew overflows, late logical lanes %b",
                       rx,
                       l,
                       got,
                       late_lg
                       ));
      end
      if (env.cnt[tx].deskew_ovf[l] != ovf_at[tx][l]) begin
        lane_log::fail($sformatf(
                       "end %0d logical lane %0d: %0d deskew overflows",
                       tx,
                       l,
                       env.cnt[tx].deskew_ovf[l] - ovf_at[tx][l]
                       ));
      end
    end
    lane_log::note($sformatf(
                   "end %0d: %0d deskew overflows on logical lane %0d, %0d false inverted TS",
                   rx,
                   env.cnt[rx].deskew_ovf[lg[0]] - ovf_at[rx][lg[0]],
                   lg[0],
                   env.ts_false[rx]
                   ));
    for (int e = 0; e < 2; e++) begin
      for (int l = 0; l < int'(env.nlanes); l++) ovf_at[e][l] = env.cnt[e].deskew_ovf[l];
    end
    // The flits sent while the receiving end hunted are lost (more than the lossy scoreboard
    // looks ahead): both scoreboards find their place again at the next data flit.
    env.sb[0].synced = 0;
    env.sb[1].synced = 0;
    left = en & ~late;
    follow_map(left);
    wait_up(INIT_CYCLES - int'(lane_log::cyc - t_fail));
    lane_log::note($sformatf("up at both ends %0d cycles after the failure", lane_log::cyc - t_fail
                   ));
    check_trained(left);
    for (int q = 0; q < int'(env.nphy); q++) begin
      bit [3:0] r[2];
      r[rx] = late[q] ? R_ALIGN : R_NONE;
      r[tx] = late[q] ? R_NO_TRAIN : R_NONE;
      for (int e = 0; e < 2; e++) begin
        if (env.out[e].lane_failed[q] != late[q] || env.out[e].lane_fail_reason[q] != r[e]) begin
          lane_log::fail($sformatf(
                         "end %0d lane %0d: failed %0d reason %0d, expected reason %0d",
                         e,
                         q,
                         env.out[e].lane_failed[q],
                         env.out[e].lane_fail_reason[q],
                         r[e]
                         ));
        end
      end
    end
    for (int e = 0; e < 2; e++) al_at_up[e] = env.cnt[e].align_lost;
    env.sb[0].n_data = 0;
    env.sb[1].n_data = 0;
    lane_log::phase  = "without the late lanes";
    cycles(2000);
    if (env.sb[0].n_data == 0 || env.sb[1].n_data == 0) begin
      lane_log::fail($sformatf(
                     "without the late lanes: %0d flits received at A, %0d at B",
                     env.sb[0].n_data,
                     env.sb[1].n_data
                     ));
    end
    for (int e = 0; e < 2; e++) begin
      for (int l = 0; l < int'(env.nlanes); l++) begin
        if (env.cnt[e].deskew_ovf[l] != ovf_at[e][l]) begin
          lane_log::fail($sformatf(
                         "end %0d logical lane %0d: %0d deskew overflows after the failure",
                         e,
                         l,
                         env.cnt[e].deskew_ovf[l] - ovf_at[e][l]
                         ));
        end
      end
      if (env.cnt[e].align_lost != al_at_up[e]) begin
        lane_log::fail($sformatf("end %0d: alignment lost without the late lanes", e));
      end
    end
    drain();
  endtask

  // From a block reset: lane of logical lane lg of the direction from end 1-rx to end rx
  // delayed by d blocks.
  task case_reset(int rx, int unsigned d, bit exact);
    int tx;
    int unsigned lg[2];
    int unsigned p;
    tx = 1 - rx;
    set_up();
    pick_late(tx, 1, lg);
    p = env.tap[tx].em[lg[0]];
    for (int q = 0; q < int'(env.nphy); q++) begin
      env.chan[tx][q].restart((q == int'(p)) ? d : 0, 0);
      env.chan[rx][q].restart(lane_log::rnd(2), lane_log::rnd(WORD_BITS));
    end
    lane_log::note(
        $sformatf(
        "end %0d to end %0d: lane %0d (logical %0d) delayed %0d blocks", tx, rx, p, lg[0], d));
    reset_ends();
    for (int e = 0; e < 2; e++) begin
      for (int l = 0; l < MAXL; l++) ovf_at[e][l] = 0;
    end
    mon_start(rx, p);
    mon_on = 1;
    fork
      monitor();
    join_none
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    check_fail_up(rx, MAXP'(1) << p, lg, 1, exact, 1);
  endtask

  // Link up without skew, then the late lanes from A to B grow their delay.
  task case_up();
    int unsigned n;
    int unsigned lg[2];
    int unsigned d[2];
    bit [MAXP-1:0] late;
    set_up();
    for (int q = 0; q < int'(env.nphy); q++) begin
      env.chan[0][q].restart(0, 0);
      env.chan[1][q].restart(lane_log::rnd(2), lane_log::rnd(WORD_BITS));
    end
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    cycles(500);
    n = (env.nlanes >= 4) ? 2 : 1;
    pick_late(0, n, lg);
    d[0] = env.deskew + 2 + lane_log::rnd(8);
    d[1] = d[0] + env.deskew + 3;
    late = '0;
    for (int e = 0; e < 2; e++) begin
      for (int l = 0; l < MAXL; l++) ovf_at[e][l] = env.cnt[e].deskew_ovf[l];
    end
    for (int k = 0; k < int'(n); k++) begin
      int unsigned p;
      p = env.tap[0].em[lg[k]];
      late[p] = 1;
      env.chan[0][p].add_delay(d[k]);
      lane_log::note($sformatf(
                     "lane %0d (logical %0d) from A to B: %0d blocks more delay", p, lg[k], d[k]));
    end
    // The words in flight arrive first: measured from the first AM behind the new delay.
    cycles(64);
    mon_start(1, env.tap[0].em[lg[0]]);
    mon_on = 1;
    fork
      monitor();
    join_none
    check_fail_up(1, late, lg, n, 0, 0);
  endtask

  virtual task run();
    int unsigned d;
    if (m == K_RESET) begin
      d = (env.deskew >= 16) ? 24 : 14;
      void'($value$plusargs("skew_blocks=%d", d));
      lane_log::phase = "beyond";
      case_reset(1, d, 0);
      lane_log::phase = "exactly DESKEW_DEPTH";
      case_reset(0, env.deskew, 1);
    end else begin
      case_up();
    end
    pass();
  endtask

endclass
