// c2c_test_degrade: lane repair under load down to x1. Lanes of direction A to B die one step
// at a time: first a lane in use (the spare replaces it, full width), then another (SOCKET:
// seven good lanes, x4; TESTCHIP: x1), then at SOCKET four at once (three good lanes, x2) and
// two more (x1). Each step's victims include a lane in use. At every step both ends must come
// up at the widest width the live lanes allow, within the 8192-lane-cycle target from the
// death, and traffic must resume; at the end every message is delivered exactly once. The
// variant degrade_status also reads LINK_STATUS at both ends after each step: its TX_WIDTH and
// RX_WIDTH fields must give the new width.
class c2c_test_degrade extends c2c_test_base;
  bit check_status;

  static function string variant_name(bit status);
    if (status) return "degrade_status";
    return "degrade";
  endfunction

  function new(c2c_env env, bit status);
    super.new(env, variant_name(status));
    check_status = status;
  endfunction

  // Kills n lanes of direction 0: one in use (a random logical lane's physical lane), the
  // others the highest live lanes.
  task automatic kill(int unsigned n, int unsigned width_code);
    int unsigned victim;
    victim = env.used_lane(0, env.pick(1 << width_code));
    env.lane[0].dead[victim] = 1'b1;
    $display("[%0t] lane %0d of direction 0 dies", $time, victim);
    for (int p = int'(env.num_phy) - 1; (p >= 0) && (n > 1); p--) begin
      if (!env.lane[0].dead[p]) begin
        env.lane[0].dead[p] = 1'b1;
        $display("[%0t] lane %0d of direction 0 dies", $time, p);
        n--;
      end
    end
  endtask

  virtual task body();
    int unsigned deaths[$];
    int unsigned width;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    if (env.num_phy - 1 == 8) deaths = '{1, 1, 4, 2};
    else deaths = '{1, 1};
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    width = env.expected_width(env.num_phy - 1);
    foreach (deaths[i]) begin
      longint unsigned took;
      bit down;
      int unsigned want;
      kill(deaths[i], width);
      env.wait_relink(2000, 20_000, took, down);
      if (!down) $fatal(1, "step %0d: a lane in use died and the link stayed up", i);
      want = env.expected_width(env.good_lanes(0));
      if (!env.width_is(want)) begin
        $fatal(1, "step %0d: %0d live lanes, width codes %0d and %0d, expected %0d", i,
               env.good_lanes(0), env.probe[0].tx_width, env.probe[1].tx_width, want);
      end
      $display("MEASURED %s step%0d_x%0d_dead_to_link_up_lane_cycles %0d", name, i, 1 << want,
               took);
      if (took > env.RESUME_TARGET) begin
        $fatal(1, "step %0d: link up %0d lane cycles after the death, target %0d", i, took,
               env.RESUME_TARGET);
      end
      env.cov.sample_lane(LANE_DEATH, want);
      env.cov.sample_lane((want == width) ? LANE_SPARE_IN_USE : LANE_DEGRADE, want);
      width = want;
      env.check_traffic_resumes($sformatf("step %0d", i), 3000);
      // The register view: LINK_STATUS of both ends gives the new width as TX_WIDTH and
      // RX_WIDTH (a snapshot of the lane domain, long settled 3000 lane cycles on).
      for (int d = 0; d < 2 && check_status; d++) begin
        logic [31:0] st;
        env.regs[d].check_rd(16'h0400, st);
        if ((st[7:6] != 2'(want)) || (st[9:8] != 2'(want))) begin
          $fatal(1, "step %0d: end %0d LINK_STATUS 0x%08h: widths tx %0d rx %0d, expected %0d", i,
                 d, st, st[7:6], st[9:8], want);
        end
      end
      env.lane_cycles(2000);
    end
    env.stop_feeding();
  endtask
endclass
