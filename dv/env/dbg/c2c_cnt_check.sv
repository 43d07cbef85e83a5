// c2c_cnt_check: the debug unit's event counters of both ends against the bench's own view:
// programming, readout and compare. After every block reset, before the PHYs' transmit ready
// rises (so before the first flit), it programs every counter of each end (CNT_SEL) with the
// test's plan (c2c_cnt_plan), clears them and takes the lane models' and the sideband
// monitors' counts; at the end of the test (or of a part of it) it takes a snapshot (DBG_CMD)
// and compares every CNT_VAL with its prediction: the link-layer events with c2c_cnt_predict
// (reference model, register agents, lane models), the tests' own events with
// c2c_cnt_expect (the test's stimulus, the sideband monitors). A count with no prediction in
// a run (a fault the lane model cannot place in a flit, a link reset, a retrain) is set aside
// and listed with its reason; events the stimulus never causes (framing errors, bad control
// flits, overruns) must stay at zero; an own event of the plan without a prediction fails. A
// receive count predicted from the far channel may lag it by the flits still between the
// channel entry and the receiving end's counters: at most the flits that fit in that latency
// (c2c_cnt_wire). The cost is the register accesses, all back to back, both ends at once; the
// lane models and monitors are read twice per check, nothing per cycle.
class c2c_cnt_check;
  c2c_cnt_plan plan;
  c2c_cnt_wire lview;
  c2c_cnt_predict pred;
  c2c_cnt_expect xp;
  bit programmed[2];
  longint unsigned base[2][W_NUM];
  realtime t_clear[2];  // when each end's counters were cleared
  bit hi_read[2];  // the snapshot read the high words of end e

  // A counter grows by at most MAX_INC per core cycle (the count field of an event), and the
  // core clocks of the bench run at 500 MHz (period 2 ns, ppm offsets only): MIN_CORE_PERIOD
  // bounds the core cycles since the clear from below with a margin of two.
  localparam int unsigned MAX_INC = (1 << gys_evt_pkg::EVT_CNT_W) - 1;
  localparam realtime MIN_CORE_PERIOD = 1ns;
  localparam real CNT_LO_RANGE = 4294967296.0;  // 2^32: values the low word holds alone

  // Whether a run checks the counters (c2c_cnt_plan::wanted).
  static function bit wanted();
    return c2c_cnt_plan::wanted();
  endfunction

  function new(int unsigned cfg);
    plan = new(cfg);
    lview = new(cfg);
    pred = new();
    xp = new(plan);
  endfunction

  // Bulk accesses back to back: the check's cost is its register accesses.
  task automatic fast(c2c_reg_agent ag, bit on, inout int unsigned saved);
    if (on) begin
      saved = ag.drv.back_to_back_pct;
      ag.drv.back_to_back_pct = 100;
    end else begin
      ag.drv.back_to_back_pct = saved;
    end
  endtask

  // Programs and clears end e's counters. Called with the PHYs' transmit ready low: no flit
  // has been sent since the block reset, so the lane models' counts start here too.
  task automatic setup(c2c_reg_agent ag, int e);
    int unsigned saved;
    programmed[e] = 0;
    xp.clear();
    fast(ag, 1, saved);
    for (int c = 0; c < int'(plan.size()); c++)
      ag.check_wr(16'(16'h1100 + 4 * c), 32'h1_0000 | 32'(plan.code[c]));
    ag.check_wr(16'h1004, 32'h1);
    t_clear[e] = $realtime;
    fast(ag, 0, saved);
    programmed[e] = 1;
  endtask

  // The lane models' and the sideband monitors' counts at the clear (both directions).
  function void take_base(virtual c2c_lane_if lane[2]);
    for (int d = 0; d < 2; d++) c2c_cnt_wire::wire_now(lane[d], base[d]);
    xp.take_base();
    xp.take_lane_base(lane);
  endfunction

  // The lane models' counts of both directions since the clear.
  function void wire_since_clear(virtual c2c_lane_if lane[2], output longint unsigned w[2][W_NUM]);
    for (int d = 0; d < 2; d++) begin
      c2c_cnt_wire::wire_now(lane[d], w[d]);
      for (int i = 0; i < int'(W_NUM); i++) w[d][i] -= base[d][i];
    end
  endfunction

  // Whether a counter of end e may have reached 2^32 since the clear: the largest count the
  // elapsed time allows (core cycles bounded by MIN_CORE_PERIOD, MAX_INC each).
  function bit may_pass_lo(int e);
    real cycles;
    cycles = ($realtime - t_clear[e]) / MIN_CORE_PERIOD + 1.0;
    return (cycles * MAX_INC) >= CNT_LO_RANGE;
  endfunction

  // The snapshot of end e. The high words (counter bits 47:32) are read only when a counter
  // may have reached 2^32 since the clear; otherwise every counter of a correct design is
  // below 2^32, its high word zero, and the low word is the whole value. That relies on the
  // bound above and on the debug unit's own bench, which reads all 48 bits of every counter
  // (snapshots, clear from a random initial state, wrap): a top-level run checks which events
  // each counter counts, and a DBG access costs 8 to 12 APB cycles. own_only: the counters of
  // the test's own events only (the others read as zero, not compared).
  task automatic snapshot(c2c_reg_agent ag, int e, bit own_only, output longint unsigned v[]);
    int unsigned saved;
    fast(ag, 1, saved);
    ag.check_wr(16'h1004, 32'h2);
    hi_read[e] = may_pass_lo(e);
    v = new[plan.size()];
    foreach (plan.what[c]) begin
      logic [31:0] lo, hi;
      logic err;
      v[c] = 0;
      if (own_only && !plan.own(c)) continue;
      ag.rd(16'(16'h1200 + 8 * c), lo, err);
      if (err) $fatal(1, "%s: CNT_VAL[%0d] read gave PSLVERR", ag.name, c);
      hi = '0;
      if (hi_read[e]) begin
        ag.rd(16'(16'h1204 + 8 * c), hi, err);
        if (err) $fatal(1, "%s: CNT_VAL[%0d] high read gave PSLVERR", ag.name, c);
      end
      v[c] = {hi[15:0], lo};
    end
    fast(ag, 0, saved);
  endtask

  // The snapshot latches the counters while its DBG_CMD write is served, after the lane
  // models' counts w0 (taken as the write starts) and before w1 (taken after the reads, a
  // few microseconds later at SOCKET). Flits may still cross the channels in between: a
  // standalone credit or ACK flit, or a retrain and its CK_RESYNC. The transmit counts lead
  // the wire (the framer counts a flit before it enters the channel), so an exact one lies
  // between its predictions from w0 and from w1, equal on a quiet link, and a lower bound
  // holds from w0, the earlier view. The receive counts follow the wire: a flit counted in
  // w0 may still be inside the receiving end's pipeline at the latch, which comes after w0 by
  // an access time the specification does not give, so their prediction from w0 is lowered
  // by the flits that can be in flight at w0 (in_flight), and nothing is added to their
  // prediction from w1: every flit counted at the latch entered the channel before w1. A
  // count is set aside when either view has no prediction.
  task automatic check(c2c_reg_agent ag[2], c2c_ref_model m, virtual c2c_lane_if lane[2],
                       string name, bit own_only = 0);
    longint unsigned v[2][];
    longint unsigned w0[2][W_NUM];
    longint unsigned w[2][W_NUM];
    longint unsigned sb0[2][c2c_cnt_expect::SB_NUM];
    longint unsigned sb1[2][c2c_cnt_expect::SB_NUM];
    cnt_grid_t g0[2];
    cnt_grid_t g1[2];
    int unsigned n;
    string words;
    for (int e = 0; e < 2; e++) begin
      if (!programmed[e]) $fatal(1, "%s: counters of end %0d never programmed", name, e);
    end
    wire_since_clear(lane, w0);
    xp.sb_since(sb0);
    for (int d = 0; d < 2; d++) g0[d] = c2c_cnt_wire::grid_now(lane[d]);
    // Both ends read at once: the reads are the cost of the check
    fork
      snapshot(ag[0], 0, own_only, v[0]);
      snapshot(ag[1], 1, own_only, v[1]);
    join
    wire_since_clear(lane, w);
    xp.sb_since(sb1);
    for (int d = 0; d < 2; d++) g1[d] = c2c_cnt_wire::grid_now(lane[d]);
    n = 0;
    if (!own_only) n += compare_link(ag, m, lane, name, v, w0, w, g0, g1);
    n += compare_own(name, v, sb0, sb1);
    if (n == 0) $fatal(1, "%s: no counter predicted", name);
    if (hi_read[0] || hi_read[1]) words = "low and high (a count may have reached 2^32)";
    else words = "low only (no count can have reached 2^32 since the clear)";
    $display("%s: counter words read: %s", name, words);
  endtask

  // The link-layer events of both ends (c2c_cnt_predict) against the snapshot v; returns the
  // values compared.
  function int unsigned compare_link(
      c2c_reg_agent ag[2], c2c_ref_model m, virtual c2c_lane_if lane[2], string name,
      longint unsigned v[2][], longint unsigned w0[2][W_NUM], longint unsigned w[2][W_NUM],
      cnt_grid_t g0[2], cnt_grid_t g1[2]);
    int unsigned t_flit[2];
    bit lanes_quiet;
    bit quiet0;
    int unsigned n;
    int unsigned n_bound;
    int unsigned n_range;
    int unsigned n_lag;
    longint unsigned lag_max;  // the largest lag behind the first view seen, in flits
    string lag_where;
    string aside;
    for (int d = 0; d < 2; d++) begin
      t_flit[d] = lview.flit_time(g0[d], g1[d], w0[d][W_TRAININGS], w[d][W_TRAININGS]);
      $display("%s: end %0d's channel: flit time %0d lane cycles, at most %0d flits %s %0d", name,
               d, t_flit[d], lview.in_flight(lane[d], t_flit[d], 0),
               "between its entry and the receive counters of end", 1 - d);
    end
    for (int d = 0; d < 2; d++) begin
      string moved;
      moved = "";
      for (int i = 0; i < int'(W_NUM); i++) begin
        wire_e k;
        k = wire_e'(i);
        if (w[d][i] != w0[d][i])
          moved = {moved, $sformatf(" %s +%0d", k.name(), w[d][i] - w0[d][i])};
      end
      if (moved != "")
        $display("%s: lane model of end %0d's channel during the snapshot:%s", name, d, moved);
    end
    lanes_quiet = 1;
    quiet0 = 1;
    for (int d = 0; d < 2; d++) begin
      if ((w[d][W_TRAININGS] != 0) || (w[d][W_UNTRACKED] != 0)) lanes_quiet = 0;
      if ((w0[d][W_TRAININGS] != 0) || (w0[d][W_UNTRACKED] != 0)) quiet0 = 0;
    end
    n = 0;
    n_bound = 0;
    n_range = 0;
    n_lag = 0;
    lag_max = 0;
    lag_where = "";
    aside = "";
    for (int e = 0; e < 2; e++) begin
      foreach (plan.what[c]) begin
        bit known0, known;
        bit at_least0, at_least;
        int lag0, lag;
        string why;
        longint unsigned want0, want;
        longint unsigned fly;
        if (plan.own(c)) continue;
        want0 = pred.predict(plan.what[c], plan.vc[c], e, m, ag, w0[e], w0[1-e], quiet0, known0,
                             at_least0, lag0, why);
        want = pred.predict(plan.what[c], plan.vc[c], e, m, ag, w[e], w[1-e], lanes_quiet, known,
                            at_least, lag, why);
        if (!known0 || !known) continue;
        n++;
        // Flits of the far channel in flight at w0: end e has not counted them yet
        fly = 0;
        if (plan.what[c] inside {P_TX_DATA, P_TX_CTRL, P_ACK_SENT, P_NACK_SENT, P_REPLAY_FLIT,
                                 P_REPLAY}) begin
          // Flits of end e's own channel seen at its entry and not yet in e's transmit counts
          fly = lview.tx_in_flight(t_flit[e]);
          if (fly > want0) fly = want0;
        end else if (lag0 >= 0) begin
          fly = lview.in_flight(lane[1-e], t_flit[1-e], lag0);
          if (fly > want0) fly = want0;
          n_lag++;
          if ((v[e][c] < want0) && ((want0 - v[e][c]) > lag_max)) begin
            lag_max   = want0 - v[e][c];
            lag_where = $sformatf("end %0d %s, at most %0d", e, plan.cname(c), fly);
          end
        end
        if (at_least0 || at_least) begin
          n_bound++;
          if (v[e][c] < (want0 - fly)) begin
            $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the bench predicts %s%0d",
                   name, e, c, plan.cname(c), plan.code[c], v[e][c], "at least ", want0 - fly);
          end
        end else begin
          longint unsigned lo, hi;
          string span;
          lo   = ((want0 < want) ? want0 : want) - fly;
          hi   = (want0 < want) ? want : want0;
          span = "";
          if (lo != hi) begin
            n_range++;
            span = $sformatf(" to %0d (%0d in flight at w0, %0d during the snapshot)", hi, fly,
                             hi - lo - fly);
          end
          if ((v[e][c] < lo) || (v[e][c] > hi)) begin
            $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the bench predicts %0d%s",
                   name, e, c, plan.cname(c), plan.code[c], v[e][c], lo, span);
          end
        end
      end
    end
    // Every event of the list, planned or not (VC 0 for the per-VC ones): those the bench
    // cannot predict in this run, with the reason
    for (int e = 0; e < 2; e++) begin
      for (int p = P_MSG_IN; p <= CNT_LINK_LAST; p++) begin
        bit known;
        bit at_least;
        int lag;
        string why;
        pred_e ev;
        ev = pred_e'(p);
        void'(pred.predict(ev, 0, e, m, ag, w0[e], w0[1-e], quiet0, known, at_least, lag, why));
        if (known) begin
          void'(
              pred.predict(ev, 0, e, m, ag, w[e], w[1-e], lanes_quiet, known, at_least, lag, why));
        end
        if (!known) aside = {aside, $sformatf(" end %0d %s (%s);", e, ev.name(), why)};
      end
    end
    $display("%s: %0d counter values of %0d counters per end match the bench's predictions %s",
             name, n, plan.size(),
             $sformatf("(%0d of them lower bounds, %0d ranges, %0d allowing for flits in flight)",
                       n_bound, n_range, n_lag));
    if (lag_where != "") begin
      $display("%s: largest receive count behind the first view: %0d flits (%s)", name, lag_max,
               lag_where);
    end
    if (aside != "") $display("%s: events not predicted in this run:%s", name, aside);
    return n;
  endfunction

  // The tests' own events of both ends (c2c_cnt_expect) against the snapshot v, the sideband
  // frames since the clear at the two views sb0 and sb1; returns the values compared. Every
  // value is printed with its prediction, one line per end.
  function int unsigned compare_own(string name, longint unsigned v[2][],
                                    longint unsigned sb0[2][c2c_cnt_expect::SB_NUM],
                                    longint unsigned sb1[2][c2c_cnt_expect::SB_NUM]);
    int unsigned n;
    n = 0;
    for (int e = 0; e < 2; e++) begin
      string line;
      line = "";
      foreach (plan.what[c]) begin
        longint unsigned lo, hi;
        bit known;
        string why;
        if (!plan.own(c)) continue;
        xp.predict(c, e, t_clear[e], sb0, sb1, lo, hi, known, why);
        if (!known) begin
          $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, no prediction: %s", name, e,
                 c, plan.cname(c), plan.code[c], v[e][c], why);
        end
        if ((v[e][c] < lo) || (v[e][c] > hi)) begin
          $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the bench predicts %0d%s (%s)",
                 name, e, c, plan.cname(c), plan.code[c], v[e][c], lo, (lo == hi) ? "" : $sformatf
                 (" to %0d", hi), why);
        end
        n++;
        if (lo == hi) line = {line, $sformatf(" %s %0d;", plan.cname(c), v[e][c])};
        else line = {line, $sformatf(" %s %0d in %0d..%0d;", plan.cname(c), v[e][c], lo, hi)};
      end
      if (line != "") $display("%s: end %0d, own events as predicted:%s", name, e, line);
    end
    return n;
  endfunction
endclass
