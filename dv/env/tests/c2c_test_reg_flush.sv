// c2c_test_reg_flush: the packer's flush timeout (TUNE PACK_FLUSH, effect apply) on an idle
// link: one single-slot message at a time from end A, first with the reset value 0 (a partial
// flit closes at once), then with a timeout of FLUSH core cycles. The smallest latency must
// grow by the timeout (within a tenth, and a few cycles of the sender's core clock). Counters:
// end A's PACK_TIMEOUT from the bench's packer model (one close per message, below), no bad
// control block and no elastic-buffer error on any lane.
class c2c_test_reg_flush extends c2c_test_reg_base;
  localparam int unsigned FLUSH = 400;  // core cycles
  localparam int unsigned N = 8;
  localparam real CORE_PS = 2000.0;

  function new(c2c_env env);
    super.new(env, "reg_flush");
  endfunction

  task automatic one_at_a_time(output real lat_min);
    env.model.latency_min_ps  = 1.0e30;
    env.model.latency_max_ps  = 0.0;
    env.model.latency_samples = 0;
    for (int i = 0; i < int'(N); i++) begin
      env.drv[0].push(env.make_msg(env.pick(env.num_vcs), 16, 0));
      env.wait_drained(50_000);
      env.lane_cycles(500);
    end
    if (env.model.latency_samples != N) begin
      $fatal(1, "%s: %0d latency samples for %0d messages", name, env.model.latency_samples, N);
    end
    lat_min = env.model.latency_min_ps;
  endtask

  virtual task body();
    real l0, l1, grow;
    bring_up(1);
    env.lane_cycles(1000);
    one_at_a_time(l0);
    tune(16'h0110, FLUSH);
    one_at_a_time(l1);
    grow = (l1 - l0) / CORE_PS;
    $display("MEASURED %s latency_growth_core_cycles %0.1f for_timeout %0d", name, grow, FLUSH);
    if ((grow < 0.9 * FLUSH) || (grow > 1.1 * FLUSH + 8)) begin
      $fatal(1, "%s: latency grew by %0.1f core cycles with a flush timeout of %0d", name, grow,
             FLUSH);
    end
    report_regs();
    expect_counters();
  endtask

  // The bench's packer model: every message is the only one on an idle path (the link
  // drained and 500 lane cycles between two), a single slot and not poisoned, so its flit is
  // neither full nor poisoned and closes by the flush timeout alone (flit close rules: with a
  // timeout of 0 as soon as the message is placed, with FLUSH FLUSH + 1 cycles later): one
  // PACK_TIMEOUT per message at end A, none at end B, which sends no message. The lanes carry
  // no fault: every block is one the far end's transmitter sent, of a known type (an
  // inverted lane before its polarity is found shows control blocks as data-header blocks,
  // not as bad ones), and the elastic buffers correct the 200 ppm without an error.
  function void expect_counters();
    if (env.cnt == null) return;
    env.cnt.xp.exact(0, P_PACK_TIMEOUT, 0, 2 * N, "one flit per message, closed by the timeout");
    env.cnt.xp.exact(1, P_PACK_TIMEOUT, 0, 0, "end B sends no message");
    for (int e = 0; e < 2; e++) begin
      env.cnt.xp.range_all(e, P_BAD_BLK, 0, 0, "no lane fault");
      env.cnt.xp.range_all(e, P_EB_ERR, 0, 0, "no lane fault, 200 ppm");
    end
  endfunction
endclass
