// c2c_test_reg_evt: frame of the register tests that count events with the debug unit's
// counters (DBG block): a counter is programmed with an event code of the specification's
// event table and enabled (CNT_SEL), all counters are cleared (DBG_CMD), and a snapshot
// (DBG_CMD) latches them all in one cycle before CNT_VAL is read.
class c2c_test_reg_evt extends c2c_test_reg_base;
  function new(c2c_env env, string name);
    super.new(env, name);
  endfunction

  // Counter c of end d counts event code (enabled); the counters of that end are cleared.
  task automatic cnt_program(int d, int unsigned c, logic [8:0] code);
    if (c >= gys_cfg_pkg::NUM_COUNTERS_TAB[env.cfg]) begin
      $fatal(1, "%s: counter %0d beyond the configuration's counters", name, c);
    end
    env.regs[d].check_wr(16'(16'h1100 + 4 * c), 32'h1_0000 | 32'(code));
    env.regs[d].check_wr(16'h1004, 32'h1);
  endtask

  // Snapshot of end d, then counters 0 .. n-1.
  task automatic cnt_read(int d, int unsigned n, output longint unsigned v[]);
    cnt_snapshot(d);
    cnt_values(d, n, v);
  endtask

  task automatic cnt_snapshot(int d);
    env.regs[d].check_wr(16'h1004, 32'h2);
  endtask

  // Counters 0 .. n-1 of end d as the last snapshot latched them.
  task automatic cnt_values(int d, int unsigned n, output longint unsigned v[]);
    v = new[n];
    for (int c = 0; c < int'(n); c++) begin
      logic [31:0] lo, hi;
      logic err;
      env.regs[d].rd(16'(16'h1200 + 8 * c), lo, err);
      if (err) $fatal(1, "%s: end %0d CNT_VAL[%0d] read gave PSLVERR", name, d, c);
      env.regs[d].rd(16'(16'h1204 + 8 * c), hi, err);
      if (err) $fatal(1, "%s: end %0d CNT_VAL[%0d] high word read gave PSLVERR", name, d, c);
      v[c] = {hi[15:0], lo};
    end
  endtask
endclass
