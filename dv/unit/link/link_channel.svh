// link_channel: flit-level channel of one direction, standing in for the transmit gys_mlane,
// the lanes and the receive gys_mlane. It pulls rows from gys_replay with i_row_ready at the
// pace of the width (one row slot every PACE cycles, optionally one slot skipped at a flit
// boundary every AM_EVERY flits for an alignment marker) and sends a null idle flit itself
// when o_row_valid is low at a flit boundary, as the interfaces page gives for gys_mlane.
// Rows reach the far gys_rx_check DELAY lane cycles after they were taken. Faults: a bit flip
// (CRC error) in chosen or random flits, and a dropped flit (sent as a null idle flit instead)
// for chosen or random data flits and ACK, NACK and credit control flits; optionally every
// CK_INIT with SEEN = 1 fails its CRC (the SEEN bit inverted in the row that holds it).
class link_channel;

  typedef enum int {
    ST_BOUND,
    ST_REAL,
    ST_NULL,
    ST_PAD
  } st_e;

  typedef enum int {
    FATE_PASS,
    FATE_CORRUPT,
    FATE_DROP
  } fate_e;

  typedef struct {
    longint unsigned due;
    row_t            data;
    bit              first;
  } lrow_t;

  typedef struct {
    flit_t           f;
    longint unsigned t;     // first row taken (sent) or last row at the receiver
    fkind_e          kind;
  } fev_t;

  typedef struct {
    fate_e       action;
    fkind_e      kind;
    int unsigned seq;
    int unsigned occ;
    int unsigned count;
    bit          done;
  } rule_t;

  geom_t g;
  string name;

  // Knobs
  int unsigned delay = 20;
  int unsigned pace = 1;
  int unsigned am_every = 0;
  bit drop_all = 1'b0;
  int unsigned p_corrupt = 0;  // per mille per flit
  bit corrupt_null = 1'b0;
  int unsigned p_drop_data = 0;
  int unsigned p_drop_ctrl = 0;
  bit corrupt_seen1 = 1'b0;
  rule_t rules[$];

  // Source side
  bit lanes_up = 1'b0;
  bit src_reset = 1'b0;  // source end in link reset
  st_e st = ST_BOUND;
  int unsigned row_idx = 0;
  int unsigned pace_cnt = 0;
  bit cur_slot = 1'b0;
  bit drv_ready = 1'b0;
  int unsigned flits_since_am = 0;
  flit_t src_flit;
  longint unsigned src_t_first;
  fkind_e src_kind;
  fate_e fate;
  int unsigned bad_row;
  int unsigned bad_bit;
  flit_t null_f;
  lrow_t line[$];

  // Receiver side
  bit out_valid = 1'b0;
  row_t out_data = '0;
  bit out_first = 1'b0;
  bit dst_active = 1'b0;
  bit dst_squash = 1'b0;
  bit dst_reset = 1'b0;  // receiving end in link reset next cycle
  // Lanes up in the next cycle, when the receiver gets the row put out now: a row put out as
  // the lanes go down is not received (the flit is partial for the receiver).
  bit lanes_up_next = 1'b1;
  int unsigned dst_row = 0;
  flit_t dst_flit;

  // Events
  fev_t sent_q[$];
  fev_t dlvr_q[$];

  // Counts
  int unsigned n_sent = 0;
  int unsigned n_null_ins = 0;
  int unsigned n_corrupt = 0;
  int unsigned n_drop_data = 0;
  int unsigned n_drop_ctrl = 0;
  int unsigned n_dropped_all = 0;
  int unsigned n_seen1_corrupt = 0;  // CK_INIT flits with SEEN = 1 made CRC failures
  int unsigned n_cut = 0;  // flits cut by a reset or lanes down after their first row
  int unsigned n_cut_kind[8];  // the same by kind
  int unsigned n_first = 0;  // real flits whose first row was taken (not cleared per phase)

  function new(geom_t g_i, string name_i);
    g = g_i;
    name = name_i;
    null_f = link_crc::null_flit();
    foreach (n_cut_kind[k]) n_cut_kind[k] = 0;
  endfunction

  static function fkind_e classify(flit_t f);
    if (f_type(f) != 0) return FK_DATA;
    case (f_kind(
        f
    ))
      0: return FK_NULL;
      1: return FK_ACK;
      2: return FK_NACK;
      3: return FK_CREDIT;
      4: return FK_INIT;
      5: return FK_RESYNC;
      default: return FK_BAD;
    endcase
  endfunction

  function void add_rule(fate_e action, fkind_e kind, int unsigned seq, int unsigned occ);
    rule_t r;
    r.action = action;
    r.kind = kind;
    r.seq = seq;
    r.occ = occ;
    r.count = 0;
    r.done = 1'b0;
    rules.push_back(r);
  endfunction

  function bit rules_done();
    foreach (rules[i]) if (!rules[i].done) return 1'b0;
    return 1'b1;
  endfunction

  // Fault of the flit whose row 0 is being taken.
  function void decide(fkind_e kind, int unsigned seq);
    fate = FATE_PASS;
    foreach (rules[i]) begin
      if (!rules[i].done && (rules[i].kind == kind) && ((kind != FK_DATA) || (rules[i].seq == seq)))
      begin
        rules[i].count++;
        if (rules[i].count == rules[i].occ) begin
          rules[i].done = 1'b1;
          fate = rules[i].action;
        end
      end
    end
    if (fate == FATE_PASS) begin
      if (drop_all) begin
        fate = FATE_DROP;
        n_dropped_all++;
      end else if ((kind == FK_DATA) && link_log::chance(p_drop_data)) fate = FATE_DROP;
      else if (((kind == FK_ACK) || (kind == FK_NACK) || (kind == FK_CREDIT)) && link_log::chance(
              p_drop_ctrl
          ))
        fate = FATE_DROP;
      else if (((kind != FK_NULL) || corrupt_null) && link_log::chance(p_corrupt))
        fate = FATE_CORRUPT;
    end
    if (fate == FATE_DROP && kind == FK_NULL) fate = FATE_PASS;
    if (fate == FATE_CORRUPT) begin
      n_corrupt++;
      bad_row = link_log::rnd(g.rows);
      bad_bit = link_log::rnd(g.row_w);
    end
    if (fate == FATE_DROP && !drop_all) begin
      if (kind == FK_DATA) n_drop_data++;
      else n_drop_ctrl++;
    end
    if (link_log::verbose > 1 && fate != FATE_PASS)
      link_log::note($sformatf("%s %s seq %0d fate %0d", name, kind_name(kind), seq, fate));
  endfunction

  // With corrupt_seen1: a CK_INIT with SEEN = 1 (flit bit 224) that would pass fails its CRC,
  // decided at the row that holds the bit (row 0 at SOCKET, row 1 at TESTCHIP).
  function void seen1_fault(int unsigned r);
    if (!corrupt_seen1 || (fate != FATE_PASS) || (src_kind != FK_INIT)) return;
    if ((r != 224 / g.row_w) || !src_flit[224]) return;
    fate = FATE_CORRUPT;
    bad_row = r;
    bad_bit = 224 % g.row_w;
    n_seen1_corrupt++;
  endfunction

  function void emit(row_t data, int unsigned r, longint unsigned t);
    lrow_t x;
    row_t  d;
    d = data;
    if (fate == FATE_DROP) d = f_row(null_f, r, g.row_w);
    if ((fate == FATE_CORRUPT) && (r == bad_row)) d[bad_bit] = ~d[bad_bit];
    x.due   = t + delay;
    x.data  = d;
    x.first = (r == 0);
    line.push_back(x);
  endfunction

  // Lanes down: everything in flight is lost, the receiver sees a partial flit at most.
  function void flush();
    if (st == ST_REAL) cut();
    line.delete();
    st = ST_BOUND;
    row_idx = 0;
    dst_active = 1'b0;
    dst_squash = 1'b0;
    out_valid = 1'b0;
    flits_since_am = 0;
  endfunction

  // A flit of the source cut after its first row.
  function void cut();
    n_cut++;
    n_cut_kind[int'(src_kind)]++;
  endfunction

  // Receiver end reset: the rest of a flit in delivery is not driven.
  function void squash();
    if (dst_active) dst_squash = 1'b1;
    dst_active = 1'b0;
  endfunction

  // One cycle t: valid, data and first are gys_replay's sampled outputs during cycle t.
  function void tick(longint unsigned t, bit valid, row_t data, bit first);
    string s;
    if (cur_slot && lanes_up) begin
      case (st)
        ST_NULL, ST_PAD: begin
          emit(st == ST_NULL ? f_row(null_f, row_idx, g.row_w) : '0, row_idx, t);
          row_idx++;
          if (row_idx == g.rows) st = ST_BOUND;
        end
        ST_BOUND: begin
          if (drv_ready && valid) begin
            if (!first)
              link_log::fail($sformatf("%s: o_row_first low on a flit's first row", name));
            src_flit = '0;
            src_flit[MAX_ROW_W-1:0] = data;
            src_t_first = t;
            src_kind = classify(src_flit);
            decide(src_kind, f_seq(src_flit));
            seen1_fault(0);
            n_first++;
            emit(data, 0, t);
            row_idx = 1;
            st = ST_REAL;
          end else begin
            fate = FATE_PASS;
            src_kind = FK_NULL;
            decide(FK_NULL, 0);
            emit(f_row(null_f, 0, g.row_w), 0, t);
            n_null_ins++;
            row_idx = 1;
            st = ST_NULL;
          end
          flits_since_am++;
        end
        ST_REAL: begin
          if (src_reset) begin
            emit('0, row_idx, t);
            st = ST_PAD;
            cut();
            row_idx++;
          end else begin
            if (!valid) begin
              s = $sformatf("%s: o_row_valid low at row %0d of a flit", name, row_idx);
              link_log::fail(s);
            end
            if (first) link_log::fail($sformatf("%s: o_row_first high inside a flit", name));
            src_flit |= flit_t'(data) << (row_idx * g.row_w);
            seen1_fault(row_idx);
            emit(data, row_idx, t);
            row_idx++;
            if (row_idx == g.rows) begin
              fev_t e;
              e.f = src_flit;
              e.t = src_t_first;
              e.kind = classify(src_flit);
              sent_q.push_back(e);
              n_sent++;
              st = ST_BOUND;
            end
          end
          if (row_idx == g.rows) st = ST_BOUND;
        end
        default: ;
      endcase
    end
    // Next cycle's row slot and pull.
    pace_cnt = (pace_cnt + 1) % pace;
    cur_slot = (pace_cnt == 0);
    if (cur_slot && (st == ST_BOUND) && (am_every != 0) && (flits_since_am >= am_every)) begin
      cur_slot = 1'b0;  // alignment marker block time
      flits_since_am = 0;
    end
    if (st == ST_REAL && src_reset) begin
      st = ST_PAD;  // the flit is cut: zero rows fill it
      cut();
    end
    drv_ready = cur_slot && lanes_up && !src_reset && ((st == ST_BOUND) || (st == ST_REAL));
    // Receiver side, next cycle.
    out_valid = 1'b0;
    if (lanes_up_next && (line.size() > 0) && (line[0].due <= t + 1)) begin
      lrow_t x;
      x = line.pop_front();
      if (x.first) begin
        dst_squash = 1'b0;
        dst_active = 1'b1;
        dst_row = 0;
        dst_flit = '0;
      end
      if (dst_reset) begin
        // A flit overlapping the receiver's reset is partial for it: not delivered.
        dst_squash = 1'b1;
        dst_active = 1'b0;
      end
      if (!dst_squash && dst_active) begin
        out_valid = 1'b1;
        out_data  = x.data;
        out_first = x.first;
        dst_flit |= flit_t'(x.data) << (dst_row * g.row_w);
        dst_row++;
        if (dst_row == g.rows) begin
          fev_t e;
          e.f = dst_flit;
          e.t = t + 1;
          e.kind = classify(dst_flit);
          dlvr_q.push_back(e);
          dst_active = 1'b0;
        end
      end
    end
  endfunction

  function bit empty();
    return (line.size() == 0) && (st == ST_BOUND || st == ST_NULL);
  endfunction

endclass
