// c2c_test_ct_latency: the latency test's arrival-phase sweep (grid offsets against the flit
// grid and both clocks, messages around an AM and a SKIP, both directions at SOCKET) with both
// ends in cut-through, each message's latency taken from its first beat accepted at the slave
// to its TLAST beat transferred at the far master (fabric in to the far TLAST: the last beat
// waits for its flit's verdict). Target at SOCKET, x8, zero-delay channel: at most 52 core
// cycles for the worst message of each sweep.
class c2c_test_ct_latency extends c2c_test_latency;
  localparam real CT_TARGET_CYCLES = 52.0;

  function new(c2c_env env);
    super.new(env, "ct_latency", CT_TARGET_CYCLES);
    env.set_ct(1, 1);
    env.model.latency_to_last = 1;
  endfunction
endclass
