// fec_env: the bench's environment. Each lane cycle it takes the outputs sampled at the rising
// edge with the inputs the unit saw in that cycle (the tests change inputs in env.in at any
// time, so the applied ones come from the bench top), runs the monitors and scoreboards of both
// directions, checks the mode-off pass-through and the outputs held idle by the reset, and
// leaves the inputs of the next cycle from the drivers.
class fec_env;

  geom_t             g;
  fec_in_t           in;  // inputs of the next cycle
  longint unsigned   t                                = 0;
  event              tick_ev;
  fec_flit_gen       gen;
  fec_enc_driver     enc_drv;
  fec_enc_scoreboard enc_sb;
  fec_dec_driver     dec_drv;
  fec_dec_monitor    dec_mon;
  fec_dec_scoreboard dec_sb;
  bit                rst_prev                         = 1'b0;  // reset applied at the last edge
  longint unsigned   n_tx_rows                        = 0;  // rows gys_mlane took
  longint unsigned   n_rx_rows_in                     = 0;
  longint unsigned   n_rst_last                       = 0;  // resets begun at a last row out
  // One-cycle reset in the cycle a copy's last row is at the output: armed by a test, applied
  // here, where the next cycle's inputs are set (the rows of a copy leave back to back, so the
  // row before the last one at the output announces the last row in the next cycle).
  bit                rst_at_last                      = 1'b0;
  bit                rst_pulse                        = 1'b0;  // that reset is applied now

  function new(geom_t g_i);
    g = g_i;
    gen = new();
    enc_drv = new(g);
    enc_sb = new(g);
    dec_drv = new(g);
    dec_mon = new(g);
    dec_sb = new(g);
    in = '0;
    in.tx_ready = 1'b1;
    in.rx_lanes_up = 1'b1;
    in.tx_width = width_code(g.lanes);
    in.rx_width = width_code(g.lanes);
  endfunction

  function void flush();
    enc_drv.flush();
    enc_sb.flush();
    dec_drv.flush();
    dec_mon.flush();
    dec_sb.clear();
  endfunction

  // o: outputs sampled at the edge; c: the inputs the unit saw in the cycle before it.
  function void tick(fec_out_t o, fec_in_t c);
    fec_dec_monitor::copy_t cp;
    bit ok;
    t++;
    if (!c.rst_n) begin
      // A reset whose first cycle has a copy's last row at the output: its verdict is cleared
      // (no verdict in the next cycle; the monitor, flushed here, expects none).
      if (!rst_prev && c.mode && o.rx_valid && o.rx_last) n_rst_last++;
      if (rst_prev && (o.tx_valid || o.rx_valid || o.vrd_valid || o.inj_done || o.irq_unc ||
                       o.evt_corr || o.evt_uncorr))
        fec_log::fail("outputs valid during the reset");
      rst_prev = 1'b1;
      flush();
    end else begin
      rst_prev = 1'b0;
      if (o.tx_valid && c.tx_ready) n_tx_rows++;
      if (c.rx_valid) n_rx_rows_in++;
      if (!c.mode) check_off(c, o);
      enc_sb.sample(c, o, t);
      while (enc_sb.out_q.size() > 0) dec_drv.push(enc_sb.out_q.pop_front(), 0, 0, 0);
      if (c.mode) begin
        dec_sb.sample_in(c, t);
        dec_mon.sample(c, o, t);
        while (dec_mon.done_q.size() > 0) begin
          cp = dec_mon.done_q.pop_front();
          dec_sb.on_copy(cp);
        end
        while (dec_mon.cut_q.size() > 0) begin
          cp = dec_mon.cut_q.pop_front();
          ok = 1'b0;
          foreach (dec_sb.cut_t[k]) if (cp.t_row[0] == dec_sb.cut_t[k] + 1) ok = 1'b1;
          if (!ok && !dec_sb.lenient)
            fec_log::fail($sformatf("decoder: copy from %0d cut short by a first row", cp.t_row[0]
                          ));
        end
        dec_sb.tick(t);
      end
    end
    if (rst_pulse) begin
      in.rst_n  = 1'b1;
      rst_pulse = 1'b0;
    end else if (rst_at_last && c.rst_n && c.mode && dec_mon.open &&
                 dec_mon.cur.nrows == g.rows - 1) begin
      in.rst_n    = 1'b0;
      rst_at_last = 1'b0;
      rst_pulse   = 1'b1;
    end
    enc_drv.drive(c, o, in);
    dec_drv.drive(in);
    ->tick_ev;
  endfunction

  // Mode off: both directions pass through with no register and give no verdict.
  // Rows above ROW_W are zero on both sides (the bench drives and samples ROW_W bits).
  function void check_off(fec_in_t c, fec_out_t o);
    if (o.tx_valid != c.tx_valid || o.tx_ready != c.tx_ready || o.tx_first != c.tx_first ||
        o.tx_last != c.tx_last || o.tx_row != c.tx_row)
      fec_log::fail("mode off: transmit not passed through in the same cycle");
    if (o.rx_valid != c.rx_valid || o.rx_first != c.rx_first || o.rx_last != c.rx_last ||
        o.rx_row != c.rx_row)
      fec_log::fail("mode off: receive not passed through in the same cycle");
    if (o.vrd_valid || o.evt_corr || o.evt_uncorr || o.evt_hist != 0 || o.evt_lane_sym != '0)
      fec_log::fail("mode off: verdict or event");
  endfunction

endclass
