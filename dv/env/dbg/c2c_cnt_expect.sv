// c2c_cnt_expect: the predictions of the tests' own events (c2c_cnt_plan, from PACK_TIMEOUT
// on): the flush timeout's closes, the sideband, the per-VC waits, poison and lane bit-flip
// injections, overlong received messages and the per-lane groups. A test gives each of its
// events per end as an exact count or a range, with the reason, from its stimulus and the
// specification (never from the design); a per-cycle event may take the core cycles since the
// clear as its upper end. The sideband's packet counts come from the packet monitors on the
// wires (c2c_sb_monitor), taken at the clear and at both views of the check. RXB_LEN_ERR is
// zero in every test: the sender's framing check drops a message longer than five slots at
// ingress, so none is ever packed, and a flit damaged on the way fails its CRC. An own event
// of the plan with no prediction fails the check. Set between the clear and the check; no
// per-cycle work.
class c2c_cnt_expect;
  // Frames on a direction's wires: sent (resends and failed ones included), received with a
  // good CRC, received failed (bad CRC or aborted).
  typedef enum int {
    SB_SENT,
    SB_GOOD,
    SB_BAD,
    SB_NUM
  } sb_e;

  // How the upper end of a range is found at the check: as given, one per core cycle since the
  // clear (divided by a period), or the SKIP corrections the clocks' offset allows.
  typedef enum int {
    HI_GIVEN,
    HI_CYCLES,
    HI_SKIPS
  } hi_e;

  localparam real CORE_PERIOD_NS = 2.0;
  localparam real LANE_PERIOD_NS = 2.56;
  localparam real CLK_TOL = 0.0005;
  // The two ends' lane clocks are 200 ppm apart (the bench), and each receive lane runs on the
  // far end's clock: one elastic-buffer slip per 5,000 blocks, each taken up by one SKIP
  // deleted or repeated. SKIP_SLACK: corrections of either kind while a buffer settles from
  // its start level into its steady range (levels 2 to 5 of 16; pcs page, elastic buffer), at
  // most half the buffer.
  localparam real CLK_OFFSET = 200.0e-6;
  localparam longint unsigned SKIP_SLACK = 8;
  // A frame on the wires at a view: counted by the monitor at its last bit, by the design
  // when it is sent or taken, so each sideband count may be one frame off either view.
  localparam longint unsigned SB_FRAME_SLACK = 1;

  c2c_cnt_plan plan;
  bit given[2][];
  hi_e hi_kind[2][];
  int unsigned per[2][];  // HI_CYCLES: core cycles per event at most
  longint unsigned lo[2][];
  longint unsigned hi[2][];
  string why[2][];
  // The lane models (direction d as end 1-d receives it) and their AM-error predictions at
  // the clear: the failed AM checks and BIP errors of each logical lane that the AM errors the
  // test placed in direction d give (c2c_lane_if, am_bad_pred and am_bip_pred).
  virtual c2c_lane_if am_lane[2];
  longint unsigned am_base_bad[2][gys_pkg::MAX_PHY];
  longint unsigned am_base_bip[2][gys_pkg::MAX_PHY];
  c2c_sb_monitor sb_tx[2];  // direction d as end d sends it
  c2c_sb_monitor sb_rx[2];  // direction d as end 1-d receives it
  longint unsigned sb_base[2][SB_NUM];

  function new(c2c_cnt_plan plan);
    this.plan = plan;
    for (int e = 0; e < 2; e++) begin
      given[e] = new[plan.size()];
      hi_kind[e] = new[plan.size()];
      per[e] = new[plan.size()];
      lo[e] = new[plan.size()];
      hi[e] = new[plan.size()];
      why[e] = new[plan.size()];
    end
    clear();
  endfunction

  // At each clear of the counters: the predictions of the previous part are void.
  function void clear();
    for (int e = 0; e < 2; e++) begin
      foreach (given[e][c]) begin
        given[e][c]   = 0;
        hi_kind[e][c] = HI_GIVEN;
      end
    end
  endfunction

  // Count n of end e's event p (VC or lane v) is predicted in [n_lo, n_hi]. An event the plan
  // has no counter for (the configuration's counters used up) is not compared.
  function void range(int e, pred_e p, int unsigned v, longint unsigned n_lo, longint unsigned n_hi,
                      string reason);
    int c;
    c = plan.index_of(p, v);
    if (c < 0) return;
    if (n_lo > n_hi) $fatal(1, "counter %s: prediction %0d to %0d", plan.cname(c), n_lo, n_hi);
    given[e][c] = 1;
    hi_kind[e][c] = HI_GIVEN;
    lo[e][c] = n_lo;
    hi[e][c] = n_hi;
    why[e][c] = reason;
  endfunction

  function void exact(int e, pred_e p, int unsigned v, longint unsigned n, string reason);
    range(e, p, v, n, n, reason);
  endfunction

  // A per-cycle event (or one at most every n core cycles): at least n_lo, at most one per n
  // core cycles since the clear, and one more.
  function void per_cycle(int e, pred_e p, int unsigned v, longint unsigned n_lo, string reason,
                          int unsigned n = 1);
    int c;
    range(e, p, v, n_lo, n_lo, reason);
    c = plan.index_of(p, v);
    if (c < 0) return;
    hi_kind[e][c] = HI_CYCLES;
    per[e][c] = (n == 0) ? 1 : n;
  endfunction

  // SKIP_INS or SKIP_DEL of a lane: from 0 to the slips the clock offset gives since the
  // clear, and SKIP_SLACK.
  function void skips(int e, pred_e p, int unsigned v, string reason);
    int c;
    range(e, p, v, 0, 0, reason);
    c = plan.index_of(p, v);
    if (c >= 0) hi_kind[e][c] = HI_SKIPS;
  endfunction

  function void skips_all(int e, string reason);
    foreach (plan.what[c]) begin
      if ((plan.what[c] == P_SKIP_INS) || (plan.what[c] == P_SKIP_DEL))
        skips(e, plan.what[c], plan.vc[c], reason);
    end
  endfunction

  // The same range for every lane (or VC) of the group in the plan at end e.
  function void range_all(int e, pred_e p, longint unsigned n_lo, longint unsigned n_hi,
                          string reason);
    foreach (plan.what[c]) if (plan.what[c] == p) range(e, p, plan.vc[c], n_lo, n_hi, reason);
  endfunction

  function void sb_connect(c2c_sb_monitor tx[2], c2c_sb_monitor rx[2]);
    sb_tx = tx;
    sb_rx = rx;
  endfunction

  // The frames of both directions since the monitors' clear (at the block reset).
  function void sb_now(output longint unsigned v[2][SB_NUM]);
    for (int d = 0; d < 2; d++) begin
      v[d][SB_SENT] = 0;
      v[d][SB_GOOD] = 0;
      v[d][SB_BAD]  = 0;
      if ((sb_tx[d] == null) || (sb_rx[d] == null)) continue;
      v[d][SB_SENT] = sb_tx[d].n_good + sb_tx[d].n_bad;
      v[d][SB_GOOD] = sb_rx[d].n_good;
      v[d][SB_BAD]  = sb_rx[d].n_bad;
    end
  endfunction

  function void take_lane_base(virtual c2c_lane_if lane[2]);
    for (int d = 0; d < 2; d++) begin
      am_lane[d] = lane[d];
      for (int l = 0; l < int'(gys_pkg::MAX_PHY); l++) begin
        am_base_bad[d][l] = lane[d].am_bad_pred[l];
        am_base_bip[d][l] = lane[d].am_bip_pred[l];
      end
    end
  endfunction

  function void take_base();
    sb_now(sb_base);
  endfunction

  function void sb_since(output longint unsigned v[2][SB_NUM]);
    sb_now(v);
    for (int d = 0; d < 2; d++) for (int i = 0; i < int'(SB_NUM); i++) v[d][i] -= sb_base[d][i];
  endfunction

  // Core cycles of an end since its clear, at most (the bench's ppm offsets below CLK_TOL).
  static function longint unsigned cycles_since(realtime t_clear);
    return longint'($floor(($realtime - t_clear) / 1ns / (CORE_PERIOD_NS * (1.0 - CLK_TOL)))) + 1;
  endfunction

  // SKIP corrections a lane may make since its end's clear: lane cycles (one block each) times
  // the clocks' offset, rounded up, and SKIP_SLACK.
  static function longint unsigned skips_since(realtime t_clear);
    real blocks;
    blocks = ($realtime - t_clear) / 1ns / (LANE_PERIOD_NS * (1.0 - CLK_TOL)) + 1.0;
    return longint'($ceil(blocks * CLK_OFFSET * (1.0 + CLK_TOL))) + SKIP_SLACK;
  endfunction

  // Range [a0 - slack, a1 + slack] of a wire count seen a0 at the first view, a1 at the second.
  static function void wire_span(longint unsigned a0, longint unsigned a1,
                                 output longint unsigned n_lo, output longint unsigned n_hi);
    n_lo = (a0 > SB_FRAME_SLACK) ? a0 - SB_FRAME_SLACK : 0;
    n_hi = a1 + SB_FRAME_SLACK;
  endfunction

  // The prediction of own counter c of end e, with the sideband frames since the clear at the
  // two views (w0 before the snapshot, w1 after it). known 0: none.
  function void predict(int c, int e, realtime t_clear, longint unsigned w0[2][SB_NUM],
                        longint unsigned w1[2][SB_NUM], output longint unsigned n_lo,
                        output longint unsigned n_hi, output bit known, output string reason);
    known = 1;
    if (given[e][c]) begin
      n_lo = lo[e][c];
      case (hi_kind[e][c])
        HI_CYCLES: n_hi = cycles_since(t_clear) / per[e][c] + 1;
        HI_SKIPS:  n_hi = skips_since(t_clear);
        default:   n_hi = hi[e][c];
      endcase
      if (n_hi < n_lo) n_hi = n_lo;
      reason = why[e][c];
      return;
    end
    case (plan.what[c])
      P_SB_TX_PKT: begin
        wire_span(w0[e][SB_SENT], w1[e][SB_SENT], n_lo, n_hi);
        reason = "frames on its sending wires";
      end
      P_SB_RX_PKT: begin
        wire_span(w0[1-e][SB_GOOD], w1[1-e][SB_GOOD], n_lo, n_hi);
        reason = "good frames on its receiving wires";
      end
      P_SB_CRC_ERR: begin
        wire_span(w0[1-e][SB_BAD], w1[1-e][SB_BAD], n_lo, n_hi);
        reason = "failed frames on its receiving wires";
      end
      P_SB_DUP: begin
        n_lo   = 0;
        n_hi   = w1[1-e][SB_GOOD] + SB_FRAME_SLACK;
        reason = "a duplicate is a good frame received";
      end
      P_RXB_LEN_ERR: begin
        n_lo   = 0;
        n_hi   = 0;
        reason = "no message over five slots passes the far end's framing check";
      end
      P_AM_BAD, P_BIP_ERR: begin
        // End e receives direction 1 - e.
        if (am_lane[1-e] == null) begin
          known  = 0;
          n_lo   = 0;
          n_hi   = 0;
          reason = "no lane model base";
        end else if (plan.what[c] == P_AM_BAD) begin
          n_lo   = am_lane[1-e].am_bad_pred[plan.vc[c]] - am_base_bad[1-e][plan.vc[c]];
          n_hi   = n_lo;
          reason = "failed AM checks of the AM errors the lane model placed";
        end else begin
          n_lo   = am_lane[1-e].am_bip_pred[plan.vc[c]] - am_base_bip[1-e][plan.vc[c]];
          n_hi   = n_lo;
          reason = "BIP errors of the AM errors the lane model placed";
        end
      end
      default: begin
        known  = 0;
        n_lo   = 0;
        n_hi   = 0;
        reason = "no prediction given by the test";
      end
    endcase
    if (((plan.what[c] == P_SB_TX_PKT) || (plan.what[c] == P_SB_RX_PKT) ||
         (plan.what[c] == P_SB_CRC_ERR)) && ((sb_tx[0] == null) || (sb_rx[0] == null))) begin
      known  = 0;
      reason = "no sideband monitors";
    end
  endfunction
endclass
