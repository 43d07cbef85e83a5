// c2c_test_reg_pstrb: writes with PSTRB all zero to the RO registers. Registers page, APB4
// protocol: a write with PSTRB all zero does nothing and completes without error (the RO
// rule, PSLVERR, is for a write with a byte enabled). With the link up and idle, at both ends,
// every RO register of every block of the register model (GEN, STATUS, IRQ, INJ, DBG with
// every CNT_VAL word, HIST_*, TRACE_STATUS, DRAIN_STATUS, DRAIN_BEATS, SB) is written with
// PSTRB 0 and the complement of its value, and read after: no PSLVERR, and the value unchanged
// (the register model's value for a register that is not live; a live one is read before too
// and must read the same, unless an idle link moves it by itself: moving()). Then traffic.
class c2c_test_reg_pstrb extends c2c_test_reg_base;
  function new(c2c_env env);
    super.new(env, "reg_pstrb");
  endfunction

  // Live registers that an idle link moves by itself: the sideband's keepalive counts, and the
  // ACK round trip of the null-flit exchange.
  static function bit moving(string n);
    return (n == "SB_TX_PKTS") || (n == "SB_RX_PKTS") || (n == "REPLAY_STATUS");
  endfunction

  // Every RO register of end e: written with PSTRB 0, read after (and before, for a live one)
  task automatic write_all(int e, output int unsigned n);
    n = 0;
    foreach (env.regs[e].model.regs[a]) begin
      c2c_reg r;
      logic [31:0] v0, v1;
      r = env.regs[e].model.regs[a];
      if (r.access != REG_RO) continue;
      v0 = r.read_value();
      if (r.live) env.regs[e].check_rd(a, v0);
      env.regs[e].check_wr(a, ~v0, 4'h0);  // PSLVERR checked against the model: none
      env.regs[e].check_rd(a, v1);  // a register that is not live: the model's value
      if (r.live && !moving(r.name) && (v1 != v0)) begin
        $fatal(1, "%s: end %0d %s at 0x%04h: 0x%08h before a PSTRB 0 write, 0x%08h after", name, e,
               r.name, a, v0, v1);
      end
      n++;
    end
  endtask

  virtual task body();
    int unsigned n[2];
    bring_up(1);
    env.lane_cycles(2000);
    fork
      write_all(0, n[0]);
      write_all(1, n[1]);
    join
    for (int e = 0; e < 2; e++) begin
      $display("MEASURED %s end%0d_ro_registers_written %0d", name, e, n[e]);
      if (n[e] == 0) $fatal(1, "%s: end %0d: no RO register in the model", name, e);
    end
    for (int d = 0; d < 2; d++) env.send_random(d, 60, 1, 5, '1, 5);
    report_regs();
  endtask
endclass
