// gys_train: lane initialization and link control of one direction pair (lane clock).
//
// Function: holds the link in link reset while the PHY transmit ready is low on an enabled
//           lane; trains the enabled lanes that have not failed (TS1 with the good receive
//           lanes, polarity, join hold, width negotiation and lane map, TS2 numbering, receive
//           map, data mode and alignment); keeps the lanes up and retrains on the specified
//           causes (replay count, lock lost, BIP errors, alignment lost, alignment watchdog,
//           far-end TS1, software, a change of the enabled lanes), excluding failed lanes so
//           that the spare substitutes and the width degrades when no spare is left; keeps a
//           failure reason per failed lane; takes the link down after three retrains in a row
//           without lanes up and ACK progress; negotiates the FEC mode, with a link reset when
//           the far end's offer changed in a retrain (gys_train_fec). Unit page (train).
// Latency:  control outputs are registered: one cycle after the state that sets them. A
//           retrain cause reaches o_retrain in one cycle and the lanes leave data mode after
//           DRAIN_CYCLES; a transmit ready drop reaches o_link_rst_n in two cycles.
// Handshakes: none; i_sw_retrain acts on its rising edge, i_link_disable is a level; the other
//           inputs (software and far-end lane controls, i_evt_*) are single-cycle strobes, as
//           are o_evt_* and o_fail_report_valid; i_fail_report_ready is a level (a report
//           leaves only while it is high).
module gys_train #(
    parameter int unsigned NUM_LANES = 8,
    parameter logic [7:0]  CFG_ID    = 8'h77
) (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,
    // Tuning values and software commands
    input gys_pkg::lane_cfg_t i_cfg,
    input logic i_sw_retrain,
    input logic [NUM_LANES:0] i_force_fail,  // pulse per physical lane: fail it (software)
    input logic i_clear_failed,  // pulse: clear the failed lanes and retrain
    input logic i_link_disable,  // level: hold the link down, lanes off
    // Repair request from the far end (sideband): this end's transmit lane to fail
    input logic i_far_fail_valid,
    input logic [gys_pkg::LANE_ID_W-1:0] i_far_fail_lane,
    input gys_pkg::lsg_t i_far_fail_lsg,  // this end's generation as the far end saw it
    // PHY and PCS status per physical lane
    input logic [NUM_LANES:0] i_phy_tx_ready,
    input logic [NUM_LANES:0] i_rx_locked,
    input logic [NUM_LANES:0] i_evt_lock_lost,
    input logic [NUM_LANES:0] i_phy_sig_det,  // asynchronous, PHY signal detect
    // From gys_mlane
    input logic [NUM_LANES:0] i_rx_ts_valid,
    input gys_pkg::ts_blk_t [NUM_LANES:0] i_rx_ts,
    input logic [NUM_LANES:0] i_rx_ts_inv,
    input logic [NUM_LANES:0] i_rx_far_wait,  // the far end sends wait LIDLE on the lane
    input logic i_rx_aligned,
    input logic i_evt_align_lost,
    input logic [NUM_LANES-1:0] i_evt_bip_err,
    input logic [NUM_LANES-1:0][3:0] i_bip_err_bits,  // errored BIP-8 bits with the event
    input logic [NUM_LANES:0] i_align_bad,  // lanes named with i_evt_align_lost
    input logic [NUM_LANES:0] i_align_no_am,  // lanes without an AM at the head while hunting
    // From the link layer
    input logic i_retrain_req,
    input logic i_far_reset,
    input logic i_progress,
    // Lane control to gys_mlane and gys_pcs
    output gys_pkg::ltx_mode_e [NUM_LANES:0] o_tx_mode,
    output gys_pkg::width_e o_tx_width,
    output logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] o_tx_map,
    output logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] o_tx_ts_log_lane,
    output logic [gys_pkg::MAX_PHY-1:0] o_tx_ts_rx_good,
    output gys_pkg::lsg_t o_tx_ts_lsg,  // this end's lane-state generation, in every TS
    output gys_pkg::width_e o_rx_width,
    output logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] o_rx_map,
    output logic o_rx_align_en,
    output logic [15:0] o_rx_am_interval,  // the far end's AM interval, for the deskew
    output logic [NUM_LANES:0] o_rx_invert,
    // Link control
    output logic o_link_rst_n,
    output logic o_lanes_up,
    output logic o_tx_up,
    output logic o_retrain,
    // FEC: this end's offer (to gys_mlane's TS), the link's mode, the far end's offer (status)
    output logic o_fec_offer,
    output logic o_fec_mode,
    output logic o_fec_far_offer,
    // Status and events
    output logic [3:0] o_state,
    output logic [NUM_LANES:0] o_lane_failed,
    output gys_pkg::lane_fail_e [NUM_LANES:0] o_lane_fail_reason,
    output gys_pkg::retrain_cause_e o_retrain_cause,
    // Repair request to the far end (sideband): the far end's transmit lane that failed here
    output logic o_fail_report_valid,
    output logic [gys_pkg::LANE_ID_W-1:0] o_fail_report_lane,
    output gys_pkg::lsg_t o_fail_report_lsg,
    input logic i_fail_report_ready,  // the report crossing has room (level)
    output logic o_tx_ready_drop_sticky,
    output logic o_link_down_sticky,
    output logic o_evt_retrain,
    output logic o_evt_lane_fail,
    output logic o_evt_link_down
);

  import gys_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam int unsigned PIDX_W = $clog2(NUM_PHY);
  localparam logic [3:0] STATE_RESET = 4'd0;  // o_state of link reset (gys_train_fsm S_RESET)
  localparam logic [3:0] STATE_UP = 4'd8;  // o_state of the up state (gys_train_fsm S_UP)

  generate
    if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) && gys_cfg_pkg::is_pow2(
            NUM_LANES
        ))) begin : g_bad_param
      $error("gys_train: NUM_LANES must be a power of two in 2..MAX_LANES");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Lane sets
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] en_mask;
  logic [NUM_PHY-1:0] en_d_r;
  logic en_change;
  logic [NUM_PHY-1:0] trainable;
  logic tx_ready_all;

  assign en_mask = i_cfg.lane_enable[NUM_PHY-1:0];
  assign tx_ready_all = &(i_phy_tx_ready | ~en_mask);

  // The enabled set is a link-reset field. A link reset with the lanes up (the link-init
  // handshake's, i_far_reset) changes it outside S_RESET: the state machine then retrains, or
  // restarts the attempt, on the new set, and the generation steps so that the far end takes
  // back the lanes this end had not trained.
  assign en_change = (en_mask != en_d_r) && (o_state != STATE_RESET);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_d_r <= '0;
    end else begin
      en_d_r <= en_mask;
    end
  end

  // Tuning fields used by gys_pcs, gys_mlane and gys_fec only (this end's AM and SKIP
  // intervals, transmit polarity, loopback, PRBS, the uncorrectable-flit interrupt), and the
  // lane-enable bits above NUM_LANES at smaller configurations.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.am_interval, i_cfg.skip_interval, i_cfg.lane_enable, i_cfg.tx_invert,
                        i_cfg.loopback, i_cfg.prbs_mode, i_cfg.prbs_lanes, i_cfg.fec_unc_thresh,
                        i_cfg.fec_unc_win};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Per-lane receive trackers
  // ---------------------------------------------------------------------------------------
  logic lane_clear;
  logic pol_en;
  logic [NUM_PHY-1:0] lane_ready;
  logic [NUM_PHY-1:0][LANE_ID_W-1:0] lane_far_phy;
  logic [NUM_PHY-1:0][MAX_PHY-1:0] lane_far_good;
  logic [NUM_PHY-1:0] lane_ts1;
  logic [NUM_PHY-1:0] lane_ts1_any;
  logic [NUM_PHY-1:0] lane_ts;
  lsg_t [NUM_PHY-1:0] lane_ts_lsg;
  logic [NUM_PHY-1:0] lane_ts_fec;
  logic [NUM_PHY-1:0] lane_silent;
  logic [NUM_PHY-1:0] lane_ts2_seen;
  logic [NUM_PHY-1:0] lane_ts2_join;
  logic [NUM_PHY-1:0] lane_ts2_ok;
  logic [NUM_PHY-1:0][LANE_ID_W-1:0] lane_ts2_log;
  width_e [NUM_PHY-1:0] lane_ts2_width;
  logic [NUM_PHY-1:0][TS_AM_W-1:0] lane_ts2_am_int;

  for (genvar p = 0; p < NUM_PHY; p++) begin : g_lane
    gys_train_lane #(
        .NUM_LANES(NUM_LANES),
        .CFG_ID   (CFG_ID)
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_clear        (lane_clear),
        .i_pol_en       (pol_en),
        .i_rx_locked    (i_rx_locked[p]),
        .i_ts_valid     (i_rx_ts_valid[p]),
        .i_ts           (i_rx_ts[p]),
        .i_ts_inv       (i_rx_ts_inv[p]),
        .o_ready        (lane_ready[p]),
        .o_far_phy      (lane_far_phy[p]),
        .o_far_rx_good  (lane_far_good[p]),
        .o_ts1_pulse    (lane_ts1[p]),
        .o_ts_pulse     (lane_ts[p]),
        .o_ts1_any_pulse(lane_ts1_any[p]),
        .o_ts_lsg       (lane_ts_lsg[p]),
        .o_ts_fec       (lane_ts_fec[p]),
        .o_silent       (lane_silent[p]),
        .o_ts2_seen     (lane_ts2_seen[p]),
        .o_ts2_join     (lane_ts2_join[p]),
        .o_ts2_ok       (lane_ts2_ok[p]),
        .o_ts2_log      (lane_ts2_log[p]),
        .o_ts2_width    (lane_ts2_width[p]),
        .o_ts2_am_int   (lane_ts2_am_int[p]),
        .o_rx_invert    (o_rx_invert[p])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Set status, registered: ready lanes, good receive set (far-end numbering), the far end's
  // reported good set (AND over the ready lanes, so a lane dropping out is never used) and
  // the far end's TS2 (it has settled its width).
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] rdy_now;
  logic [MAX_PHY-1:0] good_live;
  logic [NUM_PHY-1:0] far_and;
  logic ts2_join_any;
  logic [NUM_PHY-1:0] ready_r;
  logic [NUM_PHY-1:0] was_ready_r;
  logic [NUM_PHY-1:0] far_good_r;
  logic ts2_join_r;
  logic [MAX_PHY-1:0] rx_good_r;
  logic rx_good_upd;

  // Once the far end sends TS2 its good set is frozen and carried by the TS2; lanes with a
  // shorter path may show TS2 while others still show older TS1, so only the TS2 lanes count.
  logic [NUM_PHY-1:0] far_src;

  always_comb begin
    rdy_now = lane_ready & trainable;
    far_src = rdy_now;
    if ((rdy_now & lane_ts2_seen) != '0) begin
      far_src = rdy_now & lane_ts2_seen;
    end
    good_live = '0;
    far_and   = '1;
    for (int q = 0; q < NUM_PHY; q++) begin
      for (int p = 0; p < NUM_PHY; p++) begin
        if (rdy_now[q] && (32'(lane_far_phy[q]) == p)) begin
          good_live[p] = 1'b1;
        end
      end
      if (far_src[q]) begin
        far_and = far_and & lane_far_good[q][NUM_PHY-1:0];
      end
    end
    if (far_src == '0) begin
      far_and = '0;
    end
    ts2_join_any = |(lane_ts2_join & rdy_now);
  end

  // ---------------------------------------------------------------------------------------
  // Transmit width and map
  // ---------------------------------------------------------------------------------------
  logic map_start;
  logic map_valid;
  logic map_none;
  logic [NUM_PHY-1:0] tx_used;

  gys_train_txmap #(
      .NUM_LANES(NUM_LANES)
  ) u_txmap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (map_start),
      .i_usable  (far_good_r & trainable & ready_r),
      .o_valid   (map_valid),
      .o_none    (map_none),
      .o_width   (o_tx_width),
      .o_used    (tx_used),
      .o_map     (o_tx_map),
      .o_log_lane(o_tx_ts_log_lane)
  );

  // ---------------------------------------------------------------------------------------
  // Receive map from TS2, latched when the numbering is consistent
  // ---------------------------------------------------------------------------------------
  logic rxm_consistent;
  width_e rxm_width;
  logic [NUM_PHY-1:0] rxm_used;
  logic [NUM_LANES-1:0][LANE_ID_W-1:0] rxm_map;
  logic rx_latch;
  logic rx_keep;
  width_e rx_width_r;
  logic [NUM_PHY-1:0] rx_used_r;
  logic [NUM_LANES-1:0][LANE_ID_W-1:0] rx_map_r;
  logic [TS_AM_W-1:0] rxm_am_int;
  logic [TS_AM_W-1:0] rx_am_int_r;

  gys_train_rxmap #(
      .NUM_LANES(NUM_LANES)
  ) u_rxmap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ok        (lane_ts2_ok & trainable),
      .i_log       (lane_ts2_log),
      .i_width     (lane_ts2_width),
      .o_consistent(rxm_consistent),
      .o_width     (rxm_width),
      .o_used      (rxm_used),
      .o_map       (rxm_map)
  );

  // The far end's AM interval, latched with the receive map: the field of the TS2 on the lane
  // that carries logical lane 0. Every lane of the far end sends the same value, taken from
  // its AM_INTERVAL at its link reset, so the deskew counts the far end's interval, which
  // need not be this end's.
  always_comb begin : c_rxm_am
    rxm_am_int = '0;
    for (int p = 0; p < NUM_PHY; p++) begin
      if (32'(rxm_map[0]) == p) begin
        rxm_am_int = lane_ts2_am_int[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // BIP monitor (lanes up only), failing physical lanes
  // ---------------------------------------------------------------------------------------
  logic bip_en;
  logic [NUM_LANES-1:0] bip_fail;
  logic [NUM_PHY-1:0] bip_fail_phy;

  gys_train_bip #(
      .NUM_LANES(NUM_LANES)
  ) u_bip (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (bip_en),
      .i_bip_thresh  (i_cfg.bip_thresh),
      .i_evt_bip_err (i_evt_bip_err),
      .i_bip_err_bits(i_bip_err_bits),
      .o_fail        (bip_fail)
  );

  always_comb begin
    bip_fail_phy = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int p = 0; p < NUM_PHY; p++) begin
        if (bip_fail[l] && (32'(rx_map_r[l]) == p) && (l < (1 << rx_width_r))) begin
          bip_fail_phy[p] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Retrain causes while up (lane failures are passed as lane sets)
  // ---------------------------------------------------------------------------------------
  logic sw_d_r;
  logic c_align;
  logic c_sw;
  logic c_far_ts1;
  logic cause;
  retrain_cause_e cause_code;
  logic ts1_after_ts2;
  logic [NUM_PHY-1:0] far_fail;

  always_comb begin
    c_align = i_evt_align_lost || !i_rx_aligned;
    c_sw = i_sw_retrain && !sw_d_r;
    c_far_ts1 = (lane_ts1 & rx_used_r) != '0;
    // Replay count, software (rising edge), far-end TS1 on a lane in use, alignment lost.
    cause = i_retrain_req || c_sw || c_far_ts1 || c_align;
    if (i_retrain_req) begin
      cause_code = RC_REPLAY;
    end else if (c_sw) begin
      cause_code = RC_SW;
    end else if (c_far_ts1) begin
      cause_code = RC_FAR_TS1;
    end else begin
      cause_code = RC_ALIGN_LOST;
    end
    // The far end went back to TS1 after sending TS2: it restarted its attempt.
    ts1_after_ts2 = |(lane_ts1 & lane_ts2_seen & trainable);
  end

  // Far-end repair request, decoded to a physical lane (a lane number out of range is ignored),
  // taken only when its generation is current (gys_train_ctl).
  logic far_fail_ok;

  always_comb begin
    for (int p = 0; p < NUM_PHY; p++) begin
      far_fail[p] = far_fail_ok && (32'(i_far_fail_lane) == p);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Link state machine
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] fail_no_lock;
  logic [NUM_PHY-1:0] fail_no_train;
  logic [NUM_PHY-1:0] fail_lost;
  logic [NUM_PHY-1:0] fail_bip;
  logic [NUM_PHY-1:0] fail_sw;
  logic [NUM_PHY-1:0] fail_far;
  logic [NUM_PHY-1:0] fail_num;
  logic [NUM_PHY-1:0] fail_align;
  logic [NUM_PHY-1:0] failed_nxt;
  logic ret_now;
  logic [NUM_PHY-1:0] ret_set;
  logic [NUM_PHY-1:0] far_back;
  logic [NUM_PHY-1:0] returned;
  logic [NUM_PHY-1:0] align_fail;
  logic fec_reset;
  logic [NUM_PHY-1:0] fail_wait;

  gys_train_fsm #(
      .NUM_LANES(NUM_LANES)
  ) u_fsm (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_join_hold           (i_cfg.join_hold),
      .i_init_timeout        (i_cfg.init_timeout),
      .i_watchdog            (i_cfg.watchdog),
      .i_en_mask             (en_mask),
      .i_tx_ready_all        (tx_ready_all),
      .i_rx_locked           (i_rx_locked),
      .i_ready               (ready_r),
      .i_far_good            (far_good_r),
      .i_ts2_join            (ts2_join_r),
      .i_silent              (lane_silent),
      .i_ts1_after_ts2       (ts1_after_ts2),
      .i_map_valid           (map_valid),
      .i_map_none            (map_none),
      .i_tx_used             (tx_used),
      .i_rxm_consistent      (rxm_consistent),
      .i_rx_aligned          (i_rx_aligned),
      .i_cause               (cause),
      .i_cause_align         (c_align),
      .i_lock_lost_used      (i_evt_lock_lost & rx_used_r),
      .i_lock_lost           (i_evt_lock_lost),
      .i_lock_lost_ready     (i_evt_lock_lost & was_ready_r & trainable),
      .i_bip_fail            (bip_fail_phy),
      .i_progress            (i_progress),
      .i_far_reset           (i_far_reset),
      .i_en_change           (en_change),
      .i_fec_reset           (fec_reset),
      .i_link_disable        (i_link_disable),
      .i_clear_failed        (i_clear_failed),
      .i_force_fail          (i_force_fail),
      .i_far_fail            (far_fail),
      .i_rx_used             (rx_used_r),
      .i_fail_wait           (fail_wait),
      .i_return_now          (ret_now),
      .i_return_set          (ret_set),
      .i_far_back            (far_back),
      .i_cause_code          (cause_code),
      .i_ts2_ok              (lane_ts2_ok & trainable),
      .i_align_fail          (align_fail),
      .o_trainable           (trainable),
      .o_lane_clear          (lane_clear),
      .o_pol_en              (pol_en),
      .o_rx_good_upd         (rx_good_upd),
      .o_map_start           (map_start),
      .o_rx_latch            (rx_latch),
      .o_rx_keep             (rx_keep),
      .o_bip_en              (bip_en),
      .o_tx_mode             (o_tx_mode),
      .o_rx_align_en         (o_rx_align_en),
      .o_link_rst_n          (o_link_rst_n),
      .o_lanes_up            (o_lanes_up),
      .o_tx_up               (o_tx_up),
      .o_retrain             (o_retrain),
      .o_state               (o_state),
      .o_failed              (o_lane_failed),
      .o_fail_no_lock        (fail_no_lock),
      .o_fail_no_train       (fail_no_train),
      .o_fail_lost           (fail_lost),
      .o_fail_bip            (fail_bip),
      .o_fail_sw             (fail_sw),
      .o_fail_far            (fail_far),
      .o_fail_num            (fail_num),
      .o_fail_align          (fail_align),
      .o_failed_nxt          (failed_nxt),
      .o_returned            (returned),
      .o_retrain_cause       (o_retrain_cause),
      .o_tx_ready_drop_sticky(o_tx_ready_drop_sticky),
      .o_link_down_sticky    (o_link_down_sticky),
      .o_evt_retrain         (o_evt_retrain),
      .o_evt_lane_fail       (o_evt_lane_fail),
      .o_evt_link_down       (o_evt_link_down)
  );

  // ---------------------------------------------------------------------------------------
  // Failure reason per physical lane. The reason register follows the failed set of the state
  // machine: it loads from the same next-state terms in the same cycle, keeps the first
  // reason while the lane stays failed and clears with the set. Signal detect is synchronized
  // here; the PCS drops block lock only after its own synchronizer and the lock status
  // crossing, so a signal loss is already visible when the lock-loss failure arrives.
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] sig_det;
  lane_fail_e [NUM_PHY-1:0] reason_new;
  lane_fail_e [NUM_PHY-1:0] reason_nxt;
  lane_fail_e [NUM_PHY-1:0] reason_r;

  gys_sync #(
      .WIDTH(NUM_PHY)
  ) u_sig_det_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_phy_sig_det),
      .o_q    (sig_det)
  );

  // Several causes in one cycle: signal lost, lock lost, no lock, BIP, no TS exchange,
  // alignment, numbering timeout, software, far end.
  always_comb begin
    for (int p = 0; p < NUM_PHY; p++) begin
      reason_new[p] = LANE_FAIL_NONE;
      if ((fail_no_lock[p] || fail_lost[p]) && !sig_det[p]) begin
        reason_new[p] = LANE_FAIL_SIG_LOST;
      end else if (fail_lost[p]) begin
        reason_new[p] = LANE_FAIL_LOCK_LOST;
      end else if (fail_no_lock[p]) begin
        reason_new[p] = LANE_FAIL_NO_LOCK;
      end else if (fail_bip[p]) begin
        reason_new[p] = LANE_FAIL_BIP;
      end else if (fail_no_train[p]) begin
        reason_new[p] = LANE_FAIL_NO_TRAIN;
      end else if (fail_align[p]) begin
        reason_new[p] = LANE_FAIL_ALIGN;
      end else if (fail_num[p]) begin
        reason_new[p] = LANE_FAIL_NUM_TIMEOUT;
      end else if (fail_sw[p]) begin
        reason_new[p] = LANE_FAIL_SW_FORCE;
      end else if (fail_far[p]) begin
        reason_new[p] = LANE_FAIL_FAR_REQ;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PHY; p++) begin
      reason_nxt[p] = reason_r[p];
      if (!failed_nxt[p]) begin
        reason_nxt[p] = LANE_FAIL_NONE;
      end else if (!o_lane_failed[p]) begin
        reason_nxt[p] = reason_new[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_d_r <= 1'b0;
      reason_r <= {NUM_PHY{LANE_FAIL_NONE}};
      ready_r <= '0;
      was_ready_r <= '0;
      far_good_r <= '0;
      ts2_join_r <= 1'b0;
      rx_good_r <= '0;
      rx_width_r <= WIDTH_X1;
      rx_used_r <= '0;
      rx_map_r <= {NUM_LANES{LANE_UNUSED}};
      rx_am_int_r <= '0;
    end else begin
      sw_d_r <= i_sw_retrain;
      reason_r <= reason_nxt;
      ready_r <= rdy_now;
      // Lanes ready at some time in this attempt (lock loss events may trail the lock flag).
      was_ready_r <= lane_clear ? '0 : (was_ready_r | ready_r);
      far_good_r <= far_and;
      ts2_join_r <= ts2_join_any;
      if (lane_clear) begin
        rx_good_r <= '0;
      end else if (rx_good_upd) begin
        rx_good_r <= good_live;
      end
      if (rx_latch) begin
        rx_width_r <= rxm_width;
        rx_used_r <= rxm_used;
        rx_map_r <= rxm_map;
        rx_am_int_r <= rxm_am_int;
      end else if (!rx_keep) begin
        // Outside data mode no lane is in use: causes that look at used lanes stay quiet.
        rx_used_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_tx_ts_rx_good = rx_good_r;
  assign o_rx_width = rx_width_r;
  assign o_rx_map = rx_map_r;
  assign o_rx_am_interval = {rx_am_int_r, TS_AM_LSB'(0)};
  assign o_lane_fail_reason = reason_r;

  // A lane failed for a reason that waits on the far end (not trained there, or its repair
  // request) sends the wait LIDLE instead of the plain one (the state machine's transmit
  // mode register): a far end that waits on this end as well then counts the lane for a
  // return, so the two cannot wait on each other for good. The reason loads in the edge the
  // lane fails, so the mode follows one cycle after, like every mode of a failed lane. A lane
  // no longer enabled (taken out at a link reset with the lanes up, its failed bit kept)
  // waits for nothing: it sends the plain LIDLE, so the far end does not count it.
  always_comb begin : c_fail_wait
    for (int p = 0; p < NUM_PHY; p++) begin
      fail_wait[p] = en_mask[p] && fail_waits_far(reason_r[p]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Alignment failures: a lane named at two alignment losses in a row (the state machine
  // takes it with the loss in the up state), or named by the deskew as never showing an AM
  // while hunting (the state machine takes it at a watchdog expiry while aligning). The last
  // named set clears at link reset.
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] named_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_link_rst_n) begin
      named_r <= '0;
    end else if (i_evt_align_lost) begin
      named_r <= i_align_bad;
    end
  end

  assign align_fail = (i_evt_align_lost ? (i_align_bad & named_r) : '0) | i_align_no_am;

  // ---------------------------------------------------------------------------------------
  // FEC negotiation: offer latched at the link reset, mode decided with the receive map; a
  // far-end offer that changed in a retrain asks the state machine for a link reset
  // ---------------------------------------------------------------------------------------
  gys_train_fec #(
      .NUM_LANES(NUM_LANES)
  ) u_fec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_reset   (o_state == STATE_RESET),
      .i_rx_latch     (rx_latch),
      .i_lanes_up     (o_lanes_up),
      .i_fec_req      (i_cfg.fec_req),
      .i_rxm_used     (rxm_used),
      .i_lane_fec     (lane_ts_fec),
      .o_fec_offer    (o_fec_offer),
      .o_fec_mode     (o_fec_mode),
      .o_fec_far_offer(o_fec_far_offer),
      .o_fec_reset    (fec_reset)
  );

  // ---------------------------------------------------------------------------------------
  // Fail reports and return to full width
  // ---------------------------------------------------------------------------------------
  // A lane in a TS mode sends a TS block this cycle (or a SKIP): gys_mlane builds it from the
  // mode and the generation of the same cycle.
  logic ts_tx;

  always_comb begin : c_ts_tx
    ts_tx = 1'b0;
    for (int p = 0; p < NUM_PHY; p++) begin
      ts_tx |= (o_tx_mode[p] == LTX_TS1) || (o_tx_mode[p] == LTX_TS2);
    end
  end


  gys_train_ctl #(
      .NUM_LANES(NUM_LANES)
  ) u_ctl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_en_mask          (en_mask),
      .i_failed           (o_lane_failed),
      .i_reason           (reason_r),
      .i_far_wait         (i_rx_far_wait),
      .i_far_phy          (lane_far_phy),
      .i_sig_det          (sig_det),
      .i_rx_locked        (i_rx_locked),
      .i_ts1_any          (lane_ts1_any),
      .i_ts               (lane_ts),
      .i_ts_lsg           (lane_ts_lsg),
      .i_up               (o_state == STATE_UP),
      .i_clear            (i_clear_failed || !o_link_rst_n),
      .i_sw_clear         (i_clear_failed),
      .i_link_reset       (o_state == STATE_RESET),
      .i_en_change        (en_change),
      .i_ts_tx            (ts_tx),
      .i_tx_width         (o_tx_width),
      .i_rx_width         (rx_width_r),
      .i_returned         (returned),
      .i_report_ready     (i_fail_report_ready),
      .o_return_now       (ret_now),
      .o_return_set       (ret_set),
      .o_far_back         (far_back),
      .i_far_fail_valid   (i_far_fail_valid),
      .i_far_fail_lsg     (i_far_fail_lsg),
      .o_far_fail_ok      (far_fail_ok),
      .o_lsg              (o_tx_ts_lsg),
      .o_fail_report_valid(o_fail_report_valid),
      .o_fail_report_lane (o_fail_report_lane),
      .o_fail_report_lsg  (o_fail_report_lsg)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A reason is given exactly for the failed lanes, and only a defined one.
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_reason_chk
    a_reason_failed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (reason_r[p] != LANE_FAIL_NONE) == o_lane_failed[p]);
    a_reason_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reason_r[p] <= LANE_FAIL_FAR_REQ);
    // The reason holds while the lane stays failed.
    a_reason_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        o_lane_failed[p]
    ) && o_lane_failed[p]) |-> $stable(
        reason_r[p]
    ));
  end
  // The good receive set names only physical lanes of this configuration.
  if (NUM_PHY < MAX_PHY) begin : g_good_chk
    a_rx_good_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_good_r[MAX_PHY-1:NUM_PHY] == '0);
  end
  // Lanes in use on receive are lanes of the receive map.
  a_rx_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_align_en |-> ($countones(
      rx_used_r
  ) == (1 << rx_width_r)));
  // In data mode the lanes in data mode are the transmit width.
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_mode_chk
    a_data_mode_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_tx_mode[p] == LTX_DATA) |-> $past(
        tx_used[p]
    ));
  end
  // The latched receive map puts every logical lane in use on a distinct physical lane,
  // and the transmit map does the same in data mode.
  for (genvar i = 0; i < NUM_LANES; i++) begin : g_map_chk
    a_rx_map_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_rx_align_en && (i < (1 << rx_width_r)))
        |-> (32'(rx_map_r[i]) <= NUM_LANES) && rx_used_r[rx_map_r[i][PIDX_W-1:0]]);
    a_tx_map_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_rx_align_en && (i < (1 << o_tx_width))) |-> tx_used[o_tx_map[i][PIDX_W-1:0]]);
    for (genvar j = i + 1; j < NUM_LANES; j++) begin : g_pair
      a_rx_map_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_rx_align_en && (j < (1 << rx_width_r))) |-> (rx_map_r[i] != rx_map_r[j]));
      a_tx_map_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_rx_align_en && (j < (1 << o_tx_width))) |-> (o_tx_map[i] != o_tx_map[j]));
    end
  end
`endif

endmodule
