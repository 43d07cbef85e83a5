// lane_test: base of the lane-path tests: set-up of both ends and the lane models, reset,
// waiting for link up, traffic phases with a drain, and the end-of-test checks. A test
// extends it and overrides run().
class lane_test;

  lane_env            env;
  virtual lane_clk_if vif;
  string              name;
  int unsigned        up_timeout;
  realtime            t_up;

  function new(lane_env e, virtual lane_clk_if v, string n);
    env = e;
    vif = v;
    name = n;
    up_timeout = 120_000;
  endfunction

  virtual task run();
    lane_log::fail("test without a body");
  endtask

  task cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_a);
  endtask

  task cycles_b(int unsigned n);
    repeat (n) @(posedge vif.clk_b);
  endtask

  // Both ends: enabled lanes, AM and SKIP intervals; expected map from the enabled set.
  function void set_lanes(bit [MAXP-1:0] en, int unsigned am_int, int unsigned skip_int);
    for (int e = 0; e < 2; e++) begin
      env.inp[e].cfg.lane_enable = '0;
      env.inp[e].cfg.lane_enable[MAXP-1:0] = en;
      env.inp[e].cfg.am_interval = 16'(am_int);
      env.inp[e].cfg.skip_interval = 16'(skip_int);
    end
    env.expect_map(en);
  endfunction

  // Bit skew per lane and direction: up to max_blocks whole blocks plus 0..65 bits.
  virtual function void set_skew(int unsigned max_blocks);
    for (int e = 0; e < 2; e++) begin
      for (int p = 0; p < int'(env.nphy); p++) begin
        env.chan[e][p].restart(lane_log::rnd(max_blocks + 1), lane_log::rnd(WORD_BITS));
      end
    end
  endfunction

  // Inverted pairs: each enabled lane of each direction inverted with a chance of one half,
  // at least one per direction.
  function void set_inversion(bit [MAXP-1:0] en);
    int unsigned n;
    for (int e = 0; e < 2; e++) begin
      n = 0;
      for (int p = 0; p < int'(env.nphy); p++) begin
        env.chan[e][p].invert = en[p] && lane_log::chance(500);
        n += int'(env.chan[e][p].invert);
      end
      if (n == 0) begin
        for (int p = 0; p < int'(env.nphy); p++) begin
          if (en[p]) begin
            env.chan[e][p].invert = 1;
            break;
          end
        end
      end
    end
  endfunction

  // Block reset of both ends for 16 cycles of each; counts and logs restart.
  task reset_ends();
    lane_log::phase  = "reset";
    env.inp[0].rst_n = 0;
    env.inp[1].rst_n = 0;
    cycles(16);
    cycles_b(16);
    for (int e = 0; e < 2; e++) begin
      env.clear_counts(e);
      env.src[e].mode = lane_flit_src::SRC_OFF;
      env.sb[e].reset_counts();
      env.tap[e].log.delete();
      env.tap[e].log_t.delete();
      env.tap[e].log_in_t.delete();
      env.src[e].sent.delete();
      env.src[e].sent_time.delete();
    end
    env.inp[0].rst_n = 1;
    env.inp[1].rst_n = 1;
  endtask

  task wait_up(int unsigned timeout);
    int unsigned n;
    n = 0;
    lane_log::phase = "training";
    while (!(env.out[0].lanes_up && env.out[1].lanes_up)) begin
      cycles(1);
      n++;
      if (n > timeout) begin
        lane_log::fail($sformatf(
                       "link not up after %0d cycles (states A %0d B %0d)",
                       timeout,
                       env.out[0].state,
                       env.out[1].state
                       ));
      end
    end
    t_up = $realtime;
    lane_log::note($sformatf("lanes up at both ends after %0d cycles", n));
  endtask

  // Trained state against the set-up: widths, maps, receive inversion, TS seen.
  function void check_trained(bit [MAXP-1:0] en);
    int unsigned w;
    for (int e = 0; e < 2; e++) begin
      w = env.tap[e].width;
      if (env.out[e].tx_width != 2'(log2w(w)) || env.out[e].rx_width != 2'(log2w(w))) begin
        lane_log::fail($sformatf(
                       "end %0d: widths tx %0d rx %0d, expected code %0d",
                       e,
                       env.out[e].tx_width,
                       env.out[e].rx_width,
                       log2w(
                           w
                       )
                       ));
      end
      for (int l = 0; l < int'(w); l++) begin
        if (env.out[e].tx_map[l] != 4'(env.tap[e].em[l]) ||
            env.out[e].rx_map[l] != 4'(env.tap[1-e].em[l])) begin
          lane_log::fail($sformatf(
                         "end %0d logical lane %0d: tx map %0d rx map %0d, expected %0d",
                         e,
                         l,
                         env.out[e].tx_map[l],
                         env.out[e].rx_map[l],
                         env.tap[e].em[l]
                         ));
        end
      end
      for (int p = 0; p < int'(env.nphy); p++) begin
        if (!en[p]) continue;
        if (env.out[e].rx_invert[p] != env.chan[1-e][p].invert) begin
          lane_log::fail($sformatf(
                         "end %0d lane %0d: receive inversion %0d, pair inverted %0d",
                         e,
                         p,
                         env.out[e].rx_invert[p],
                         env.chan[1-e][p].invert
                         ));
        end
        if (env.ts_seen[e][p] == 0) lane_log::fail($sformatf("end %0d lane %0d: no TS", e, p));
        if ((env.ts_inv_seen[e][p] != 0) != env.chan[1-e][p].invert) begin
          lane_log::fail($sformatf(
                         "end %0d lane %0d: %0d TS reported inverted, pair inverted %0d",
                         e,
                         p,
                         env.ts_inv_seen[e][p],
                         env.chan[1-e][p].invert
                         ));
        end
        if (env.cnt[e].lock_gained[p] == 0) begin
          lane_log::fail($sformatf("end %0d lane %0d: no block lock event", e, p));
        end
      end
    end
  endfunction

  // Traffic from both ends for n cycles of end A.
  task traffic(lane_flit_src::mode_e m, int unsigned n);
    env.src[0].mode = m;
    env.src[1].mode = m;
    if (m == lane_flit_src::SRC_FULL) begin
      // The first flits may follow nulls already on the lanes; from then on no null.
      cycles(64);
      env.tap[0].no_null = 1;
      env.tap[1].no_null = 1;
      cycles(n - 64);
      env.tap[0].no_null = 0;
      env.tap[1].no_null = 0;
    end else begin
      cycles(n);
    end
  endtask

  // Stop the sources and let everything sent arrive; then every flit sent must have been
  // received exactly once (strict mode).
  task drain();
    lane_log::phase = "drain";
    env.src[0].mode = lane_flit_src::SRC_OFF;
    env.src[1].mode = lane_flit_src::SRC_OFF;
    cycles(400);
    for (int e = 0; e < 2; e++) begin
      if (env.src[e].sent.size() != 0) begin
        lane_log::fail($sformatf(
                       "end %0d: %0d flits taken by gys_mlane never went on the lanes",
                       e,
                       env.src[e].sent.size()
                       ));
      end
      if (!env.sb[1-e].lossy && env.tap[e].log_data() != 0) begin
        lane_log::fail($sformatf(
                       "end %0d: %0d data flits sent were never received", e, env.tap[e].log_data()
                       ));
      end
      if (env.tap[e].n_data != 0 && env.sb[1-e].n_data == 0) begin
        lane_log::fail($sformatf("end %0d received no data", 1 - e));
      end
      lane_log::note($sformatf(
                     {
                       "end %0d -> %0d: %0d data and %0d null flits sent, ",
                       "%0d data %0d null received, ",
                       "%0d lost %0d corrupted"
                     },
                     e,
                     1 - e,
                     env.tap[e].n_data,
                     env.tap[e].n_null,
                     env.sb[1-e].n_data,
                     env.sb[1-e].n_null,
                     env.sb[1-e].n_lost,
                     env.sb[1-e].n_corrupt
                     ));
    end
  endtask

  // No receive error of any kind at either end since the counts were cleared.
  function void check_clean(string what);
    for (int e = 0; e < 2; e++) begin
      for (int p = 0; p < int'(env.nphy); p++) begin
        if (env.cnt[e].eb_err[p] != 0 || env.cnt[e].lock_lost[p] != 0 ||
            env.cnt[e].hdr_err[p] != 0 || env.cnt[e].bad_ctrl[p] != 0) begin
          lane_log::fail($sformatf(
                         {
                           "%s: end %0d lane %0d: buffer errors %0d, lock lost %0d, ",
                           "header errors %0d, ",
                           "bad control %0d"
                         },
                         what,
                         e,
                         p,
                         env.cnt[e].eb_err[p],
                         env.cnt[e].lock_lost[p],
                         env.cnt[e].hdr_err[p],
                         env.cnt[e].bad_ctrl[p]
                         ));
        end
      end
      for (int l = 0; l < int'(env.nlanes); l++) begin
        if (env.cnt[e].bip_err[l] != 0 || env.cnt[e].deskew_ovf[l] != 0 ||
            env.cnt[e].am_bad[l] != 0) begin
          lane_log::fail($sformatf(
                         "%s: end %0d logical lane %0d: BIP errors %0d, deskew overflow %0d, %s",
                         what,
                         e,
                         l,
                         env.cnt[e].bip_err[l],
                         env.cnt[e].deskew_ovf[l],
                         $sformatf(
                             "failed AM checks %0d", env.cnt[e].am_bad[l]
                         )
                         ));
        end
      end
      if (env.cnt[e].align_lost != 0 || env.cnt[e].retrain != 0) begin
        lane_log::fail($sformatf(
                       "%s: end %0d: alignment lost %0d, retrains %0d",
                       what,
                       e,
                       env.cnt[e].align_lost,
                       env.cnt[e].retrain
                       ));
      end
      check_failed(e, -1, R_NONE);
    end
  endfunction

  // End e has failed exactly physical lane p (none when p < 0), with the given reason; every
  // other lane is not failed and has reason zero.
  function void check_failed(int e, int p, bit [3:0] reason);
    for (int q = 0; q < int'(env.nphy); q++) begin
      if (q == p) begin
        if (!env.out[e].lane_failed[q] || env.out[e].lane_fail_reason[q] != reason) begin
          lane_log::fail($sformatf(
                         "end %0d lane %0d: failed %0d reason %0d, expected failed with reason %0d",
                         e,
                         q,
                         env.out[e].lane_failed[q],
                         env.out[e].lane_fail_reason[q],
                         reason
                         ));
        end
      end else if (env.out[e].lane_failed[q] || env.out[e].lane_fail_reason[q] != R_NONE) begin
        lane_log::fail($sformatf(
                       "end %0d lane %0d: failed %0d reason %0d, expected a good lane",
                       e,
                       q,
                       env.out[e].lane_failed[q],
                       env.out[e].lane_fail_reason[q]
                       ));
      end
    end
  endfunction

  // Waits until end e fails physical lane p (at most n cycles of end A).
  task wait_failed(int e, int unsigned p, int unsigned n);
    int unsigned c;
    c = 0;
    while (!env.out[e].lane_failed[p]) begin
      cycles(1);
      c++;
      if (c > n) begin
        lane_log::fail(
            $sformatf(
            "end %0d lane %0d not failed after %0d cycles (state %0d)", e, p, n, env.out[e].state));
        return;
      end
    end
  endtask

  // After a lane failure both ends leave data mode; the next training must use the lanes in
  // en: the expected map changes once both transmit taps are out of data mode (before any TS2
  // of the new attempt).
  task follow_map(bit [MAXP-1:0] en);
    while (env.tap[0].in_data || env.tap[1].in_data) cycles(1);
    env.expect_map(en);
  endtask

  function void pass();
    $display("TEST PASSED");
  endfunction

endclass
