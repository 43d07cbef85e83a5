// c2c_test_repair_base: frame of the lane-repair state tests (forced failures, clears, lane
// returns): the sideband switched off at both ends, a forced failure, waits for both ends to
// settle on a failed set and a width read from the registers (LANE_FAILED, LINK_STATUS), and a
// watch that both ends keep them, lane cycle by lane cycle, with no retrain.
class c2c_test_repair_base extends c2c_test_reg_base;
  localparam logic [15:0] R_LINK_STATUS = 16'h0400;
  localparam logic [15:0] R_LANE_FAILED = 16'h0408;
  localparam logic [15:0] R_FAIL_REASON0 = 16'h0418;
  localparam logic [15:0] R_FORCE_FAIL = 16'h0028;
  localparam logic [15:0] R_SB_CTRL = 16'h2000;
  localparam logic [31:0] SB_CTRL_OFF = 32'h0000_0808;  // reset divider and retries, EN 0
  localparam int unsigned POLL = 100;  // lane cycles between two polls of the registers

  function new(c2c_env env, string name);
    super.new(env, name);
  endfunction

  // The width code of the configuration's full width.
  function int unsigned full_width();
    return env.expected_width(env.num_phy - 1);
  endfunction

  task automatic sb_off();
    for (int e = 0; e < 2; e++) env.regs[e].check_wr(R_SB_CTRL, SB_CTRL_OFF);
  endtask

  task automatic force_fail(int e, int unsigned lane);
    env.regs[e].check_wr(R_FORCE_FAIL, 32'd1 << lane);
    $display("[%0t] %s: end %0d FORCE_FAIL lane %0d", $time, name, e, lane);
  endtask

  // Both ends up, LANE_FAILED of end e equal to want[e] and both widths at width code w,
  // within max_cycles (polled); the time taken is a MEASURED figure named after the step.
  task automatic wait_settled(string what, logic [31:0] want[2], int unsigned w,
                              longint unsigned max_cycles);
    logic [31:0] f[2], st[2];
    longint unsigned t;
    bit ok;
    t = 0;
    forever begin
      ok = 1;
      for (int e = 0; e < 2; e++) begin
        rd(e, R_LANE_FAILED, f[e]);
        rd(e, R_LINK_STATUS, st[e]);
        if ((f[e] != want[e]) || !st[e][4] || !st[e][5] || (st[e][7:6] != 2'(w)) ||
            (st[e][9:8] != 2'(w)))
          ok = 0;
      end
      if (ok || (t >= max_cycles)) break;
      env.lane_cycles(POLL);
      t += POLL;
    end
    $display("MEASURED %s %s_settled_lane_cycles %0d LANE_FAILED 0x%0h / 0x%0h", name, what, t,
             f[0], f[1]);
    if (!ok) begin
      logic [31:0] r[2];
      for (int e = 0; e < 2; e++) rd(e, R_FAIL_REASON0, r[e]);
      $fatal(1, "%s: %s: after %0d lane cycles LANE_FAILED 0x%0h / 0x%0h, LINK_STATUS %s", name,
             what, t, f[0], f[1],
             $sformatf(
                 "0x%08h / 0x%08h, FAIL_REASON0 0x%08h / 0x%08h (expected 0x%0h / 0x%0h, %s %0d)",
                 st[0], st[1], r[0], r[1], want[0], want[1], "up at width code", w));
    end
  endtask

  // For n lane cycles both ends keep the failed sets want and width code w, with no retrain at
  // either end; the first change fails with the cause of the last retrain (LINK_STATUS).
  task automatic watch_stable(string what, logic [31:0] want[2], int unsigned w,
                              longint unsigned n);
    longint unsigned r0[2];
    for (int e = 0; e < 2; e++) r0[e] = env.probe[e].n_retrain;
    for (longint unsigned t = 0; t < n; t++) begin
      env.lane_cycles(1);
      for (int e = 0; e < 2; e++) begin
        if ((env.probe[e].n_retrain != r0[e]) || (32'(env.probe[e].lane_failed) != want[e]) ||
            (env.probe[e].tx_width != 2'(w)) || (env.probe[e].rx_width != 2'(w))) begin
          logic [31:0] st;
          logic [31:0] f;
          logic [31:0] r;
          rd(e, R_LINK_STATUS, st);
          rd(e, R_LANE_FAILED, f);
          rd(e, R_FAIL_REASON0, r);
          $fatal(1, "%s: %s: %0d lane cycles in, end %0d: %0d retrains, failed 0x%0h, %s", name,
                 what, t, e, env.probe[e].n_retrain - r0[e], env.probe[e].lane_failed,
                 $sformatf(
                     "widths %0d/%0d (expected 0x%0h at %0d, none); LINK_STATUS 0x%08h %s 0x%0h %s",
                     env.probe[e].tx_width, env.probe[e].rx_width, want[e], w, st, "LANE_FAILED",
                     f, $sformatf("FAIL_REASON0 0x%08h", r)));
        end
      end
    end
    $display("MEASURED %s %s_stable_lane_cycles %0d", name, what, n);
  endtask
endclass
