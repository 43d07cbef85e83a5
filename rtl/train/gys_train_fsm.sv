// gys_train_fsm: link state machine of gys_train (states, failed lanes, retrains, outputs).
//
// Function: sequences link reset, each training attempt (hold, lock, join hold, settle, TS2,
//           data mode and alignment) and the up state, with the timers of gys_train_tmr and
//           the restart, failure and cause terms of gys_train_fail; starts a retrain on a
//           cause while up (draining the current flit first); keeps the failed-lane set (a
//           software clear empties it, a returned lane leaves it); takes the link down after
//           RETRAIN_LIMIT retrains in a row that did not end in lanes up with ACK progress;
//           holds link reset with every lane off while the link is disabled; enters link
//           reset when gys_train_fec finds the far end's FEC offer changed in a retrain; pulses
//           link reset for a far-end reset; drives the per-lane transmit mode and the link
//           outputs.
// Latency:  state and timers update every cycle; o_tx_mode, o_rx_align_en, o_link_rst_n,
//           o_lanes_up and the events are registered from the current state (one cycle
//           after it); the decoded controls o_map_start, o_rx_latch and o_rx_good_upd and the
//           failure terms are combinational from the current state and its next state.
// Handshakes: none; every i_* strobe is single-cycle; the o_evt_* outputs are single-cycle.
module gys_train_fsm #(
    parameter int unsigned NUM_LANES = 8
) (
    // Clock and reset
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Tuning values
    input  logic                    [       15:0] i_join_hold,
    input  logic                    [       19:0] i_init_timeout,
    input  logic                    [       19:0] i_watchdog,
    // Lane sets and receive status (registered set status from gys_train)
    input  logic                    [NUM_LANES:0] i_en_mask,
    input  logic                                  i_tx_ready_all,
    input  logic                    [NUM_LANES:0] i_rx_locked,
    input  logic                    [NUM_LANES:0] i_ready,
    input  logic                    [NUM_LANES:0] i_far_good,
    input  logic                                  i_ts2_join,
    input  logic                    [NUM_LANES:0] i_silent,
    input  logic                                  i_ts1_after_ts2,
    // Maps
    input  logic                                  i_map_valid,
    input  logic                                  i_map_none,
    input  logic                    [NUM_LANES:0] i_tx_used,
    input  logic                                  i_rxm_consistent,
    // Alignment and retrain causes
    input  logic                                  i_rx_aligned,
    input  logic                                  i_cause,
    input  logic                                  i_cause_align,
    input  logic                    [NUM_LANES:0] i_lock_lost_used,
    input  logic                    [NUM_LANES:0] i_lock_lost,
    input  logic                    [NUM_LANES:0] i_lock_lost_ready,
    input  logic                    [NUM_LANES:0] i_bip_fail,
    // Link layer
    input  logic                                  i_progress,
    input  logic                                  i_far_reset,
    // The enabled lanes changed outside link reset (a link reset with the lanes up)
    input  logic                                  i_en_change,
    // FEC negotiation: the far end's offer changed in a retrain (gys_train_fec), link reset
    input  logic                                  i_fec_reset,
    // Software and far-end lane control
    input  logic                                  i_link_disable,
    input  logic                                  i_clear_failed,
    input  logic                    [NUM_LANES:0] i_force_fail,
    input  logic                    [NUM_LANES:0] i_far_fail,
    input  logic                    [NUM_LANES:0] i_rx_used,
    // Failed lanes whose reason waits on the far end (registered with the failed set)
    input  logic                    [NUM_LANES:0] i_fail_wait,
    input  logic                                  i_return_now,
    input  logic                    [NUM_LANES:0] i_return_set,
    input  logic                    [NUM_LANES:0] i_far_back,
    input  gys_pkg::retrain_cause_e               i_cause_code,
    // Lanes named by the numbering check and the alignment check
    input  logic                    [NUM_LANES:0] i_ts2_ok,
    input  logic                    [NUM_LANES:0] i_align_fail,
    // Decoded controls to the lane trackers and maps
    output logic                    [NUM_LANES:0] o_trainable,
    output logic                                  o_lane_clear,
    output logic                                  o_pol_en,
    output logic                                  o_rx_good_upd,
    output logic                                  o_map_start,
    output logic                                  o_rx_latch,
    output logic                                  o_rx_keep,
    output logic                                  o_bip_en,
    // Lane control
    output gys_pkg::ltx_mode_e      [NUM_LANES:0] o_tx_mode,
    output logic                                  o_rx_align_en,
    // Link control
    output logic                                  o_link_rst_n,
    output logic                                  o_lanes_up,
    output logic                                  o_tx_up,
    output logic                                  o_retrain,
    // Status and events
    output logic                    [        3:0] o_state,
    output logic                    [NUM_LANES:0] o_failed,
    // New lane failures by cause (next-state terms of o_failed, for the failure reason)
    output logic                    [NUM_LANES:0] o_fail_no_lock,
    output logic                    [NUM_LANES:0] o_fail_no_train,
    output logic                    [NUM_LANES:0] o_fail_lost,
    output logic                    [NUM_LANES:0] o_fail_bip,
    output logic                    [NUM_LANES:0] o_fail_sw,
    output logic                    [NUM_LANES:0] o_fail_far,
    output logic                    [NUM_LANES:0] o_fail_num,
    output logic                    [NUM_LANES:0] o_fail_align,
    output logic                    [NUM_LANES:0] o_failed_nxt,
    output logic                    [NUM_LANES:0] o_returned,
    output gys_pkg::retrain_cause_e               o_retrain_cause,
    output logic                                  o_tx_ready_drop_sticky,
    output logic                                  o_link_down_sticky,
    output logic                                  o_evt_retrain,
    output logic                                  o_evt_lane_fail,
    output logic                                  o_evt_link_down
);

  import gys_pkg::*;
  import gys_train_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;

  localparam int unsigned RETRAIN_LIMIT = 3;  // failed retrains in a row before link down
  localparam int unsigned RT_W = $clog2(RETRAIN_LIMIT + 1);
  localparam int unsigned LRST_W = $clog2(LINK_RST_CYCLES + 1);

  generate
    if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) && gys_cfg_pkg::is_pow2(
            NUM_LANES
        ))) begin : g_bad_param
      $error("gys_train_fsm: NUM_LANES must be a power of two in 2..MAX_LANES");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // State, failed lanes and the training set
  // ---------------------------------------------------------------------------------------
  train_state_e state_r;
  train_state_e state_nxt;
  logic restart;
  logic retrain_r;
  logic [NUM_PHY-1:0] failed_r;
  logic [NUM_PHY-1:0] failed_nxt;
  logic [NUM_PHY-1:0] trainable;
  logic data_state;
  logic in_training;

  assign trainable   = i_en_mask & ~failed_r;
  assign data_state  = (state_r == S_ALIGN) || (state_r == S_UP) || (state_r == S_DRAIN);
  assign in_training = (state_r != S_RESET) && (state_r != S_UP) && (state_r != S_DRAIN);

  // ---------------------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------------------
  logic rst_done;
  logic hold_done;
  logic drain_done;
  logic ts2_sent;
  logic join_exp;
  logic ts2_exp;
  logic att_exp;
  logic wd_exp;
  logic stable;

  gys_train_tmr u_tmr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_join_hold   (i_join_hold),
      .i_init_timeout(i_init_timeout),
      .i_watchdog    (i_watchdog),
      .i_state       (state_r),
      .i_state_nxt   (state_nxt),
      .i_restart     (restart),
      .i_in_training (in_training),
      .i_tx_ready_all(i_tx_ready_all),
      .i_rx_aligned  (i_rx_aligned),
      .o_rst_done    (rst_done),
      .o_hold_done   (hold_done),
      .o_drain_done  (drain_done),
      .o_ts2_sent    (ts2_sent),
      .o_join_exp    (join_exp),
      .o_ts2_exp     (ts2_exp),
      .o_att_exp     (att_exp),
      .o_wd_exp      (wd_exp),
      .o_stable      (stable)
  );

  // ---------------------------------------------------------------------------------------
  // Join end, retrain success, ACK progress
  // ---------------------------------------------------------------------------------------
  logic join_end;
  logic progress_r;
  logic progress_nxt;
  logic retrain_ok;

  // Join end: every training lane ready and the far end reports every training transmit
  // lane good, or the join hold expired, or the far end has settled (its TS2 are seen).
  // A silent lane (locked, no TS for a while) is one the far end has taken out (it sends
  // LIDLE on its failed lanes): the join does not wait for it in either direction, and it
  // fails at the join end as a lane that is not ready.
  logic [NUM_PHY-1:0] join_set;

  assign join_set = trainable & ~i_silent;
  assign join_end = (((i_ready & join_set) == join_set)
                   && ((i_far_good & join_set) == join_set) && (join_set != '0))
                  || join_exp || i_ts2_join;

  // The retrain that brought the lanes up succeeded if ACK progress followed, unless the
  // alignment is lost again within twice the watchdog time.
  assign retrain_ok = progress_r && !(i_cause_align && !stable);

  always_comb begin
    progress_nxt = progress_r;
    if (state_r != S_UP) begin
      progress_nxt = 1'b0;
    end else if (i_progress) begin
      progress_nxt = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Attempt restarts, new lane failures and the retrain cause code
  // ---------------------------------------------------------------------------------------
  logic cause_up;
  logic [NUM_PHY-1:0] fail_add;
  logic retrain_start;

  gys_train_fail #(
      .NUM_LANES(NUM_LANES)
  ) u_fail (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_state          (state_r),
      .i_in_training    (in_training),
      .i_retrain        (retrain_r),
      .i_retrain_start  (retrain_start),
      .i_trainable      (trainable),
      .i_failed         (failed_r),
      .i_hold_done      (hold_done),
      .i_ts2_exp        (ts2_exp),
      .i_att_exp        (att_exp),
      .i_wd_exp         (wd_exp),
      .i_en_mask        (i_en_mask),
      .i_rx_locked      (i_rx_locked),
      .i_ready          (i_ready),
      .i_ts1_after_ts2  (i_ts1_after_ts2),
      .i_ts2_ok         (i_ts2_ok),
      .i_map_valid      (i_map_valid),
      .i_map_none       (i_map_none),
      .i_map_start      (o_map_start),
      .i_tx_used        (i_tx_used),
      .i_rx_used        (i_rx_used),
      .i_cause          (i_cause),
      .i_cause_code     (i_cause_code),
      .i_lock_lost_used (i_lock_lost_used),
      .i_lock_lost      (i_lock_lost),
      .i_lock_lost_ready(i_lock_lost_ready),
      .i_bip_fail       (i_bip_fail),
      .i_align_fail     (i_align_fail),
      .i_link_disable   (i_link_disable),
      .i_clear_failed   (i_clear_failed),
      .i_force_fail     (i_force_fail),
      .i_far_fail       (i_far_fail),
      .i_return_now     (i_return_now),
      .i_en_change      (i_en_change),
      .i_fec_reset      (i_fec_reset),
      .o_restart        (restart),
      .o_cause_up       (cause_up),
      .o_fail_no_lock   (o_fail_no_lock),
      .o_fail_no_train  (o_fail_no_train),
      .o_fail_lost      (o_fail_lost),
      .o_fail_bip       (o_fail_bip),
      .o_fail_sw        (o_fail_sw),
      .o_fail_far       (o_fail_far),
      .o_fail_num       (o_fail_num),
      .o_fail_align     (o_fail_align),
      .o_fail_add       (fail_add),
      .o_retrain_cause  (o_retrain_cause)
  );

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  logic retrain_nxt;
  logic [RT_W-1:0] rt_cnt_r;
  logic [RT_W-1:0] rt_cnt_nxt;
  logic link_down;
  logic tx_drop;
  logic none_left;
  logic fb_restart;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      S_RESET: begin
        if (rst_done && !i_link_disable) begin
          state_nxt = S_HOLD;
        end
      end
      S_HOLD: begin
        if (hold_done) begin
          state_nxt = S_LOCK;
        end
      end
      S_LOCK: begin
        if (i_ready != '0) begin
          state_nxt = S_JOIN;
        end
      end
      S_JOIN: begin
        if (join_end) begin
          state_nxt = S_SETTLE;
        end
      end
      S_SETTLE: begin
        if (i_map_valid) begin
          state_nxt = S_TS2;
        end
      end
      S_TS2: begin
        if (i_rxm_consistent) begin
          state_nxt = S_TS2_DONE;
        end
      end
      S_TS2_DONE: begin
        if (ts2_sent) begin
          state_nxt = S_ALIGN;
        end
      end
      S_ALIGN: begin
        if (i_rx_aligned) begin
          state_nxt = S_UP;
        end
      end
      S_UP: begin
        if (cause_up) begin
          state_nxt = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (drain_done) begin
          state_nxt = S_HOLD;
        end
      end
      default: state_nxt = S_RESET;
    endcase

    // A restart during a retrain is one more retrain; during the first training it is a
    // new attempt (a restart that leaves no lane to train is a link reset, below). A lane
    // the far end trains again, taken back once the lane sets of this attempt are settled
    // (from S_SETTLE on), restarts the attempt so that both ends number it; before that it
    // simply joins the attempt as a training lane.
    fb_restart = (i_far_back != '0) && (state_r inside {S_SETTLE, S_TS2, S_TS2_DONE, S_ALIGN});
    retrain_start = (state_r == S_UP) && cause_up;
    if (restart || fb_restart) begin
      retrain_start = retrain_r;
      state_nxt = S_HOLD;
    end

    // Retrain count: a success clears it; the retrain after RETRAIN_LIMIT failures in a row
    // is a link down instead.
    retrain_nxt = retrain_r;
    rt_cnt_nxt  = rt_cnt_r;
    link_down   = 1'b0;
    // o_retrain falls in the cycle o_lanes_up rises (both registered from the up state).
    if (state_r == S_UP) begin
      retrain_nxt = 1'b0;
    end
    if (retrain_start) begin
      retrain_nxt = 1'b1;
      if ((state_r == S_UP) && retrain_ok) begin
        rt_cnt_nxt = RT_W'(1);
      end else if (rt_cnt_r == RT_W'(RETRAIN_LIMIT)) begin
        link_down = 1'b1;
        retrain_start = 1'b0;
        state_nxt = S_RESET;
      end else begin
        rt_cnt_nxt = rt_cnt_r + RT_W'(1);
      end
    end

    // A clear by software wins over new failures of the same cycle; lanes that came back
    // leave the failed set at the retrain that takes them in, lanes the far end trains again
    // as soon as that is seen (a new failure of the same cycle wins).
    failed_nxt = (failed_r & ~i_far_back) | fail_add;
    if (i_clear_failed) begin
      failed_nxt = '0;
    end else if ((state_r == S_UP) && retrain_start) begin
      failed_nxt = failed_nxt & ~i_return_set;
    end

    // No lane left to train (every enabled lane failed, with the failures of this cycle, and
    // no software clear): the link reset follows at once, from any training state and at the
    // drain end, and clears the failed set. Waiting for the attempt timer instead would let
    // this end's repair requests fail lanes at the far end long after both ends could train
    // them again. This is neither a retrain nor a link down: the retrain count restarts with
    // the link reset.
    none_left = (in_training || ((state_r == S_DRAIN) && drain_done))
              && ((i_en_mask & ~failed_nxt) == '0);
    if (none_left) begin
      state_nxt = S_RESET;
      retrain_start = 1'b0;
      link_down = 1'b0;
    end

    // The far end's FEC offer changed since the mode was decided (it passed a link reset that
    // this end saw as a retrain): link reset, so that both ends decide the mode again. The
    // request comes in S_TS2_DONE, before data mode; like the empty training set it is neither
    // a retrain nor a link down.
    if (i_fec_reset) begin
      state_nxt = S_RESET;
      retrain_start = 1'b0;
      link_down = 1'b0;
    end

    // Transmit ready low on an enabled lane: link reset from any state.
    tx_drop = (state_r != S_RESET) && !i_tx_ready_all;
    if (tx_drop) begin
      state_nxt = S_RESET;
      retrain_start = 1'b0;
      link_down = 1'b0;
    end

    // Link disabled: link reset from any state, held while the level stays high.
    if (i_link_disable) begin
      state_nxt = S_RESET;
      retrain_start = 1'b0;
      link_down = 1'b0;
    end

    // Link reset clears the failures and the retrain count.
    if (state_nxt == S_RESET) begin
      failed_nxt  = '0;
      retrain_nxt = 1'b0;
      rt_cnt_nxt  = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Link reset pulse for a far-end reset seen in the link-init handshake
  // ---------------------------------------------------------------------------------------
  logic [LRST_W-1:0] lrst_cnt_r;
  logic [LRST_W-1:0] lrst_cnt_nxt;

  always_comb begin
    lrst_cnt_nxt = lrst_cnt_r;
    if (i_far_reset) begin
      lrst_cnt_nxt = LRST_W'(LINK_RST_CYCLES);
    end else if (lrst_cnt_r != '0) begin
      lrst_cnt_nxt = lrst_cnt_r - LRST_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Transmit mode per physical lane
  // ---------------------------------------------------------------------------------------
  ltx_mode_e [NUM_PHY-1:0] tx_mode_nxt;

  // In data mode the lanes of the transmit map carry data (a lane failing while up still
  // carries the current flit during the drain), other training lanes stay in LIDLE so
  // that the far end keeps block lock on them, failed and disabled lanes are off. A failed
  // lane whose reason waits on the far end (not trained, or its repair request) is off with
  // the wait LIDLE, so that a far end waiting on this end as well counts it for a return.
  always_comb begin
    for (int p = 0; p < NUM_PHY; p++) begin
      tx_mode_nxt[p] = i_fail_wait[p] ? LTX_WAIT : LTX_OFF;
      unique case (state_r)
        S_RESET: begin
          tx_mode_nxt[p] = LTX_OFF;
          if (i_en_mask[p] && !i_link_disable) begin
            tx_mode_nxt[p] = LTX_IDLE;
          end
        end
        S_HOLD, S_LOCK, S_JOIN, S_SETTLE: begin
          if (trainable[p]) begin
            tx_mode_nxt[p] = LTX_TS1;
          end
        end
        S_TS2, S_TS2_DONE: begin
          if (trainable[p]) begin
            tx_mode_nxt[p] = LTX_TS2;
          end
        end
        default: begin
          if (i_tx_used[p]) begin
            tx_mode_nxt[p] = LTX_DATA;
          end else if (trainable[p]) begin
            tx_mode_nxt[p] = LTX_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  ltx_mode_e [NUM_PHY-1:0] tx_mode_r;
  logic link_rst_n_r;
  logic lanes_up_r;
  logic tx_up_r;  // the link layer's flits on the transmit lanes: up, then the drain
  logic align_en_r;
  logic been_up_r;
  logic drop_sticky_r;
  logic down_sticky_r;
  logic evt_retrain_r;
  logic evt_lane_fail_r;
  logic evt_link_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_RESET;
      failed_r <= '0;
      retrain_r <= 1'b0;
      rt_cnt_r <= '0;
      progress_r <= 1'b0;
      lrst_cnt_r <= '0;
      tx_mode_r <= {NUM_PHY{LTX_OFF}};
      link_rst_n_r <= 1'b0;
      lanes_up_r <= 1'b0;
      tx_up_r <= 1'b0;
      align_en_r <= 1'b0;
      been_up_r <= 1'b0;
      drop_sticky_r <= 1'b0;
      down_sticky_r <= 1'b0;
      evt_retrain_r <= 1'b0;
      evt_lane_fail_r <= 1'b0;
      evt_link_down_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      failed_r <= failed_nxt;
      retrain_r <= retrain_nxt;
      rt_cnt_r <= rt_cnt_nxt;
      progress_r <= progress_nxt;
      lrst_cnt_r <= lrst_cnt_nxt;
      tx_mode_r <= tx_mode_nxt;
      link_rst_n_r <= (state_r != S_RESET) && (lrst_cnt_r == '0);
      lanes_up_r <= ((state_r == S_UP) || (state_r == S_DRAIN)) && i_rx_aligned;
      // The transmit side stays up through the drain whatever the receive alignment does, so
      // the flit on the wire is finished (and FEC-encoded) before the lanes leave data mode.
      tx_up_r <= ((state_r == S_UP) || (state_r == S_DRAIN)) && (i_rx_aligned || tx_up_r);
      align_en_r <= data_state || (state_r == S_TS2_DONE);
      if (state_r == S_UP) begin
        been_up_r <= 1'b1;
      end
      if (tx_drop && been_up_r) begin
        drop_sticky_r <= 1'b1;
      end
      if (link_down) begin
        down_sticky_r <= 1'b1;
      end
      evt_retrain_r   <= retrain_start;
      evt_lane_fail_r <= (fail_add & ~failed_r & trainable) != '0;
      evt_link_down_r <= link_down;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_trainable = trainable;
  assign o_lane_clear = (state_r == S_RESET) || (state_r == S_HOLD);
  assign o_pol_en = (state_r == S_LOCK) || (state_r == S_JOIN);
  // The good receive set follows the ready lanes until the width is settled, then freezes.
  assign o_rx_good_upd = ((state_r == S_LOCK) || (state_r == S_JOIN))
                       && ((state_nxt == S_LOCK) || (state_nxt == S_JOIN));
  assign o_map_start = (state_r == S_JOIN) && join_end;
  assign o_rx_latch = (state_r == S_TS2) && (state_nxt == S_TS2_DONE);
  assign o_rx_keep = data_state || (state_r == S_TS2_DONE);
  assign o_bip_en = (state_r == S_UP);
  assign o_tx_mode = tx_mode_r;
  assign o_rx_align_en = align_en_r;
  assign o_link_rst_n = link_rst_n_r;
  assign o_lanes_up = lanes_up_r;
  assign o_tx_up = tx_up_r;
  assign o_retrain = retrain_r;
  assign o_state = state_r;
  assign o_failed = failed_r;
  assign o_failed_nxt = failed_nxt;
  // Lanes leaving the failed set other than by a software clear or a link reset.
  assign o_returned = (!i_clear_failed && (state_nxt != S_RESET)) ? (failed_r & ~failed_nxt) : '0;
  assign o_tx_ready_drop_sticky = drop_sticky_r;
  assign o_link_down_sticky = down_sticky_r;
  assign o_evt_retrain = evt_retrain_r;
  assign o_evt_lane_fail = evt_lane_fail_r;
  assign o_evt_link_down = evt_link_down_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The state is always one of the defined states.
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= S_DRAIN);
  // Transmit ready low on an enabled lane puts the link in reset, and reset holds it.
  a_tx_ready_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_tx_ready_all |=> (state_r == S_RESET));
  a_reset_link_rst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == S_RESET) |=> !o_link_rst_n);
  // Leaving reset needs transmit ready on every enabled lane.
  a_reset_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == S_RESET) && (state_nxt != S_RESET)) |-> i_tx_ready_all);
  // Lanes up only from the up and drain states, aligned.
  a_lanes_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lanes_up |-> ($past(
      state_r
  ) inside {S_UP, S_DRAIN}) && $past(
      i_rx_aligned
  ));
  // Retraining and lanes up together only around the drain of the current flit.
  a_retrain_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lanes_up && o_retrain) |-> (state_r == S_DRAIN) || ($past(
      state_r
  ) == S_DRAIN));
  // o_retrain falls only as the lanes come up, or at link reset.
  a_retrain_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_retrain
  ) |-> o_lanes_up || (state_r == S_RESET));
  // The up state is entered only from alignment, and the drain state only from up.
  a_up_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((state_r == S_UP) && ($past(
      state_r
  ) != S_UP)) |-> ($past(
      state_r
  ) == S_ALIGN));
  a_drain_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((state_r == S_DRAIN) && ($past(
      state_r
  ) != S_DRAIN)) |-> ($past(
      state_r
  ) == S_UP));
  // The retrain count only grows by one at a time and never past its limit.
  a_rt_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rt_cnt_r > $past(
      rt_cnt_r
  )) |-> (rt_cnt_r == $past(
      rt_cnt_r
  ) + RT_W'(1)));
  // A link down event comes with the link reset state; never with a retrain event.
  a_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_link_down |-> (state_r == S_RESET) && !o_evt_retrain);
  // Failed lanes only grow outside link reset, a software clear and a return to width.
  a_failed_grow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      state_r
  ) != S_RESET) && (state_r != S_RESET) && !$past(
      i_clear_failed
  ) && ($past(
      o_returned
  ) == '0) |-> ((failed_r & $past(
      failed_r
  )) == $past(
      failed_r
  )));
  // A far-end return never comes in link reset.
  a_far_back_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_far_back != '0) |-> (state_r != S_RESET));
  // A disabled link is held in link reset with every lane off.
  a_disable_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_link_disable, 2
  ) && $past(
      i_link_disable
  ) |-> (state_r == S_RESET) && !o_link_rst_n && (o_tx_mode == {NUM_PHY{LTX_OFF}}));
  // The FEC link reset request comes one cycle after a receive-map latch, in S_TS2_DONE, and
  // leads to link reset.
  a_fec_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fec_reset |-> (state_r == S_TS2_DONE) && (state_nxt == S_RESET) && !retrain_start);
  // A training state never keeps an empty training set: the link reset follows at once. The
  // set is seen empty in a training state only in the cycle after link reset or after a
  // change of the enabled lanes (none enabled), and then the next state is link reset.
  a_none_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_training && (trainable == '0)) |-> (state_nxt == S_RESET) && (($past(
      state_r
  ) == S_RESET) || ($past(
      i_en_mask
  ) != i_en_mask)));
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_lane_chk
    // A lane fails in the up state only together with the move to the drain state, where
    // the current flit may still use it; elsewhere failed lanes are off.
    a_failed_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        failed_r[p]
    ) && !($past(
        state_r
    ) inside {S_RESET, S_DRAIN})) |-> (o_tx_mode[p] inside {LTX_OFF, LTX_WAIT}));
    a_disabled_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        !i_en_mask[p]
    ) && ($past(
        state_r
    ) inside {[S_HOLD : S_TS2_DONE]})) |-> (o_tx_mode[p] == LTX_OFF));
  end
`endif

endmodule
