// c2c_test_join_late: a lane of direction A to B has no signal at reset and comes up late in
// the initialization, with traffic queued at both ends before link up. Within the join hold
// (4096 lane cycles from the first ready lane, the reset value) it joins: full width, no lane
// failed. Beyond it the link comes up without it, on the spare: full width, the lane failed at
// B. Every message is delivered exactly once.
class c2c_test_join_late extends c2c_test_base;
  bit beyond;
  localparam longint unsigned LATE_WITHIN = 1500;  // lane cycles after the reset
  localparam longint unsigned LATE_BEYOND = 6500;

  static function string variant_name(bit beyond);
    if (beyond) return "join_late_beyond";
    return "join_late_within";
  endfunction

  function new(c2c_env env, bit beyond);
    super.new(env, variant_name(beyond));
    this.beyond = beyond;
  endfunction

  virtual task body();
    int unsigned late;
    int unsigned full;
    longint unsigned took;
    // The lane model's and the tuning interface's initial values are set at time 0: the
    // test's settings come after them.
    env.lane_cycles(1);
    full = env.expected_width(env.num_phy - 1);
    env.random_lanes();
    late = env.pick(env.num_phy - 1);
    env.lane[0].dead[late] = 1'b1;
    env.reset_both();
    for (int d = 0; d < 2; d++) env.send_stream(d, 20);
    if (beyond) begin
      // A late lane that comes back after link up may be taken in by a later retrain.
      env.model.unpredicted_errors = 1;
      env.model.lane_loss = 1;
    end
    fork
      begin
        env.lane_cycles(beyond ? LATE_BEYOND : LATE_WITHIN);
        env.lane[0].dead[late] = 1'b0;
        $display("[%0t] lane %0d of direction 0 comes up", $time, late);
      end
    join_none
    took = 0;
    begin
      logic [3:0] st[2];
      st[0] = 4'hF;
      st[1] = 4'hF;
      while (!env.link_up()) begin
        env.lane_cycles(1);
        took++;
        if (took > 40_000) $fatal(1, "link not up after %0d lane cycles", took);
        for (int e = 0; e < 2; e++) begin
          if (env.probe[e].train_state != st[e]) begin
            st[e] = env.probe[e].train_state;
            $display("[%0t] end %s: training state %0d, failed %b", $time, e ? "B" : "A", st[e],
                     env.probe[e].lane_failed);
          end
        end
      end
    end
    $display("MEASURED %s link_up_lane_cycles %0d (lane %0d late)", name, took, late);
    if (!env.width_is(full)) begin
      $fatal(1, "link up at width codes %0d/%0d, expected %0d", env.probe[0].tx_width,
             env.probe[1].tx_width, full);
    end
    if (beyond) begin
      if (!env.probe[1].lane_failed[late]) $fatal(1, "late lane %0d not failed at B", late);
      // The lane comes later, while traffic runs: it stays out until a link reset (or is
      // taken in by a return to full width, where the design has one).
      while (env.lane[0].dead[late]) env.lane_cycles(1);
      env.lane_cycles(2000);
      env.cov.sample_lane(LANE_LATE_MISSED, full);
    end else begin
      if ((env.probe[0].lane_failed | env.probe[1].lane_failed) != '0) begin
        $fatal(1, "lane %0d late within the join hold, failed sets %b and %b", late,
               env.probe[0].lane_failed, env.probe[1].lane_failed);
      end
      env.cov.sample_lane(LANE_LATE_JOIN, full);
    end
    for (int d = 0; d < 2; d++) env.send_random(d, 60, 1, 5, '1, 5);
  endtask
endclass
