// gys_train_fsm: link state machine of gys_train (states, timers, lane failures, retrains).
//
// Function: sequences link reset, each training attempt (hold, lock, join hold, settle, TS2,
//           data mode and alignment) and the up state; restarts an attempt on a far-end
//           restart, a numbering or alignment timeout or a lost lane; starts a retrain on a
//           cause while up (draining the current flit first); keeps the failed-lane set and
//           gives its new failures by cause; takes the link down after RETRAIN_LIMIT retrains
//           in a row that did not end in lanes up with ACK progress; drives the per-lane
//           transmit mode and the link outputs. Software and far-end controls: a lane failed
//           from outside retrains at once when it carries data, a clear of the failed set
//           retrains, a returned lane leaves the set at the retrain it asks for, and the link
//           disable level holds link reset with every lane off. Keeps the last retrain cause.
// Latency:  state and timers update every cycle; o_tx_mode, o_rx_align_en, o_link_rst_n,
//           o_lanes_up and the events are registered from the current state (one cycle
//           after it); the decoded controls o_map_start, o_rx_latch and o_rx_good_upd are
//           combinational from the current state and its next state.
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
    // Software and far-end lane control
    input  logic                                  i_link_disable,
    input  logic                                  i_clear_failed,
    input  logic                    [NUM_LANES:0] i_force_fail,
    input  logic                    [NUM_LANES:0] i_far_fail,
    input  logic                    [NUM_LANES:0] i_rx_used,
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

  localparam int unsigned NUM_PHY = NUM_LANES + 1;

  // Fixed timers, lane cycles (the unit page derives the retrain time from them).
  localparam int unsigned LINK_RST_CYCLES = 16;  // shortest link reset
  localparam int unsigned HOLD_CYCLES = 128;  // TS ignored at each attempt start
  localparam int unsigned DRAIN_CYCLES = 64;  // data mode kept after a cause: flit ends
  // TS2 mode cycles before data mode. Ordering hazard: the far end enables its deskew only
  // after 16 identical TS2 on its latest lane plus about 5 cycles of pipeline, and its deskew
  // misses an AM that arrives before the enable; the first AM follows data mode entry at once.
  // So this phase covers 16 TS2, the largest lane skew (DESKEW_DEPTH - 1 = 15 blocks plus the
  // elastic-buffer phases) and that pipeline, with margin.
  localparam int unsigned TS2_TX_CYCLES = 64;
  localparam int unsigned TS2_WAIT_MIN = 256;  // shortest wait for the far end's TS2
  localparam int unsigned RETRAIN_LIMIT = 3;  // failed retrains in a row before link down

  localparam int unsigned PH_W = 8;
  localparam int unsigned TS2C_W = $clog2(TS2_TX_CYCLES + 1);
  localparam int unsigned JOIN_W = 16;
  localparam int unsigned ATT_W = 20;
  localparam int unsigned WD_W = 21;
  localparam int unsigned RT_W = $clog2(RETRAIN_LIMIT + 1);
  localparam int unsigned LRST_W = $clog2(LINK_RST_CYCLES + 1);

  // Link state; the encoding is the o_state value.
  typedef enum logic [3:0] {
    S_RESET    = 4'd0,  // link reset, lanes send LIDLE
    S_HOLD     = 4'd1,  // attempt start: TS1 sent, received TS ignored
    S_LOCK     = 4'd2,  // TS1, waiting for the first ready lane
    S_JOIN     = 4'd3,  // TS1, join hold running
    S_SETTLE   = 4'd4,  // width and transmit map computed
    S_TS2      = 4'd5,  // TS2 sent, receive numbering awaited
    S_TS2_DONE = 4'd6,  // receive map set, TS2 until enough are sent
    S_ALIGN    = 4'd7,  // data mode, waiting for alignment
    S_UP       = 4'd8,  // lanes up
    S_DRAIN    = 4'd9   // retrain cause seen, data mode kept while the flit ends
  } state_e;

  generate
    if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) && gys_cfg_pkg::is_pow2(
            NUM_LANES
        ))) begin : g_bad_param
      $error("gys_train_fsm: NUM_LANES must be a power of two in 2..MAX_LANES");
    end
    if (!((HOLD_CYCLES < (1 << PH_W)) && (DRAIN_CYCLES < (1 << PH_W))
          && (LINK_RST_CYCLES < (1 << PH_W)))) begin : g_bad_timer
      $error("gys_train_fsm: fixed timers exceed the phase counter");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // State, failed lanes and the training set
  // ---------------------------------------------------------------------------------------
  state_e state_r;
  state_e state_nxt;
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
  logic [PH_W-1:0] ph_cnt_r;
  logic [PH_W-1:0] ph_cnt_nxt;
  logic [TS2C_W-1:0] ts2_cnt_r;
  logic [TS2C_W-1:0] ts2_cnt_nxt;
  logic [JOIN_W-1:0] join_cnt_r;
  logic [JOIN_W-1:0] join_cnt_nxt;
  logic [ATT_W-1:0] att_cnt_r;
  logic [ATT_W-1:0] att_cnt_nxt;
  logic [WD_W-1:0] wd_cnt_r;
  logic [WD_W-1:0] wd_cnt_nxt;
  logic state_chg;
  logic rst_done;
  logic hold_done;
  logic drain_done;
  logic ts2_sent;
  logic join_exp;
  logic ts2_exp;
  logic att_exp;
  logic wd_exp;
  logic stable;

  // A restart re-enters the hold state, so it counts as a state change for the timers.
  assign state_chg = (state_nxt != state_r) || restart;

  // Phase counter: link reset length (restarts while transmit ready is low), hold, drain.
  always_comb begin
    ph_cnt_nxt = ph_cnt_r;
    if (state_chg || ((state_r == S_RESET) && !i_tx_ready_all)) begin
      ph_cnt_nxt = '0;
    end else if (ph_cnt_r != '1) begin
      ph_cnt_nxt = ph_cnt_r + PH_W'(1);
    end
  end

  // TS2 mode cycles, from the settle state on.
  always_comb begin
    ts2_cnt_nxt = ts2_cnt_r;
    if (state_r == S_SETTLE) begin
      ts2_cnt_nxt = '0;
    end else if (ts2_cnt_r != TS2C_W'(TS2_TX_CYCLES)) begin
      ts2_cnt_nxt = ts2_cnt_r + TS2C_W'(1);
    end
  end

  // Join hold (S_JOIN) and numbering wait (S_TS2), restarted at every state change.
  always_comb begin
    join_cnt_nxt = join_cnt_r;
    if (state_chg) begin
      join_cnt_nxt = '0;
    end else if (join_cnt_r != '1) begin
      join_cnt_nxt = join_cnt_r + JOIN_W'(1);
    end
  end

  // Attempt timer: from the attempt start (entry to S_HOLD) to lanes up.
  always_comb begin
    att_cnt_nxt = att_cnt_r;
    if (!in_training || (state_chg && (state_nxt == S_HOLD))) begin
      att_cnt_nxt = '0;
    end else if (att_cnt_r != '1) begin
      att_cnt_nxt = att_cnt_r + ATT_W'(1);
    end
  end

  // Alignment watchdog: cycles not aligned in data mode (S_ALIGN), then cycles of stable
  // alignment after lanes up (S_UP), saturating.
  always_comb begin
    wd_cnt_nxt = wd_cnt_r;
    if (state_chg || ((state_r == S_ALIGN) && i_rx_aligned)) begin
      wd_cnt_nxt = '0;
    end else if (wd_cnt_r != '1) begin
      wd_cnt_nxt = wd_cnt_r + WD_W'(1);
    end
  end

  assign rst_done   = i_tx_ready_all && (ph_cnt_r >= PH_W'(LINK_RST_CYCLES));
  assign hold_done  = (ph_cnt_r >= PH_W'(HOLD_CYCLES - 1));
  assign drain_done = (ph_cnt_r >= PH_W'(DRAIN_CYCLES - 1));
  assign ts2_sent   = (ts2_cnt_r == TS2C_W'(TS2_TX_CYCLES));
  // Expiry flags against the tuning values, registered to keep the wide compares off the
  // next-state path; a flag is cleared in the cycle after a state change, when its counter
  // restarts, so a stale expiry never acts on the new state (expiry acts one cycle late).
  logic join_exp_r;
  logic att_exp_r;
  logic wd_exp_r;
  logic stable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_exp_r <= 1'b0;
      att_exp_r  <= 1'b0;
      wd_exp_r   <= 1'b0;
      stable_r   <= 1'b0;
    end else begin
      join_exp_r <= !state_chg && (join_cnt_r >= i_join_hold);
      att_exp_r  <= !state_chg && (att_cnt_r >= i_init_timeout);
      wd_exp_r   <= !state_chg && (wd_cnt_r >= {1'b0, i_watchdog});
      stable_r   <= !state_chg && (wd_cnt_r >= {i_watchdog, 1'b0});
    end
  end

  assign join_exp = join_exp_r;
  assign ts2_exp  = join_exp_r && (join_cnt_r >= JOIN_W'(TS2_WAIT_MIN));
  assign att_exp  = att_exp_r;
  assign wd_exp   = wd_exp_r && !i_rx_aligned;
  assign stable   = stable_r;

  // ---------------------------------------------------------------------------------------
  // Join end, retrain success, ACK progress
  // ---------------------------------------------------------------------------------------
  logic join_end;
  logic progress_r;
  logic progress_nxt;
  logic retrain_ok;
  logic lock_lost_any;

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
  assign lock_lost_any = (i_lock_lost_used != '0);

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
  assign ext_fail = (i_force_fail | i_far_fail) & i_en_mask & ~failed_r
                  & {NUM_PHY{state_r != S_RESET}};
  assign ext_used = ext_fail & (i_tx_used | i_rx_used);
  assign ext_train = in_training && ((ext_fail & trainable) != '0);
  assign ret_any = i_return_now;
  assign num_bad = trainable & i_ready & ~i_ts2_ok;
  assign cause_up = i_cause || lock_lost_any || (i_bip_fail != '0) || (ext_used != '0)
                  || i_clear_failed || ret_any;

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
    unique case (state_r)
      S_HOLD, S_LOCK, S_JOIN: begin
        restart = (state_r == S_HOLD) && (trainable == '0);
        if (retrain_r) begin
          fail_lost = i_lock_lost & trainable;
          // A lane that lost its lock while draining, or that has none by the end of the
          // hold, is failed at once: the join then never waits for it.
          if ((state_r == S_HOLD) && hold_done) begin
            fail_no_lock = trainable & ~i_rx_locked;
          end
        end
      end
      S_DRAIN: begin
        fail_lost = i_lock_lost & trainable;
      end
      S_SETTLE: begin
        restart   = (i_map_valid && i_map_none) || lost_ready_any;
        fail_lost = i_lock_lost_ready;
      end
      S_TS2: begin
        restart   = i_ts1_after_ts2 || ts2_exp || lost_ready_any;
        fail_lost = i_lock_lost_ready;
        // Numbering timeout: the ready lanes whose far-end numbering is not consistent fail,
        // unless that would leave no lane (then the attempt only restarts).
        if (ts2_exp && (num_bad != '0) && ((trainable & ~num_bad) != '0)) begin
          fail_num = num_bad;
        end
      end
      S_TS2_DONE: begin
        restart   = i_ts1_after_ts2 || lost_ready_any;
        fail_lost = i_lock_lost_ready;
      end
      S_ALIGN: begin
        restart   = i_ts1_after_ts2 || wd_exp || lock_lost_any;
        fail_lost = i_lock_lost_used;
        if (wd_exp) begin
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
    if (ext_train || (in_training && i_clear_failed)) begin
      restart = 1'b1;
    end
    // Attempt timeout: lanes still without block lock fail with reason "no lock".
    if (in_training && att_exp) begin
      restart      = 1'b1;
      fail_no_lock = fail_no_lock | (trainable & ~i_rx_locked);
    end
    // Lanes not ready when the join hold ends are left out of this link: without block lock
    // they fail for no lock, with it for no TS exchange.
    if (o_map_start) begin
      fail_no_lock  = fail_no_lock | (trainable & ~i_ready & ~i_rx_locked);
      fail_no_train = trainable & ~i_ready & i_rx_locked;
    end
  end

  assign fail_sw = ext_fail & i_force_fail;
  assign fail_far = ext_fail & ~i_force_fail;
  assign fail_add = fail_no_lock | fail_no_train | fail_lost | fail_bip | fail_num | fail_align
                  | ext_fail;

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  logic retrain_nxt;
  logic [RT_W-1:0] rt_cnt_r;
  logic [RT_W-1:0] rt_cnt_nxt;
  logic retrain_start;
  logic link_down;
  logic tx_drop;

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
    // new attempt, or a link reset when no lane is left to train.
    retrain_start = (state_r == S_UP) && cause_up;
    if (restart) begin
      if (retrain_r) begin
        retrain_start = 1'b1;
        state_nxt = S_HOLD;
      end else if ((trainable & ~fail_add) == '0) begin
        state_nxt = S_RESET;
      end else begin
        state_nxt = S_HOLD;
      end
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

    // A clear by software wins over new failures of the same cycle; lanes that came back
    // leave the failed set at the retrain that takes them in, lanes the far end trains again
    // as soon as that is seen (a new failure of the same cycle wins). Link reset clears the
    // failures and the retrain count.
    failed_nxt = (failed_r & ~i_far_back) | fail_add;
    if (i_clear_failed) begin
      failed_nxt = '0;
    end else if ((state_r == S_UP) && retrain_start) begin
      failed_nxt = failed_nxt & ~i_return_set;
    end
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
    end else begin
      up_code = i_cause_code;
    end
  end

  always_comb begin : c_rs_code
    rs_code = RC_NONE;
    if (i_clear_failed) begin
      rs_code = RC_CLEAR_FAILED;
    end else if ((ext_fail & trainable & i_force_fail) != '0) begin
      rs_code = RC_FORCE_FAIL;
    end else if ((ext_fail & trainable) != '0) begin
      rs_code = RC_FAR_REQ;
    end else if (i_ts1_after_ts2) begin
      rs_code = RC_FAR_TS1;
    end else if ((state_r == S_ALIGN) && wd_exp) begin
      rs_code = RC_WATCHDOG;
    end else if ((state_r == S_ALIGN) ? lock_lost_any : lost_ready_any) begin
      rs_code = RC_LOCK_LOST;
    end
  end

  always_comb begin : c_cause
    cause_nxt = cause_r;
    if ((state_r == S_UP) && retrain_start) begin
      cause_nxt = up_code;
    end else if (restart && (rs_code != RC_NONE)) begin
      cause_nxt = rs_code;
    end
    if (i_link_disable) begin
      cause_nxt = RC_LINK_DISABLE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Transmit mode per physical lane
  // ---------------------------------------------------------------------------------------
  ltx_mode_e [NUM_PHY-1:0] tx_mode_nxt;

  // In data mode the lanes of the transmit map carry data (a lane failing while up still
  // carries the current flit during the drain), other training lanes stay in LIDLE so
  // that the far end keeps block lock on them, failed and disabled lanes are off.
  always_comb begin
    for (int p = 0; p < NUM_PHY; p++) begin
      tx_mode_nxt[p] = LTX_OFF;
      unique case (state_r)
        S_RESET: begin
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
      cause_r <= RC_NONE;
      failed_r <= '0;
      retrain_r <= 1'b0;
      rt_cnt_r <= '0;
      ph_cnt_r <= '0;
      ts2_cnt_r <= '0;
      join_cnt_r <= '0;
      att_cnt_r <= '0;
      wd_cnt_r <= '0;
      progress_r <= 1'b0;
      lrst_cnt_r <= '0;
      tx_mode_r <= {NUM_PHY{LTX_OFF}};
      link_rst_n_r <= 1'b0;
      lanes_up_r <= 1'b0;
      align_en_r <= 1'b0;
      been_up_r <= 1'b0;
      drop_sticky_r <= 1'b0;
      down_sticky_r <= 1'b0;
      evt_retrain_r <= 1'b0;
      evt_lane_fail_r <= 1'b0;
      evt_link_down_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      cause_r <= cause_nxt;
      failed_r <= failed_nxt;
      retrain_r <= retrain_nxt;
      rt_cnt_r <= rt_cnt_nxt;
      ph_cnt_r <= ph_cnt_nxt;
      ts2_cnt_r <= ts2_cnt_nxt;
      join_cnt_r <= join_cnt_nxt;
      att_cnt_r <= att_cnt_nxt;
      wd_cnt_r <= wd_cnt_nxt;
      progress_r <= progress_nxt;
      lrst_cnt_r <= lrst_cnt_nxt;
      tx_mode_r <= tx_mode_nxt;
      link_rst_n_r <= (state_r != S_RESET) && (lrst_cnt_r == '0);
      lanes_up_r <= ((state_r == S_UP) || (state_r == S_DRAIN)) && i_rx_aligned;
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
  assign o_retrain = retrain_r;
  assign o_state = state_r;
  assign o_failed = failed_r;
  assign o_fail_no_lock = fail_no_lock;
  assign o_fail_no_train = fail_no_train;
  assign o_fail_lost = fail_lost;
  assign o_fail_bip = fail_bip;
  assign o_fail_sw = fail_sw;
  assign o_fail_far = fail_far;
  assign o_fail_num = fail_num;
  assign o_fail_align = fail_align;
  assign o_failed_nxt = failed_nxt;
  // Lanes leaving the failed set other than by a software clear or a link reset.
  assign o_returned = (!i_clear_failed && (state_nxt != S_RESET)) ? (failed_r & ~failed_nxt) : '0;
  assign o_retrain_cause = cause_r;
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
  // A far-end return comes only while up or draining.
  a_far_back_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_far_back != '0) |-> (state_r inside {S_UP, S_DRAIN}));
  // A disabled link is held in link reset with every lane off.
  a_disable_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_link_disable, 2
  ) && $past(
      i_link_disable
  ) |-> (state_r == S_RESET) && !o_link_rst_n && (o_tx_mode == {NUM_PHY{LTX_OFF}}));
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_lane_chk
    // A lane fails in the up state only together with the move to the drain state, where
    // the current flit may still use it; elsewhere failed lanes are off.
    a_failed_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        failed_r[p]
    ) && !($past(
        state_r
    ) inside {S_RESET, S_DRAIN})) |-> (o_tx_mode[p] == LTX_OFF));
    a_disabled_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        !i_en_mask[p]
    ) && ($past(
        state_r
    ) inside {[S_HOLD : S_TS2_DONE]})) |-> (o_tx_mode[p] == LTX_OFF));
  end
`endif

endmodule
