// lane_rx_sb: receive scoreboard of one end. Rows from gys_mlane (as gys_rx_check takes them)
// are gathered into flits, a flit starting at a row with row_first; each flit must be the next
// entry of the far end's transmit log (tap), data and null idle flits alike, bit-exact, so a
// flit lost, repeated, reordered or altered fails. Before the first data flit arrives the
// scoreboard is not yet in step: received null flits are counted, and the first data flit
// fixes the position in the log (the entries before it were sent before alignment). In lossy
// mode (tests that corrupt bits or break alignment on purpose) a flit may be missing or
// altered: a missing one is found by looking ahead in the log and counted as lost, an altered
// one is counted as corrupted with the number of wrong bits. The null idle flit is the form the
// far end's tap expects for its data session (framer form, or the line form in FEC mode).
class lane_rx_sb;

  int unsigned     row_w;
  int unsigned     rows;
  lane_tx_tap      far;
  bit              lossy;
  bit              synced;
  int unsigned     nrow;
  flit_t           f;
  longint unsigned n_data;
  longint unsigned n_null;
  longint unsigned n_null_before;
  longint unsigned n_lost;
  longint unsigned n_corrupt;
  longint unsigned n_bad_bits;
  longint unsigned n_partial;
  longint unsigned n_rows;
  realtime         lat_max;
  realtime         lat_min;
  longint unsigned lat_n;
  realtime         first_t;  // time of the current flit's first row

  function new(int unsigned rw, lane_tx_tap t);
    row_w = rw;
    rows  = FLIT_BITS / rw;
    far   = t;
    lossy = 0;
    reset_counts();
  endfunction

  function void reset_counts();
    synced = 0;
    nrow = 0;
    n_data = 0;
    n_null = 0;
    n_null_before = 0;
    n_lost = 0;
    n_corrupt = 0;
    n_bad_bits = 0;
    n_partial = 0;
    n_rows = 0;
    lat_max = 0;
    lat_min = 1e18;
    lat_n = 0;
  endfunction

  function void sample (end_out_t s, realtime t);
    flit_t r;
    if (!s.rx_row_valid) return;
    n_rows++;
    if (s.rx_row_first) begin
      if (nrow != 0) begin
        if (synced && !lossy) begin
          lane_log::fail($sformatf("row_first on row %0d of a flit", nrow));
        end
        n_partial++;
      end
      nrow = 0;
      f = '0;
      first_t = t;
    end else if (nrow == 0) begin
      if (synced && !lossy) lane_log::fail("row without row_first at a flit start");
      return;
    end
    r = '0;
    r[ROW_MAX-1:0] = s.rx_row_data;
    if (row_w < ROW_MAX) r &= (flit_t'(1) << row_w) - flit_t'(1);
    f |= r << (nrow * row_w);
    nrow++;
    if (nrow == rows) begin
      nrow = 0;
      take(f, first_t);
    end
  endfunction

  function void take(flit_t x, realtime t);
    int found;
    realtime lat;
    bit is_null;
    flit_t nf;
    is_null = (x == far.nullf);
    if (!synced) begin
      if (is_null) begin
        n_null_before++;
        return;
      end
      found = -1;
      foreach (far.log[i]) begin
        if (far.log[i] == x) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        nf = far.nullf;
        for (int j = 0; j < int'(FLIT_BLOCKS); j++) begin
          if (x[64*j+:64] != nf[64*j+:64]) begin
            lane_log::note($sformatf("block %0d of the flit: %h", j, x[64*j+:64]));
          end
        end
        lane_log::fail("first data flit received was never sent");
      end
      repeat (found) pop();
      synced = 1;
    end
    if (far.log.size() == 0) begin
      lane_log::fail(
          $sformatf(
          "%s flit received with nothing sent (a flit delivered twice?)", is_null ? "null" : "data"
          ));
    end
    if (far.log[0] != x) begin
      if (!lossy) begin
        lane_log::fail($sformatf(
                       "received %s flit differs from the next flit sent (%s) in %0d bits",
                       is_null ? "null" : "data",
                       (far.log[0] == far.nullf) ? "null" : "data",
                       popc(
                           far.log[0] ^ x
                       )
                       ));
      end
      found = -1;
      for (int i = 1; i < far.log.size() && i < 256; i++) begin
        if (far.log[i] == x) begin
          found = i;
          break;
        end
      end
      if (found > 0 && !is_null) begin
        n_lost += found;
        repeat (found) pop();
      end else begin
        n_corrupt++;
        n_bad_bits += popc(far.log[0] ^ x);
        pop();
        return;
      end
    end
    if (is_null) n_null++;
    else n_data++;
    lat = t - far.log_in_t[0];
    if (!is_null) begin
      lat_n++;
      if (lat > lat_max) lat_max = lat;
      if (lat < lat_min) lat_min = lat;
    end
    pop();
  endfunction

  function void pop();
    void'(far.log.pop_front());
    void'(far.log_t.pop_front());
    void'(far.log_in_t.pop_front());
  endfunction

endclass
