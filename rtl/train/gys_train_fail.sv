// gys_train_fail: attempt restarts, lane failures by cause and the retrain cause code of the
// gys_train state machine (lane clock).
//
// Function: from the current state of gys_train_fsm, its timers and the lane status, gives
//           the restart of a training attempt, the retrain cause in the up state, the new lane
//           failures split by cause (lock, TS exchange, lock lost, BIP, numbering, alignment,
//           software, far end) and their OR; keeps the cause of the last retrain: the first
//           cause of a retrain from the up state, the condition of a restart in training (a
//           timeout restart keeps the cause it belongs to), FAR_FEC at the link reset for a
//           changed far-end FEC offer, LINK_DISABLE while disabled. A change of the enabled
//           lanes (i_en_change) retrains from the up state and restarts a settled attempt.
// Latency:  restart, cause and failure terms are combinational (next-state terms of
//           gys_train_fsm); o_retrain_cause is registered with the retrain it names.
// Handshakes: none; every i_* strobe is single-cycle.
module gys_train_fail #(
    parameter int unsigned NUM_LANES = 8
) (
    // Clock and reset
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // State machine and timers
    input  gys_train_pkg::train_state_e               i_state,
    input  logic                                      i_in_training,
    input  logic                                      i_retrain,
    input  logic                                      i_retrain_start,
    input  logic                        [NUM_LANES:0] i_trainable,
    input  logic                        [NUM_LANES:0] i_failed,
    input  logic                                      i_hold_done,
    input  logic                                      i_ts2_exp,
    input  logic                                      i_att_exp,
    input  logic                                      i_wd_exp,
    // Lane sets and receive status
    input  logic                        [NUM_LANES:0] i_en_mask,
    input  logic                        [NUM_LANES:0] i_rx_locked,
    input  logic                        [NUM_LANES:0] i_ready,
    input  logic                                      i_ts1_after_ts2,
    input  logic                        [NUM_LANES:0] i_ts2_ok,
    // Maps
    input  logic                                      i_map_valid,
    input  logic                                      i_map_none,
    input  logic                                      i_map_start,
    input  logic                        [NUM_LANES:0] i_tx_used,
    input  logic                        [NUM_LANES:0] i_rx_used,
    // Retrain causes and lane failures seen by gys_train
    input  logic                                      i_cause,
    input  gys_pkg::retrain_cause_e                   i_cause_code,
    input  logic                        [NUM_LANES:0] i_lock_lost_used,
    input  logic                        [NUM_LANES:0] i_lock_lost,
    input  logic                        [NUM_LANES:0] i_lock_lost_ready,
    input  logic                        [NUM_LANES:0] i_bip_fail,
    input  logic                        [NUM_LANES:0] i_align_fail,
    // Software and far-end lane control, return to full width
    input  logic                                      i_link_disable,
    input  logic                                      i_clear_failed,
    input  logic                        [NUM_LANES:0] i_force_fail,
    input  logic                        [NUM_LANES:0] i_far_fail,
    input  logic                                      i_return_now,
    // The enabled lanes changed outside link reset
    input  logic                                      i_en_change,
    // Link reset for a changed far-end FEC offer (gys_train_fec)
    input  logic                                      i_fec_reset,
    // Restart and retrain cause to the state machine
    output logic                                      o_restart,
    output logic                                      o_cause_up,
    // New lane failures by cause and their OR
    output logic                        [NUM_LANES:0] o_fail_no_lock,
    output logic                        [NUM_LANES:0] o_fail_no_train,
    output logic                        [NUM_LANES:0] o_fail_lost,
    output logic                        [NUM_LANES:0] o_fail_bip,
    output logic                        [NUM_LANES:0] o_fail_sw,
    output logic                        [NUM_LANES:0] o_fail_far,
    output logic                        [NUM_LANES:0] o_fail_num,
    output logic                        [NUM_LANES:0] o_fail_align,
    output logic                        [NUM_LANES:0] o_fail_add,
    // Cause of the last retrain
    output gys_pkg::retrain_cause_e                   o_retrain_cause
);

  import gys_pkg::*;
  import gys_train_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;

  generate
    if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) && gys_cfg_pkg::is_pow2(
            NUM_LANES
        ))) begin : g_bad_param
      $error("gys_train_fail: NUM_LANES must be a power of two in 2..MAX_LANES");
    end
  endgenerate

  logic restart;
  logic lock_lost_any;

  assign lock_lost_any = (i_lock_lost_used != '0);

  // ---------------------------------------------------------------------------------------
  // Attempt restarts and new lane failures
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] fail_add;
  logic [NUM_PHY-1:0] fail_no_lock;
  logic [NUM_PHY-1:0] fail_no_train;
  logic [NUM_PHY-1:0] fail_lost;
  logic [NUM_PHY-1:0] fail_bip;
  logic [NUM_PHY-1:0] fail_sw;
  logic [NUM_PHY-1:0] fail_far;
  logic [NUM_PHY-1:0] fail_num;
  logic [NUM_PHY-1:0] fail_align;
  logic [NUM_PHY-1:0] ext_fail;  // lanes failed by software or the far end in this cycle
  logic [NUM_PHY-1:0] ext_used;  // of those, lanes carrying data in either direction
  logic [NUM_PHY-1:0] num_bad;  // ready training lanes without a consistent numbering
  logic ext_train;  // a training lane failed from outside: the attempt restarts
  logic ret_any;
  logic cause_up;

  // Software and far-end failures act outside link reset (the reset clears the failed set);
  // a lane already failed keeps its first reason.
  assign ext_fail = (i_force_fail | i_far_fail) & i_en_mask & ~i_failed
                  & {NUM_PHY{i_state != S_RESET}};
  assign ext_used = ext_fail & (i_tx_used | i_rx_used);
  assign ext_train = i_in_training && ((ext_fail & i_trainable) != '0);
  assign ret_any = i_return_now;
  assign num_bad = i_trainable & i_ready & ~i_ts2_ok;
  assign cause_up = i_cause || lock_lost_any || (i_bip_fail != '0) || (ext_used != '0)
                  || i_clear_failed || ret_any || i_en_change;

  // Lock lost on a lane that was ready in this attempt: the lane fails. Once the width is
  // being settled the attempt restarts without it. Before that, during a retrain, any lock
  // loss fails the lane without a restart, so that the join ends without waiting for it (in
  // the first training a lane that relocks still joins within the join hold).
  logic lost_ready_any;

  assign lost_ready_any = (i_lock_lost_ready != '0);

  always_comb begin
    restart       = 1'b0;
    fail_no_lock  = '0;
    fail_no_train = '0;
    fail_lost     = '0;
    fail_bip      = '0;
    fail_num      = '0;
    fail_align    = '0;
    unique case (i_state)
      S_HOLD, S_LOCK, S_JOIN: begin
        restart = (i_state == S_HOLD) && (i_trainable == '0);
        if (i_retrain) begin
          fail_lost = i_lock_lost & i_trainable;
          // A lane that lost its lock while draining, or that has none by the end of the
          // hold, is failed at once: the join then never waits for it.
          if ((i_state == S_HOLD) && i_hold_done) begin
            fail_no_lock = i_trainable & ~i_rx_locked;
          end
        end
      end
      S_DRAIN: begin
        fail_lost = i_lock_lost & i_trainable;
      end
      S_SETTLE: begin
        restart   = (i_map_valid && i_map_none) || lost_ready_any;
        fail_lost = i_lock_lost_ready;
      end
      S_TS2: begin
        restart   = i_ts1_after_ts2 || i_ts2_exp || lost_ready_any;
        fail_lost = i_lock_lost_ready;
        // Numbering timeout: the ready lanes whose far-end numbering is not consistent fail,
        // unless that would leave no lane (then the attempt only restarts).
        if (i_ts2_exp && (num_bad != '0) && ((i_trainable & ~num_bad) != '0)) begin
          fail_num = num_bad;
        end
      end
      S_TS2_DONE: begin
        restart   = i_ts1_after_ts2 || lost_ready_any;
        fail_lost = i_lock_lost_ready;
      end
      S_ALIGN: begin
        restart   = i_ts1_after_ts2 || i_wd_exp || lock_lost_any;
        fail_lost = i_lock_lost_used;
        if (i_wd_exp) begin
          fail_align = i_align_fail & i_rx_used;
        end
      end
      S_UP: begin
        if (cause_up) begin
          fail_lost  = i_lock_lost_used;
          fail_bip   = i_bip_fail;
          fail_align = i_align_fail & i_rx_used;
        end
      end
      default: restart = 1'b0;
    endcase
    // A training lane failed from outside, or the failed set cleared, restarts the attempt.
    if (ext_train || (i_in_training && i_clear_failed)) begin
      restart = 1'b1;
    end
    // New enabled lanes join an attempt whose lane sets are still open; once they are settled
    // (S_SETTLE on) the attempt restarts on the new set, so that both ends number it.
    if (i_en_change && (i_state inside {S_SETTLE, S_TS2, S_TS2_DONE, S_ALIGN})) begin
      restart = 1'b1;
    end
    // Attempt timeout: lanes still without block lock fail with reason "no lock".
    if (i_in_training && i_att_exp) begin
      restart      = 1'b1;
      fail_no_lock = fail_no_lock | (i_trainable & ~i_rx_locked);
    end
    // Lanes not ready when the join hold ends are left out of this link: without block lock
    // they fail for no lock, with it for no TS exchange.
    if (i_map_start) begin
      fail_no_lock  = fail_no_lock | (i_trainable & ~i_ready & ~i_rx_locked);
      fail_no_train = i_trainable & ~i_ready & i_rx_locked;
    end
  end

  assign fail_sw = ext_fail & i_force_fail;
  assign fail_far = ext_fail & ~i_force_fail;
  assign fail_add = fail_no_lock | fail_no_train | fail_lost | fail_bip | fail_num | fail_align
                  | ext_fail;


  // ---------------------------------------------------------------------------------------
  // Cause of the last retrain. A retrain from the up state names its first cause; a restart
  // during training names the condition that restarted it, and a timeout restart keeps the
  // cause of the retrain it belongs to. A disabled link names the disable.
  // ---------------------------------------------------------------------------------------
  retrain_cause_e cause_r;
  retrain_cause_e cause_nxt;
  retrain_cause_e up_code;
  retrain_cause_e rs_code;

  always_comb begin : c_up_code
    if (lock_lost_any) begin
      up_code = RC_LOCK_LOST;
    end else if (i_bip_fail != '0) begin
      up_code = RC_BIP;
    end else if ((ext_used & i_force_fail) != '0) begin
      up_code = RC_FORCE_FAIL;
    end else if (ext_used != '0) begin
      up_code = RC_FAR_REQ;
    end else if (i_clear_failed) begin
      up_code = RC_CLEAR_FAILED;
    end else if (ret_any) begin
      up_code = RC_RETURN;
    end else if (i_en_change) begin
      up_code = RC_LANE_ENABLE;
    end else begin
      up_code = i_cause_code;
    end
  end

  always_comb begin : c_rs_code
    rs_code = RC_NONE;
    if (i_clear_failed) begin
      rs_code = RC_CLEAR_FAILED;
    end else if ((ext_fail & i_trainable & i_force_fail) != '0) begin
      rs_code = RC_FORCE_FAIL;
    end else if ((ext_fail & i_trainable) != '0) begin
      rs_code = RC_FAR_REQ;
    end else if (i_ts1_after_ts2) begin
      rs_code = RC_FAR_TS1;
    end else if ((i_state == S_ALIGN) && i_wd_exp) begin
      rs_code = RC_WATCHDOG;
    end else if ((i_state == S_ALIGN) ? lock_lost_any : lost_ready_any) begin
      rs_code = RC_LOCK_LOST;
    end else if (i_en_change) begin
      rs_code = RC_LANE_ENABLE;
    end
  end

  always_comb begin : c_cause
    cause_nxt = cause_r;
    if ((i_state == S_UP) && i_retrain_start) begin
      cause_nxt = up_code;
    end else if (restart && (rs_code != RC_NONE)) begin
      cause_nxt = rs_code;
    end
    // The link reset for a changed far-end FEC offer has a cause of its own: a far end that
    // restarts with its offer unchanged is a retrain with FAR_TS1 (or another cause), never a
    // link reset here, so software can tell the two apart. The request comes in S_TS2_DONE,
    // where no retrain starts; the link reset it takes overrides a restart of the same cycle,
    // and so does its cause.
    if (i_fec_reset) begin
      cause_nxt = RC_FAR_FEC;
    end
    if (i_link_disable) begin
      cause_nxt = RC_LINK_DISABLE;
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_r <= RC_NONE;
    end else begin
      cause_r <= cause_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_restart = restart;
  assign o_cause_up = cause_up;
  assign o_fail_no_lock = fail_no_lock;
  assign o_fail_no_train = fail_no_train;
  assign o_fail_lost = fail_lost;
  assign o_fail_bip = fail_bip;
  assign o_fail_sw = fail_sw;
  assign o_fail_far = fail_far;
  assign o_fail_num = fail_num;
  assign o_fail_align = fail_align;
  assign o_fail_add = fail_add;
  assign o_retrain_cause = cause_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Software and far-end failures name enabled lanes not yet failed.
  a_fail_ext :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((fail_sw | fail_far) & ~(i_en_mask & ~i_failed)) == '0);
  // Software and far-end failures of the same lane are told apart.
  a_fail_ext_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fail_sw & fail_far) == '0);
  // A restart comes only in a training state; a retrain cause only acts in the up state.
  a_restart_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> i_in_training);
  // A disabled link names the disable.
  a_cause_disable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_disable |=> (cause_r == RC_LINK_DISABLE));
  // The link reset for a changed far-end FEC offer names FAR_FEC (unless the link is disabled),
  // and FAR_FEC names nothing else.
  a_cause_fec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fec_reset && !i_link_disable |=> (cause_r == RC_FAR_FEC));
  a_cause_fec_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cause_nxt == RC_FAR_FEC) && (cause_r != RC_FAR_FEC) |-> i_fec_reset);
`endif

endmodule
