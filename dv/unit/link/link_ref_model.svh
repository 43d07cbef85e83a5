// link_ref_model: reference model of one direction, written from the protocol page. The
// sender half follows the sending end's go-back-N: SEQ assignment, the outstanding window,
// ACK forward moves (seq_fwd), replay runs from the oldest outstanding flit on a NACK, a timer
// expiry or a retrain, the replay timer and the replay count. The receiver half applies the
// receiver rules to the flits as they reach the far end: CRC, E = L + 1, gap, duplicate,
// error episodes with one NACK each, ACK and credit forward moves. Inputs are only what the
// channel carries; the design's event outputs are compared against it.
class link_ref_model;

  typedef struct {
    int unsigned     ack;
    bit              nack;
    bit              opt;   // data flit before i_init_done: the design may or may not report it
    longint unsigned t;
  } ackv_t;

  typedef struct {
    int unsigned     seq;
    longint unsigned t;
  } acc_t;

  typedef struct {
    bit [127:0]      fields;
    longint unsigned t;
  } init_t;

  typedef struct {
    longint unsigned t;
    int unsigned     v;
  } hist_t;

  geom_t g;
  string name;
  link_scoreboard sb;
  flit_t null_f;

  // Tuning values and tolerances (lane cycles)
  int unsigned replay_timer = 1024;
  int unsigned replay_limit = 4;
  int unsigned lead;  // design may act this much before the channel shows it
  int unsigned lag;  // design may see a delivered flit this much later
  int unsigned rep_bound;  // cause to first replayed row
  bit strict_retrain = 1'b0;
  bit fec = 1'b0;  // receiver in FEC mode: a data flit of TYPE 15 has a bad slot code

  // ---------------- receiver (far end) ----------------
  int unsigned L = 1023;
  bit episode = 1'b0;
  int unsigned R[MAX_VCS];
  hist_t l_hist[$];
  hist_t r_hist[MAX_VCS][$];
  ackv_t exp_ackv[$];
  acc_t exp_acc[$];
  init_t exp_init[$];
  int unsigned r_acc, r_crc, r_gap, r_dup, r_episode, r_bad, r_preinit, r_good, r_init, r_other;
  int unsigned r_nack_flits;
  int unsigned r_bad_slot;
  int unsigned r_unc;  // error events just before a receiver reset: the design may lose them
  longint unsigned evt_t[$];
  // CRC failures that reached the receiver before it was seen initialized: the receiver
  // decides them two cycles after their last row, with the initialization of that cycle.
  longint unsigned crc_pend[$];
  // CRC-good flits that reached the receiver before it was seen initialized. Before the
  // link-init handshake the receiver takes no credit (the flit may be of the far end's old
  // link session, with counts from before its reset: unit page of gys_rx_check, choices where
  // the specification is silent); it decides a flit two cycles after its last row, so the
  // counts are taken then if it is initialized by that cycle.
  flit_t cred_pend_f[$];
  longint unsigned cred_pend_t[$];

  // ---------------- sender (near end) ----------------
  int unsigned next_new = 0;
  int unsigned A = 1023;
  flit_t sent_body[int unsigned];
  flit_t old_body[int unsigned];  // sent before a sender reset, still in flight
  bit use_old = 1'b0;  // sender reset, receiver not yet
  bit in_run = 1'b0;
  int unsigned run_next = 0;
  bit pend_nack = 1'b0;
  longint unsigned pend_nack_t = 0;  // the latest NACK pending
  longint unsigned pend_nack_first_t = 0;  // the first NACK pending
  // A NACK the design may or may not have taken before its framer decision: received with
  // nothing outstanding while a new flit was being started, or received during a replay when
  // the flit that follows on the wire is both the next of the replay and the oldest still
  // outstanding (the restart and the continuation send the same flit). A replay start from
  // the oldest is then allowed, not required, and may be counted by the design.
  bit pend_nack_opt = 1'b0;
  longint unsigned pend_nack_opt_t = 0;
  bit pend_timer = 1'b0;
  longint unsigned pend_timer_t = 0;
  bit pend_resync = 1'b0;
  longint unsigned pend_resync_t = 0;
  // The replay after a retrain made needless by an ACK that released every outstanding flit:
  // the design may have decided its first flit before it took that ACK.
  bit resync_rel = 1'b0;
  longint unsigned resync_rel_t = 0;
  longint unsigned last_progress_t = 0;
  hist_t a_hist[$];  // A before each recent update
  int unsigned tmr = 0;
  int unsigned rep_cnt = 0;
  bit skip_cnt = 1'b0;
  longint unsigned new_total = 0;
  int unsigned s_new, s_replayed, s_runs, s_nack_rcvd, s_timer, s_retrain_req, s_wrap_runs;
  int unsigned s_nack_in_replay, s_runs_nack, s_runs_timer, s_runs_resync;
  int unsigned s_resync_acked;  // retrains whose outstanding flits ACKs released before a replay
  // NACKs received just before a link reset of this end: the design may lose their event.
  int unsigned s_nack_unc;
  int unsigned s_runs_amb;  // replay starts the design may count on top of s_runs
  longint unsigned nack_t[$];
  longint unsigned lat_n, lat_sum, lat_min, lat_max;

  function new(geom_t g_i, string name_i, link_scoreboard sb_i);
    g = g_i;
    name = name_i;
    sb = sb_i;
    null_f = link_crc::null_flit();
    lead = 3 * g.rows + 24;
    lag = 3 * g.rows + 24;
    rep_bound = 4 * g.rows + 40;
    reset_src(0);
    reset_dst(0);
    clear_counts();
  endfunction

  function void clear_counts();
    r_acc = 0;
    r_crc = 0;
    r_gap = 0;
    r_dup = 0;
    r_episode = 0;
    r_bad = 0;
    r_preinit = 0;
    r_good = 0;
    r_init = 0;
    r_other = 0;
    r_nack_flits = 0;
    r_bad_slot = 0;
    r_unc = 0;
    s_new = 0;
    s_replayed = 0;
    s_runs = 0;
    s_nack_rcvd = 0;
    s_nack_unc = 0;
    s_runs_amb = 0;
    s_timer = 0;
    s_retrain_req = 0;
    s_wrap_runs = 0;
    s_nack_in_replay = 0;
    s_runs_nack = 0;
    s_runs_timer = 0;
    s_runs_resync = 0;
    s_resync_acked = 0;
    lat_n = 0;
    lat_sum = 0;
    lat_min = 64'hFFFF_FFFF;
    lat_max = 0;
  endfunction

  function void reset_dst(longint unsigned t);
    hist_t h;
    // Flits received but not yet reported are lost in the reset: not expected any more.
    r_acc -= exp_acc.size();
    r_init -= exp_init.size();
    foreach (evt_t[i]) if (evt_t[i] + 16 >= t) r_unc++;
    evt_t.delete();
    crc_pend.delete();
    cred_pend_f.delete();
    cred_pend_t.delete();
    L = 1023;
    episode = 1'b0;
    old_body.delete();
    use_old = 1'b0;
    exp_ackv.delete();
    exp_acc.delete();
    exp_init.delete();
    l_hist.delete();
    h.t = t;
    h.v = L;
    l_hist.push_back(h);
    for (int v = 0; v < MAX_VCS; v++) begin
      R[v] = 0;
      r_hist[v].delete();
      h.v = 0;
      r_hist[v].push_back(h);
    end
  endfunction

  function void reset_src(longint unsigned t);
    next_new = 0;
    A = 1023;
    old_body = sent_body;
    use_old = 1'b0;  // set by the bench when the receiving end stays initialized
    sent_body.delete();
    in_run = 1'b0;
    pend_nack = 1'b0;
    pend_nack_opt = 1'b0;
    pend_timer = 1'b0;
    pend_resync = 1'b0;
    resync_rel = 1'b0;
    a_hist.delete();
    tmr = 0;
    rep_cnt = 0;
    skip_cnt = 1'b0;
    new_total = 0;
    last_progress_t = t;
    foreach (nack_t[i]) if (nack_t[i] + 16 >= t) s_nack_unc++;
    nack_t.delete();
  endfunction

  // Value of a history at time tau, and whether it held val at some time in [t0, t1].
  static function bit hist_has(ref hist_t h[$], input int unsigned val, input longint unsigned t0,
                               input longint unsigned t1);
    int unsigned at_t0;
    bit          have;
    have  = 1'b0;
    at_t0 = 0;
    foreach (h[i]) begin
      if (h[i].t <= t0) begin
        at_t0 = h[i].v;
        have  = 1'b1;
      end else if (h[i].t <= t1) begin
        if (h[i].v == val) return 1'b1;
      end
    end
    return have && (at_t0 == val);
  endfunction

  static function void hist_push(ref hist_t h[$], input longint unsigned t, input int unsigned v);
    hist_t x;
    x.t = t;
    x.v = v;
    h.push_back(x);
    while (h.size() > 2 && h[1].t + HIST_DEPTH < t) void'(h.pop_front());
  endfunction

  function void prune(longint unsigned t);
    while (evt_t.size() > 0 && evt_t[0] + 64 < t) void'(evt_t.pop_front());
  endfunction

  function int unsigned outstanding();
    return seq_diff(next_new, seq_add(A, 1));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Receiver: a complete flit reached the far gys_rx_check (last row in cycle t). Returns 1
  // when the flit is CRC-good, not null and not bad: its ACK then goes to the far end's sender.
  // ---------------------------------------------------------------------------------------
  function bit rx_flit(flit_t f, longint unsigned t, bit init_done);
    fkind_e      k;
    ackv_t       a;
    int unsigned seq;
    int unsigned e;
    int unsigned d;
    if (!link_crc::good(f)) begin
      evt_t.push_back(t);
      r_crc++;
      // Before the link-init handshake the far end has sent no data flit of this link
      // session, so nothing can be missing: a CRC failure opens no episode and asks no NACK.
      if (init_done) open_episode();
      else crc_pend.push_back(t + 2);
      return 1'b0;
    end
    k = link_channel::classify(f);
    if (k == FK_NULL) begin
      if (f != null_f) begin
        evt_t.push_back(t);
        r_bad++;
      end
      return 1'b0;
    end
    if (k != FK_DATA) begin
      if ((k == FK_BAD) || (f[14:8] != 0) || (f[95:25] != 0) || ((k == FK_INIT) && (f_init_cfg(
              f
          ) != g.cfg_id))) begin
        evt_t.push_back(t);
        r_bad++;
        return 1'b0;
      end
    end
    r_good++;
    a.ack = f_ack(f);
    a.nack = (k == FK_NACK);
    a.opt = (k != FK_INIT) && !init_done;  // before the handshake: may be ignored
    a.t = t;
    exp_ackv.push_back(a);
    if (k == FK_NACK) r_nack_flits++;
    // Credit forward moves; the far end's o_fe_credit may follow any of these values (the
    // credit sources check that it ends equal to the grants)
    if (init_done) take_flit_credit(f, t);
    else begin
      cred_pend_f.push_back(f);
      cred_pend_t.push_back(t + 2);
    end
    if (k == FK_INIT) begin
      init_t x;
      x.fields = f[351:224];
      x.t = t;
      exp_init.push_back(x);
      r_init++;
    end else if (k != FK_RESYNC) begin
      // The other flits (neither CK_INIT nor CK_RESYNC, which a far end not yet initialized
      // sends too: protocol page). Before the handshake only CK_INIT flits are reported (any
      // other flit may be one of the far end's old link session): the design may leave these
      // out.
      r_other++;
      if (!init_done) r_preinit++;
    end
    if (k != FK_DATA) return 1'b1;
    if (!init_done) return 1'b1;
    seq = f_seq(f);
    e   = seq_add(L, 1);
    d   = seq_diff(seq, e);
    if (d == 0) begin
      acc_t  x;
      flit_t b;
      if (use_old ? !old_body.exists(seq) : !sent_body.exists(seq))
        link_log::fail($sformatf("%s: accepted SEQ %0d was never sent", name, seq));
      b = use_old ? old_body[seq] : sent_body[seq];
      if (f_body(f) != b)
        link_log::fail($sformatf("%s: accepted SEQ %0d body differs from the sent one", name, seq));
      L = e;
      hist_push(l_hist, t, L);
      episode = 1'b0;
      r_acc++;
      x.seq = seq;
      x.t   = t;
      exp_acc.push_back(x);
      if (fec && f_type(f) == 15) begin
        // Sequenced and acknowledged, its slots dropped as for any bad slot code.
        evt_t.push_back(t);
        r_bad_slot++;
      end else begin
        sb.accept(b, seq, t);
      end
    end else if (d <= 511) begin
      evt_t.push_back(t);
      r_gap++;
      open_episode();
    end else begin
      evt_t.push_back(t);
      r_dup++;
    end
    return 1'b1;
  endfunction

  function void open_episode();
    if (!episode) begin
      episode = 1'b1;
      r_episode++;
    end
  endfunction

  // Each cycle t, with the receiving end's o_init_done of that cycle: a CRC failure received
  // before the handshake is an error if the receiver is initialized when it decides it.
  function void rx_init_tick(longint unsigned t, bit init_done);
    while (crc_pend.size() > 0 && crc_pend[0] <= t) begin
      if (init_done) open_episode();
      void'(crc_pend.pop_front());
    end
    while (cred_pend_t.size() > 0 && cred_pend_t[0] <= t) begin
      if (init_done) take_flit_credit(cred_pend_f[0], t);
      void'(cred_pend_f.pop_front());
      void'(cred_pend_t.pop_front());
    end
  endfunction

  // The credit values of a CRC-good non-null flit: one VC's in a data flit, all in a control
  // flit.
  function void take_flit_credit(flit_t f, longint unsigned t);
    if (link_channel::classify(f) == FK_DATA) take_credit(f_seq(f) % g.num_vcs, f_credit(f), t);
    else for (int unsigned v = 0; v < g.num_vcs; v++) take_credit(v, f_ctl_credit(f, v), t);
  endfunction

  function void take_credit(int unsigned v, int unsigned x, longint unsigned t);
    int unsigned d;
    d = cr_diff(x, R[v]);
    if (d >= 1 && d <= 1023) begin
      R[v] = x;
      hist_push(r_hist[v], t, x);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sender: ACK (and NACK) of a CRC-good flit delivered to the near end in cycle t.
  // ---------------------------------------------------------------------------------------
  function void ack_in(int unsigned a, bit nack, longint unsigned t);
    int unsigned d;
    int unsigned out;
    hist_t       h;
    out = outstanding();
    d   = seq_diff(a, A);
    if (d >= 1 && d <= out) begin
      h.t = t;
      h.v = A;
      a_hist.push_back(h);
      // Released bodies stay: the channel reports a flit once its last row has gone, so a
      // replayed flit may show up just after the ACK that released it.
      A = a;
      rep_cnt = 0;
      tmr = 0;
      last_progress_t = t;
      if (outstanding() == 0) begin
        if (pend_resync) begin
          s_resync_acked++;
          resync_rel   = 1'b1;
          resync_rel_t = t;
        end
        pend_nack   = 1'b0;
        pend_timer  = 1'b0;
        pend_resync = 1'b0;
      end
    end
    while (a_hist.size() > 0 && a_hist[0].t + lag < t) void'(a_hist.pop_front());
    while (nack_t.size() > 0 && nack_t[0] + 64 < t) void'(nack_t.pop_front());
    if (nack) begin
      s_nack_rcvd++;
      nack_t.push_back(t);
      if (outstanding() > 0) begin
        if (in_run) s_nack_in_replay++;
        if (!pend_nack) pend_nack_first_t = t;
        pend_nack   = 1'b1;
        pend_nack_t = t;
      end else begin
        pend_nack_opt   = 1'b1;
        pend_nack_opt_t = t;
      end
    end
  endfunction

  // s is the oldest outstanding flit for some value of A the design may still hold.
  function bit is_oldest(int unsigned s, longint unsigned t);
    if (s == seq_add(A, 1)) return 1'b1;
    foreach (a_hist[i]) if ((a_hist[i].t + lag >= t) && (s == seq_add(a_hist[i].v, 1))) return 1'b1;
    return 1'b0;
  endfunction

  // s is outstanding for some value of A the design may still hold.
  function bit is_out(int unsigned s, longint unsigned t);
    int unsigned lo;
    lo = A;
    foreach (a_hist[i])
    if (a_hist[i].t + lag >= t) begin
      lo = a_hist[i].v;
      break;
    end
    return seq_diff(s, seq_add(lo, 1)) < seq_diff(next_new, seq_add(lo, 1));
  endfunction

  // A data flit left the near end, first row in cycle t.
  function void tx_data(flit_t f, longint unsigned t);
    int unsigned s;
    int unsigned remaining;
    s = f_seq(f);
    if (s == next_new) begin
      // After a retrain every outstanding flit is replayed before any new one (protocol page,
      // retrain): a new SEQ while that replay has not started passes the go-back-N.
      if (pend_resync && (outstanding() > 0))
        link_log::fail($sformatf(
                       "%s: new SEQ %0d sent after a retrain before replaying %0d flits from %0d",
                       name,
                       s,
                       outstanding(),
                       seq_add(
                           A, 1
                       )
                       ));
      if (in_run) begin
        remaining = (seq_diff(run_next, seq_add(A, 1)) < outstanding()) ?
            seq_diff(next_new, run_next) : 0;
        if (remaining > 0)
          link_log::fail($sformatf(
                         "%s: new SEQ %0d sent with %0d flits of the replay (from %0d) not resent",
                         name,
                         s,
                         remaining,
                         run_next
                         ));
        in_run = 1'b0;
      end
      resync_rel = 1'b0;  // a replay decided before the ACK would have come first
      sb.check_new(f, s);
      sent_body[s] = f_body(f);
      if (outstanding() == 0) tmr = 0;
      next_new = seq_add(s, 1);
      s_new++;
      new_total++;
      if (outstanding() > g.depth)
        link_log::fail(
            $sformatf(
            "%s: %0d data flits unacknowledged, replay depth %0d", name, outstanding(), g.depth));
      return;
    end
    if (!sent_body.exists(s) || !is_out(s, t))
      link_log::fail($sformatf(
                     "%s: data flit SEQ %0d is neither the next new one (%0d) nor outstanding",
                     name,
                     s,
                     next_new
                     ));
    if (f_body(f) != sent_body[s])
      link_log::fail($sformatf("%s: replayed SEQ %0d body differs from its first sending", name, s
                     ));
    s_replayed++;
    if (in_run && (s == run_next)) begin
      // The design takes a NACK three cycles after its last row and decides a flit two or
      // more cycles before its first row: from five cycles on it may be the restart.
      if (pend_nack && is_oldest(s, t) && (t >= pend_nack_t + 5)) begin
        pend_nack       = 1'b0;
        pend_nack_opt   = 1'b1;
        pend_nack_opt_t = pend_nack_t;
        s_runs_amb++;
      end
      run_next = seq_add(s, 1);
    end else if (in_run && is_oldest(
            s, t
        ) && !pend_nack && !pend_timer && !pend_resync && (seq_diff(
            s, run_next
        ) < seq_diff(
            next_new, run_next
        ))) begin
      // Flits released during the run skipped: a forward move of the run to the oldest flit
      // still outstanding, anywhere before the next new SEQ.
      run_next = seq_add(s, 1);
    end else begin
      bit keep_nack;
      bit resync_late;
      bit by_resync;  // the replay after a retrain
      // A replay start after a retrain, decided before the ACK that made it needless reached
      // the design (within the receive window of that ACK): counted as the retrain's replay.
      resync_late = !pend_resync && resync_rel && (t < resync_rel_t + lag);
      if (resync_late) begin
        pend_resync = 1'b1;
        s_resync_acked--;
      end
      resync_rel = 1'b0;
      if (!is_oldest(s, t))
        link_log::fail(
            $sformatf(
            "%s: replay starts at SEQ %0d, oldest outstanding is %0d", name, s, seq_add(A, 1)));
      if (!pend_nack && !pend_timer && !pend_resync && !pend_nack_opt)
        link_log::fail($sformatf(
                       "%s: replay from SEQ %0d without a NACK, timer expiry or retrain", name, s));
      // A flit on the wire less than five cycles after a NACK was decided before the design
      // took that NACK: an earlier cause started this replay, and the NACK is still due (a
      // restart from the oldest flit then outstanding).
      keep_nack = pend_nack && (t < pend_nack_t + 5) &&
          ((pend_nack_first_t + 5 <= t) || pend_timer || pend_resync || pend_nack_opt);
      by_resync = 1'b0;
      if (keep_nack) begin
        if (pend_nack_first_t + 5 <= t) s_runs_nack++;
        else if (pend_timer) s_runs_timer++;
        else if (pend_resync) begin
          s_runs_resync++;
          by_resync = 1'b1;
        end else s_runs_nack++;
      end else if (pend_nack) begin
        longint unsigned lat;
        lat = t - pend_nack_t;
        lat_n++;
        lat_sum += lat;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        s_runs_nack++;
      end else if (pend_timer) s_runs_timer++;
      else if (pend_resync) begin
        s_runs_resync++;
        by_resync = 1'b1;
      end else s_runs_nack++;
      pend_nack = keep_nack;
      pend_nack_first_t = pend_nack_t;
      pend_nack_opt = 1'b0;
      pend_timer = 1'b0;
      pend_resync = 1'b0;
      in_run = 1'b1;
      run_next = seq_add(s, 1);
      s_runs++;
      tmr = 0;
      // The replay after a retrain resumes the one before it (protocol page: the count clears
      // at the request and the replay resumes after the retrain): it takes the skip a retrain
      // request left and adds nothing to the count.
      if (by_resync || skip_cnt) skip_cnt = 1'b0;
      else rep_cnt++;
      if (new_total > SEQ_MOD) s_wrap_runs++;
    end
    if (run_next == next_new) in_run = 1'b0;
  endfunction

  // The design's replay timer expired (o_evt_timer_expiry) in cycle t.
  function void timer_expiry(longint unsigned t, bit check);
    s_timer++;
    if (check) begin
      if (tmr + lead < replay_timer)
        link_log::fail(
            $sformatf(
            "%s: replay timer expired after %0d cycles, programmed %0d", name, tmr, replay_timer));
      if (outstanding() == 0 && last_progress_t + lag < t)
        link_log::fail($sformatf("%s: replay timer expired with nothing outstanding", name));
    end
    if (outstanding() > 0) begin
      pend_timer   = 1'b1;
      pend_timer_t = t;
    end
    tmr = 0;
  endfunction

  // The design requested a retrain (o_retrain_req) in cycle t.
  function void retrain_req(longint unsigned t);
    s_retrain_req++;
    if (rep_cnt + 1 < replay_limit)
      link_log::fail(
          $sformatf(
          "%s: retrain requested after %0d replays, limit %0d", name, rep_cnt, replay_limit));
    skip_cnt = (rep_cnt + 1 == replay_limit);
    rep_cnt  = 0;
  endfunction

  // Retrain: the framer stops; a replay in progress ends. At lanes up, CK_RESYNC and a
  // replay of every outstanding flit follow.
  function void retrain_start();
    in_run = 1'b0;
    resync_rel = 1'b0;
    pend_nack = 1'b0;
    pend_nack_opt = 1'b0;
    pend_timer = 1'b0;
    tmr = 0;
  endfunction

  function void retrain_end(longint unsigned t);
    tmr = 0;
    if (outstanding() > 0) begin
      pend_resync   = 1'b1;
      pend_resync_t = t;
    end
  endfunction

  // Per-cycle liveness; run is 1 while the lanes are up, no retrain runs and the end is
  // initialized.
  function void tick(longint unsigned t, bit run);
    if (!run) begin
      tmr = 0;
      return;
    end
    if (outstanding() > 0) tmr++;
    if (pend_nack_opt && (t > pend_nack_opt_t + rep_bound)) pend_nack_opt = 1'b0;
    if (pend_nack && (t > pend_nack_t + rep_bound))
      link_log::fail(
          $sformatf(
          "%s: no replay within %0d cycles of the NACK at %0d", name, rep_bound, pend_nack_t));
    if (pend_timer && (t > pend_timer_t + rep_bound))
      link_log::fail($sformatf(
                     "%s: no replay within %0d cycles of the timer expiry", name, rep_bound));
    if (pend_resync && (t > pend_resync_t + rep_bound + 2 * g.rows))
      link_log::fail($sformatf("%s: no replay after the retrain", name));
    if (tmr > replay_timer + lag)
      link_log::fail($sformatf(
                     "%s: %0d cycles without ACK progress or replay, timer %0d did not expire",
                     name,
                     tmr,
                     replay_timer
                     ));
    if (rep_cnt > replay_limit + (strict_retrain ? 0 : 1))
      link_log::fail($sformatf(
                     "%s: %0d replays without progress and no retrain request", name, rep_cnt));
  endfunction

endclass
