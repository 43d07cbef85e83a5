// tx_pack_model: reference of slot packing (flit format page; gys_flit_pack contract). Takes the
// messages in the order they are handed over (port 0 before port 1) and checks every flit body:
// TYPE 1..15, POISON, slot codes, slot data, zero SEQ/ACK/CREDIT/CRC fields, zero unused slot
// codes and slots; per-VC message order and bytes across flit boundaries; no VC change inside a
// message; and the close rules: a flit closes when full, right after a poisoned message, and
// when no message arrived for flush_timeout cycles (0: at the first cycle without one).
// Close timing is checked from handover cycles: a partial flit that was not closed by poison
// needs at least max(flush_timeout, 1) idle cycles before the next handover; a flit must have
// closed once the packer was ready, without a new message and without a row to send (so the
// close could not wait for the output) for flush_timeout + CLOSE_SLACK cycles.
// FEC mode (FEC page, "FEC mode in the block"): a data flit holds at most 14 slots (TYPE 1 to
// 14) and is full at 14; slot 14 and its code stay zero like any unused slot.
class tx_pack_model;
  localparam int unsigned FLIT_W = gys_pkg::FLIT_W;
  localparam int unsigned NSLOT = gys_pkg::SLOTS_PER_FLIT;
  localparam int unsigned NSLOT_FEC = 14;
  localparam int unsigned CLOSE_SLACK = 2;

  int unsigned num_vcs;
  bit check_global_order;
  bit fec;  // FEC mode of the packer, taken at the link reset
  int unsigned max_slots;  // slots of a full flit: 15, 14 in FEC mode

  // Handover order since the last link reset
  longint g_next;
  longint g_base;
  longint hand_t[$];  // cycle of handover g
  longint hand_idle[$];  // ready-and-idle cycle count at handover g
  int unsigned hand_ft[$];
  longint pend_timeout[$];  // g that ended a flit closed by the timeout
  longint idle_ready_cum;
  longint idle_free_cum;  // idle, ready, and no row offered at the output
  longint hand_free[$];

  tx_msg pq[gys_cfg_pkg::MAX_VCS][$];  // handed over, not yet fully seen
  int unsigned pos[gys_cfg_pkg::MAX_VCS];
  longint last_started_g;
  tx_msg out_q[$];  // completed messages, for statistics

  // Counts
  longint n_flits;
  longint n_timeout_flits;
  longint n_poison_flits;
  longint n_full_flits;
  longint n_split_msgs;
  longint n_out[gys_cfg_pkg::MAX_VCS];
  longint n_out_slots;
  longint n_lost[gys_cfg_pkg::MAX_VCS];

  function new(int unsigned num_vcs_);
    num_vcs = num_vcs_;
    check_global_order = 1'b1;
    set_fec(1'b0);
    g_next = 0;
    idle_ready_cum = 0;
    idle_free_cum = 0;
    clear_counts();
    link_reset();
  endfunction

  function void clear_counts();
    n_flits = 0;
    n_timeout_flits = 0;
    n_poison_flits = 0;
    n_full_flits = 0;
    n_split_msgs = 0;
    n_out_slots = 0;
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      n_out[v]  = 0;
      n_lost[v] = 0;
    end
    out_q.delete();
  endfunction

  // Everything handed over and not yet out is lost at a link reset.
  function void link_reset();
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      n_lost[v] += pq[v].size();
      pq[v].delete();
      pos[v] = 0;
    end
    g_base = g_next;
    last_started_g = g_next - 1;
    hand_t.delete();
    hand_idle.delete();
    hand_free.delete();
    hand_ft.delete();
    pend_timeout.delete();
  endfunction

  function void set_fec(bit on);
    fec = on;
    max_slots = on ? NSLOT_FEC : NSLOT;
  endfunction

  function int unsigned pending();
    int unsigned n;
    n = 0;
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) n += pq[v].size();
    return n;
  endfunction

  // Called once per cycle after the handovers of the cycle.
  function void tick(bit ready, bit any_hand, bit row_free);
    if (ready && !any_hand) idle_ready_cum++;
    if (ready && !any_hand && row_free) idle_free_cum++;
  endfunction

  function void check_timeout_close(longint g, longint cyc);
    longint idle;
    int unsigned need;
    if (g + 1 - g_base >= longint'(hand_t.size())) return;
    if (hand_ft[g-g_base] != hand_ft[g+1-g_base]) return;
    idle = hand_t[g+1-g_base] - hand_t[g-g_base] - 1;
    need = (hand_ft[g-g_base] == 0) ? 1 : hand_ft[g-g_base];
    if (idle < longint'(need))
      tx_log::fail($sformatf(
                   "cycle %0d: timeout close after message %0d, next %0d idle cycles on (ft %0d)",
                   cyc,
                   g,
                   idle,
                   hand_ft[g-g_base]
                   ));
  endfunction

  function void handover(tx_msg m, longint cyc, int unsigned ft);
    m.g = g_next;
    m.t_hand = cyc;
    m.ft = ft;
    g_next++;
    hand_t.push_back(cyc);
    hand_idle.push_back(idle_ready_cum);
    hand_free.push_back(idle_free_cum);
    hand_ft.push_back(ft);
    pq[m.vc].push_back(m);
    // A deferred timeout-close check waits for the next handover.
    while (pend_timeout.size() > 0 && pend_timeout[0] + 1 < g_next) begin
      check_timeout_close(pend_timeout[0], cyc);
      void'(pend_timeout.pop_front());
    end
  endfunction

  // Message g ended inside a flit (not its last slot): the flit must not have been due to close.
  function void check_no_late_close(longint g, longint cyc);
    longint idle;
    if (g + 1 - g_base >= longint'(hand_t.size())) return;
    if (hand_ft[g-g_base] != hand_ft[g+1-g_base]) return;
    idle = hand_free[g+1-g_base] - hand_free[g-g_base];
    if (idle >= longint'(hand_ft[g-g_base]) + longint'(CLOSE_SLACK))
      tx_log::fail($sformatf(
                   "cycle %0d: flit not closed after message %0d: %0d idle cycles (ft %0d)",
                   cyc,
                   g,
                   idle,
                   hand_ft[g-g_base]
                   ));
  endfunction

  function void check_flit(logic [FLIT_W-1:0] f, longint t_first_row, longint cyc);
    int unsigned ftype;
    bit poison;
    bit prev_eom;
    int unsigned prev_vc;
    longint g_last;
    ftype  = f[gys_pkg::TYPE_LSB+:gys_pkg::TYPE_W];
    poison = f[gys_pkg::POISON_LSB];
    if (ftype == 0 || ftype > max_slots)
      tx_log::fail($sformatf("cycle %0d: flit TYPE %0d (at most %0d)", cyc, ftype, max_slots));
    if (f[gys_pkg::SEQ_LSB+:gys_pkg::SEQ_W] != 0 || f[gys_pkg::ACK_LSB+:gys_pkg::ACK_W] != 0 ||
        f[gys_pkg::CREDIT_LSB+:gys_pkg::CREDIT_W] != 0)
      tx_log::fail($sformatf("cycle %0d: SEQ/ACK/CREDIT not zero in a flit body: %h", cyc, f[35:0]
                   ));
    if (f[gys_pkg::CRC_LSB+:gys_pkg::CRC_W] != 0)
      tx_log::fail($sformatf("cycle %0d: CRC field not zero in a flit body", cyc));
    for (int unsigned k = ftype; k < NSLOT; k++) begin
      if (f[gys_pkg::SLOT_CODE_LSB+4*k+:4] != 0)
        tx_log::fail($sformatf(
                     "cycle %0d: slot code %0d of unused slot %0d (TYPE %0d)",
                     cyc,
                     f[gys_pkg::SLOT_CODE_LSB+4*k+:4],
                     k,
                     ftype
                     ));
      if (f[gys_pkg::slot_lsb(k)+:gys_pkg::SLOT_W] != 0)
        tx_log::fail($sformatf("cycle %0d: unused slot %0d not zero (TYPE %0d)", cyc, k, ftype));
    end
    prev_eom = 1'b1;
    prev_vc  = 0;
    g_last   = -1;
    for (int unsigned k = 0; k < ftype; k++) begin
      logic [3:0] code;
      bit eom;
      int unsigned vc;
      tx_msg m;
      int unsigned idx;
      code = f[gys_pkg::SLOT_CODE_LSB+4*k+:4];
      eom  = code[3];
      vc   = code[2:0];
      if (vc >= num_vcs) tx_log::fail($sformatf("cycle %0d: slot %0d has VC %0d", cyc, k, vc));
      if (k > 0 && !prev_eom && vc != prev_vc)
        tx_log::fail(
            $sformatf(
            "cycle %0d: slot %0d: VC change from %0d to %0d inside a message", cyc, k, prev_vc, vc
            ));
      if (pq[vc].size() == 0)
        tx_log::fail(
            $sformatf(
            "cycle %0d: slot %0d of VC %0d but no message of that VC handed over", cyc, k, vc));
      m   = pq[vc][0];
      idx = pos[vc];
      if (idx > 0 && k > 0 && prev_eom)
        tx_log::fail(
            $sformatf(
            "cycle %0d: slot %0d resumes VC %0d's open message after another message", cyc, k, vc));
      if (idx == 0) begin
        if (check_global_order && m.g != last_started_g + 1)
          tx_log::fail($sformatf(
                       "cycle %0d: message %0d starts before message %0d (handover order)",
                       cyc,
                       m.g,
                       last_started_g + 1
                       ));
        last_started_g = m.g;
        if (m.t_out < 0) m.t_out = t_first_row;
      end
      if (idx >= m.nslots)
        tx_log::fail($sformatf("cycle %0d: VC %0d message longer than %0d slots", cyc, vc, m.nslots
                     ));
      if (f[gys_pkg::slot_lsb(k)+:gys_pkg::SLOT_W] !== m.slot[idx])
        tx_log::fail($sformatf(
                     "cycle %0d: slot %0d (VC %0d message %0d slot %0d): got %h expected %h",
                     cyc,
                     k,
                     vc,
                     m.id,
                     idx,
                     f[gys_pkg::slot_lsb(
                         k
                     )+:gys_pkg::SLOT_W],
                     m.slot[idx]
                     ));
      if (eom != (idx == m.nslots - 1))
        tx_log::fail($sformatf(
                     "cycle %0d: slot %0d EOM %0b, message of %0d slots at slot %0d",
                     cyc,
                     k,
                     eom,
                     m.nslots,
                     idx
                     ));
      pos[vc]++;
      if (idx == 0 && k + m.nslots > ftype) n_split_msgs++;
      if (eom) begin
        void'(pq[vc].pop_front());
        pos[vc] = 0;
        n_out[vc]++;
        n_out_slots += m.nslots;
        out_q.push_back(m);
        if (m.poison) begin
          if (k != ftype - 1)
            tx_log::fail($sformatf(
                         "cycle %0d: flit not closed after poisoned message (slot %0d, TYPE %0d)",
                         cyc,
                         k,
                         ftype
                         ));
          if (!poison)
            tx_log::fail($sformatf("cycle %0d: POISON clear for a poisoned message", cyc));
        end else if (k == ftype - 1 && poison) begin
          tx_log::fail($sformatf("cycle %0d: POISON set but the last message is not poisoned", cyc
                       ));
        end
        if (k < ftype - 1) check_no_late_close(m.g, cyc);
        g_last = m.g;
      end
      prev_eom = eom;
      prev_vc  = vc;
    end
    if (poison && !prev_eom)
      tx_log::fail($sformatf("cycle %0d: POISON without EOM in slot TYPE-1", cyc));
    n_flits++;
    if (ftype == max_slots) begin
      n_full_flits++;
    end else begin
      if (!prev_eom)
        tx_log::fail($sformatf(
                     "cycle %0d: partial flit (TYPE %0d) ends inside a message", cyc, ftype));
      if (poison) begin
        n_poison_flits++;
      end else begin
        n_timeout_flits++;
        pend_timeout.push_back(g_last);
        if (g_last + 1 < g_next) begin
          check_timeout_close(g_last, cyc);
          void'(pend_timeout.pop_back());
        end
      end
    end
    if (poison && ftype == max_slots) n_poison_flits++;
  endfunction
endclass
