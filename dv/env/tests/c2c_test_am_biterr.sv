// c2c_test_am_biterr: line bit errors in alignment markers under full load both ways (Lane
// format, Control blocks and Deskew). AM interval 256 data blocks, a word of channel delay on
// every lane; the lane model places chosen wire bit errors in chosen AMs of direction A to B
// (c2c_lane_if am_err_q) and predicts from them B's failed AM checks (AM_BAD) and BIP errors
// per logical lane and the flits the descrambler's copies past each AM reach.
// Phase 1, each AM block time followed by clean AMs: one pattern bit on one lane (both copies
// in the next flit), one BIP-8 bit (a BIP error at that AM), two and three failed checks in a
// row on one lane, several lanes in one check, one header bit (the header reads 00 or 11).
// Expected: no retrain at either end, no training on the wire; B's CRC errors, NACKs and A's
// replay runs as the receiver view predicts from the flits the copies hit (plain mode: one
// CRC error and one episode per hit flit, those flits counted by the test from the masks as
// well); with FEC (am_biterr_fec, +fec=1) every hit flit corrected by the reference decoder,
// no CRC error, no NACK, no replay. Phase 2: four failed checks in a row on one lane, with
// errors that stay inside the AM: B loses its alignment at the fourth and retrains, A retrains
// on B's TS1, and the link comes back. Every message is delivered exactly once and in order
// (the scoreboard), the credit balances, and the counter check compares AM_BAD and BIP_ERR of
// every logical lane and B's alignment losses with the lane model's predictions.
class c2c_test_am_biterr extends c2c_test_base;
  localparam int unsigned AM_INT = 256;  // data blocks per lane between AMs
  localparam longint unsigned PLACE_MAX = 20_000;  // lane cycles for the masks to be placed
  localparam longint unsigned QUIET = 2000;  // lane cycles for the last NACK and replay
  // The masks of one AM block time, per logical lane (bit 0 the first header bit sent, bits 2
  // to 65 the scrambled payload bits).
  typedef struct {logic [65:0] m[gys_pkg::MAX_PHY];} am_set_t;
  bit fec;
  int unsigned lanes;
  longint unsigned spill_sets;  // AM block times whose masks reach the next flit

  static function string variant_name(bit fec);
    if (fec) return "am_biterr_fec";
    return "am_biterr";
  endfunction

  function new(c2c_env env, bit fec);
    super.new(env, variant_name(fec));
    this.fec = fec;
  endfunction

  function logic [65:0] pbit(int unsigned b);
    return 66'(1) << (2 + b);
  endfunction

  // A payload bit whose error fails the check: any but 25 to 31 (their only copy inside the AM
  // is in the complement of BIP-8: a good AM with a BIP error).
  function logic [65:0] fail_bit();
    int unsigned b;
    do b = env.pick(64); while ((b >= 25) && (b <= 31));
    return pbit(b);
  endfunction

  // An error that fails the check and stays inside the AM: payload bit 0 to 5 (its copies 39
  // and 58 bits later are in the pattern) or one header bit.
  function logic [65:0] local_bit();
    int unsigned b;
    b = env.pick(8);
    if (b < 6) return pbit(b);
    return 66'(1) << (b - 6);
  endfunction

  // Whether a mask's copies leave its AM (payload bits 6 and up: bit b + 58 past bit 63).
  function bit spills(logic [65:0] m);
    return m[65:8] != '0;
  endfunction

  // Waits until every lane in use is between two AMs, then gives the masks of consecutive AM
  // block times (sets[i][l]: logical lane l's mask in the i-th) to the lanes, and waits until
  // all are placed (settle: and two more AMs have passed).
  task automatic place(am_set_t sets[$], string what, bit settle);
    longint unsigned t;
    bit mid;
    longint unsigned am0;
    do begin
      env.lane_cycles(1);
      mid = 1;
      for (int l = 0; l < int'(lanes); l++) begin
        int unsigned p;
        p = env.used_lane(0, l);
        if ((env.lane[0].cycle - env.lane[0].last_am[p] < 60) ||
            (env.lane[0].cycle - env.lane[0].last_am[p] > 150))
          mid = 0;
      end
    end while (!mid);
    foreach (sets[i]) begin
      bit s;
      s = 0;
      for (int l = 0; l < int'(lanes); l++) begin
        env.lane[0].am_err_q[env.used_lane(0, l)].push_back(sets[i].m[l]);
        if (spills(sets[i].m[l])) s = 1;
      end
      if (s) spill_sets++;
    end
    $display("[%0t] %s: %0d AM block times of masks given", $time, name, sets.size());
    t = 0;
    forever begin
      bit left;
      left = 0;
      for (int l = 0; l < int'(lanes); l++) begin
        if (env.lane[0].am_err_q[env.used_lane(0, l)].size() != 0) left = 1;
      end
      if (!left) break;
      env.lane_cycles(1);
      t++;
      if (t > PLACE_MAX) $fatal(1, "%s: %s: AM errors not placed in time", name, what);
    end
    if (!settle) return;
    am0 = env.lane[0].last_am[env.used_lane(0, 0)];
    for (int k = 0; k < 2; k++) begin
      while (env.lane[0].last_am[env.used_lane(0, 0)] == am0) env.lane_cycles(1);
      am0 = env.lane[0].last_am[env.used_lane(0, 0)];
    end
    env.lane_cycles(200);
  endtask

  virtual task body();
    am_set_t sets [$];
    am_set_t none;
    am_set_t x;
    longint unsigned crc0, nack0, rep0, epi0, rxcrc0, hit0, corr0, beyond0, train0, train1;
    longint unsigned took;
    bit went_down;
    int unsigned l;
    int unsigned k;
    if (fec && !env.fec_link) $fatal(1, "%s: run with +fec=1 (FEC offered at both ends)", name);
    if (!fec && env.fec_link) $fatal(1, "%s: the plain variant runs without FEC", name);
    env.lane_cycles(1);
    env.tune.am_interval = 16'(AM_INT);
    env.tune.en = 1'b1;
    for (int d = 0; d < 2; d++) env.lane[d].delay_words = 1;
    bring_up(1);
    lanes = 1 << env.probe[0].tx_width;
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    foreach (none.m[i]) none.m[i] = '0;
    spill_sets = 0;
    crc0 = env.probe[1].n_crc_err;
    nack0 = env.probe[1].n_nack_sent;
    rep0 = env.probe[0].n_replay;
    epi0 = env.lane[0].rx_episodes;
    rxcrc0 = env.lane[0].rx_crc_err;
    hit0 = env.lane[0].am_flits_hit;
    corr0 = env.lane[0].fec_corr;
    beyond0 = env.lane[0].fec_beyond;
    train0 = env.lane[0].trainings_seen;
    train1 = env.lane[1].trainings_seen;
    // ---- Phase 1: the alignment holds ----
    sets.delete();
    x = none;
    x.m[env.pick(lanes)] = pbit(32 + env.pick(32));  // pattern bit, both copies in the next flit
    sets.push_back(x);
    sets.push_back(none);
    sets.push_back(none);
    x = none;
    x.m[env.pick(lanes)] = pbit(16 + env.pick(8));  // BIP-8 bit, a copy in the pattern
    sets.push_back(x);
    sets.push_back(none);
    sets.push_back(none);
    for (int r = 2; r <= 3; r++) begin
      l = env.pick(lanes);
      repeat (r) begin
        x = none;
        x.m[l] = fail_bit();
        sets.push_back(x);
      end
      sets.push_back(none);
      sets.push_back(none);
    end
    // Several lanes in one check: every lane (at least two), each with its own bit; in FEC
    // mode one lane's copies reach the next flit, the others' stay inside their AMs, so the
    // flit keeps within what the decoder corrects.
    x = none;
    k = env.pick(lanes);
    for (int q = 0; q < int'(lanes); q++) begin
      if (fec && (q != int'(k))) x.m[q] = local_bit();
      else x.m[q] = fail_bit();
    end
    sets.push_back(x);
    sets.push_back(none);
    sets.push_back(none);
    x = none;
    x.m[env.pick(lanes)] = 66'(1) << env.pick(2);  // a header bit: 00 or 11
    sets.push_back(x);
    sets.push_back(none);
    sets.push_back(none);
    place(sets, "phase 1", 1);
    env.lane_cycles(QUIET);
    $display("MEASURED %s phase1_sets %0d spill_sets %0d crc_err %0d nack %0d replay %0d", name,
             sets.size(), spill_sets, env.probe[1].n_crc_err - crc0,
             env.probe[1].n_nack_sent - nack0, env.probe[0].n_replay - rep0);
    for (int q = 0; q < int'(lanes); q++) begin
      $display("%s: logical lane %0d: %0d failed AM checks, %0d BIP errors predicted at B", name,
               q, env.lane[0].am_bad_pred[q], env.lane[0].am_bip_pred[q]);
    end
    if ((env.probe[0].n_retrain != 0) || (env.probe[1].n_retrain != 0) ||
        (env.lane[0].trainings_seen != train0) || (env.lane[1].trainings_seen != train1) ||
        (env.lane[0].am_loss_pred != 0)) begin
      $fatal(1, "%s: phase 1: retrains A %0d B %0d, trainings on the wire %0d/%0d (%0d %s)", name,
             env.probe[0].n_retrain, env.probe[1].n_retrain, env.lane[0].trainings_seen - train0,
             env.lane[1].trainings_seen - train1, env.lane[0].am_loss_pred,
             "alignment losses predicted");
    end
    if (!fec) begin
      if ((env.lane[0].am_flits_hit - hit0 != spill_sets) ||
          (env.lane[0].rx_crc_err - rxcrc0 != spill_sets)) begin
        $fatal(1, "%s: %0d AM block times reach the next flit; the receiver view hit %0d, %s %0d",
               name, spill_sets, env.lane[0].am_flits_hit - hit0, "CRC errors",
               env.lane[0].rx_crc_err - rxcrc0);
      end
    end else if ((env.lane[0].fec_corr - corr0 != spill_sets) ||
                 (env.lane[0].fec_beyond != beyond0) || (env.lane[0].rx_crc_err != rxcrc0)) begin
      $fatal(1, "%s: %0d AM block times reach the next flit; the decoder corrects %0d, %s %0d",
             name, spill_sets, env.lane[0].fec_corr - corr0, "not restored",
             env.lane[0].fec_beyond - beyond0);
    end
    if ((env.probe[1].n_crc_err - crc0 != env.lane[0].rx_crc_err - rxcrc0) ||
        (env.probe[1].n_nack_sent - nack0 != env.lane[0].rx_episodes - epi0) ||
        (env.probe[0].n_replay - rep0 != env.lane[0].rx_episodes - epi0)) begin
      $fatal(1, "%s: phase 1: B %0d CRC errors, %0d NACKs, A %0d replays; predicted %0d, %0d, %0d",
             name, env.probe[1].n_crc_err - crc0, env.probe[1].n_nack_sent - nack0,
             env.probe[0].n_replay - rep0, env.lane[0].rx_crc_err - rxcrc0,
             env.lane[0].rx_episodes - epi0, env.lane[0].rx_episodes - epi0);
    end
    // ---- Phase 2: four failed checks in a row on one lane ----
    env.model.unpredicted_errors = 1;  // the retrain replays what was in flight
    env.model.lane_loss = 1;
    sets.delete();
    l = env.pick(lanes);
    repeat (4) begin
      x = none;
      x.m[l] = local_bit();
      sets.push_back(x);
    end
    train0 = env.probe[0].n_retrain;
    train1 = env.probe[1].n_retrain;
    place(sets, "phase 2", 0);
    env.wait_relink(2000, 20_000, took, went_down);
    $display("MEASURED %s four_in_a_row_to_link_up_lane_cycles %0d (link down %0d)", name, took,
             went_down);
    if (!went_down) $fatal(1, "%s: four failed AM checks in a row, and the link stayed up", name);
    if (env.lane[0].am_loss_pred != 1) begin
      $fatal(1, "%s: the lane model predicts %0d alignment losses, 1 expected", name,
             env.lane[0].am_loss_pred);
    end
    if ((env.probe[1].n_retrain - train1 != 1) || (env.probe[0].n_retrain - train0 != 1)) begin
      $fatal(1, "%s: four failed checks in a row: retrains A %0d B %0d, one each predicted", name,
             env.probe[0].n_retrain - train0, env.probe[1].n_retrain - train1);
    end
    if (!env.width_is(
            env.expected_width(env.num_phy - 1)
        ) || (env.probe[1].lane_failed != '0) || (env.probe[0].lane_failed != '0)) begin
      $fatal(1, "%s: after the realignment: width codes %0d/%0d, failed lanes %b/%b", name,
             env.probe[0].tx_width, env.probe[1].tx_width, env.probe[0].lane_failed,
             env.probe[1].lane_failed);
    end
    env.check_traffic_resumes(name, 5000);
    env.lane_cycles(2000);
    env.stop_feeding();
  endtask
endclass
