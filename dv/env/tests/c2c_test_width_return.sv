// c2c_test_width_return: return to full width. Under load, a lane in use of direction A to B
// dies (the spare replaces it) and then a second one (the width degrades). Then the lane
// model heals both: their signal and lock come back and stay. The link must retrain by itself
// to the widest width the good lanes allow (full width) and deliver every message exactly
// once. Software clearing the failed set through the registers is not covered here.
class c2c_test_width_return extends c2c_test_base;
  localparam longint unsigned RETURN_CYCLES = 20_000;  // lane cycles allowed for the return

  function new(c2c_env env);
    super.new(env, "width_return");
  endfunction

  virtual task body();
    int unsigned victim[2];
    int unsigned full;
    longint unsigned took;
    bit down;
    logic [3:0] st[2];
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    full = env.expected_width(env.num_phy - 1);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    for (int i = 0; i < 2; i++) begin
      victim[i] = env.used_lane(0, env.pick(1 << full));
      env.lane[0].dead[victim[i]] = 1'b1;
      $display("[%0t] lane %0d of direction 0 dies", $time, victim[i]);
      env.wait_relink(2000, 20_000, took, down);
      env.lane_cycles(2000);
    end
    if (env.width_is(full)) $fatal(1, "two lanes died and the width did not degrade");
    for (int i = 0; i < 2; i++) env.lane[0].dead[victim[i]] = 1'b0;
    $display("[%0t] lanes %0d and %0d of direction 0 heal", $time, victim[0], victim[1]);
    took  = 0;
    st[0] = 4'hF;
    st[1] = 4'hF;
    while (!(env.link_up() && env.width_is(
        full
    ))) begin
      env.lane_cycles(1);
      took++;
      for (int e = 0; e < 2; e++) begin
        if (env.probe[e].train_state != st[e]) begin
          st[e] = env.probe[e].train_state;
          $display("[%0t] end %s: training state %0d, failed %b, width code %0d", $time,
                   e ? "B" : "A", st[e], env.probe[e].lane_failed, env.probe[e].tx_width);
        end
      end
      if (took > RETURN_CYCLES) begin
        $fatal(1, "no return to full width %0d lane cycles after the lanes healed (codes %0d/%0d)",
               RETURN_CYCLES, env.probe[0].tx_width, env.probe[1].tx_width);
      end
    end
    $display("MEASURED %s heal_to_full_width_lane_cycles %0d", name, took);
    env.cov.sample_lane(LANE_RETURN, full);
    env.check_traffic_resumes("return to full width", 3000);
    env.lane_cycles(2000);
    env.stop_feeding();
  endtask
endclass
