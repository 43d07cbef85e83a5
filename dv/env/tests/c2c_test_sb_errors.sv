// c2c_test_sb_errors: random bit errors on the sideband data both ways (forwarded clock at its
// shortest half period) while each end makes a run of remote accesses to the other: writes of
// INJ_CMD.GO (kind PRBS error with PRBS off, so the request only counts in INJ_COUNT) and
// SCRATCH writes and reads. No access may be lost or done twice: every one completes without
// PSLVERR, the far end's INJ_COUNT equals the GOs sent exactly, and each SCRATCH read returns
// the last value written. Every packet dropped on a CRC error is resent (there are retries; a
// lost bare ACK needs none); once the errors stop and no packet is outstanding, the packet
// counts match what the monitors decoded on the wires. Counters: the sideband events of both
// ends (c2c_cnt_expect: packets sent, received and failed against the monitors; below).
class c2c_test_sb_errors extends c2c_test_reg_base;
  // Rounds of GO, SCRATCH write and SCRATCH read: with INJ_CTRL before and INJ_COUNT after,
  // 11 remote accesses of each end, each a request and an answer; at 3,000 bit errors per
  // million about one packet in six is dropped.
  localparam int unsigned N = 3;
  localparam longint unsigned QUIET_MAX = 20_000;  // lane cycles: a few retransmit timeouts

  function new(c2c_env env);
    super.new(env, "sb_errors");
  endfunction

  task automatic accesses(int d);
    c2c_reg_agent ag;
    logic [31:0] v;
    ag = env.regs[d];
    ag.check_wr(16'h8600, 32'd7);
    for (int i = 0; i < int'(N); i++) begin
      ag.check_wr(16'h8608, 32'h1);
      ag.far_end.model.regs[16'h060C].mirror++;
      ag.check_wr(16'h800C, $urandom());
      ag.check_rd(16'h800C, v);
    end
    ag.check_rd(16'h860C, v);  // INJ_COUNT of the far end: exactly N more
  endtask

  virtual task body();
    logic [31:0] crc[2], rty[2];
    bring_up(1);
    // The shortest half period (H = 4) at both ends: half the time per packet. The retransmit
    // timer at half its reset value (still above a remote read's round trip at H = 4, about
    // 1200 core cycles): each packet lost to a bit error is resent twice as soon.
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_wr(16'h2000, 32'h1_0804);
      env.regs[d].check_wr(16'h2004, 32'd2048);
    end
    wait_sb_up();
    env.sb[0].ber_ppm = 3000;
    env.sb[1].ber_ppm = 3000;
    fork
      accesses(0);
      accesses(1);
    join
    env.sb[0].ber_ppm = 0;
    env.sb[1].ber_ppm = 0;
    wait_sb_quiet(QUIET_MAX);
    for (int d = 0; d < 2; d++) begin
      logic [31:0] v;
      rd(d, 16'h2018, crc[d]);
      rd(d, 16'h201C, rty[d]);
    end
    $display("MEASURED %s sideband_bits_flipped %0d %0d crc_errors %0d %0d retries %0d %0d", name,
             env.sb[0].bits_flipped, env.sb[1].bits_flipped, crc[0], crc[1], rty[0], rty[1]);
    if ((crc[0] + crc[1]) == 0) $fatal(1, "%s: sideband bit errors but no CRC error", name);
    // A lost bare ACK needs no resend (the next acknowledge is cumulative): retries are fewer
    // than CRC errors in general, but some sequenced packets were lost and resent.
    if ((rty[0] + rty[1]) == 0) begin
      $fatal(1, "%s: %0d CRC errors but no retry", name, crc[0] + crc[1]);
    end
    check_sb_counts();
    report_regs();
    expect_counters();
  endtask

  // Each end served exactly the far end's remote accesses (every one completed once, none
  // lost or done twice: 2 + 3N of them); no end went down (a packet lost nine times in a row
  // at these error rates, and every access completed). The errors do not say which packets
  // they hit, so resends and timer expiries are bounded: each resend follows an expiry, and an
  // expiry comes at least SB_TIMEOUT core cycles (2048 here, 4096 before the write) after the
  // last progress or sending; sb_crc_inject predicts them exactly. Duplicates: at most the
  // good frames received (c2c_cnt_expect).
  function void expect_counters();
    if (env.cnt == null) return;
    for (int e = 0; e < 2; e++) begin
      env.cnt.xp.exact(e, P_SB_RMT_REQ, 0, 2 + 3 * N, "the far end's remote accesses");
      env.cnt.xp.exact(e, P_SB_DOWN, 0, 0, "no retry limit reached");
      env.cnt.xp.per_cycle(e, P_SB_TIMEOUT, 0, 0, "at most one per timer period", 2048);
      env.cnt.xp.per_cycle(e, P_SB_RETRY, 0, 0, "one per expiry at most", 2048);
    end
  endfunction
endclass
