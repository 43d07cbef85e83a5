// c2c_test_reg_qos: the token-bucket reservations (TUNE QOS_RATE[v], effect refill) with
// every VC of end A kept full of four-slot messages. The arbiter is work-conserving: tokens
// only order the VCs, and only when the packer is congested (doc/units/tx_qos.rst). In the
// socket configuration the lanes are the bottleneck: the VC given a reservation of RATE_HI/256
// slots per core cycle (the others none, depth 0) must get at least nine tenths of it, and more
// than twice the mean of the others; then another VC likewise. In the test-chip configuration
// each VC is limited by its own credit and the path is not congested: the shares must stay
// equal (within a tenth) whatever the reservations. Counters: TOKEN_EMPTY and CREDIT_STALL
// of every VC at both ends (per-cycle waits, bounded below), RXB_LEN_ERR zero.
class c2c_test_reg_qos extends c2c_test_reg_base;
  localparam int unsigned RATE_HI = 256;
  // Lane cycles measured: over 2000 messages of the reserved VC at SOCKET and over 600 of each
  // VC at TESTCHIP, so that a share is known within 0.2 %, far within the tenth allowed.
  localparam int unsigned WINDOW = 8_000;
  // Lane cycles after a change of the reservations before the window: the token buckets refill
  // and the queues of the previous pattern drain.
  localparam int unsigned SETTLE = 2_000;
  localparam real LANE_PS = 2560.0;
  localparam real CORE_PS = 2000.0;

  function new(c2c_env env);
    super.new(env, "reg_qos");
  endfunction

  task automatic measure(int unsigned hi_vc, bit reserve);
    longint unsigned d0[gys_cfg_pkg::MAX_VCS];
    real share[gys_cfg_pkg::MAX_VCS];
    real cycles, others;
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      env.regs[0].check_wr(16'(16'h0160 + 4 * v),
                           (reserve && (v == int'(hi_vc))) ? {4'd0, 12'd64, 16'(RATE_HI)} : 32'd0);
    end
    tune(16'h0160, env.regs[0].model.find(16'h0160).mirror, 0);
    env.lane_cycles(SETTLE);
    for (int v = 0; v < int'(env.num_vcs); v++) d0[v] = env.model.delivered[0][v];
    env.lane_cycles(WINDOW);
    cycles = WINDOW * LANE_PS / CORE_PS;
    others = 0;
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      share[v] = 4.0 * (env.model.delivered[0][v] - d0[v]) / cycles;
      if (v != int'(hi_vc)) others += share[v] / (env.num_vcs - 1);
      $display("MEASURED %s vc%0d_slots_per_core_cycle %0.4f reserved %0d/256 (vc %0d)", name, v,
               share[v], (reserve && (v == int'(hi_vc))) ? RATE_HI : 0, hi_vc);
    end
    if (env.cfg == gys_cfg_pkg::CFG_SOCKET) begin
      if ((share[hi_vc] < 0.9 * RATE_HI / 256.0) || (share[hi_vc] < 2.0 * others)) begin
        $fatal(1, "%s: VC %0d reserved %0d/256 got %0.4f slots per core cycle, the others %0.4f",
               name, hi_vc, RATE_HI, share[hi_vc], others);
      end
    end else begin
      if ((share[hi_vc] > 1.1 * others) || (share[hi_vc] < 0.9 * others)) begin
        $fatal(1, "%s: uncongested: VC %0d got %0.4f slots per core cycle, the others %0.4f", name,
               hi_vc, share[hi_vc], others);
      end
    end
  endtask

  virtual task body();
    bring_up(1);
    fork
      begin : feed
        int unsigned feed_ep = env.feed_epoch;
        while (env.feed_epoch == feed_ep) begin
          for (int v = 0; v < int'(env.num_vcs); v++) begin
            while (env.drv[0].pending[v].size() < 4) env.drv[0].push(env.make_msg(v, 64, 0));
          end
          env.lane_cycles(1);
        end
      end
    join_none
    measure(0, 1);
    measure(1, 1);
    env.stop_feeding();
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      env.regs[0].check_wr(16'(16'h0160 + 4 * v), {4'd0, 12'd64, 16'd96});
    end
    tune(16'h0160, {4'd0, 12'd64, 16'd96}, 0);
    report_regs();
    expect_counters();
  endtask

  // Per-cycle waits, one count per core cycle at most since the clear. End B sends nothing:
  // no queued message, no wait. End A keeps every VC's queue full: in each measurement the
  // VCs without a reservation have a depth of 0, so a bucket of zero tokens with a queued
  // message (TOKEN_EMPTY at least once per VC, each VC unreserved in one of the two). At
  // TESTCHIP every VC is limited by its own credit (above), so its head waits for credit
  // (CREDIT_STALL at least once); at SOCKET the lanes limit, and credit may never run out.
  function void expect_counters();
    int unsigned stall_min;
    if (env.cnt == null) return;
    stall_min = (env.cfg == gys_cfg_pkg::CFG_SOCKET) ? 0 : 1;
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      env.cnt.xp.per_cycle(0, P_TOKEN_EMPTY, v, 1, "queued, no tokens while unreserved");
      env.cnt.xp.per_cycle(0, P_CREDIT_STALL, v, stall_min, "queued, credit-bound at TESTCHIP");
      env.cnt.xp.exact(1, P_TOKEN_EMPTY, v, 0, "end B queues nothing");
      env.cnt.xp.exact(1, P_CREDIT_STALL, v, 0, "end B queues nothing");
    end
  endfunction
endclass
