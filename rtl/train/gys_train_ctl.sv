// gys_train_ctl: lane repair reports, lane returns and lane-state generations (lane clock).
//
// Function:   Fail reports: each lane newly failed for a reason other than FAR_REQ is queued;
//             one report at a time (at most every second cycle, lowest lane first, with this
//             end's generation) names the far end's transmit lane on that wire, once no lane
//             has failed for LOST_HOLD cycles; a lost link drops them. Lane return: while up, a
//             lane failed for a fault of its own receive wire (below the widest width), or
//             waiting on a far end that waits too (wait LIDLE; any width), with signal detect
//             and lock counts its stable cycles, at a rate halved per return since the last
//             clear or link reset; the first count at RETURN_CYCLES pulses o_return_now,
//             o_return_set names those at half, taken in at any retrain from the up state.
//             Generations: this end's (o_lsg: clears, link resets, enabled-set changes, lanes
//             leaving the failed set; one step at most between two TS or reports sent), the
//             far end's from its TS. Far-end return (o_far_back): a failed lane (not by
//             software) with FAR_TS1_CNT TS1 (either polarity) of a far-end generation other
//             than at its failure, outside link reset. o_far_fail_ok: request of its generation.
// Latency:    a report leaves LOST_HOLD + 1 cycles after the last failure; o_return_now is
//             registered; o_far_back and o_far_fail_ok are combinational from registers.
// Handshakes: a report is selected only with i_report_ready high and none in flight;
//             o_fail_report_valid and o_return_now are pulses.
module gys_train_ctl #(
    parameter int unsigned NUM_LANES = 8
) (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,
    // Lane sets and state from gys_train
    input logic [NUM_LANES:0] i_en_mask,
    input logic [NUM_LANES:0] i_failed,
    input gys_pkg::lane_fail_e [NUM_LANES:0] i_reason,
    input logic [NUM_LANES:0] i_far_wait,  // the far end sends wait LIDLE on the lane
    input logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] i_far_phy,
    input logic [NUM_LANES:0] i_sig_det,
    input logic [NUM_LANES:0] i_rx_locked,
    input logic [NUM_LANES:0] i_ts1_any,  // TS1 of either polarity received (tracker pulse)
    input logic [NUM_LANES:0] i_ts,  // good TS of either type received (tracker pulse)
    input gys_pkg::lsg_t [NUM_LANES:0] i_ts_lsg,  // generation of the last TS of the lane
    input logic i_up,
    input logic i_clear,
    input logic i_sw_clear,  // software clear of the failed set (pulse)
    input logic i_link_reset,  // the state machine is in link reset (failed set cleared)
    input logic i_en_change,  // the enabled lanes changed outside link reset
    input logic i_ts_tx,  // some lane is in a TS mode: its TS block carries o_lsg
    input gys_pkg::width_e i_tx_width,
    input gys_pkg::width_e i_rx_width,
    input logic [NUM_LANES:0] i_returned,
    // The fail report crossing has room for a report (the sideband FIFO is not full)
    input logic i_report_ready,
    // Return to full width, to the state machine
    output logic o_return_now,
    output logic [NUM_LANES:0] o_return_set,
    // Far-end return, to the state machine: failed lanes that the far end trains again
    output logic [NUM_LANES:0] o_far_back,
    // Repair request from the far end: its generation against the one seen in its TS
    input logic i_far_fail_valid,
    input gys_pkg::lsg_t i_far_fail_lsg,
    output logic o_far_fail_ok,
    // This end's lane-state generation, sent in every TS
    output gys_pkg::lsg_t o_lsg,
    // Fail reports for the sideband
    output logic o_fail_report_valid,
    output logic [gys_pkg::LANE_ID_W-1:0] o_fail_report_lane,
    output gys_pkg::lsg_t o_fail_report_lsg
);

  import gys_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  // Lane cycles a returning lane must stay locked with signal detect (about 10 us).
  localparam int unsigned RETURN_CYCLES = 4096;
  localparam int unsigned RET_W = $clog2(RETURN_CYCLES + 1);
  // Returns of a lane by its own count after which its count runs at 1/2^LVL_MAX of the rate.
  localparam int unsigned LVL_MAX = 3;
  localparam int unsigned LVL_W = $clog2(LVL_MAX + 1);
  localparam int unsigned CNT_W = $clog2(NUM_PHY + 1);
  // Good TS1 on a failed lane, while up or draining, that take it back (the tracker's
  // readiness count).
  localparam int unsigned FAR_TS1_CNT = 4;
  localparam int unsigned FTS_W = $clog2(FAR_TS1_CNT + 1);
  // Lane cycles without a new failure before a report leaves: lanes that lose lock together
  // (a far-end reset or loopback) fail within the lane skew and the lock-loss window of the
  // PCS, about 16 to 30 cycles apart at most.
  localparam int unsigned LOST_HOLD = 64;
  localparam int unsigned LH_W = $clog2(LOST_HOLD + 1);
  // Cycles in a TS mode after which a TS block with the current generation has left: a SKIP
  // takes the place of a TS in one block time, never in two in a row.
  localparam int unsigned PUB_CYCLES = 2;
  localparam int unsigned PUB_W = $clog2(PUB_CYCLES + 1);

  typedef logic [LANE_ID_W-1:0] lane_id_t;

  // ---------------------------------------------------------------------------------------
  // Widest width of the enabled lanes (configuration, static while the link runs)
  // ---------------------------------------------------------------------------------------
  logic   [CNT_W-1:0] n_en;
  width_e             full_w;

  always_comb begin : c_full
    n_en = '0;
    for (int p = 0; p < NUM_PHY; p++) begin
      n_en += CNT_W'(i_en_mask[p]);
    end
    // Compared at 32 bits: at a narrow configuration CNT_W cannot hold 4 or 8.
    if ((32'(n_en) >= 32'd8) && (NUM_LANES >= 8)) begin
      full_w = WIDTH_X8;
    end else if ((32'(n_en) >= 32'd4) && (NUM_LANES >= 4)) begin
      full_w = WIDTH_X4;
    end else if (n_en >= CNT_W'(2)) begin
      full_w = WIDTH_X2;
    end else begin
      full_w = WIDTH_X1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane return. Each end sees only its own receive wire: block lock on a failed lane is
  // evidence that the wire from the far end works again only when that wire was what failed
  // the lane here (lock, signal, BIP, alignment, numbering). Such a lane is counted while the
  // link is up at reduced width: at full width (the spare in its place) it stays failed, as a
  // lane that has shown a fault, until its width is needed or software clears it. A lane
  // failed because the far end stopped training it (not trained here, or its request) keeps
  // lock on the far end's lane-off blocks whatever the state of the other direction, so it is
  // not counted: it comes back when the far end trains it again (far-end return, below).
  // Unless the far end waits on this end too: it then sends wait LIDLE on the lane (failed
  // there as not trained or by this end's request), neither end has seen a fault of its own
  // wire and neither would ever train the lane again, and the lane is counted here as well, at
  // any width (at full width both ends would otherwise hold a clean lane failed for good);
  // both ends count it from about the same time. Per counted lane, the cycles with signal
  // detect and lock while the link is up; the first lane at RETURN_CYCLES asks for the
  // retrain, and every lane at half of that or more is taken in at any retrain from the up
  // state (both directions of a lane broken and healed together: the far end's count of its
  // own wire is then past half when this end's retrain reaches it). Hold-off: each return by
  // this rule since the last clear or link reset halves the rate of the lane's count (up to
  // LVL_MAX times), so a lane that keeps failing costs ever fewer retrains and still returns
  // once it stays good.
  // ---------------------------------------------------------------------------------------
  typedef logic [RET_W-1:0] ret_cnt_t;
  typedef logic [LVL_W-1:0] lvl_t;

  logic                   reduced;
  logic     [NUM_PHY-1:0] own_rx;  // failed for a fault of this end's receive wire
  logic     [NUM_PHY-1:0] both_wait;  // failed waiting on a far end that waits on this end
  logic     [NUM_PHY-1:0] cand;
  logic     [NUM_PHY-1:0] adv;  // the lane's count may advance this cycle
  lvl_t     [NUM_PHY-1:0] lvl_r;  // returns by this rule since the last link reset or clear
  lvl_t     [NUM_PHY-1:0] lvl_nxt;
  logic     [LVL_MAX-1:0] pre_r;  // free-running prescaler of the slowed counts
  ret_cnt_t [NUM_PHY-1:0] stab_r;
  ret_cnt_t [NUM_PHY-1:0] stab_nxt;
  logic     [NUM_PHY-1:0] ripe;  // counts that reach RETURN_CYCLES this cycle
  logic     [NUM_PHY-1:0] half;  // counts at RETURN_CYCLES / 2 or more
  logic                   now_r;

  assign reduced = (i_tx_width < full_w) || (i_rx_width < full_w);
  // A lane failed by software stays failed until software clears it; one failed by the far
  // end's request or not trained here waits for the far end (far-end return), unless the far
  // end waits as well.
  always_comb begin : c_cand
    for (int p = 0; p < NUM_PHY; p++) begin
      own_rx[p] = !(i_reason[p] inside {LANE_FAIL_NONE, LANE_FAIL_NO_TRAIN, LANE_FAIL_SW_FORCE,
                                       LANE_FAIL_FAR_REQ});
      both_wait[p] = fail_waits_far(i_reason[p]) && i_far_wait[p];
      cand[p] = i_failed[p] && i_en_mask[p] && i_sig_det[p] && i_rx_locked[p]
             && ((own_rx[p] && reduced) || both_wait[p]) && i_up;
    end
  end

  always_comb begin : c_adv
    for (int p = 0; p < NUM_PHY; p++) begin
      adv[p] = (pre_r & LVL_MAX'((32'd1 << lvl_r[p]) - 32'd1)) == '0;
    end
  end

  always_comb begin : c_stab
    for (int p = 0; p < NUM_PHY; p++) begin
      if (!cand[p]) begin
        stab_nxt[p] = '0;
      end else if (adv[p] && (stab_r[p] != ret_cnt_t'(RETURN_CYCLES))) begin
        stab_nxt[p] = stab_r[p] + ret_cnt_t'(1);
      end else begin
        stab_nxt[p] = stab_r[p];
      end
      ripe[p] = cand[p] && adv[p] && (stab_r[p] == ret_cnt_t'(RETURN_CYCLES - 1));
      half[p] = cand[p] && (stab_r[p] >= ret_cnt_t'(RETURN_CYCLES / 2));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane-state generation. This end's steps at the events after which it trains lanes it had
  // failed or had not trained: a software clear, a link reset (its first cycle), a change of
  // the enabled lanes outside link reset, and every lane leaving the failed set otherwise (a
  // return to full width or a far-end return). So a repair request this end
  // made before it took a lane back, by whatever rule, is stale at the far end once this end's
  // TS since then have arrived there, a request made before the far end's own clear included
  // (this end takes the lane back on the far end's TS1 of the clear). It steps only once its
  // current value has left in a TS block (PUB_CYCLES in a TS mode) or in a report: a value
  // that never left cannot be held by the far end, so later events merge into that step and
  // however many events fall between two TS or reports sent, the generation moves by one.
  // The far end's is the one of its last good TS on any lane; it is unknown after the block
  // reset until a TS arrives.
  // ---------------------------------------------------------------------------------------
  logic               lrst_d_r;
  lsg_t               lsg_r;
  lsg_t               lsg_nxt;
  logic               lsg_ev;  // an event that makes the far end's record of lsg_r stale
  logic               lsg_step;
  logic [  PUB_W-1:0] pub_cnt_r;  // TS-mode cycles since the last step, saturating
  logic [  PUB_W-1:0] pub_cnt_nxt;
  logic               pub_rep_r;  // a report has left since the last step
  logic               pub_rep_nxt;
  logic               pub_now;  // the current generation has left
  lsg_t               far_lsg_r;
  lsg_t               far_lsg_nxt;
  logic               far_lsg_v_r;
  logic               far_lsg_v_nxt;
  logic [NUM_PHY-1:0] far_back;
  logic [NUM_PHY-1:0] sel;

  assign lsg_ev = i_sw_clear || (i_link_reset && !lrst_d_r) || i_en_change || (i_returned != '0);

  // The TS block of this cycle and a report selected in this cycle carry lsg_r as well.
  always_comb begin : c_pub
    pub_now = pub_rep_r || (sel != '0) || (pub_cnt_r == PUB_W'(PUB_CYCLES))
           || (i_ts_tx && (pub_cnt_r == PUB_W'(PUB_CYCLES - 1)));
    lsg_step = lsg_ev && pub_now;
    pub_cnt_nxt = pub_cnt_r;
    pub_rep_nxt = pub_rep_r || (sel != '0);
    if (lsg_step) begin
      pub_cnt_nxt = '0;
      pub_rep_nxt = 1'b0;
    end else if (i_ts_tx && (pub_cnt_r != PUB_W'(PUB_CYCLES))) begin
      pub_cnt_nxt = pub_cnt_r + PUB_W'(1);
    end
  end

  always_comb begin : c_lsg
    lsg_nxt = lsg_r;
    if (lsg_step) begin
      lsg_nxt = lsg_r + lsg_t'(1);
    end
  end

  always_comb begin : c_far_lsg
    far_lsg_nxt   = far_lsg_r;
    far_lsg_v_nxt = far_lsg_v_r;
    for (int p = NUM_PHY - 1; p >= 0; p--) begin
      if (i_ts[p] && i_en_mask[p]) begin
        far_lsg_nxt   = i_ts_lsg[p];
        far_lsg_v_nxt = 1'b1;
      end
    end
  end

  // A repair request made before the far end's last clear, link reset or return of a lane
  // names a lane that the far end has since trained again (its TS show the newer generation),
  // or that it failed before a clear here and has since taken back: it is
  // ignored. So is any request before this end has seen the far end's TS since its own block
  // reset: the in-band training repairs then.
  assign o_far_fail_ok = i_far_fail_valid && far_lsg_v_r && (i_far_fail_lsg == far_lsg_r);

  // ---------------------------------------------------------------------------------------
  // Far-end return. The far end sends TS on a wire only while it trains that lane, and lane-off
  // blocks once it has failed it; TS1 on a lane failed here that carry a far-end generation
  // other than the one seen when the lane failed come from a far end that has cleared its
  // failed lanes since (software clear, link reset, return) and trains them again. Nothing but
  // the generation holds a far-end return back: one return per change at the far end, however
  // often that end clears or returns the lane, and whatever this end's own returns. TS1 that
  // answer this end's own retrain carry the old generation, so a lane this end has failed
  // itself is never taken back by them, whatever this end's state. The rule holds in every
  // state but link reset: a far-end clear that meets a retrain this end started by itself
  // (its TS1 arriving in this end's drain, hold or join) still returns the lane, which then
  // trains in that attempt (the state machine restarts the attempt when the lane sets are
  // already settled). The tracker's readiness is not used: it is only cleared at the attempt
  // start, so it can date from the attempt in which the lane failed. TS1 of either polarity
  // count: this end need not know the polarity of a failed lane's wire (a lane it has never
  // trained, on an inverted wire), and learns it only when the lane trains.
  // ---------------------------------------------------------------------------------------
  typedef logic [FTS_W-1:0] fts_cnt_t;

  logic     [NUM_PHY-1:0] failed_d_r;

  logic     [NUM_PHY-1:0] fb_cand;
  fts_cnt_t [NUM_PHY-1:0] fts_cnt_r;
  fts_cnt_t [NUM_PHY-1:0] fts_cnt_nxt;
  lsg_t     [NUM_PHY-1:0] fail_lsg_r;  // the far end's generation when the lane failed
  logic     [NUM_PHY-1:0] fail_rise;

  always_comb begin : c_fb_cand
    for (int p = 0; p < NUM_PHY; p++) begin
      fb_cand[p] = i_failed[p] && i_en_mask[p] && i_sig_det[p] && i_rx_locked[p]
                && (i_reason[p] != LANE_FAIL_SW_FORCE) && !i_link_reset;
      fail_rise[p] = i_failed[p] && !failed_d_r[p];
    end
  end

  always_comb begin : c_fts_cnt
    for (int p = 0; p < NUM_PHY; p++) begin
      if (!fb_cand[p] || fail_rise[p]) begin
        fts_cnt_nxt[p] = '0;
      end else if (i_ts1_any[p] && (i_ts_lsg[p] != fail_lsg_r[p])
                   && (fts_cnt_r[p] != fts_cnt_t'(FAR_TS1_CNT))) begin
        fts_cnt_nxt[p] = fts_cnt_r[p] + fts_cnt_t'(1);
      end else begin
        fts_cnt_nxt[p] = fts_cnt_r[p];
      end
      far_back[p] = fb_cand[p] && !fail_rise[p] && (fts_cnt_r[p] == fts_cnt_t'(FAR_TS1_CNT));
    end
  end

  // Hold-off level: a return by this end's count (a lane leaving the failed set other than by
  // a far-end return) raises it; a clear or link reset here clears it.
  always_comb begin : c_lvl
    for (int p = 0; p < NUM_PHY; p++) begin
      lvl_nxt[p] = lvl_r[p];
      if (i_clear) begin
        lvl_nxt[p] = '0;
      end else if (i_returned[p] && !far_back[p] && (lvl_r[p] != lvl_t'(LVL_MAX))) begin
        lvl_nxt[p] = lvl_r[p] + lvl_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fail reports
  // ---------------------------------------------------------------------------------------
  logic     [NUM_PHY-1:0] new_fail;
  logic     [NUM_PHY-1:0] pend_r;
  logic     [NUM_PHY-1:0] pend_nxt;
  lane_id_t [NUM_PHY-1:0] last_far_r;
  lane_id_t               rep_lane;
  logic                   rep_valid_r;
  lane_id_t               rep_lane_r;
  lsg_t                   rep_lsg_r;

  always_comb begin : c_new_fail
    for (int p = 0; p < NUM_PHY; p++) begin
      new_fail[p] = i_failed[p] && !failed_d_r[p] && (i_reason[p] != LANE_FAIL_FAR_REQ);
    end
  end

  // A lost link is not a lane repair: when every enabled lane has lost block lock (the far
  // end's block reset, its near-end loopback, the wires gone) the link, not a lane, failed,
  // and a report would make the far end fail lanes that both ends train again once it is
  // back. So reports wait until no lane has newly failed for LOST_HOLD cycles, and the pending
  // set is dropped while no enabled lane has lock (as at a link reset, which follows).
  logic [LH_W-1:0] quiet_r;
  logic [LH_W-1:0] quiet_nxt;
  logic            lost;

  assign lost = (i_rx_locked & i_en_mask) == '0;

  always_comb begin : c_quiet
    quiet_nxt = quiet_r;
    if (new_fail != '0) begin
      quiet_nxt = '0;
    end else if (quiet_r != LH_W'(LOST_HOLD)) begin
      quiet_nxt = quiet_r + LH_W'(1);
    end
  end

  // Lowest pending lane first. A report leaves only when the crossing has room and no report
  // is on its way to it: the report register writes one cycle after the select, and only a
  // write can take the room seen at the select (a read only frees room). Lanes failing
  // together wait in pend_r, so no report is lost however many lanes fail at once.
  logic rep_ok;

  assign rep_ok = i_report_ready && !rep_valid_r && (quiet_r == LH_W'(LOST_HOLD)) && !lost;

  always_comb begin : c_sel
    sel      = '0;
    rep_lane = '0;
    for (int p = NUM_PHY - 1; p >= 0; p--) begin
      if (pend_r[p] && rep_ok) begin
        sel      = NUM_PHY'(1) << p;
        rep_lane = (32'(last_far_r[p]) <= NUM_LANES) ? last_far_r[p] : lane_id_t'(p);
      end
    end
    // A lane that left the failed set before its report (a far-end return, a return to full
    // width) is no longer reported.
    pend_nxt = ((pend_r & ~sel) | new_fail) & i_failed;
    // A link reset clears the failed set: a report still pending names a lane that is no
    // longer failed and would make the far end fail a lane both ends train again, so it is
    // dropped. A report already selected still leaves (it is in the report register).
    if (i_link_reset || lost) begin
      pend_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvl_r       <= '0;
      pre_r       <= '0;
      stab_r      <= '0;
      fts_cnt_r   <= '0;
      now_r       <= 1'b0;
      failed_d_r  <= '0;
      pend_r      <= '0;
      last_far_r  <= {NUM_PHY{LANE_UNUSED}};
      rep_valid_r <= 1'b0;
      rep_lane_r  <= '0;
      rep_lsg_r   <= '0;
      quiet_r     <= '0;
      lrst_d_r    <= 1'b1;
      lsg_r       <= '0;
      pub_cnt_r   <= '0;
      pub_rep_r   <= 1'b0;
      far_lsg_r   <= '0;
      far_lsg_v_r <= 1'b0;
      fail_lsg_r  <= '0;
    end else begin
      lvl_r       <= lvl_nxt;
      pre_r       <= pre_r + LVL_MAX'(1);
      stab_r      <= stab_nxt;
      fts_cnt_r   <= fts_cnt_nxt;
      now_r       <= ripe != '0;
      failed_d_r  <= i_failed;
      pend_r      <= pend_nxt;
      rep_valid_r <= sel != '0;
      rep_lane_r  <= rep_lane;
      // The report carries this end's generation: a clear, link reset or return since the
      // failure has dropped the report (the lane is no longer failed).
      rep_lsg_r   <= lsg_r;
      quiet_r     <= quiet_nxt;
      lrst_d_r    <= i_link_reset;
      lsg_r       <= lsg_nxt;
      pub_cnt_r   <= pub_cnt_nxt;
      pub_rep_r   <= pub_rep_nxt;
      far_lsg_r   <= far_lsg_nxt;
      far_lsg_v_r <= far_lsg_v_nxt;
      for (int p = 0; p < NUM_PHY; p++) begin
        if (fail_rise[p]) begin
          fail_lsg_r[p] <= far_lsg_r;
        end
      end
      for (int p = 0; p < NUM_PHY; p++) begin
        if (32'(i_far_phy[p]) <= NUM_LANES) begin
          last_far_r[p] <= i_far_phy[p];
        end
      end
    end
  end

  assign o_return_now = now_r;
  assign o_return_set = half;
  assign o_far_back = far_back;
  assign o_fail_report_valid = rep_valid_r;
  assign o_fail_report_lane = rep_lane_r;
  assign o_fail_report_lsg = rep_lsg_r;
  assign o_lsg = lsg_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One report per cycle, for a lane that exists.
  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel))
  else $error("gys_train_ctl: report select not one-hot");
  a_report_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fail_report_valid |-> (32'(o_fail_report_lane) <= NUM_LANES))
  else $error("gys_train_ctl: report names a lane out of range");
  // A return names failed enabled lanes only, failed for a fault of this end's receive wire
  // or waiting on a far end that waits as well; a retrain request always has a lane to take in.
  a_return_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (half & ~(i_failed & i_en_mask & (own_rx | both_wait))) == '0)
  else $error("gys_train_ctl: return of a lane that is not failed here for a counted reason");
  a_return_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ripe != '0) |-> (half != '0))
  else $error("gys_train_ctl: retrain asked for without a lane to return");
  // A far-end return names failed enabled lanes not failed by software, never in link
  // reset, and the count stays in range.
  a_far_back_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (far_back & ~(i_failed & i_en_mask)) == '0)
  else $error("gys_train_ctl: far-end return of a lane that is not failed");
  a_far_back_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (far_back != '0) |-> !i_link_reset)
  else $error("gys_train_ctl: far-end return in link reset");
  // A report leaves only for a lane still failed when it was selected; a far-end request is
  // taken only with a known far-end generation.
  a_far_fail_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_far_fail_ok |-> far_lsg_v_r)
  else $error("gys_train_ctl: far-end request taken before any far-end TS");
  // The generation moves by one at most, only at an event, and only after its value has
  // left in a TS block or a report.
  a_lsg_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lsg_nxt != lsg_r) |-> (lsg_ev && (lsg_nxt == lsg_r + lsg_t'(1))))
  else $error("gys_train_ctl: generation moved without an event");
  a_lsg_pub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lsg_nxt != lsg_r) |-> (pub_rep_r || (sel != '0) || (pub_cnt_r + PUB_W'(i_ts_tx)
      >= PUB_W'(PUB_CYCLES))))
  else $error("gys_train_ctl: generation stepped before its value left");
  a_pub_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pub_cnt_r <= PUB_W'(PUB_CYCLES))
  else $error("gys_train_ctl: TS-mode count out of range");
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_fb_chk
    a_far_back_sw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        far_back[p] |-> (i_reason[p] != LANE_FAIL_SW_FORCE))
    else $error("gys_train_ctl: far-end return of a lane failed by software");
    a_fts_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fts_cnt_r[p] <= fts_cnt_t'(FAR_TS1_CNT))
    else $error("gys_train_ctl: far-end TS1 count out of range");
  end
`endif

endmodule
