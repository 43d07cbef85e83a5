// lane_test_bip: BIP-8, the errored-bit count and the BIP threshold, and the alignment check at
// every AM. Full width, full-rate traffic A to B, AM every 256 data blocks, no SKIP in the test
// time (so every block after an errored one is a data block or an AM), bip_thresh random 1..6 at
// both ends. A line bit flipped at payload bit k of a data block becomes three payload errors
// after the descrambler (stream positions k, k+39 and k+58), so it adds the BIP-8 mask of
// bip_mask(k); the errored bits of an interval are the weight of the XOR of its masks. Flips
// on one lane are at least two blocks apart, so every flip gives exactly three wrong flit bits.
// Phase 1: in twelve AM intervals some lanes get one to five flips with a predicted count of
// 1..bip_thresh (the first one exactly bip_thresh): B must report one BIP event with exactly
// the predicted count per lane and errored interval, the flits carry three wrong bits per flip,
// nothing is lost, and no lane fails. Phase 2: one line bit of the type field of an AM is
// flipped on one lane (payload bit 2: after the descrambler type bit 2 and pattern bits 41 and
// 60, all inside the AM): a damaged AM within the tolerance, so B must count no bad control
// block, keep the alignment (no loss, no retrain, no BIP event: the BIP-8 fields are intact),
// fail no lane and carry data. Then three line bits among scrambled payload bits 0 to 5 of an
// AM on that lane (nine errors in its type and pattern, none past the block: beyond the
// damaged-AM tolerance of six): B must count one bad control block on that lane and lose
// alignment at that AM, and the lanes come back up with no lane failed. Phase 3: in one
// interval one lane gets a count of bip_thresh + 1 and another lane one of at most bip_thresh:
// B must fail exactly the first lane's physical lane with the BIP reason (Errors: BIP error), A
// must fail that lane as not trained (it carries only LIDLE from B), and the link must come
// back up without it, the spare or the next lanes taking its place, and carry traffic.
class lane_test_bip extends lane_test;

  int unsigned fq[MAXL][$];  // payload bit positions still to flip, per logical lane

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  // Waits until end A's transmit tap is between lo and hi data blocks after an AM.
  task wait_mid(int unsigned lo, int unsigned hi);
    while (!(env.tap[0].data_since_am >= lo && env.tap[0].data_since_am <= hi)) cycles(1);
  endtask

  // One to five random payload bit positions for logical lane l whose errored BIP-8 bits are in
  // lo..hi; returns that count.
  function int unsigned pick_flips(int unsigned l, int unsigned lo, int unsigned hi);
    bit [7:0] m;
    int unsigned n;
    int unsigned k;
    for (int t = 0; t < 20000; t++) begin
      fq[l].delete();
      m = '0;
      n = 1 + lane_log::rnd(5);
      for (int i = 0; i < int'(n); i++) begin
        k = lane_log::rnd(64);
        fq[l].push_back(k);
        m ^= bip_mask(k);
      end
      if (popc8(m) >= lo && popc8(m) <= hi) return popc8(m);
    end
    lane_log::fail($sformatf("no flip set with %0d..%0d errored BIP bits", lo, hi));
    return 0;
  endfunction

  // Applies the queued flips of all lanes in this AM interval, one data block each, the flips
  // of a lane at least two blocks apart; then waits for the AM that closes the interval.
  task apply_flips();
    int unsigned p;
    bit pending;
    longint unsigned am0;
    am0 = env.tap[0].n_am;
    pending = 1;
    for (int l = 0; l < int'(env.tap[0].width); l++) begin
      if (fq[l].size() == 0) continue;
      p = env.tap[0].em[l];
      env.chan[0][p].flip_kind = 0;
      env.chan[0][p].flip_time_wait = lane_log::rnd(40);
      env.chan[0][p].flip_bit = 2 + int'(fq[l].pop_front());
    end
    while (pending) begin
      cycles(1);
      pending = 0;
      for (int l = 0; l < int'(env.tap[0].width); l++) begin
        p = env.tap[0].em[l];
        if (env.chan[0][p].flip_bit < 0 && fq[l].size() != 0) begin
          env.chan[0][p].flip_kind = 0;
          env.chan[0][p].flip_time_wait = 2 + lane_log::rnd(3);
          env.chan[0][p].flip_bit = 2 + int'(fq[l].pop_front());
        end
        if (env.chan[0][p].flip_bit >= 0 || fq[l].size() != 0) pending = 1;
      end
      if (env.tap[0].n_am != am0) lane_log::fail("line bit flips not done within the AM interval");
    end
    while (env.tap[0].n_am == am0) cycles(1);
    cycles(40);
  endtask

  virtual task run();
    bit [MAXP-1:0] en;
    int unsigned pred[MAXL][$];
    int unsigned exp_bip[MAXL];
    int unsigned thresh;
    int unsigned lo;
    int unsigned c;
    int unsigned n_flip;
    int unsigned p;
    int unsigned l;
    int unsigned l2;
    int unsigned c2;
    int unsigned n_log;
    longint unsigned am0;
    longint unsigned t0;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 65535);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    thresh = 1 + lane_log::rnd(6);
    for (int e = 0; e < 2; e++) env.inp[e].cfg.bip_thresh = 8'(thresh);
    lane_log::note($sformatf("bip_thresh %0d", thresh));
    reset_ends();
    wait_up(up_timeout);
    env.clear_counts(0);
    env.clear_counts(1);
    env.sb[1].lossy = 1;
    env.sb[0].lossy = 1;
    env.src[0].mode = lane_flit_src::SRC_FULL;
    cycles(600);
    lane_log::phase = "BIP under threshold";
    // One line bit error gives 3 errored bits, two give 0, 4 or 6, five any odd count: every
    // count 1..7 is reachable with at most five flips.
    for (int i = 0; i < MAXL; i++) exp_bip[i] = 0;
    n_flip = 0;
    for (int r = 0; r < 12; r++) begin
      wait_mid(60, 120);
      for (int i = 0; i < int'(env.tap[0].width); i++) begin
        fq[i].delete();
        if (lane_log::chance(400) || (i == r % env.tap[0].width)) begin
          // The first errored interval of lane 0 sits exactly at the threshold.
          lo = (r == 0 && i == 0) ? thresh : 1;
          c  = pick_flips(i, lo, thresh);
          n_flip += fq[i].size();
          if (c != 0) begin
            pred[i].push_back(c);
            exp_bip[i]++;
          end
        end
      end
      apply_flips();
    end
    cycles(100);
    for (int i = 0; i < int'(env.tap[0].width); i++) begin
      if (env.cnt[1].bip_err[i] != exp_bip[i]) begin
        lane_log::fail($sformatf(
                       "logical lane %0d: %0d BIP errors counted, %0d predicted",
                       i,
                       env.cnt[1].bip_err[i],
                       exp_bip[i]
                       ));
      end
      for (int j = 0; j < pred[i].size() && j < int'(env.bip_n[1][i]); j++) begin
        if (env.bip_log[1][i][j] != pred[i][j]) begin
          lane_log::fail($sformatf(
                         "logical lane %0d, errored interval %0d: %0d BIP bits, %0d predicted",
                         i,
                         j,
                         env.bip_log[1][i][j],
                         pred[i][j]
                         ));
        end
      end
    end
    if (env.sb[1].n_bad_bits != 3 * n_flip || env.sb[1].n_lost != 0) begin
      lane_log::fail($sformatf(
                     "%0d line bits flipped: %0d wrong flit bits (predicted %0d), %0d flits lost",
                     n_flip,
                     env.sb[1].n_bad_bits,
                     3 * n_flip,
                     env.sb[1].n_lost
                     ));
    end
    if (env.cnt[1].align_lost != 0 || env.cnt[1].retrain != 0 || env.cnt[1].lane_fail != 0) begin
      lane_log::fail($sformatf(
                     "alignment lost %0d, retrains %0d, lane failures %0d at most bip_thresh",
                     env.cnt[1].align_lost,
                     env.cnt[1].retrain,
                     env.cnt[1].lane_fail
                     ));
    end
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    lane_log::note($sformatf("%0d bit errors, BIP errors and errored bits as predicted", n_flip));
    lane_log::phase = "AM error";
    p = env.tap[0].em[env.tap[0].width-1];
    n_log = env.bip_n[1][env.tap[0].width-1];
    wait_mid(100, 140);
    env.chan[0][p].flip_kind = 1;
    env.chan[0][p].flip_bit = 2 + 2;  // AM type field; the descrambled copies hit the pattern
    am0 = env.tap[0].n_am;
    while (env.tap[0].n_am == am0) cycles(1);
    cycles(200);
    if (env.cnt[1].bad_ctrl[p] != 0) begin
      lane_log::fail($sformatf(
                     "lane %0d: %0d bad control blocks counted at a damaged AM, 0 predicted",
                     p,
                     env.cnt[1].bad_ctrl[p]
                     ));
    end
    if (env.cnt[1].align_lost != 0 || env.cnt[1].retrain != 0) begin
      lane_log::fail($sformatf(
                     "alignment lost %0d times, %0d retrains at a damaged AM, 0 predicted",
                     env.cnt[1].align_lost,
                     env.cnt[1].retrain
                     ));
    end
    if (env.bip_n[1][env.tap[0].width-1] != n_log) begin
      lane_log::fail($sformatf(
                     "logical lane %0d: %0d BIP events at a damaged AM, 0 predicted",
                     env.tap[0].width - 1,
                     env.bip_n[1][env.tap[0].width-1] - n_log
                     ));
    end
    env.sb[1].n_data = 0;
    cycles(1000);
    if (env.sb[1].n_data == 0) lane_log::fail("no data after the damaged AM");
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    wait_mid(100, 140);
    begin
      bit [65:0] m;
      int unsigned b;
      m = '0;
      // Three distinct bits among payload bits 0 to 5
      for (int n = 0; n < 3; n++) begin
        do b = lane_log::rnd(6); while (m[2+b]);
        m[2+b] = 1'b1;
      end
      env.chan[0][p].am_q.push_back(m);
    end
    am0 = env.tap[0].n_am;
    while (env.tap[0].n_am == am0) cycles(1);
    cycles(200);
    if (env.cnt[1].bad_ctrl[p] != 1) begin
      lane_log::fail($sformatf(
                     "lane %0d: %0d bad control blocks counted, 1 predicted (an AM beyond %s)",
                     p,
                     env.cnt[1].bad_ctrl[p],
                     "the tolerance"
                     ));
    end
    if (env.cnt[1].align_lost != 1) begin
      lane_log::fail($sformatf(
                     "alignment lost %0d times at an AM beyond the tolerance, 1 predicted",
                     env.cnt[1].align_lost
                     ));
    end
    wait_up(up_timeout);
    cycles(2000);
    env.sb[1].n_data = 0;
    cycles(1000);
    if (env.sb[1].n_data == 0) lane_log::fail("no data after realignment");
    check_failed(0, -1, R_NONE);
    check_failed(1, -1, R_NONE);
    lane_log::phase = "BIP over threshold";
    wait_mid(60, 120);
    for (int i = 0; i < MAXL; i++) fq[i].delete();
    l = lane_log::rnd(env.tap[0].width);
    p = env.tap[0].em[l];
    c = pick_flips(l, thresh + 1, thresh + 1);
    n_log = env.bip_n[1][l];
    l2 = l;
    c2 = 0;
    if (env.tap[0].width > 1) begin
      l2 = (l + 1 + lane_log::rnd(env.tap[0].width - 1)) % env.tap[0].width;
      c2 = pick_flips(l2, 1, thresh);
    end
    lane_log::note($sformatf(
                   "lane %0d (physical %0d): %0d errored bits, lane %0d: %0d", l, p, c, l2, c2));
    t0 = lane_log::cyc;
    apply_flips();
    wait_failed(1, p, 400);
    if (env.bip_n[1][l] != n_log + 1 || env.bip_log[1][l][n_log] != c) begin
      lane_log::fail($sformatf(
                     "logical lane %0d: %0d BIP events in the interval, predicted one of %0d bits",
                     l,
                     env.bip_n[1][l] - n_log,
                     c
                     ));
    end
    if (env.out[1].lane_fail_reason[p] != R_BIP) begin
      lane_log::fail(
          $sformatf(
          "end 1 lane %0d failed with reason %0d, BIP predicted", p, env.out[1].lane_fail_reason[p]
          ));
    end
    follow_map(en & ~(MAXP'(1) << p));
    wait_up(up_timeout);
    lane_log::measured("bip_fail_to_up", longint'(lane_log::cyc - t0), "cycles", "8192");
    check_failed(1, p, R_BIP);
    check_failed(0, p, R_NO_TRAIN);
    env.sb[0].n_data = 0;
    env.sb[1].n_data = 0;
    cycles(3000);
    if (env.sb[1].n_data == 0) lane_log::fail("no data after the lane failure");
    drain();
    check_failed(1, p, R_BIP);
    check_failed(0, p, R_NO_TRAIN);
    pass();
  endtask

endclass
