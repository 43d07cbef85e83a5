// c2c_test_ct_tput: the throughput test (both directions, all VCs, 80-byte messages, no
// errors, messages per lane cycle each way over a window after warm-up) with both ends in
// cut-through. Target at SOCKET: at least 0.68. No abort may happen (no flit fails).
class c2c_test_ct_tput extends c2c_test_throughput;
  function new(c2c_env env);
    super.new(env, "ct_tput");
    if (!env.ct_checked) env.set_ct(1, 1);
  endfunction
endclass
