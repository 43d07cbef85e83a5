// c2c_test_sb_stuck: the sideband data from end B to end A stuck at zero. A remote read from
// end A fails after the remote timeout with PSLVERR; end A's sideband goes down after its
// retry limit (SB_STICKY down and remote timeout, SB_STATUS not up) with the sideband-down and
// remote-failure error interrupts. The line is released: the sticky bits clear, the sideband
// comes up again and remote reads work. The forwarded clock runs at its shortest half period
// and end A's retransmit timer is shortened, so that the retry limit is reached sooner; the
// remote timeout stays below the time to reach it, so that the access fails by its timeout.
// Counters: the sideband events of both ends (below and c2c_cnt_expect).
class c2c_test_sb_stuck extends c2c_test_reg_base;
  localparam int unsigned RMT_TIMEOUT = 8_000;  // core cycles
  // End A's retransmit timer, core cycles (reset 4096): above a remote read's round trip at the
  // shortest half period (about 1200), and the retry limit (8) times it over twice RMT_TIMEOUT.
  localparam int unsigned SB_TIMEOUT = 2_048;

  function new(c2c_env env);
    super.new(env, "sb_stuck");
  endfunction

  virtual task body();
    logic [31:0] v;
    logic err;
    realtime t0;
    bring_up(1);
    for (int d = 0; d < 2; d++) env.regs[d].check_wr(16'h2000, 32'h1_0804);
    env.regs[0].check_wr(16'h2004, SB_TIMEOUT);
    wait_sb_up();
    env.regs[0].check_wr(16'h203C, RMT_TIMEOUT);
    env.regs[0].check_wr(16'h0500, '1);
    env.sb[1].stuck = 1;
    t0 = $realtime;
    env.regs[0].rd(16'h8000, v, err);
    $display("MEASURED %s remote_fail_ns %0.0f", name, ($realtime - t0) / 1000.0);
    if (err !== 1'b1) $fatal(1, "%s: remote read over a stuck sideband without PSLVERR", name);
    for (int i = 0; i < 2000; i++) begin
      env.regs[0].rd(16'h200C, v, err);
      if (v[0]) break;
    end
    // A line stuck at zero may fail one CRC as well (SB_STICKY.CRC).
    if ((v[2:0] & 3'b101) != 3'b101) begin
      $fatal(1, "%s: SB_STICKY 0x%08h: down and remote timeout expected", name, v);
    end
    env.regs[0].rd(16'h2008, v, err);
    if (v[0]) $fatal(1, "%s: SB_STATUS 0x%08h: up with the far end silent", name, v);
    expect_irq(0, 16'h0500, 32'h6000, "sideband down and remote access failed");
    env.sb[1].stuck = 0;
    env.regs[0].check_wr(16'h200C, 32'h7);
    for (int i = 0; i < 5000; i++) begin
      env.regs[0].rd(16'h2008, v, err);
      if (v[0]) break;
    end
    if (!v[0]) $fatal(1, "%s: sideband not up again after the line was released", name);
    env.regs[0].check_wr(16'h203C, 65535);
    env.regs[0].check_rd(16'h8000, v);
    env.regs[1].check_rd(16'h8000, v);
    report_regs();
    expect_counters();
  endtask

  // End A's read over the stuck line: its RD_REQ crosses the good line and is served at B
  // (an access that failed may still have been done at the far end), its answer never
  // arrives; A resends the oldest outstanding packet at each expiry of its timer, SB_CTRL's
  // limit of 8 times, and the next expiry takes it down (once: the line is released before
  // the resync can succeed, and nothing fails after). Each of A's resends reaches B as a
  // duplicate of a packet B already holds. B's own packets to A are lost too, but its timer
  // runs at the reset value (4096): its limit would take 9 x 4096 core cycles without
  // progress from its first unanswered packet, twice A's 9 x 2048, and the line is released as
  // soon as A is down. Remote accesses served: at A B's read; at B A's read after the release,
  // and A's failed read if its request entered A's window (B's acknowledges are lost, so up to
  // four packets sent before it, keepalives and interrupt events, may fill the window until A
  // goes down, and the request is never sent). Expiries: at most one per timer period of the
  // end.
  function void expect_counters();
    if (env.cnt == null) return;
    env.cnt.xp.exact(0, P_SB_DOWN, 0, 1, "retry limit reached once");
    env.cnt.xp.exact(1, P_SB_DOWN, 0, 0, "retry limit not reached before the release");
    env.cnt.xp.exact(0, P_SB_RMT_REQ, 0, 1, "end B's read");
    env.cnt.xp.range(1, P_SB_RMT_REQ, 0, 1, 2, "end A's read after, its failed one if sent");
    env.cnt.xp.per_cycle(0, P_SB_TIMEOUT, 0, 9, "8 resends and the down", SB_TIMEOUT);
    env.cnt.xp.per_cycle(0, P_SB_RETRY, 0, 8, "the retry limit", SB_TIMEOUT);
    env.cnt.xp.per_cycle(1, P_SB_TIMEOUT, 0, 0, "its answers lost", 4096);
    env.cnt.xp.per_cycle(1, P_SB_RETRY, 0, 0, "its answers lost", 4096);
    env.cnt.xp.per_cycle(1, P_SB_DUP, 0, 8, "end A's resends", SB_TIMEOUT);
  endfunction
endclass
