// fec_test_enc: the encoder against the reference encoder. At every transmit width: flits back
// to back at full pull rate, then with random gaps before flits and a random pull (i_tx_ready
// high 60 % of the cycles); every line-form flit compared byte for byte, flags and handshake
// rules checked, counts at the end of each phase.
class fec_test_enc extends fec_test_base;

  int unsigned n_flits = 120;

  function new(fec_env env_i);
    super.new(env_i);
  endfunction

  task automatic run();
    foreach (widths[i]) begin
      reset(1'b1, widths[i], widths[i], 4);
      begin_phase($sformatf("enc_full_x%0d", widths[i]));
      env.enc_drv.p_gap   = 0;
      env.enc_drv.p_ready = 1000;
      repeat (n_flits) env.enc_drv.q.push_back(env.gen.next_flit());
      end_phase();
      begin_phase($sformatf("enc_random_x%0d", widths[i]));
      env.enc_drv.p_gap   = 300;
      env.enc_drv.p_ready = 600;
      repeat (n_flits) env.enc_drv.q.push_back(env.gen.next_flit());
      end_phase();
      env.enc_drv.p_ready = 1000;
    end
  endtask

endclass
