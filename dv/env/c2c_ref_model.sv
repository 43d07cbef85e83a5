// c2c_ref_model: transaction-level reference model of two gys_c2c instances back to back,
// written from the specification. It predicts, per direction and VC, the messages the far end
// must deliver and their order (each exactly once), the slots each VC consumes (and so the
// credit balance at quiescence), and the replay count when the test fixes the errors it
// injects. The scoreboard functions compare the design's deliveries against it; while log_on it
// keeps the messages' core-domain events per end for the trace check.
class c2c_ref_model;
  localparam int unsigned MAX_VCS = gys_cfg_pkg::MAX_VCS;
  // Data flit slots (flit format: slots 0 to 14), and in FEC mode (Forward error correction:
  // slot 14 holds no data, its room taken by the parity)
  localparam int unsigned SLOTS_PER_FLIT = 15;
  localparam int unsigned SLOTS_PER_FLIT_FEC = 14;
  localparam int unsigned FLIT_BLOCKS = 32;  // 64-bit blocks of a flit over the lanes

  c2c_msg expected[2][MAX_VCS][$];
  longint unsigned sent_msgs[2][MAX_VCS];
  longint unsigned sent_slots[2][MAX_VCS];
  longint unsigned delivered[2][MAX_VCS];
  int unsigned num_vcs;
  real latency_min_ps;
  real latency_max_ps;
  longint unsigned latency_samples;
  bit quiet;  // print nothing per message
  // The latency samples end at the last beat's handshake (fabric in to the far TLAST) instead
  // of the first beat's TVALID; kept across clear().
  bit latency_to_last;
  // Error episodes the test caused per direction: flits corrupted far enough apart that each
  // opens its own episode at the receiver.
  int unsigned episodes[2];
  // Set by a test whose errors the model cannot count (random bit errors): the replay check
  // then asks only for at least one replay run and no run without a cause.
  bit unpredicted_errors;
  // Set with unpredicted_errors when a lane dies: the flits lost in the retrain come back by
  // the resynchronization's replay, without a CRC error being needed.
  bit lane_loss;
  // Cover points of the delivered traffic, per direction: VC x size in slots x poison. Counted
  // here because Verilator's covergroups report no coverage to the bench.
  longint unsigned cov_msg[2][MAX_VCS][gys_pkg::MSG_MAX_SLOTS+1][2];
  // --- injections through the INJ registers (register verification) ---
  // Set by a test that injects through the INJ block: the timer expiries are predicted too.
  bit inj_predicted;
  // Per direction: NACKs the receiver suppressed (INJ NACK_DROP), each answered by one
  // replay-timer expiry at the sender instead; timer expiries predicted in all.
  int unsigned nack_drops[2];
  int unsigned pred_timer[2];
  // Messages of a VC that an INJ POISON may have poisoned on the way (exactly that many must
  // arrive poisoned although sent clean).
  int unsigned poison_allow[2][MAX_VCS];
  // --- end injections ---
  // ---- Lane repair and link-layer races ----
  // Replay-timer expiries the test causes per direction (a lost NACK, or a corrupted first
  // replayed flit that keeps the episode open): each is one more replay run.
  int unsigned timer_episodes[2];
  // Most credit a sender may hold for one VC: what the far receive buffer holds, in slots, and
  // at most 1023 (the cumulative counts are modulo 2048).
  int unsigned credit_limit;
  c2c_coverage cov;  // covergroups of the delivered traffic, set by the environment
  // Where the messages each end sends are delivered: dest[d] is the direction key whose
  // monitor must see them (d itself normally; 1 for end A's messages in A's near-end
  // loopback, where A's own masters deliver them). Slots stay counted at the sender.
  int unsigned dest[2];
  // While log_on, per end: the core-domain events the traffic gives at that end, as trace
  // entries (code, count, time of the handshake): MSG_IN and SLOTS_IN where the last beat of
  // a message is accepted, MSG_OUT where the last beat is delivered.
  bit log_on;
  logic [8:0] log_code[2][$];
  int unsigned log_count[2][$];
  realtime log_t[2][$];
  // The link's mode: FEC on (both ends offer it) packs at most SLOTS_PER_FLIT_FEC slots in a
  // data flit. Kept across clear(): the environment sets it before each link comes up.
  bit fec_mode;
  int unsigned slots_per_flit;
  // Slots each VC had sent at the last link reset without a block reset (the credit counts
  // restart there, the message and slot counts do not).
  longint unsigned slots_at_link_reset[2][MAX_VCS];
  // Cut-through: messages aborted per direction and VC (abort beats the egress monitors saw
  // and c2c_ct_check allowed), the prediction of the RXB_ABORT events.
  longint unsigned aborted_msgs[2][MAX_VCS];
  // Link reset under traffic: while lossy, a message accepted (first beat) before loss_until
  // may be lost whole with the flits the link reset loses, or ended by the receiving end
  // (an abort beat, or delivered poisoned with its first slots only); a delivered message must
  // still equal exactly one message of its VC, whole and in order, and every message accepted
  // after loss_until must arrive. Per direction and VC: messages lost (one ended by an abort
  // beat included), of them ended by an abort beat, messages ended poisoned (delivered, as the
  // receiving end counts them), and the slots delivered whole.
  bit lossy;
  realtime loss_until;
  longint unsigned lost[2][MAX_VCS];
  longint unsigned ended_abort[2][MAX_VCS];
  longint unsigned ended_poison[2][MAX_VCS];
  longint unsigned delivered_slots[2][MAX_VCS];

  function new(int unsigned num_vcs);
    this.num_vcs = num_vcs;
    credit_limit = 1023;
    quiet = 1;
    latency_to_last = 0;
    set_fec(0);
    clear();
  endfunction

  function void set_fec(bit on);
    fec_mode = on;
    slots_per_flit = on ? SLOTS_PER_FLIT_FEC : SLOTS_PER_FLIT;
  endfunction

  // A link reset of both ends with nothing in flight: the credit unit's cumulative counts
  // start again from zero.
  function void link_reset();
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < MAX_VCS; v++) slots_at_link_reset[d][v] = sent_slots[d][v];
    end
  endfunction

  // Most messages of msg_slots slots per lane cycle one direction can carry at lanes lanes:
  // a flit of FLIT_BLOCKS blocks takes FLIT_BLOCKS / lanes lane cycles and holds
  // slots_per_flit slots, and messages run on from one flit into the next.
  function real peak_msg_rate(int unsigned msg_slots, int unsigned lanes);
    return real'(slots_per_flit) / real'(msg_slots) / (real'(FLIT_BLOCKS) / real'(lanes));
  endfunction

  // Data flits by TYPE (slots used) that one direction carried: none above the packing limit.
  function void check_flit_types(int unsigned dir, longint unsigned type_seen[16]);
    for (int t = slots_per_flit + 1; t < 16; t++) begin
      if (type_seen[t] != 0) begin
        $fatal(1, "dir %0d: %0d data flits with %0d slots, at most %0d in %s mode", dir,
               type_seen[t], t, slots_per_flit, fec_mode ? "FEC" : "plain");
      end
    end
  endfunction

  // Block reset of both ends: nothing in flight survives.
  function void clear();
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < MAX_VCS; v++) begin
        expected[d][v].delete();
        sent_msgs[d][v] = 0;
        sent_slots[d][v] = 0;
        delivered[d][v] = 0;
        slots_at_link_reset[d][v] = 0;
        aborted_msgs[d][v] = 0;
        lost[d][v] = 0;
        ended_abort[d][v] = 0;
        ended_poison[d][v] = 0;
        delivered_slots[d][v] = 0;
        for (int n = 0; n <= gys_pkg::MSG_MAX_SLOTS; n++) begin
          cov_msg[d][v][n][0] = 0;
          cov_msg[d][v][n][1] = 0;
        end
      end
    end
    dest[0] = 0;
    dest[1] = 1;
    log_on = 0;
    lossy = 0;
    loss_until = 0;
    latency_min_ps = 1.0e30;
    latency_max_ps = 0.0;
    latency_samples = 0;
    episodes[0] = 0;
    episodes[1] = 0;
    timer_episodes[0] = 0;
    timer_episodes[1] = 0;
    unpredicted_errors = 0;
    lane_loss = 0;
    // --- injections ---
    inj_predicted = 0;
    for (int d = 0; d < 2; d++) begin
      nack_drops[d] = 0;
      pred_timer[d] = 0;
      for (int v = 0; v < MAX_VCS; v++) poison_allow[d][v] = 0;
    end
    // --- end injections ---
  endfunction

  function void log(int unsigned e, logic [8:0] code, int unsigned count);
    if (!log_on) return;
    log_code[e].push_back(code);
    log_count[e].push_back(count);
    log_t[e].push_back($realtime);
  endfunction

  function void sent(int unsigned dir, c2c_msg m);
    log(dir, 9'h040 + 9'(m.vc), 1);
    log(dir, 9'h048 + 9'(m.vc), m.slots());
    expected[dest[dir]][m.vc].push_back(m);
    sent_msgs[dest[dir]][m.vc]++;
    sent_slots[dir][m.vc] += m.slots();
  endfunction

  virtual function void received(int unsigned dir, c2c_msg m);
    c2c_msg e;
    string  d;
    if (m.vc >= num_vcs) $fatal(1, "dir %0d: delivery on VC %0d, beyond the VCs", dir, m.vc);
    if (expected[dir][m.vc].size() == 0) begin
      $fatal(1, "dir %0d vc %0d: unexpected message (duplicate or invented): %0d bytes", dir, m.vc,
             m.nbytes);
    end
    if (lossy && lossy_take(dir, m)) return;
    e = expected[dir][m.vc].pop_front();
    // --- injections: a clean message poisoned by INJ POISON counts against the allowance ---
    if (!e.poison && m.poison && (poison_allow[dir][m.vc] != 0)) begin
      e.poison = 1;
      poison_allow[dir][m.vc]--;
    end
    // --- end injections ---
    d = e.diff(m);
    if (d != "")
      $fatal(
          1, "dir %0d vc %0d: %s differs from expected %s: %s", dir, m.vc, m.sprint(), e.sprint(), d
      );
    delivered[dir][m.vc]++;
    delivered_slots[dir][m.vc] += m.slots();
    log(1 - dir, 9'h070 + 9'(m.vc), 1);
    cov_msg[dir][m.vc][m.slots()][m.poison]++;
    if (cov != null) cov.sample_msg(dir, m.vc, m.slots(), m.poison);
    if (m.t_valid > e.t_accept) begin
      real lat;
      lat = (latency_to_last ? m.t_last : m.t_valid) - e.t_accept;
      if (lat < latency_min_ps) latency_min_ps = lat;
      if (lat > latency_max_ps) latency_max_ps = lat;
      latency_samples++;
    end
    if (!quiet) $display("[%0t] dir %0d delivered %s", $time, dir, m.sprint());
  endfunction

  // Whether the first n bytes of data are those of message e (n at most its length).
  function bit is_prefix(c2c_msg e, byte unsigned data[], int unsigned n);
    if (n > e.nbytes) return 0;
    for (int i = 0; i < int'(n); i++) if (data[i] != e.data[i]) return 0;
    return 1;
  endfunction

  // The messages of VC v of direction dir ahead of position j may be lost: each was accepted
  // before loss_until; they are taken off as lost.
  function void lose_ahead(int unsigned dir, int unsigned v, int j, string what);
    for (int i = 0; i < j; i++) begin
      c2c_msg x;
      x = expected[dir][v].pop_front();
      if (x.t_accept >= loss_until) begin
        $fatal(1, "dir %0d vc %0d: %s %s, but %s (accepted at %0t) was never delivered %s %0t",
               dir, v, what, "arrived", x.sprint(), x.t_accept,
               "although accepted after the link reset ended at", loss_until);
      end
      lost[dir][v]++;
    end
  endfunction

  // While lossy: a delivered message m that is not the head of its VC. It must be one of the
  // messages queued, whole (the ones ahead of it lost: returns 0, the caller takes it), or the
  // first slots of one with TUSER set, which ends it (returns 1). Anything else is not a
  // message that was sent: two messages delivered as one, or a part of one.
  function bit lossy_take(int unsigned dir, c2c_msg m);
    int unsigned v;
    v = m.vc;
    for (int j = 0; j < expected[dir][v].size(); j++) begin
      c2c_msg e;
      e = expected[dir][v][j];
      if (e.diff(m) == "") begin
        lose_ahead(dir, v, j, m.sprint());
        return 0;
      end
      if (m.poison && (e.t_accept < loss_until) && is_prefix(e, m.data, m.nbytes)) begin
        lose_ahead(dir, v, j, m.sprint());
        void'(expected[dir][v].pop_front());
        ended_poison[dir][v]++;
        delivered[dir][v]++;
        log(1 - dir, 9'h070 + 9'(v), 1);
        $display(
            "[%0t] dir %0d vc %0d: %0d of %0d bytes of %s delivered poisoned (ended by the %s)",
            $time, dir, v, m.nbytes, e.nbytes, e.sprint(), "link reset");
        return 1;
      end
    end
    $fatal(1, "dir %0d vc %0d: delivered %s (TUSER %0b) is no message sent on the VC: %s %s", dir,
           v, m.sprint(), m.poison,
           "two messages delivered as one, or a part of one without poison;",
           $sformatf("the VC's next expected is %s",
                     (expected[dir][v].size() != 0) ? expected[dir][v][0].sprint() : "none"));
    return 1;
  endfunction

  // While lossy: an abort beat on VC v of direction dir after the bytes data of a message:
  // they must begin one of the messages queued that was accepted before loss_until, which it
  // ends (lost); the ones ahead of it are lost.
  function void lossy_abort(int unsigned dir, int unsigned v, byte unsigned data[$]);
    byte unsigned b[];
    b = new[data.size()];
    foreach (data[i]) b[i] = data[i];
    for (int j = 0; j < expected[dir][v].size(); j++) begin
      c2c_msg e;
      e = expected[dir][v][j];
      if ((e.t_accept < loss_until) && (b.size() < e.nbytes) && is_prefix(e, b, b.size())) begin
        lose_ahead(dir, v, j, "an abort beat");
        void'(expected[dir][v].pop_front());
        lost[dir][v]++;
        ended_abort[dir][v]++;
        note_abort(dir, v);
        $display("[%0t] dir %0d vc %0d: %s ended by an abort beat after %0d bytes", $time, dir, v,
                 e.sprint(), b.size());
        return;
      end
    end
    $fatal(1, "dir %0d vc %0d: abort beat after %0d bytes that begin no message %s", dir, v,
           b.size(), "accepted before the link reset");
  endfunction

  // Messages lost, ended by an abort beat and ended poisoned, of direction dir over its VCs.
  function void loss_counts(int unsigned dir, output longint unsigned n_lost,
                            output longint unsigned n_abort, output longint unsigned n_poison);
    n_lost   = 0;
    n_abort  = 0;
    n_poison = 0;
    for (int v = 0; v < int'(num_vcs); v++) begin
      n_lost += lost[dir][v];
      n_abort += ended_abort[dir][v];
      n_poison += ended_poison[dir][v];
    end
  endfunction

  // A cut-through abort on VC vc of direction dir: the message stays expected.
  function void note_abort(int unsigned dir, int unsigned vc);
    aborted_msgs[dir][vc]++;
  endfunction

  // Bins of the cover points hit in both directions, of all bins for the configuration.
  function void coverage(output int unsigned hit, output int unsigned all);
    hit = 0;
    all = 0;
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(num_vcs); v++) begin
        for (int s = gys_pkg::MSG_MIN_SLOTS; s <= gys_pkg::MSG_MAX_SLOTS; s++) begin
          for (int p = 0; p < 2; p++) begin
            all++;
            if (cov_msg[d][v][s][p] != 0) hit++;
          end
        end
      end
    end
  endfunction

  function longint unsigned outstanding(int unsigned dir);
    longint unsigned n;
    n = 0;
    for (int v = 0; v < int'(num_vcs); v++) n += expected[dir][v].size();
    return n;
  endfunction

  function longint unsigned total_delivered(int unsigned dir);
    longint unsigned n;
    n = 0;
    for (int v = 0; v < int'(num_vcs); v++) n += delivered[dir][v];
    return n;
  endfunction

  // Counts must balance at the end: every message sent was delivered once.
  function void check_counts();
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(num_vcs); v++) begin
        if (delivered[d][v] + lost[d][v] != sent_msgs[d][v]) begin
          $fatal(1, "dir %0d vc %0d: %0d sent, %0d delivered, %0d lost", d, v, sent_msgs[d][v],
                 delivered[d][v], lost[d][v]);
        end
      end
    end
  endfunction

  // At quiescence the sender's available credit for VC v equals the receiver's cumulative
  // grant minus the slots the model says were sent, modulo 2048.
  function void check_credit(int unsigned dir, logic [gys_pkg::CREDIT_W-1:0] sender_avail[],
                             logic [gys_pkg::CREDIT_W-1:0] receiver_grant[]);
    for (int v = 0; v < int'(num_vcs); v++) begin
      logic [gys_pkg::CREDIT_W-1:0] want;
      longint unsigned slots;
      slots = sent_slots[dir][v] - slots_at_link_reset[dir][v];
      want  = receiver_grant[v] - gys_pkg::CREDIT_W'(slots);
      if (sender_avail[v] != want) begin
        $fatal(1, "dir %0d vc %0d: credit balance: sender has %0d available, %s %0d - %0d = %0d",
               dir, v, sender_avail[v], "grant minus slots sent", receiver_grant[v], slots, want);
      end
    end
  endfunction
  // The sender's available credit of a VC never exceeds what the far buffer holds: called
  // every lane cycle while the link runs.
  function void check_credit_bound(int unsigned dir, int unsigned vc, longint unsigned avail);
    if (avail > credit_limit) begin
      $fatal(1, "dir %0d vc %0d: sender holds %0d slots of credit, beyond the %0d the far %s", dir,
             vc, avail, credit_limit, "buffer can hold");
    end
  endfunction

  // Go-back-N prediction per direction: each episode is one NACK from the receiver and one
  // replay run at the sender; with no errors, no NACK, no replay and no duplicate flit.
  function void check_replays(int unsigned dir, longint unsigned nacks_sent,
                              longint unsigned replays, longint unsigned dups,
                              longint unsigned crc_errs, longint unsigned timer_expiries,
                              longint unsigned retrains);
    if (unpredicted_errors) begin
      // Every replay run answers a NACK, a replay-timer expiry or a retrain; a NACK answers a
      // CRC error or a sequence gap, so some CRC errors must have been seen.
      if (!lane_loss && (replays == 0)) begin
        $fatal(1, "dir %0d: bit errors injected but no replay", dir);
      end
      if (replays > nacks_sent + timer_expiries + retrains) begin
        $fatal(1, "dir %0d: %0d replay runs for %0d NACKs, %0d timer expiries, %0d retrains", dir,
               replays, nacks_sent, timer_expiries, retrains);
      end
      if (!lane_loss && (crc_errs == 0)) begin
        $fatal(1, "dir %0d: bit errors injected but no CRC error seen", dir);
      end
      return;
    end
    // --- injections: a suppressed NACK is not sent; the timer answers it ---
    if (inj_predicted) begin
      for (int v = 0; v < int'(num_vcs); v++) begin
        if (poison_allow[dir][v] != 0) begin
          $fatal(1, "dir %0d vc %0d: %0d injected poisons never seen at the far end", dir, v,
                 poison_allow[dir][v]);
        end
      end
    end
    if (nacks_sent != episodes[dir] - nack_drops[dir]) begin
      $fatal(1, "dir %0d: receiver sent %0d NACKs, the model predicts %0d", dir, nacks_sent,
             episodes[dir] - nack_drops[dir]);
    end
    // --- end injections ---
    // A NACK or a timer expiry starts a replay run; a NACK during a run restarts it, which
    // is a run of its own.
    if (replays != episodes[dir] + timer_episodes[dir]) begin
      $fatal(1, "dir %0d: sender replayed %0d times, the model predicts %0d", dir, replays,
             episodes[dir] + timer_episodes[dir]);
    end
    // Timer expiries: the extra runs above, and one for each suppressed NACK (its episode's
    // replay run is started by the timer instead of the NACK).
    if (timer_expiries != timer_episodes[dir] + pred_timer[dir]) begin
      $fatal(1, "dir %0d: %0d replay-timer expiries, the model predicts %0d", dir, timer_expiries,
             timer_episodes[dir] + pred_timer[dir]);
    end
    if ((episodes[dir] == 0) && (dups != 0)) begin
      $fatal(1, "dir %0d: %0d duplicate flits in a run without errors", dir, dups);
    end
  endfunction
endclass
