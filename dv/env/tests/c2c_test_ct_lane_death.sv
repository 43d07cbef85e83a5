// c2c_test_ct_lane_death: cut-through at both ends, full load both ways; an active lane of
// direction 0 dies (no signal, garbage). The flits it garbles and the flits cut short by the
// retrain get verdict 0 and roll back, and the messages whose egress began are aborted; both
// ends retrain onto the spare and the resynchronization's replay brings the rolled-back slots
// again. Expected: every message once and in order, the credit balanced, a retrain; an abort
// is allowed only near a failed copy of its message's flits or a fault the lane model cannot
// place (the dead lane, the trainings of both directions).
class c2c_test_ct_lane_death extends c2c_test_ct_base;
  localparam int unsigned RECOVER_CYCLES = 20_000;  // lane cycles allowed to be up again

  function new(c2c_env env);
    super.new(env, "ct_lane_death");
  endfunction

  virtual task body();
    int unsigned num_lanes;
    int unsigned victim;
    longint unsigned took;
    num_lanes = env.num_phy - 1;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    victim = env.pick(num_lanes);
    $display("[%0t] lane %0d of direction 0 dies", $time, victim);
    env.lane[0].dead[victim] = 1'b1;
    env.lane_cycles(200);
    env.wait_link_up(RECOVER_CYCLES, took);
    $display("MEASURED %s lane_%0d_dead_to_link_up_lane_cycles %0d", name, victim, took + 200);
    env.lane_cycles(3000);
    env.stop_feeding();
    if ((env.probe[0].n_retrain == 0) && (env.probe[1].n_retrain == 0)) begin
      $fatal(1, "%s: lane %0d died and no end retrained", name, victim);
    end
  endtask
endclass
