// c2c_test_enable_return: lanes enabled at one end only, then at both, with a link reset of end
// A (end 0) that end B (end 1) takes in the link-init handshake with its lanes up (registers
// page, LANE_ENABLE: a link-reset field; train unit page, Lane sets, Far-end return). Block
// reset of both ends; while the transmit ready holds the link reset, B writes LANE_ENABLE with
// two lanes left out (TESTCHIP 0x001: lanes 1 and 2; SOCKET 0x1CF: lanes 4 and 5), A keeps
// every lane. The link must come up narrower (x1, x4) with the left-out lanes failed at A and
// none at B. WARM lane cycles of traffic both ways, drained; both ends write LANE_ENABLE with
// every lane and apply; A's CONTROL.LINK_DISABLE set, DOWN_CYCLES lane cycles later cleared.
// Checked through the registers of both ends, traffic both ways from the relink on: within
// RETURN_MAX lane cycles of the release both ends are up and link-init done at full width both
// ways (x8, x2) with LANE_FAILED, FAIL_REASON0 and FAIL_REASON1 0, without any software clear,
// and stay so (polled) to RETURN_MAX lane cycles after the release; then CMD.SW_RETRAIN at A:
// the link is back at full width with no lane failed within SW_SETTLE lane cycles of its link
// up, and stays so to RETURN_MAX lane cycles after the command. Every message is delivered
// exactly once, in order and whole, counts and data (the link reset comes with nothing in
// flight, so no loss is allowed). The debug counters are not compared: B's link reset comes
// without a training, which the lane model does not see (c2c_cnt_plan).
class c2c_test_enable_return extends c2c_test_repair_base;
  localparam longint unsigned WARM = 500;  // lane cycles of traffic before the link reset
  localparam longint unsigned DRAIN_MAX = 20_000;
  localparam longint unsigned IDLE_SETTLE = 300;  // ACKs and credits back before the disable
  localparam longint unsigned DOWN_CYCLES = 300;  // LINK_DISABLE held
  localparam longint unsigned RETURN_MAX = 20_000;  // lane cycles from the release or command
  localparam longint unsigned SW_SETTLE = 1000;  // from the link up after SW_RETRAIN
  localparam longint unsigned FIRST_SETTLE = 2000;  // from the first link up to its status
  logic [31:0] all_lanes;
  logic [31:0] b_enable;  // B's LANE_ENABLE at the block reset
  int unsigned full;  // width code of the full width
  int unsigned narrow;  // width code of B's enabled lanes

  function new(c2c_env env, string n = "enable_return");
    super.new(env, n);
  endfunction

  // The channel of the bring-up, set before the block reset: the random skews and inversions of
  // both directions (random_lanes). A test of the same sequence on another channel overrides it.
  virtual task automatic set_channel();
    env.random_lanes();
  endtask

  function longint unsigned now();
    return env.probe[0].lane_cycles;
  endfunction

  // One end's LINK_STATUS, LANE_FAILED, FAIL_REASON0 and FAIL_REASON1, in that order.
  task automatic read_state(int e, output logic [31:0] v[4]);
    rd(e, gys_reg_pkg::R_LINK_STATUS, v[0]);
    rd(e, gys_reg_pkg::R_LANE_FAILED, v[1]);
    rd(e, gys_reg_pkg::R_FAIL_REASON0, v[2]);
    rd(e, gys_reg_pkg::R_FAIL_REASON1, v[3]);
  endtask

  function string state_str(int e, logic [31:0] v[4]);
    logic [31:0] st;
    logic [31:0] lf;
    logic [31:0] r0;
    logic [31:0] r1;
    bit up;
    bit done;
    int unsigned tx;
    int unsigned rx;
    string s;
    st = v[0];
    lf = v[1];
    r0 = v[2];
    r1 = v[3];
    up = st[4];
    done = st[5];
    tx = 1 << st[7:6];
    rx = 1 << st[9:8];
    s = $sformatf("end %0d LINK_STATUS 0x%08h (up %0d, done %0d, tx x%0d, rx x%0d)", e, st, up,
                  done, tx, rx);
    return $sformatf(
        "%s LANE_FAILED 0x%03h FAIL_REASON0 0x%08h FAIL_REASON1 0x%08h", s, lf, r0, r1
    );
  endfunction

  // Up and link-init done at width code w both ways, LANE_FAILED equal to failed, and (with
  // failed 0) no failure reason.
  function bit state_is(logic [31:0] v[4], int unsigned w, logic [31:0] failed);
    if (!v[0][4] || !v[0][5] || (v[0][7:6] != 2'(w)) || (v[0][9:8] != 2'(w))) return 0;
    if (v[1] != failed) return 0;
    return (failed != 0) || ((v[2] == 0) && (v[3] == 0));
  endfunction

  // Polls both ends until both read full width both ways and nothing failed in one round, at
  // most max_cycles lane cycles after t0 (the event what); fails with what both ends read. The
  // lane cycles from t0 to the first round in which each end read it are MEASURED figures
  // named after tag.
  task automatic wait_full(string tag, string what, longint unsigned t0,
                           longint unsigned max_cycles);
    logic [31:0] v[2][4];
    longint unsigned took[2];
    bit seen[2];
    bit ok[2];
    seen[0] = 0;
    seen[1] = 0;
    took[0] = 0;
    took[1] = 0;
    forever begin
      for (int e = 0; e < 2; e++) begin
        read_state(e, v[e]);
        ok[e] = state_is(v[e], full, 0);
        if (ok[e] && !seen[e]) begin
          seen[e] = 1;
          took[e] = now() - t0;
        end
      end
      if (ok[0] && ok[1]) break;
      if (now() - t0 >= max_cycles) begin
        string both;
        both = {state_str(0, v[0]), "; ", state_str(1, v[1])};
        $fatal(1, "%s: %0d lane cycles after %s, not both up at full width x%0d %s: %s", name,
               now() - t0, what, 1 << full, "with no lane failed", both);
      end
      env.lane_cycles(POLL);
    end
    $display("MEASURED %s %s_to_full_width_lane_cycles A %0d B %0d", name, tag, took[0], took[1]);
  endtask

  // Both ends keep reading full width both ways and nothing failed, polled until span lane
  // cycles after t0 (the event what); the first round that does not fails.
  task automatic hold_full(string what, longint unsigned t0, longint unsigned span);
    logic [31:0] v[2][4];
    int unsigned rounds;
    rounds = 0;
    while (now() - t0 < span) begin
      env.lane_cycles(POLL);
      for (int e = 0; e < 2; e++) read_state(e, v[e]);
      rounds++;
      if (!state_is(v[0], full, 0) || !state_is(v[1], full, 0)) begin
        string both;
        both = {state_str(0, v[0]), "; ", state_str(1, v[1])};
        $fatal(1, "%s: %0d lane cycles after %s, no longer both at full width x%0d %s: %s", name,
               now() - t0, what, 1 << full, "with no lane failed", both);
      end
    end
    $display("%s: full width and no lane failed at both ends in %0d polls to %0d %s %s", name,
             rounds, now() - t0, "lane cycles after", what);
  endtask

  // The link as B's enabled lanes make it: both ends at B's width, A with the lanes B left out
  // failed, B with none (polled from the link up, the status being a snapshot).
  task automatic check_first_link();
    logic [31:0] v[2][4];
    logic [31:0] want[2];
    longint unsigned t0;
    want[0] = all_lanes & ~b_enable;
    want[1] = 0;
    t0 = now();
    forever begin
      for (int e = 0; e < 2; e++) read_state(e, v[e]);
      if (state_is(v[0], narrow, want[0]) && state_is(v[1], narrow, want[1])) break;
      if (now() - t0 >= FIRST_SETTLE) begin
        $fatal(1, "%s: bring-up with B's LANE_ENABLE 0x%03h: %s 0x%03h / 0x%03h: %s; %s", name,
               b_enable, $sformatf("expected both up at x%0d, LANE_FAILED", 1 << narrow), want[0],
               want[1], state_str(0, v[0]), state_str(1, v[1]));
      end
      env.lane_cycles(POLL);
    end
    $display("MEASURED %s first_link x%0d LANE_FAILED 0x%03h / 0x%03h FAIL_REASON0 %s", name,
             1 << narrow, v[0][1], v[1][1], $sformatf("0x%08h / 0x%08h", v[0][2], v[1][2]));
  endtask

  virtual task body();
    longint unsigned t0;
    longint unsigned took;
    all_lanes = (32'd1 << env.num_phy) - 1;
    // Two lanes left out at B: lanes 4 and 5 at SOCKET, lane 1 and the spare at TESTCHIP
    if (env.num_phy > 3) b_enable = all_lanes & ~32'h030;
    else b_enable = 32'h001;
    full = full_width();
    narrow = env.expected_width($countones(b_enable));
    env.lane_enable[1] = b_enable;
    set_channel();
    bring_up(0);
    // Flits lost in the retrains come back by the resynchronization's replay
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    check_first_link();
    // Traffic both ways on every VC, drained before the link reset
    fork
      env.keep_fed(2, 1, 5, '1, 5);
    join_none
    env.lane_cycles(WARM);
    env.stop_feeding();
    env.wait_drained(DRAIN_MAX);
    env.lane_cycles(IDLE_SETTLE);
    // Every lane enabled at both ends, taken at A's link reset and at the one B takes from it
    tune(gys_reg_pkg::R_LANE_ENABLE, all_lanes);
    env.model.link_reset();
    env.regs[0].check_wr(gys_reg_pkg::R_CONTROL, 32'h1);
    $display("[%0t] %s: A LINK_DISABLE set", $time, name);
    env.lane_cycles(DOWN_CYCLES);
    env.regs[0].check_wr(gys_reg_pkg::R_CONTROL, 32'h0);
    t0 = now();
    $display("[%0t] %s: A LINK_DISABLE cleared", $time, name);
    env.wait_link_up(RETURN_MAX, took);
    $display("MEASURED %s relink_lane_cycles %0d", name, took);
    // Traffic both ways on every VC from the relink to the end: through the return to full
    // width, the software retrain and after
    fork
      env.keep_fed(2, 1, 5, '1, 5);
    join_none
    wait_full("release", "A's LINK_DISABLE release", t0, RETURN_MAX);
    hold_full("A's LINK_DISABLE release", t0, RETURN_MAX);
    cmd(0, gys_reg_pkg::CMD_SW_RETRAIN);
    t0 = now();
    $display("[%0t] %s: A SW_RETRAIN", $time, name);
    wait_up_again("sw_retrain");
    wait_full("sw_retrain_up", "the link up after A's SW_RETRAIN", now(), SW_SETTLE);
    hold_full("A's SW_RETRAIN", t0, RETURN_MAX);
    env.stop_feeding();
    report_regs();
  endtask
endclass
