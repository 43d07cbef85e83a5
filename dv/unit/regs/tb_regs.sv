// tb_regs: testbench of the register unit gys_regs. Three unrelated clocks (APB 100 MHz, core
// 500 MHz, lane 390.625 MHz), a block reset per domain and the link resets; bench targets on
// the DBG, SB and window ports (reads answer a tag and the address after a random latency,
// the last word of each answers an error, the window target can hold its answer); every
// other input is driven by the tests. CONFIG selects the parameter set of gys_cfg_pkg (0
// SOCKET, 1 TESTCHIP); +test= selects the test (map, apply, irq, remote, inj, status, wr_rd).
// Prints TEST PASSED when the test ends without a failed check.
module tb_regs #(
    parameter int unsigned CONFIG = 0
);
  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam real APB_HALF_PS = 5000.0;
  localparam real CORE_HALF_PS = 1000.0;
  localparam real LANE_HALF_PS = 1280.0;

  regs_if vif ();

  logic [NUM_VCS-1:0] frame_err_clr;
  logic [NUM_PHY-1:0] force_fail;
  logic [NUM_PHY-1:0] inj_bit_flip;
  logic [NUM_PHY-1:0] inj_prbs_err;
  logic [NUM_VCS-1:0] inj_poison;
  logic [NUM_PHY-1:0] prbs_cnt_clr;
  logic [NUM_PHY-1:0] prbs_cnt_busy;
  logic [NUM_PHY-1:0][15:0] prbs_cnt;

  assign vif.frame_err_clr = gys_cfg_pkg::MAX_VCS'(frame_err_clr);
  assign vif.force_fail = gys_reg_pkg::MAX_PHY'(force_fail);
  assign vif.inj_bit_flip = gys_reg_pkg::MAX_PHY'(inj_bit_flip);
  assign vif.inj_prbs_err = gys_reg_pkg::MAX_PHY'(inj_prbs_err);
  assign vif.inj_poison = gys_cfg_pkg::MAX_VCS'(inj_poison);

  initial vif.clk_apb = 1'b0;
  initial vif.clk_core = 1'b0;
  initial vif.clk_lane = 1'b0;
  always #(APB_HALF_PS) vif.clk_apb = ~vif.clk_apb;
  always #(CORE_HALF_PS) vif.clk_core = ~vif.clk_core;
  always #(LANE_HALF_PS) vif.clk_lane = ~vif.clk_lane;

  gys_regs #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(gys_cfg_pkg::REPLAY_DEPTH_TAB[CONFIG]),
      .RXBUF_BYTES (gys_cfg_pkg::RXBUF_BYTES_TAB[CONFIG]),
      .TRACE_DEPTH (gys_cfg_pkg::TRACE_DEPTH_TAB[CONFIG]),
      .NUM_COUNTERS(gys_cfg_pkg::NUM_COUNTERS_TAB[CONFIG]),
      .DESKEW_DEPTH(gys_cfg_pkg::DESKEW_DEPTH_TAB[CONFIG])
  ) u_dut (
      .i_clk_apb        (vif.clk_apb),
      .i_rst_apb_n      (vif.rst_apb_n),
      .i_clk_core       (vif.clk_core),
      .i_rst_core_n     (vif.rst_core_n),
      .i_link_rst_core_n(vif.link_rst_core_n),
      .i_clk_lane       (vif.clk_lane),
      .i_rst_lane_n     (vif.rst_lane_n),
      .i_link_rst_lane_n(vif.link_rst_lane_n),
      .i_apb_psel       (vif.psel),
      .i_apb_penable    (vif.penable),
      .i_apb_pwrite     (vif.pwrite),
      .i_apb_paddr      (vif.paddr),
      .i_apb_pwdata     (vif.pwdata),
      .i_apb_pstrb      (vif.pstrb),
      .i_apb_pprot      (vif.pprot),
      .o_apb_pready     (vif.pready),
      .o_apb_prdata     (vif.prdata),
      .o_apb_pslverr    (vif.pslverr),
      .o_dbg_req_valid  (vif.dbg_req_valid),
      .o_dbg_req        (vif.dbg_req),
      .i_dbg_rsp_valid  (vif.dbg_rsp_valid),
      .i_dbg_rsp        (vif.dbg_rsp),
      .o_sb_req_valid   (vif.sb_req_valid),
      .o_sb_req         (vif.sb_req),
      .i_sb_rsp_valid   (vif.sb_rsp_valid),
      .i_sb_rsp         (vif.sb_rsp),
      .o_win_req_valid  (vif.win_req_valid),
      .o_win_req        (vif.win_req),
      .i_win_rsp_valid  (vif.win_rsp_valid),
      .i_win_rsp        (vif.win_rsp),
      .i_rmt_req_valid  (vif.rmt_req_valid),
      .o_rmt_req_ready  (vif.rmt_req_ready),
      .i_rmt_req        (vif.rmt_req),
      .o_rmt_rsp_valid  (vif.rmt_rsp_valid),
      .o_rmt_rsp        (vif.rmt_rsp),
      .o_qos_cfg        (vif.qos_cfg),
      .o_pack_cfg       (vif.pack_cfg),
      .o_credit_cfg     (vif.credit_cfg),
      .i_ts_wrap        (vif.ts_wrap),
      .o_replay_cfg     (vif.replay_cfg),
      .o_lane_cfg       (vif.lane_cfg),
      .o_rx_mode        (vif.rx_mode),
      .o_cut_thru       (vif.cut_thru),
      .i_lane_status    (vif.lane_status),
      .i_core_status    (vif.core_status),
      .o_frame_err_clr  (frame_err_clr),
      .o_sw_retrain     (vif.sw_retrain),
      .o_clear_failed   (vif.clear_failed),
      .o_force_fail     (force_fail),
      .o_link_disable   (vif.link_disable),
      .i_evt_lane       (vif.evt_lane),
      .o_prbs_cnt_clr   (prbs_cnt_clr),
      .i_prbs_cnt_busy  (prbs_cnt_busy),
      .i_prbs_cnt       (prbs_cnt),
      .i_evt_core       (vif.evt_core),
      .i_dbg_irq        (vif.dbg_irq),
      .i_sb_irq         (vif.sb_irq),
      .o_inj_flit_crc   (vif.inj_flit_crc),
      .o_inj_seq        (vif.inj_seq),
      .o_inj_ack_drop   (vif.inj_ack_drop),
      .o_inj_nack_drop  (vif.inj_nack_drop),
      .o_inj_bit_flip   (inj_bit_flip),
      .o_inj_bit        (vif.inj_bit),
      .o_inj_prbs_err   (inj_prbs_err),
      .o_inj_fec        (vif.inj_fec),
      .o_inj_fec_lane   (vif.inj_fec_lane),
      .o_inj_fec_pos    (vif.inj_fec_pos),
      .o_inj_fec_count  (vif.inj_fec_count),
      .o_inj_fec_val    (vif.inj_fec_val),
      .o_inj_poison     (inj_poison),
      .o_inj_sb_crc     (vif.inj_sb_crc),
      .o_irq_err        (vif.irq_err),
      .o_irq_link       (vif.irq_link),
      .o_irq_dbg        (vif.irq_dbg),
      .o_irq_raw        (vif.irq_raw)
  );

  // ---------------------------------------------------------------------------------------
  // Stand-in for the PRBS error counts of gys_pcs (its unit page, PRBS error count): the tests
  // give one wrong bit per lane cycle per lane on vif.evt_lane.prbs_err; the count (16 bits,
  // saturating) is shown PCS_LAG lane cycles late, as the value crossing shows it. A clear
  // acts PCS_CLR_LAG lane cycles after its pulse (the crossing into the receive clock; the bits
  // counted in that cycle count after it), and busy is high from the pulse's next cycle until
  // the count shown is one taken after the clear.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PCS_LAG = 6;
  localparam int unsigned PCS_CLR_LAG = 4;

  logic [NUM_PHY-1:0][15:0] pcs_cnt;
  logic [NUM_PHY-1:0][PCS_LAG-1:0][15:0] pcs_shown;
  logic [NUM_PHY-1:0][PCS_CLR_LAG-1:0] pcs_clr_dly;
  int unsigned pcs_wait[NUM_PHY];

  always @(posedge vif.clk_lane) begin
    for (int p = 0; p < NUM_PHY; p++) begin
      if (!vif.rst_lane_n) begin
        pcs_cnt[p] <= '0;
        pcs_shown[p] <= '0;
        pcs_clr_dly[p] <= '0;
        pcs_wait[p] = 0;
      end else begin
        logic [15:0] c;
        c = pcs_clr_dly[p][PCS_CLR_LAG-1] ? 16'd0 : pcs_cnt[p];
        if (vif.evt_lane.prbs_err[p] && (c != 16'hFFFF)) c = c + 16'd1;
        pcs_cnt[p] <= c;
        pcs_shown[p] <= {pcs_shown[p][PCS_LAG-2:0], pcs_cnt[p]};
        pcs_clr_dly[p] <= {pcs_clr_dly[p][PCS_CLR_LAG-2:0], prbs_cnt_clr[p]};
        if (prbs_cnt_clr[p]) pcs_wait[p] = PCS_CLR_LAG + PCS_LAG + 1;
        else if (pcs_wait[p] != 0) pcs_wait[p]--;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PHY; p++) begin
      prbs_cnt[p] = pcs_shown[p][PCS_LAG-1];
      prbs_cnt_busy[p] = (pcs_wait[p] != 0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bench targets of the register bus (core clock)
  // ---------------------------------------------------------------------------------------
  function automatic gys_reg_pkg::reg_rsp_t target_rsp(gys_reg_pkg::reg_req_t q, logic [7:0] tag,
                                                       logic [15:0] err_addr);
    gys_reg_pkg::reg_rsp_t r;
    r.err   = (q.addr == err_addr);
    r.rdata = (q.write || r.err) ? '0 : {tag, 8'h00, q.addr};
    return r;
  endfunction

  int unsigned dbg_wait;
  int unsigned sb_wait;
  int unsigned win_wait;
  gys_reg_pkg::reg_req_t dbg_q;
  gys_reg_pkg::reg_req_t sb_q;
  gys_reg_pkg::reg_req_t win_q;

  initial begin
    vif.dbg_reqs = 0;
    vif.sb_reqs = 0;
    vif.win_reqs = 0;
    vif.win_hold = 1'b0;
    dbg_wait = 0;
    sb_wait = 0;
    win_wait = 0;
  end

  always @(posedge vif.clk_core) begin
    vif.dbg_rsp_valid <= 1'b0;
    vif.sb_rsp_valid  <= 1'b0;
    vif.win_rsp_valid <= 1'b0;
    if (vif.dbg_req_valid) begin
      if (dbg_wait != 0) $fatal(1, "DBG request while one is outstanding");
      dbg_q = vif.dbg_req;
      vif.dbg_last <= vif.dbg_req;
      vif.dbg_reqs <= vif.dbg_reqs + 1;
      dbg_wait = 1 + ($urandom % 4);
    end else if (dbg_wait == 1) begin
      vif.dbg_rsp_valid <= 1'b1;
      vif.dbg_rsp <= target_rsp(dbg_q, 8'hDB, 16'h1FFC);
      dbg_wait = 0;
    end else if (dbg_wait != 0) begin
      dbg_wait--;
    end
    if (vif.sb_req_valid) begin
      if (sb_wait != 0) $fatal(1, "SB request while one is outstanding");
      sb_q = vif.sb_req;
      vif.sb_last <= vif.sb_req;
      vif.sb_reqs <= vif.sb_reqs + 1;
      sb_wait = 1 + ($urandom % 3);
    end else if (sb_wait == 1) begin
      vif.sb_rsp_valid <= 1'b1;
      vif.sb_rsp <= target_rsp(sb_q, 8'h5B, 16'h20FC);
      sb_wait = 0;
    end else if (sb_wait != 0) begin
      sb_wait--;
    end
    if (vif.win_req_valid) begin
      if (win_wait != 0) $fatal(1, "window request while one is outstanding");
      win_q = vif.win_req;
      vif.win_last <= vif.win_req;
      vif.win_reqs <= vif.win_reqs + 1;
      win_wait = 2;
    end else if ((win_wait == 1) && !vif.win_hold) begin
      vif.win_rsp_valid <= 1'b1;
      vif.win_rsp <= target_rsp(win_q, 8'hEE, 16'hFFFC);
      win_wait = 0;
    end else if (win_wait > 1) begin
      win_wait--;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Resets, stimulus defaults and the test
  // ---------------------------------------------------------------------------------------
  initial begin
    regs_model m;
    regs_env env;
    regs_test_base test;
    string name;
    vif.rst_apb_n = 1'b0;
    vif.rst_core_n = 1'b0;
    vif.rst_lane_n = 1'b0;
    vif.link_rst_core_n = 1'b0;
    vif.link_rst_lane_n = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    vif.rmt_req_valid = 1'b0;
    vif.rmt_req = '0;
    vif.ts_wrap = 1'b0;
    vif.lane_status = '0;
    vif.core_status = '0;
    vif.evt_lane = '0;
    vif.evt_core = '0;
    vif.dbg_irq = '0;
    vif.sb_irq = '0;
    repeat (8) @(posedge vif.clk_apb);
    #1;
    vif.rst_apb_n = 1'b1;
    @(posedge vif.clk_core);
    #1 vif.rst_core_n = 1'b1;
    @(posedge vif.clk_lane);
    #1 vif.rst_lane_n = 1'b1;
    repeat (4) @(posedge vif.clk_core);
    #1 vif.link_rst_core_n = 1'b1;
    @(posedge vif.clk_lane);
    #1 vif.link_rst_lane_n = 1'b1;
    repeat (4) @(posedge vif.clk_apb);
    m   = new(CONFIG);
    env = new(vif, m);
    if (!$value$plusargs("test=%s", name)) name = "map";
    case (name)
      "map": begin
        regs_test_map t;
        t = new(env);
        test = t;
      end
      "apply": begin
        regs_test_apply t;
        t = new(env);
        test = t;
      end
      "irq": begin
        regs_test_irq t;
        t = new(env);
        test = t;
      end
      "remote": begin
        regs_test_remote t;
        t = new(env);
        test = t;
      end
      "inj": begin
        regs_test_inj t;
        t = new(env);
        test = t;
      end
      "status": begin
        regs_test_status t;
        t = new(env);
        test = t;
      end
      "wr_rd": begin
        regs_test_wr_rd t;
        t = new(env);
        test = t;
      end
      default: regs_log::fail({"unknown test ", name});
    endcase
    test.run();
    $display("TEST PASSED regs %s CONFIG=%0d (%0d checks)", name, CONFIG, regs_log::checks);
    $finish;
  end

  initial begin
    #(200_000_000);
    regs_log::fail("timeout");
  end
endmodule
