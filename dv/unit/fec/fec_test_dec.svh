// fec_test_dec: the decoder fed by the reference encoder's flits with random symbol errors. At
// every receive width: each codeword gets no error, 1 to 4 symbol errors (corrected) or 5 to 8
// (uncorrectable or miscorrected, as the reference decides), at random positions and values;
// null idle flits, error-free and not, among them; first back to back with no bubble, then with
// random gaps before flits and between rows. Every copy, verdict and count against the
// reference.
class fec_test_dec extends fec_test_base;

  int unsigned n_flits = 150;

  function new(fec_env env_i);
    super.new(env_i);
  endfunction

  function flit_t corrupt(flit_t line);
    int unsigned p;
    for (int unsigned w = 0; w < NUM_CW; w++) begin
      p = fec_log::rnd(1000);
      if (p < 400) continue;
      line = add_symbol_errors(
          line, w, p < 900 ? fec_log::range(1, T_CORR) : fec_log::range(T_CORR + 1, NPAR));
    end
    return line;
  endfunction

  task automatic run();
    foreach (widths[i]) begin
      reset(1'b1, widths[i], widths[i], 4);
      begin_phase($sformatf("dec_b2b_x%0d", widths[i]));
      for (int unsigned k = 0; k < n_flits; k++) env.dec_drv.push(corrupt(next_line()), 0, 0, 0);
      end_phase();
      begin_phase($sformatf("dec_gaps_x%0d", widths[i]));
      for (int unsigned k = 0; k < n_flits; k++)
      env.dec_drv.push(corrupt(next_line()), fec_log::chance(300) ? fec_log::range(1, 40) : 0,
                       fec_log::chance(300) ? fec_log::range(1, 3) : 0, 0);
      end_phase();
    end
  endtask

endclass
