// link_ct_mon: the slot stream of one receiving gys_rx_check in cut-through (cut-through page,
// slot stream in cut-through), checked against the rows that reached it and the reference
// model's decisions. Only a data flit (TYPE of the received row 0 not zero) whose received
// SEQ is E of the receiver model when its row 0 arrives (every earlier flit decided) streams;
// any other flit (control flits, duplicates, gaps, every flit of an error episode but E) is
// discarded whatever its CRC and gives no entry, and the model must not accept it. Per
// streaming flit: entry e (0 to
// ROWS_PER_FLIT-2) when it holds a valid slot of that TYPE, tentative, in the cycle two lane
// cycles after the one its row e+1 arrived in, tags from the received header and data from the
// received rows; then exactly one verdict entry (tentative and verdict), three lane cycles after
// the last row, good exactly when the model accepted the flit, with the entry's own slots when
// good; flit_tgl the same on a flit's entries and alternating from flit to flit (the flits
// that stream). A flit cut short after it sent an entry (a first row inside it, or the lanes
// going down) gets a verdict entry with good 0 and no valid slot before any entry of the next
// flit (within CUT_BOUND lane cycles); one cut before its first entry gets none. The entries
// a good verdict commits go to the direction's scoreboard as store-and-forward entries, which
// compares them with the slots the model accepted (every accepted flit's slots, exactly once,
// in order). Rows and entries are those of the same lane cycle (the bench's sample point).
class link_ct_mon;

  typedef struct {
    flit_t                   f;
    longint unsigned         row_t[16];
    int unsigned             nrows;
    bit                      complete;
    bit                      cut;
    longint unsigned         cut_t;
    int unsigned             ty;          // TYPE of the received header
    bit                      stream;      // a data flit whose SEQ is E at its row 0
    int unsigned             seq;
    int unsigned             e_exp;       // E of the model at its row 0
    bit                      hdr_ok;      // every used slot code names a VC below NUM_VCS
    bit                      dlvr_known;
    bit                      good;        // model: accepted in order with its slots
    int unsigned             next_ent;    // next tentative entry still to come
    int unsigned             n_sent;
    bit                      tgl;
    bit [MAX_SPR-1:0][5:0]   c_tag[$];    // entries received, for the commit
    bit [MAX_SPR-1:0][127:0] c_data[$];
  } rflit_t;

  typedef struct {
    longint unsigned t;     // last row at the receiver
    bit              good;
  } dv_t;

  geom_t g;
  string name;
  link_scoreboard sb;
  int unsigned cut_bound;
  rflit_t q[$];  // flits whose entries are not all in yet, oldest first
  dv_t dv[$];  // the model's decisions of complete flits, in order
  bit have_tgl;
  bit last_tgl;
  // Counts
  int unsigned n_data, n_ctrl, n_cut, n_cut_verdict, n_tent, n_good, n_bad, n_odd_hdr;
  int unsigned n_silent;  // data flits that stream nothing (SEQ not E)
  int unsigned n_commit_ent;

  function new(geom_t g_i, string name_i, link_scoreboard sb_i);
    g = g_i;
    name = name_i;
    sb = sb_i;
    cut_bound = 8 + 2 * g.rows;
    reset();
    clear_counts();
  endfunction

  function void clear_counts();
    n_data = 0;
    n_ctrl = 0;
    n_cut = 0;
    n_cut_verdict = 0;
    n_tent = 0;
    n_good = 0;
    n_bad = 0;
    n_odd_hdr = 0;
    n_commit_ent = 0;
    n_silent = 0;
  endfunction

  // Link reset of the receiving end: nothing open, flit_tgl starts afresh.
  function void reset();
    q.delete();
    dv.delete();
    have_tgl = 1'b0;
  endfunction

  // No data flit waits for an entry (control flits keep arriving on an idle link).
  function bit idle();
    foreach (q[i]) if (q[i].ty != 0) return 1'b0;
    return 1'b1;
  endfunction

  // The model decided a complete flit whose last row reaches the receiver in cycle t.
  function void decided(longint unsigned t, bit good);
    dv_t d;
    d.t = t;
    d.good = good;
    dv.push_back(d);
  endfunction

  function bit ent_has_slot(int unsigned ty, int unsigned e);
    return g.spr * e < ty;
  endfunction

  // The row at the receiver's input in cycle t (and its lanes); l is the receiver model's L,
  // which every flit complete before this row has already moved.
  function void row(longint unsigned t, bit valid, row_t data, bit first, bit lanes_up,
                    int unsigned l);
    int unsigned n;
    n = q.size();
    if (n != 0 && !q[n-1].complete && !q[n-1].cut && (!lanes_up || (valid && first))) begin
      q[n-1].cut   = 1'b1;
      q[n-1].cut_t = t;
      n_cut++;
    end
    if (!valid || !lanes_up) return;
    if (first) begin
      rflit_t x;
      x.f = '0;
      x.f[MAX_ROW_W-1:0] = data;
      x.row_t[0] = t;
      x.nrows = 1;
      x.complete = (g.rows == 1);
      x.cut = 1'b0;
      x.cut_t = 0;
      x.ty = f_type(x.f);
      x.seq = f_seq(x.f);
      x.e_exp = seq_add(l, 1);
      x.stream = (x.ty != 0) && (x.seq == x.e_exp);
      if (x.ty != 0 && !x.stream) n_silent++;
      x.hdr_ok = 1'b1;
      for (int unsigned k = 0; k < x.ty && k < 15; k++)
      if (int'(f_slot_code(x.f, k) & 4'h7) >= int'(g.num_vcs)) x.hdr_ok = 1'b0;
      x.dlvr_known = 1'b0;
      x.good = 1'b0;
      x.next_ent = 0;
      x.n_sent = 0;
      x.tgl = 1'b0;
      if (x.ty != 0) n_data++;
      else n_ctrl++;
      q.push_back(x);
      return;
    end
    if (n == 0 || q[n-1].complete || q[n-1].cut) return;  // a stray row, dropped
    q[n-1].f |= flit_t'(data) << (q[n-1].nrows * g.row_w);
    q[n-1].row_t[q[n-1].nrows] = t;
    q[n-1].nrows++;
    if (q[n-1].nrows == g.rows) begin
      q[n-1].complete = 1'b1;
      while (dv.size() != 0 && dv[0].t < t) void'(dv.pop_front());
      if (dv.size() == 0 || dv[0].t != t)
        link_log::fail($sformatf("%s: complete flit at cycle %0d without a model decision", name, t
                       ));
      else begin
        q[n-1].dlvr_known = 1'b1;
        q[n-1].good = dv[0].good;
        void'(dv.pop_front());
        if (q[n-1].good && !q[n-1].stream)
          link_log::fail($sformatf(
                         "%s: model accepted SEQ %0d, E was %0d at its row 0 (cycle %0d)",
                         name,
                         q[n-1].seq,
                         q[n-1].e_exp,
                         q[n-1].row_t[0]
                         ));
      end
    end
  endfunction

  // Next tentative entry of flit x still to come (-1: none).
  function int next_tent(rflit_t x);
    for (int unsigned e = x.next_ent; e + 1 < g.rows; e++)
    if (ent_has_slot(x.ty, e)) return int'(e);
    return -1;
  endfunction

  // What the front flit expects next: 1 a tentative entry (index e, cycle et), 2 its verdict
  // entry (cycle et; cut: by et), 0 nothing yet, 3 nothing any more (the flit is done).
  function int unsigned expect_next(rflit_t x, output int e, output longint unsigned et);
    e  = next_tent(x);
    et = 0;
    if (x.ty == 0 || !x.stream) return x.complete || x.cut ? 3 : 0;
    if (e >= 0 && x.nrows > e + 1) begin
      et = x.row_t[e+1] + 2;
      return 1;
    end
    if (x.complete) begin
      et = x.row_t[g.rows-1] + 3;
      return 2;
    end
    if (x.cut) begin
      et = x.cut_t + cut_bound;
      return x.n_sent > 0 ? 2 : 3;
    end
    return 0;
  endfunction

  // Drops finished flits that send nothing (control flits, flits cut before their first entry).
  function void skip_done();
    int e;
    longint unsigned et;
    while (q.size() != 0 && expect_next(q[0], e, et) == 3) void'(q.pop_front());
  endfunction

  function bit [MAX_SPR-1:0][5:0] exp_tag(rflit_t x, int unsigned e);
    bit [MAX_SPR-1:0][5:0] t;
    t = '0;
    for (int unsigned p = 0; p < g.spr; p++) begin
      int unsigned k;
      bit [3:0] code;
      k = e * g.spr + p;
      if (k < x.ty && k < 15) begin
        code = f_slot_code(x.f, k);
        t[p] = {1'b1, code[3], f_poison(x.f) && (k == x.ty - 1), code[2:0]};
      end
    end
    return t;
  endfunction

  function void check_slots(rflit_t x, int unsigned e, bit [MAX_SPR-1:0][5:0] tag,
                            bit [MAX_SPR-1:0][127:0] data, longint unsigned t);
    bit [MAX_SPR-1:0][5:0] et;
    if (!x.hdr_ok) begin
      n_odd_hdr++;
      return;
    end
    et = exp_tag(x, e);
    for (int unsigned p = 0; p < g.spr; p++) begin
      if (tag[p] != et[p])
        link_log::fail($sformatf(
                       "%s: entry %0d position %0d tag %h, the received header gives %h (%0d)",
                       name,
                       e,
                       p,
                       tag[p],
                       et[p],
                       t
                       ));
      else if (et[p][5] && data[p] != f_slot(x.f, e * g.spr + p))
        link_log::fail($sformatf(
                       "%s: entry %0d position %0d data %h, the received rows give %h (cycle %0d)",
                       name,
                       e,
                       p,
                       data[p],
                       f_slot(
                           x.f, e * g.spr + p
                       ),
                       t
                       ));
    end
  endfunction

  // flit_tgl of the front flit's first entry alternates; later entries keep it.
  function void check_tgl(bit tgl, longint unsigned t);
    if (q[0].n_sent == 0 && q[0].c_tag.size() == 0) begin
      if (have_tgl && tgl == last_tgl)
        link_log::fail($sformatf("%s: flit_tgl %0d as on the flit before (cycle %0d)", name, tgl, t
                       ));
      q[0].tgl = tgl;
      have_tgl = 1'b1;
      last_tgl = tgl;
    end else if (tgl != q[0].tgl) begin
      link_log::fail($sformatf("%s: flit_tgl changed inside a flit (cycle %0d)", name, t));
    end
  endfunction

  // An entry at the output in cycle t (ctl: tentative, verdict, good, flit_tgl).
  function void entry(longint unsigned t, bit [MAX_SPR-1:0][5:0] tag, bit [MAX_SPR-1:0][127:0] data,
                      bit [3:0] ctl);
    int              e;
    longint unsigned et;
    int unsigned     k;
    bit tent, vrd, good, tgl;
    {tent, vrd, good, tgl} = ctl;
    // A discarded data flit at the front (incomplete, or complete in this cycle: tick() drops it
    // after): no later flit has a row yet, so the entry can only be one of its own.
    if (q.size() != 0 && q[0].ty != 0 && !q[0].stream) begin
      link_log::fail($sformatf(
                     "%s: entry at cycle %0d of a flit to be discarded (SEQ %0d, E %0d, cycle %0d)",
                     name,
                     t,
                     q[0].seq,
                     q[0].e_exp,
                     q[0].row_t[0]
                     ));
      return;
    end
    skip_done();
    if (!tent) begin
      link_log::fail($sformatf("%s: entry not tentative in cut-through (cycle %0d)", name, t));
      return;
    end
    if (q.size() == 0) begin
      link_log::fail($sformatf("%s: entry with no data flit received (cycle %0d)", name, t));
      return;
    end
    k = expect_next(q[0], e, et);
    if (k == 0) begin
      link_log::fail($sformatf(
                     "%s: entry at cycle %0d, flit from cycle %0d has %0d rows in, none due",
                     name,
                     t,
                     q[0].row_t[0],
                     q[0].nrows
                     ));
      return;
    end
    if (k == 1) begin
      if (vrd)
        link_log::fail(
            $sformatf(
            "%s: verdict entry at cycle %0d, tentative entry %0d due at %0d", name, t, e, et));
      else if (t != et)
        link_log::fail($sformatf(
                       "%s: entry %0d at cycle %0d, due at %0d (row %0d at %0d)",
                       name,
                       e,
                       t,
                       et,
                       e + 1,
                       q[0].row_t[e+1]
                       ));
      check_tgl(tgl, t);
      check_slots(q[0], e, tag, data, t);
      q[0].c_tag.push_back(tag);
      q[0].c_data.push_back(data);
      q[0].next_ent = e + 1;
      q[0].n_sent++;
      n_tent++;
      return;
    end
    // The verdict entry
    if (!vrd) begin
      link_log::fail($sformatf(
                     "%s: tentative entry at cycle %0d, verdict due (cycle %0d)", name, t, et));
      return;
    end
    check_tgl(tgl, t);
    if (q[0].complete) begin
      if (t != et)
        link_log::fail($sformatf(
                       "%s: verdict entry at cycle %0d, due at %0d (last row at %0d)",
                       name,
                       t,
                       et,
                       q[0].row_t[g.rows-1]
                       ));
      if (!q[0].dlvr_known) link_log::fail($sformatf("%s: verdict of an undecided flit", name));
      else if (good != q[0].good)
        link_log::fail($sformatf(
                       "%s: verdict good %0d, the model %s the flit (last row at %0d)",
                       name,
                       good,
                       q[0].good ? "accepted" : "did not accept",
                       q[0].row_t[g.rows-1]
                       ));
      if (good) check_slots(q[0], g.rows - 1, tag, data, t);
    end else begin
      n_cut_verdict++;
      if (t > et)
        link_log::fail($sformatf(
                       "%s: verdict of a cut flit at cycle %0d, %0d lane cycles after the cut",
                       name,
                       t,
                       t - q[0].cut_t
                       ));
      if (good) link_log::fail($sformatf("%s: good verdict of a cut flit (cycle %0d)", name, t));
      for (int unsigned p = 0; p < g.spr; p++)
      if (tag[p][5])
        link_log::fail($sformatf("%s: verdict entry of a cut flit with a valid slot", name));
    end
    if (good) begin
      // Committed: the flit's entries with a valid slot, as store-and-forward sends them.
      q[0].c_tag.push_back(tag);
      q[0].c_data.push_back(data);
      foreach (q[0].c_tag[i]) begin
        bit any;
        any = 1'b0;
        for (int unsigned p = 0; p < g.spr; p++) any |= q[0].c_tag[i][p][5];
        if (!any) continue;
        sb.check_entry(q[0].c_tag[i], q[0].c_data[i], 1'b1, t);
        n_commit_ent++;
      end
      n_good++;
    end else begin
      n_bad++;
    end
    void'(q.pop_front());
  endfunction

  // Each cycle after the entries: an entry due and not seen.
  function void tick(longint unsigned t);
    int              e;
    longint unsigned et;
    int unsigned     k;
    string           what;
    skip_done();
    if (q.size() == 0) return;
    k = expect_next(q[0], e, et);
    if (!((k == 1 || k == 2) && t >= et)) return;
    what = (k == 1) ? $sformatf("entry %0d", e) : "verdict entry";
    if (q[0].cut) what = {what, " of a cut flit"};
    link_log::fail($sformatf(
                   "%s: %s due at cycle %0d not sent (flit from cycle %0d, %0d rows in)",
                   name,
                   what,
                   et,
                   q[0].row_t[0],
                   q[0].nrows
                   ));
  endfunction

endclass
