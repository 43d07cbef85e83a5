// c2c_test_reg_repair: link controls under full load both ways. A software retrain
// (CMD.SW_RETRAIN) at end A; then a forced failure of an active physical lane of end A
// (FORCE_FAIL): the spare substitutes, LANE_FAILED shows the lane and the link comes back at
// full width; with do_clear (test reg_clear_failed) then CLEAR_FAILED: the failed set empties
// and the link retrains at the widest width. Every message is delivered once and in order
// throughout (the flits lost in each retrain come back by the resynchronization's replay);
// IRQ_LINK_RAW shows the retrains and the lane failure. Each recovery time is printed.
class c2c_test_reg_repair extends c2c_test_reg_base;
  bit do_clear;

  function new(c2c_env env, string name = "reg_repair");
    super.new(env, name);
    do_clear = 0;
  endfunction

  task automatic check_width(int d, string what);
    logic [31:0] st;
    rd(d, 16'h0400, st);
    if ((st[7:6] != st[9:8]) || !st[4] || !st[5]) begin
      $fatal(1, "%s: end %0d after %s: LINK_STATUS 0x%08h: not up at equal widths", name, d, what,
             st);
    end
  endtask

  virtual task body();
    logic [31:0] v, w0;
    int unsigned lane;
    bring_up(1);
    // After the bring-up: the block reset clears the model.
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    for (int d = 0; d < 2; d++) env.regs[d].check_wr(16'h0510, '1);
    rd(0, 16'h0400, w0);
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    cmd(0, gys_reg_pkg::CMD_SW_RETRAIN);
    wait_up_again("sw_retrain");
    expect_irq(0, 16'h0510, 32'h4, "retrain");
    env.lane_cycles(2000);
    lane = env.pick(env.num_phy - 1);
    env.regs[0].check_wr(16'h0028, 32'd1 << lane);
    wait_up_again("force_fail");
    rd(0, 16'h0408, v);
    if (v != (32'd1 << lane)) begin
      $fatal(1, "%s: LANE_FAILED 0x%08h after FORCE_FAIL of lane %0d", name, v, lane);
    end
    expect_irq(0, 16'h0510, 32'h8, "lane failure");
    check_width(0, "force_fail");
    rd(0, 16'h0400, v);
    if (v[7:6] != w0[7:6]) begin
      $fatal(1, "%s: width %0d after the repair, %0d before: the spare did not substitute", name,
             v[7:6], w0[7:6]);
    end
    env.lane_cycles(2000);
    if (!do_clear) begin
      env.stop_feeding();
      report_regs();
      return;
    end
    cmd(0, gys_reg_pkg::CMD_CLEAR_FAILED);
    wait_up_again("clear_failed");
    // The status is a snapshot of the lane domain a few hundred nanoseconds old at most.
    for (int i = 0; i < 20; i++) begin
      rd(0, 16'h0408, v);
      if (v == 0) break;
      env.lane_cycles(100);
    end
    if (v != 0) $fatal(1, "%s: LANE_FAILED 0x%08h after CLEAR_FAILED", name, v);
    check_width(0, "clear_failed");
    check_width(1, "clear_failed");
    env.lane_cycles(2000);
    env.stop_feeding();
    report_regs();
  endtask
endclass
