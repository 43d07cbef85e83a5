// fec_dec_monitor: the decoder's output side. Collects each copy of a flit (o_rx_first to
// o_rx_last, the cycle of every row) and the verdict one cycle after its last row, checks the
// verdict and event rules of the specification (Forward error correction, "Ports of gys_fec",
// "Events and counters") and hands each complete copy to the scoreboard.
class fec_dec_monitor;

  localparam int unsigned MAX_ROWS = 16;

  // One copy of a flit as it left the decoder.
  typedef struct {
    flit_t                   data;
    longint unsigned         t_row[MAX_ROWS];
    int unsigned             nrows;
    bit                      drop;
    bit                      corr;
    bit                      uncorr;
    bit [3:0]                nsym;
    bit [MAX_LANES-1:0][3:0] lane_sym;
  } copy_t;

  geom_t g;
  bit open = 1'b0;
  bit vrd_due = 1'b0;  // a copy's last row left at the last edge
  copy_t cur;
  copy_t done_q[$];  // complete copies for the scoreboard
  copy_t cut_q[$];  // copies abandoned by a first row inside them
  longint unsigned n_rows = 0;
  longint unsigned n_copies = 0;

  function new(geom_t g_i);
    g = g_i;
  endfunction

  function void flush();
    open = 1'b0;
    vrd_due = 1'b0;
  endfunction

  function void sample (fec_in_t c, fec_out_t o, longint unsigned t);
    int unsigned rx_lanes;
    bit [7:0] hist;
    rx_lanes = 1 << c.rx_width;
    // verdict fields and events
    if (!o.vrd_valid && (o.vrd_drop || o.vrd_corr || o.vrd_uncorr || o.vrd_nsym != 0 ||
                         o.vrd_lane_sym != '0))
      fec_log::fail("decoder: verdict fields not zero while o_vrd_valid is low");
    if (32'(o.vrd_drop) + 32'(o.vrd_corr) + 32'(o.vrd_uncorr) > 1)
      fec_log::fail("decoder: more than one of drop, corrected, uncorrectable");
    if (!o.vrd_corr && (o.vrd_nsym != 0 || o.vrd_lane_sym != '0))
      fec_log::fail("decoder: o_vrd_nsym or o_vrd_lane_sym set without o_vrd_corr");
    for (int unsigned l = rx_lanes; l < MAX_LANES; l++)
    if (o.vrd_lane_sym[l] != 0)
      fec_log::fail($sformatf("decoder: o_vrd_lane_sym of lane %0d beyond the width", l));
    hist = '0;
    if (o.vrd_valid && o.vrd_corr && o.vrd_nsym >= 1 && o.vrd_nsym <= 8) hist[o.vrd_nsym-1] = 1'b1;
    if (o.evt_corr != (o.vrd_valid && o.vrd_corr) ||
        o.evt_uncorr != (o.vrd_valid && o.vrd_uncorr) || o.evt_hist != hist ||
        o.evt_lane_sym != (o.vrd_valid && o.vrd_corr ? o.vrd_lane_sym : '0))
      fec_log::fail($sformatf(
                    "decoder: events corr %0d uncorr %0d hist %b lane_sym %h with %s",
                    o.evt_corr,
                    o.evt_uncorr,
                    o.evt_hist,
                    o.evt_lane_sym,
                    vrd_str(
                        o
                    )
                    ));
    if (vrd_due != o.vrd_valid)
      fec_log::fail($sformatf(
                    "decoder: o_vrd_valid %0d, a copy's last row %s at the last edge",
                    o.vrd_valid,
                    vrd_due ? "left" : "did not leave"
                    ));
    if (vrd_due) begin
      cur.drop = o.vrd_drop;
      cur.corr = o.vrd_corr;
      cur.uncorr = o.vrd_uncorr;
      cur.nsym = o.vrd_nsym;
      cur.lane_sym = o.vrd_lane_sym;
      done_q.push_back(cur);
      n_copies++;
      vrd_due = 1'b0;
    end
    // rows
    if (!o.rx_valid) return;
    n_rows++;
    if (o.rx_first) begin
      if (open) cut_q.push_back(cur);
      open = 1'b1;
      cur.nrows = 0;
      cur.data = '0;
    end
    if (!open) fec_log::fail("decoder: row out without a first row");
    if (cur.nrows >= g.rows) fec_log::fail("decoder: copy longer than a flit");
    if (o.rx_last != (cur.nrows == g.rows - 1))
      fec_log::fail($sformatf("decoder: o_rx_last %0d on row %0d", o.rx_last, cur.nrows));
    cur.data = put_row(cur.data, cur.nrows, g.row_w, o.rx_row);
    cur.t_row[cur.nrows] = t;
    cur.nrows++;
    if (o.rx_last) begin
      open = 1'b0;
      vrd_due = 1'b1;
    end
  endfunction

  static function string vrd_str(fec_out_t o);
    if (!o.vrd_valid) return "no verdict";
    if (o.vrd_drop) return "verdict drop";
    if (o.vrd_corr) return $sformatf("verdict corrected (%0d symbols)", o.vrd_nsym);
    if (o.vrd_uncorr) return "verdict uncorrectable";
    return "verdict good";
  endfunction

endclass
