// lane_test_am: line bit errors in alignment markers under load (Lane format, Control blocks
// and Deskew). All lanes enabled, full-rate traffic both ways, AM every 256 data blocks and no
// SKIP in the test time, so the block after every AM is a data block. The lane model inverts
// chosen line bits of chosen AM words from A to B (lane_chan am_q: one mask per AM word, the
// masks of all lanes given in one block time between two AMs, so index i is the same AM block
// time on every lane). The bench predicts B's events AM by AM from the specification alone:
// the errors descramble (the bench's x^58 + x^39 + 1 model on the error stream) into the AM
// at stream positions i, i + 39 and i + 58 and, past bit 63, into the first block of the
// next flit on that lane; an AM with its header not the data header and at most AM_TOL_BITS of
// its 40 type and pattern bits wrong is a damaged AM, taken at its position (a failed check:
// one AM_BAD on that logical lane, its BIP-8 fields compared, a bit position errored when
// either field disagrees with the BIP-8 of the data blocks since the last AM); more than
// AM_TOL_BITS wrong is a bad control block on that lane and no AM, so the alignment is lost at
// once; AM_LOSS_CHECKS failed checks in a row on one lane lose the alignment at the last.
// Header errors count one HDR_ERR each on the physical lane. Checked after every AM at B
// (failed checks, BIP events and their errored bits, header errors, bad control blocks,
// alignment losses), and at the end: no retrain and no lane failure where the alignment holds,
// the flits hit by the spill carry exactly the predicted wrong bits and no flit is lost; where
// it is lost, one loss and one retrain at each end (B with cause ALIGN_LOST), no lane failed,
// and traffic flows again both ways. Modes (the test names of the bench page):
// A_ONE am_one, A_ROW am_row, A_LANES am_lanes, A_HDR am_hdr, A_OVER am_over, A_LOSS am_loss.
class lane_test_am extends lane_test;

  typedef enum int {
    A_ONE,
    A_ROW,
    A_LANES,
    A_HDR,
    A_OVER,
    A_LOSS
  } mode_e;

  localparam int unsigned AM_TOL_BITS = 6;  // wrong type and pattern bits of a damaged AM
  localparam int unsigned AM_LOSS_CHECKS = 4;  // failed checks in a row that lose alignment
  localparam int unsigned AM_INT = 256;  // data blocks per lane between AMs
  localparam int unsigned RX_SETTLE = 100;  // cycles from an AM at A's tap to its check at B
  localparam bit [65:0] NO_ERR = '0;

  // Line bit errors of one AM block time: one mask per logical lane (bit 0 the first header
  // bit sent, bits 2 to 65 the scrambled payload bits).
  typedef struct {bit [65:0] m[MAXL];} am_set_t;

  mode_e m;
  bit [MAXP-1:0] en;
  int unsigned w;  // active logical lanes
  am_set_t sched[$];
  // The model's state and its predictions, cumulative over the schedule
  bit [7:0] fold[MAXL];  // BIP-8 of the wrong bits in the data blocks since the last AM
  int unsigned in_row[MAXL];  // failed checks in a row
  int unsigned p_am_bad[MAXL];
  int unsigned p_bip[MAXL];
  int unsigned p_bip_bits[MAXL][$];  // errored bits of each BIP event, in order
  int unsigned p_hdr[MAXP];
  int unsigned p_bad_ctrl[MAXP];
  int unsigned p_flits_hit;
  int unsigned p_bad_bits;
  int unsigned p_lost;
  int unsigned n_hit_am;  // AM words the schedule changes

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Error masks
  // ---------------------------------------------------------------------------------------
  // One line bit at scrambled payload bit b.
  function bit [65:0] pbit(int unsigned b);
    return 66'(1) << (2 + b);
  endfunction

  // A payload bit whose error fails the check: any but 25 to 31, whose copies all leave the
  // block but the one in the complement of BIP-8 (a good AM with a BIP error).
  function bit [65:0] fail_bit();
    int unsigned b;
    do b = lane_log::rnd(64); while (b >= 25 && b <= 31);
    return pbit(b);
  endfunction

  // A line error that stays inside the AM and fails the check: a payload bit 0 to 5 (its
  // copies 39 and 58 bits later still in the pattern) or one header bit (00 or 11).
  function bit [65:0] local_bit();
    int unsigned b;
    b = lane_log::rnd(8);
    if (b < 6) return pbit(b);
    return 66'(1) << (b - 6);
  endfunction

  // n distinct payload bits among 0 to 5: 3n wrong type and pattern bits, none past the block.
  function bit [65:0] low_bits(int unsigned n);
    bit [65:0] x;
    x = '0;
    while (popc8(8'(x[7:2])) < n) x[2+lane_log::rnd(6)] = 1'b1;
    return x;
  endfunction

  function am_set_t none();
    am_set_t s;
    for (int l = 0; l < MAXL; l++) s.m[l] = NO_ERR;
    return s;
  endfunction

  function am_set_t one(int unsigned l, bit [65:0] x);
    am_set_t s;
    s = none();
    s.m[l] = x;
    return s;
  endfunction

  // k clean AMs
  function void gap(int unsigned k);
    repeat (k) sched.push_back(none());
  endfunction

  // A random set of at least two active logical lanes.
  function bit [MAXL-1:0] some_lanes();
    bit [MAXL-1:0] s;
    do begin
      s = '0;
      for (int l = 0; l < int'(w); l++) s[l] = lane_log::chance(500);
    end while ($countones(
        s
    ) < 2);
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Model: one AM block time of the schedule at B. Returns 1 when the alignment is lost there.
  // ---------------------------------------------------------------------------------------
  function bit model_am(am_set_t s, bit last);
    bit [63:0] e_am[MAXL];
    bit [63:0] e_nx[MAXL];
    bit [1:0] hdr[MAXL];
    int unsigned n40;
    int unsigned spill;
    bit lost;
    bit fail;
    int unsigned bits;
    lane_scr_ref r;
    lost  = 0;
    spill = 0;
    for (int l = 0; l < int'(w); l++) begin
      // The descrambler is linear: the wrong bits alone, from a history without errors.
      r = new();
      e_am[l] = r.descramble(s.m[l][65:2]);
      e_nx[l] = r.descramble('0);
      hdr[l] = H_CTRL ^ s.m[l][1:0];
      if (s.m[l] != NO_ERR) n_hit_am++;
      if (hdr[l] == H_DATA) lane_log::fail("schedule error: AM header turned into a data header");
      if (hdr[l] != H_CTRL) p_hdr[env.tap[0].em[l]]++;
      n40 = popc8(e_am[l][7:0]) + $countones(e_am[l][63:32]);
      if (n40 > AM_TOL_BITS) begin
        // Not an AM: a bad control block when the header is a control header (the type is
        // three bits or more from BT_AM, and every other type is four bits from it or more).
        if (hdr[l] == H_CTRL) p_bad_ctrl[env.tap[0].em[l]]++;
        lost = 1;
      end
    end
    if (lost) begin
      p_lost++;
      return 1;
    end
    for (int l = 0; l < int'(w); l++) begin
      n40  = popc8(e_am[l][7:0]) + $countones(e_am[l][63:32]);
      fail = (hdr[l] != H_CTRL) || (n40 != 0) || (e_am[l][11:8] != '0) || (e_am[l][15:14] != '0);
      if (fail) begin
        p_am_bad[l]++;
        in_row[l]++;
      end else begin
        in_row[l] = 0;
      end
      bits = popc8((e_am[l][23:16] ^ fold[l]) | (e_am[l][31:24] ^ fold[l]));
      if (bits != 0) begin
        p_bip[l]++;
        p_bip_bits[l].push_back(bits);
        if (bits > int'(env.inp[1].cfg.bip_thresh)) begin
          lane_log::fail($sformatf("schedule error: %0d errored BIP bits over the threshold", bits
                         ));
        end
      end
      // The next block on the lane is the first data block of the next flit.
      fold[l] = bip_fold(e_nx[l]);
      spill += $countones(e_nx[l]);
      if (in_row[l] >= AM_LOSS_CHECKS) lost = 1;
    end
    if (lost) begin
      p_lost++;
      return 1;
    end
    if (spill != 0) begin
      p_flits_hit++;
      p_bad_bits += spill;
    end
    if (last) begin
      for (int l = 0; l < int'(w); l++) begin
        if (fold[l] != '0) lane_log::fail("schedule error: the last AM leaves a BIP error open");
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Schedules
  // ---------------------------------------------------------------------------------------
  function void build();
    bit [MAXL-1:0] ls;
    am_set_t s;
    int unsigned l;
    sched.delete();
    case (m)
      A_ONE: begin
        // A pattern bit with both copies in the next flit, a BIP-8 bit (a BIP error at this
        // AM, one copy in the pattern, one in the next flit), a bit whose copies stay inside,
        // then three random bits, each alone with clean AMs after it.
        sched.push_back(one(lane_log::rnd(w), pbit(lane_log::range(32, 63))));
        gap(2);
        sched.push_back(one(lane_log::rnd(w), pbit(lane_log::range(16, 23))));
        gap(2);
        sched.push_back(one(lane_log::rnd(w), pbit(lane_log::rnd(6))));
        gap(2);
        repeat (3) begin
          sched.push_back(one(lane_log::rnd(w), pbit(lane_log::rnd(64))));
          gap(2);
        end
      end
      A_ROW: begin
        // One, two and three failed checks in a row on one lane, then three, one clean AM and
        // three again (the clean AM clears the count).
        l = lane_log::rnd(w);
        for (int k = 1; k <= 3; k++) begin
          repeat (k) sched.push_back(one(l, fail_bit()));
          gap(2);
        end
        repeat (3) sched.push_back(one(l, fail_bit()));
        gap(1);
        repeat (3) sched.push_back(one(l, fail_bit()));
        gap(2);
      end
      A_LANES: begin
        // Every lane in one check; random sets of lanes; two and three in a row on several.
        s = none();
        for (int k = 0; k < int'(w); k++) s.m[k] = fail_bit();
        sched.push_back(s);
        gap(2);
        repeat (2) begin
          ls = some_lanes();
          s  = none();
          for (int k = 0; k < int'(w); k++) if (ls[k]) s.m[k] = pbit(lane_log::rnd(64));
          sched.push_back(s);
          gap(2);
        end
        for (int r = 2; r <= 3; r++) begin
          ls = some_lanes();
          repeat (r) begin
            s = none();
            for (int k = 0; k < int'(w); k++) if (ls[k]) s.m[k] = fail_bit();
            sched.push_back(s);
          end
          gap(2);
        end
      end
      A_HDR: begin
        // Header bit 0 (the header reads 11), header bit 1 (00), a header bit with a payload
        // bit, three in a row of header errors on one lane, and header errors on every lane.
        sched.push_back(one(lane_log::rnd(w), 66'b01));
        gap(2);
        sched.push_back(one(lane_log::rnd(w), 66'b10));
        gap(2);
        sched.push_back(one(lane_log::rnd(w), (66'(1) << lane_log::rnd(2)) | pbit(lane_log::rnd(64))
                        ));
        gap(2);
        l = lane_log::rnd(w);
        repeat (3) sched.push_back(one(l, 66'(1) << lane_log::rnd(2)));
        gap(2);
        s = none();
        for (int k = 0; k < int'(w); k++) s.m[k] = 66'(1) << lane_log::rnd(2);
        sched.push_back(s);
        gap(2);
      end
      A_OVER: begin
        // Exactly AM_TOL_BITS wrong (two payload bits among 0 to 5): still a damaged AM. Then
        // nine (three such bits) on one lane: that lane's AM is lost, the alignment with it.
        sched.push_back(one(lane_log::rnd(w), low_bits(2)));
        gap(2);
        sched.push_back(one(lane_log::rnd(w), low_bits(3)));
      end
      A_LOSS: begin
        // Three failed checks in a row (any bits), a clean AM, then four in a row with errors
        // that stay inside the AM: the alignment is lost at the fourth.
        l = lane_log::rnd(w);
        repeat (3) sched.push_back(one(l, fail_bit()));
        gap(2);
        repeat (AM_LOSS_CHECKS) sched.push_back(one(l, local_bit()));
      end
      default: lane_log::fail("unknown mode");
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checks at B after each AM
  // ---------------------------------------------------------------------------------------
  function void check_counts(string what);
    // Alignment first: a design that loses it at a damaged AM shows that before the counts.
    if (env.cnt[1].align_lost != p_lost) begin
      lane_log::fail(
          $sformatf(
          "%s: alignment lost %0d times, %0d predicted", what, env.cnt[1].align_lost, p_lost));
    end
    for (int l = 0; l < int'(w); l++) begin
      if (env.cnt[1].am_bad[l] != p_am_bad[l] || env.cnt[1].bip_err[l] != p_bip[l]) begin
        lane_log::fail($sformatf(
                       "%s: logical lane %0d: %0d failed AM checks, %0d BIP errors; %s %0d, %0d",
                       what,
                       l,
                       env.cnt[1].am_bad[l],
                       env.cnt[1].bip_err[l],
                       "predicted",
                       p_am_bad[l],
                       p_bip[l]
                       ));
      end
      for (int j = 0; j < p_bip_bits[l].size() && j < int'(env.bip_n[1][l]); j++) begin
        if (env.bip_log[1][l][j] != p_bip_bits[l][j]) begin
          lane_log::fail($sformatf(
                         "%s: logical lane %0d BIP event %0d: %0d errored bits, %0d predicted",
                         what,
                         l,
                         j,
                         env.bip_log[1][l][j],
                         p_bip_bits[l][j]
                         ));
        end
      end
    end
    for (int p = 0; p < int'(env.nphy); p++) begin
      if (env.cnt[1].hdr_err[p] != p_hdr[p] || env.cnt[1].bad_ctrl[p] != p_bad_ctrl[p]) begin
        lane_log::fail($sformatf(
                       "%s: lane %0d: %0d header errors, %0d bad control blocks; %s %0d, %0d",
                       what,
                       p,
                       env.cnt[1].hdr_err[p],
                       env.cnt[1].bad_ctrl[p],
                       "predicted",
                       p_hdr[p],
                       p_bad_ctrl[p]
                       ));
      end
    end
  endfunction

  // Nothing in the other direction, no lock or buffer trouble, no deskew overflow anywhere.
  function void check_quiet(string what);
    for (int p = 0; p < int'(env.nphy); p++) begin
      if (env.cnt[0].hdr_err[p] != 0 || env.cnt[0].bad_ctrl[p] != 0 ||
          env.cnt[1].lock_lost[p] != 0 || env.cnt[0].lock_lost[p] != 0 ||
          env.cnt[1].eb_err[p] != 0 || env.cnt[0].eb_err[p] != 0) begin
        lane_log::fail($sformatf("%s: lane %0d: header, control, lock or buffer errors", what, p));
      end
    end
    for (int l = 0; l < int'(w); l++) begin
      if (env.cnt[0].am_bad[l] != 0 || env.cnt[0].bip_err[l] != 0 ||
          env.cnt[0].deskew_ovf[l] != 0 || env.cnt[1].deskew_ovf[l] != 0) begin
        lane_log::fail($sformatf(
                       "%s: logical lane %0d: events at A (AM %0d BIP %0d) or deskew overflow",
                       what,
                       l,
                       env.cnt[0].am_bad[l],
                       env.cnt[0].bip_err[l]
                       ));
      end
    end
  endfunction

  virtual task run();
    bit lost;
    int unsigned n;
    longint unsigned am0;
    longint unsigned skip0;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, AM_INT, 65535);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    set_inversion(en);
    reset_ends();
    wait_up(up_timeout);
    check_trained(en);
    w = env.tap[0].width;
    for (int l = 0; l < MAXL; l++) begin
      fold[l] = '0;
      in_row[l] = 0;
      p_am_bad[l] = 0;
      p_bip[l] = 0;
      p_bip_bits[l].delete();
    end
    for (int p = 0; p < MAXP; p++) begin
      p_hdr[p] = 0;
      p_bad_ctrl[p] = 0;
    end
    p_flits_hit = 0;
    p_bad_bits = 0;
    p_lost = 0;
    n_hit_am = 0;
    env.src[0].mode = lane_flit_src::SRC_FULL;
    env.src[1].mode = lane_flit_src::SRC_FULL;
    cycles(600);
    env.clear_counts(0);
    env.clear_counts(1);
    env.sb[1].lossy = 1;
    env.sb[0].lossy = (m == A_OVER || m == A_LOSS);
    build();
    lane_log::phase = "AM errors";
    // Between two AMs, so that entry i of every lane's queue is the same AM block time.
    while (!(env.tap[0].data_since_am >= 60 && env.tap[0].data_since_am <= 120)) cycles(1);
    skip0 = env.tap[0].n_skip;
    for (int l = 0; l < int'(w); l++) begin
      for (int i = 0; i < sched.size(); i++)
      env.chan[0][env.tap[0].em[l]].am_q.push_back(sched[i].m[l]);
    end
    lane_log::note($sformatf("%0d AM block times scheduled on %0d lanes", sched.size(), w));
    lost = 0;
    n = 0;
    foreach (sched[i]) begin
      am0 = env.tap[0].n_am;
      while (env.tap[0].n_am == am0) cycles(1);
      lost = model_am(sched[i], i == sched.size() - 1);
      cycles(RX_SETTLE);
      check_counts($sformatf("AM %0d of %0d", i + 1, sched.size()));
      n++;
      if (lost) begin
        if (i != sched.size() - 1) lane_log::fail("schedule error: AMs scheduled past the loss");
        break;
      end
      if (env.cnt[1].retrain != 0 || env.cnt[0].retrain != 0) begin
        lane_log::fail($sformatf(
                       "AM %0d: retrains A %0d B %0d with the alignment kept",
                       i + 1,
                       env.cnt[0].retrain,
                       env.cnt[1].retrain
                       ));
      end
    end
    for (int l = 0; l < int'(w); l++) begin
      if (env.chan[0][env.tap[0].em[l]].am_q.size() != 0) lane_log::fail("AM errors left unsent");
    end
    if (env.tap[0].n_skip != skip0) lane_log::fail("a SKIP was sent in the test time");
    lane_log::note($sformatf(
                   "%0d AMs changed: failed checks %0d on lane 0, %0d flits hit, %0d bits, %s %0d",
                   n_hit_am,
                   p_am_bad[0],
                   p_flits_hit,
                   p_bad_bits,
                   "alignment losses",
                   p_lost
                   ));
    if (!lost) begin
      cycles(400);
      check_counts("after the last AM");
      check_quiet("after the last AM");
      if (env.sb[1].n_lost != 0 || env.sb[1].n_corrupt != p_flits_hit ||
          env.sb[1].n_bad_bits != p_bad_bits) begin
        lane_log::fail($sformatf(
                       "B: %0d flits lost, %0d corrupted, %0d wrong bits; predicted 0, %0d, %0d",
                       env.sb[1].n_lost,
                       env.sb[1].n_corrupt,
                       env.sb[1].n_bad_bits,
                       p_flits_hit,
                       p_bad_bits
                       ));
      end
      if (env.cnt[0].retrain != 0 || env.cnt[1].retrain != 0 || env.cnt[0].lane_fail != 0 ||
          env.cnt[1].lane_fail != 0 || env.cnt[0].align_lost != 0) begin
        lane_log::fail($sformatf(
                       "retrains A %0d B %0d, lane failures A %0d B %0d, A alignment lost %0d",
                       env.cnt[0].retrain,
                       env.cnt[1].retrain,
                       env.cnt[0].lane_fail,
                       env.cnt[1].lane_fail,
                       env.cnt[0].align_lost
                       ));
      end
      check_failed(0, -1, R_NONE);
      check_failed(1, -1, R_NONE);
    end else begin
      lane_log::phase = "realignment";
      wait_up(up_timeout);
      cycles(400);
      check_counts("after the realignment");
      // B retrains for its alignment loss; A for the TS1 of B's retrain on its lanes in use.
      if (env.cnt[1].retrain != 1 || env.out[1].retrain_cause != RC_ALIGN_LOST ||
          env.cnt[0].retrain != 1) begin
        lane_log::fail($sformatf(
                       "retrains A %0d B %0d (B cause %0d): one each predicted, B ALIGN_LOST",
                       env.cnt[0].retrain,
                       env.cnt[1].retrain,
                       env.out[1].retrain_cause
                       ));
      end
      for (int e = 0; e < 2; e++) begin
        if (env.out[e].tx_width != 2'(log2w(w)) || env.out[e].rx_width != 2'(log2w(w))) begin
          lane_log::fail($sformatf(
                         "end %0d back at width codes %0d/%0d, x%0d expected",
                         e,
                         env.out[e].tx_width,
                         env.out[e].rx_width,
                         w
                         ));
        end
      end
      check_failed(0, -1, R_NONE);
      check_failed(1, -1, R_NONE);
      env.sb[0].n_data = 0;
      env.sb[1].n_data = 0;
      cycles(2000);
      if (env.sb[0].n_data == 0 || env.sb[1].n_data == 0) begin
        lane_log::fail($sformatf(
                       "after the realignment: %0d flits received at A, %0d at B",
                       env.sb[0].n_data,
                       env.sb[1].n_data
                       ));
      end
    end
    drain();
    pass();
  endtask

endclass
