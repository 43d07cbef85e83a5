// c2c_test_reg_base: frame of the tests that drive the design through its registers: tuning
// values written to the shadows and applied, error injection, commands, and reads of the
// status block. Every access is checked against the register model of its end.
class c2c_test_reg_base extends c2c_test_base;
  function new(c2c_env env, string name);
    super.new(env, name);
  endfunction

  // Writes a tuning shadow at both ends (or one end: d = 0 or 1), then applies.
  task automatic tune(logic [15:0] addr, logic [31:0] value, int d = -1);
    int unsigned busy;
    for (int e = 0; e < 2; e++) begin
      if ((d >= 0) && (e != d)) continue;
      env.regs[e].check_wr(addr, value);
    end
    for (int e = 0; e < 2; e++) begin
      if ((d >= 0) && (e != d)) continue;
      env.regs[e].apply(busy);
    end
  endtask

  // One injection of a kind at end d (``inj_kind_e``); lane and bit for the lane kinds, VC for
  // poison.
  task automatic inject(int d, gys_reg_pkg::inj_kind_e kind, int unsigned lane = 0,
                        int unsigned bit_idx = 0, int unsigned vc = 0, bit rpt = 0);
    logic [31:0] c;
    c = {rpt, 4'd0, 3'(vc), 1'b0, 7'(bit_idx), 4'd0, 4'(lane), 4'd0, 4'(kind)};
    env.regs[d].inject(c);
  endtask

  task automatic inject_stop(int d);
    env.regs[d].check_wr(16'h0608, 32'h2);
  endtask

  task automatic cmd(int d, int unsigned bit_idx);
    env.regs[d].check_wr(16'h0024, 32'd1 << bit_idx);
  endtask

  task automatic rd(int d, logic [15:0] addr, output logic [31:0] v);
    env.regs[d].check_rd(addr, v);
  endtask

  // The IRQ RAW bits of a line must include want; they are cleared afterwards.
  task automatic expect_irq(int d, logic [15:0] raw_addr, logic [31:0] want, string what);
    logic [31:0] raw;
    rd(d, raw_addr, raw);
    if ((raw & want) != want) begin
      $fatal(1, "%s: end %0d: IRQ RAW 0x%04h is 0x%08h, %s (0x%08h) missing", name, d, raw_addr,
             raw, what, want);
    end
    env.regs[d].check_wr(raw_addr, raw);
  endtask

  // A retrain under way: the link first goes down, then up again; the time from the call to
  // the link up is a MEASURED figure named after the step.
  task automatic wait_up_again(string what);
    longint unsigned t;
    t = 0;
    while (env.link_up() && (t < 20_000)) begin
      env.lane_cycles(1);
      t++;
    end
    if (env.link_up()) $fatal(1, "%s: %s: the link never went down", name, what);
    env.wait_link_up(200_000, t);
    $display("MEASURED %s %s_lane_cycles %0d", name, what, t);
  endtask

  // Both ends' SB_STATUS.UP: after a block reset the sideband resynchronizes (SYNC every
  // SB_TIMEOUT core cycles until answered) before remote accesses can succeed.
  task automatic wait_sb_up();
    for (int d = 0; d < 2; d++) begin
      logic [31:0] v;
      logic err;
      int unsigned n;
      n = 0;
      do begin
        env.regs[d].rd(16'h2008, v, err);
        n++;
        if (n > 5000) $fatal(1, "%s: end %0d sideband not up: SB_STATUS 0x%08h", name, d, v);
      end while (err || !v[0]);
    end
  endtask

  // Both ends' SB_STATUS with no packet outstanding in the same poll: every sequenced packet
  // sent (resends included) has been acknowledged, so no resend is still to come. Polled every
  // 100 lane cycles, for at most max_cycles. Ends a wait for the retries of a run of sideband
  // errors as soon as they are done; a keepalive leaves the window within one round trip.
  task automatic wait_sb_quiet(longint unsigned max_cycles);
    logic [31:0] v[2];
    longint unsigned t;
    t = 0;
    forever begin
      logic err;
      for (int d = 0; d < 2; d++) env.regs[d].rd(16'h2008, v[d], err);
      if ((v[0][11:8] == 0) && (v[1][11:8] == 0)) break;
      if (t >= max_cycles) begin
        $fatal(1, "%s: sideband packets still outstanding after %0d lane cycles: %s", name, t,
               $sformatf("SB_STATUS 0x%08h 0x%08h", v[0], v[1]));
      end
      env.lane_cycles(100);
      t += 100;
    end
  endtask

  function void report_regs();
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_counts();
      $display("%s: end %0d: %0d register accesses, %0d PSLVERR", name, d, env.regs[d].n_calls,
               env.regs[d].mon.n_errors);
    end
  endfunction

  // The sideband counters of both ends against the packet monitors: packets sent (resends
  // included) against the frames on the sender's wires, CRC-good packets received and CRC
  // errors against the receiver's wires. The sideband never rests (keepalives), so a packet
  // may be in flight while the counters are read: each count may differ by one.
  task automatic check_sb_counts();
    for (int d = 0; d < 2; d++) begin
      logic [31:0] tx, rx, ce;
      longint unsigned m_tx, m_rx, m_ce;
      logic err;
      env.regs[d].rd(16'h2010, tx, err);
      env.regs[1-d].rd(16'h2014, rx, err);
      env.regs[1-d].rd(16'h2018, ce, err);
      m_tx = env.sbmon_tx[d].n_good + env.sbmon_tx[d].n_bad;
      m_rx = env.sbmon_rx[d].n_good;
      m_ce = env.sbmon_rx[d].n_bad;
      $display("MEASURED %s sideband_%0d_packets sent %0d (wire %0d) received %0d (wire %0d) %s",
               name, d, tx, m_tx, rx, m_rx, $sformatf("crc_errors %0d (wire %0d)", ce, m_ce));
      if ((tx > m_tx + 1) || (m_tx > tx + 1) || (rx > m_rx + 1) || (m_rx > rx + 1) ||
          (ce > m_ce + 1) || (m_ce > ce + 1)) begin
        $fatal(1, "%s: sideband %0d: SB_TX_PKTS %0d, SB_RX_PKTS %0d, SB_CRC_ERRS %0d; %s", name, d,
               tx, rx, ce, $sformatf("the wires carried %0d frames, %0d good, %0d failed", m_tx,
                                     m_rx, m_ce));
      end
    end
  endtask
endclass
