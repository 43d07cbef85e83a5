// gys_train_ctl: lane repair reports and lane returns for gys_train (lane clock).
//
// Function:   Fail reports: each lane newly failed for a reason seen at this end's receiver
//             (any but LANE_FAIL_FAR_REQ) is queued; one report at a time goes out while
//             i_report_ready (at most every second cycle), lowest physical lane first, naming
//             the far end's transmit lane on that wire (the last TS phy_lane seen on it since
//             the block reset, else this end's number). Return to width: while up below the
//             widest width of the enabled lanes, each failed enabled lane (not failed by
//             software) with signal detect and lock counts its stable cycles; the first at
//             RETURN_CYCLES pulses o_return_now (a retrain), o_return_set names the lanes at
//             half of that, taken in at any retrain from the up state. Far-end return: a
//             failed lane (not by software) that receives FAR_TS1_CNT good TS1 while this end
//             is up or draining leaves the failed set (o_far_back). A lane returns once, by
//             either rule, until the next link reset or software clear (hold-off).
// Latency:    a report leaves one cycle after the lane is queued (with i_report_ready high);
//             o_return_now is registered; o_far_back is combinational from registers.
// Handshakes: i_report_ready is the room of the crossing that takes o_fail_report_*: a report
//             is selected only with it high and none in flight, so o_fail_report_valid is only
//             high when that room is still there. o_fail_report_valid and o_return_now are
//             single-cycle pulses.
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
    input logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] i_far_phy,
    input logic [NUM_LANES:0] i_sig_det,
    input logic [NUM_LANES:0] i_rx_locked,
    input logic [NUM_LANES:0] i_ts1,  // good TS1 received (tracker pulse)
    input logic i_up,
    input logic i_up_drain,  // the state machine is up or draining
    input logic i_clear,
    input logic i_link_reset,  // the state machine is in link reset (failed set cleared)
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
    // Fail reports for the sideband
    output logic o_fail_report_valid,
    output logic [gys_pkg::LANE_ID_W-1:0] o_fail_report_lane
);

  import gys_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  // Lane cycles a returning lane must stay locked with signal detect (about 10 us).
  localparam int unsigned RETURN_CYCLES = 4096;
  localparam int unsigned RET_W = $clog2(RETURN_CYCLES + 1);
  localparam int unsigned CNT_W = $clog2(NUM_PHY + 1);
  // Good TS1 on a failed lane, while up or draining, that take it back (the tracker's
  // readiness count).
  localparam int unsigned FAR_TS1_CNT = 4;
  localparam int unsigned FTS_W = $clog2(FAR_TS1_CNT + 1);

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
  // Return to full width. Per failed lane, a count of the cycles it has had signal detect and
  // block lock while the link is up at reduced width. The first lane to reach RETURN_CYCLES
  // asks for the retrain; every lane at half of that or more is taken in at any retrain from
  // the up state. So the far end, whose count of the same lane started about when this end's
  // did, takes it in too when this end's retrain reaches it as far-end TS1 (two ends that
  // returned a lane only on their own count would each retrain with the lane while the other
  // still has it failed).
  // ---------------------------------------------------------------------------------------
  typedef logic [RET_W-1:0] ret_cnt_t;

  logic                   reduced;
  logic     [NUM_PHY-1:0] cand;
  logic     [NUM_PHY-1:0] once_r;  // lanes returned since the last link reset or clear
  logic     [NUM_PHY-1:0] once_nxt;
  ret_cnt_t [NUM_PHY-1:0] stab_r;
  ret_cnt_t [NUM_PHY-1:0] stab_nxt;
  logic     [NUM_PHY-1:0] ripe;  // counts that reach RETURN_CYCLES this cycle
  logic     [NUM_PHY-1:0] half;  // counts at RETURN_CYCLES / 2 or more
  logic                   now_r;

  assign reduced = (i_tx_width < full_w) || (i_rx_width < full_w);
  // A lane failed by software stays failed until software clears it.
  always_comb begin : c_cand
    for (int p = 0; p < NUM_PHY; p++) begin
      cand[p] = i_failed[p] && i_en_mask[p] && i_sig_det[p] && i_rx_locked[p] && !once_r[p]
             && (i_reason[p] != LANE_FAIL_SW_FORCE) && i_up && reduced;
    end
  end

  always_comb begin : c_stab
    for (int p = 0; p < NUM_PHY; p++) begin
      if (!cand[p]) begin
        stab_nxt[p] = '0;
      end else if (stab_r[p] != ret_cnt_t'(RETURN_CYCLES)) begin
        stab_nxt[p] = stab_r[p] + ret_cnt_t'(1);
      end else begin
        stab_nxt[p] = stab_r[p];
      end
      ripe[p] = cand[p] && (stab_r[p] == ret_cnt_t'(RETURN_CYCLES - 1));
      half[p] = cand[p] && (stab_r[p] >= ret_cnt_t'(RETURN_CYCLES / 2));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Far-end return. The far end sends TS on a wire only while it trains that lane, and lane-off
  // blocks once it has failed it; good TS1 on a lane failed here while this end is up or
  // draining therefore come from a far end that has cleared the lane (software clear, link
  // reset, return) and retrains. Ordering hazard: TS1 that answer this end's own retrain
  // leave the far end after its drain and arrive after this end's drain (two one-way
  // latencies plus 65 cycles), so a lane this end has just failed is never taken back by them;
  // the far end's own retrain reaches this end while it is still up, and the lane, back
  // before this end's hold starts, then trains from the attempt start like every other lane.
  // The tracker's readiness is not used: it is only cleared at the attempt start, so in the
  // up state it can date from the attempt in which the lane failed.
  // ---------------------------------------------------------------------------------------
  typedef logic [FTS_W-1:0] fts_cnt_t;

  logic     [NUM_PHY-1:0] fb_cand;
  fts_cnt_t [NUM_PHY-1:0] fts_cnt_r;
  fts_cnt_t [NUM_PHY-1:0] fts_cnt_nxt;
  logic     [NUM_PHY-1:0] far_back;

  always_comb begin : c_fb_cand
    for (int p = 0; p < NUM_PHY; p++) begin
      fb_cand[p] = i_failed[p] && i_en_mask[p] && i_sig_det[p] && i_rx_locked[p] && !once_r[p]
                && (i_reason[p] != LANE_FAIL_SW_FORCE) && i_up_drain;
    end
  end

  always_comb begin : c_fts_cnt
    for (int p = 0; p < NUM_PHY; p++) begin
      if (!fb_cand[p]) begin
        fts_cnt_nxt[p] = '0;
      end else if (i_ts1[p] && (fts_cnt_r[p] != fts_cnt_t'(FAR_TS1_CNT))) begin
        fts_cnt_nxt[p] = fts_cnt_r[p] + fts_cnt_t'(1);
      end else begin
        fts_cnt_nxt[p] = fts_cnt_r[p];
      end
      far_back[p] = fb_cand[p] && (fts_cnt_r[p] == fts_cnt_t'(FAR_TS1_CNT));
    end
  end

  always_comb begin : c_once
    once_nxt = once_r | i_returned;
    if (i_clear) begin
      once_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fail reports
  // ---------------------------------------------------------------------------------------
  logic     [NUM_PHY-1:0] failed_d_r;
  logic     [NUM_PHY-1:0] new_fail;
  logic     [NUM_PHY-1:0] pend_r;
  logic     [NUM_PHY-1:0] pend_nxt;
  logic     [NUM_PHY-1:0] sel;
  lane_id_t [NUM_PHY-1:0] last_far_r;
  lane_id_t               rep_lane;
  logic                   rep_valid_r;
  lane_id_t               rep_lane_r;

  always_comb begin : c_new_fail
    for (int p = 0; p < NUM_PHY; p++) begin
      new_fail[p] = i_failed[p] && !failed_d_r[p] && (i_reason[p] != LANE_FAIL_FAR_REQ);
    end
  end

  // Lowest pending lane first. A report leaves only when the crossing has room and no report
  // is on its way to it: the report register writes one cycle after the select, and only a
  // write can take the room seen at the select (a read only frees room). Lanes failing
  // together wait in pend_r, so no report is lost however many lanes fail at once.
  logic rep_ok;

  assign rep_ok = i_report_ready && !rep_valid_r;

  always_comb begin : c_sel
    sel      = '0;
    rep_lane = '0;
    for (int p = NUM_PHY - 1; p >= 0; p--) begin
      if (pend_r[p] && rep_ok) begin
        sel      = NUM_PHY'(1) << p;
        rep_lane = (32'(last_far_r[p]) <= NUM_LANES) ? last_far_r[p] : lane_id_t'(p);
      end
    end
    pend_nxt = (pend_r & ~sel) | new_fail;
    // A link reset clears the failed set: a report still pending names a lane that is no
    // longer failed and would make the far end fail a lane both ends train again, so it is
    // dropped. A report already selected still leaves (it is in the report register).
    if (i_link_reset) begin
      pend_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      once_r      <= '0;
      stab_r      <= '0;
      fts_cnt_r   <= '0;
      now_r       <= 1'b0;
      failed_d_r  <= '0;
      pend_r      <= '0;
      last_far_r  <= {NUM_PHY{LANE_UNUSED}};
      rep_valid_r <= 1'b0;
      rep_lane_r  <= '0;
    end else begin
      once_r      <= once_nxt;
      stab_r      <= stab_nxt;
      fts_cnt_r   <= fts_cnt_nxt;
      now_r       <= ripe != '0;
      failed_d_r  <= i_failed;
      pend_r      <= pend_nxt;
      rep_valid_r <= sel != '0;
      rep_lane_r  <= rep_lane;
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
  // A return names failed enabled lanes only, each once until a clear; a retrain request
  // always has a lane to take in.
  a_return_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (half & ~(i_failed & i_en_mask)) == '0)
  else $error("gys_train_ctl: return of a lane that is not failed");
  a_return_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_returned & once_r) == '0)
  else $error("gys_train_ctl: lane returned twice without a clear");
  a_return_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ripe != '0) |-> (half != '0))
  else $error("gys_train_ctl: retrain asked for without a lane to return");
  // A far-end return names failed enabled lanes not failed by software, only while up or
  // draining, and the count stays in range.
  a_far_back_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (far_back & ~(i_failed & i_en_mask & ~once_r)) == '0)
  else $error("gys_train_ctl: far-end return of a lane that is not failed");
  a_far_back_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (far_back != '0) |-> i_up_drain)
  else $error("gys_train_ctl: far-end return outside the up and drain states");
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
