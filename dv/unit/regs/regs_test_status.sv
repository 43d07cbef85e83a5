// regs_test_status: the STATUS block and the link controls. Random lane and core status
// values read back in the fields of doc/registers.rst; PRBS error counts per lane from the
// lane events, cleared by any write; FRAME_ERR W1C as clear pulses to gys_tx_qos; CMD,
// FORCE_FAIL and CONTROL reach the lane domain as one pulse each, a lane set and a level.
class regs_test_status extends regs_test_base;
  function new(regs_env env_);
    super.new(env_);
  endfunction

  task check_status();
    gys_reg_pkg::lane_status_t s;
    gys_reg_pkg::core_status_t c;
    bit [31:0] e;
    s = '0;
    s.train_state = 4'(urand(16));
    s.lanes_up = 1'(urand(2));
    s.init_done = 1'(urand(2));
    s.tx_width = 2'(urand(4));
    s.rx_width = 2'(urand(4));
    s.retrain_cause = 4'(urand(16));
    for (int l = 0; l < num_lanes; l++) begin
      s.tx_map[l] = 4'(urand(16));
      s.rx_map[l] = 4'(urand(16));
    end
    for (int p = 0; p < num_phy; p++) begin
      s.lane_failed[p] = 1'(urand(2));
      s.fail_reason[p] = 4'(urand(8));
      s.rx_locked[p]   = 1'(urand(2));
      s.prbs_locked[p] = 1'(urand(2));
    end
    s.tx_ready_drop_sticky = 1'(urand(2));
    s.link_down_sticky = 1'(urand(2));
    s.replay_outstanding = 16'(urand(65536));
    s.rtt_last = 16'(urand(65536));
    s.fec_active = 1'(urand(2));
    s.fec_offer = 1'(urand(2));
    s.fec_far_offer = 1'(urand(2));
    c = '0;
    for (int v = 0; v < num_vcs; v++) begin
      c.credit_avail[v] = 11'(urand(2048));
      c.held_slots[v]   = 11'(urand(2048));
    end
    @(posedge vif.clk_lane);
    #1 vif.lane_status = s;
    @(posedge vif.clk_core);
    #1 vif.core_status = c;
    env.core_cycles(60);
    env.rd_expect(
        gys_reg_pkg::R_LINK_STATUS, {
        16'd0, s.retrain_cause, 2'd0, s.rx_width, s.tx_width, s.init_done, s.lanes_up, s.train_state
        }, "LINK_STATUS");
    e = 0;
    for (int p = 0; p < num_phy; p++) begin
      e[p] = s.rx_locked[p];
      e[16+p] = s.prbs_locked[p];
    end
    env.rd_expect(gys_reg_pkg::R_LANE_STATUS, e, "LANE_STATUS");
    e = 0;
    for (int p = 0; p < num_phy; p++) e[p] = s.lane_failed[p];
    env.rd_expect(gys_reg_pkg::R_LANE_FAILED, e, "LANE_FAILED");
    env.rd_expect(gys_reg_pkg::R_LINK_STICKY, {30'd0, s.link_down_sticky, s.tx_ready_drop_sticky},
                  "LINK_STICKY");
    e = 0;
    for (int l = 0; l < num_lanes; l++) e[4*l+:4] = s.tx_map[l];
    env.rd_expect(gys_reg_pkg::R_TX_MAP, e, "TX_MAP");
    e = 0;
    for (int l = 0; l < num_lanes; l++) e[4*l+:4] = s.rx_map[l];
    env.rd_expect(gys_reg_pkg::R_RX_MAP, e, "RX_MAP");
    e = 0;
    for (int p = 0; (p < num_phy) && (p < 8); p++) e[4*p+:4] = s.fail_reason[p];
    env.rd_expect(gys_reg_pkg::R_FAIL_REASON0, e, "FAIL_REASON0");
    e = 0;
    if (num_phy > 8) e[3:0] = s.fail_reason[8];
    env.rd_expect(gys_reg_pkg::R_FAIL_REASON1, e, "FAIL_REASON1");
    env.rd_expect(gys_reg_pkg::R_REPLAY_STATUS, {s.rtt_last, s.replay_outstanding},
                  "REPLAY_STATUS");
    // FEC page, registers: [0] ACTIVE, [1] OFFER, [2] FAR_OFFER.
    env.rd_expect(gys_reg_pkg::R_FEC_STATUS, {29'd0, s.fec_far_offer, s.fec_offer, s.fec_active},
                  "FEC_STATUS");
    for (int v = 0; v < 8; v++) begin
      e = (v < num_vcs) ? {5'd0, c.held_slots[v], 5'd0, c.credit_avail[v]} : 0;
      env.rd_expect(16'(gys_reg_pkg::R_CREDIT_STATUS0 + 4 * v), e, $sformatf("CREDIT_STATUS[%0d]", v
                    ));
    end
  endtask

  task check_prbs();
    int unsigned n[9];
    for (int p = 0; p < 9; p++) n[p] = (p < num_phy) ? urand(40) : 0;
    for (int c = 0; c < 200; c++) begin
      @(posedge vif.clk_lane);
      #1;
      vif.evt_lane.prbs_err = '0;
      for (int p = 0; p < num_phy; p++) begin
        if (c < n[p]) vif.evt_lane.prbs_err[p] = 1'b1;
      end
    end
    #1 vif.evt_lane.prbs_err = '0;
    env.core_cycles(60);
    for (int p = 0; p < 9; p++) begin
      env.rd_expect(16'(gys_reg_pkg::R_PRBS_ERR_CNT0 + 4 * p), n[p], $sformatf(
                    "PRBS_ERR_CNT[%0d]", p));
    end
    // Any write clears, whatever the data; a write without a byte enabled does not.
    env.wr_ok(16'(gys_reg_pkg::R_PRBS_ERR_CNT0 + 4 * 1), 32'h0, 4'h0);
    env.wr_ok(16'(gys_reg_pkg::R_PRBS_ERR_CNT0 + 4 * 0), 32'h0, 4'h8);
    env.core_cycles(80);
    env.rd_expect(gys_reg_pkg::R_PRBS_ERR_CNT0, 0, "PRBS_ERR_CNT[0] after a write");
    env.rd_expect(16'(gys_reg_pkg::R_PRBS_ERR_CNT0 + 4), n[1], "PRBS_ERR_CNT[1] after PSTRB 0");
  endtask

  task check_frame_err();
    bit [7:0] st;
    bit [7:0] clr_seen;
    bit on;
    st = 8'(rand32()) & 8'(m.ones(num_vcs));
    @(posedge vif.clk_core);
    #1 vif.core_status.frame_err_sticky = st;
    env.rd_expect(gys_reg_pkg::R_FRAME_ERR, st, "FRAME_ERR");
    clr_seen = 0;
    on = 1;
    fork
      while (on) begin
        @(negedge vif.clk_core);
        clr_seen |= vif.frame_err_clr;
      end
    join_none
    env.wr_ok(gys_reg_pkg::R_FRAME_ERR, 32'h0000_00A5);
    env.core_cycles(4);
    on = 0;
    regs_log::check(clr_seen == (8'hA5 & 8'(m.ones(num_vcs))), $sformatf(
                    "FRAME_ERR W1C gave clear pulses 0x%02h", clr_seen));
  endtask

  task check_controls();
    int unsigned n_rt, n_cf;
    bit [8:0] ff;
    bit [8:0] ff_exp;
    bit on;
    n_rt = 0;
    n_cf = 0;
    ff   = 0;
    on   = 1;
    fork
      while (on) begin
        @(negedge vif.clk_lane);
        if (vif.sw_retrain) n_rt++;
        if (vif.clear_failed) n_cf++;
        ff |= vif.force_fail;
      end
    join_none
    env.wr_ok(gys_reg_pkg::R_CMD, 32'h1);
    env.wr_ok(gys_reg_pkg::R_CMD, 32'h2);
    env.wr_ok(gys_reg_pkg::R_CMD, 32'h3);
    env.wr_ok(gys_reg_pkg::R_CMD, 32'h1, 4'h0);
    ff_exp = 9'(rand32()) & 9'(m.ones(num_phy));
    env.wr_ok(gys_reg_pkg::R_FORCE_FAIL, 32'(ff_exp));
    env.apb_cycles(20);
    on = 0;
    regs_log::check((n_rt == 2) && (n_cf == 2), $sformatf(
                    "CMD: %0d retrain, %0d clear pulses", n_rt, n_cf));
    regs_log::check(ff == ff_exp, $sformatf(
                    "FORCE_FAIL 0x%03h reached the lanes as 0x%03h", ff_exp, ff));
    env.wr_ok(gys_reg_pkg::R_CONTROL, 32'h1);
    env.lane_cycles(6);
    regs_log::check(vif.link_disable, "LINK_DISABLE did not reach the lane domain");
    env.wr_ok(gys_reg_pkg::R_CONTROL, 32'h0);
    env.lane_cycles(6);
    regs_log::check(!vif.link_disable, "LINK_DISABLE stayed set");
  endtask

  // Every FEC_STATUS field alone, so a swapped or stuck bit cannot hide behind random values.
  task check_fec_status();
    for (int b = 0; b < 4; b++) begin
      gys_reg_pkg::lane_status_t s;
      s = '0;
      s.fec_active = (b == 0);
      s.fec_offer = (b == 1);
      s.fec_far_offer = (b == 2);
      @(posedge vif.clk_lane);
      #1 vif.lane_status = s;
      env.core_cycles(60);
      env.rd_expect(gys_reg_pkg::R_FEC_STATUS, (b < 3) ? (32'h1 << b) : 0, $sformatf(
                    "FEC_STATUS with status bit %0d alone", b));
      env.rd_expect(gys_reg_pkg::R_LINK_STATUS, 0, "LINK_STATUS beside the FEC status");
    end
  endtask

  virtual task run();
    check_fec_status();
    for (int n = 0; n < 4; n++) check_status();
    check_prbs();
    check_frame_err();
    check_controls();
  endtask
endclass
