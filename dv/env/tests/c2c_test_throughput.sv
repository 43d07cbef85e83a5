// c2c_test_throughput: both directions, all VCs, 80-byte messages, no errors. Measures the
// messages delivered per lane cycle each way over a window after warm-up. Target at SOCKET: at
// least 0.68.
class c2c_test_throughput extends c2c_test_base;
  localparam real TARGET = 0.68;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 6000;

  function new(c2c_env env, string name = "throughput");
    super.new(env, name);
  endfunction

  virtual task body();
    longint unsigned start[2];
    real rate[2];
    bring_up(1);
    fork
      begin
        env.keep_fed(8, 5, 5, '1, 0);
      end
    join_none
    env.lane_cycles(WARMUP);
    for (int d = 0; d < 2; d++) start[d] = env.model.total_delivered(d);
    env.lane_cycles(WINDOW);
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      rate[d] = real'(env.model.total_delivered(d) - start[d]) / real'(WINDOW);
      $display("MEASURED %s dir%0d_msgs_per_lane_cycle %0.3f", name, d, rate[d]);
      if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (rate[d] < TARGET)) begin
        $fatal(1, "%s: direction %0d: %0.3f messages per lane cycle, target at least %0.2f", name,
               d, rate[d], TARGET);
      end
    end
  endtask
endclass
