// c2c_test_ct_clean: both ends in cut-through, random traffic both ways (sizes 1 to 5 slots,
// all VCs, poison) with random egress backpressure, and no fault: no abort may happen (an
// abort beat with no failed flit fails at once), no NACK, replay or duplicate, every message
// once and in order. The planted double-replay bug runs with this test too (dv/planted).
class c2c_test_ct_clean extends c2c_test_ct_base;
  localparam int unsigned RUN_CYCLES = 8000;

  function new(c2c_env env);
    super.new(env, "ct_clean");
  endfunction

  virtual task body();
    bring_up(1);
    for (int d = 0; d < 2; d++) env.mon[d].stall_pct = 10 + env.pick(40);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(RUN_CYCLES);
    env.stop_feeding();
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) begin
      if (env.ct.total(d) != 0) $fatal(1, "%s: dir %0d: aborts without a fault", name, d);
    end
  endtask
endclass
