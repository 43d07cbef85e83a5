// c2c_test_dbg_hist: the ACK round-trip histogram of both ends against the round trips the
// bench measures from the probes (c2c_rtt_watch), with a short or a long channel (the far
// variant adds FAR_DELAY_WORDS block times to every lane of both directions, so the samples
// move by about twice that many lane cycles and fill other bins). Two phases of full load both
// ways, each started on a quiet link with HIST_CLEAR and ended on a quiet link (every flit
// acknowledged): uniform bins (BASE, 2^LOG2W lane cycles), then threshold bins spread over the
// range the first phase measured. Every histogram register is compared exactly.
class c2c_test_dbg_hist extends c2c_test_dbg_base;
  localparam int unsigned FAR_DELAY_WORDS = 60;
  localparam logic [15:0] BASE = 16'd64;
  localparam int unsigned LOG2W = 4;
  localparam int unsigned PHASE_CYCLES = 2000;  // lane cycles of load per phase
  bit long_channel;
  c2c_rtt_watch rtt[2];
  c2c_hist_check hist;

  // test: dbg_hist_near or dbg_hist_far
  function new(c2c_env env, string test);
    super.new(env, test);
    long_channel = (test == "dbg_hist_far");
  endfunction

  task automatic phase(output logic [15:0] lo, output logic [15:0] hi);
    int unsigned used[2];
    for (int d = 0; d < 2; d++) begin
      rtt[d].clear();
      hist.setup(env.regs[d]);
    end
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(PHASE_CYCLES);
    env.stop_feeding();
    env.wait_drained(200_000);
    env.lane_cycles(env.QUIET_CYCLES);  // every ACK back
    lo = 16'hFFFF;
    hi = 16'h0000;
    for (int d = 0; d < 2; d++) begin
      if (rtt[d].n_unmatched != 0) begin
        $fatal(1, "%s: end %0d: %0d ACK progressions to a SEQ the bench never saw sent", name, d,
               rtt[d].n_unmatched);
      end
      if (rtt[d].samples.size() == 0) $fatal(1, "%s: end %0d: no round trip measured", name, d);
      hist.check(env.regs[d], rtt[d].samples, name, used[d]);
      foreach (rtt[d].samples[i]) begin
        if (rtt[d].samples[i] < lo) lo = rtt[d].samples[i];
        if (rtt[d].samples[i] > hi) hi = rtt[d].samples[i];
      end
    end
    $display("MEASURED %s %s bins_used %0d %0d", name, hist.sprint(), used[0], used[1]);
  endtask

  virtual task body();
    logic [15:0] lo, hi;
    // Not at time 0: the lane model's initial values would overwrite the delay
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) begin
      env.lane[d].delay_words = long_channel ? FAR_DELAY_WORDS : 0;
      rtt[d] = new(env.probe[d], $sformatf("end %0d", d));
      rtt[d].run();
    end
    hist = new();
    bring_up(1);
    $display("%s: channel delay %0d and %0d words", name, env.lane[0].delay_words,
             env.lane[1].delay_words);
    hist.base  = BASE;
    hist.log2w = LOG2W;
    phase(lo, hi);
    // Thresholds from the range measured: 15 edges spread from the minimum to the maximum
    hist.use_thresh = 1;
    foreach (hist.thresh[i]) hist.thresh[i] = 16'(lo + ((i + 1) * (hi - lo + 1)) / 16);
    phase(lo, hi);
    report_regs();
  endtask
endclass
