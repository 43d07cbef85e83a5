// link_fec_dec: stand-in for the receive half of gys_fec on one direction, between the channel
// and the far gys_rx_check, written from the FEC page ("Decoder results", "Stream and
// verdicts", "FEC mode in the block"). It does not decode: the channel carries the framer form,
// and each flit gets a decoder result by rule or at random (good, corrected, uncorrectable).
// The stream follows the page's rules:
// * pass mode: each row leaves one lane cycle after it arrives; a good flit gets the verdict
//   good; a flit that is not good gets the verdict drop (its copy carries the received bytes,
//   either as sent, as when only parity bytes were wrong, or with a bit flipped), and the
//   decoder enters the held mode from the next row on;
// * held mode: flits leave from a buffer in arrival order, each only once its result is known
//   (good: 2 cycles after its last row arrived; corrected or uncorrectable: its first row 14
//   cycles after), back to back, each with its final verdict; the flit that caused the change
//   first, as its second copy; an error-free null idle flit is removed (no rows, no verdict);
//   the pass mode returns at the first row of a flit that arrives with nothing left to send;
// * every copy's verdict comes one lane cycle after its last row, also when the lanes go down
//   right after it; lanes down discards everything not yet sent, a reset of the receiving end
//   everything; a flit cut short gets no verdict. The row at the output when the lanes go
//   down still leaves in that cycle (the decoder's output register): if it is a copy's last
//   row, that copy gets its verdict in the next cycle, but the receive check, seeing the row
//   with the lanes down, does not take it (no delivery to the model).
// Delivered copies go to the bench as the channel's deliveries would: good and corrected
// copies as they are, uncorrectable ones with their CRC field inverted (gys_rx_check treats them
// as CRC failures), drop copies not at all. With the mode off the rows pass unchanged with no
// delay; with noise set the verdict inputs then carry random values, which must be ignored.
typedef struct packed {
  bit fec_mode;
  bit vrd_valid;
  bit vrd_drop;
  bit vrd_uncorr;
} fec_in_t;

