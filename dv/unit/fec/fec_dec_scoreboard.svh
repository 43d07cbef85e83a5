// fec_dec_scoreboard: the decoder's expected stream. Records each flit that arrives whole with
// the reference decoder's result at the receive width, and matches the monitor's copies to them
// in arrival order (Forward error correction, "Stream and verdicts", "Order and bounds"):
// - a pass copy (first row one cycle after the flit's first row) leaves each row exactly one
//   cycle after it arrived, carries the received flit in framer form and the verdict good (a
//   good flit) or drop (any other), after which the flit's final copy must follow;
// - a held copy carries a final verdict equal to the reference (good, corrected with the exact
//   bytes and counts, uncorrectable), rows back to back, its last row at most DEC_MAX_LAT
//   cycles after the flit's last row; an error-free null idle flit in the held mode has no copy;
// - a flit is held only while an earlier flit remains to be sent;
// - counts of flits, copies and verdicts by kind at the end.
class fec_dec_scoreboard;

  typedef enum int {
    A_PENDING,
    A_DROPPED,
    A_DONE,
    A_REMOVED
  } astate_e;

  typedef struct {
    flit_t           line;
    dec_res_t        exp;
    longint unsigned t_row[fec_dec_monitor::MAX_ROWS];
    bit              null_good;
    astate_e         st;
    bit              lenient;                           // may be lost (reset, lanes down)
  } arrival_t;

  geom_t g;
  arrival_t arr[$];  // oldest first; finished ones are popped
  int unsigned in_rows = 0;  // rows of the open input flit
  flit_t in_line;
  longint unsigned in_t[fec_dec_monitor::MAX_ROWS];
  longint unsigned cut_t[$];  // first-row cycles of the flits cut short
  longint unsigned busy_until = 0;  // last cycle an earlier flit left or could leave
  flit_t null_line;
  bit lenient = 1'b0;
  // counts
  longint unsigned n_arrived = 0;
  longint unsigned n_cut_in = 0;
  longint unsigned n_good = 0;
  longint unsigned n_corr = 0;
  longint unsigned n_uncorr = 0;
  longint unsigned n_drop = 0;
  longint unsigned n_removed = 0;
  longint unsigned n_lost = 0;
  longint unsigned n_pass_good = 0;
  longint unsigned exp_good = 0;
  longint unsigned exp_corr = 0;
  longint unsigned exp_uncorr = 0;
  // latencies (lane cycles from the flit's last row in to the copy's row out)
  longint unsigned lat_corr_first_min = NEVER;
  longint unsigned lat_corr_first_max = 0;
  longint unsigned lat_corr_last_min = NEVER;
  longint unsigned lat_corr_last_max = 0;
  longint unsigned lat_held_last_max = 0;

  function new(geom_t g_i);
    g = g_i;
    null_line = encode(null_framer());
  endfunction

  // Inputs at an edge: rows of the flits that arrive.
  function void sample_in(fec_in_t c, longint unsigned t);
    arrival_t a;
    if (!c.rx_valid) return;
    if (c.rx_first) begin
      if (in_rows != 0) begin
        n_cut_in++;
        cut_t.push_back(in_t[0]);
      end
      in_rows = 0;
      in_line = '0;
    end
    if (!c.rx_first && in_rows == 0) return;  // a row outside a flit is dropped
    if (c.rx_last != (in_rows == g.rows - 1)) fec_log::fail("bench: receive flags out of step");
    in_line = put_row(in_line, in_rows, g.row_w, c.rx_row);
    in_t[in_rows] = t;
    in_rows++;
    if (!c.rx_last) return;
    a.line = in_line;
    a.exp  = decode(in_line, 1 << c.rx_width);
    if (a.exp.internal) fec_log::fail("reference decoder: internal check failed");
    a.t_row = in_t;
    a.null_good = (in_line == null_line);
    a.st = A_PENDING;
    a.lenient = 1'b0;
    arr.push_back(a);
    n_arrived++;
    case (a.exp.verdict)
      V_GOOD:  exp_good++;
      V_CORR:  exp_corr++;
      default: exp_uncorr++;
    endcase
    in_rows = 0;
  endfunction

  function string adesc(int unsigned k);
    return $sformatf(
        "flit %0d (last row in at %0d, reference %s, %0d+%0d symbols%s)",
        n_arrived - arr.size() + k,
        arr[k].t_row[g.rows-1],
        arr[k].exp.verdict.name(),
        arr[k].exp.cw_nerr[0],
        arr[k].exp.cw_nerr[1],
        arr[k].exp.cw_unc != 0 ? $sformatf(
            ", codewords %b uncorrectable", arr[k].exp.cw_unc
        ) : ""
    );
  endfunction

  function void pop_finished();
    while (arr.size() > 0 && (arr[0].st == A_DONE || arr[0].st == A_REMOVED)) begin
      void'(arr.pop_front());
    end
  endfunction

  // A complete copy from the monitor.
  function void on_copy(fec_dec_monitor::copy_t cp);
    bit              pass;
    int              d;
    longint unsigned tl;
    flit_t           rx_framer;
    forever begin
      pop_finished();
      if (arr.size() == 0)
        fec_log::fail($sformatf(
                      "decoder: copy (first row out at %0d) with no flit pending", cp.t_row[0]));
      pass = (arr[0].st == A_PENDING) && (cp.t_row[0] == arr[0].t_row[0] + 1);
      if (!pass && arr[0].st == A_PENDING && arr[0].null_good) begin
        // held mode: the error-free null idle flit is removed
        if (arr[0].t_row[0] > busy_until + 1 && !lenient && !arr[0].lenient)
          fec_log::fail($sformatf("decoder: null idle %s removed in the pass mode", adesc(0)));
        arr[0].st = A_REMOVED;
        n_removed++;
        if (arr[0].t_row[g.rows-1] + g.max_lat > busy_until)
          busy_until = arr[0].t_row[g.rows-1] + g.max_lat;
        continue;
      end
      if (lenient || arr[0].lenient) begin
        if (!belongs(cp, 0, pass)) begin
          arr[0].st = A_DONE;
          n_lost++;
          continue;
        end
      end
      break;
    end
    tl = arr[0].t_row[g.rows-1];
    rx_framer = to_framer(arr[0].line);
    if (pass) begin
      for (int unsigned r = 0; r < g.rows; r++)
      if (cp.t_row[r] != arr[0].t_row[r] + 1)
        fec_log::fail($sformatf(
                      "decoder: pass copy of %s: row %0d out at %0d, in at %0d",
                      adesc(
                          0
                      ),
                      r,
                      cp.t_row[r],
                      arr[0].t_row[r]
                      ));
      d = first_diff(cp.data, rx_framer);
      if (d >= 0)
        fec_log::fail($sformatf(
                      {
                        "decoder: pass copy of %s differs from the received flit at byte",
                        " %0d: %02x, expected %02x"
                      },
                      adesc(
                          0
                      ),
                      d,
                      get_byte(
                          cp.data, d
                      ),
                      get_byte(
                          rx_framer, d
                      )
                      ));
      if (arr[0].exp.verdict == V_GOOD) begin
        if (cp.drop || cp.corr || cp.uncorr)
          fec_log::fail($sformatf("decoder: pass copy of good %s has verdict %s", adesc(0), cstr(cp)
                        ));
        arr[0].st = A_DONE;
        n_good++;
        n_pass_good++;
        if (cp.t_row[g.rows-1] > busy_until) busy_until = cp.t_row[g.rows-1];
      end else begin
        if (!cp.drop)
          fec_log::fail($sformatf(
                        "decoder: pass copy of %s has verdict %s, expected drop", adesc(0), cstr(cp)
                        ));
        arr[0].st = A_DROPPED;
        n_drop++;
      end
      return;
    end
    // held (final) copy
    if (arr[0].st == A_PENDING && arr[0].t_row[0] > busy_until + 1 && !lenient)
      fec_log::fail($sformatf(
                    "decoder: %s held although nothing was left to send before it (last at %0d)",
                    adesc(
                        0
                    ),
                    busy_until
                    ));
    if (cp.drop) fec_log::fail($sformatf("decoder: held copy of %s has verdict drop", adesc(0)));
    for (int unsigned r = 1; r < g.rows; r++)
    if (cp.t_row[r] != cp.t_row[r-1] + 1)
      fec_log::fail($sformatf("decoder: held copy of %s: bubble before row %0d", adesc(0), r));
    if (cp.t_row[g.rows-1] > tl + g.max_lat)
      fec_log::fail($sformatf(
                    "decoder: %s: last row out %0d cycles after its last row in > %0d",
                    adesc(
                        0
                    ),
                    cp.t_row[g.rows-1] - tl,
                    g.max_lat
                    ));
    if (cp.t_row[g.rows-1] - tl > lat_held_last_max) lat_held_last_max = cp.t_row[g.rows-1] - tl;
    case (arr[0].exp.verdict)
      V_GOOD: begin
        if (cp.corr || cp.uncorr)
          fec_log::fail($sformatf("decoder: %s: verdict %s, expected good", adesc(0), cstr(cp)));
        n_good++;
      end
      V_CORR: begin
        if (!cp.corr || cp.nsym != arr[0].exp.nsym ||
            cp.lane_sym[MAX_LANES-1:0] != arr[0].exp.lane_sym)
          fec_log::fail($sformatf(
                        "decoder: %s: %s lane symbols %h, expected corrected %0d lane symbols %h",
                        adesc(
                            0
                        ),
                        cstr(
                            cp
                        ),
                        cp.lane_sym,
                        arr[0].exp.nsym,
                        arr[0].exp.lane_sym
                        ));
        n_corr++;
        if (cp.t_row[0] - tl < lat_corr_first_min) lat_corr_first_min = cp.t_row[0] - tl;
        if (cp.t_row[0] - tl > lat_corr_first_max) lat_corr_first_max = cp.t_row[0] - tl;
        if (cp.t_row[g.rows-1] - tl < lat_corr_last_min)
          lat_corr_last_min = cp.t_row[g.rows-1] - tl;
        if (cp.t_row[g.rows-1] - tl > lat_corr_last_max)
          lat_corr_last_max = cp.t_row[g.rows-1] - tl;
      end
      default: begin
        if (!cp.uncorr)
          fec_log::fail($sformatf(
                        "decoder: %s: verdict %s, expected uncorrectable", adesc(0), cstr(cp)));
        n_uncorr++;
      end
    endcase
    if (arr[0].exp.verdict != V_UNCORR) begin
      d = first_diff(cp.data, arr[0].exp.framer);
      if (d >= 0)
        fec_log::fail($sformatf(
                      {
                        "decoder: %s: byte %0d (codeword %0d symbol %0d) is %02x,",
                        " expected %02x (received %02x)"
                      },
                      adesc(
                          0
                      ),
                      d,
                      d_cw(
                          d
                      ),
                      d_sym(
                          d
                      ),
                      get_byte(
                          cp.data, d
                      ),
                      get_byte(
                          arr[0].exp.framer, d
                      ),
                      get_byte(
                          rx_framer, d
                      )
                      ));
    end else begin
      for (int unsigned n = SLOT_END; n < FRAMER_CRC; n++)
      if (get_byte(cp.data, n) != 0)
        fec_log::fail($sformatf("decoder: %s: framer byte %0d not zero", adesc(0), n));
    end
    arr[0].st = A_DONE;
    if (cp.t_row[g.rows-1] > busy_until) busy_until = cp.t_row[g.rows-1];
  endfunction

  // In a lenient stretch: does the copy belong to arrival k?
  function bit belongs(fec_dec_monitor::copy_t cp, int unsigned k, bit pass);
    if (pass) return 1'b1;
    if (arr[k].exp.verdict == V_UNCORR) return cp.uncorr;
    return cp.data == arr[k].exp.framer;
  endfunction

  // Codeword and symbol of a framer-form byte (through the line form).
  static function int unsigned d_cw(int unsigned n);
    return (n >= FRAMER_CRC) ? (LINE_CRC + n - FRAMER_CRC) % 2 : n % 2;
  endfunction

  static function int unsigned d_sym(int unsigned n);
    return (n >= FRAMER_CRC) ? (LINE_CRC + n - FRAMER_CRC) / 2 : n / 2;
  endfunction

  static function string cstr(fec_dec_monitor::copy_t cp);
    if (cp.drop) return "drop";
    if (cp.corr) return $sformatf("corrected (%0d symbols)", cp.nsym);
    if (cp.uncorr) return "uncorrectable";
    return "good";
  endfunction

  // Cycle check: no pending flit past its bound.
  function void tick(longint unsigned t);
    pop_finished();
    for (int unsigned k = 0; k < arr.size(); k++) begin
      if (arr[k].st == A_DONE || arr[k].st == A_REMOVED || arr[k].lenient || lenient) continue;
      if (arr[k].null_good) continue;  // may be removed; the next copy settles it
      if (t > arr[k].t_row[g.rows-1] + g.max_lat + 1)
        fec_log::fail($sformatf("decoder: %s not delivered within %0d cycles", adesc(k), g.max_lat
                      ));
    end
  endfunction

  // Everything in flight may be lost (reset, lanes down, mode change).
  function void all_lenient();
    foreach (arr[k]) arr[k].lenient = 1'b1;
    in_rows = 0;
  endfunction

  // After a lenient stretch: what is left was discarded.
  function void clear();
    pop_finished();
    n_lost += arr.size();
    arr.delete();
    in_rows = 0;
    busy_until = 0;
  endfunction

  function bit quiet();
    pop_finished();
    foreach (arr[k]) if (!arr[k].null_good || arr[k].st != A_PENDING) return 1'b0;
    return 1'b1;
  endfunction

  // Null idle flits left at the end were removed in the held mode or are still due.
  function void check_end();
    pop_finished();
    foreach (arr[k]) begin
      if (!arr[k].null_good || arr[k].st != A_PENDING)
        fec_log::fail($sformatf("decoder: %s not delivered at the end", adesc(k)));
      if (arr[k].t_row[0] > busy_until + 1)
        fec_log::fail($sformatf(
                      "decoder: null idle %s arrived in the pass mode, not passed", adesc(k)));
      if (arr[k].t_row[g.rows-1] + g.max_lat > busy_until)
        busy_until = arr[k].t_row[g.rows-1] + g.max_lat;
      n_removed++;
    end
    arr.delete();
    if (n_good + n_corr + n_uncorr + n_removed + n_lost != n_arrived)
      fec_log::fail($sformatf(
                    {
                      "decoder: %0d flits arrived, %0d good, %0d corrected, %0d uncorrectable,",
                      " %0d removed, %0d lost"
                    },
                    n_arrived,
                    n_good,
                    n_corr,
                    n_uncorr,
                    n_removed,
                    n_lost
                    ));
  endfunction

endclass
