// link_credit_src: the receiver grants G[v] of one end, standing in for gys_credit. It grows
// the cumulative counts (kept within 900 slots of what the far end has taken, so that every
// value stays a forward move), requests standalone credit flits as gys_credit would
// (threshold or timer on the credit not yet carried by a control flit, the request a level
// dropped by o_credit_flit_sent), checks the CREDIT fields of the end's flits against the
// values current at send time, and checks the far end's o_fe_credit: forward moves only, never
// ahead of the grants, a value some flit carried, and equal to the grants once quiet.
// Reports (replay page, "Credit counts and the report"): every non-null control flit on the
// wire has its o_credit_flit_sent pulse, in order, with exactly the counts it carried on
// o_credit_sent_cum; a CK_CREDIT flit only on a request seen at its start and CRED_GAP or more
// cycles after the last control flit started while the request was seen.
class link_credit_src;

  geom_t g;
  string name;
  link_ref_model m;  // this end's sending direction (its receiver half is the far end)

  // Knobs
  bit grow_en = 1'b0;
  int unsigned p_grow = 100;  // per mille per cycle
  int unsigned max_ahead = 900;
  bit req_en = 1'b1;
  int unsigned thresh = 64;
  int unsigned credit_timer = 64;
  int unsigned win = 64;  // send-time window, lane cycles
  int unsigned live_bound = 400;

  // State
  int unsigned G[MAX_VCS];
  longint unsigned G_unw[MAX_VCS];
  link_ref_model::hist_t g_hist[MAX_VCS][$];
  int unsigned last_ctrl[MAX_VCS];
  int unsigned unret_cnt = 0;
  bit req = 1'b0;
  longint unsigned req_t = 0;
  longint unsigned last_pulse_t = 0;
  bit any_pulse = 1'b0;
  int unsigned prev_fe[MAX_VCS];
  longint unsigned fe_unw[MAX_VCS];
  bit fe_suspend = 1'b0;
  int unsigned n_pulses = 0;
  int unsigned n_ck_credit = 0;
  int unsigned n_fe_moves = 0;
  int unsigned min_spacing = 32'hFFFF_FFFF;
  // Reports not yet matched to a flit on the wire, oldest first
  typedef struct {
    longint unsigned t;
    credit_vec_t     cum;
    bit              req;     // the request the framer saw at the flit's start
    bit              gap_ok;  // CRED_GAP or more after the last report with the request seen
    longint unsigned since;   // cycles since that report
  } rpt_t;
  localparam int unsigned CRED_GAP = 16;
  rpt_t rpt_q[$];
  bit req_d = 1'b0;  // the request of the previous cycle's inputs
  bit any_ans = 1'b0;
  longint unsigned last_ans_t = 0;
  int unsigned n_rpt_skip = 0;  // reports of flits that never reached the wire
  int unsigned n_rpt_match = 0;
  int unsigned n_rpt_carry = 0;  // reports of the previous phase matched in this one

  function new(geom_t g_i, string name_i, link_ref_model m_i);
    g = g_i;
    name = name_i;
    m = m_i;
    reset(0);
    reset_fe();
  endfunction

  function void reset(longint unsigned t);
    link_ref_model::hist_t h;
    h.t = t;
    h.v = 0;
    for (int v = 0; v < MAX_VCS; v++) begin
      G[v] = 0;
      G_unw[v] = 0;
      last_ctrl[v] = 0;
      g_hist[v].delete();
      g_hist[v].push_back(h);
    end
    req = 1'b0;
    req_d = 1'b0;
    unret_cnt = 0;
    rpt_q.delete();
    any_ans = 1'b0;
  endfunction

  // The far end's view of this end's grants was reset.
  function void reset_fe();
    for (int v = 0; v < MAX_VCS; v++) begin
      prev_fe[v] = 0;
      fe_unw[v]  = 0;
    end
    fe_suspend = 1'b0;
  endfunction

  function credit_vec_t cum();
    credit_vec_t c;
    c = '0;
    for (int v = 0; v < g.num_vcs; v++) c[v] = 11'(G[v]);
    return c;
  endfunction

  // CREDIT fields of a flit this end sent (first row in cycle t).
  function void check_fields(flit_t f, fkind_e k, longint unsigned t);
    longint unsigned t0;
    t0 = (t > win) ? t - win : 0;
    if (k == FK_DATA) begin
      int unsigned v;
      v = f_seq(f) % g.num_vcs;
      if (!link_ref_model::hist_has(g_hist[v], f_credit(f), t0, t))
        link_log::fail($sformatf(
                       "%s: data SEQ %0d CREDIT %0d for VC %0d is not the grant of send time (%0d)",
                       name,
                       f_seq(
                           f
                       ),
                       f_credit(
                           f
                       ),
                       v,
                       G[v]
                       ));
    end else if (k != FK_NULL) begin
      for (int unsigned v = 0; v < MAX_VCS; v++) begin
        if (f[96+16*v+11+:5] != 0)
          link_log::fail($sformatf(
                         "%s: %s flit credit word %0d high bits set", name, kind_name(k), v));
        if (v >= g.num_vcs) begin
          if (f_ctl_credit(f, v) != 0)
            link_log::fail($sformatf(
                           "%s: %s flit count of absent VC %0d nonzero", name, kind_name(k), v));
        end else if (!link_ref_model::hist_has(g_hist[v], f_ctl_credit(f, v), t0, t)) begin
          link_log::fail($sformatf(
                         "%s: %s flit count %0d for VC %0d is not the grant of send time (%0d)",
                         name,
                         kind_name(
                             k
                         ),
                         f_ctl_credit(
                             f, v
                         ),
                         v,
                         G[v]
                         ));
        end
        last_ctrl[v] = f_ctl_credit(f, v);
      end
      unret_cnt = 0;
      if (k == FK_CREDIT) n_ck_credit++;
      match_report(f, k, t);
    end
  endfunction

  // The oldest report with the counts of control flit f; reports before it belong to flits
  // cut before the wire (counted, bounded by the cuts at the end of the test).
  function void match_report(flit_t f, fkind_e k, longint unsigned t);
    while (rpt_q.size() > 0) begin
      rpt_t r;
      bit   same;
      r = rpt_q.pop_front();
      same = 1'b1;
      for (int unsigned v = 0; v < g.num_vcs; v++) if (r.cum[v] != f_ctl_credit(f, v)) same = 1'b0;
      if (!same) begin
        n_rpt_skip++;
        continue;
      end
      n_rpt_match++;
      if (k == FK_CREDIT && !r.req)
        link_log::fail($sformatf("%s: CK_CREDIT flit at %0d without a credit-flit request", name, t
                       ));
      if (k == FK_CREDIT && !r.gap_ok)
        link_log::fail($sformatf(
                       "%s: CK_CREDIT flit at %0d %0d cycles after the last answer (%0d or more)",
                       name,
                       t,
                       r.since,
                       CRED_GAP
                       ));
      return;
    end
    link_log::fail($sformatf("%s: %s flit at %0d without its credit report", name, kind_name(k), t
                   ));
  endfunction

  // One cycle. pulse: o_credit_flit_sent with its counts sent_cum (sampled one cycle after
  // the flit's start, whose request input was the value req had two ticks ago); fe: the far
  // end's o_fe_credit; idle: nothing keeps this end's framer from sending a credit flit.
  function void tick(longint unsigned t, bit pulse, credit_vec_t sent_cum, credit_vec_t fe,
                     bit idle, bit live_en, bit fe_en);
    bit any_unret;
    bit over;
    bit req_seen;
    req_seen = req_d;
    req_d = req;
    if (pulse) begin
      rpt_t r;
      r.t = t;
      r.cum = sent_cum;
      r.req = req_seen;
      r.gap_ok = !any_ans || (t - last_ans_t >= CRED_GAP);
      r.since = t - last_ans_t;
      if (req_seen) begin
        any_ans = 1'b1;
        last_ans_t = t;
      end
      rpt_q.push_back(r);
      if (any_pulse && (t - last_pulse_t < min_spacing)) min_spacing = int'(t - last_pulse_t);
      any_pulse = 1'b1;
      last_pulse_t = t;
      req = 1'b0;
      n_pulses++;
      if (link_log::verbose > 0) link_log::note($sformatf("%s: control-flit credit report", name));
    end
    // Grants grow
    if (grow_en && link_log::chance(p_grow)) begin
      int unsigned v;
      int unsigned step;
      link_ref_model::hist_t h;
      v = link_log::rnd(g.num_vcs);
      step = link_log::range(1, 8);
      if (cr_diff(G[v], m.R[v]) + step <= max_ahead) begin
        G[v] = (G[v] + step) % CREDIT_MOD;
        G_unw[v] += step;
        link_ref_model::hist_push(g_hist[v], t + 1, G[v]);
      end
    end
    // Standalone credit-flit request
    any_unret = 1'b0;
    over = 1'b0;
    for (int unsigned v = 0; v < g.num_vcs; v++) begin
      if (G[v] != last_ctrl[v]) any_unret = 1'b1;
      if (cr_diff(G[v], last_ctrl[v]) >= thresh) over = 1'b1;
    end
    if (any_unret) unret_cnt++;
    if (req_en && !req && !pulse && (over || (any_unret && unret_cnt >= credit_timer))) begin
      req   = 1'b1;
      req_t = t;
    end
    if (req && idle && live_en && (t > req_t + live_bound))
      link_log::fail($sformatf("%s: credit flit requested at %0d not sent", name, req_t));
    if (!live_en) req_t = t;
    // Far end's taken grants
    for (int unsigned v = 0; v < g.num_vcs; v++) begin
      if (fe_en && fe[v] != prev_fe[v]) begin
        if (!fe_suspend) begin
          int unsigned d;
          d = cr_diff(fe[v], prev_fe[v]);
          if (d > 1023)
            link_log::fail(
                $sformatf(
                "%s: far o_fe_credit[%0d] moved back from %0d to %0d", name, v, prev_fe[v], fe[v]));
          fe_unw[v] += d;
          if (fe_unw[v] > G_unw[v])
            link_log::fail(
                $sformatf(
                "%s: far o_fe_credit[%0d] = %0d is ahead of the grant %0d", name, v, fe[v], G[v]));
          if (!link_ref_model::hist_has(m.r_hist[v], fe[v], (t > 4 * win) ? t - 4 * win : 0, t))
            link_log::fail(
                $sformatf(
                "%s: far o_fe_credit[%0d] = %0d was not carried by a good flit", name, v, fe[v]));
          n_fe_moves++;
        end
        prev_fe[v] = fe[v];
      end
    end
  endfunction

  // Grants of every VC grown by step at once (within max_ahead of what the far end has taken),
  // as a burst of freed receive space would: over the threshold, the request follows. t_in:
  // the first cycle whose inputs carry the new grants.
  function void bump(longint unsigned t_in, int unsigned step);
    for (int unsigned v = 0; v < g.num_vcs; v++) begin
      if (cr_diff(G[v], m.R[v]) + step <= max_ahead) begin
        G[v] = (G[v] + step) % CREDIT_MOD;
        G_unw[v] += step;
        link_ref_model::hist_push(g_hist[v], t_in, G[v]);
      end
    end
  endfunction

  function void check_quiet(credit_vec_t fe);
    for (int unsigned v = 0; v < g.num_vcs; v++) begin
      if (fe[v] != G[v])
        link_log::fail($sformatf(
                       "%s: after quiet far o_fe_credit[%0d] = %0d, grant %0d", name, v, fe[v], G[v]
                       ));
    end
  endfunction

  function bit settled(credit_vec_t fe);
    for (int unsigned v = 0; v < g.num_vcs; v++) if (fe[v] != G[v]) return 1'b0;
    return !req;
  endfunction

endclass
