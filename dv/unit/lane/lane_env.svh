// lane_env: the two ends (A = 0, B = 1), their row sources, transmit taps and receive
// scoreboards, the lane models of both directions, event totals and the training checks.
//
// tick() runs at each rising edge of an end's lane clock with that end's sampled outputs; it
// feeds the checks and prepares the end's inputs for the next cycle (inp). chan[e][p] carries
// physical lane p from end e to end 1-e (straight wiring). Received TS blocks are checked
// against the sender's state (Lane format, Control blocks and Training sequences; Protocol,
// Training): pattern, configuration identity, physical lane number, and in TS2 the sender's
// logical lane number and width on the expected map; TS of both kinds (plain and with the FEC
// offer) are counted per receiving end. tick() also watches the SKIP and AM race
// at the receive side of gys_mlane: a SKIP missing (deleted) or repeated on one lane in the
// block time where another active lane shows an AM. It also checks at every cycle the lane
// failure reasons of gys_train (nonzero exactly on the failed lanes, a defined code, unchanged
// while failed) and the errored BIP bit count of gys_mlane (0..8, nonzero exactly with the BIP
// event), and logs the count of every BIP event.
class lane_env;

  int unsigned nlanes;
  int unsigned nphy;
  int unsigned row_w;
  int unsigned deskew;
  bit [7:0] cfg_id;
  realtime period[2];
  lane_flit_src src[2];
  lane_tx_tap tap[2];
  lane_rx_sb sb[2];
  lane_chan chan[2][MAXP];
  end_in_t inp[2];
  end_out_t out[2];
  evt_cnt_t cnt[2];
  longint unsigned cyc[2];
  int unsigned since_rst[2];
  int unsigned in_rst[2];
  // Training observations at the receiving end
  int unsigned ts_inv_seen[2][MAXP];
  int unsigned ts_seen[2][MAXP];
  int unsigned ts2_seen[2][MAXP];
  int unsigned ts_fec_rx[2];  // TS received of the FEC kind (TS1F, TS2F)
  int unsigned ts_plain_rx[2];  // TS received of the plain kind
  int unsigned ts_false[2];  // data blocks decoded as inverted TS before alignment
  bit ts_check_phy[2][MAXP];  // physical lane field checked (off in loopback)
  bit prev_inv[2][MAXP];
  int unsigned inv_quiet[2][MAXP];
  // SKIP and AM race at the receive side
  bit prev_am[2][MAXP];
  bit prev_skip[2][MAXP];
  longint unsigned race_del[2];
  longint unsigned race_rep[2];
  bit race_lanes[2][MAXP];
  // Lane failures and reasons of the previous cycle; the errored BIP-8 bits of the first
  // BIP_LOG BIP events per logical lane, in order
  bit prev_failed[2][MAXP];
  bit [3:0] prev_reason[2][MAXP];
  int unsigned bip_n[2][MAXL];
  bip_log_t bip_log[2];
  // Fail reports given by each end (lane numbers, in order), and the generation that the last
  // report of each lane carried; with sb_link set the bench acts as the sideband and delivers
  // each report to the other end as a repair request with the report's generation.
  int unsigned reports[2][$];
  bit [7:0] report_lsg[2][MAXP];
  bit sb_link;
  // Bit-flip injections: requests made and done events seen per end and lane
  int unsigned inj_req[2][MAXP];
  int unsigned inj_evt[2][MAXP];

  function new(int unsigned lanes, int unsigned dsk, bit [7:0] id);
    nlanes = lanes;
    nphy = lanes + 1;
    row_w = 64 * lanes;
    deskew = dsk;
    cfg_id = id;
    period[0] = 2560.0;
    period[1] = 2560.0;
    for (int e = 0; e < 2; e++) begin
      src[e] = new(row_w);
      tap[e] = new(nphy, src[e]);
      cyc[e] = 0;
      since_rst[e] = 0;
      in_rst[e] = 0;
      race_del[e] = 0;
      race_rep[e] = 0;
      for (int p = 0; p < MAXP; p++) begin
        chan[e][p] = new();
        ts_check_phy[e][p] = 1;
        prev_inv[e][p] = 0;
        inv_quiet[e][p] = 0;
        prev_failed[e][p] = 0;
        prev_reason[e][p] = R_NONE;
        race_lanes[e][p] = 0;
        report_lsg[e][p] = '0;
      end
      inp[e] = '0;
      inp[e].cfg = lane_cfg_default(nphy);
      inp[e].phy_tx_ready = '1;
      inp[e].sig_det = '1;
      clear_counts(e);
    end
    for (int e = 0; e < 2; e++) sb[e] = new(row_w, tap[1-e]);
    sb_link = 0;
  endfunction

  function void clear_counts(int e);
    cnt[e] = '{default: 0};
    for (int p = 0; p < MAXP; p++) begin
      ts_inv_seen[e][p] = 0;
      ts_seen[e][p] = 0;
      ts2_seen[e][p] = 0;
    end
    for (int l = 0; l < MAXL; l++) bip_n[e][l] = 0;
    ts_fec_rx[e]   = 0;
    ts_plain_rx[e] = 0;
    ts_false[e]    = 0;
  endfunction

  function void count(int e, end_out_t s);
    for (int p = 0; p < int'(nphy); p++) begin
      cnt[e].hdr_err[p] += int'(s.evt_hdr_err[p]);
      cnt[e].lock_gained[p] += int'(s.evt_lock_gained[p]);
      cnt[e].lock_lost[p] += int'(s.evt_lock_lost[p]);
      cnt[e].skip_ins[p] += int'(s.evt_skip_ins[p]);
      cnt[e].skip_del[p] += int'(s.evt_skip_del[p]);
      cnt[e].eb_err[p] += int'(s.evt_eb_err[p]);
      cnt[e].prbs_err[p] += int'(s.evt_prbs_err[p]);
      cnt[e].bad_ctrl[p] += int'(s.evt_bad_ctrl[p]);
    end
    for (int l = 0; l < int'(nlanes); l++) begin
      cnt[e].bip_err[l] += int'(s.evt_bip_err[l]);
      cnt[e].bip_bits[l] += int'(s.bip_err_bits[l]);
      if (s.evt_bip_err[l] && bip_n[e][l] < BIP_LOG) begin
        bip_log[e][l][bip_n[e][l]] = int'(s.bip_err_bits[l]);
        bip_n[e][l]++;
      end
      // The count is the errored bit positions of the AM just checked, 0..8, nonzero exactly
      // with the BIP event (a BIP error is a disagreement of either BIP field).
      if (s.bip_err_bits[l] > 4'd8 || ((s.bip_err_bits[l] != 0) != s.evt_bip_err[l])) begin
        lane_log::fail($sformatf(
                       "end %0d logical lane %0d: %0d errored BIP bits with BIP event %0d",
                       e,
                       l,
                       s.bip_err_bits[l],
                       s.evt_bip_err[l]
                       ));
      end
      cnt[e].deskew_ovf[l] += int'(s.evt_deskew_ovf[l]);
      cnt[e].am_bad[l] += int'(s.evt_am_bad[l]);
    end
    if (lane_log::verbose != 0 && (s.evt_align_lost || s.evt_deskew_ovf != '0 || s.evt_bip_err != '0
                                   || s.evt_eb_err != '0 || s.evt_lock_lost != '0)) begin
      lane_log::note($sformatf(
                     "end %0d: align lost %0d deskew ovf %b BIP %b EB %b lock lost %b aligned %0d",
                     e,
                     s.evt_align_lost,
                     s.evt_deskew_ovf,
                     s.evt_bip_err,
                     s.evt_eb_err,
                     s.evt_lock_lost,
                     s.rx_aligned
                     ));
    end
    cnt[e].align_lost += int'(s.evt_align_lost);
    cnt[e].retrain += int'(s.evt_retrain);
    cnt[e].lane_fail += int'(s.evt_lane_fail);
    cnt[e].link_down += int'(s.evt_link_down);
  endfunction

  // Logical lane number the sender's TS2 must carry on physical lane p.
  function bit [3:0] exp_log_lane(int snd, int unsigned p);
    for (int l = 0; l < int'(tap[snd].width); l++) begin
      if (tap[snd].em[l] == p) return 4'(l);
    end
    return 4'hF;
  endfunction

  function void check_ts(int e, end_out_t s);
    bit [63:0] ts;
    int snd;
    snd = 1 - e;
    for (int p = 0; p < int'(nphy); p++) begin
      // A receive inversion change corrupts the next blocks until the descrambler has taken
      // 58 bits of the corrected stream; TS fields are checked once the lane is steady.
      if (s.rx_invert[p] != prev_inv[e][p]) inv_quiet[e][p] = 0;
      else if (inv_quiet[e][p] < 64) inv_quiet[e][p]++;
      prev_inv[e][p] = s.rx_invert[p];
      if (!s.rx_ts_valid[p]) continue;
      // A data block whose complement happens to match a TS (pattern and type) is reported
      // inverted while this end is not aligned (gys_mlane unit page: inverted decode stays on
      // there): counted apart, not checked, on a pair that is not inverted and carries data.
      if (s.rx_ts_inv[p] && !chan[snd][p].invert && !s.rx_aligned &&
          out[snd].tx_mode[p] == M_DATA) begin
        ts_false[e]++;
        continue;
      end
      ts_seen[e][p]++;
      if (s.rx_ts_inv[p]) ts_inv_seen[e][p]++;
      if (inv_quiet[e][p] < 32) continue;
      ts = s.rx_ts[p];
      if (ts[63:54] != P_TS || !is_ts_type(ts[7:0])) begin
        lane_log::fail($sformatf("TS reported on lane %0d with a wrong pattern or type: %h", p, ts
                       ));
      end
      if (ts[53:46] != cfg_id) begin
        lane_log::fail($sformatf(
                       "TS on lane %0d carries configuration %h, expected %h", p, ts[53:46], cfg_id
                       ));
      end
      if (ts_check_phy[e][p] && ts[15:12] != 4'(p)) begin
        lane_log::fail($sformatf(
                       "end %0d: TS on lane %0d carries physical lane %0d (%h, inverted %0d)",
                       e,
                       p,
                       ts[15:12],
                       ts,
                       s.rx_ts_inv[p]
                       ));
      end
      // Bits 45:18 carry the sender's good receive lanes, AM interval and lane-state
      // generation (lane format page), checked at the top level (am_far, clear_race) and by
      // the training tests; no bit is reserved.
      if (ts[7:0] == T_TS1F || ts[7:0] == T_TS2F) ts_fec_rx[e]++;
      else ts_plain_rx[e]++;
      if (ts[7:0] == T_TS2 || ts[7:0] == T_TS2F) begin
        ts2_seen[e][p]++;
        if (ts_check_phy[e][p] && (ts[11:8] != exp_log_lane(
                snd, p
            ) || (ts[11:8] != 4'hF && ts[17:16] != 2'(log2w(
                tap[snd].width
            ))))) begin
          lane_log::fail($sformatf(
                         {
                           "end %0d: TS2 on lane %0d: logical lane %0d width code %0d, ",
                           "expected %0d and %0d ",
                           "(sender: failed lanes %b, retrains %0d, lane failures %0d; ",
                           "receiver: alignment lost %0d, BIP errors %0d)"
                         },
                         e,
                         p,
                         ts[11:8],
                         ts[17:16],
                         exp_log_lane(
                             snd, p
                         ),
                         log2w(
                             tap[snd].width
                         ),
                         out[snd].lane_failed,
                         cnt[snd].retrain,
                         cnt[snd].lane_fail,
                         cnt[e].align_lost,
                         cnt[e].bip_err[0]
                         ));
        end
      end
    end
  endfunction

  // Failure reason per physical lane: nonzero exactly on the failed lanes, a defined code, set
  // in the cycle the lane fails and unchanged while it stays failed.
  function void check_reasons(int e, end_out_t s);
    for (int p = 0; p < int'(nphy); p++) begin
      if ((s.lane_fail_reason[p] != R_NONE) != s.lane_failed[p] ||
          s.lane_fail_reason[p] > R_LAST) begin
        lane_log::fail($sformatf(
                       "end %0d lane %0d: failure reason %0d with failed %0d",
                       e,
                       p,
                       s.lane_fail_reason[p],
                       s.lane_failed[p]
                       ));
      end
      if (prev_failed[e][p] && s.lane_failed[p] && s.lane_fail_reason[p] != prev_reason[e][p]) begin
        lane_log::fail($sformatf(
                       "end %0d lane %0d: failure reason changed from %0d to %0d while failed",
                       e,
                       p,
                       prev_reason[e][p],
                       s.lane_fail_reason[p]
                       ));
      end
      if (s.lane_failed[p] && !prev_failed[e][p]) begin
        lane_log::note(
            $sformatf(
            "end %0d lane %0d failed, reason %0d (state %0d)", e, p, s.lane_fail_reason[p], s.state
            ));
      end
      prev_failed[e][p] = s.lane_failed[p];
      prev_reason[e][p] = s.lane_fail_reason[p];
    end
  endfunction

  function void watch_race(int e, end_out_t s);
    bit [MAXP-1:0] am;
    bit [MAXP-1:0] skip;
    for (int p = 0; p < int'(nphy); p++) begin
      am[p]   = s.rx_blk_valid[p] && s.rx_blk_hdr[p] == H_CTRL && s.rx_blk_data[p][7:0] == T_AM;
      skip[p] = s.rx_blk_valid[p] && s.rx_blk_hdr[p] == H_CTRL && s.rx_blk_data[p][7:0] == T_SKIP;
    end
    for (int p = 0; p < int'(nphy); p++) begin
      if (!race_lanes[e][p] || !s.rx_blk_valid[p]) continue;
      for (int q = 0; q < int'(nphy); q++) begin
        if (q == p || !race_lanes[e][q] || !am[q]) continue;
        // Lane p had its AM in the previous block time and no SKIP now: the SKIP sent right
        // after the AM was deleted, in the block time where lane q shows its AM.
        if (prev_am[e][p] && !skip[p] && !am[p]) race_del[e]++;
        // Lane p shows a SKIP again: repeated, in lane q's AM block time.
        if (prev_skip[e][p] && skip[p]) race_rep[e]++;
      end
      prev_am[e][p]   = am[p];
      prev_skip[e][p] = skip[p];
    end
  endfunction

  function void tick(int e, end_out_t s, realtime t);
    out[e] = s;
    cyc[e]++;
    if (e == 0) lane_log::cyc = cyc[0];
    // Outputs are checked from a few cycles after the block reset on.
    // in_rst counts the cycles of the current block reset (1 in its first).
    if (!inp[e].rst_n) begin
      since_rst[e] = 0;
      if (in_rst[e] < 1000) in_rst[e]++;
      // The tap is not sampled in the reset: it restarts its references and checks the
      // reset state of the scrambler here.
      tap[e].block_reset(s, inp[e], in_rst[e]);
    end else begin
      in_rst[e] = 0;
      if (since_rst[e] < 8) since_rst[e]++;
    end
    if (since_rst[e] >= 4) begin
      count(e, s);
      check_ts(e, s);
      check_reasons(e, s);
      watch_race(e, s);
      tap[e].sample(s, inp[e], t);
      sb[e].sample(s, t);
      if (s.fail_report_valid) begin
        reports[e].push_back(int'(s.fail_report_lane));
        if (s.fail_report_lane < 4'(MAXP)) report_lsg[e][s.fail_report_lane] = s.fail_report_lsg;
        if (sb_link) begin
          inp[1-e].far_fail_valid   = 1;
          inp[1-e].far_fail_lane    = s.fail_report_lane;
          inp[1-e].far_fail_lsg_set = 1;
          inp[1-e].far_fail_lsg     = s.fail_report_lsg;
        end
      end
      for (int p = 0; p < int'(nphy); p++) inj_evt[e][p] += int'(s.evt_inj_bit_flip[p]);
    end
    if (lane_log::verbose != 0 && lane_log::cyc >= lane_log::verbose) begin
      $display({"[%0d] end %0d state %0d up %0d retrain %0d link_rst_n %0d ready %0d ",
                "src v %0d r %0d first %0d mode %b"}, cyc[e], e, s.state, s.lanes_up, s.retrain,
                 s.link_rst_n, s.row_ready, src[e].valid, src[e].r, src[e].first, s.tx_mode[0]);
    end
    if (!s.link_rst_n) src[e].flush();
    // gys_replay finishes the current flit on o_retrain and starts no other until the lanes
    // are up again (Unit interfaces, gys_replay).
    src[e].step(s.row_ready, s.lanes_up && !s.retrain, t);
    inp[e].row_valid = src[e].valid;
    inp[e].row_data  = src[e].data;
    inp[e].row_first = src[e].first;
    // ACK progress stand-in for gys_train: a flit start received while up.
    inp[e].progress  = s.lanes_up && s.rx_row_valid && s.rx_row_first;
  endfunction

  // The physical lanes that carry logical lanes 0..W-1: the first W enabled lanes in physical
  // order (Protocol, Training, step 3), when every enabled lane is good.
  function void expect_map(bit [MAXP-1:0] en);
    int unsigned m [MAXL];
    int unsigned n;
    int unsigned w;
    n = 0;
    for (int l = 0; l < MAXL; l++) m[l] = 0;
    for (int p = 0; p < int'(nphy); p++) begin
      if (en[p]) begin
        if (n < MAXL) m[n] = p;
        n++;
      end
    end
    w = 1;
    while (w * 2 <= n && w * 2 <= nlanes) w *= 2;
    for (int e = 0; e < 2; e++) tap[e].set_map(w, m);
  endfunction

endclass
