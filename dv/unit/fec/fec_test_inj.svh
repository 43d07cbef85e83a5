// fec_test_inj: the encoder's error injection. At every transmit width, requests with a random
// logical lane, first lane byte (also past the lane's last byte), count 1 to 16 and nonzero
// value, each issued while no flit starts (flits are held back around the request), some
// repeated while the first is pending (ignored); the injected line form is the reference
// encoding with the specification's bytes XORed in; one o_inj_done per accepted request. The
// injected flits are also fed to the decoder, which must correct every injection of up to 8
// bytes (at most 4 symbols per codeword).
class fec_test_inj extends fec_test_base;

  int unsigned n_inj = 24;

  function new(fec_env env_i);
    super.new(env_i);
  endfunction

  task automatic run();
    int unsigned w;
    int unsigned n_small;
    int unsigned eff;
    longint unsigned corr0;
    env.enc_sb.loop = 1'b1;
    foreach (widths[i]) begin
      w = widths[i];
      reset(1'b1, w, w, 4);
      begin_phase($sformatf("inj_x%0d", w));
      n_small = 0;
      corr0 = env.dec_sb.n_corr;
      env.enc_drv.p_gap = 200;
      env.enc_drv.p_ready = 800;
      for (int unsigned k = 0; k < n_inj; k++) begin
        repeat (6) env.enc_drv.q.push_back(env.gen.next_flit());
        // no first row may be taken in the request's cycle: flits held back around it
        wait_cycles(fec_log::range(1, 3 * g.rows));
        env.enc_drv.hold = 1'b1;
        while (env.enc_drv.active) @(env.tick_ev);
        wait_cycles(1);
        env.in.inj_req = 1'b1;
        env.in.inj_lane = 3'(fec_log::rnd(w));
        env.in.inj_pos = 8
            '(fec_log::chance(200) ? fec_log::rnd(lane_bytes(w) + 8) : fec_log::rnd(lane_bytes(w)));
        env.in.inj_count = 5'(fec_log::range(1, 16));
        do env.in.inj_val = 8'(fec_log::next()); while (env.in.inj_val == 0);
        eff = (env.in.inj_pos >= lane_bytes(w)) ?
            0 : (env.in.inj_pos + env.in.inj_count > lane_bytes(w)) ?
            lane_bytes(w) - env.in.inj_pos : env.in.inj_count;
        if (eff >= 1 && eff <= 2 * T_CORR) n_small++;
        @(env.tick_ev);
        env.in.inj_req = 1'b0;
        wait_cycles(2);  // the request reaches the unit one cycle after it is set
        if (fec_log::chance(300)) begin
          env.in.inj_req  = 1'b1;  // while pending: ignored
          env.in.inj_lane = 3'(fec_log::rnd(w));
          env.in.inj_val  = 8'hFF;
          @(env.tick_ev);
          env.in.inj_req = 1'b0;
          wait_cycles(2);
        end
        env.enc_drv.hold = 1'b0;
        while (env.enc_sb.inj_pend || env.enc_sb.inj_armed || env.enc_sb.inj_last_t != NEVER)
        @(env.tick_ev);
      end
      end_phase();
      if (env.enc_sb.n_inj_exp != env.enc_sb.n_inj_req || env.enc_sb.n_inj_req < n_inj)
        fec_log::fail($sformatf(
                      "bench: %0d injections made, %0d requests taken, %0d issued",
                      env.enc_sb.n_inj_exp,
                      env.enc_sb.n_inj_req,
                      n_inj
                      ));
      if (env.dec_sb.n_corr - corr0 < n_small)
        fec_log::fail($sformatf(
                      "decoder: %0d injected flits corrected, %0d had at most 8 bytes",
                      env.dec_sb.n_corr - corr0,
                      n_small
                      ));
      fec_log::note(
          $sformatf(
          "%0d injections of 1 to 8 bytes, %0d flits corrected", n_small, env.dec_sb.n_corr - corr0
          ));
      env.enc_sb.n_inj_exp  = 0;
      env.enc_sb.n_inj_done = 0;
      env.enc_sb.n_inj_req  = 0;
    end
    env.enc_sb.loop = 1'b0;
  endtask

endclass
