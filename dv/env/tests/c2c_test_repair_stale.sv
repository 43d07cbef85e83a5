// c2c_test_repair_stale: CMD.CLEAR_FAILED against the repair request the far end made for the
// same lane, with the sideband at its reset settings and a clean channel (registers page:
// CLEAR_FAILED clears the failed-lane set and retrains at the widest width; train unit page:
// a request made before this end's clear names a lane trained again since, and is ignored).
// Test repair_stale: end A fails its receive lane 0 (FORCE_FAIL); B fails the lane too when A
// stops training it, and sends A its repair request. The link comes back on the spare;
// CLEAR_GAP lane cycles later A clears. Expected: both ends up at the full width with no lane
// failed, and they stay so for STABLE lane cycles (no retrain, no lane failed at either end;
// LANE_FAILED 0 / 0 read 2,000 and 5,000 lane cycles after the clear settled), which B's
// request, arriving after the clear, must not change.
// Test repair_stale_dead: A fails the spare (FORCE_FAIL), then a lane in use of direction A to
// B dies and the link narrows; DEAD_CYCLES lane cycles after that repair the lane is alive
// again and A clears: both ends come back at the full width with no lane failed, and stay
// (STABLE_1 lane cycles).
// Light traffic both ways throughout, every message delivered exactly once.
class c2c_test_repair_stale extends c2c_test_repair_base;
  bit dead_variant;
  localparam int unsigned CLEAR_GAP = 200;
  localparam longint unsigned DEAD_CYCLES = 5000;
  localparam longint unsigned SETTLE_MAX = 12_000;
  localparam longint unsigned STABLE_1 = 2000;
  localparam longint unsigned STABLE_2 = 3000;  // after STABLE_1: 5,000 in all

  static function string variant_name(bit dead_variant);
    if (dead_variant) return "repair_stale_dead";
    return "repair_stale";
  endfunction

  function new(c2c_env env, bit dead_variant);
    super.new(env, variant_name(dead_variant));
    this.dead_variant = dead_variant;
  endfunction

  virtual task body();
    logic [31:0] none[2];
    int unsigned victim;
    int unsigned full;
    full = full_width();
    none[0] = 0;
    none[1] = 0;
    bring_up(1);
    wait_sb_up();
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    for (int d = 0; d < 2; d++) env.send_random(d, 150, 1, 5, '1, 5);
    env.lane_cycles(1000);
    if (!dead_variant) begin
      force_fail(0, 0);
      wait_up_again("force_fail");
    end else begin
      force_fail(0, env.num_phy - 1);
      env.lane_cycles(2000);
      victim = env.used_lane(0, env.pick(1 << full));
      env.lane[0].dead[victim] = 1'b1;
      $display("[%0t] %s: lane %0d of direction 0 dies", $time, name, victim);
      wait_up_again("lane_death");
      env.lane_cycles(DEAD_CYCLES);
      env.lane[0].dead[victim] = 1'b0;
      $display("[%0t] %s: lane %0d of direction 0 alive again", $time, name, victim);
      env.lane_cycles(100);
    end
    env.lane_cycles(dead_variant ? 0 : CLEAR_GAP);
    for (int d = 0; d < 2; d++) env.send_random(d, 100, 1, 5, '1, 5);
    cmd(0, gys_reg_pkg::CMD_CLEAR_FAILED);
    $display("[%0t] %s: end 0 CLEAR_FAILED", $time, name);
    wait_settled("clear", none, full, SETTLE_MAX);
    watch_stable("after_clear", none, full, STABLE_1);
    wait_settled("after_clear_2000", none, full, 0);
    if (!dead_variant) begin
      watch_stable("after_clear_2000", none, full, STABLE_2);
      wait_settled("after_clear_5000", none, full, 0);
    end
    report_regs();
  endtask
endclass
