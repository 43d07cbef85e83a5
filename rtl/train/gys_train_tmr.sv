// gys_train_tmr: timers of the gys_train state machine (lane clock).
//
// Function: phase counter (link reset length, hold, drain), TS2 mode cycles, join hold and
//           numbering wait, attempt timer and alignment watchdog (cycles not aligned in
//           S_ALIGN, then cycles of stable alignment in S_UP); gives their done and expiry
//           flags. Every counter restarts at a state change of gys_train_fsm (a restart counts
//           as one: it re-enters S_HOLD) and saturates.
// Latency:  the counters update every cycle from the current state and its next state; the
//           done flags are combinational from the counters; the expiry flags against the
//           tuning values are registered (one cycle late) and cleared in the cycle after a
//           state change, so a stale expiry never acts on the new state.
// Handshakes: none.
module gys_train_tmr (
    // Clock and reset
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Tuning values
    input  logic                        [15:0] i_join_hold,
    input  logic                        [19:0] i_init_timeout,
    input  logic                        [19:0] i_watchdog,
    // State machine
    input  gys_train_pkg::train_state_e        i_state,
    input  gys_train_pkg::train_state_e        i_state_nxt,
    input  logic                               i_restart,
    input  logic                               i_in_training,
    // Lane status
    input  logic                               i_tx_ready_all,
    input  logic                               i_rx_aligned,
    // Done and expiry flags
    output logic                               o_rst_done,
    output logic                               o_hold_done,
    output logic                               o_drain_done,
    output logic                               o_ts2_sent,
    output logic                               o_join_exp,
    output logic                               o_ts2_exp,
    output logic                               o_att_exp,
    output logic                               o_wd_exp,
    output logic                               o_stable
);

  import gys_train_pkg::*;

  localparam int unsigned PH_W = 8;
  localparam int unsigned TS2C_W = $clog2(TS2_TX_CYCLES + 1);
  localparam int unsigned JOIN_W = 16;
  localparam int unsigned ATT_W = 20;
  localparam int unsigned WD_W = 21;

  generate
    if (!((HOLD_CYCLES < (1 << PH_W)) && (DRAIN_CYCLES < (1 << PH_W))
          && (LINK_RST_CYCLES < (1 << PH_W)))) begin : g_bad_timer
      $error("gys_train_tmr: fixed timers exceed the phase counter");
    end
    if (TS2_WAIT_MIN >= (1 << JOIN_W)) begin : g_bad_wait
      $error("gys_train_tmr: TS2_WAIT_MIN exceeds the join counter");
    end
  endgenerate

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

  // A restart re-enters the hold state, so it counts as a state change for the timers.
  assign state_chg = (i_state_nxt != i_state) || i_restart;

  // Phase counter: link reset length (restarts while transmit ready is low), hold, drain.
  always_comb begin
    ph_cnt_nxt = ph_cnt_r;
    if (state_chg || ((i_state == S_RESET) && !i_tx_ready_all)) begin
      ph_cnt_nxt = '0;
    end else if (ph_cnt_r != '1) begin
      ph_cnt_nxt = ph_cnt_r + PH_W'(1);
    end
  end

  // TS2 mode cycles, from the settle state on.
  always_comb begin
    ts2_cnt_nxt = ts2_cnt_r;
    if (i_state == S_SETTLE) begin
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
    if (!i_in_training || (state_chg && (i_state_nxt == S_HOLD))) begin
      att_cnt_nxt = '0;
    end else if (att_cnt_r != '1) begin
      att_cnt_nxt = att_cnt_r + ATT_W'(1);
    end
  end

  // Alignment watchdog: cycles not aligned in data mode (S_ALIGN), then cycles of stable
  // alignment after lanes up (S_UP), saturating.
  always_comb begin
    wd_cnt_nxt = wd_cnt_r;
    if (state_chg || ((i_state == S_ALIGN) && i_rx_aligned)) begin
      wd_cnt_nxt = '0;
    end else if (wd_cnt_r != '1) begin
      wd_cnt_nxt = wd_cnt_r + WD_W'(1);
    end
  end

  // Expiry flags against the tuning values, registered to keep the wide compares off the
  // next-state path.
  logic join_exp_r;
  logic att_exp_r;
  logic wd_exp_r;
  logic stable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ph_cnt_r   <= '0;
      ts2_cnt_r  <= '0;
      join_cnt_r <= '0;
      att_cnt_r  <= '0;
      wd_cnt_r   <= '0;
      join_exp_r <= 1'b0;
      att_exp_r  <= 1'b0;
      wd_exp_r   <= 1'b0;
      stable_r   <= 1'b0;
    end else begin
      ph_cnt_r   <= ph_cnt_nxt;
      ts2_cnt_r  <= ts2_cnt_nxt;
      join_cnt_r <= join_cnt_nxt;
      att_cnt_r  <= att_cnt_nxt;
      wd_cnt_r   <= wd_cnt_nxt;
      join_exp_r <= !state_chg && (join_cnt_r >= i_join_hold);
      att_exp_r  <= !state_chg && (att_cnt_r >= i_init_timeout);
      wd_exp_r   <= !state_chg && (wd_cnt_r >= {1'b0, i_watchdog});
      stable_r   <= !state_chg && (wd_cnt_r >= {i_watchdog, 1'b0});
    end
  end

  assign o_rst_done   = i_tx_ready_all && (ph_cnt_r >= PH_W'(LINK_RST_CYCLES));
  assign o_hold_done  = (ph_cnt_r >= PH_W'(HOLD_CYCLES - 1));
  assign o_drain_done = (ph_cnt_r >= PH_W'(DRAIN_CYCLES - 1));
  assign o_ts2_sent   = (ts2_cnt_r == TS2C_W'(TS2_TX_CYCLES));
  assign o_join_exp   = join_exp_r;
  assign o_ts2_exp    = join_exp_r && (join_cnt_r >= JOIN_W'(TS2_WAIT_MIN));
  assign o_att_exp    = att_exp_r;
  assign o_wd_exp     = wd_exp_r && !i_rx_aligned;
  assign o_stable     = stable_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every counter restarts at a state change (except the TS2 mode count, which restarts in
  // the settle state), and no expiry flag is set in the cycle after a state change.
  a_ph_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_chg |=> (ph_cnt_r == '0));
  a_join_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_chg |=> (join_cnt_r == '0));
  a_exp_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_chg |=> !join_exp_r && !att_exp_r && !wd_exp_r && !stable_r);
  // The TS2 mode count never passes its end.
  a_ts2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts2_cnt_r <= TS2C_W'(TS2_TX_CYCLES));
`endif

endmodule
