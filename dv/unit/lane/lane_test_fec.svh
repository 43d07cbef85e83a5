// lane_test_fec: FEC negotiation in training (FEC page, FEC mode in the block; Lane format,
// control blocks). Every enabled lane at both ends; FEC_CTRL.REQ of each end is its lane_cfg_t
// fec_req, which gys_train latches at the link reset as the end's offer.
// * F_BOTH: both ends request FEC: after the link reset both offers, both far-end offers and
//   both modes are on at link up; every TS on the wire is TS1F or TS2F; with traffic that
//   leaves gaps the null idle flits on the wire are the line form (bytes 0 to 235 zero, bytes
//   236 to 255 typed in from the FEC page's example), received bit-exact at the far end.
// * F_ONE: A requests and B does not, then (a link reset of both ends) the reverse: both modes
//   off, each end's offer its own request and its far-end offer the other end's; TS of the
//   requesting end only are the FEC kind; null idle flits in the framer form.
// * F_HOLD: both request, link up in FEC mode. A's request is cleared without a link reset and
//   a lane A uses is failed by software: both ends retrain (the spare or a narrower width) and
//   come up again in FEC mode, A still offering (its TS stay TS1F/TS2F); B, whose far end
//   restarted with its offer kept, names the retrain FAR_TS1 (A's TS1 on its lanes in use,
//   interfaces page) and takes no link reset. A link reset of both
//   ends then takes A's cleared request: both modes off, A's offer off, B's far-end offer off.
//   A's request set again and another link reset: both modes on again.
// * F_ONE_RESET: both request, link up in FEC mode; then one end alone takes a link reset (its
//   link disabled for 300 cycles), which the other end sees as a retrain: B with its request
//   kept, B with it cleared, B with it set again, A with it cleared. After each, both ends up
//   in the same mode, the AND of the offers, with traffic. The FEC page: a far end that changed
//   its offer went through a link reset, which resets this end's link as well; so the other
//   end takes a link reset of its own after each change (retrain cause FAR_FEC, FEC page), and
//   none when the offer was kept (its cause is then anything but FAR_FEC).
// A monitor checks at every cycle of A, for both ends: the offer is the request seen in the
// last link reset; the mode never changes while the lanes are up, nor after a lanes up until
// the next link reset; at every lanes up the mode is the AND of both ends' offers and, from
// one cycle later, the far-end offer is the other end's offer (zero before the first lanes up
// after the block reset); two ends that are both up have the same mode. It counts the link
// resets the bench did not ask for (state 0 entered without the link disabled): none in
// F_BOTH, F_ONE and F_HOLD (a retrain keeps the link layer's state). Each shows the cause
// FAR_FEC from its first cycle, and the cause becomes FAR_FEC at no other time.
class lane_test_fec extends lane_test;

  typedef enum int {
    F_BOTH,
    F_ONE,
    F_HOLD,
    F_ONE_RESET
  } mode_e;

  // Link reset of both ends (link disabled): long enough for everything in flight to arrive.
  localparam int unsigned LR_CYCLES = 300;

  mode_e m;
  bit [MAXP-1:0] en;
  // Monitor state per end
  bit mon_on;
  bit lr_req[2];  // request seen in the end's last link reset
  bit up_since_lr[2];  // lanes up since the last link reset
  bit up_seen[2];  // lanes up since the block reset
  bit prev_up[2];
  bit prev_mode[2];
  bit exp_far[2];  // the far end's offer when the lanes last came up
  int unsigned up_cyc[2];  // cycles since the lanes came up
  int unsigned since_lr[2];  // cycles since the end left the link reset
  longint unsigned n_mode_up[2];  // lanes-up events with the mode checked
  bit prev_lr[2];  // the end was in link reset in the last cycle
  bit [3:0] prev_cause[2];  // retrain cause in the last cycle
  int unsigned n_lr_own[2];  // link resets entered with the link not disabled by the bench
  longint unsigned ts0[2][4];  // transmit TS counts at the phase start
  int unsigned rx0[2][2];  // received TS counts (FEC kind, plain) at that time

  function new(lane_env e, virtual lane_clk_if v, string n, mode_e mode);
    super.new(e, v, n);
    m = mode;
    mon_on = 0;
    for (int k = 0; k < 2; k++) begin
      lr_req[k] = 0;
      up_since_lr[k] = 0;
      up_seen[k] = 0;
      prev_up[k] = 0;
      prev_mode[k] = 0;
      exp_far[k] = 0;
      up_cyc[k] = 0;
      since_lr[k] = 0;
      n_mode_up[k] = 0;
      prev_lr[k] = 0;
      prev_cause[k] = RC_NONE;
      n_lr_own[k] = 0;
    end
  endfunction

  // The typed-in line form against the framer form: bytes 236 to 239 hold the CRC field of the
  // framer form (framer bytes 252 to 255, FEC page, Flit layout in FEC mode), all else of bytes
  // 0 to 235 is zero, and the two forms differ.
  function void check_constants();
    flit_t lf;
    flit_t ff;
    lf = fec_null_flit();
    ff = null_flit();
    for (int k = 0; k < 4; k++) begin
      if (lf[8*(FEC_CRC_BYTE+k)+:8] != ff[8*(252+k)+:8] || ff[8*(252+k)+:8] != NULL_CRC[8*k+:8])
      begin
        lane_log::fail($sformatf("bench constants: line-form CRC byte %0d", FEC_CRC_BYTE + k));
      end
    end
    if (lf[8*FEC_CRC_BYTE-1:0] != '0 || lf == ff) lane_log::fail("bench constants: line form");
  endfunction

  // One cycle of the monitor, for both ends.
  function void watch();
    end_out_t o;
    for (int e = 0; e < 2; e++) begin
      o = env.out[e];
      // Outputs are checked from a few cycles after the block reset (as in lane_env).
      if (!env.inp[e].rst_n || env.since_rst[e] < 4) begin
        up_seen[e] = 0;
        up_since_lr[e] = 0;
        prev_up[e] = o.lanes_up;
        prev_mode[e] = o.fec_mode;
        prev_lr[e] = (o.state == 4'd0);
        prev_cause[e] = o.retrain_cause;
        continue;
      end
      // A link reset the bench did not ask for: the FEC page's rule for a far end that changed
      // its offer, named FAR_FEC from its first cycle; FAR_FEC names nothing else.
      if (o.state == 4'd0 && !prev_lr[e] && !env.inp[e].link_disable) begin
        n_lr_own[e]++;
        lane_log::note($sformatf("end %0d: link reset of its own", e));
        if (o.retrain_cause != RC_FAR_FEC) begin
          lane_log::fail($sformatf(
                         "end %0d: link reset of its own with retrain cause %0d, expected FAR_FEC",
                         e,
                         o.retrain_cause
                         ));
        end
      end else if (o.retrain_cause == RC_FAR_FEC && prev_cause[e] != RC_FAR_FEC) begin
        lane_log::fail($sformatf("end %0d: retrain cause FAR_FEC without a link reset of its own", e
                       ));
      end
      prev_lr[e] = (o.state == 4'd0);
      prev_cause[e] = o.retrain_cause;
      if (o.state == 4'd0) begin
        lr_req[e] = env.inp[e].cfg.fec_req;
        up_since_lr[e] = 0;
        since_lr[e] = 0;
      end else if (since_lr[e] < 1000) begin
        since_lr[e]++;
      end
      if (since_lr[e] >= 4 && o.fec_offer != lr_req[e]) begin
        lane_log::fail(
            $sformatf(
            "end %0d: FEC offer %0d, request at the last link reset %0d", e, o.fec_offer, lr_req[e]
            ));
      end
      if (o.fec_mode != prev_mode[e]) begin
        if (o.lanes_up && prev_up[e]) begin
          lane_log::fail($sformatf(
                         "end %0d: FEC mode changed to %0d with the lanes up", e, o.fec_mode));
        end
        if (up_since_lr[e]) begin
          lane_log::fail(
              $sformatf(
              "end %0d: FEC mode changed to %0d after lanes up without a link reset", e, o.fec_mode
              ));
        end
      end
      if (o.lanes_up && !prev_up[e]) begin
        up_cyc[e] = 0;
        n_mode_up[e]++;
        exp_far[e] = lr_req[1-e];
        if (o.fec_mode != (lr_req[0] && lr_req[1])) begin
          lane_log::fail($sformatf(
                         "end %0d: lanes up with FEC mode %0d, offers A %0d B %0d",
                         e,
                         o.fec_mode,
                         lr_req[0],
                         lr_req[1]
                         ));
        end
      end else if (o.lanes_up && up_cyc[e] < 1000) begin
        up_cyc[e]++;
      end
      if (o.lanes_up) begin
        up_seen[e] = 1;
        up_since_lr[e] = 1;
      end
      if (!up_seen[e] && o.fec_far_offer) begin
        lane_log::fail($sformatf("end %0d: far-end offer set before the first lanes up", e));
      end
      if (o.lanes_up && up_cyc[e] >= 1 && o.fec_far_offer != exp_far[e]) begin
        lane_log::fail($sformatf(
                       "end %0d: far-end offer %0d, the far end offered %0d at lanes up",
                       e,
                       o.fec_far_offer,
                       exp_far[e]
                       ));
      end
      prev_up[e]   = o.lanes_up;
      prev_mode[e] = o.fec_mode;
    end
    if (env.out[0].lanes_up && env.out[1].lanes_up && env.out[0].fec_mode != env.out[1].fec_mode)
    begin
      lane_log::fail(
          $sformatf(
          "both ends up with FEC modes A %0d B %0d", env.out[0].fec_mode, env.out[1].fec_mode));
    end
  endfunction

  task monitor();
    while (mon_on) begin
      cycles(1);
      watch();
    end
  endtask

  // Requests of both ends, and the link's mode they give (the tap's null idle flit form).
  function void set_req(bit ra, bit rb);
    env.inp[0].cfg.fec_req = ra;
    env.inp[1].cfg.fec_req = rb;
  endfunction

  function void expect_mode(bit on);
    env.tap[0].fec_exp = on;
    env.tap[1].fec_exp = on;
  endfunction

  function void mark_ts();
    for (int e = 0; e < 2; e++) begin
      for (int i = 0; i < 4; i++) ts0[e][i] = env.tap[e].n_ts[i];
      rx0[e][0] = env.ts_fec_rx[e];
      rx0[e][1] = env.ts_plain_rx[e];
    end
  endfunction

  // Since mark_ts: every TS end e sent is of the kind of offer, both TS1 and TS2 were sent, and
  // the far end received TS of that kind only (its counts start at the same time).
  function void check_ts_kind(int e, bit offer, string what);
    longint unsigned n[4];
    for (int i = 0; i < 4; i++) n[i] = env.tap[e].n_ts[i] - ts0[e][i];
    lane_log::note(
        $sformatf(
        "%s: end %0d sent TS1 %0d TS2 %0d TS1F %0d TS2F %0d", what, e, n[0], n[1], n[2], n[3]));
    if (offer ? (n[0] != 0 || n[1] != 0 || n[2] == 0 || n[3] == 0) :
        (n[2] != 0 || n[3] != 0 || n[0] == 0 || n[1] == 0)) begin
      lane_log::fail($sformatf(
                     "%s: end %0d offers %0d, TS sent of the other kind or none", what, e, offer));
    end
  endfunction

  function void check_ts_rx(int e, bit offer, string what);
    int unsigned nf;
    int unsigned np;
    nf = env.ts_fec_rx[1-e] - rx0[1-e][0];
    np = env.ts_plain_rx[1-e] - rx0[1-e][1];
    if (offer ? (np != 0 || nf == 0) : (nf != 0 || np == 0)) begin
      lane_log::fail($sformatf(
                     "%s: end %0d got %0d TS of the FEC kind and %0d plain, far end offers %0d",
                     what,
                     1 - e,
                     nf,
                     np,
                     offer
                     ));
    end
  endfunction

  // Both ends up: outputs against the requests of the last link reset.
  function void check_outputs(bit ra, bit rb, string what);
    bit req[2];
    req[0] = ra;
    req[1] = rb;
    for (int e = 0; e < 2; e++) begin
      if (env.out[e].fec_offer != req[e] || env.out[e].fec_far_offer != req[1-e] ||
          env.out[e].fec_mode != (ra && rb)) begin
        lane_log::fail($sformatf(
                       "%s: end %0d offer %0d far-end offer %0d mode %0d, requests A %0d B %0d",
                       what,
                       e,
                       env.out[e].fec_offer,
                       env.out[e].fec_far_offer,
                       env.out[e].fec_mode,
                       ra,
                       rb
                       ));
      end
    end
  endfunction

  // Traffic with gaps both ways, strict scoreboards: null idle flits of the expected form go
  // on the wire (the tap fails any other form) and arrive bit-exact at the far end.
  task traffic_nulls(string what, int unsigned n);
    longint unsigned tn[2];
    longint unsigned rn[2];
    longint unsigned rd[2];
    lane_log::phase = what;
    for (int e = 0; e < 2; e++) begin
      tn[e] = env.tap[e].n_null;
      rn[e] = env.sb[1-e].n_null;
      rd[e] = env.sb[1-e].n_data;
      env.src[e].p_milli = 300;
    end
    traffic(lane_flit_src::SRC_RANDOM, n);
    for (int e = 0; e < 2; e++) begin
      if (env.tap[e].n_null == tn[e] || env.sb[1-e].n_null == rn[e] || env.sb[1-e].n_data == rd[e])
      begin
        lane_log::fail($sformatf(
                       "%s: end %0d sent %0d null flits, end %0d received %0d null and %0d data",
                       what,
                       e,
                       env.tap[e].n_null - tn[e],
                       1 - e,
                       env.sb[1-e].n_null - rn[e],
                       env.sb[1-e].n_data - rd[e]
                       ));
      end
    end
    lane_log::note($sformatf(
                   "%s: null idle flits sent A %0d B %0d",
                   what,
                   env.tap[0].n_null - tn[0],
                   env.tap[1].n_null - tn[1]
                   ));
  endtask

  // Link reset of both ends (link disabled) with the given requests, then training again. The
  // flits cut by the disable are dropped from the logs: the scoreboards start again.
  task link_reset_both(bit ra, bit rb, string what);
    lane_log::phase = what;
    env.src[0].mode = lane_flit_src::SRC_OFF;
    env.src[1].mode = lane_flit_src::SRC_OFF;
    cycles(100);
    set_req(ra, rb);
    env.inp[0].link_disable = 1;
    env.inp[1].link_disable = 1;
    cycles(LR_CYCLES);
    for (int e = 0; e < 2; e++) begin
      if (env.out[e].state != 4'd0 || env.out[e].link_rst_n || env.tap[e].in_data) begin
        lane_log::fail($sformatf("%s: end %0d not in link reset", what, e));
      end
      if (env.out[e].fec_mode)
        lane_log::fail($sformatf("%s: end %0d FEC mode in link reset", what, e));
      env.tap[e].log.delete();
      env.tap[e].log_t.delete();
      env.tap[e].log_in_t.delete();
      env.sb[e].synced = 0;
      env.sb[e].lossy  = 0;
    end
    env.expect_map(en);
    expect_mode(ra && rb);
    mark_ts();
    env.inp[0].link_disable = 0;
    env.inp[1].link_disable = 0;
    wait_up(up_timeout);
    check_trained(en);
    cycles(4);
    check_outputs(ra, rb, what);
    check_ts_kind(0, ra, what);
    check_ts_kind(1, rb, what);
    check_ts_rx(0, ra, what);
    check_ts_rx(1, rb, what);
  endtask

  // Link reset of end r alone (its link disabled) with its request set to req; the other end
  // keeps its request and sees a retrain. Both ends then come up on every lane with the same
  // mode, the AND of the offers, and carry traffic. The other end takes a link reset of its
  // own exactly when r's offer changed; with the offer kept it passes none.
  task link_reset_one(int r, bit req, string what);
    bit rq[2];
    bit changed;
    int unsigned lr0;
    int unsigned lr_r;
    lane_log::phase = what;
    env.src[0].mode = lane_flit_src::SRC_OFF;
    env.src[1].mode = lane_flit_src::SRC_OFF;
    cycles(100);
    rq[0]   = env.inp[0].cfg.fec_req;
    rq[1]   = env.inp[1].cfg.fec_req;
    changed = (req != lr_req[r]);
    rq[r]   = req;
    set_req(rq[0], rq[1]);
    lr0 = n_lr_own[1-r];
    lr_r = n_lr_own[r];
    env.inp[r].link_disable = 1;
    cycles(LR_CYCLES);
    if (env.out[r].state != 4'd0 || env.out[r].link_rst_n) begin
      lane_log::fail($sformatf("%s: end %0d not in link reset", what, r));
    end
    for (int e = 0; e < 2; e++) begin
      env.tap[e].log.delete();
      env.tap[e].log_t.delete();
      env.tap[e].log_in_t.delete();
      env.sb[e].synced = 0;
      env.sb[e].lossy  = 0;
    end
    env.expect_map(en);
    expect_mode(rq[0] && rq[1]);
    mark_ts();
    env.inp[r].link_disable = 0;
    wait_up(up_timeout);
    check_trained(en);
    cycles(4);
    check_outputs(rq[0], rq[1], what);
    for (int e = 0; e < 2; e++) begin
      check_ts_kind(e, rq[e], what);
      check_ts_rx(e, rq[e], what);
    end
    lane_log::note($sformatf(
                   "%s: end %0d offer changed %0d, end %0d took %0d link resets of its own",
                   what,
                   r,
                   changed,
                   1 - r,
                   n_lr_own[1-r] - lr0
                   ));
    if (changed && n_lr_own[1-r] == lr0) begin
      lane_log::fail($sformatf(
                     "%s: end %0d took no link reset after the far end's offer changed", what, 1 - r
                     ));
    end
    if (!changed && n_lr_own[1-r] != lr0) begin
      lane_log::fail($sformatf(
                     "%s: end %0d took a link reset with the far end's offer kept", what, 1 - r));
    end
    lane_log::note($sformatf(
                   "%s: end %0d retrain cause %0d", what, 1 - r, env.out[1-r].retrain_cause));
    if (!changed && env.out[1-r].retrain_cause == RC_FAR_FEC) begin
      lane_log::fail($sformatf(
                     "%s: end %0d names FAR_FEC with the far end's offer kept", what, 1 - r));
    end
    if (n_lr_own[r] != lr_r) begin
      lane_log::fail($sformatf("%s: end %0d took a link reset of its own", what, r));
    end
    traffic_nulls({what, ": traffic"}, 1000);
  endtask

  // Block reset of both ends with the given requests, then link up.
  task start_up(bit ra, bit rb);
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    set_req(ra, rb);
    expect_mode(ra && rb);
    reset_ends();
    mark_ts();
    wait_up(up_timeout);
    check_trained(en);
    cycles(4);
    check_outputs(ra, rb, "first link up");
    check_ts_kind(0, ra, "first link up");
    check_ts_kind(1, rb, "first link up");
    check_ts_rx(0, ra, "first link up");
    check_ts_rx(1, rb, "first link up");
  endtask

  // A used lane of A failed by software: both ends retrain without a link reset.
  task retrain_force();
    int unsigned p;
    int unsigned n0;
    int unsigned c;
    p = env.tap[0].em[lane_log::rnd(env.tap[0].width)];
    lane_log::phase = "forced lane failure";
    lane_log::note($sformatf("software fails used lane %0d at A", p));
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    n0 = env.cnt[0].retrain;
    env.inp[0].force_fail[p] = 1;
    c = 0;
    while (env.cnt[0].retrain == n0) begin
      cycles(1);
      c++;
      if (c > 8) lane_log::fail("no retrain after a software failure of a used lane");
    end
    follow_map(en & ~(MAXP'(1) << p));
    wait_up(up_timeout);
    check_trained(en & ~(MAXP'(1) << p));
    if (env.cnt[0].lane_fail == 0) lane_log::fail("A did not fail the lane");
  endtask

  virtual task run();
    check_constants();
    mon_on = 1;
    fork
      monitor();
    join_none
    case (m)
      F_BOTH: begin
        start_up(1, 1);
        traffic_nulls("traffic in FEC mode", 3000);
      end
      F_ONE: begin
        start_up(1, 0);
        traffic_nulls("traffic, only A offers", 2000);
        link_reset_both(0, 1, "link reset, only B offers");
        traffic_nulls("traffic, only B offers", 2000);
      end
      F_HOLD: begin
        start_up(1, 1);
        traffic_nulls("traffic in FEC mode", 1500);
        // Cleared without a link reset: not latched, A still offers in the retrain.
        set_req(0, 1);
        mark_ts();
        env.src[0].mode = lane_flit_src::SRC_RANDOM;
        env.src[1].mode = lane_flit_src::SRC_RANDOM;
        retrain_force();
        cycles(4);
        check_outputs(1, 1, "after the retrain");
        // A restarted with its offer kept: B names A's TS1, not an offer change.
        if (env.out[1].retrain_cause != RC_FAR_TS1) begin
          lane_log::fail(
              $sformatf(
              "after the retrain: B retrain cause %0d, expected FAR_TS1", env.out[1].retrain_cause
              ));
        end
        check_ts_kind(0, 1, "retrain");
        check_ts_kind(1, 1, "retrain");
        check_ts_rx(0, 1, "retrain");
        check_ts_rx(1, 1, "retrain");
        traffic_nulls("traffic after the retrain", 1500);
        link_reset_both(0, 1, "link reset, A's request cleared");
        traffic_nulls("traffic, only B offers", 1500);
        link_reset_both(1, 1, "link reset, A's request set again");
        traffic_nulls("traffic in FEC mode again", 1500);
      end
      F_ONE_RESET: begin
        start_up(1, 1);
        traffic_nulls("traffic in FEC mode", 1000);
        link_reset_one(1, 1, "link reset of B only, request kept");
        link_reset_one(1, 0, "link reset of B only, request cleared");
        link_reset_one(1, 1, "link reset of B only, request set again");
        link_reset_one(0, 0, "link reset of A only, request cleared");
      end
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    mon_on = 0;
    cycles(2);
    for (int e = 0; e < 2; e++) begin
      if (m != F_ONE_RESET && n_lr_own[e] != 0) begin
        lane_log::fail($sformatf("end %0d: %0d link resets of its own", e, n_lr_own[e]));
      end
      if (n_mode_up[e] == 0) lane_log::fail($sformatf("end %0d: no lanes up checked", e));
      lane_log::note($sformatf("end %0d: FEC mode checked at %0d lanes up", e, n_mode_up[e]));
    end
    pass();
  endtask

endclass
