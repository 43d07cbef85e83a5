// c2c_test_skew_beyond: a data lane skewed beyond its deskew FIFO. From reset, on a clean
// channel with the spare free, one lane in use of direction A to B is late against the others
// by LATE_BEYOND blocks (test skew_beyond: 14 at TESTCHIP, FIFO 4; 24 at SOCKET, FIFO 16) or
// by exactly DESKEW_DEPTH (test skew_depth; one block less still aligns). Lane format page,
// Deskew: a FIFO that fills before alignment marks the skew too large for that lane; protocol
// page: a lane failure retrains the link and the spare replaces the lane. The alignment
// watchdog runs at WATCHDOG = 6000. Expected within UP_MAX lane cycles (two watchdog periods,
// each training and a retrain on the spare): both ends up at full width, B's LANE_FAILED
// naming the late lane alone (A's at most that lane), and B's DESKEW_OVF counts naming it: at
// least one on that logical lane and more than on any other (read at link up; none after it).
// Then traffic both ways, every message delivered exactly once.
class c2c_test_skew_beyond extends c2c_test_reg_base;
  bit at_depth;
  localparam int unsigned WATCHDOG = 6000;
  localparam longint unsigned UP_MAX = 20_000;
  localparam logic [15:0] R_LANE_FAILED = 16'h0408;
  localparam logic [15:0] R_LINK_STATUS = 16'h0400;
  localparam logic [15:0] R_DBG_CMD = 16'h1004;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h2;

  static function string variant_name(bit at_depth);
    if (at_depth) return "skew_depth";
    return "skew_beyond";
  endfunction

  function new(c2c_env env, bit at_depth);
    super.new(env, variant_name(at_depth));
    this.at_depth = at_depth;
  endfunction

  // Snapshot of end e's counters, and the DESKEW_OVF count of each logical lane (its counter
  // read without the register model, which knows no snapshot).
  task automatic read_ovf(int e, output longint unsigned n[]);
    logic [31:0] lo, hi;
    logic err;
    n = new[env.num_phy - 1];
    env.regs[e].check_wr(R_DBG_CMD, CMD_SNAPSHOT);
    for (int l = 0; l < int'(env.num_phy) - 1; l++) begin
      int c;
      c = env.cnt.plan.index_of(P_DESKEW_OVF, l);
      if (c < 0) $fatal(1, "%s: no counter holds DESKEW_OVF of logical lane %0d", name, l);
      env.regs[e].rd(16'(16'h1200 + 8 * c), lo, err);
      env.regs[e].rd(16'(16'h1204 + 8 * c), hi, err);
      n[l] = {hi[15:0], lo};
    end
  endtask

  virtual task body();
    int unsigned late;
    int unsigned blocks;
    int unsigned full;
    longint unsigned took;
    logic [31:0] f[2], st[2];
    longint unsigned ovf[2][];
    logic [3:0] ts[2];
    if (env.cnt == null) $fatal(1, "%s: the counter check is off: DESKEW_OVF cannot be read", name);
    env.lane_cycles(1);
    full = env.expected_width(env.num_phy - 1);
    blocks = at_depth ? env.deskew_depth : ((env.cfg == gys_cfg_pkg::CFG_SOCKET) ? 24 : 14);
    late = env.pick(env.num_phy - 1);
    env.lane[0].skew_bits[late] = 66 * blocks;
    env.tune.watchdog = 20'(WATCHDOG);
    env.tune.en = 1'b1;
    $display("%s: lane %0d of direction 0 late by %0d blocks (deskew FIFO %0d), watchdog %0d",
             name, late, blocks, env.deskew_depth, WATCHDOG);
    env.reset_both();
    env.model.unpredicted_errors = 1;  // the restarts may retrain the far end
    env.model.lane_loss = 1;
    took = 0;
    ts[0] = 4'hF;
    ts[1] = 4'hF;
    while (!env.link_up()) begin
      env.lane_cycles(1);
      took++;
      for (int e = 0; e < 2; e++) begin
        if (env.probe[e].train_state != ts[e]) begin
          ts[e] = env.probe[e].train_state;
          $display("[%0t] end %s: training state %0d, failed %b", $time, e ? "B" : "A", ts[e],
                   env.probe[e].lane_failed);
        end
      end
      if (took > UP_MAX) begin
        rd(1, R_LINK_STATUS, st[1]);
        rd(1, R_LANE_FAILED, f[1]);
        $fatal(1, "%s: link not up %0d lane cycles after reset: B LINK_STATUS 0x%08h %s 0x%0h",
               name, UP_MAX, st[1], "LANE_FAILED", f[1]);
      end
    end
    $display("MEASURED %s link_up_lane_cycles %0d", name, took);
    env.cnt_wait();
    for (int e = 0; e < 2; e++) begin
      rd(e, R_LANE_FAILED, f[e]);
      rd(e, R_LINK_STATUS, st[e]);
      read_ovf(e, ovf[e]);
    end
    $write("MEASURED %s deskew_ovf_at_B", name);
    foreach (ovf[1][l]) $write(" %0d", ovf[1][l]);
    $display(" (late logical lane %0d) LANE_FAILED 0x%0h / 0x%0h", late, f[0], f[1]);
    if (f[1] != (32'd1 << late)) begin
      $fatal(1, "%s: B LANE_FAILED 0x%0h: the late lane %0d alone expected", name, f[1], late);
    end
    if ((f[0] & ~(32'd1 << late)) != 0) begin
      $fatal(1, "%s: A LANE_FAILED 0x%0h: a lane other than the late one %0d", name, f[0], late);
    end
    for (int e = 0; e < 2; e++) begin
      if ((st[e][7:6] != 2'(full)) || (st[e][9:8] != 2'(full))) begin
        $fatal(1, "%s: end %0d LINK_STATUS 0x%08h: not at the full width %0d", name, e, st[e],
               full);
      end
    end
    if (ovf[1][late] == 0) begin
      $fatal(1, "%s: B DESKEW_OVF of the late logical lane %0d is 0", name, late);
    end
    foreach (ovf[1][l]) begin
      if ((l != late) && (ovf[1][l] >= ovf[1][late])) begin
        $fatal(1, "%s: B DESKEW_OVF %0d on logical lane %0d, %0d on the late lane %0d: %s", name,
               ovf[1][l], l, ovf[1][late], late, "it does not name the late lane");
      end
    end
    // No overflow once up: the counts at the end are those read now.
    for (int e = 0; e < 2; e++) begin
      foreach (ovf[e][l]) begin
        env.cnt.xp.exact(e, P_DESKEW_OVF, l, ovf[e][l], "the count at link up: none since");
      end
    end
    for (int d = 0; d < 2; d++) env.send_random(d, 60, 1, 5, '1, 5);
  endtask
endclass
