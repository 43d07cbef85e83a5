// c2c_test_am_far: the two ends run different AM intervals. After the bring-up at the reset
// values, software writes AM_INTERVAL (effect: link reset) at each end through its APB agent,
// A_INTERVAL at end A and B_INTERVAL at end B (more than twice A's plus the margin, so that a
// receiver that took its own interval for the far end's would find B's AMs missing), applies
// them and takes both links through a link reset (CONTROL.LINK_DISABLE set, then cleared)
// before any traffic. The link comes up again and then carries full load both ways for
// RUN_CYCLES lane cycles (many of B's intervals) with no retrain at either end, and every
// message is delivered exactly once and in order.
class c2c_test_am_far extends c2c_test_reg_base;
  localparam logic [15:0] A_INTERVAL = 16'd256;
  localparam logic [15:0] B_INTERVAL = 16'd2048;
  localparam longint unsigned RUN_CYCLES = 30_000;
  localparam longint unsigned UP_MAX = 200_000;

  function new(c2c_env env);
    super.new(env, "am_far");
  endfunction

  virtual task body();
    longint unsigned took;
    longint unsigned rt[2];
    logic [31:0] st;
    bring_up(1);
    tune(16'h0114, 32'(A_INTERVAL), 0);
    tune(16'h0114, 32'(B_INTERVAL), 1);
    for (int d = 0; d < 2; d++) env.regs[d].check_wr(16'h0020, 32'h1);
    took = 0;
    while (env.probe[0].lanes_up || env.probe[1].lanes_up) begin
      env.lane_cycles(1);
      took++;
      if (took > 1000) $fatal(1, "%s: lanes still up %0d cycles after LINK_DISABLE", name, took);
    end
    env.lane_cycles(100);
    for (int d = 0; d < 2; d++) env.regs[d].check_wr(16'h0020, 32'h0);
    env.wait_link_up(UP_MAX, took);
    $display("MEASURED %s relink_lane_cycles %0d intervals A %0d B %0d", name, took, A_INTERVAL,
             B_INTERVAL);
    for (int d = 0; d < 2; d++) begin
      rd(d, 16'h0400, st);
      if (!st[4] || (st[7:6] != st[9:8])) begin
        $fatal(1, "%s: end %0d LINK_STATUS 0x%08h: not up at equal widths", name, d, st);
      end
      rt[d] = env.probe[d].n_retrain;
    end
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(RUN_CYCLES);
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s end_%0d_retrains_under_load %0d in %0d lane cycles", name, d,
               env.probe[d].n_retrain - rt[d], RUN_CYCLES);
      if (env.probe[d].n_retrain != rt[d]) begin
        rd(d, 16'h0400, st);
        $fatal(1, "%s: end %0d retrained %0d times with the far end's AM interval %0d %s 0x%08h",
               name, d, env.probe[d].n_retrain - rt[d], (d == 0) ? B_INTERVAL : A_INTERVAL,
               "(none expected), LINK_STATUS", st);
      end
    end
    report_regs();
  endtask
endclass
