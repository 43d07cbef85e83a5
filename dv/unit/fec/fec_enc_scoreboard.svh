// fec_enc_scoreboard: the encoder's monitor and scoreboard. On the input side it takes each
// flit whose first row the encoder takes and predicts its line form with the reference encoder,
// with the bytes of a pending injection XORed in (Forward error correction, "Encoder"); on the
// output side it collects the rows gys_mlane takes and compares each flit with the prediction,
// in order. Handshake rules: an offered row stays offered with its data and flags until taken;
// once a flit's first row is offered its rows are offered back to back; flags by row number.
// Injection (FEC page, Encoder): o_inj_done exactly in the cycle gys_mlane takes the injected
// flit's last row (o_tx_valid and i_tx_ready on it), and in no other cycle; o_inj_pend high from
// the cycle after an accepted request up to that cycle, included, and low otherwise; a request
// in any of those cycles is ignored.
class fec_enc_scoreboard;

  geom_t g;
  flit_t exp_q[$];
  longint unsigned exp_t[$];  // cycle the flit's first row was taken
  bit exp_inj[$];
  // input side
  int unsigned in_row = 0;
  flit_t in_flit;
  longint unsigned in_first_t;
  // output side
  int unsigned out_row = 0;
  flit_t out_flit;
  bit prev_offer = 1'b0;  // a row was offered and not taken at the last edge
  row_t prev_row;
  bit prev_first;
  bit prev_last;
  // injection model
  bit inj_pend = 1'b0;  // accepted request, target flit not started
  bit inj_armed = 1'b0;  // the target flit is being taken
  longint unsigned inj_req_t;
  longint unsigned inj_last_t = NEVER;  // cycle the encoder took the target's last row
  longint unsigned inj_out_t = NEVER;  // cycle gys_mlane took it (only within the sample)
  bit [2:0] inj_lane;
  bit [7:0] inj_pos;
  bit [4:0] inj_count;
  bit [7:0] inj_val;
  int unsigned inj_lanes;
  // counts
  longint unsigned n_in = 0;
  longint unsigned n_out = 0;
  longint unsigned n_lost = 0;
  longint unsigned n_inj_req = 0;
  longint unsigned n_inj_done = 0;
  longint unsigned n_inj_exp = 0;
  bit loop = 1'b0;  // keep the line-form flits for the decoder
  flit_t out_q[$];
  longint unsigned first_q[$];  // cycles at which first rows were taken
  bit first_open = 1'b0;  // this flit's first row was offered already
  longint unsigned first_lat_max = 0;
  longint unsigned first_lat_min = NEVER;

  function new(geom_t g_i);
    g = g_i;
  endfunction

  // Reset: the flits in flight are forgotten (counted as lost).
  function void flush();
    n_lost += exp_q.size();
    exp_q.delete();
    exp_t.delete();
    exp_inj.delete();
    in_row = 0;
    out_row = 0;
    prev_offer = 1'b0;
    first_q.delete();
    out_q.delete();
    first_open = 1'b0;
    inj_pend   = 1'b0;
    inj_armed  = 1'b0;
    inj_last_t = NEVER;
    inj_out_t  = NEVER;
  endfunction

  // The injection of the specification applied to a line-form flit.
  function flit_t inject(flit_t line);
    int unsigned n;
    for (int unsigned m = inj_pos; m < inj_pos + inj_count; m++) begin
      if (m >= lane_bytes(inj_lanes)) break;
      n = lane_byte(inj_lane, m, inj_lanes);
      line = set_byte(line, n, get_byte(line, n) ^ inj_val);
    end
    return line;
  endfunction

  function void sample (fec_in_t c, fec_out_t o, longint unsigned t);
    flit_t line;
    bit    busy;
    if (!c.rst_n || !c.mode) return;
    // injection request: taken when none is pending, that is, from the cycle after the last
    // injection's o_inj_done on
    busy = inj_pend || inj_armed || (inj_last_t != NEVER);
    if (c.inj_req && !busy) begin
      inj_pend  = 1'b1;
      inj_req_t = t;
      inj_lane  = c.inj_lane;
      inj_pos   = c.inj_pos;
      inj_count = c.inj_count;
      inj_val   = c.inj_val;
      inj_lanes = 1 << c.tx_width;
      n_inj_req++;
    end
    // o_inj_pend: high from the cycle after the request; up to the o_inj_done cycle (below)
    busy = inj_pend || inj_armed || (inj_last_t != NEVER);
    if (o.inj_pend != (busy && t > inj_req_t))
      fec_log::fail($sformatf(
                    "encoder: o_inj_pend %0d at cycle %0d, request taken at %0d, pending %0d",
                    o.inj_pend,
                    t,
                    inj_req_t,
                    busy
                    ));
    // input side: a row taken
    if (c.tx_valid && o.tx_ready) begin
      if (c.tx_first != (in_row == 0) || c.tx_last != (in_row == g.rows - 1))
        fec_log::fail("bench: input flags out of step");
      if (in_row == 0) begin
        in_first_t = t;
        first_q.push_back(t);
        if (inj_pend && t > inj_req_t) begin
          inj_pend  = 1'b0;
          inj_armed = 1'b1;
        end
      end
      in_flit = put_row(in_flit, in_row, g.row_w, c.tx_row);
      if (in_row == g.rows - 1) begin
        if (!framer_ok(in_flit)) fec_log::fail("bench: framer flit with bytes 236 to 251 set");
        line = encode(in_flit);
        if (inj_armed) begin
          line = inject(line);
          inj_armed = 1'b0;
          inj_last_t = t;
          n_inj_exp++;
        end
        exp_q.push_back(line);
        exp_t.push_back(in_first_t);
        exp_inj.push_back(inj_last_t == t);
        n_in++;
        in_row = 0;
      end else begin
        in_row++;
      end
    end
    // output side: hold rules, back-to-back rows, flags, data
    if (prev_offer && (!o.tx_valid || o.tx_row != prev_row ||
                       o.tx_first != prev_first || o.tx_last != prev_last))
      fec_log::fail("encoder: offered row withdrawn or changed before i_tx_ready");
    if (out_row != 0 && !o.tx_valid)
      fec_log::fail($sformatf("encoder: bubble inside a flit before row %0d", out_row));
    if (o.tx_valid) begin
      if (o.tx_first != (out_row == 0) || o.tx_last != (out_row == g.rows - 1))
        fec_log::fail(
            $sformatf(
            "encoder: o_tx_first %0d o_tx_last %0d on row %0d", o.tx_first, o.tx_last, out_row));
      if (out_row == 0 && !first_open) begin
        if (first_q.size() == 0) fec_log::fail("encoder: row offered with no flit taken");
        first_offered(t - first_q.pop_front());
        first_open = 1'b1;
      end
    end
    prev_offer = o.tx_valid && !c.tx_ready;
    prev_row   = o.tx_row;
    prev_first = o.tx_first;
    prev_last  = o.tx_last;
    if (o.tx_valid && c.tx_ready) begin
      out_flit   = put_row(out_flit, out_row, g.row_w, o.tx_row);
      first_open = 1'b0;
      if (out_row == g.rows - 1) begin
        check_flit(out_flit, t);
        out_row = 0;
      end else begin
        out_row++;
      end
    end
    // o_inj_done: exactly in the cycle gys_mlane takes the injected flit's last row (check_flit
    // above marks that cycle in inj_out_t), on the output side; not when the encoder takes it.
    if (o.inj_done) n_inj_done++;
    if (o.inj_done != (inj_out_t == t))
      fec_log::fail($sformatf(
                    "encoder: o_inj_done %0d at cycle %0d, injected last row taken in at %0d, %0s",
                    o.inj_done,
                    t,
                    inj_last_t,
                    (inj_out_t == t) ? "out in this cycle" : "not out in this cycle"
                    ));
    if (inj_out_t == t) begin
      inj_last_t = NEVER;
      inj_out_t  = NEVER;
    end
  endfunction

  function void check_flit(flit_t got, longint unsigned t);
    flit_t exp;
    int    d;
    if (exp_q.size() == 0) fec_log::fail("encoder: flit out with none expected");
    exp = exp_q.pop_front();
    void'(exp_t.pop_front());
    if (exp_inj.pop_front()) begin
      if (inj_last_t == NEVER) fec_log::fail("bench: injected flit out with no injection open");
      inj_out_t = t;
    end
    d = first_diff(got, exp);
    if (d >= 0)
      fec_log::fail($sformatf(
                    "encoder: flit %0d line form differs at byte %0d: got %02x expected %02x",
                    n_out,
                    d,
                    get_byte(
                        got, d
                    ),
                    get_byte(
                        exp, d
                    )
                    ));
    if (loop) out_q.push_back(got);
    n_out++;
  endfunction

  // Latency of a flit's first row: from the cycle its first row was taken to the cycle the
  // first row is first offered.
  function void first_offered(longint unsigned l);
    if (l > first_lat_max) first_lat_max = l;
    if (l < first_lat_min) first_lat_min = l;
  endfunction

  function void check_end();
    if (exp_q.size() != 0 || in_row != 0 || out_row != 0)
      fec_log::fail($sformatf(
                    "encoder: %0d flits not out, rows in %0d out %0d", exp_q.size(), in_row, out_row
                    ));
    if (n_in != n_out + n_lost)
      fec_log::fail($sformatf(
                    "encoder: %0d flits in, %0d out, %0d lost in resets", n_in, n_out, n_lost));
    if (n_inj_done != n_inj_exp || inj_pend || inj_armed)
      fec_log::fail($sformatf(
                    "encoder: %0d injections done, %0d expected, pending %0d",
                    n_inj_done,
                    n_inj_exp,
                    inj_pend | inj_armed
                    ));
  endfunction

endclass
