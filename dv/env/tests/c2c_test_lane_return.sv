// c2c_test_lane_return: return to full width when a failed lane comes back (README features;
// train unit page, Return to full width: a lane returns when it is usable in both
// directions), with the sideband off (SB_CTRL.EN 0) and traffic both ways.
// Test lane_return: physical lanes 0 and 1 of direction A to B die one after the other (random
// blocks, no signal); the link repairs on the spare, then narrows. While lane 0 is dead
// (DEAD_WAIT lane cycles after the second repair) neither end retrains: a lane dead towards B
// is not usable, whatever A receives on it. Then lane 0 comes back clean: within RETURN_MAX
// lane cycles (RETURN_CYCLES = 4096 of the train unit page and a retrain) both ends are up at
// the full width with LANE_FAILED 0x2 (lane 1 alone), and stay so for STABLE lane cycles.
// Test lane_return_sw: end B fails two lanes in use by software (FORCE_FAIL, each after a
// CMD.SW_RETRAIN) and the link narrows. A lane failed by the far end's software never carries
// TS from there, so it is never returned here: for SW_WAIT lane cycles neither end retrains,
// the width stays and both forced lanes stay failed at B.
class c2c_test_lane_return extends c2c_test_repair_base;
  bit sw_variant;
  localparam longint unsigned DEAD_WAIT = 9000;
  localparam longint unsigned RETURN_MAX = 8000;
  localparam longint unsigned STABLE = 2000;
  localparam longint unsigned SW_WAIT = 10_000;

  static function string variant_name(bit sw_variant);
    if (sw_variant) return "lane_return_sw";
    return "lane_return";
  endfunction

  function new(c2c_env env, bit sw_variant);
    super.new(env, variant_name(sw_variant));
    this.sw_variant = sw_variant;
  endfunction

  // The failed sets of both ends as they are now (registers).
  task automatic failed_now(output logic [31:0] f[2]);
    for (int e = 0; e < 2; e++) rd(e, R_LANE_FAILED, f[e]);
  endtask

  virtual task body();
    logic [31:0] f[2];
    logic [31:0] want[2];
    logic [31:0] st;
    int unsigned full;
    int unsigned narrow;
    full   = full_width();
    narrow = env.expected_width(env.num_phy - 2);
    bring_up(1);
    sb_off();
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin
        env.keep_fed(2, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    if (!sw_variant) begin
      for (int p = 0; p < 2; p++) begin
        env.lane_cycles(env.pick(500));
        env.lane[0].dead[p] = 1'b1;
        $display("[%0t] %s: lane %0d of direction 0 dies", $time, name, p);
        wait_up_again($sformatf("death_%0d", p));
        if (p == 0) env.lane_cycles(2000);
      end
      rd(1, R_LINK_STATUS, st);
      if ((st[7:6] != 2'(narrow)) || (st[9:8] != 2'(narrow))) begin
        $fatal(1, "%s: B LINK_STATUS 0x%08h after two lane deaths: width code %0d expected", name,
               st, narrow);
      end
      failed_now(f);
      $display("%s: LANE_FAILED 0x%0h / 0x%0h with lanes 0 and 1 dead", name, f[0], f[1]);
      watch_stable("lane_0_dead", f, narrow, DEAD_WAIT);
      env.lane[0].dead[0] = 1'b0;
      $display("[%0t] %s: lane 0 of direction 0 comes back", $time, name);
      want[0] = 32'h2;
      want[1] = 32'h2;
      wait_settled("return", want, full, RETURN_MAX);
      watch_stable("after_return", want, full, STABLE);
    end else begin
      int unsigned lanes[2];
      for (int i = 0; i < 2; i++) begin
        cmd(1, gys_reg_pkg::CMD_SW_RETRAIN);
        wait_up_again($sformatf("sw_retrain_%0d", i));
        env.lane_cycles(1000);
        // A lane in use: one of the full width's at first, then any other (the spare in use)
        if (i == 0) lanes[i] = env.pick(env.num_phy - 1);
        else lanes[i] = (lanes[0] + 1 + env.pick(env.num_phy - 1)) % env.num_phy;
        force_fail(1, lanes[i]);
        wait_up_again($sformatf("force_fail_%0d", i));
        env.lane_cycles(1000);
      end
      failed_now(f);
      $display("%s: LANE_FAILED 0x%0h / 0x%0h after forcing lanes %0d and %0d at B", name, f[0],
               f[1], lanes[0], lanes[1]);
      if (f[1] != ((32'd1 << lanes[0]) | (32'd1 << lanes[1]))) begin
        $fatal(1, "%s: B LANE_FAILED 0x%0h after forcing lanes %0d and %0d", name, f[1], lanes[0],
               lanes[1]);
      end
      watch_stable("forced", f, narrow, SW_WAIT);
    end
    env.stop_feeding();
    report_regs();
  endtask
endclass
