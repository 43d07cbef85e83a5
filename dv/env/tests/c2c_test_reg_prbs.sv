// c2c_test_reg_prbs: PRBS-31 on every physical lane of both ends through the lane model
// (TUNE PRBS, applied): each receiver locks on every lane (LANE_STATUS PRBS lock) and counts
// no error; one injected PRBS error (INJ kind PRBS_ERR) on one lane of end A is counted once
// in end B's PRBS_ERR_CNT of that lane and nowhere else; a write clears the count, and the
// read right after it returns zero. PRBS off and a block reset, then the link carries
// traffic.
class c2c_test_reg_prbs extends c2c_test_reg_base;
  function new(c2c_env env);
    super.new(env, "reg_prbs");
  endfunction

  virtual task body();
    logic [31:0] v;
    logic [31:0] all;
    int unsigned lane;
    bring_up(1);
    all = (32'd1 << env.num_phy) - 1;
    tune(16'h0138, (all << 16) | 32'd2);
    env.lane_cycles(5000);
    for (int d = 0; d < 2; d++) begin
      rd(d, 16'h0404, v);
      if (v[24:16] != all[8:0]) begin
        $fatal(1, "%s: end %0d LANE_STATUS 0x%08h: PRBS lock missing", name, d, v);
      end
      for (int p = 0; p < int'(env.num_phy); p++) env.regs[d].check_wr(16'(16'h0480 + 4 * p), 0);
    end
    env.lane_cycles(2000);
    lane = env.pick(env.num_phy);
    inject(0, gys_reg_pkg::INJ_PRBS_ERR, lane);
    env.lane_cycles(2000);
    for (int p = 0; p < int'(env.num_phy); p++) begin
      logic [31:0] want;
      logic err;
      want = (p == int'(lane)) ? 1 : 0;
      env.regs[1].rd(16'(16'h0480 + 4 * p), v, err);
      if (err || (v[15:0] != want[15:0])) begin
        $fatal(1, "%s: end B PRBS_ERR_CNT[%0d] = %0d, the model predicts %0d", name, p, v[15:0],
               want);
      end
      env.regs[0].check_rd(16'(16'h0480 + 4 * p), v);  // end A: no error
    end
    // Read after write: the read in the next transfer returns the cleared count (WC, and no
    // error injected since).
    env.regs[1].check_wr(16'(16'h0480 + 4 * lane), 0);
    rd(1, 16'(16'h0480 + 4 * lane), v);
    if (v[15:0] != 16'd0) begin
      $fatal(1, "%s: end B PRBS_ERR_CNT[%0d] = %0d right after its clearing write", name, lane,
             v[15:0]);
    end
    $display("MEASURED %s prbs_errors_counted 1", name);
    tune(16'h0138, 0);
    bring_up(0);
    env.send_random(0, 40, 1, 5, '1, 10);
    env.send_random(1, 40, 1, 5, '1, 10);
    report_regs();
  endtask
endclass