class link_fec_dec;

  typedef enum int {
    V_GOOD,
    V_CORR,
    V_UNC,
    V_DROP
  } vrd_e;

  typedef struct {
    flit_t           f;      // data of the copy
    vrd_e            v;
    longint unsigned ready;  // first lane cycle its first row may leave
  } qf_t;

  typedef struct {
    fkind_e      kind;
    int unsigned seq;
    int unsigned occ;
    int unsigned count;
    bit          done;
    bit          unc;       // uncorrectable (else corrected)
    bit          bad_copy;  // the drop or uncorrectable copy has a wrong bit
  } rule_t;

  localparam int unsigned HELD_GOOD_LAT = 2;
  localparam int unsigned HELD_CORR_LAT = 14;

  geom_t g;
  string name;
  flit_t null_f;

  // Knobs
  bit en = 1'b0;  // FEC mode of the receiving gys_rx_check
  bit noise = 1'b0;  // mode off: random verdict inputs
  int unsigned p_bad = 0;  // per mille of flits that are not good
  int unsigned p_unc = 0;  // per mille of those that are uncorrectable
  int unsigned p_bad_copy = 500;  // per mille of drop and uncorrectable copies with a wrong bit
  int unsigned p_corr = 0;  // per mille of good flits in the held mode reported corrected
  rule_t rules[$];

  // Outputs for the next lane cycle
  bit out_valid = 1'b0;
  row_t out_data = '0;
  bit out_first = 1'b0;
  fec_in_t vrd = '0;
  link_channel::fev_t dlvr_q[$];

  // State
  bit held = 1'b0;
  bit in_act = 1'b0;  // a flit arriving
  bit in_held = 1'b0;  // it arrives in the held mode
  int unsigned in_row = 0;
  flit_t in_f;
  bit in_bad;  // not good
  bit in_unc;
  bit in_bad_copy;
  int unsigned bad_row;
  int unsigned bad_bit;
  bit p_v = 1'b0;  // pass-mode row register
  row_t p_data;
  bit p_first;
  bit p_last;
  bit p_drop;
  int unsigned p_row;
  flit_t p_flit;  // the pass copy as sent, row by row
  qf_t q[$];
  bit o_act = 1'b0;  // a buffered copy leaving
  int unsigned o_row = 0;
  qf_t o_cur;
  bit vn_v = 1'b0;  // verdict due in the next lane cycle
  vrd_e vn;

  // Counts (not cleared per phase)
  int unsigned n_copies = 0;
  int unsigned n_good = 0;
  int unsigned n_corr = 0;
  int unsigned n_unc = 0;
  int unsigned n_unc_crc_ok = 0;  // uncorrectable copies whose data was as sent
  int unsigned n_drop = 0;
  int unsigned n_drop_crc_ok = 0;  // drop copies whose data was as sent
  int unsigned n_held = 0;  // flits queued in the held mode
  int unsigned n_removed = 0;  // null idle flits removed in the held mode
  int unsigned n_rule_hits = 0;
  int unsigned n_last_down = 0;  // copies whose last row left with the lanes down

  function new(geom_t g_i, string name_i);
    g = g_i;
    name = name_i;
    null_f = link_crc::null_flit();
  endfunction

  function void add_rule(fkind_e kind, int unsigned seq, int unsigned occ, bit unc, bit bad_copy);
    rule_t r;
    r.kind = kind;
    r.seq = seq;
    r.occ = occ;
    r.count = 0;
    r.done = 1'b0;
    r.unc = unc;
    r.bad_copy = bad_copy;
    rules.push_back(r);
  endfunction

  function bit rules_done();
    foreach (rules[i]) if (!rules[i].done) return 1'b0;
    return 1'b1;
  endfunction

  // Everything not yet sent is discarded; the decoder returns to the pass mode.
  function void flush();
    in_act = 1'b0;
    p_v = 1'b0;
    q.delete();
    o_act = 1'b0;
    held  = 1'b0;
  endfunction

  // Result of the flit whose first row (header) arrives now.
  function void decide(row_t row0);
    flit_t  h;
    fkind_e k;
    h = '0;
    h[MAX_ROW_W-1:0] = row0;
    k = link_channel::classify(h);
    in_bad = 1'b0;
    in_unc = 1'b0;
    in_bad_copy = 1'b0;
    foreach (rules[i]) begin
      if (!rules[i].done && rules[i].kind == k && (k != FK_DATA || rules[i].seq == f_seq(h))) begin
        rules[i].count++;
        if (rules[i].count == rules[i].occ) begin
          rules[i].done = 1'b1;
          in_bad = 1'b1;
          in_unc = rules[i].unc;
          in_bad_copy = rules[i].bad_copy;
          n_rule_hits++;
        end
      end
    end
    if (!in_bad && link_log::chance(p_bad)) begin
      in_bad = 1'b1;
      in_unc = link_log::chance(p_unc);
      in_bad_copy = link_log::chance(p_bad_copy);
    end
    bad_row = link_log::rnd(g.rows);
    bad_bit = link_log::rnd(g.row_w);
    if (link_log::verbose > 1 && in_bad)
      link_log::note($sformatf(
                     "%s FEC: %s seq %0d not good (unc %0d, wrong bit %0d, held %0d)",
                     name,
                     kind_name(
                         k
                     ),
                     f_seq(
                         h
                     ),
                     in_unc,
                     in_bad_copy,
                     held
                     ));
  endfunction

  function flit_t flip(flit_t f);
    flit_t x;
    x = f;
    x[bad_row*g.row_w+bad_bit] = ~x[bad_row*g.row_w+bad_bit];
    return x;
  endfunction

  // A row reaches the decoder in lane cycle c.
  function void accept(row_t data, bit first, longint unsigned c);
    if (first) begin
      // A first row inside an open flit abandons it (no verdict, its rows not sent).
      if (held && q.size() == 0 && !o_act) held = 1'b0;
      in_act = 1'b1;
      in_held = held;
      in_row = 0;
      in_f = '0;
      decide(data);
    end else if (!in_act) begin
      return;
    end
    in_f |= flit_t'(data) << (in_row * g.row_w);
    if (!in_held) begin
      p_v = 1'b1;
      p_data = data;
      if (in_bad && in_bad_copy && in_row == bad_row) p_data[bad_bit] = ~p_data[bad_bit];
      p_first = first;
      p_row   = in_row;
      p_last  = (in_row == g.rows - 1);
      p_drop  = in_bad;
    end
    in_row++;
    if (in_row < g.rows) return;
    in_act = 1'b0;
    if (!in_held) begin
      if (in_bad) begin
        qf_t x;
        // Not good: this copy is dropped; the final one follows from the held mode.
        x.f = in_f;
        x.v = in_unc ? V_UNC : V_CORR;
        if (in_unc && in_bad_copy) x.f = flip(in_f);
        x.ready = c + HELD_CORR_LAT;
        q.push_back(x);
        held = 1'b1;
      end
      return;
    end
    if (!in_bad && in_f == null_f) begin
      n_removed++;
      return;
    end
    begin
      qf_t x;
      x.f = in_f;
      if (in_bad) x.v = in_unc ? V_UNC : V_CORR;
      else x.v = link_log::chance(p_corr) ? V_CORR : V_GOOD;
      if (in_bad && in_unc && in_bad_copy) x.f = flip(in_f);
      x.ready = c + (in_bad ? HELD_CORR_LAT : HELD_GOOD_LAT);
      q.push_back(x);
      n_held++;
    end
  endfunction

  // A copy's last row leaves for lane cycle c: its verdict follows in c+1. With the lanes down
  // in c the receiving end drops the row: the copy is not delivered.
  function void copy_end(flit_t f, vrd_e v, longint unsigned c, bit lanes_up);
    link_channel::fev_t e;
    vn_v = 1'b1;
    vn   = v;
    n_copies++;
    if (!lanes_up) begin
      n_last_down++;
      return;
    end
    case (v)
      V_GOOD: n_good++;
      V_CORR: n_corr++;
      V_UNC: begin
        n_unc++;
        if (link_crc::good(f)) n_unc_crc_ok++;
      end
      default: begin
        n_drop++;
        if (link_crc::good(f)) n_drop_crc_ok++;
      end
    endcase
    if (v == V_DROP) return;
    e.f = f;
    // An uncorrectable copy is a CRC failure whatever its data.
    if (v == V_UNC && link_crc::good(f)) e.f[2016] = ~e.f[2016];
    e.t = c;
    e.kind = link_channel::classify(f);
    dlvr_q.push_back(e);
  endfunction

  // One lane cycle t: ch holds the channel's row for cycle t+1; lanes_up and dst_reset are the
  // receiving end's lanes and link reset in cycle t+1. Sets the outputs for cycle t+1.
  function void tick(longint unsigned t, link_channel ch, bit lanes_up, bit dst_reset);
    longint unsigned c;
    c = t + 1;
    if (!en) begin
      flush();
      vn_v = 1'b0;
      out_valid = ch.out_valid;
      out_data = ch.out_data;
      out_first = ch.out_first;
      vrd = '0;
      if (noise) begin
        vrd.vrd_valid  = link_log::chance(500);
        vrd.vrd_drop   = link_log::chance(500);
        vrd.vrd_uncorr = link_log::chance(500);
      end
      return;
    end
    // The channel's deliveries are replaced by this unit's.
    ch.dlvr_q.delete();
    vrd = '0;
    vrd.fec_mode = 1'b1;
    if (vn_v && !dst_reset) begin
      vrd.vrd_valid  = 1'b1;
      vrd.vrd_drop   = (vn == V_DROP);
      vrd.vrd_uncorr = (vn == V_UNC);
    end
    vn_v = 1'b0;
    out_valid = 1'b0;
    out_first = 1'b0;
    if (dst_reset) begin
      flush();
      return;
    end
    // Rows out: the pass-mode register first (the held mode starts after its flit), else the
    // buffered copy at its head once it is known.
    if (p_v) begin
      out_valid = 1'b1;
      out_data  = p_data;
      out_first = p_first;
      if (p_first) p_flit = '0;
      p_flit |= flit_t'(p_data) << (p_row * g.row_w);
      if (p_last) copy_end(p_flit, p_drop ? V_DROP : V_GOOD, c, lanes_up);
    end else begin
      if (!o_act && q.size() > 0 && q[0].ready <= c) begin
        o_cur = q.pop_front();
        o_act = 1'b1;
        o_row = 0;
      end
      if (o_act) begin
        out_valid = 1'b1;
        out_data  = f_row(o_cur.f, o_row, g.row_w);
        out_first = (o_row == 0);
        o_row++;
        if (o_row == g.rows) begin
          o_act = 1'b0;
          copy_end(o_cur.f, o_cur.v, c, lanes_up);
        end
      end
    end
    p_v = 1'b0;
    if (!lanes_up) begin
      flush();
      return;
    end
    if (ch.out_valid) accept(ch.out_data, ch.out_first, c);
  endfunction

endclass
