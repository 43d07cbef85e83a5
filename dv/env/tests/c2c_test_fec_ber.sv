// c2c_test_fec_ber: FEC mode (+fec=1), both directions under full load, with single wire bit
// errors at random payload bits of random blocks on random lanes in use. The lane model
// places each at its entrance (fec_err_* of c2c_lane_if) in a flit block whose next block on
// the lane is a flit block too, so that no copy falls in an AM or a SKIP (a hit AM would cost
// the alignment, which is not what this test is about).
// Spacing, from the specification's analysis (Forward error correction, "Which errors are
// corrected"): one wire bit error at payload bit q gives wrong bits at q, q + 39 and q + 58 of
// the lane's descrambled stream, in three different bytes: at most 3 wrong symbols in a flit,
// at most 3 in a codeword, corrected at every width. The three lie in the bit's block and the
// lane's next block (58 < 64), so in at most two flits. A flit takes 32 / W lane cycles on
// every lane at once (W lanes), so errors at least FLIT_GAP = 32 / W + 2 lane cycles apart
// never meet in one flit: no codeword of any flit gets more than 3 wrong symbols. The BIP-8
// of the lane format sees the three copies in three different BIP bits of their lane, and a
// lane whose errored BIP bits in one AM interval exceed BIP_THRESH (4, the reset value) fails;
// errors on one lane at least LANE_GAP (two AM intervals and a margin) apart put at most 3
// errored bits in any interval. The errors of a direction are then spaced by the larger of
// FLIT_GAP and LANE_GAP / W (random, up to twice that), each on a lane free for LANE_GAP.
// Expected: no NACK, no replay, no CRC error, nothing lost or duplicated; at the far end
// EVT_FEC_CORR equal to the flits the lane model found hit (it follows each error's copies
// through a descrambler of the error stream into the flit bytes they land in, and the
// reference decoder gives each such flit the verdict corrected), and that number between E
// and 2E for E errors; EVT_FEC_UNCORR zero; the corrected-symbol histogram (1 to 3 symbols a
// flit) and the corrected symbols per physical lane as the reference decoder counted them.
class c2c_test_fec_ber extends c2c_test_fec_base;
  localparam int unsigned ERRORS_SOCKET = 40;  // per direction
  localparam int unsigned ERRORS_TESTCHIP = 16;
  localparam int unsigned AM_INTERVAL = 1024;  // data blocks per lane, the reset value
  localparam longint unsigned LANE_GAP = 2 * AM_INTERVAL + 64;
  localparam int unsigned MAX_SYM_PER_ERROR = 3;

  int unsigned placed[2];

  function new(c2c_env env);
    super.new(env, "fec_ber", 1);
  endfunction

  // Errors of direction d, one at a time, spaced as the header says.
  task automatic place_errors(int d, int unsigned n);
    int unsigned lanes;
    longint unsigned gap;
    longint unsigned last[gys_pkg::MAX_PHY];
    bit used[gys_pkg::MAX_PHY];
    lanes = 1 << env.probe[d].tx_width;
    gap   = LANE_GAP / lanes;
    if (gap < 32 / lanes + 2) gap = 32 / lanes + 2;
    foreach (used[p]) used[p] = 0;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned p;
      longint unsigned placed0;
      longint unsigned t;
      // A lane in use without an error for LANE_GAP lane cycles
      forever begin
        p = env.used_lane(d, env.pick(lanes));
        if (!used[p] || (env.probe[d].lane_cycles - last[p] >= LANE_GAP)) break;
        env.lane_cycles(1);
      end
      placed0 = env.lane[d].fec_err_placed[p];
      env.lane[d].fec_err_len[p] = 1;
      env.lane[d].fec_err_bit[p] = -1;
      env.lane[d].fec_err_req[p]++;
      t = 0;
      while (env.lane[d].fec_err_placed[p] == placed0) begin
        env.lane_cycles(1);
        t++;
        if (t > PLACE_MAX) $fatal(1, "%s: dir %0d lane %0d: error not placed", name, d, p);
      end
      last[p] = env.probe[d].lane_cycles;
      used[p] = 1;
      placed[d]++;
      env.lane_cycles(gap + env.pick(int'(gap)));
    end
  endtask

  virtual task body();
    int unsigned n;
    need_fec();
    n = (env.cfg == gys_cfg_pkg::CFG_SOCKET) ? ERRORS_SOCKET : ERRORS_TESTCHIP;
    // The lane model places an error one block late: a word of channel delay on every lane,
    // set after the first cycle (the lane interfaces take their initial values at time 0)
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) env.lane[d].delay_words = 1;
    bring_up(1);
    env.check_fec_status();
    plan(C_FEC_CORR);
    plan(C_FEC_UNCORR);
    plan(C_CRC_ERR);
    plan(C_NACK_SENT);
    plan(C_REPLAY);
    for (int k = 0; k < int'(MAX_SYM_PER_ERROR); k++) plan(C_FEC_HIST, k);
    plan(C_FEC_UNC_IRQ);
    plan_groups();
    program_counters();
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1000);
    placed[0] = 0;
    placed[1] = 0;
    fork
      place_errors(0, n);
      place_errors(1, n);
    join
    env.lane_cycles(1000);
    env.stop_feeding();
  endtask

  virtual task post_checks();
    for (int d = 0; d < 2; d++) begin
      longint unsigned hit;
      hit = env.lane[d].fec_flits_hit;
      $display("MEASURED %s dir%0d_errors %0d flits_hit %0d corrected %0d", name, d, placed[d],
               hit, env.lane[d].fec_corr);
      if ((hit < placed[d]) || (hit > 2 * placed[d])) begin
        $fatal(1, "%s: dir %0d: %0d errors hit %0d flits, not within [%0d, %0d]", name, d,
               placed[d], hit, placed[d], 2 * placed[d]);
      end
      if ((env.lane[d].fec_corr != hit) || (env.lane[d].fec_beyond != 0)) begin
        $fatal(1, "%s: dir %0d: of %0d flits hit, the reference decoder corrects %0d, %0d %s",
               name, d, hit, env.lane[d].fec_corr, env.lane[d].fec_beyond, "not restored");
      end
      for (int k = int'(MAX_SYM_PER_ERROR); k < int'(HIST_BINS); k++) begin
        if (env.lane[d].fec_hist[k] != 0) begin
          $fatal(1, "%s: dir %0d: %0d flits with %0d wrong symbols from single errors", name, d,
                 env.lane[d].fec_hist[k], k + 1);
        end
      end
    end
  endtask
endclass
