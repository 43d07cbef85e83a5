// fec_test_off: the mode off. Random rows in both directions (any bytes, flits cut short and
// gaps included), a random pull: every output equals its input in the same cycle (no register
// on the path), no verdict, no event. Then the mode on after a reset, with traffic, to show
// that nothing of the mode-off traffic is left.
class fec_test_off extends fec_test_base;

  int unsigned n_flits = 60;

  function new(fec_env env_i);
    super.new(env_i);
  endfunction

  function flit_t any_flit();
    flit_t f;
    for (int unsigned n = 0; n < FLIT_BYTES; n++) f = set_byte(f, n, 8'(fec_log::next()));
    return f;
  endfunction

  task automatic run();
    foreach (widths[i]) begin
      reset(1'b0, widths[i], widths[i], 4);
      begin_phase($sformatf("off_x%0d", widths[i]));
      env.enc_drv.p_gap   = 300;
      env.enc_drv.p_ready = 700;
      for (int unsigned k = 0; k < n_flits; k++) begin
        env.enc_drv.q.push_back(any_flit());
        env.dec_drv.push(any_flit(), fec_log::chance(300) ? fec_log::range(1, 5) : 0,
                         fec_log::chance(200) ? 1 : 0, fec_log::chance(100) ? fec_log::range(
                         1, g.rows) : 0);
      end
      while (!env.enc_drv.idle() || !env.dec_drv.idle()) @(env.tick_ev);
      wait_cycles(4);
      fec_log::measured($sformatf("off_latency_x%0d", widths[i]), "0", "lane_cycles",
                        "0, checked every cycle");
      reset(1'b1, widths[i], widths[i], 4);
      begin_phase($sformatf("on_after_off_x%0d", widths[i]));
      env.enc_drv.p_gap   = 0;
      env.enc_drv.p_ready = 1000;
      for (int unsigned k = 0; k < 8; k++) begin
        env.enc_drv.q.push_back(env.gen.next_flit());
        env.dec_drv.push(add_symbol_errors(next_line(), k % 2, k % 5), 0, 0, 0);
      end
      end_phase();
    end
  endtask

endclass
