// dbg_model: reference model of the debug unit, written from the register map (DBG block) and
// the specification's event table.
//
// Function: records every event the drivers give (core cycles and lane cycles with their
//           contexts) and every ACK round-trip sample. Predicts each counter's value (all
//           occurrences of its code since the last clear, SLOTS_IN and FEC_SYM by their counts,
//           FEC_SYM 0 to 8 per lane cycle, modulo the counter width), the histogram (bins by
//           either edge rule, saturating counts, min, max, last, 48-bit sum) and, for the
//           trace checker, the ordered event lists of each domain.
// Latency:  none (transaction level).
// Handshakes: none.
class dbg_model;

  typedef struct packed {
    longint unsigned     cyc;
    codes_t              bits;
    bit [MAXV-1:0][2:0]  slots;
    bit [MAXV-1:0][10:0] credit;
  } core_rec_t;

  typedef struct packed {
    longint unsigned cyc;
    codes_t          bits;
    bit [41:0]       ctx;
    sym_t            sym;
  } lane_rec_t;

  int unsigned     cnt_w;
  int unsigned     vcs;
  int unsigned     lanes;
  longint unsigned tot                                                             [NCODES];
  core_rec_t       core_q                                                          [     $];
  lane_rec_t       lane_q                                                          [     $];
  int              core_at[longint unsigned];  // core cycle -> index in core_q
  int              lane_at[longint unsigned];  // lane cycle tag -> index in lane_q
  int unsigned     samples                                                         [     $];

  function new(int unsigned cnt_w, int unsigned vcs, int unsigned lanes);
    this.cnt_w = cnt_w;
    this.vcs   = vcs;
    this.lanes = lanes;
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (tot[i]) tot[i] = 0;
  endfunction

  function void add_counts(codes_t bits, bit [MAXV-1:0][2:0] slots, sym_t sym);
    for (int w = 0; w < NCODES / 32; w++) begin
      if (bits[32*w+:32] == 0) continue;
      for (int b = 0; b < 32; b++) begin
        int c;
        c = 32 * w + b;
        if (!bits[c]) continue;
        if (is_slots(c)) tot[c] += slots[c-'h048];
        else if (is_sym(c)) tot[c] += sym[c%16];
        else tot[c] += 1;
      end
    end
  endfunction

  function void core_cycle(longint unsigned cyc, codes_t bits, bit [MAXV-1:0][2:0] slots,
                           bit [MAXV-1:0][10:0] credit);
    core_rec_t r;
    if (bits == 0) return;
    add_counts(bits, slots, '0);
    r.cyc = cyc;
    r.bits = bits;
    r.slots = slots;
    r.credit = credit;
    core_at[cyc] = core_q.size();
    core_q.push_back(r);
  endfunction

  function void lane_cycle(longint unsigned cyc, codes_t bits, bit [41:0] ctx, sym_t sym);
    lane_rec_t r;
    if (bits == 0) return;
    add_counts(bits, '0, sym);
    r.cyc = cyc;
    r.bits = bits;
    r.ctx = ctx;
    r.sym = sym;
    lane_at[cyc] = lane_q.size();
    lane_q.push_back(r);
  endfunction

  function void sample (int unsigned rtt);
    samples.push_back(rtt);
  endfunction

  function longint unsigned cnt_expect(int unsigned code);
    longint unsigned m;
    m = (cnt_w >= 64) ? '1 : ((64'd1 << cnt_w) - 1);
    return tot[code] & m;
  endfunction

  // Histogram bin of a sample (register map: HIST_CFG, HIST_THRESH).
  function int unsigned bin_of(int unsigned rtt, int unsigned base, int unsigned log2w,
                               bit thr_mode, int unsigned thresh[15]);
    if (thr_mode) begin
      for (int i = 0; i < 15; i++) if (rtt < thresh[i]) return i;
      return 15;
    end
    if (rtt < base + (1 << log2w)) return 0;
    for (int i = 1; i < 15; i++) if (rtt < base + ((i + 1) << log2w)) return i;
    return 15;
  endfunction

endclass
