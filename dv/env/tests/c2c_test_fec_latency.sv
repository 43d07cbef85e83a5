// c2c_test_fec_latency: the idle-latency sweep of the latency test in FEC mode (+fec=1): one
// 80-byte message at a time on an idle, zero-delay link, over every core-cycle offset against
// the flit grid and the two clocks, then around an AM and a SKIP, end A to end B. The figures
// (minimum, mean and worst) are printed with this test's name; the specification sets no
// target for them beyond its decoder: an error-free flit passes the decoder in one lane cycle
// (pass mode), printed with them. Every message is checked by the model and every flit's line
// form by the lane models. One direction only: the latency test's SOCKET run, which sweeps
// both, takes about 380 s of CPU on the loaded machine against the runner's limit of 400 s,
// and the two directions run the same units.
class c2c_test_fec_latency extends c2c_test_latency;
  localparam int unsigned DECODER_LANE_CYCLES = 1;  // error-free flit, pass mode

  function new(c2c_env env);
    super.new(env);
    name = "c2c_fec_latency";
  endfunction

  virtual task body();
    if (!env.fec_link) $fatal(1, "%s: run with +fec=1 (FEC offered at both ends)", name);
    bring_up(0);
    env.check_fec_status();
    env.lane_cycles(3000);
    exact_grid = (env.cfg == gys_cfg_pkg::CFG_SOCKET);
    dir = 0;
    fork
      watch_wire();
    join_none
    sweep(0, "");
    $display("MEASURED %s spec_decoder_lane_cycles_error_free %0d", name, DECODER_LANE_CYCLES);
  endtask
endclass
