// fec_test_perf: the figures of the specification (Forward error correction, "Order and
// bounds", "Decoder pipeline"), measured at full width and printed as MEASURED lines:
// - encoder: first-row latency and rows per lane cycle, flits back to back at full pull;
// - decoder, error-free flits back to back: latency (every row exactly one cycle, checked by
//   the scoreboard) and rows out per lane cycle;
// - isolated flits with one to four symbol errors: first and last row of the corrected copy
//   after the flit's last row in (specification: t+14 and t+13+R, bound DEC_MAX_LAT = R+16);
// - flits back to back that all need correction: rows out per lane cycle (1.0) and the worst
//   last-row latency;
// - a corrected flit followed by error-free data flits (held, final copies good) and then by
//   null idle flits, after which the decoder is back in the pass mode;
// - the return to the pass mode under back-to-back null idle flits, against its bound.
class fec_test_perf extends fec_test_base;

  int unsigned n_flits = 64;

  function new(fec_env env_i);
    super.new(env_i);
  endfunction

  function string ratio(longint unsigned a, longint unsigned b);
    return $sformatf("%0d.%03d", a / b, (1000 * a / b) % 1000);
  endfunction

  // Rows out of the decoder per cycle while it streams: from its first row out to its last.
  task automatic dec_rate(output longint unsigned rows, output longint unsigned cycles);
    longint unsigned r0;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned prev;
    r0   = env.dec_mon.n_rows;
    prev = r0;
    t0   = NEVER;
    t1   = 0;
    while (!(env.dec_drv.idle() && env.dec_sb.quiet() && !env.dec_mon.open)) begin
      @(env.tick_ev);
      if (env.dec_mon.n_rows != prev) begin
        if (t0 == NEVER) t0 = env.t;
        t1   = env.t;
        prev = env.dec_mon.n_rows;
      end
      if (env.t > drain_limit * 4) fec_log::fail("decoder did not drain");
    end
    rows   = env.dec_mon.n_rows - r0;
    cycles = t1 - t0 + 1;
  endtask

  task automatic run();
    int unsigned     w;
    longint unsigned rows;
    longint unsigned cycles;
    longint unsigned t0;
    longint unsigned r0;
    longint unsigned pass0;
    string           tgt;
    w = g.lanes;
    reset(1'b1, w, w, 4);
    // Encoder
    begin_phase("perf_enc");
    env.enc_drv.p_gap   = 0;
    env.enc_drv.p_ready = 1000;
    repeat (n_flits) env.enc_drv.q.push_back(env.gen.data_flit());
    t0 = env.t;
    r0 = env.n_tx_rows;
    while (env.n_tx_rows - r0 < n_flits * g.rows && env.t < t0 + drain_limit) @(env.tick_ev);
    rows   = env.n_tx_rows - r0;
    cycles = env.t - t0;
    end_phase();
    // Specification, Encoder: with the CRC field in the row before the last (ROW_W = 128)
    // a row is offered from the lane cycle after the next row of its flit is taken.
    fec_log::measured("enc_first_row_latency", $sformatf(
                      "%0d..%0d", env.enc_sb.first_lat_min, env.enc_sb.first_lat_max),
                      "lane_cycles",
                      (g.row_w == 128) ?
                      "2 (a row is offered from the lane cycle after the next row is taken)" :
                      "1 (a row taken is offered from the next lane cycle)");
    fec_log::measured("enc_throughput", ratio(rows, cycles), "rows/lane_cycle",
                      "1.000, no bubble (includes the pipeline fill)");
    // Decoder, error-free
    begin_phase("perf_dec_good");
    for (int unsigned k = 0; k < n_flits; k++)
      env.dec_drv.push(encode(env.gen.data_flit()), 0, 0, 0);
    dec_rate(rows, cycles);
    end_phase();
    fec_log::measured("dec_good_latency", "1", "lane_cycles",
                      "1 (pass mode, every row of every error-free flit checked)");
    fec_log::measured("dec_good_throughput", ratio(rows, cycles), "rows/lane_cycle", "1.000");
    if (rows != cycles) fec_log::fail("decoder: bubble in error-free back-to-back flits");
    // Decoder, isolated corrected flits
    begin_phase("perf_dec_corr");
    env.dec_sb.lat_corr_first_min = NEVER;
    env.dec_sb.lat_corr_first_max = 0;
    env.dec_sb.lat_corr_last_min  = NEVER;
    env.dec_sb.lat_corr_last_max  = 0;
    for (int unsigned k = 0; k < 24; k++) begin
      env.dec_drv.push(add_symbol_errors(next_line(), k % 2, 1 + k % T_CORR), 0, 0, 0);
      drain();
    end
    end_phase();
    tgt = $sformatf("first t+14, last t+%0d (unit figures), bound %0d", 13 + g.rows, g.max_lat);
    fec_log::measured("dec_corr_first_row_latency", $sformatf(
                      "%0d..%0d", env.dec_sb.lat_corr_first_min, env.dec_sb.lat_corr_first_max),
                      "lane_cycles_after_last_row_in", tgt);
    fec_log::measured("dec_corr_last_row_latency", $sformatf(
                      "%0d..%0d", env.dec_sb.lat_corr_last_min, env.dec_sb.lat_corr_last_max),
                      "lane_cycles_after_last_row_in", tgt);
    // Decoder, every flit corrected, back to back
    begin_phase("perf_dec_all_corr");
    env.dec_sb.lat_held_last_max = 0;
    for (int unsigned k = 0; k < n_flits; k++)
      env.dec_drv.push(
          add_symbol_errors(
          add_symbol_errors(next_line(), 0, fec_log::range(1, T_CORR)), 1, fec_log::range(1, T_CORR)
          ), 0, 0, 0);
    dec_rate(rows, cycles);
    end_phase();
    fec_log::measured("dec_all_corr_throughput", ratio(rows, cycles), "rows/lane_cycle",
                      "1.000 plus the drop copy of the first flit");
    fec_log::measured("dec_held_last_row_latency_max", $sformatf("%0d", env.dec_sb.lat_held_last_max
                      ), "lane_cycles_after_last_row_in", $sformatf("<= %0d", g.max_lat));
    // A corrected flit, error-free flits, then null idle flits: back to the pass mode
    begin_phase("perf_dec_corr_then_good");
    env.dec_drv.push(add_symbol_errors(next_line(), 0, 2), 0, 0, 0);
    for (int unsigned k = 0; k < 10; k++) env.dec_drv.push(encode(env.gen.data_flit()), 0, 0, 0);
    for (int unsigned k = 0; k < 10; k++) env.dec_drv.push(encode(null_framer()), 0, 0, 0);
    pass0 = env.dec_sb.n_pass_good;
    for (int unsigned k = 0; k < 10; k++) env.dec_drv.push(encode(env.gen.data_flit()), 0, 0, 0);
    end_phase();
    if (env.dec_sb.n_pass_good - pass0 == 0)
      fec_log::fail("decoder: not back in the pass mode after the null idle flits");
    fec_log::measured("dec_pass_after_nulls", $sformatf("%0d", env.dec_sb.n_pass_good - pass0),
                      "flits_passed_of_20_after_held", "> 0");
    null_return();
  endtask

  // Directed case of the return to the pass mode (specification, "Order and bounds"): after
  // the last flit sent in the held mode, whose last row arrived at t, the decoder passes every
  // flit whose first row arrives at t + 13 + R or later when only null idle flits arrived in
  // between. With back-to-back null idle flits after it (first rows at t + 1 + kR) at most
  // 1 + ceil(12 / R) of them are removed; every later flit is passed. Once right after the
  // corrected flit, once after error-free data flits held behind it.
  task automatic null_return();
    int unsigned     n_null = 12;
    int unsigned     n_after = 4;
    int unsigned     bound;
    int unsigned     n_data;
    longint unsigned rem0;
    longint unsigned pass0;
    longint unsigned corr0;
    longint unsigned drop0;
    longint unsigned removed;
    bound = 1 + (12 + g.rows - 1) / g.rows;
    for (int unsigned k = 0; k < 2; k++) begin
      n_data = (k == 0) ? 0 : 6;
      begin_phase($sformatf("perf_dec_null_return_%0d", k));
      rem0  = env.dec_sb.n_removed;
      pass0 = env.dec_sb.n_pass_good;
      corr0 = env.dec_sb.n_corr;
      drop0 = env.dec_sb.n_drop;
      env.dec_drv.push(add_symbol_errors(next_line(), 1, 3), 0, 0, 0);
      for (int unsigned j = 0; j < n_data; j++)
      env.dec_drv.push(encode(env.gen.data_flit()), 0, 0, 0);
      for (int unsigned j = 0; j < n_null; j++) env.dec_drv.push(encode(null_framer()), 0, 0, 0);
      for (int unsigned j = 0; j < n_after; j++)
      env.dec_drv.push(encode(env.gen.data_flit()), 0, 0, 0);
      end_phase();
      removed = env.dec_sb.n_removed - rem0;
      if (env.dec_sb.n_corr - corr0 != 1 || env.dec_sb.n_drop - drop0 != 1)
        fec_log::fail($sformatf(
                      "decoder: %0d corrected and %0d drop copies, expected 1 and 1",
                      env.dec_sb.n_corr - corr0,
                      env.dec_sb.n_drop - drop0
                      ));
      if (removed < 1 || removed > bound)
        fec_log::fail($sformatf(
                      "decoder: %0d null idle flits removed after the held ones, expected 1 to %0d",
                      removed,
                      bound
                      ));
      if (env.dec_sb.n_pass_good - pass0 != n_null + n_after - removed)
        fec_log::fail($sformatf(
                      "decoder: %0d flits passed after the null idle flits removed, expected %0d",
                      env.dec_sb.n_pass_good - pass0,
                      n_null + n_after - removed
                      ));
      fec_log::measured($sformatf("dec_nulls_removed_before_pass_%0d", k), $sformatf("%0d", removed
                        ), "null_flits", $sformatf(
                        "1..%0d (pass again at the first flit from t+13+R)", bound));
    end
  endtask

endclass
