// c2c_test_reset_valid: block reset with messages waiting on every VC slave. Both ends write
// CONTROL.LINK_DISABLE, so the link goes down and, with no credit, every ingress queue fills:
// TVALID high and TREADY low on every VC of both ends. Then i_rst_n falls at both ends and
// every TVALID falls at the same instant (AMBA AXI4-Stream: TVALID is driven low during
// reset; the block's reset is asynchronous, each domain enters it a few cycles later, common
// cells page). Expected: no assertion fires; after the reset the link comes up and traffic is
// delivered exactly once.
class c2c_test_reset_valid extends c2c_test_reg_base;
  localparam logic [15:0] R_CONTROL = 16'h0020;
  localparam longint unsigned FILL_MAX = 20_000;

  function new(c2c_env env);
    super.new(env, "reset_valid");
  endfunction

  // Every configured VC of both ends: a message offered (TVALID) and not taken (TREADY low)
  function bit all_waiting();
    for (int d = 0; d < 2; d++) begin
      logic [gys_cfg_pkg::MAX_VCS-1:0] vld;
      logic [gys_cfg_pkg::MAX_VCS-1:0] rdy;
      vld = env.vif[d].s_tvalid;
      rdy = env.vif[d].s_tready;
      for (int v = 0; v < int'(env.num_vcs); v++)
      if ((vld[v] !== 1'b1) || (rdy[v] !== 1'b0)) return 0;
    end
    return 1;
  endfunction

  virtual task body();
    longint unsigned t;
    longint unsigned took;
    bring_up(1);
    for (int e = 0; e < 2; e++) env.regs[e].check_wr(R_CONTROL, 32'h1);
    t = 0;
    while (env.link_up()) begin
      env.lane_cycles(1);
      if (++t > FILL_MAX) $fatal(1, "%s: the link stays up with LINK_DISABLE set", name);
    end
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(env.num_vcs); v++) begin
        for (int i = 0; i < 40; i++) env.drv[d].push(env.make_msg(v, 16 * (1 + env.pick(5)), 0));
      end
    end
    t = 0;
    while (!all_waiting()) begin
      env.lane_cycles(1);
      if (++t > FILL_MAX) begin
        $fatal(1, "%s: not every VC waits (TVALID 0x%0h / 0x%0h, TREADY 0x%0h / 0x%0h)", name,
               env.vif[0].s_tvalid, env.vif[1].s_tvalid, env.vif[0].s_tready, env.vif[1].s_tready);
      end
    end
    env.lane_cycles(200);
    if (!all_waiting()) $fatal(1, "%s: a waiting VC was served with the link disabled", name);
    $display("[%0t] %s: every VC waits at both ends; reset with TVALID low", $time, name);
    env.reset_both(32, 1);
    env.wait_link_up(200_000, took);
    $display("MEASURED %s link_up_lane_cycles %0d", name, took);
    env.cnt_wait();
    for (int d = 0; d < 2; d++) env.send_random(d, 100, 1, 5, '1, 5);
  endtask
endclass
