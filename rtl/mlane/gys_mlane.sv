// gys_mlane: multi-lane striping, markers and deskew.
//
// Function: transmit (gys_mlane_tx): per physical lane LIDLE, TS1/TS2 (TS1F/TS2F while this
//           end offers FEC), striped data with AM and SKIP, off or wait LIDLE; null idle flits
//           where gys_replay offers no flit (their line form in FEC mode). Receive:
//           classification (good and damaged AMs kept) and TS decode per physical lane
//           (gys_mlane_rx_class), lane map, SKIP removal, deskew FIFOs and AM alignment with
//           the AM check, BIP-8 check and errored-bit count per lane (gys_mlane_deskew),
//           destriping into rows (gys_mlane_destripe). SKIP blocks never reach the deskew
//           FIFOs, so a SKIP deleted or repeated on one lane changes nothing downstream.
//           AM_BAD leaves 1 lane cycle, the BIP event and count 2, after the AM check.
// Latency:  transmit 1 lane cycle, row transfer to o_tx_blk. Receive 2 lane cycles from
//           i_rx_blk of the latest lane to o_row_valid at full width (classification
//           register, row register), plus the block times that complete the row at smaller
//           widths.
// Handshakes: o_row_ready pulls transmit rows (see gys_mlane_tx); receive rows have no
//           backpressure. Events are single-cycle pulses.
module gys_mlane #(
    parameter int unsigned       NUM_LANES    = 8,
    parameter int unsigned       DESKEW_DEPTH = 16,
    parameter logic        [7:0] CFG_ID       = 8'h77
) (
    // Clock and reset
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    // Tuning values (am_interval, skip_interval)
    input  gys_pkg::lane_cfg_t                                                i_cfg,
    // Lane control from gys_train, transmit
    input  gys_pkg::ltx_mode_e [         NUM_LANES:0]                         i_tx_mode,
    input  gys_pkg::width_e                                                   i_tx_width,
    input  logic               [       NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] i_tx_map,
    input  logic               [         NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] i_tx_ts_log_lane,
    input  logic               [gys_pkg::MAX_PHY-1:0]                         i_tx_ts_rx_good,
    input  gys_pkg::lsg_t                                                     i_tx_ts_lsg,
    // FEC from gys_train: offer FEC in every TS; FEC mode of the link (null flit line form)
    input  logic                                                              i_fec_offer,
    input  logic                                                              i_fec_mode,
    // Lane control from gys_train, receive
    input  gys_pkg::width_e                                                   i_rx_width,
    input  logic               [       NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] i_rx_map,
    input  logic                                                              i_rx_align_en,
    // The far end's AM interval (from its TS), for the deskew's AM checks
    input  logic               [                15:0]                         i_rx_am_interval,
    // Transmit rows from gys_replay
    input  logic                                                              i_row_valid,
    output logic                                                              o_row_ready,
    input  logic               [    64*NUM_LANES-1:0]                         i_row_data,
    input  logic                                                              i_row_first,
    // Transmit blocks to gys_pcs, one per physical lane per cycle, before scrambling
    output logic               [         NUM_LANES:0][                  63:0] o_tx_blk_data,
    output gys_pkg::sync_hdr_t [         NUM_LANES:0]                         o_tx_blk_hdr,
    // Receive blocks from gys_pcs, lane clock, after descrambling
    input  logic               [         NUM_LANES:0]                         i_rx_blk_valid,
    input  logic               [         NUM_LANES:0][                  63:0] i_rx_blk_data,
    input  gys_pkg::sync_hdr_t [         NUM_LANES:0]                         i_rx_blk_hdr,
    // Receive rows to gys_rx_check
    output logic                                                              o_row_valid,
    output logic               [    64*NUM_LANES-1:0]                         o_row_data,
    output logic                                                              o_row_first,
    // Training and alignment status to gys_train
    output logic               [         NUM_LANES:0]                         o_rx_ts_valid,
    output gys_pkg::ts_blk_t   [         NUM_LANES:0]                         o_rx_ts,
    output logic               [         NUM_LANES:0]                         o_rx_ts_inv,
    // The far end sends wait LIDLE on the physical lane (failed there, waiting on this end)
    output logic               [         NUM_LANES:0]                         o_rx_far_wait,
    output logic                                                              o_rx_aligned,
    output logic                                                              o_evt_align_lost,
    output logic               [       NUM_LANES-1:0]                         o_evt_bip_err,
    // Errored BIP-8 bits (0 to 8) of the AM checked, per logical lane, with o_evt_bip_err
    output logic               [       NUM_LANES-1:0][                   3:0] o_bip_err_bits,
    // Logical lanes a deskew FIFO overflow names too late
    output logic               [       NUM_LANES-1:0]                         o_evt_deskew_ovf,
    // Failed AM check per logical lane (damaged AM, or another lane or width), while aligned
    output logic               [       NUM_LANES-1:0]                         o_evt_am_bad,
    output logic               [         NUM_LANES:0]                         o_evt_bad_ctrl,
    // Lanes named by the deskew for gys_train's alignment failure reason
    output logic               [         NUM_LANES:0]                         o_align_bad,
    output logic               [         NUM_LANES:0]                         o_align_no_am
);

  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam int unsigned BLK_W = 64;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) &&
        ((NUM_LANES & (NUM_LANES - 1)) == 0))) begin : g_bad_param
    $error("gys_mlane: NUM_LANES must be a power of two from 2 to MAX_LANES");
  end
  if (!((DESKEW_DEPTH >= 4) && (DESKEW_DEPTH <= 64) &&
        ((DESKEW_DEPTH & (DESKEW_DEPTH - 1)) == 0))) begin : g_bad_depth
    $error("gys_mlane: DESKEW_DEPTH must be a power of two from 4 to 64");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic              [  NUM_PHY-1:0]            cls_keep;
  gys_pkg::am_kind_e [  NUM_PHY-1:0]            cls_am_kind;
  logic              [  NUM_PHY-1:0][BLK_W-1:0] cls_blk;
  logic                                         pop_data;
  logic                                         pop_am;
  logic              [NUM_LANES-1:0][BLK_W-1:0] pop_blk;
  logic                                         cfg_unused;
  logic              [  NUM_PHY-1:0]            phy_aligned;

  // Only am_interval and skip_interval of the lane tuning values are used here (the FEC
  // offer comes latched from gys_train).
  assign cfg_unused = ^{i_cfg.init_timeout, i_cfg.join_hold, i_cfg.watchdog, i_cfg.bip_thresh,
                        i_cfg.lane_enable, i_cfg.tx_invert, i_cfg.loopback, i_cfg.prbs_mode,
                        i_cfg.prbs_lanes, i_cfg.fec_req, i_cfg.fec_unc_thresh,
                        i_cfg.fec_unc_win};

  // ---------------------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------------------
  gys_mlane_tx #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_am_interval   (i_cfg.am_interval),
      .i_skip_interval (i_cfg.skip_interval),
      .i_tx_mode       (i_tx_mode),
      .i_tx_width      (i_tx_width),
      .i_tx_map        (i_tx_map),
      .i_tx_ts_log_lane(i_tx_ts_log_lane),
      .i_tx_ts_rx_good (i_tx_ts_rx_good),
      .i_tx_ts_lsg     (i_tx_ts_lsg),
      .i_fec_offer     (i_fec_offer),
      .i_fec_mode      (i_fec_mode),
      .i_row_valid     (i_row_valid),
      .o_row_ready     (o_row_ready),
      .i_row_data      (i_row_data),
      .i_row_first     (i_row_first),
      .o_tx_blk_data   (o_tx_blk_data),
      .o_tx_blk_hdr    (o_tx_blk_hdr)
  );

  // ---------------------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------------------
  gys_mlane_rx_class #(
      .NUM_PHY(NUM_PHY)
  ) u_rx_class (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_no_inv      (phy_aligned),
      .i_blk_valid   (i_rx_blk_valid),
      .i_blk_data    (i_rx_blk_data),
      .i_blk_hdr     (i_rx_blk_hdr),
      .o_keep        (cls_keep),
      .o_am_kind     (cls_am_kind),
      .o_blk_data    (cls_blk),
      .o_rx_ts_valid (o_rx_ts_valid),
      .o_rx_ts       (o_rx_ts),
      .o_rx_ts_inv   (o_rx_ts_inv),
      .o_evt_bad_ctrl(o_evt_bad_ctrl),
      .o_rx_far_wait (o_rx_far_wait)
  );

  gys_mlane_deskew #(
      .NUM_LANES   (NUM_LANES),
      .DESKEW_DEPTH(DESKEW_DEPTH)
  ) u_deskew (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_am_interval   (i_rx_am_interval),
      .i_rx_width      (i_rx_width),
      .i_rx_map        (i_rx_map),
      .i_rx_align_en   (i_rx_align_en),
      .i_keep          (cls_keep),
      .i_am_kind       (cls_am_kind),
      .i_blk_data      (cls_blk),
      .o_pop_data      (pop_data),
      .o_pop_am        (pop_am),
      .o_pop_blk       (pop_blk),
      .o_aligned       (o_rx_aligned),
      .o_evt_align_lost(o_evt_align_lost),
      .o_evt_bip_err   (o_evt_bip_err),
      .o_bip_err_bits  (o_bip_err_bits),
      .o_evt_deskew_ovf(o_evt_deskew_ovf),
      .o_evt_am_bad    (o_evt_am_bad),
      .o_phy_aligned   (phy_aligned),
      .o_align_bad     (o_align_bad),
      .o_align_no_am   (o_align_no_am)
  );

  gys_mlane_destripe #(
      .NUM_LANES(NUM_LANES)
  ) u_destripe (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rx_width (i_rx_width),
      .i_aligned  (o_rx_aligned),
      .i_pop_data (pop_data),
      .i_pop_am   (pop_am),
      .i_pop_blk  (pop_blk),
      .o_row_valid(o_row_valid),
      .o_row_data (o_row_data),
      .o_row_first(o_row_first)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A row goes out only while aligned, and rows of one flit keep the grid.
  a_row_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_valid |-> $past(o_rx_aligned))
  else $error("gys_mlane: row sent while not aligned");

  // Every block time carries a known header on every physical lane.
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_tx_chk
    a_tx_hdr_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_tx_blk_hdr[p] == gys_pkg::SH_DATA) || (o_tx_blk_hdr[p] == gys_pkg::SH_CTRL))
    else $error("gys_mlane: transmit block with an invalid header");
  end
`endif

endmodule
