// fec_test_base: what every test of the bench shares: cycle waits, the reset (random inputs
// are never applied: every input is driven from the first cycle), phases, the drain that waits
// until both directions are empty, the end-of-phase count checks, flit sources and the widths
// of the configuration.
virtual class fec_test_base;

  fec_env          env;
  geom_t           g;
  int unsigned     widths     [$];  // lane counts of the configuration, widest first
  longint unsigned drain_limit                                                        = 20000;

  function new(fec_env env_i);
    env = env_i;
    g   = env.g;
    for (int unsigned w = g.lanes; w >= 1; w = w / 2) widths.push_back(w);
  endfunction

  pure virtual task run();

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(env.tick_ev);
  endtask

  // Synchronous reset for n cycles with the given mode and widths; everything in flight is
  // forgotten.
  task automatic reset(bit mode, int unsigned tx_lanes, int unsigned rx_lanes, int unsigned n);
    env.in.rst_n = 1'b0;
    wait_cycles(n);
    env.in.mode = mode;
    env.in.tx_width = width_code(tx_lanes);
    env.in.rx_width = width_code(rx_lanes);
    env.in.rx_lanes_up = 1'b1;
    env.dec_sb.lenient = 1'b0;
    env.flush();
    env.in.rst_n = 1'b1;
    wait_cycles(2);
  endtask

  function void begin_phase(string name);
    fec_log::phase = name;
    fec_log::note("begins");
  endfunction

  // Waits until both directions are empty and nothing more can leave the decoder.
  task automatic drain();
    longint unsigned t0;
    int unsigned     n;
    t0 = env.t;
    n  = 0;
    while (n < g.max_lat + 8) begin
      @(env.tick_ev);
      if (env.enc_drv.idle() && env.enc_sb.exp_q.size() == 0 && env.enc_sb.in_row == 0 &&
          env.dec_drv.idle() && env.dec_sb.quiet() && !env.dec_mon.open && !env.dec_mon.vrd_due)
        n++;
      else n = 0;
      if (env.t > t0 + drain_limit)
        fec_log::fail($sformatf(
                      "not drained after %0d cycles: encoder %0d flits, decoder %0d",
                      drain_limit,
                      env.enc_sb.exp_q.size(),
                      env.dec_sb.arr.size()
                      ));
    end
  endtask

  // End of a phase: drained, counts of both directions.
  task automatic end_phase();
    drain();
    env.enc_sb.check_end();
    env.dec_sb.check_end();
    fec_log::note($sformatf(
                  {
                    "encoder %0d flits; decoder %0d flits: %0d good (%0d passed), %0d corrected,",
                    " %0d uncorrectable, %0d drop copies, %0d null removed"
                  },
                  env.enc_sb.n_out,
                  env.dec_sb.n_arrived,
                  env.dec_sb.n_good,
                  env.dec_sb.n_pass_good,
                  env.dec_sb.n_corr,
                  env.dec_sb.n_uncorr,
                  env.dec_sb.n_drop,
                  env.dec_sb.n_removed
                  ));
  endtask

  // A random framer-form flit and its line form.
  function flit_t next_line();
    return encode(env.gen.next_flit());
  endfunction

  // Line form with ne random symbol errors in codeword w.
  function flit_t add_symbol_errors(flit_t line, int unsigned w, int unsigned ne);
    bit [CW_N-1:0] hit;
    int unsigned pos;
    bit [7:0] val;
    hit = '0;
    for (int unsigned k = 0; k < ne; k++) begin
      do pos = fec_log::rnd(CW_N); while (hit[pos]);
      hit[pos] = 1'b1;
      do val = 8'(fec_log::next()); while (val == 0);
      line = set_byte(line, 2 * pos + w, get_byte(line, 2 * pos + w) ^ val);
    end
    return line;
  endfunction

endclass
