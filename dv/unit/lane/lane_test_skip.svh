// lane_test_skip: elastic-buffer SKIP insertion and deletion with the two lane clocks
// +ppm apart (+ppm=N, default 200: end B faster than A). Every receive clock runs at the
// sending end's frequency, so A's buffers fill (A deletes SKIPs) and B's drain (B repeats
// SKIPs). AM every 1024 data blocks (+am_interval=N) and SKIP every 1024 blocks, random
// traffic both ways; with the largest AM interval the run shows that the deskew's AM timeout
// stays quiet on a healthy link at the largest offset. The
// predicted slips per lane are cycles x ppm / 10^6; each end must show its buffers corrected
// by that many SKIPs net (deletions minus repetitions, within 3), no buffer error, and every
// flit received exactly once.
class lane_test_skip extends lane_test;

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  virtual task run();
    bit [MAXP-1:0] en;
    int ppm;
    int unsigned n;
    real slips;
    int net;
    int sgn;
    int unsigned am;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    ppm = 200;
    void'($value$plusargs("ppm=%d", ppm));
    n = 40000;
    void'($value$plusargs("cycles=%d", n));
    env.period[1] = env.period[0] / (1.0 + real'(ppm) * 1.0e-6);
    am = 1024;
    void'($value$plusargs("am_interval=%d", am));
    set_lanes(en, am, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    reset_ends();
    wait_up(up_timeout);
    env.clear_counts(0);
    env.clear_counts(1);
    lane_log::phase = "ppm traffic";
    traffic(lane_flit_src::SRC_RANDOM, n);
    drain();
    slips = real'(n) * real'((ppm < 0) ? -ppm : ppm) * 1.0e-6;
    for (int e = 0; e < 2; e++) begin
      // With B faster, A deletes and B repeats; the other way round for a negative offset.
      sgn = ((e == 0) == (ppm > 0)) ? 1 : -1;
      for (int p = 0; p < int'(env.nphy); p++) begin
        net = sgn * (int'(env.cnt[e].skip_del[p]) - int'(env.cnt[e].skip_ins[p]));
        if (real'(net) < slips - 3.0 || real'(net) > slips + 3.0) begin
          lane_log::fail($sformatf(
                         "end %0d lane %0d: %0d deleted, %0d repeated; %0.1f slips predicted",
                         e,
                         p,
                         env.cnt[e].skip_del[p],
                         env.cnt[e].skip_ins[p],
                         slips
                         ));
        end
      end
      lane_log::note($sformatf(
                     "end %0d lane 0: %0d SKIPs deleted, %0d repeated, %0.1f predicted",
                     e,
                     env.cnt[e].skip_del[0],
                     env.cnt[e].skip_ins[0],
                     slips
                     ));
    end
    check_clean("ppm");
    pass();
  endtask

endclass
