// c2c_test_sb_remote: register accesses through the remote window (0x8000 + X reaches the far
// end's register X over the sideband), from both ends at the same time, one register of each
// class, checked against the far end's register model: RW (SCRATCH, a TUNE shadow) written
// and read back, and read locally at the far end too; RO (ID, CONFIG0) read, and a write
// refused with PSLVERR and no change; W1S and W1C (the far end's IRQ_DBG SET and RAW); WO
// (CMD with no bit set) reads zero; WC (PRBS_ERR_CNT); an unmapped far address gives PSLVERR;
// a register of the far end's SB block. The far end's LAST_ACCESS is unchanged by remote
// accesses. The forwarded clock runs at its shortest half period. Then the far end's link
// interrupt: end B's LINK_DISABLE takes the link down and end A sees it in SB_FAR_IRQ_LINK
// and in IRQ_LINK_RAW bit 7 (the far end's link interrupt).
class c2c_test_sb_remote extends c2c_test_reg_base;
  function new(c2c_env env);
    super.new(env, "sb_remote");
  endfunction

  task automatic classes(int d);
    c2c_reg_agent ag;
    logic [31:0] v, w;
    logic err;
    ag = env.regs[d];
    // Two random values: the second write replaces the first.
    for (int i = 0; i < 2; i++) begin
      ag.check_wr(16'h800C, $urandom());
      ag.check_rd(16'h800C, v);
    end
    ag.check_wr(16'h8104, $urandom());
    ag.check_rd(16'h8104, v);
    ag.check_rd(16'h8000, v);
    ag.check_rd(16'h8004, v);
    ag.check_wr(16'h8000, $urandom());
    ag.check_rd(16'h8000, v);
    // W1S and W1C on the far end's debug interrupt line
    ag.check_wr(16'h852C, 32'h1);
    ag.rd(16'h8520, v, err);
    if (err || !v[0])
      $fatal(1, "%s: %s: far IRQ_DBG_RAW 0x%08h after a remote SET", name, ag.name, v);
    ag.check_rd(16'h852C, w);
    ag.check_wr(16'h8520, 32'h1);
    ag.rd(16'h8520, v, err);
    if (err || v[0])
      $fatal(1, "%s: %s: far IRQ_DBG_RAW 0x%08h after a remote W1C", name, ag.name, v);
    ag.check_wr(16'h8024, 32'h0);
    ag.check_rd(16'h8024, v);
    ag.check_wr(16'h8480, $urandom());
    ag.check_rd(16'h8480, v);
    ag.check_rd(16'h8300, v);
    ag.check_wr(16'h8300, $urandom());
    ag.check_rd(16'hA000, v);
    ag.check_rd(16'hA03C, v);
  endtask

  virtual task body();
    logic [31:0] v;
    bring_up(1);
    // The shortest half period (H = 4) at both ends: half the time per remote access (every
    // other test runs the sideband at the reset half period).
    for (int d = 0; d < 2; d++) env.regs[d].check_wr(16'h2000, 32'h1_0804);
    wait_sb_up();
    // Both ends reach each other at the same time.
    fork
      classes(0);
      classes(1);
    join
    // The far end's SCRATCH as the far end reads it locally
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_rd(16'h000C, v);
      env.regs[d].check_rd(16'h0018, v);  // LAST_ACCESS: the local access before, not a remote one
    end
    check_sb_counts();
    // The far end's link interrupt
    for (int d = 0; d < 2; d++) env.regs[d].check_wr(16'h0510, '1);
    env.regs[1].check_wr(16'h0020, 32'h1);
    // Polled in steps of 100 lane cycles, for at most 5000 as before.
    for (int i = 0; i < 50; i++) begin
      env.lane_cycles(100);
      env.regs[0].check_rd(16'h2030, v);
      if (v[1]) break;
    end
    if (!v[1]) $fatal(1, "%s: SB_FAR_IRQ_LINK 0x%08h: end B's link down not seen", name, v);
    expect_irq(0, 16'h0510, 32'h80, "far end's link interrupt");
    env.regs[1].check_wr(16'h0020, 32'h0);
    bring_up(0);
    env.send_random(0, 40, 1, 5, '1, 10);
    env.send_random(1, 40, 1, 5, '1, 10);
    report_regs();
  endtask
endclass
