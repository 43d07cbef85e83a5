// tx_qos_model: reference of the QoS arbitration of gys_tx_qos (interfaces page, Arbitration).
// Each cycle it records the state the arbiter depends on: complete messages per VC (from the
// ingress), the credit as driven, the handovers, the token buckets (tb_rate/256 slot per cycle
// up to tb_depth, the message's slots paid at the grant, never below zero) and the time slot.
// The unit's grant pipeline is not visible, so a grant handed over in cycle t is judged against
// every cycle c in a decision window [c_lo, t], where c_lo lies LW packer-ready cycles before t
// (LW is bounded from the measured idle latency). A VC counts as eligible only when it was
// eligible for certain through the whole window: message complete LW cycles before the window,
// its previous grant LW cycles before the window, credit for the whole message at the window's
// start after all its later handovers, allowed by the time-slot table throughout, and no grant
// of it in the LW cycles after t. Token states count only when certain with a margin of the
// rate times the window. Checks, evaluated LW+1 cycles late so the future part is known:
// precedence (priority, then reservation), work conservation, the time-slot mask, round-robin
// bounded waiting among equals, and that the stall and token-empty events do not fire when
// credit or tokens are certainly there. A message pays its bucket once, at its handover here:
// one returned to its queue at a credit fall and granted again is paid for once
// (interfaces page, gys_tx_qos: credit rule; unit page, Credit fall). reserved_slots() gives
// the share of a VC served on its tokens alone.
class tx_qos_model;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned H = 2048;  // history ring, cycles
  localparam int unsigned TSE = gys_pkg::TS_ENTRIES;
  localparam longint TOK_ONE = 256;  // one slot in token units
  localparam int unsigned MAX_WIN = 400;  // longest decision window judged

  int unsigned num_vcs;
  int lw;  // signed: it enters signed cycle arithmetic
  bit rr_check;
  bit enabled;

  // Configuration as applied
  gys_pkg::qos_cfg_t cfg;
  longint valid_from;  // no judgement of windows before this cycle
  longint ts_origin;
  bit ts_origin_known;

  // Per VC since the last block reset
  longint comp_t[NV][$];
  int unsigned comp_n[NV][$];
  longint hand_times[NV][$];
  longint nho[NV];
  longint tok_lo[NV];
  longint tok_hi[NV];

  // History rings
  longint h_r[H][NV];
  longint h_c[H][NV];
  longint h_nho[H][NV];
  longint h_tlo[H][NV];
  longint h_thi[H][NV];
  bit [NV-1:0] h_hand[H];
  int unsigned h_hslots[H][NV];
  bit h_ready[H];
  int unsigned h_epoch[H];
  bit [NV-1:0] h_cstall[H];
  bit [NV-1:0] h_tempty[H];
  longint last_cyc;

  // Round-robin waiting
  int unsigned rr_wait[NV];
  // Measurements
  int unsigned ts_lat_max;  // packer-ready cycles from the end of a VC's slot to its grant
  int unsigned ts_lat_raw_max;  // the same in cycles
  longint n_checked_grants;
  longint n_checked_idle;
  longint n_prio_cases;  // grants judged while a lower-precedence VC was also eligible
  longint n_token_cases;
  longint rr_wait_max;

  function new(int unsigned num_vcs_);
    num_vcs = num_vcs_;
    lw = 8;
    rr_check = 1'b0;
    enabled = 1'b1;
    cfg = gys_pkg::qos_cfg_default();
    ts_lat_max = 0;
    ts_lat_raw_max = 0;
    n_checked_grants = 0;
    n_checked_idle = 0;
    n_prio_cases = 0;
    n_token_cases = 0;
    rr_wait_max = 0;
    last_cyc = -1;
    block_reset(0);
  endfunction

  function void block_reset(longint cyc);
    for (int v = 0; v < NV; v++) begin
      comp_t[v].delete();
      comp_n[v].delete();
      hand_times[v].delete();
      nho[v] = 0;
      rr_wait[v] = 0;
    end
    tok_unknown();
    valid_from = cyc + 4 * lw + 8;
    ts_origin = cyc + 1;
    ts_origin_known = 1'b1;
  endfunction

  function void tok_unknown();
    for (int v = 0; v < NV; v++) begin
      tok_lo[v] = 0;
      tok_hi[v] = longint'(cfg.tb_depth[v]) * TOK_ONE;
    end
  endfunction

  // A new configuration. Token states become unknown; the time-slot phase is unknown until
  // the next block reset when the table settings change.
  function void set_cfg(gys_pkg::qos_cfg_t c, longint cyc);
    if (c.ts_en != cfg.ts_en || c.ts_period != cfg.ts_period || c.ts_table != cfg.ts_table)
      ts_origin_known = 1'b0;
    cfg = c;
    tok_unknown();
    if (valid_from < cyc + 4 * lw + 8) valid_from = cyc + 4 * lw + 8;
  endfunction

  function void hold_off(longint cyc);
    if (valid_from < cyc + 4 * lw + 8) valid_from = cyc + 4 * lw + 8;
  endfunction

  function void msg_complete(int unsigned v, longint cyc, int unsigned n);
    comp_t[v].push_back(cyc);
    comp_n[v].push_back(n);
  endfunction

  function int unsigned ts_slot(longint x);
    return int'(((x - ts_origin) / longint'(cfg.ts_period)) % TSE);
  endfunction

  function bit ts_allowed(int unsigned v, longint x);
    if (!cfg.ts_en || cfg.ts_period == 0) return 1'b1;
    if (x < ts_origin) return 1'b0;
    return cfg.ts_table[ts_slot(x)][v];
  endfunction

  // Allowed at every cycle of [a, b].
  function bit ts_all(int unsigned v, longint a, longint b);
    longint x;
    if (!cfg.ts_en || cfg.ts_period == 0) return 1'b1;
    if (!ts_origin_known || a < ts_origin) return 1'b0;
    x = a;
    while (x <= b) begin
      longint nxt;
      if (!ts_allowed(v, x)) return 1'b0;
      nxt = ts_origin + ((x - ts_origin) / longint'(cfg.ts_period) + 1) * longint'(cfg.ts_period);
      x   = nxt;
    end
    return 1'b1;
  endfunction

  // Allowed at some cycle of [a, b].
  function bit ts_any(int unsigned v, longint a, longint b);
    longint x;
    if (!cfg.ts_en || cfg.ts_period == 0) return 1'b1;
    if (!ts_origin_known) return 1'b1;
    if (a < ts_origin) a = ts_origin;
    x = a;
    while (x <= b) begin
      longint nxt;
      if (ts_allowed(v, x)) return 1'b1;
      nxt = ts_origin + ((x - ts_origin) / longint'(cfg.ts_period) + 1) * longint'(cfg.ts_period);
      x   = nxt;
    end
    return 1'b0;
  endfunction

  // Record cycle cyc: credit as driven and consumed before this cycle and its link-reset epoch
  // (credit model), the handovers of this cycle (scoreboard), packer ready and the events.
  function void record(longint cyc, tx_credit_model cm, tx_scoreboard sb, bit ready,
                       bit [NV-1:0] cstall, bit [NV-1:0] tempty);
    int unsigned i;
    bit [NV-1:0] hand;
    i = int'(cyc % H);
    hand = sb.hand_mask;
    for (int v = 0; v < NV; v++) begin
      h_r[i][v] = cm.r_cum[v];
      h_c[i][v] = cm.c_cum[v];
      h_nho[i][v] = nho[v];
      h_tlo[i][v] = tok_lo[v];
      h_thi[i][v] = tok_hi[v];
      h_hslots[i][v] = sb.hand_slots[v];
    end
    h_hand[i] = hand;
    h_ready[i] = ready;
    h_epoch[i] = cm.epoch;
    h_cstall[i] = cstall;
    h_tempty[i] = tempty;
    last_cyc = cyc;
    // Update the VC state with this cycle's grants and the bucket refill.
    for (int v = 0; v < num_vcs; v++) begin
      longint dep;
      dep = longint'(cfg.tb_depth[v]) * TOK_ONE;
      if (hand[v]) begin
        nho[v]++;
        hand_times[v].push_back(cyc);
        tok_lo[v] -= longint'(sb.hand_slots[v]) * TOK_ONE;
        tok_hi[v] -= longint'(sb.hand_slots[v]) * TOK_ONE;
        if (tok_lo[v] < 0) tok_lo[v] = 0;
        if (tok_hi[v] < 0) tok_hi[v] = 0;
      end
      tok_lo[v] += longint'(cfg.tb_rate[v]);
      tok_hi[v] += longint'(cfg.tb_rate[v]);
      if (tok_lo[v] > dep) tok_lo[v] = dep;
      if (tok_hi[v] > dep) tok_hi[v] = dep;
    end
    if (enabled && rr_check) rr_judge(cyc);
    if (enabled && cyc - lw - 1 >= 0) judge(cyc - lw - 1);
  endfunction

  // Round-robin bounded waiting among equals (all VCs at one priority and one token class, no
  // time slots, credit for all). At a grant of v whose message was already complete at v's
  // previous grant, v was waiting from lw cycles after that grant on: the grants to other VCs
  // from then on are at most NUM_VCS - 1, plus one for the second message port.
  function void rr_judge(longint cyc);
    for (int v = 0; v < num_vcs; v++) begin
      longint k;
      longint t1;
      longint others;
      if (!h_hand[int'(cyc%H)][v]) continue;
      k = nho[v] - 1;  // index of this grant's message
      if (k < 1) continue;
      t1 = hand_times[v][k-1];
      if (comp_t[v][k] > t1 || t1 < valid_from || cyc - t1 > H / 2) continue;
      others = 0;
      for (longint x = t1 + lw; x < cyc; x++) begin
        others += $countones(h_hand[int'(x%H)]) - (h_hand[int'(x%H)][v] ? 1 : 0);
      end
      if (others > rr_wait_max) rr_wait_max = others;
      if (others > longint'(num_vcs))
        tx_log::fail(
            $sformatf(
            "cycle %0d: VC %0d waited through %0d grants of other VCs (round robin)", cyc, v, others
            ));
    end
  endfunction

  // The VC w was eligible for certain through [c_lo, t] and not granted in [t, t+lw].
  function bit cert_elig(int unsigned w, longint t, longint c_lo, bit need_no_grant_after);
    int unsigned it;
    int unsigned il;
    int unsigned ie;
    longint k;
    it = int'(t % H);
    il = int'(c_lo % H);
    ie = int'((t + lw + 1) % H);
    if (h_hand[it][w]) return 1'b0;
    if (need_no_grant_after && h_nho[ie][w] != h_nho[it][w]) return 1'b0;
    if (t + lw + 1 > last_cyc) return 1'b0;
    k = h_nho[it][w];
    if (k >= comp_t[w].size()) return 1'b0;
    if (comp_t[w][k] > c_lo - lw) return 1'b0;
    if (k > 0 && hand_times[w][k-1] > c_lo - lw) return 1'b0;
    if (h_r[il][w] - h_c[it][w] < longint'(comp_n[w][k])) return 1'b0;
    if (!ts_all(w, c_lo - 2, t + 2)) return 1'b0;
    return 1'b1;
  endfunction

  function longint margin(int unsigned v, longint t, longint c_lo);
    return longint'(cfg.tb_rate[v]) * (t - c_lo + lw + 1) + TOK_ONE;
  endfunction

  // w takes precedence over v for certain (both at equal or different priorities).
  function bit better(int unsigned w, int unsigned v, longint t, longint c_lo);
    int unsigned it;
    longint k;
    it = int'(t % H);
    if (cfg.prio[w] > cfg.prio[v]) return 1'b1;
    if (cfg.prio[w] < cfg.prio[v]) return 1'b0;
    k = h_nho[it][w];
    if (h_tlo[it][w] - margin(w, t, c_lo) < longint'(comp_n[w][k]) * TOK_ONE) return 1'b0;
    if (h_thi[it][v] + margin(v, t, c_lo) >= longint'(h_hslots[it][v]) * TOK_ONE) return 1'b0;
    return 1'b1;
  endfunction

  // Slots the bucket of VC v earns in ncyc cycles at its rate (tb_rate / 256 slot a cycle). A
  // VC that is always backlogged with credit and is served only on its tokens (every other VC
  // ahead of it whenever it lacks them) and whose bucket never reaches its depth hands over this
  // share, within the bucket depth plus the two messages that may be paid and not yet handed
  // over at either end of the window (share_tol).
  function real reserved_slots(int unsigned v, longint ncyc);
    return real'(cfg.tb_rate[v]) * real'(ncyc) / real'(TOK_ONE);
  endfunction

  function real share_tol(int unsigned v);
    return real'(cfg.tb_depth[v]) + 2.0 * real'(gys_pkg::MSG_MAX_SLOTS);
  endfunction

  function void judge(longint t);
    int unsigned it;
    longint c_lo;
    int unsigned cnt;
    bit [NV-1:0] el;
    bit [NV-1:0] el_rr;
    int unsigned nh;
    if (t < valid_from) return;
    it   = int'(t % H);
    // Decision window: back over lw packer-ready cycles.
    c_lo = t;
    cnt  = 0;
    while (cnt < lw) begin
      if (c_lo < valid_from || t - c_lo > MAX_WIN) return;
      if (h_ready[int'(c_lo%H)]) cnt++;
      c_lo--;
    end
    if (c_lo - lw < valid_from) return;
    for (longint x = c_lo - lw; x <= t + lw + 1; x++) begin
      if (h_epoch[int'(x%H)] != h_epoch[it]) return;
    end
    nh = $countones(h_hand[it]);
    for (int w = 0; w < num_vcs; w++) begin
      el[w] = cert_elig(w, t, c_lo, 1'b1);
      el_rr[w] = cert_elig(w, t, c_lo, 1'b0);
    end
    // Time-slot mask and its latency.
    for (int v = 0; v < num_vcs; v++) begin
      if (!h_hand[it][v] || !cfg.ts_en || !ts_origin_known) continue;
      if (!ts_any(v, c_lo - 2, t + 2))
        tx_log::fail(
            $sformatf(
            "cycle %0d: VC %0d granted outside its time slots (window from %0d)", t, v, c_lo));
      if (!ts_allowed(v, t)) begin
        // Latency in packer-ready cycles: a granted message may wait at the port while the
        // packer is not ready, which is not arbitration latency.
        int unsigned d;
        int unsigned dr;
        d  = 0;
        dr = 0;
        while (d < 1000 && !ts_allowed(
            v, t - d
        )) begin
          if (h_ready[int'((t-d)%H)]) dr++;
          d++;
        end
        if (dr > ts_lat_max) ts_lat_max = dr;
        if (d > ts_lat_raw_max) ts_lat_raw_max = d;
      end
    end
    // Precedence of each grant.
    for (int v = 0; v < num_vcs; v++) begin
      if (!h_hand[it][v]) continue;
      n_checked_grants++;
      for (int w = 0; w < num_vcs; w++) begin
        if (w == v || !el[w]) continue;
        if (better(w, v, t, c_lo))
          tx_log::fail($sformatf(
                       "cycle %0d: VC %0d (prio %0d) granted, VC %0d (prio %0d) ahead %0d..%0d %s",
                       t,
                       v,
                       cfg.prio[v],
                       w,
                       cfg.prio[w],
                       c_lo,
                       t,
                       $sformatf(
                           "tokens %0d..%0d vs %0d..%0d",
                           h_tlo[it][w],
                           h_thi[it][w],
                           h_tlo[it][v],
                           h_thi[it][v]
                       )
                       ));
        if (cfg.prio[w] < cfg.prio[v]) n_prio_cases++;
        else if (cfg.prio[w] == cfg.prio[v] && h_tlo[it][v] > h_thi[it][w]) n_token_cases++;
      end
    end
    // Work conservation.
    if (nh == 0 && h_ready[it]) begin
      n_checked_idle++;
      for (int w = 0; w < num_vcs; w++) begin
        if (el[w])
          tx_log::fail(
              $sformatf(
              "cycle %0d: no grant while VC %0d was eligible through cycles %0d..%0d", t, w, c_lo, t
              ));
      end
    end
    // Events that must not fire.
    for (int w = 0; w < num_vcs; w++) begin
      longint later;
      bit ready_all;
      if (h_cstall[it][w]) begin
        later = 0;
        ready_all = 1'b1;
        for (longint x = t; x <= t + lw; x++) begin
          later += longint'(h_hslots[int'(x%H)][w]);
          ready_all &= h_ready[int'(x%H)];
        end
        // Credit as driven two cycles earlier: the event may be registered.
        if (ready_all &&
            h_r[int'((t-2)%H)][w] - h_c[it][w] - later >= longint'(gys_pkg::MSG_MAX_SLOTS))
          tx_log::fail($sformatf(
                       "cycle %0d: o_evt_credit_stall[%0d] with %0d slots of credit (ts %0b/%0b)",
                       t,
                       w,
                       h_r[int'((t-2)%H)][w] - h_c[it][w] - later,
                       cfg.ts_en,
                       ts_allowed(
                           w, t
                       )
                       ));
      end
      if (h_tempty[it][w]) begin
        // Grants decided before t but handed over up to lw cycles later are already paid in
        // the unit's bucket.
        later = 0;
        ready_all = 1'b1;
        for (longint x = t; x <= t + lw; x++) begin
          later += longint'(h_hslots[int'(x%H)][w]);
          ready_all &= h_ready[int'(x%H)];
        end
        if (ready_all && h_tlo[it][w] - later * TOK_ONE - 2 * margin(
                w, t, t - lw
            ) >= longint'(gys_pkg::MSG_MAX_SLOTS) * TOK_ONE)
          tx_log::fail($sformatf(
                       "cycle %0d: o_evt_token_empty[%0d] with at least %0d tokens",
                       t,
                       w,
                       (h_tlo[it][w] - later * TOK_ONE) / TOK_ONE
                       ));
      end
    end
  endfunction
endclass
