// fec_test_reset: the unit's state under disturbance. A synchronous reset in the middle of
// traffic in both directions (flits needing correction in flight, so the decoder is in the held
// mode), outputs idle during the reset, clean operation after it; i_rx_lanes_up low in the held
// mode (the flits not yet sent may be discarded) and the pass mode after it (the first flit
// after the lanes come back must not be held); receive flits cut short by a first row inside
// them, in the pass and the held mode (no verdict, the other flits unchanged); one-cycle resets
// in the cycle a copy's last row is at the output, which clear that copy's verdict (FEC page,
// Order and bounds: no verdict in the next cycle), then clean operation.
class fec_test_reset extends fec_test_base;

  int unsigned n_rounds = 6;

  function new(fec_env env_i);
    super.new(env_i);
  endfunction

  task automatic load(int unsigned n, int unsigned cut_per_mille);
    for (int unsigned k = 0; k < n; k++) begin
      env.enc_drv.q.push_back(env.gen.next_flit());
      env.dec_drv.push(add_symbol_errors(next_line(), fec_log::rnd(2), fec_log::rnd(T_CORR + 1)),
                       fec_log::chance(200) ? fec_log::range(1, 6) : 0, 0, fec_log::chance(
                       cut_per_mille) ? fec_log::range(1, g.rows - 1) : 0);
    end
  endtask

  task automatic run();
    int unsigned w;
    int unsigned n_hit;
    w = g.lanes;
    reset(1'b1, w, w, 4);
    env.enc_drv.p_ready = 800;
    for (int unsigned k = 0; k < n_rounds; k++) begin
      begin_phase($sformatf("reset_%0d", k));
      load(12, 0);
      wait_cycles(fec_log::range(g.rows * 3, g.rows * 10));
      reset(1'b1, w, w, fec_log::range(1, 4));
      load(6, 0);
      end_phase();
    end
    for (int unsigned k = 0; k < n_rounds; k++) begin
      begin_phase($sformatf("lanes_down_%0d", k));
      load(12, 0);
      wait_cycles(fec_log::range(g.rows * 3, g.rows * 10));
      env.in.rx_lanes_up = 1'b0;
      env.dec_drv.flush();
      env.dec_sb.lenient = 1'b1;
      env.dec_sb.all_lenient();
      wait_cycles(g.max_lat + 8);
      env.dec_sb.clear();
      env.dec_mon.flush();
      env.in.rx_lanes_up = 1'b1;
      wait_cycles(1);
      env.dec_sb.lenient = 1'b0;
      load(6, 0);
      end_phase();
    end
    n_hit = 0;
    for (int unsigned k = 0; k < n_rounds; k++) begin
      longint unsigned n0;
      int unsigned     c;
      begin_phase($sformatf("reset_at_last_%0d", k));
      load(12, 0);
      wait_cycles(fec_log::range(g.rows * 2, g.rows * 8));
      // The environment applies the reset in the cycle the next copy's last row leaves.
      n0 = env.n_rst_last;
      env.rst_at_last = 1'b1;
      c = 0;
      while ((env.rst_at_last || env.rst_pulse) && c < 40 * g.rows) begin
        @(env.tick_ev);
        c++;
      end
      env.rst_at_last = 1'b0;
      wait_cycles(2);
      if (env.n_rst_last != n0) n_hit++;
      else fec_log::note("reset did not meet a last row at the output");
      load(6, 0);
      end_phase();
    end
    if (n_hit < n_rounds)
      fec_log::fail($sformatf(
                    "bench: %0d of %0d resets met a copy's last row at the output", n_hit, n_rounds
                    ));
    fec_log::note($sformatf("%0d resets in a last row's cycle", n_hit));
    begin_phase("cut_short");
    load(80, 150);
    end_phase();
    if (env.dec_sb.n_cut_in == 0) fec_log::fail("bench: no flit cut short");
  endtask

endclass
