// c2c_test_prbs_clear: PRBS_ERR_CNT against a burst of wrong bits and its clearing write.
// PRBS-7 on every physical lane of both ends (TUNE PRBS, applied); once locked every count is
// cleared. Lane format page, PRBS: one error per wrong bit while locked; registers page, WC:
// the write completes once the value is cleared, and a read after it returns the cleared
// value. The lane model inverts every sixth 66-bit word of one lane of direction A to B for
// BURST lane cycles (20 words, 1,320 wrong bits, the lock kept) and counts the wrong bits.
// 1. SETTLE lane cycles after the burst, B's PRBS_ERR_CNT of the lane reads the injected
//    count, and the other lanes' counts read 0; a write clears it (the read after it: 0).
// 2. The same burst again; CLEAR_AFTER lane cycles after its last word a write to that count;
//    the read right after the write and one QUIET lane cycles later return 0 (no wrong bit on
//    the lane since the write).
// PRBS off and a block reset, then the link carries traffic.
class c2c_test_prbs_clear extends c2c_test_reg_base;
  localparam int unsigned BURST = 120;
  localparam int unsigned EVERY = 6;
  localparam longint unsigned SETTLE = 3000;
  localparam longint unsigned CLEAR_AFTER = 40;
  localparam longint unsigned QUIET = 2000;
  localparam logic [15:0] R_PRBS = 16'h0138;
  localparam logic [15:0] R_LANE_STATUS = 16'h0404;

  function new(c2c_env env);
    super.new(env, "prbs_clear");
  endfunction

  function logic [15:0] cnt_addr(int unsigned p);
    return 16'(16'h0480 + 4 * p);
  endfunction

  // A burst on lane p of direction 0, waited for until its last word has left the model.
  task automatic burst(int unsigned p, output longint unsigned bits);
    longint unsigned b0;
    b0 = env.lane[0].burst_bits[p];
    env.lane[0].burst_every = EVERY;
    env.lane[0].burst_left[p] = BURST;
    while (env.lane[0].burst_left[p] != 0) env.lane_cycles(1);
    bits = env.lane[0].burst_bits[p] - b0;
    $display("[%0t] %s: burst on lane %0d: %0d wrong bits", $time, name, p, bits);
  endtask

  // End B's count of lane p, read (not against the register model: it knows no PRBS error)
  task automatic rd_cnt(int unsigned p, output logic [15:0] n);
    logic [31:0] v;
    logic err;
    env.regs[1].rd(cnt_addr(p), v, err);
    if (err) $fatal(1, "%s: end B PRBS_ERR_CNT[%0d] read gave PSLVERR", name, p);
    n = v[15:0];
  endtask

  task automatic expect_cnt(int unsigned p, longint unsigned want, string when);
    logic [15:0] n;
    rd_cnt(p, n);
    $display("MEASURED %s prbs_err_cnt_%s %0d (expected %0d)", name, when, n, want);
    if (n != 16'(want)) begin
      $fatal(1, "%s: end B PRBS_ERR_CNT[%0d] = %0d %s, %0d expected", name, p, n, when, want);
    end
  endtask

  virtual task body();
    logic [31:0] v;
    logic [31:0] all;
    int unsigned lane;
    longint unsigned bits;
    bring_up(1);
    all = (32'd1 << env.num_phy) - 1;
    tune(R_PRBS, (all << 16) | 32'd1);
    env.lane_cycles(5000);
    for (int d = 0; d < 2; d++) begin
      rd(d, R_LANE_STATUS, v);
      if (v[24:16] != all[8:0]) begin
        $fatal(1, "%s: end %0d LANE_STATUS 0x%08h: PRBS lock missing", name, d, v);
      end
      for (int p = 0; p < int'(env.num_phy); p++) env.regs[d].check_wr(cnt_addr(p), 0);
    end
    env.lane_cycles(200);
    lane = env.pick(env.num_phy);
    // 1. The whole burst counted
    burst(lane, bits);
    if (bits != BURST / EVERY * 66)
      $fatal(1, "%s: the lane model placed %0d wrong bits", name, bits);
    env.lane_cycles(SETTLE);
    rd(1, R_LANE_STATUS, v);
    if (!v[16+lane]) $fatal(1, "%s: B LANE_STATUS 0x%08h: the burst lost the PRBS lock", name, v);
    expect_cnt(lane, bits, "settled");
    for (int p = 0; p < int'(env.num_phy); p++) if (p != int'(lane)) expect_cnt(p, 0, "other_lane");
    env.regs[1].check_wr(cnt_addr(lane), 0);
    expect_cnt(lane, 0, "after_clear");
    // 2. A clear right after a burst
    env.lane_cycles(200);
    burst(lane, bits);
    env.lane_cycles(CLEAR_AFTER);
    env.regs[1].check_wr(cnt_addr(lane), 0);
    expect_cnt(lane, 0, "right_after_clear");
    env.lane_cycles(QUIET);
    expect_cnt(lane, 0, "quiet_after_clear");
    tune(R_PRBS, 0);
    bring_up(0);
    env.send_random(0, 40, 1, 5, '1, 10);
    env.send_random(1, 40, 1, 5, '1, 10);
    report_regs();
  endtask
endclass
