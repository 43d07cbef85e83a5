// c2c_test_ct_latency: the latency test's arrival-phase sweep (grid offsets against the flit
// grid and both clocks, then messages around an AM and a SKIP) with both ends in cut-through,
// each message's latency taken from its first beat accepted at the slave to its TLAST beat
// transferred at the far master (fabric in to the far TLAST: the last beat waits for its
// flit's verdict). Target at SOCKET, x8, zero-delay channel: at most 52 core cycles for the
// worst message. End A to end B only, as fec_latency: the latency test's SOCKET run of both
// directions takes nearly the runner's CPU limit, and the two directions run the same units.
class c2c_test_ct_latency extends c2c_test_latency;
  localparam real CT_TARGET_CYCLES = 52.0;

  function new(c2c_env env);
    super.new(env, "ct_latency", CT_TARGET_CYCLES);
    if (!env.ct_checked) env.set_ct(1, 1);
    env.model.latency_to_last = 1;
  endfunction

  virtual task body();
    bring_up(0);
    env.lane_cycles(3000);
    exact_grid = (env.cfg == gys_cfg_pkg::CFG_SOCKET);
    dir = 0;
    fork
      watch_wire();
    join_none
    sweep(0, "");
    if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (lat_max / CORE_PERIOD_PS > target_cycles)) begin
      $fatal(1, "%s A to B: %0.1f core cycles to the far TLAST, target at most %0.0f", name,
             lat_max / CORE_PERIOD_PS, target_cycles);
    end
  endtask
endclass
