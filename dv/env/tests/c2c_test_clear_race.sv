// c2c_test_clear_race: CMD.CLEAR_FAILED against the far end, under full load both ways with the
// sideband up. Each race starts from a lane of end A failed by software (FORCE_FAIL), the link
// up again on the spare, and ends with the clear in force at both ends: LANE_FAILED zero at
// both ends, both at the full width, every message delivered once and in order.
// 1. Far-end retrain: A's CLEAR_FAILED and B's SW_RETRAIN are written at the same time, so
//    that B starts a retrain of its own before A's TS1 reach it (within 65 + L lane cycles of
//    the clear).
// 2. Stale repair request: A's CLEAR_FAILED follows the FORCE_FAIL by CLEAR_GAP lane cycles,
//    while A's repair request for the lane is still on its way through the sideband (a packet
//    takes about 1,200 core cycles at the reset divider); the request reaches B after the
//    clear (SB_REPAIR_CNT received at B, polled) and must change nothing.
class c2c_test_clear_race extends c2c_test_reg_base;
  localparam int unsigned CLEAR_GAP = 150;  // lane cycles from the failure to the clear
  localparam longint unsigned SETTLE_MAX = 40_000;  // lane cycles for both ends to settle
  localparam longint unsigned DELIVER_MAX = 20_000;  // lane cycles for the request's delivery
  localparam int unsigned S_UP = 8;  // gys_train state code of the up state (unit page)
  localparam longint DRAIN = 64;  // gys_train's drain before TS1 (unit page, Timers)
  longint left_up[2];  // lane cycle each end left the up state, from the race's start

  function new(c2c_env env);
    super.new(env, "clear_race");
  endfunction

  // Both ends up at the full width with no failed lane, within SETTLE_MAX lane cycles.
  task automatic wait_clear_in_force(string what);
    logic [31:0] f[2], st[2];
    longint unsigned t;
    bit ok;
    int unsigned full;
    full = env.expected_width(env.num_phy - 1);
    t = 0;
    do begin
      ok = 1;
      for (int d = 0; d < 2; d++) begin
        rd(d, 16'h0408, f[d]);
        rd(d, 16'h0400, st[d]);
        if ((f[d] != 0) || !st[d][4] || (st[d][7:6] != 2'(full)) || (st[d][9:8] != 2'(full))) begin
          ok = 0;
        end
      end
      if (!ok) begin
        env.lane_cycles(200);
        t += 200;
      end
    end while (!ok && (t < SETTLE_MAX));
    $display("MEASURED %s %s_settled_lane_cycles %0d LANE_FAILED A 0x%0h B 0x%0h", name, what, t,
             f[0], f[1]);
    if (!ok) begin
      $fatal(1, "%s: %s: LANE_FAILED A 0x%0h B 0x%0h, LINK_STATUS A 0x%08h B 0x%08h %s", name, what,
             f[0], f[1], st[0], st[1], "(the clear in force at both ends, full width expected)");
    end
  endtask

  task automatic force_fail(int unsigned lane);
    env.regs[0].check_wr(16'h0028, 32'd1 << lane);
  endtask

  virtual task body();
    int unsigned lane;
    logic [31:0] r0, r1;
    longint unsigned t;
    bring_up(1);
    wait_sb_up();
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);

    // 1. The far end retrains by itself right at the clear.
    lane = env.pick(env.num_phy - 1);
    force_fail(lane);
    wait_up_again("force_fail");
    env.lane_cycles(4000);  // the sideband's request delivered, both ends settled
    left_up[0] = -1;
    left_up[1] = -1;
    fork
      begin : watch
        longint c;
        c = 0;
        while ((left_up[0] < 0) || (left_up[1] < 0)) begin
          for (int d = 0; d < 2; d++) begin
            if ((left_up[d] < 0) && (env.probe[d].train_state != S_UP)) left_up[d] = c;
          end
          env.lane_cycles(1);
          c++;
        end
      end
    join_none
    fork
      cmd(0, gys_reg_pkg::CMD_CLEAR_FAILED);
      cmd(1, gys_reg_pkg::CMD_SW_RETRAIN);
    join
    wait_clear_in_force("far_retrain");
    // B left the up state by its own retrain, not by A's TS1: those leave A after its drain
    // (DRAIN lane cycles) and take the channel's latency more.
    $display("MEASURED %s far_retrain_b_left_up_after_a %0d lane cycles (drain %0d)", name,
             left_up[1] - left_up[0], DRAIN);
    if ((left_up[0] < 0) || (left_up[1] < 0) || (left_up[1] - left_up[0] > DRAIN)) begin
      $fatal(1, "%s: far_retrain: A left the up state at %0d, B at %0d: race not produced", name,
             left_up[0], left_up[1]);
    end
    env.lane_cycles(2000);

    // 2. A repair request delivered after the clear.
    lane = env.pick(env.num_phy - 1);
    rd(1, 16'h2038, r0);
    force_fail(lane);
    env.lane_cycles(CLEAR_GAP);
    cmd(0, gys_reg_pkg::CMD_CLEAR_FAILED);
    rd(1, 16'h2038, r1);
    if (r1[31:16] != r0[31:16]) begin
      $fatal(1, "%s: stale_request: the request reached B before the clear (%0d to %0d): %s", name,
             r0[31:16], r1[31:16], "race not produced");
    end
    t = 0;
    while ((r1[31:16] == r0[31:16]) && (t < DELIVER_MAX)) begin
      env.lane_cycles(100);
      t += 100;
      rd(1, 16'h2038, r1);
    end
    $display("MEASURED %s stale_request_delivered_after_clear_lane_cycles %0d", name,
             t + CLEAR_GAP);
    if (r1[31:16] == r0[31:16]) begin
      $fatal(1, "%s: stale_request: A's repair request never reached B (SB_REPAIR_CNT 0x%08h)",
             name, r1);
    end
    env.lane_cycles(2000);
    wait_clear_in_force("stale_request");
    env.lane_cycles(2000);
    env.stop_feeding();
    report_regs();
  endtask
endclass
