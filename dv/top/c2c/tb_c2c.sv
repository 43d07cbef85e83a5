// tb_c2c: top-level bench. Two gys_c2c instances, A and B, back to back through a lane model
// per direction; their lane clocks are 200 ppm apart and each receive lane runs on the clock
// recovered from the far end's transmit lane clock. The test is chosen by +test=<name>.
`timescale 1ps / 1fs
module tb_c2c #(
    parameter int unsigned CONFIG = gys_cfg_pkg::CFG_SOCKET
);
  import c2c_env_pkg::*;

  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam real LANE_HALF_A_PS = 1280.0;  // 390.625 MHz
  localparam real LANE_HALF_B_PS = 1280.0 * 1.0002;  // 200 ppm slower
  localparam real CORE_HALF_A_PS = 1000.0;  // 500 MHz
  localparam real CORE_HALF_B_PS = 1000.0 * 0.9999;
  localparam real APB_HALF_PS = 5000.0;  // 100 MHz

  // Clocks
  logic clk_core_a = 1'b0;
  logic clk_core_b = 1'b0;
  logic clk_lane_a = 1'b0;
  logic clk_lane_b = 1'b0;
  logic clk_apb = 1'b0;
  always #(CORE_HALF_A_PS) clk_core_a = ~clk_core_a;
  always #(CORE_HALF_B_PS) clk_core_b = ~clk_core_b;
  always #(LANE_HALF_A_PS) clk_lane_a = ~clk_lane_a;
  always #(LANE_HALF_B_PS) clk_lane_b = ~clk_lane_b;
  always #(APB_HALF_PS) clk_apb = ~clk_apb;

  c2c_vc_if vif_a (.clk(clk_core_a));
  c2c_vc_if vif_b (.clk(clk_core_b));
  c2c_lane_if lane_ab ();
  c2c_lane_if lane_ba ();
  c2c_probe_if probe_a (.clk_lane(clk_lane_a));
  c2c_probe_if probe_b (.clk_lane(clk_lane_b));
  c2c_ctrl_if ctrl (.clk_lane(clk_lane_a));
  // --- register ports ---
  c2c_apb_if apb_a (.clk(clk_apb));
  c2c_apb_if apb_b (.clk(clk_apb));
  c2c_axi_if axi_a (.clk(clk_core_a));
  c2c_axi_if axi_b (.clk(clk_core_b));
  assign axi_a.rst_n = ctrl.rst_n_a;
  assign axi_b.rst_n = ctrl.rst_n_b;
  c2c_sb_if sb_ab ();
  c2c_sb_if sb_ba ();
  // --- end register ports ---
  c2c_tune_if tune ();
  c2c_cov_if cov_if ();

  // PHY wires of both ends
  logic [NUM_PHY-1:0][63:0] a_tx_data;
  logic [NUM_PHY-1:0][ 1:0] a_tx_hdr;
  logic [NUM_PHY-1:0][63:0] b_tx_data;
  logic [NUM_PHY-1:0][ 1:0] b_tx_hdr;
  logic [NUM_PHY-1:0]       a_rx_clk;
  logic [NUM_PHY-1:0]       a_rx_valid;
  logic [NUM_PHY-1:0][63:0] a_rx_data;
  logic [NUM_PHY-1:0][ 1:0] a_rx_hdr;
  logic [NUM_PHY-1:0]       a_sig_det;
  logic [NUM_PHY-1:0]       b_rx_clk;
  logic [NUM_PHY-1:0]       b_rx_valid;
  logic [NUM_PHY-1:0][63:0] b_rx_data;
  logic [NUM_PHY-1:0][ 1:0] b_rx_hdr;
  logic [NUM_PHY-1:0]       b_sig_det;
  logic                     sb_clk_ab;
  logic                     sb_data_ab;
  logic                     sb_clk_ba;
  logic                     sb_data_ba;
  // --- sideband channel model: what each end receives ---
  logic                     sb_clk_ab_rx;
  logic                     sb_data_ab_rx;
  logic                     sb_clk_ba_rx;
  logic                     sb_data_ba_rx;

  c2c_sb_channel u_sb_ab (
      .i_clk (sb_clk_ab),
      .i_data(sb_data_ab),
      .ctl   (sb_ab),
      .o_clk (sb_clk_ab_rx),
      .o_data(sb_data_ab_rx)
  );

  c2c_sb_channel u_sb_ba (
      .i_clk (sb_clk_ba),
      .i_data(sb_data_ba),
      .ctl   (sb_ba),
      .o_clk (sb_clk_ba_rx),
      .o_data(sb_data_ba_rx)
  );
  // --- end sideband channel model ---

  c2c_lane_channel #(
      .NUM_PHY          (NUM_PHY),
      .TX_HALF_PERIOD_PS(LANE_HALF_A_PS)
  ) u_lane_ab (
      .i_tx_clk  (clk_lane_a),
      .i_tx_data (a_tx_data),
      .i_tx_hdr  (a_tx_hdr),
      .ctl       (lane_ab),
      .o_rx_clk  (b_rx_clk),
      .o_rx_valid(b_rx_valid),
      .o_rx_data (b_rx_data),
      .o_rx_hdr  (b_rx_hdr),
      .o_sig_det (b_sig_det)
  );

  c2c_lane_channel #(
      .NUM_PHY          (NUM_PHY),
      .TX_HALF_PERIOD_PS(LANE_HALF_B_PS)
  ) u_lane_ba (
      .i_tx_clk  (clk_lane_b),
      .i_tx_data (b_tx_data),
      .i_tx_hdr  (b_tx_hdr),
      .ctl       (lane_ba),
      .o_rx_clk  (a_rx_clk),
      .o_rx_valid(a_rx_valid),
      .o_rx_data (a_rx_data),
      .o_rx_hdr  (a_rx_hdr),
      .o_sig_det (a_sig_det)
  );

  c2c_end #(
      .CONFIG(CONFIG)
  ) u_a (
      .i_clk_core(clk_core_a),
      .i_clk_lane(clk_lane_a),
      .i_clk_apb (clk_apb),
      .i_rst_n   (ctrl.rst_n_a),
      .i_tx_ready(lane_ab.tx_ready),
      .vif       (vif_a),
      .probe     (probe_a),
      .tune      (tune),
      .o_tx_data (a_tx_data),
      .o_tx_hdr  (a_tx_hdr),
      .i_rx_clk  (a_rx_clk),
      .i_rx_valid(a_rx_valid),
      .i_rx_data (a_rx_data),
      .i_rx_hdr  (a_rx_hdr),
      .i_sig_det (a_sig_det),
      .o_sb_clk  (sb_clk_ab),
      .o_sb_data (sb_data_ab),
      .i_sb_clk  (sb_clk_ba_rx),
      .i_sb_data (sb_data_ba_rx),
      .apb       (apb_a),
      .axi       (axi_a)
  );

  c2c_end #(
      .CONFIG(CONFIG)
  ) u_b (
      .i_clk_core(clk_core_b),
      .i_clk_lane(clk_lane_b),
      .i_clk_apb (clk_apb),
      .i_rst_n   (ctrl.rst_n_b),
      .i_tx_ready(lane_ba.tx_ready),
      .vif       (vif_b),
      .probe     (probe_b),
      .tune      (tune),
      .o_tx_data (b_tx_data),
      .o_tx_hdr  (b_tx_hdr),
      .i_rx_clk  (b_rx_clk),
      .i_rx_valid(b_rx_valid),
      .i_rx_data (b_rx_data),
      .i_rx_hdr  (b_rx_hdr),
      .i_sig_det (b_sig_det),
      .o_sb_clk  (sb_clk_ba),
      .o_sb_data (sb_data_ba),
      .i_sb_clk  (sb_clk_ab_rx),
      .i_sb_data (sb_data_ab_rx),
      .apb       (apb_b),
      .axi       (axi_b)
  );

  // ---- SKIP race: a SKIP deleted by a receiving elastic buffer that left the channel in the
  // block time of another lane's AM. The deletion follows the SKIP's exit by the receive
  // front end's few cycles; SKIPs are hundreds of blocks apart, so a window of 64 cycles
  // names the SKIP without doubt. ----
  localparam longint unsigned SKIP_DEL_WINDOW = 64;
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_skip_race
    always @(posedge b_rx_clk[p]) begin
      if ((probe_b.skip_del[p] === 1'b1) && (lane_ab.last_skip[p] != 0) &&
          (lane_ab.last_skip[p] == lane_ab.last_skip_at_am[p]) &&
          (lane_ab.cycle - lane_ab.last_skip[p] < SKIP_DEL_WINDOW)) begin
        lane_ab.skip_del_at_am[p]++;
      end
    end
    always @(posedge a_rx_clk[p]) begin
      if ((probe_a.skip_del[p] === 1'b1) && (lane_ba.last_skip[p] != 0) &&
          (lane_ba.last_skip[p] == lane_ba.last_skip_at_am[p]) &&
          (lane_ba.cycle - lane_ba.last_skip[p] < SKIP_DEL_WINDOW)) begin
        lane_ba.skip_del_at_am[p]++;
      end
    end
  end

  // ---- Latency stages of one message from A to B (latency test, +lat_stages). The data flit
  // rows are told from control and null flits by their flit type. The stages are RTL signals:
  // not at gate level (make gl), where the latency test does not run. ----
`ifndef GYS_GL
  logic lat_accept;
  logic lat_tx_row0;
  logic lat_rx_row0;
  logic lat_m_valid;
  assign lat_accept = (vif_a.s_tvalid & vif_a.s_tready) != '0;
  assign lat_tx_row0 = u_a.u_dut.tx_row_valid && u_a.u_dut.tx_row_ready &&
      u_a.u_dut.tx_row_first && (u_a.u_dut.tx_row_data[3:0] != gys_pkg::FTYPE_CTRL);
  assign lat_rx_row0 = u_b.u_dut.rx_row_valid && u_b.u_dut.rx_row_first &&
      (u_b.u_dut.rx_row_data[3:0] != gys_pkg::FTYPE_CTRL);
  assign lat_m_valid = vif_b.m_tvalid != '0;

  c2c_lat_stages u_lat_stages (
      .i_clk_core_a(clk_core_a),
      .i_accept    (lat_accept),
      .i_pack_row  (u_a.u_dut.pack_row_valid),
      .i_clk_lane_a(clk_lane_a),
      .i_body_valid(u_a.u_dut.body_valid),
      .i_tx_row0   (lat_tx_row0),
      .i_clk_lane_b(clk_lane_b),
      .i_rx_row0   (lat_rx_row0),
      .i_slot_lane (u_b.u_dut.slot_valid_lane),
      .i_clk_core_b(clk_core_b),
      .i_slot_core (u_b.u_dut.slot_valid_core),
      .i_m_valid   (lat_m_valid)
  );
