// c2c_test_latency: one message on an idle link over a zero-delay channel, first beat accepted
// at the slave to first beat valid at the far master, in core cycles. Target at SOCKET: at most
// 60 core cycles.
class c2c_test_latency extends c2c_test_base;
  localparam real CORE_PERIOD_PS = 2000.0;
  localparam real TARGET_CYCLES = 60.0;

  function new(c2c_env env);
    super.new(env, "latency");
  endfunction

  virtual task body();
    real worst;
    bring_up(0);
    env.lane_cycles(3000);
    worst = 0.0;
    for (int i = 0; i < 8; i++) begin
      env.model.latency_max_ps = 0.0;
      env.drv[i%2].push(env.make_msg(i % env.num_vcs, 16 * (1 + (i % 5)), 0));
      env.wait_drained(20_000);
      env.lane_cycles(2000);
      if (env.model.latency_max_ps > worst) worst = env.model.latency_max_ps;
    end
    $display("MEASURED c2c_latency idle_message_core_cycles %0.1f", worst / CORE_PERIOD_PS);
    if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (worst / CORE_PERIOD_PS > TARGET_CYCLES)) begin
      $fatal(1, "latency %0.1f core cycles, target at most %0.0f", worst / CORE_PERIOD_PS,
             TARGET_CYCLES);
    end
  endtask
endclass
