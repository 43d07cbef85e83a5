// c2c_test_dbg_race: the race of the requirements. End B's trace is drained into memory that
// answers SLVERR on one range while software retrains the link (CMD SW_RETRAIN at end B) under
// traffic. The error is logged once with its address (DRAIN_ERR_ADDR of the first failed
// burst, the error interrupt; DRAIN_SLVERR_CNT counts the responses of the bursts in flight);
// the link retrains and carries traffic with nothing lost or duplicated; the drain stays
// stopped, with no burst issued, until software resumes it, and then finishes.
class c2c_test_dbg_race extends c2c_test_dbg_base;
  function new(c2c_env env);
    super.new(env, "dbg_race");
  endfunction

  virtual task body();
    logic [31:0] st;
    int unsigned depth, nb;
    bit in_flight;
    c2c_axi_mem_slave s;
    s = env.axi[1];
    depth = gys_cfg_pkg::TRACE_DEPTH_TAB[env.cfg];
    bring_up(1);
    // After the bring-up: the block reset clears the model.
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    env.regs[1].check_wr(16'h0500, '1);
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    // Fill the ring: a software trigger after enough events
    trace_arm_on_code(1, 9'h000, depth / 2, depth / 2);
    env.regs[1].check_wr(16'h160C, 0);  // no code trigger: software only
    env.lane_cycles(3000);
    dbg_cmd(1, gys_reg_pkg::DC_TRACE_TRIGGER);
    wait_trace_state(1, gys_reg_pkg::TRACE_DONE, st);
    s.clear();
    s.b_delay_max = 40;  // slow responses: the retrain lands while bursts are in flight
    s.slverr_lo   = RING_BASE + 48'h200;
    s.slverr_hi   = RING_BASE + 48'h300;
    drain_setup(1, RING_BASE, 8192, 4);
    fork
      dbg_cmd(1, gys_reg_pkg::DC_DRAIN_START);
      begin
        env.lane_cycles(100 + env.pick(400));
        cmd(1, gys_reg_pkg::CMD_SW_RETRAIN);
        // The race is run when the retrain starts with bursts of the drain in flight: address
        // taken by the memory, response not yet accepted.
        in_flight = (s.aw_q.size() + s.b_q.size()) != 0;
      end
    join
    wait_drain(1, st);
    if (!st[1]) $fatal(1, "%s: drain not stopped on the SLVERR: DRAIN_STATUS 0x%08h", name, st);
    env.wait_link_up(200_000, link_up_cycles);
    $display("MEASURED %s retrain_lane_cycles %0d", name, link_up_cycles);
    // Stopped it stays, through the retrain and the traffic after it
    nb = s.bursts.size();
    env.lane_cycles(20_000);
    rd32(1, 16'h1714, st);
    if (!st[1] || st[0] || (s.bursts.size() != nb)) begin
      $fatal(1, "%s: drain moved without a resume: DRAIN_STATUS 0x%08h, %0d bursts, %0d before",
             name, st, s.bursts.size(), nb);
    end
    // The bursts already issued (four at most) are answered, SLVERR in the range too; the
    // first failure alone is logged (DRAIN_ERR_*), and DRAIN_SLVERR_CNT counts every response.
    if ((s.n_slverr == 0) || (s.n_slverr > 4)) begin
      $fatal(1, "%s: %0d SLVERR responses: one to four expected", name, s.n_slverr);
    end
    check_drain_err(1);
    rd32(1, 16'h1724, st);
    if (st != s.n_slverr) begin
      $fatal(1, "%s: DRAIN_SLVERR_CNT %0d, the memory gave %0d", name, st, s.n_slverr);
    end
    expect_irq(1, 16'h0500, 32'h800, "trace master SLVERR");
    if (in_flight) env.cov.sample_race(RACE_RETRAIN_IN_DRAIN);
    s.slverr_lo = '1;
    s.slverr_hi = '1;
    dbg_cmd(1, gys_reg_pkg::DC_DRAIN_RESUME);
    wait_drain(1, st);
    if (!st[2] || st[1]) $fatal(1, "%s: drain not done after the resume: 0x%08h", name, st);
    check_drain_regs(1, RING_BASE, 8192);
    env.stop_feeding();
    report_regs();
  endtask
endclass