`endif

  // Assertions start once the reset synchronizers of every domain hold their reset: before
  // that the flops hold the random values of power-up.
  localparam int unsigned RESET_SETTLE_PS = 50_000;

  // +dump writes a waveform of the whole bench (a build with --trace-fst is needed).
  initial begin
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_c2c.fst");
      $dumpvars(0, tb_c2c);
    end
  end

  initial begin
    $assertoff(0);
    #(RESET_SETTLE_PS);
    $asserton(0);
  end

  // Cycle watchdog: every test ends well before it.
  initial begin
    longint unsigned n;
    n = 0;
    forever begin
      @(posedge clk_lane_a);
      n++;
      if (n > ctrl.watchdog_cycles) $fatal(1, "watchdog: %0d lane cycles", n);
    end
  end

  initial begin
    c2c_env env;
    c2c_test_base test;
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "linkup";
    lane_ab.tx_ready = 1'b0;
    lane_ba.tx_ready = 1'b0;
    env = new(CONFIG, vif_a, vif_b, lane_ab, lane_ba, probe_a, probe_b, ctrl);
    env.connect_regs(apb_a, apb_b);  // register ports
    env.connect_debug(axi_a, axi_b, sb_ab, sb_ba);  // trace memories and sideband channels
    env.tune = tune;
    env.connect_cover(cov_if);
    case (test_name)
      "linkup": begin
        c2c_test_linkup t;
        t = new(env);
        test = t;
      end
      "latency": begin
        c2c_test_latency t;
        t = new(env);
        test = t;
      end
      "throughput": begin
        c2c_test_throughput t;
        t = new(env);
        test = t;
      end
      "one_vc": begin
        c2c_test_one_vc t;
        t = new(env);
        test = t;
      end
      "random": begin
        c2c_test_random t;
        t = new(env);
        test = t;
      end
      "reset": begin
        c2c_test_reset t;
        t = new(env);
        test = t;
      end
      "crc_error": begin
        c2c_test_crc_error t;
        t = new(env);
        test = t;
      end
      "ber": begin
        c2c_test_ber t;
        t = new(env);
        test = t;
      end
      "lane_death": begin
        c2c_test_lane_death t;
        t = new(env);
        test = t;
      end
      // --- register and debug verification tests ---
      "reg_access": begin
        c2c_test_reg_access t;
        t = new(env);
        test = t;
      end
      "reg_inject": begin
        c2c_test_reg_inject t;
        t = new(env);
        test = t;
      end
      "reg_repair": begin
        c2c_test_reg_repair t;
        t = new(env);
        test = t;
      end
      "reg_prbs": begin
        c2c_test_reg_prbs t;
        t = new(env);
        test = t;
      end
      "reg_flush": begin
        c2c_test_reg_flush t;
        t = new(env);
        test = t;
      end
      "reg_qos": begin
        c2c_test_reg_qos t;
        t = new(env);
        test = t;
      end
      "reg_timer": begin
        c2c_test_reg_timer t;
        t = new(env);
        test = t;
      end
      "dbg_drain": begin
        c2c_test_dbg_drain t;
        t = new(env);
        test = t;
      end
      "dbg_race": begin
        c2c_test_dbg_race t;
        t = new(env);
        test = t;
      end
      "dbg_hist_near", "dbg_hist_far": begin
        c2c_test_dbg_hist t;
        t = new(env, test_name);
        test = t;
      end
      "dbg_trace": begin
        c2c_test_dbg_trace t;
        t = new(env);
        test = t;
      end
      "sb_remote": begin
        c2c_test_sb_remote t;
        t = new(env);
        test = t;
      end
      "sb_errors": begin
        c2c_test_sb_errors t;
        t = new(env);
        test = t;
      end
      "sb_stuck": begin
        c2c_test_sb_stuck t;
        t = new(env);
        test = t;
      end
      "sb_repair": begin
        c2c_test_sb_repair t;
        t = new(env);
        test = t;
      end
      "reg_tslot": begin
        c2c_test_reg_tslot t;
        t = new(env);
        test = t;
      end
      "reg_clear_failed": begin
        c2c_test_reg_clear_failed t;
        t = new(env);
        test = t;
      end
      "reg_loopback": begin
        c2c_test_reg_loopback t;
        t = new(env);
        test = t;
      end
      "reg_credit_thresh": begin
        c2c_test_reg_credit_thresh t;
        t = new(env);
        test = t;
      end
      "sb_crc_inject": begin
        c2c_test_sb_crc_inject t;
        t = new(env);
        test = t;
      end
      // --- end register and debug verification tests ---
      // ---- Lane repair and link-layer races ----
      "degrade", "degrade_status": begin
        c2c_test_degrade t;
        t = new(env, test_name == "degrade_status");
        test = t;
      end
      "width_return": begin
        c2c_test_width_return t;
        t = new(env);
        test = t;
      end
      "join_late_within", "join_late_beyond": begin
        c2c_test_join_late t;
        t = new(env, test_name == "join_late_beyond");
        test = t;
      end
      "am_watchdog", "am_watchdog_stuck": begin
        c2c_test_am_watchdog t;
        t = new(env, test_name == "am_watchdog_stuck");
        test = t;
      end
      "am_biterr", "am_biterr_fec": begin
        c2c_test_am_biterr t;
        t = new(env, test_name == "am_biterr_fec");
        test = t;
      end
      "nack_in_replay": begin
        c2c_test_nack_in_replay t;
        t = new(env);
        test = t;
      end
      "death_in_replay": begin
        c2c_test_death_in_replay t;
        t = new(env);
        test = t;
      end
      "seq_wrap": begin
        c2c_test_seq_wrap t;
        t = new(env);
        test = t;
      end
      "skip_at_am": begin
        c2c_test_skip_at_am t;
        t = new(env);
        test = t;
      end
      // ---- end ----
      "am_far": begin
        c2c_test_am_far t;
        t = new(env);
        test = t;
      end
      "clear_race": begin
        c2c_test_clear_race t;
        t = new(env);
        test = t;
      end
      "far_reset": begin
        c2c_test_far_reset t;
        t = new(env);
        test = t;
      end
      "far_reset_stagger": begin
        c2c_test_far_reset_stagger t;
        t = new(env);
        test = t;
      end
      "skew_beyond", "skew_depth": begin
        c2c_test_skew_beyond t;
        t = new(env, test_name == "skew_depth");
        test = t;
      end
      "repair_stale", "repair_stale_dead": begin
        c2c_test_repair_stale t;
        t = new(env, test_name == "repair_stale_dead");
        test = t;
      end
      "lane_return", "lane_return_sw": begin
        c2c_test_lane_return t;
        t = new(env, test_name == "lane_return_sw");
        test = t;
      end
      "clear_twice": begin
        c2c_test_clear_twice t;
        t = new(env);
        test = t;
      end
      "enable_return": begin
        c2c_test_enable_return t;
        t = new(env);
        test = t;
      end
      "enable_invert": begin
        c2c_test_enable_invert t;
        t = new(env);
        test = t;
      end
      "prbs_clear": begin
        c2c_test_prbs_clear t;
        t = new(env);
        test = t;
      end
      "reg_pstrb": begin
        c2c_test_reg_pstrb t;
        t = new(env);
        test = t;
      end
      "reset_valid": begin
        c2c_test_reset_valid t;
        t = new(env);
        test = t;
      end
      // ---- FEC mode ----
      "fec_tput": begin
        c2c_test_fec_tput t;
        t = new(env);
        test = t;
      end
      "fec_latency": begin
        c2c_test_fec_latency t;
        t = new(env);
        test = t;
      end
      "fec_ber": begin
        c2c_test_fec_ber t;
        t = new(env);
        test = t;
      end
      "fec_burst": begin
        c2c_test_fec_burst t;
        t = new(env);
        test = t;
      end
      "fec_neg": begin
        c2c_test_fec_neg t;
        t = new(env);
        test = t;
      end
      "fec_inj": begin
        c2c_test_fec_inj t;
        t = new(env);
        test = t;
      end
      "fec_lane_fail", "fec_lane_death": begin
        c2c_test_fec_lane_fail t;
        t = new(env, test_name == "fec_lane_death");
        test = t;
      end
      // ---- end FEC mode ----
      // ---- Cut-through receive ----
      "ct_row0": begin
        c2c_test_ct_row0 t;
        t = new(env);
        test = t;
      end
      "ct_last_row": begin
        c2c_test_ct_last_row t;
        t = new(env);
        test = t;
      end
      "ct_crc_field": begin
        c2c_test_ct_crc_field t;
        t = new(env);
        test = t;
      end
      "ct_backpressure": begin
        c2c_test_ct_backpressure t;
        t = new(env);
        test = t;
      end
      "ct_two_bad": begin
        c2c_test_ct_two_bad t;
        t = new(env);
        test = t;
      end
      "ct_mid_abort": begin
        c2c_test_ct_mid_abort t;
        t = new(env);
        test = t;
      end
      "ct_seq_wrap": begin
        c2c_test_ct_seq_wrap t;
        t = new(env);
        test = t;
      end
      "ct_mixed": begin
        c2c_test_ct_mixed t;
        t = new(env);
        test = t;
      end
      "ct_lane_death": begin
        c2c_test_ct_lane_death t;
        t = new(env);
        test = t;
      end
      "ct_mode": begin
        c2c_test_ct_mode t;
        t = new(env);
        test = t;
      end
      "ct_latency": begin
        c2c_test_ct_latency t;
        t = new(env);
        test = t;
      end
      "ct_tput": begin
        c2c_test_ct_tput t;
        t = new(env);
        test = t;
      end
      "ct_loss": begin
        c2c_test_ct_loss t;
        t = new(env);
        test = t;
      end
      "ct_random": begin
        c2c_test_ct_random t;
        t = new(env);
        test = t;
      end
      "ct_clean": begin
        c2c_test_ct_clean t;
        t = new(env);
        test = t;
      end
      "ct_len": begin
        c2c_test_ct_len t;
        t = new(env);
        test = t;
      end
      // ---- end cut-through receive ----
      // ---- Link resets, retrains and the corrupted-flit loss ----
      "link_disable": begin
        c2c_test_link_disable t;
        t = new(env);
        test = t;
      end
      "link_disable_idle", "block_reset_idle": begin
        c2c_test_link_disable_idle t;
        t = new(env, test_name == "block_reset_idle");
        test = t;
      end
      "init_credit": begin
        c2c_test_init_credit t;
        t = new(env);
        test = t;
      end
      "retrain_counts": begin
        c2c_test_retrain_counts t;
        t = new(env);
        test = t;
      end
      "crc_loss": begin
        c2c_test_crc_loss t;
        t = new(env);
        test = t;
      end
      // ---- end link resets ----
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    test.run();
    $display("TEST PASSED %s CONFIG=%0d seed=%0d", test_name, CONFIG, seed);
    $finish;
  end

endmodule
