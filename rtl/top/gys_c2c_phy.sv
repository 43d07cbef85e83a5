// gys_c2c_phy: lane-domain physical side of gys_c2c.
//
// Function: link training, lane repair and retrain (gys_train), striping, alignment markers,
//           SKIP and deskew (gys_mlane), and one PCS per physical lane, data lanes and spare
//           (gys_pcs: scrambler, PRBS, block lock, loopback clock switch and the elastic
//           buffer from the lane's receive clock into the lane clock). Gathers the physical
//           side's lane events.
// Latency:  that of the units (their pages); this block adds no register.
// Handshakes: valid/ready on the transmit rows from the framer (ready follows the lane
//           modes); the receive rows to the link layer have valid only. One block per lane
//           per lane cycle to the PHY, no handshake; i_phy_rx_valid marks a receive word.
//           The lane-repair reports to the sideband's crossing wait on its write ready.
// Clocks:   i_clk (the transmit lane clock); i_phy_rx_clk[p] inside each gys_pcs up to its
//           elastic buffer. i_rst_n is the block reset of the lane domain.
module gys_c2c_phy #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned DESKEW_DEPTH = 16,
    parameter logic [7:0] CFG_ID = 8'h77,
    // Derived; not to be overridden.
    parameter int unsigned ROW_W = 64 * NUM_LANES
) (
    // Clock and reset (lane clock, block reset)
    input logic i_clk,
    input logic i_rst_n,
    // Tuning values and link controls from the register unit (lane domain)
    input gys_pkg::lane_cfg_t i_lane_cfg,
    input logic i_sw_retrain,
    input logic [NUM_LANES:0] i_force_fail,
    input logic i_clear_failed,
    input logic i_link_disable,
    // Error injection from the register unit (single-cycle pulses)
    input logic [NUM_LANES:0] i_inj_bit_flip,
    input logic [6:0] i_inj_bit,
    input logic [NUM_LANES:0] i_inj_prbs_err,
    // Lane repair, lane side of the sideband's crossings
    input logic i_far_fail_valid,
    input logic [gys_pkg::LANE_ID_W-1:0] i_far_fail_lane,
    input gys_pkg::lsg_t i_far_fail_lsg,
    output logic o_fail_report_valid,
    output logic [gys_pkg::LANE_ID_W-1:0] o_fail_report_lane,
    output gys_pkg::lsg_t o_fail_report_lsg,
    input logic i_fail_report_ready,
    // Link control with the link layer
    output logic o_link_rst_n,
    output logic o_lanes_up,
    output logic o_tx_up,
    output logic o_retrain,
    input logic i_retrain_req,
    input logic i_far_reset,
    input logic i_progress,
    // Transmit rows from the framer
    input logic i_tx_row_valid,
    output logic o_tx_row_ready,
    input logic [ROW_W-1:0] i_tx_row_data,
    input logic i_tx_row_first,
    // Receive rows to the receive check
    output logic o_rx_row_valid,
    output logic [ROW_W-1:0] o_rx_row_data,
    output logic o_rx_row_first,
    // PHY transmit, per physical lane, in i_clk
    output logic [NUM_LANES:0][63:0] o_phy_tx_data,
    output gys_pkg::sync_hdr_t [NUM_LANES:0] o_phy_tx_hdr,
    input logic [NUM_LANES:0] i_phy_tx_ready,
    // PHY receive, per physical lane, in that lane's recovered clock
    input logic [NUM_LANES:0] i_phy_rx_clk,
    input logic [NUM_LANES:0] i_phy_rx_valid,
    input logic [NUM_LANES:0][63:0] i_phy_rx_data,
    input logic [NUM_LANES:0][1:0] i_phy_rx_hdr,
    input logic [NUM_LANES:0] i_phy_sig_det,
    // Status to the management side (lane domain)
    output logic [3:0] o_train_state,
    output gys_pkg::width_e o_tx_width,
    output gys_pkg::width_e o_rx_width,
    output logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] o_tx_map,
    output logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] o_rx_map,
    output logic [NUM_LANES:0] o_lane_failed,
    output gys_pkg::lane_fail_e [NUM_LANES:0] o_lane_fail_reason,
    output logic [NUM_LANES:0] o_rx_locked,
    output logic [NUM_LANES:0] o_prbs_locked,
    output gys_pkg::retrain_cause_e o_retrain_cause,
    output logic o_tx_ready_drop_sticky,
    output logic o_link_down_sticky,
    // FEC mode of the link (lane domain): on, this end's offer, the far end's offer
    output logic o_fec_mode,
    output logic o_fec_offer,
    output logic o_fec_far_offer,
    // PRBS wrong-bit counts per physical lane and their clear (lane domain; gys_pcs)
    input logic [NUM_LANES:0] i_prbs_cnt_clr,
    output logic [NUM_LANES:0] o_prbs_cnt_busy,
    output logic [NUM_LANES:0][15:0] o_prbs_cnt,
    // Lane events of the physical side; the link layer's fields stay zero
    output gys_evt_pkg::evt_lane_t o_evt_lane
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // VC, replay, receive buffer, trace and counter values are not parameters of this block:
  // legal stand-ins are passed for them.
  localparam bit PARAMS_OK = gys_cfg_pkg::params_ok(
      NUM_LANES, 1, ROW_W, 64, 32768, 64, 8, DESKEW_DEPTH
  );

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_c2c_phy: NUM_LANES or DESKEW_DEPTH out of range");
  end
  if (ROW_W != 64 * NUM_LANES) begin : g_bad_derived
    $error("gys_c2c_phy: derived parameter ROW_W must not be overridden");
  end

  localparam int unsigned NUM_PHY = NUM_LANES + 1;

  // ---------------------------------------------------------------------------------------
  // Training, multi-lane striping and deskew
  // ---------------------------------------------------------------------------------------
  gys_pkg::ltx_mode_e [NUM_LANES:0] tx_mode;
  logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] tx_ts_log_lane;
  logic [gys_pkg::MAX_PHY-1:0] tx_ts_rx_good;
  gys_pkg::lsg_t tx_ts_lsg;
  logic rx_align_en;
  logic [15:0] rx_am_interval;
  logic [NUM_LANES:0] rx_invert;
  logic [NUM_LANES:0] rx_ts_valid;
  gys_pkg::ts_blk_t [NUM_LANES:0] rx_ts;
  logic [NUM_LANES:0] rx_ts_inv;
  logic [NUM_LANES:0] rx_far_wait;
  logic rx_aligned;
  logic evt_align_lost;
  logic [NUM_LANES:0] align_bad;  // lanes named by an alignment loss
  logic [NUM_LANES:0] align_no_am;  // lanes without an AM at the watchdog
  logic [NUM_LANES-1:0] evt_bip_err;
  logic [NUM_LANES-1:0][3:0] bip_err_bits;
  logic [NUM_LANES-1:0] evt_deskew_ovf;
  logic [NUM_LANES-1:0] evt_am_bad;
  logic [NUM_LANES:0] evt_bad_blk;
  logic [2:0] evt_train;
  logic [NUM_LANES:0][63:0] tx_blk_data;
  gys_pkg::sync_hdr_t [NUM_LANES:0] tx_blk_hdr;
  logic [NUM_LANES:0] rx_blk_valid;
  logic [NUM_LANES:0][63:0] rx_blk_data;
  gys_pkg::sync_hdr_t [NUM_LANES:0] rx_blk_hdr;
  logic [NUM_LANES:0][6:0] evt_pcs;
  logic [NUM_LANES:0] evt_lock_lost;
  logic [NUM_LANES:0] evt_inj_bit_flip;

  gys_train #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_train (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_lane_cfg),
      .i_sw_retrain          (i_sw_retrain),
      .i_force_fail          (i_force_fail),
      .i_clear_failed        (i_clear_failed),
      .i_link_disable        (i_link_disable),
      .i_far_fail_valid      (i_far_fail_valid),
      .i_far_fail_lane       (i_far_fail_lane),
      .i_far_fail_lsg        (i_far_fail_lsg),
      .i_phy_tx_ready        (i_phy_tx_ready),
      .i_rx_locked           (o_rx_locked),
      .i_evt_lock_lost       (evt_lock_lost),
      .i_phy_sig_det         (i_phy_sig_det),
      .i_rx_ts_valid         (rx_ts_valid),
      .i_rx_ts               (rx_ts),
      .i_rx_ts_inv           (rx_ts_inv),
      .i_rx_far_wait         (rx_far_wait),
      .i_rx_aligned          (rx_aligned),
      .i_evt_align_lost      (evt_align_lost),
      .i_evt_bip_err         (evt_bip_err),
      .i_bip_err_bits        (bip_err_bits),
      .i_align_bad           (align_bad),
      .i_align_no_am         (align_no_am),
      .i_retrain_req         (i_retrain_req),
      .i_far_reset           (i_far_reset),
      .i_progress            (i_progress),
      .o_tx_mode             (tx_mode),
      .o_tx_width            (o_tx_width),
      .o_tx_map              (o_tx_map),
      .o_tx_ts_log_lane      (tx_ts_log_lane),
      .o_tx_ts_rx_good       (tx_ts_rx_good),
      .o_tx_ts_lsg           (tx_ts_lsg),
      .o_rx_width            (o_rx_width),
      .o_rx_map              (o_rx_map),
      .o_rx_align_en         (rx_align_en),
      .o_rx_am_interval      (rx_am_interval),
      .o_rx_invert           (rx_invert),
      .o_link_rst_n          (o_link_rst_n),
      .o_lanes_up            (o_lanes_up),
      .o_tx_up               (o_tx_up),
      .o_retrain             (o_retrain),
      .o_state               (o_train_state),
      .o_lane_failed         (o_lane_failed),
      .o_lane_fail_reason    (o_lane_fail_reason),
      .o_retrain_cause       (o_retrain_cause),
      .o_fail_report_valid   (o_fail_report_valid),
      .o_fail_report_lane    (o_fail_report_lane),
      .o_fail_report_lsg     (o_fail_report_lsg),
      .i_fail_report_ready   (i_fail_report_ready),
      .o_tx_ready_drop_sticky(o_tx_ready_drop_sticky),
      .o_link_down_sticky    (o_link_down_sticky),
      .o_fec_mode            (o_fec_mode),
      .o_fec_offer           (o_fec_offer),
      .o_fec_far_offer       (o_fec_far_offer),
      .o_evt_retrain         (evt_train[0]),
      .o_evt_lane_fail       (evt_train[1]),
      .o_evt_link_down       (evt_train[2])
  );

  gys_mlane #(
      .NUM_LANES   (NUM_LANES),
      .DESKEW_DEPTH(DESKEW_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_mlane (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_lane_cfg),
      .i_tx_mode       (tx_mode),
      .i_tx_width      (o_tx_width),
      .i_tx_map        (o_tx_map),
      .i_tx_ts_log_lane(tx_ts_log_lane),
      .i_tx_ts_rx_good (tx_ts_rx_good),
      .i_tx_ts_lsg     (tx_ts_lsg),
      .i_rx_width      (o_rx_width),
      .i_rx_map        (o_rx_map),
      .i_rx_align_en   (rx_align_en),
      .i_rx_am_interval(rx_am_interval),
      .i_fec_offer     (o_fec_offer),
      .i_fec_mode      (o_fec_mode),
      .i_row_valid     (i_tx_row_valid),
      .o_row_ready     (o_tx_row_ready),
      .i_row_data      (i_tx_row_data),
      .i_row_first     (i_tx_row_first),
      .o_tx_blk_data   (tx_blk_data),
      .o_tx_blk_hdr    (tx_blk_hdr),
      .i_rx_blk_valid  (rx_blk_valid),
      .i_rx_blk_data   (rx_blk_data),
      .i_rx_blk_hdr    (rx_blk_hdr),
      .o_row_valid     (o_rx_row_valid),
      .o_row_data      (o_rx_row_data),
      .o_row_first     (o_rx_row_first),
      .o_rx_ts_valid   (rx_ts_valid),
      .o_rx_ts         (rx_ts),
      .o_rx_ts_inv     (rx_ts_inv),
      .o_rx_far_wait   (rx_far_wait),
      .o_rx_aligned    (rx_aligned),
      .o_evt_align_lost(evt_align_lost),
      .o_evt_bip_err   (evt_bip_err),
      .o_bip_err_bits  (bip_err_bits),
      .o_evt_deskew_ovf(evt_deskew_ovf),
      .o_evt_am_bad    (evt_am_bad),
      .o_evt_bad_ctrl  (evt_bad_blk),
      .o_align_bad     (align_bad),
      .o_align_no_am   (align_no_am)
  );

  // ---------------------------------------------------------------------------------------
  // PCS, one per physical lane (data lanes and spare)
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_pcs
    gys_pkg::prbs_mode_e prbs_mode;

    assign prbs_mode = i_lane_cfg.prbs_lanes[p] ? i_lane_cfg.prbs_mode : gys_pkg::PRBS_OFF;

    gys_pcs u_pcs (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_tx_invert       (i_lane_cfg.tx_invert[p]),
        .i_rx_invert       (rx_invert[p]),
        .i_prbs_mode       (prbs_mode),
        .i_prbs_err_inject (i_inj_prbs_err[p]),
        .i_loopback        (i_lane_cfg.loopback[p]),
        .i_inj_bit_flip    (i_inj_bit_flip[p]),
        .i_inj_bit_idx     (i_inj_bit),
        .i_tx_blk_data     (tx_blk_data[p]),
        .i_tx_blk_hdr      (tx_blk_hdr[p]),
        .o_phy_tx_data     (o_phy_tx_data[p]),
        .o_phy_tx_hdr      (o_phy_tx_hdr[p]),
        .i_phy_rx_clk      (i_phy_rx_clk[p]),
        .i_phy_rx_valid    (i_phy_rx_valid[p]),
        .i_phy_rx_data     (i_phy_rx_data[p]),
        .i_phy_rx_hdr      (i_phy_rx_hdr[p]),
        .i_phy_sig_det     (i_phy_sig_det[p]),
        .o_rx_blk_valid    (rx_blk_valid[p]),
        .o_rx_blk_data     (rx_blk_data[p]),
        .o_rx_blk_hdr      (rx_blk_hdr[p]),
        .o_rx_locked       (o_rx_locked[p]),
        .o_prbs_locked     (o_prbs_locked[p]),
        .o_evt_hdr_err     (evt_pcs[p][0]),
        .o_evt_lock_gained (evt_pcs[p][1]),
        .o_evt_lock_lost   (evt_lock_lost[p]),
        .o_evt_skip_ins    (evt_pcs[p][3]),
        .o_evt_skip_del    (evt_pcs[p][4]),
        .o_evt_eb_err      (evt_pcs[p][5]),
        .o_evt_prbs_err    (evt_pcs[p][6]),
        .o_evt_inj_bit_flip(evt_inj_bit_flip[p]),
        .i_prbs_cnt_clr    (i_prbs_cnt_clr[p]),
        .o_prbs_cnt_busy   (o_prbs_cnt_busy[p]),
        .o_prbs_cnt        (o_prbs_cnt[p])
    );

    assign evt_pcs[p][2] = evt_lock_lost[p];
  end

  // ---------------------------------------------------------------------------------------
  // Events. Fields of absent lanes stay zero.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_evt_lane
    o_evt_lane            = '0;
    o_evt_lane.align_lost = evt_align_lost;
    o_evt_lane.retrain    = evt_train[0];
    o_evt_lane.lane_fail  = evt_train[1];
    o_evt_lane.link_down  = evt_train[2];
    for (int p = 0; p < NUM_PHY; p++) begin
      o_evt_lane.hdr_err[p]      = evt_pcs[p][0];
      o_evt_lane.lock_gained[p]  = evt_pcs[p][1];
      o_evt_lane.lock_lost[p]    = evt_pcs[p][2];
      o_evt_lane.skip_ins[p]     = evt_pcs[p][3];
      o_evt_lane.skip_del[p]     = evt_pcs[p][4];
      o_evt_lane.eb_err[p]       = evt_pcs[p][5];
      o_evt_lane.prbs_err[p]     = evt_pcs[p][6];
      o_evt_lane.bad_blk[p]      = evt_bad_blk[p];
      o_evt_lane.inj_bit_flip[p] = evt_inj_bit_flip[p];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      o_evt_lane.bip_err[l]    = evt_bip_err[l];
      o_evt_lane.deskew_ovf[l] = evt_deskew_ovf[l];
      o_evt_lane.am_bad[l]     = evt_am_bad[l];
    end
  end

endmodule
