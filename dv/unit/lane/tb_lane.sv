// tb_lane: lane-path testbench. End A and end B, each a gys_train, a gys_mlane and one gys_pcs
// per physical lane wired as at the top level, joined by the block-level lane model of
// lane_env (one lane_chan per physical lane and direction).
//
// Function: for configuration CONFIG (gys_cfg_pkg tables): the two lane clocks (B's period set
//           by the test for a ppm offset), one recovered receive clock per lane and end that
//           follows the sending end's lane clock with a random phase, the lane models pushed at
//           the sender's clock and popped at the receive clock, sampling of every output into
//           lane_env at each rising edge, and the inputs lane_env leaves for the next cycle
//           (nonblocking). gys_train drives the lane controls of gys_mlane (FEC offer and mode
//           included) and the receive inversion of each gys_pcs and takes gys_mlane's BIP
//           events with their errored-bit counts and the bench's signal detect (the same as
//           each gys_pcs); the bench drives gys_mlane's row input as gys_replay would and takes
//           its row output as gys_rx_check would (in FEC mode the rows are the line form: no
//           gys_fec here). +test=<name> selects the test (+verbose=N traces both ends from cycle
//           N); a cycle watchdog stops a run that hangs. Lane-map and row-handshake assertions
//           at the end.
// Latency:  the lane model registers each word once in the receive clock.
// Handshakes: transmit rows under o_row_ready (the source holds valid until taken).
module tb_lane #(
    parameter int unsigned CONFIG = 0
);
  import lane_tb_pkg::*;

  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned DESKEW_DEPTH = gys_cfg_pkg::DESKEW_DEPTH_TAB[CONFIG];
  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam int unsigned ROW_W = 64 * NUM_LANES;
  localparam logic [7:0] CFG_ID = gys_pkg::cfg_id(NUM_VCS, NUM_LANES);
  localparam realtime HALF_NOM = 1280.0;  // ps: 390.625 MHz lane clock

  if (!(CONFIG < gys_cfg_pkg::NUM_CFGS)) begin : g_bad_param
    $error("tb_lane: CONFIG out of range");
  end

  lane_env env;
  lane_clk_if clk_if ();
  longint unsigned watchdog;

  // ---------------------------------------------------------------------------------------
  // Clocks: lane clocks of A and B, receive clocks per end and lane
  // ---------------------------------------------------------------------------------------
  logic [1:0] clk;
  logic [1:0][NUM_PHY-1:0] rx_clk;
  realtime phase[2][NUM_PHY];  // receive clock phase behind the sender's lane clock

  initial clk = '0;
  always begin
    #((env == null) ? HALF_NOM : env.period[0] / 2.0);
    clk[0] = ~clk[0];
  end
  always begin
    #((env == null) ? HALF_NOM : env.period[1] / 2.0);
    clk[1] = ~clk[1];
  end
  assign clk_if.clk_a = clk[0];
  assign clk_if.clk_b = clk[1];

  for (genvar e = 0; e < 2; e++) begin : g_rxclk
    for (genvar p = 0; p < NUM_PHY; p++) begin : g_lane
      initial rx_clk[e][p] = 1'b0;
      always @(clk[1-e]) rx_clk[e][p] <= #(phase[e][p]) clk[1-e];
    end
  end

  // ---------------------------------------------------------------------------------------
  // The two ends
  // ---------------------------------------------------------------------------------------
  // Each end's lane-state generation: a far-end repair request of the bench carries the
  // requesting end's current one, or the one a test gives it (a report carried late, as the
  // sideband would).
  gys_pkg::lsg_t end_lsg[2];

  for (genvar e = 0; e < 2; e++) begin : g_end
    // Inputs from the bench
    logic                                                 rst_n;
    gys_pkg::lane_cfg_t                                   cfg;
    logic                                                 sw_retrain;
    logic                    [         NUM_PHY-1:0]       force_fail;
    logic                                                 clear_failed;
    logic                                                 link_disable;
    logic                                                 far_reset;
    logic                                                 far_fail_valid;
    logic                    [                 3:0]       far_fail_lane;
    gys_pkg::lsg_t                                        far_fail_lsg;
    logic                    [         NUM_PHY-1:0]       inj_bit_flip;
    logic                    [                 6:0]       inj_bit_idx;
    logic                    [         NUM_PHY-1:0]       evt_inj_bit_flip;
    logic                    [         NUM_PHY-1:0]       phy_tx_ready;
    logic                    [         NUM_PHY-1:0]       prbs_err_inject;
    logic                    [         NUM_PHY-1:0]       sig_det;
    logic                                                 progress;
    logic                                                 row_valid;
    logic                    [           ROW_W-1:0]       row_data;
    logic                                                 row_first;
    // PHY receive from the lane models
    logic                    [         NUM_PHY-1:0]       phy_rx_valid;
    logic                    [         NUM_PHY-1:0][63:0] phy_rx_data;
    logic                    [         NUM_PHY-1:0][ 1:0] phy_rx_hdr;
    // gys_train outputs
    gys_pkg::ltx_mode_e      [         NUM_PHY-1:0]       tx_mode;
    gys_pkg::width_e                                      tx_width;
    logic                    [       NUM_LANES-1:0][ 3:0] tx_map;
    logic                    [         NUM_PHY-1:0][ 3:0] ts_log_lane;
    logic                    [gys_pkg::MAX_PHY-1:0]       ts_rx_good;
    gys_pkg::width_e                                      rx_width;
    logic                    [       NUM_LANES-1:0][ 3:0] rx_map;
    logic                                                 rx_align_en;
    logic                    [                15:0]       rx_am_interval;
    logic                    [         NUM_PHY-1:0]       rx_invert;
    logic                                                 link_rst_n;
    logic                                                 lanes_up;
    logic                                                 retrain;
    logic                    [                 3:0]       state;
    logic                    [         NUM_PHY-1:0]       lane_failed;
    gys_pkg::lane_fail_e     [         NUM_PHY-1:0]       lane_fail_reason;
    gys_pkg::retrain_cause_e                              retrain_cause;
    logic                                                 fail_report_valid;
    logic                    [                 3:0]       fail_report_lane;
    gys_pkg::lsg_t                                        fail_report_lsg;
    logic                                                 tx_ready_drop_sticky;
    logic                                                 link_down_sticky;
    logic                                                 evt_retrain;
    logic                                                 evt_lane_fail;
    logic                                                 evt_link_down;
    logic                                                 fec_offer;
    logic                                                 fec_mode;
    logic                                                 fec_far_offer;
    // gys_mlane outputs
    logic                                                 row_ready;
    logic                    [         NUM_PHY-1:0][63:0] tx_blk_data;
    gys_pkg::sync_hdr_t      [         NUM_PHY-1:0]       tx_blk_hdr;
    logic                                                 rx_row_valid;
    logic                    [           ROW_W-1:0]       rx_row_data;
    logic                                                 rx_row_first;
    logic                    [         NUM_PHY-1:0]       rx_ts_valid;
    gys_pkg::ts_blk_t        [         NUM_PHY-1:0]       rx_ts;
    logic                    [         NUM_PHY-1:0]       rx_ts_inv;
    logic                    [         NUM_PHY-1:0]       rx_far_wait;
    logic                                                 rx_aligned;
    logic                                                 evt_align_lost;
    logic                    [       NUM_LANES-1:0]       evt_bip_err;
    logic                    [       NUM_LANES-1:0][ 3:0] bip_err_bits;
    logic                    [       NUM_LANES-1:0]       evt_deskew_ovf;
    logic                    [       NUM_LANES-1:0]       evt_am_bad;
    logic                    [         NUM_PHY-1:0]       evt_bad_ctrl;
    logic                    [         NUM_PHY-1:0]       align_bad;
    logic                    [         NUM_PHY-1:0]       align_no_am;
    // gys_pcs outputs
    logic                    [         NUM_PHY-1:0][63:0] phy_tx_data;
    gys_pkg::sync_hdr_t      [         NUM_PHY-1:0]       phy_tx_hdr;
    logic                    [         NUM_PHY-1:0]       rx_blk_valid;
    logic                    [         NUM_PHY-1:0][63:0] rx_blk_data;
    gys_pkg::sync_hdr_t      [         NUM_PHY-1:0]       rx_blk_hdr;
    logic                    [         NUM_PHY-1:0]       rx_locked;
    logic                    [         NUM_PHY-1:0]       prbs_locked;
    logic                    [         NUM_PHY-1:0]       evt_hdr_err;
    logic                    [         NUM_PHY-1:0]       evt_lock_gained;
    logic                    [         NUM_PHY-1:0]       evt_lock_lost;
    logic                    [         NUM_PHY-1:0]       evt_skip_ins;
    logic                    [         NUM_PHY-1:0]       evt_skip_del;
    logic                    [         NUM_PHY-1:0]       evt_eb_err;
    logic                    [         NUM_PHY-1:0]       evt_prbs_err;
    logic                    [         NUM_PHY-1:0]       prbs_cnt_clr;
    logic                    [         NUM_PHY-1:0]       prbs_cnt_busy;
    logic                    [         NUM_PHY-1:0][15:0] prbs_cnt;

    gys_train #(
        .NUM_LANES(NUM_LANES),
        .CFG_ID   (CFG_ID)
    ) u_train (
        .i_clk                 (clk[e]),
        .i_rst_n               (rst_n),
        .i_cfg                 (cfg),
        .i_sw_retrain          (sw_retrain),
        .i_force_fail          (force_fail),
        .i_clear_failed        (clear_failed),
        .i_link_disable        (link_disable),
        .i_far_fail_valid      (far_fail_valid),
        .i_far_fail_lane       (far_fail_lane),
        .i_far_fail_lsg        (far_fail_lsg),
        .i_phy_tx_ready        (phy_tx_ready),
        .i_phy_sig_det         (sig_det),
        .i_rx_locked           (rx_locked),
        .i_evt_lock_lost       (evt_lock_lost),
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
        .i_retrain_req         (1'b0),
        .i_far_reset           (far_reset),
        .i_progress            (progress),
        .o_tx_mode             (tx_mode),
        .o_tx_width            (tx_width),
        .o_tx_map              (tx_map),
        .o_tx_ts_log_lane      (ts_log_lane),
        .o_tx_ts_rx_good       (ts_rx_good),
        .o_tx_ts_lsg           (end_lsg[e]),
        .o_rx_width            (rx_width),
        .o_rx_map              (rx_map),
        .o_rx_align_en         (rx_align_en),
        .o_rx_am_interval      (rx_am_interval),
        .o_rx_invert           (rx_invert),
        .o_link_rst_n          (link_rst_n),
        .o_lanes_up            (lanes_up),
        .o_tx_up               (),
        .o_retrain             (retrain),
        .o_fec_offer           (fec_offer),
        .o_fec_mode            (fec_mode),
        .o_fec_far_offer       (fec_far_offer),
        .o_state               (state),
        .o_lane_failed         (lane_failed),
        .o_lane_fail_reason    (lane_fail_reason),
        .o_retrain_cause       (retrain_cause),
        .o_fail_report_valid   (fail_report_valid),
        .o_fail_report_lane    (fail_report_lane),
        .o_fail_report_lsg     (fail_report_lsg),
        .i_fail_report_ready   (1'b1),
        .o_tx_ready_drop_sticky(tx_ready_drop_sticky),
        .o_link_down_sticky    (link_down_sticky),
        .o_evt_retrain         (evt_retrain),
        .o_evt_lane_fail       (evt_lane_fail),
        .o_evt_link_down       (evt_link_down)
    );

    gys_mlane #(
        .NUM_LANES   (NUM_LANES),
        .DESKEW_DEPTH(DESKEW_DEPTH),
        .CFG_ID      (CFG_ID)
    ) u_mlane (
        .i_clk           (clk[e]),
        .i_rst_n         (rst_n),
        .i_cfg           (cfg),
        .i_tx_mode       (tx_mode),
        .i_tx_width      (tx_width),
        .i_tx_map        (tx_map),
        .i_tx_ts_log_lane(ts_log_lane),
        .i_tx_ts_rx_good (ts_rx_good),
        .i_tx_ts_lsg     (end_lsg[e]),
        .i_fec_offer     (fec_offer),
        .i_fec_mode      (fec_mode),
        .i_rx_width      (rx_width),
        .i_rx_map        (rx_map),
        .i_rx_align_en   (rx_align_en),
        .i_rx_am_interval(rx_am_interval),
        .i_row_valid     (row_valid),
        .o_row_ready     (row_ready),
        .i_row_data      (row_data),
        .i_row_first     (row_first),
        .o_tx_blk_data   (tx_blk_data),
        .o_tx_blk_hdr    (tx_blk_hdr),
        .i_rx_blk_valid  (rx_blk_valid),
        .i_rx_blk_data   (rx_blk_data),
        .i_rx_blk_hdr    (rx_blk_hdr),
        .o_row_valid     (rx_row_valid),
        .o_row_data      (rx_row_data),
        .o_row_first     (rx_row_first),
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
        .o_evt_bad_ctrl  (evt_bad_ctrl),
        .o_align_bad     (align_bad),
        .o_align_no_am   (align_no_am)
    );

    for (genvar p = 0; p < NUM_PHY; p++) begin : g_pcs
      gys_pkg::prbs_mode_e prbs_mode;
      assign prbs_mode = cfg.prbs_lanes[p] ? cfg.prbs_mode : gys_pkg::PRBS_OFF;

      gys_pcs u_pcs (
          .i_clk             (clk[e]),
          .i_rst_n           (rst_n),
          .i_tx_invert       (cfg.tx_invert[p]),
          .i_rx_invert       (rx_invert[p]),
          .i_prbs_mode       (prbs_mode),
          .i_prbs_err_inject (prbs_err_inject[p]),
          .i_loopback        (cfg.loopback[p]),
          .i_inj_bit_flip    (inj_bit_flip[p]),
          .i_inj_bit_idx     (inj_bit_idx),
          .o_evt_inj_bit_flip(evt_inj_bit_flip[p]),
          .i_tx_blk_data     (tx_blk_data[p]),
          .i_tx_blk_hdr      (tx_blk_hdr[p]),
          .o_phy_tx_data     (phy_tx_data[p]),
          .o_phy_tx_hdr      (phy_tx_hdr[p]),
          .i_phy_rx_clk      (rx_clk[e][p]),
          .i_phy_rx_valid    (phy_rx_valid[p]),
          .i_phy_rx_data     (phy_rx_data[p]),
          .i_phy_rx_hdr      (phy_rx_hdr[p]),
          .i_phy_sig_det     (sig_det[p]),
          .o_rx_blk_valid    (rx_blk_valid[p]),
          .o_rx_blk_data     (rx_blk_data[p]),
          .o_rx_blk_hdr      (rx_blk_hdr[p]),
          .o_rx_locked       (rx_locked[p]),
          .o_prbs_locked     (prbs_locked[p]),
          .o_evt_hdr_err     (evt_hdr_err[p]),
          .o_evt_lock_gained (evt_lock_gained[p]),
          .o_evt_lock_lost   (evt_lock_lost[p]),
          .o_evt_skip_ins    (evt_skip_ins[p]),
          .o_evt_skip_del    (evt_skip_del[p]),
          .o_evt_eb_err      (evt_eb_err[p]),
          .o_evt_prbs_err    (evt_prbs_err[p]),
          .i_prbs_cnt_clr    (prbs_cnt_clr[p]),
          .o_prbs_cnt_busy   (prbs_cnt_busy[p]),
          .o_prbs_cnt        (prbs_cnt[p])
      );

      // Lane model output into this end's receiver, in this lane's receive clock.
      always @(posedge rx_clk[e][p]) begin
        bit        v;
        bit [ 1:0] h;
        bit [63:0] d;
        if (env != null) begin
          v = env.chan[1-e][p].pop(h, d);
          phy_rx_valid[p] <= v;
          phy_rx_hdr[p]   <= h;
          phy_rx_data[p]  <= d;
        end
      end
    end

    // Block reset from time 0, before the first edge of the lane clock.
    initial rst_n = 1'b0;

    // Blocks given to gys_pcs in the previous cycle that were AMs: gys_pcs puts a block on
    // its PHY word one lane cycle after it takes it, so these mark this cycle's AM words.
    bit [NUM_PHY-1:0] tx_am_prev;

    // Sampling, lane model input and the inputs for the next cycle.
    always @(posedge clk[e]) begin
      end_out_t s;
      end_in_t  in;
      if (env != null) begin
        s = '0;
        s.row_ready = row_ready;
        s.rx_row_valid = rx_row_valid;
        s.rx_row_data = row_t'(rx_row_data);
        s.rx_row_first = rx_row_first;
        s.rx_aligned = rx_aligned;
        s.evt_align_lost = evt_align_lost;
        s.tx_width = tx_width;
        s.rx_width = rx_width;
        s.rx_align_en = rx_align_en;
        s.link_rst_n = link_rst_n;
        s.lanes_up = lanes_up;
        s.retrain = retrain;
        s.state = state;
        s.tx_ready_drop_sticky = tx_ready_drop_sticky;
        s.link_down_sticky = link_down_sticky;
        s.evt_retrain = evt_retrain;
        s.evt_lane_fail = evt_lane_fail;
        s.evt_link_down = evt_link_down;
        s.retrain_cause = retrain_cause;
        s.fail_report_valid = fail_report_valid;
        s.fail_report_lane = fail_report_lane;
        s.fail_report_lsg = fail_report_lsg;
        s.lsg = end_lsg[e];
        s.fec_offer = fec_offer;
        s.fec_mode = fec_mode;
        s.fec_far_offer = fec_far_offer;
        for (int l = 0; l < NUM_LANES; l++) begin
          s.tx_map[l] = tx_map[l];
          s.rx_map[l] = rx_map[l];
          s.evt_bip_err[l] = evt_bip_err[l];
          s.bip_err_bits[l] = bip_err_bits[l];
          s.evt_deskew_ovf[l] = evt_deskew_ovf[l];
          s.evt_am_bad[l] = evt_am_bad[l];
        end
        for (int p = 0; p < NUM_PHY; p++) begin
          s.tx_blk_data[p] = tx_blk_data[p];
          s.tx_blk_hdr[p] = tx_blk_hdr[p];
          s.phy_tx_data[p] = phy_tx_data[p];
          s.phy_tx_hdr[p] = phy_tx_hdr[p];
          s.rx_blk_valid[p] = rx_blk_valid[p];
          s.rx_blk_data[p] = rx_blk_data[p];
          s.rx_blk_hdr[p] = rx_blk_hdr[p];
          s.rx_ts_valid[p] = rx_ts_valid[p];
          s.rx_ts[p] = rx_ts[p];
          s.rx_ts_inv[p] = rx_ts_inv[p];
          s.evt_bad_ctrl[p] = evt_bad_ctrl[p];
          s.rx_locked[p] = rx_locked[p];
          s.prbs_locked[p] = prbs_locked[p];
          s.evt_hdr_err[p] = evt_hdr_err[p];
          s.evt_lock_gained[p] = evt_lock_gained[p];
          s.evt_lock_lost[p] = evt_lock_lost[p];
          s.evt_skip_ins[p] = evt_skip_ins[p];
          s.evt_skip_del[p] = evt_skip_del[p];
          s.evt_eb_err[p] = evt_eb_err[p];
          s.evt_prbs_err[p] = evt_prbs_err[p];
          s.prbs_cnt_busy[p] = prbs_cnt_busy[p];
          s.prbs_cnt[p] = prbs_cnt[p];
          s.tx_mode[p] = tx_mode[p];
          s.ts_log_lane[p] = ts_log_lane[p];
          s.rx_invert[p] = rx_invert[p];
          s.lane_failed[p] = lane_failed[p];
          s.lane_fail_reason[p] = lane_fail_reason[p];
          s.evt_inj_bit_flip[p] = evt_inj_bit_flip[p];
          env.chan[e][p].push(phy_tx_hdr[p], phy_tx_data[p], tx_am_prev[p]);
          tx_am_prev[p] = (tx_blk_hdr[p] == H_CTRL) && (tx_blk_data[p][7:0] == T_AM);
        end
        env.tick(e, s, $realtime);
        in = env.inp[e];
        // Single-cycle pulses: a test sets one, the end takes it for one of its cycles.
        env.inp[e].force_fail = '0;
        env.inp[e].clear_failed = 1'b0;
        env.inp[e].far_reset = 1'b0;
        env.inp[e].far_fail_valid = 1'b0;
        env.inp[e].far_fail_lsg_set = 1'b0;
        env.inp[e].inj_bit_flip = '0;
        env.inp[e].prbs_cnt_clr = '0;
        rst_n <= in.rst_n;
        cfg <= in.cfg;
        sw_retrain <= in.sw_retrain;
        force_fail <= in.force_fail[NUM_PHY-1:0];
        clear_failed <= in.clear_failed;
        link_disable <= in.link_disable;
        far_reset <= in.far_reset;
        far_fail_valid <= in.far_fail_valid;
        far_fail_lane <= in.far_fail_lane;
        far_fail_lsg <= in.far_fail_lsg_set ? in.far_fail_lsg : end_lsg[1-e];
        inj_bit_flip <= in.inj_bit_flip[NUM_PHY-1:0];
        inj_bit_idx <= in.inj_bit_idx;
        phy_tx_ready <= in.phy_tx_ready[NUM_PHY-1:0];
        prbs_err_inject <= in.prbs_err_inject[NUM_PHY-1:0];
        prbs_cnt_clr <= in.prbs_cnt_clr[NUM_PHY-1:0];
        sig_det <= in.sig_det[NUM_PHY-1:0];
        progress <= in.progress;
        row_valid <= in.row_valid;
        row_data <= in.row_data[ROW_W-1:0];
        row_first <= in.row_first;
      end else begin
        rst_n <= 1'b0;
        cfg <= gys_pkg::lane_cfg_default(NUM_PHY);
        sw_retrain <= 1'b0;
        force_fail <= '0;
        clear_failed <= 1'b0;
        link_disable <= 1'b0;
        far_reset <= 1'b0;
        far_fail_valid <= 1'b0;
        far_fail_lane <= '0;
        far_fail_lsg <= '0;
        inj_bit_flip <= '0;
        inj_bit_idx <= '0;
        phy_tx_ready <= '1;
        prbs_err_inject <= '0;
        prbs_cnt_clr <= '0;
        sig_det <= '1;
        progress <= 1'b0;
        row_valid <= 1'b0;
        row_data <= '0;
        row_first <= 1'b0;
      end
    end

    // -------------------------------------------------------------------------------------
    // Lane-map assertions: while the lanes are up, every active logical lane maps to an
    // existing physical lane, and no physical lane carries two logical lanes, in each
    // direction.
    // -------------------------------------------------------------------------------------
    function automatic bit map_ok(logic [NUM_LANES-1:0][3:0] m, gys_pkg::width_e w);
      int unsigned n;
      n = 1 << w;
      if (n > NUM_LANES) return 1'b0;
      for (int i = 0; i < NUM_LANES; i++) begin
        if (i < n) begin
          if (m[i] >= 4'(NUM_PHY)) return 1'b0;
          for (int j = 0; j < i; j++) if (m[j] == m[i]) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    a_tx_map_unique :
    assert property (@(posedge clk[e]) disable iff (!rst_n) lanes_up |-> map_ok(tx_map, tx_width))
    else $error("end %0d: transmit lane map not unique or out of range", e);

    a_rx_map_unique :
    assert property (@(posedge clk[e]) disable iff (!rst_n) lanes_up |-> map_ok(rx_map, rx_width))
    else $error("end %0d: receive lane map not unique or out of range", e);

    // A link reset clears gys_replay, which drops the row it offers.
    a_row_handshake :
    assert property (@(posedge clk[e]) disable iff (!rst_n)
        row_valid && !row_ready && link_rst_n |=> row_valid)
    else $error("end %0d: the bench dropped an offered row", e);
  end

  // ---------------------------------------------------------------------------------------
  // Test selection, watchdog
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    string name;
    lane_test t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "width_full";
    watchdog = 2_000_000;
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("verbose=%d", lane_log::verbose));
    lane_log::seed(seed);
    lane_log::test = name;
    env = new(NUM_LANES, DESKEW_DEPTH, CFG_ID);
    for (int e = 0; e < 2; e++) begin
      for (int p = 0; p < NUM_PHY; p++) phase[e][p] = 10.0 + real'(lane_log::rnd(2500));
    end
    // Equal receive clock phases: the whole-block lane delays of these tests are then the
    // skew at the deskew FIFOs.
    if (name == "latency" || name == "skew_beyond" || name == "skew_late_up") begin
      for (int e = 0; e < 2; e++) begin
        for (int p = 0; p < NUM_PHY; p++) phase[e][p] = 10.0;
      end
    end
    case (name)
      "width_full": t = lane_test_width::new(env, clk_if, name, NUM_LANES);
      "width_x8": t = lane_test_width::new(env, clk_if, name, 8);
      "width_x4": t = lane_test_width::new(env, clk_if, name, 4);
      "width_x2": t = lane_test_width::new(env, clk_if, name, 2);
      "width_x1": t = lane_test_width::new(env, clk_if, name, 1);
      "deskew_max": t = lane_test_deskew::new(env, clk_if, name, NUM_LANES);
      "latency": t = lane_test_latency::new(env, clk_if, name);
      "bip": t = lane_test_bip::new(env, clk_if, name);
      "skip_ppm": t = lane_test_skip::new(env, clk_if, name);
      "skip_am_race": t = lane_test_race::new(env, clk_if, name);
      "prbs": t = lane_test_prbs::new(env, clk_if, name);
      "prbs_cnt": t = lane_test_prbs_cnt::new(env, clk_if, name);
      "loopback": t = lane_test_loopback::new(env, clk_if, name);
      "tx_ready": t = lane_test_txready::new(env, clk_if, name);
      "lane_dead": t = lane_test_fail::new(env, clk_if, name, lane_test_fail::F_DEAD);
      "sig_lost": t = lane_test_fail::new(env, clk_if, name, lane_test_fail::F_SIG_LOST);
      "no_lock": t = lane_test_fail::new(env, clk_if, name, lane_test_fail::F_NO_LOCK);
      "force_fail": t = lane_test_ctl::new(env, clk_if, name, lane_test_ctl::M_FORCE);
      "clear_failed": t = lane_test_ctl::new(env, clk_if, name, lane_test_ctl::M_CLEAR);
      "link_disable": t = lane_test_ctl::new(env, clk_if, name, lane_test_ctl::M_DISABLE);
      "far_fail": t = lane_test_ctl::new(env, clk_if, name, lane_test_ctl::M_FAR);
      "fail_report": t = lane_test_ctl::new(env, clk_if, name, lane_test_ctl::M_REPORT);
      "return_width": t = lane_test_ctl::new(env, clk_if, name, lane_test_ctl::M_RETURN);
      "hdr_lock_loss": t = lane_test_gap::new(env, clk_if, name, lane_test_gap::G_HDR);
      "second_fail": t = lane_test_gap::new(env, clk_if, name, lane_test_gap::G_SECOND);
      "bit_flip": t = lane_test_gap::new(env, clk_if, name, lane_test_gap::G_FLIP);
      "align_fail": t = lane_test_gap::new(env, clk_if, name, lane_test_gap::G_ALIGN);
      "align_watchdog": t = lane_test_gap::new(env, clk_if, name, lane_test_gap::G_WATCHDOG);
      "far_mute": t = lane_test_silent::new(env, clk_if, name, lane_test_silent::S_MUTE);
      "far_stuck": t = lane_test_silent::new(env, clk_if, name, lane_test_silent::S_STUCK);
      "eb_overflow": t = lane_test_eb::new(env, clk_if, name, lane_test_eb::E_OVF);
      "eb_underflow": t = lane_test_eb::new(env, clk_if, name, lane_test_eb::E_UNF);
      "num_timeout": t = lane_test_num::new(env, clk_if, name);
      "clear_one_end":
      t = lane_test_far_back::new(env, clk_if, name, lane_test_far_back::B_CLEAR_ONE);
      "clear_sw_held":
      t = lane_test_far_back::new(env, clk_if, name, lane_test_far_back::B_SW_HELD);
      "clear_one_way":
      t = lane_test_far_back::new(env, clk_if, name, lane_test_far_back::B_ONE_WAY);
      "reset": t = lane_test_reset::new(env, clk_if, name);
      "gen_clears": t = lane_test_gen::new(env, clk_if, name);
      "req_after_clear":
      t = lane_test_repair::new(env, clk_if, name, lane_test_repair::P_STALE_REQ);
      "come_back": t = lane_test_repair::new(env, clk_if, name, lane_test_repair::P_COME_BACK);
      "clear_twice": t = lane_test_repair::new(env, clk_if, name, lane_test_repair::P_CLEAR_TWICE);
      "far_sw_held": t = lane_test_repair::new(env, clk_if, name, lane_test_repair::P_FAR_SW);
      "fec_both": t = lane_test_fec::new(env, clk_if, name, lane_test_fec::F_BOTH);
      "fec_one": t = lane_test_fec::new(env, clk_if, name, lane_test_fec::F_ONE);
      "fec_hold": t = lane_test_fec::new(env, clk_if, name, lane_test_fec::F_HOLD);
      "fec_one_reset": t = lane_test_fec::new(env, clk_if, name, lane_test_fec::F_ONE_RESET);
      "am_one": t = lane_test_am::new(env, clk_if, name, lane_test_am::A_ONE);
      "am_row": t = lane_test_am::new(env, clk_if, name, lane_test_am::A_ROW);
      "am_lanes": t = lane_test_am::new(env, clk_if, name, lane_test_am::A_LANES);
      "am_hdr": t = lane_test_am::new(env, clk_if, name, lane_test_am::A_HDR);
      "am_over": t = lane_test_am::new(env, clk_if, name, lane_test_am::A_OVER);
      "am_loss": t = lane_test_am::new(env, clk_if, name, lane_test_am::A_LOSS);
      "skew_beyond": t = lane_test_skew::new(env, clk_if, name, lane_test_skew::K_RESET);
      "skew_late_up": t = lane_test_skew::new(env, clk_if, name, lane_test_skew::K_UP);
      "enable_far_reset": t = lane_test_rejoin::new(env, clk_if, name, lane_test_rejoin::J_ENABLE);
      "both_wait": t = lane_test_rejoin::new(env, clk_if, name, lane_test_rejoin::J_BOTH_WAIT);
      "disable_failed": t = lane_test_rejoin::new(env, clk_if, name, lane_test_rejoin::J_DISABLE);
      "enable_far_inv":
      t = lane_test_rejoin_full::new(env, clk_if, name, lane_test_rejoin_full::W_ENABLE_INV);
      "both_wait_spare":
      t = lane_test_rejoin_full::new(env, clk_if, name, lane_test_rejoin_full::W_SPARE);
      "both_wait_inv":
      t = lane_test_rejoin_full::new(env, clk_if, name, lane_test_rejoin_full::W_SPARE_INV);
      default: lane_log::fail($sformatf("unknown test %s", name));
    endcase
    if (name.substr(0, 5) == "width_" && name != "width_full") begin
      if (name.substr(7, 7).atoi() > NUM_LANES) begin
        lane_log::fail($sformatf("%s is not a width of this configuration", name));
      end
    end
    lane_log::note($sformatf("CONFIG %0d, %0d lanes, seed %0d", CONFIG, NUM_LANES, seed));
    t.run();
    $finish;
  end

  always @(posedge clk[0]) begin
    if (lane_log::cyc > watchdog) lane_log::fail($sformatf("watchdog: %0d cycles", watchdog));
  end

endmodule
