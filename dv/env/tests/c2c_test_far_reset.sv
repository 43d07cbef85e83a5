// c2c_test_far_reset: a block reset of end A alone, under A's traffic, with the sideband up.
// B's lanes all lose lock together: a lost link, not a lane repair. B must send no repair
// request for it (B's SB_REPAIR_CNT sent count unchanged) and A, once up again, must hold no
// far-end failure (SB_REPAIR_CNT received zero, LANE_FAILED zero, both ends at full width).
// Losses as the reset test defines them: B's traffic is drained before the reset, so that
// nothing B holds survives into the new link; what A held and what was in flight towards B is
// cleared with the reset (model, probes and A's register model restart, both monitors muted
// for MUTE_CYCLES while B's receive path empties). The traffic after the relink must then be
// delivered exactly, with the credit balance of the base test.
class c2c_test_far_reset extends c2c_test_reg_base;
  localparam longint unsigned MUTE_CYCLES = 3000;
  localparam longint unsigned SB_WAIT = 20_000;  // lane cycles of margin for late requests

  function new(c2c_env env, string n = "far_reset");
    super.new(env, n);
  endfunction

  // A's transmit lanes going down before A's block reset, and back before its release: none
  // here (A's reset stops every lane in the same cycle); a derived test staggers them.
  virtual task automatic lanes_down();
  endtask

  virtual task automatic lanes_back();
  endtask

  // Block reset of end A only, as the environment's reset of both ends does it for one end.
  task automatic reset_a();
    for (int d = 0; d < 2; d++) env.mon[d].abort();
    lanes_down();
    #(c2c_env::RST_SKEW_PS);
    env.ctrl.rst_n_a = 1'b0;
    env.lane[0].tx_ready = 1'b0;
    env.lane_cycles(c2c_env::RST_REACH_CYCLES);
    env.drv[0].abort();
    env.lane_cycles(32);
    env.regs[0].reset();
    lanes_back();
    #(c2c_env::RST_SKEW_PS);
    env.ctrl.rst_n_a = 1'b1;
    env.lane_cycles(16);
    env.lane[0].tx_ready = 1'b1;
  endtask

  virtual task body();
    logic [31:0] rep_b0, rep_b1, rep_a, f[2], st[2];
    bit b_down;
    longint unsigned t;
    int unsigned full;
    full = env.expected_width(env.num_phy - 1);
    bring_up(1);
    wait_sb_up();
    rd(1, 16'h2038, rep_b0);
    // Both ways at load, then B's traffic drained while A keeps sending.
    for (int d = 0; d < 2; d++) env.send_random(d, 60, 1, 5, '1, 5);
    env.lane_cycles(1500);
    env.send_random(0, 400, 1, 5, '1, 5);
    t = 0;
    while ((env.drv[1].backlog() != 0) || (env.model.outstanding(
        1
    ) != 0)) begin
      env.lane_cycles(1);
      t++;
      if (t > 200_000) $fatal(1, "%s: B's traffic not drained", name);
    end
    if (env.drv[0].backlog() == 0) $fatal(1, "%s: A's traffic ended before the reset", name);
    reset_a();
    // B's lanes go down (its receive lanes all lose lock): the lost link happened.
    b_down = 0;
    for (longint unsigned c = 0; c < MUTE_CYCLES; c++) begin
      if (!env.probe[1].lanes_up) b_down = 1;
      env.lane_cycles(1);
    end
    if (!b_down) $fatal(1, "%s: B's lanes stayed up through A's reset", name);
    env.model.clear();
    env.clear_probes();
    env.model.unpredicted_errors = 1;  // what B made of A's reset is not predicted
    env.model.lane_loss = 1;
    for (int d = 0; d < 2; d++) env.mon[d].resume();
    env.wait_link_up(200_000, t);
    $display("MEASURED %s relink_within_lane_cycles %0d", name, t + MUTE_CYCLES);
    wait_sb_up();
    env.lane_cycles(SB_WAIT);
    rd(1, 16'h2038, rep_b1);
    rd(0, 16'h2038, rep_a);
    for (int d = 0; d < 2; d++) begin
      rd(d, 16'h0408, f[d]);
      rd(d, 16'h0400, st[d]);
    end
    $display("MEASURED %s repair_requests_sent_by_B %0d received_by_A %0d", name,
             16'(rep_b1[15:0] - rep_b0[15:0]), rep_a[31:16]);
    if ((rep_b1[15:0] != rep_b0[15:0]) || (rep_a[31:16] != 0)) begin
      $fatal(1, "%s: SB_REPAIR_CNT B 0x%08h (0x%08h before A's reset), A 0x%08h: %s", name, rep_b1,
             rep_b0, rep_a, "a lost link must send no repair request");
    end
    for (int d = 0; d < 2; d++) begin
      if ((f[d] != 0) || !st[d][4] || (st[d][7:6] != 2'(full)) || (st[d][9:8] != 2'(full))) begin
        $fatal(1, "%s: end %0d LANE_FAILED 0x%0h LINK_STATUS 0x%08h: %s", name, d, f[d], st[d],
               "up at full width with no failed lane expected");
      end
    end
    for (int d = 0; d < 2; d++) env.send_random(d, 100, 1, 5, '1, 5);
    report_regs();
  endtask
endclass
