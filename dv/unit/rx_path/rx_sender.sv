// rx_sender: the far end of the link as the receive path sees it. Per-VC message queues; this
// end's cumulative grants come back after the grant half of the round trip and are taken as
// forward moves (credit_fwd); a message is sent only with credit for all its slots, consumed at
// the pick. The packer follows the flit format (15 slots, messages contiguous and crossing flit
// boundaries, a flit closed after a poisoned message, optionally whole flits of other VCs between
// the parts of a split message) and cuts each flit into entries of SLOTS_PER_ROW positions as
// gys_rx_check does; the entries wait out the data half of the round trip, then are driven under
// AXI rules, one flit per flit time at the line rate or as fast as the buffer takes them. In
// store-and-forward an entry with a valid slot goes to the reference model when the buffer's
// router takes it from its input register (dropped when it waited through a whole link reset).
// A VC marked break_rule sends without credit (overrun stimulus).
// Cut-through (ct, cut-through page): the entries 0 to ent_per_flit-2 holding a valid slot go as
// tentative, then the verdict entry (always), flit_tgl alternating per transmission. A bad verdict
// is followed by up to gbn_max more flits (bad, as a sequence gap makes them), then the bad flit
// and every later one again, as go-back-N resends; a lost verdict (no verdict entry) likewise.
// The port-side record commits the open flit's entries at a good verdict (to the reference model,
// counted as taken) and rolls them back at a bad or lost verdict or a link reset, recording the
// rollback per VC whose slots it removed (the scoreboard's abort check). At the first cycle after
// a link reset the reference model drops every VC's open message (in cut-through recorded as a
// rollback of its VC too: a begun one ends with an abort beat).
// Directed flits (direct_flit) carry given slots, open messages and damaged slot codes
// included: damage_next sends the next transmission with every EOM cleared (a damaged header,
// so its verdict is bad) and replays the flit intact. hold and tx_left also stop the packer in
// store-and-forward.
class rx_sender;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned SPRM = gys_pkg::MAX_ROW_W / gys_pkg::SLOT_W;
  localparam int unsigned FLIT_POS = 16;  // slot positions per flit: 15 slots and one empty
  localparam int unsigned FLIT_ENT = 16;  // entries per flit at the narrowest row
  // Verdicts of a cut-through transmission
  localparam int unsigned V_GOOD = 0;
  localparam int unsigned V_BAD = 1;
  localparam int unsigned V_LOST = 2;

  typedef gys_pkg::slot_tag_t [SPRM-1:0] tagvec_t;
  typedef logic [SPRM-1:0][gys_pkg::SLOT_W-1:0] datvec_t;
  typedef gys_pkg::credit_t [NV-1:0] gvec_t;
  typedef tagvec_t [FLIT_ENT-1:0] ftag_t;
  typedef datvec_t [FLIT_ENT-1:0] fdat_t;

  virtual rx_path_if vif;
  rx_ref_model ref_m;
  int unsigned num_vcs;
  int unsigned spr;
  int unsigned ent_per_flit;

  // Message queues and credit state of the far end
  rx_msg pend[NV][$];
  gys_pkg::credit_t r_far[NV];  // last accepted grant
  longint sent_sr[NV];  // slots consumed since the link reset
  longint sent_all[NV];
  bit break_rule[NV];
  longint next_id;
  string mutate;  // bench self-test: credit sends 8 slots beyond the grants on VC 0

  // Round trip: grant half and data half, core cycles
  int unsigned grant_delay;
  int unsigned data_delay;
  longint gq_cyc[$];
  gvec_t gq_val[$];
  longint ch_cyc[$];
  tagvec_t ch_tag[$];
  datvec_t ch_data[$];
  gys_pkg::entry_ctl_t ch_ctl[$];

  // Packer state
  rx_msg cur;
  int unsigned cur_pos;
  bit skip_cur_next;
  int unsigned interleave_pct;
  int unsigned partial_pct;  // chance a flit closes early although messages wait
  bit pace_line;
  bit paused;
  int acc;
  int unsigned rr;
  gys_pkg::slot_tag_t p_tag[FLIT_POS];  // positions of the flit being packed
  logic [gys_pkg::SLOT_W-1:0] p_dat[FLIT_POS];

  // Cut-through: knobs
  bit ct;
  int unsigned bad_pm;  // per mille of transmissions with a bad verdict
  int unsigned lost_pm;  // per mille of transmissions whose verdict entry is lost
  int unsigned gbn_max;  // flits sent after a bad one before the replay starts: 0 to gbn_max
  int unsigned verdict_delay;  // extra cycles of the verdict entry behind the flit's entries
  bit hold;  // no transmission starts
  bit cut_next;  // the next transmission ends before its verdict entry, then hold is set
  bit damage_next;  // the next transmission goes without EOM, with a bad verdict
  int tx_left;  // transmissions before hold is set (-1: no limit)
  int unsigned plan_v[$];  // directed verdicts of the next transmissions (before the random)
  int unsigned plan_gbn[$];  // with a bad or lost one: the flits sent after it before the replay
  // Cut-through: the far end's go-back-N
  ftag_t fl_tag[$];  // flits built and not yet committed, oldest first
  fdat_t fl_data[$];
  int unsigned tx_next;  // next flit to transmit (index into fl_*)
  bit gbn_pend;  // a bad or lost verdict was sent: replay from fl_*[0] when gbn_left is 0
  int unsigned gbn_left;
  bit tgl;  // flit_tgl of the next transmission
  // Cut-through: record of the port side (entries as the buffer took them)
  bit open;
  bit open_tgl;
  tagvec_t open_tag[$];
  datvec_t open_data[$];
  longint rb_cyc[NV][$];  // rollbacks that removed slots of the VC: cycle of the cause
  longint now;  // cycle of the last sample
  longint last_verdict_cyc;  // cycle the last verdict entry was taken
  bit last_verdict_good;
  longint last_first_cyc;  // cycle the last flit's first entry was taken
  longint n_tx;  // transmissions
  longint n_tx_good;
  longint n_tx_bad;
  longint n_tx_lost;
  longint n_replay;  // go-back-N replays
  longint n_commit;  // verdicts taken: good, bad; rollbacks by a lost verdict or a link reset
  longint n_rollback;
  longint n_rb_lost;
  longint n_rb_reset;

  // Counters
  longint n_flits;
  longint n_ent_acc;
  longint n_valid_cyc;
  longint n_ready_low;
  longint acc_cyc[NV];  // slots of each VC the router took in the cycle just sampled
  // The buffer's input register: the entry taken and not yet passed to the router; old: it
  // waited in a link reset cycle
  bit in_valid;
  bit in_old;
  tagvec_t in_tag;
  datvec_t in_data;
  longint n_in_reset;  // entries in the input register in the first cycle of a link reset
  longint n_in_stall;  // ... while the pipeline held (o_slot_ready low in the cycle before)
  longint n_old_kept;  // entries that waited in a link reset cycle, taken before its end
  longint n_old_drop;  // entries that waited through a whole link reset, dropped
  longint last_acc_cyc;  // sample cycle of the last entry taken
  bit last_acc_eom;  // that entry held an EOM slot
  bit link_up_q;  // the link was up at the last sample
  longint n_cut_rst;  // link resets that cut an open message in the model

  function new(virtual rx_path_if vif_, rx_ref_model ref_m_, int unsigned num_vcs_,
               int unsigned spr_);
    vif = vif_;
    ref_m = ref_m_;
    num_vcs = num_vcs_;
    spr = spr_;
    ent_per_flit = FLIT_POS / spr;
    grant_delay = 0;
    data_delay = 0;
    interleave_pct = 0;
    partial_pct = 0;
    pace_line = 1'b0;
    paused = 1'b0;
    next_id = 0;
    mutate = "";
    last_acc_cyc = -1;
    last_acc_eom = 1'b0;
    ct = 1'b0;
    bad_pm = 0;
    lost_pm = 0;
    gbn_max = 0;
    verdict_delay = 0;
    hold = 1'b0;
    cut_next = 1'b0;
    damage_next = 1'b0;
    tx_left = -1;
    link_up_q = 1'b0;
    n_cut_rst = 0;
    tgl = 1'b0;
    now = 0;
    open = 1'b0;
    open_tgl = 1'b0;
    last_verdict_cyc = -1;
    last_verdict_good = 1'b0;
    last_first_cyc = -1;
    for (int v = 0; v < NV; v++) begin
      break_rule[v] = 1'b0;
      sent_all[v]   = 0;
    end
    link_reset();
    clear_counts();
    clear_input();
  endfunction

  // Block reset: the buffer's input register empties, and the buffer forgets the open flit.
  function void clear_input();
    in_valid = 1'b0;
    in_old = 1'b0;
    in_tag = '0;
    in_data = '0;
    open = 1'b0;
    open_tag.delete();
    open_data.delete();
    for (int v = 0; v < NV; v++) rb_cyc[v].delete();
  endfunction

  function void clear_counts();
    n_flits = 0;
    n_ent_acc = 0;
    n_valid_cyc = 0;
    n_ready_low = 0;
    n_in_reset = 0;
    n_in_stall = 0;
    n_old_kept = 0;
    n_old_drop = 0;
    n_tx = 0;
    n_tx_good = 0;
    n_tx_bad = 0;
    n_tx_lost = 0;
    n_replay = 0;
    n_commit = 0;
    n_rollback = 0;
    n_rb_lost = 0;
    n_rb_reset = 0;
  endfunction

  // The far end's link layer restarts: grants and consumption clear, entries on the way and the
  // rest of a message being sent are lost. Messages not yet picked stay queued. In cut-through
  // the flits not yet committed are lost with them, and an open flit at the buffer is rolled back.
  function void link_reset();
    for (int v = 0; v < NV; v++) begin
      r_far[v]   = '0;
      sent_sr[v] = 0;
      acc_cyc[v] = 0;
    end
    gq_cyc.delete();
    gq_val.delete();
    ch_cyc.delete();
    ch_tag.delete();
    ch_data.delete();
    ch_ctl.delete();
    cur = null;
    cur_pos = 0;
    skip_cur_next = 1'b0;
    acc = 0;
    rr = 0;
    fl_tag.delete();
    fl_data.delete();
    tx_next  = 0;
    gbn_pend = 1'b0;
    gbn_left = 0;
    cut_next = 1'b0;
    if (open) begin
      rollback(now);
      n_rb_reset++;
    end
  endfunction

  function void add_msg(int unsigned v, int unsigned n, bit poison, bit bad_len = 1'b0);
    rx_msg m;
    m = new(v, poison, next_id);
    next_id++;
    m.bad_len = bad_len;
    m.fill(n);
    pend[v].push_back(m);
  endfunction

  function int unsigned queued(int unsigned v);
    return pend[v].size();
  endfunction

  function longint queued_all();
    longint n;
    n = 0;
    for (int v = 0; v < NV; v++) n += pend[v].size();
    return n;
  endfunction

  function bit idle();
    return ch_cyc.size() == 0 && cur == null && fl_tag.size() == 0 && !open;
  endfunction

  function gys_pkg::credit_t avail_far(int unsigned v);
    if (mutate == "credit" && v == 0 && r_far[v] != 0)
      return r_far[v] + 8 - gys_pkg::credit_t'(sent_sr[v]);
    return r_far[v] - gys_pkg::credit_t'(sent_sr[v]);
  endfunction

  // Next message to send: round-robin over VCs with a message that fits and has credit.
  function rx_msg pick(int unsigned room, int excl);
    for (int unsigned i = 0; i < num_vcs; i++) begin
      int unsigned v;
      rx_msg m;
      v = (rr + i) % num_vcs;
      if (int'(v) == excl || pend[v].size() == 0) continue;
      m = pend[v][0];
      if (m.nslots() > room) continue;
      if (!break_rule[v] && avail_far(v) < gys_pkg::credit_t'(m.nslots())) continue;
      void'(pend[v].pop_front());
      sent_sr[v] += m.nslots();
      sent_all[v] += m.nslots();
      rr = (v + 1) % num_vcs;
      return m;
    end
    return null;
  endfunction

  // Packs the next flit into p_tag and p_dat; returns its slots (0: nothing to send).
  function int unsigned pack_flit();
    int unsigned n;
    int excl;
    bit only_whole;
    bit close;
    n = 0;
    excl = -1;
    only_whole = 1'b0;
    close = 1'b0;
    for (int p = 0; p < FLIT_POS; p++) begin
      p_tag[p] = '0;
      p_dat[p] = '0;
    end
    if (cur != null && skip_cur_next) begin
      only_whole = 1'b1;
      excl = int'(cur.vc);
    end
    skip_cur_next = 1'b0;
    while (n < gys_pkg::SLOTS_PER_FLIT && !close) begin
      if (cur != null && !only_whole) begin
        bit last;
        last = (cur_pos == cur.nslots() - 1);
        p_tag[n].valid = 1'b1;
        p_tag[n].vc = gys_pkg::vc_t'(cur.vc);
        p_tag[n].eom = last;
        p_tag[n].poison = last && cur.poison;
        p_dat[n] = cur.data[cur_pos];
        n++;
        cur_pos++;
        if (last) begin
          close = cur.poison;
          cur   = null;
          if (n > 0 && ($urandom % 100) < partial_pct) close = 1'b1;
        end
      end else begin
        rx_msg m;
        if (paused) break;
        m = pick(only_whole ? gys_pkg::SLOTS_PER_FLIT - n : 255, excl);
        if (m == null) break;
        if (only_whole) begin
          for (int unsigned s = 0; s < m.nslots(); s++) begin
            p_tag[n].valid = 1'b1;
            p_tag[n].vc = gys_pkg::vc_t'(m.vc);
            p_tag[n].eom = (s == m.nslots() - 1);
            p_tag[n].poison = p_tag[n].eom && m.poison;
            p_dat[n] = m.data[s];
            n++;
          end
          close = m.poison;
        end else begin
          cur = m;
          cur_pos = 0;
        end
      end
    end
    if (n == 0) return 0;
    if (cur != null && ($urandom % 100) < interleave_pct) skip_cur_next = 1'b1;
    n_flits++;
    return n;
  endfunction

  function void push_entry(longint due, tagvec_t t, datvec_t d, gys_pkg::entry_ctl_t c);
    ch_cyc.push_back(due);
    ch_tag.push_back(t);
    ch_data.push_back(d);
    ch_ctl.push_back(c);
  endfunction

  // Builds one flit and queues its entries; returns the number of entries (0: nothing to send).
  // Store-and-forward: the entries with a valid slot. Cut-through: the flit joins the flits not
  // yet committed and is transmitted by ct_send.
  function int unsigned build_flit(longint cyc);
    int unsigned nent;
    ftag_t ft;
    fdat_t fd;
    if (pack_flit() == 0) return 0;
    nent = 0;
    ft   = '0;
    fd   = '0;
    for (int unsigned e = 0; e < ent_per_flit; e++) begin
      tagvec_t t;
      datvec_t d;
      bit any;
      t   = '0;
      d   = '0;
      any = 1'b0;
      for (int unsigned p = 0; p < spr; p++) begin
        t[p] = p_tag[spr*e+p];
        d[p] = p_dat[spr*e+p];
        any |= p_tag[spr*e+p].valid;
      end
      ft[e] = t;
      fd[e] = d;
      if (!any || ct) continue;
      push_entry(cyc + longint'(data_delay), t, d, '0);
      nent++;
    end
    if (!ct) begin
      count_tx();
      return nent;
    end
    fl_tag.push_back(ft);
    fl_data.push_back(fd);
    return ct_send(cyc);
  endfunction

  // Verdict of the next transmission: forced bad after a bad one (a sequence gap at the far
  // end) until the replay, else the directed plan, else random.
  function int unsigned pick_verdict(output int unsigned gbn);
    int unsigned r;
    gbn = 0;
    if (gbn_pend) return V_BAD;
    if (plan_v.size() != 0) begin
      gbn = plan_gbn.pop_front();
      return plan_v.pop_front();
    end
    r   = $urandom % 1000;
    gbn = (gbn_max != 0) ? $urandom % (gbn_max + 1) : 0;
    if (r < bad_pm) return V_BAD;
    if (r < bad_pm + lost_pm) return V_LOST;
    return V_GOOD;
  endfunction

  // A transmission (a flit's entries queued): counted, and the sender holds after tx_left of them.
  function void count_tx();
    n_tx++;
    if (tx_left > 0) begin
      tx_left--;
      if (tx_left == 0) hold = 1'b1;
    end
  endfunction

  // A directed flit of the slots given in order (at most SLOTS_PER_FLIT; message framing as the
  // caller builds it, so open messages and missing EOMs are possible), its slots consumed from
  // the VCs' credit. Store-and-forward: its entries are queued at once; cut-through: it joins
  // the flits not yet committed and goes out with the next transmissions (ct_step).
  function void direct_flit(gys_pkg::slot_tag_t t[$], logic [gys_pkg::SLOT_W-1:0] d[$]);
    ftag_t ft;
    fdat_t fd;
    ft = '0;
    fd = '0;
    foreach (t[i]) begin
      ft[i/spr][i%spr] = t[i];
      fd[i/spr][i%spr] = d[i];
      if (t[i].valid) begin
        sent_sr[t[i].vc]++;
        sent_all[t[i].vc]++;
      end
    end
    n_flits++;
    if (ct) begin
      fl_tag.push_back(ft);
      fl_data.push_back(fd);
      return;
    end
    for (int unsigned e = 0; e < ent_per_flit; e++) begin
      bit any;
      any = 1'b0;
      for (int unsigned p = 0; p < spr; p++) any |= ft[e][p].valid;
      if (any) push_entry(now, ft[e], fd[e], '0);
    end
    count_tx();
  endfunction

  // Transmits flit fl_*[tx_next] in cut-through: its tentative entries, then its verdict entry
  // (none when lost or cut). Returns the entries queued.
  function int unsigned ct_send(longint cyc);
    int unsigned v;
    int unsigned gbn;
    int unsigned nent;
    bit pend0;
    gys_pkg::entry_ctl_t c;
    ftag_t ft;
    bit dmg;
    pend0 = gbn_pend;
    v = pick_verdict(gbn);
    dmg = damage_next;
    damage_next = 1'b0;
    if (dmg) v = V_BAD;
    ft = fl_tag[tx_next];
    if (dmg) begin
      for (int unsigned e = 0; e < ent_per_flit; e++) begin
        for (int unsigned p = 0; p < spr; p++) begin
          ft[e][p].eom = 1'b0;
          ft[e][p].poison = 1'b0;
        end
      end
    end
    nent = 0;
    c = '0;
    c.tentative = 1'b1;
    c.flit_tgl = tgl;
    for (int unsigned e = 0; e + 1 < ent_per_flit; e++) begin
      bit any;
      any = 1'b0;
      for (int unsigned p = 0; p < spr; p++) any |= ft[e][p].valid;
      if (!any) continue;
      push_entry(cyc + longint'(data_delay), ft[e], fl_data[tx_next][e], c);
      nent++;
    end
    if (cut_next) begin
      cut_next = 1'b0;
      hold = 1'b1;
      v = V_LOST;
    end else if (v != V_LOST) begin
      c.verdict = 1'b1;
      c.good = (v == V_GOOD);
      push_entry(cyc + longint'(data_delay + verdict_delay), ft[ent_per_flit-1],
                 fl_data[tx_next][ent_per_flit-1], c);
      nent++;
    end
    tgl = ~tgl;
    count_tx();
    if (v == V_GOOD) begin
      // Every flit before this one is committed, so it is the oldest.
      n_tx_good++;
      void'(fl_tag.pop_front());
      void'(fl_data.pop_front());
      tx_next = 0;
    end else begin
      if (v == V_BAD) n_tx_bad++;
      else n_tx_lost++;
      if (pend0) begin
        if (gbn_left != 0) gbn_left--;
      end else begin
        gbn_pend = 1'b1;
        gbn_left = gbn;
      end
      tx_next++;
    end
    return nent;
  endfunction

  // One cut-through transmission: the replay when its time has come, a flit not yet resent, or a
  // new flit. A replay whose later flits are not there (nothing else to send) starts at once.
  function int unsigned ct_step(longint cyc);
    int unsigned n;
    if (hold) return 0;
    if (gbn_pend && gbn_left == 0) begin
      gbn_pend = 1'b0;
      tx_next  = 0;
      n_replay++;
    end
    if (tx_next < fl_tag.size()) return ct_send(cyc);
    n = build_flit(cyc);
    if (n == 0 && gbn_pend && fl_tag.size() != 0) begin
      gbn_left = 0;
      gbn_pend = 1'b0;
      tx_next  = 0;
      n_replay++;
      n = ct_send(cyc);
    end
    return n;
  endfunction

  // Once per cycle before the inputs are driven: the packer's pacing.
  function void tick(longint cyc);
    int cost;
    cost = int'(ent_per_flit) * 128;
    if (pace_line) begin
      acc += 100;
      if (acc > 2 * cost) acc = 2 * cost;
      if (acc >= cost && (ct || !hold)) begin
        if ((ct ? ct_step(cyc) : build_flit(cyc)) != 0) acc -= cost;
      end
    end else if (ch_cyc.size() < 2 * ent_per_flit) begin
      if (ct) void'(ct_step(cyc));
      else if (!hold) void'(build_flit(cyc));
    end
  endfunction

  function void drive(longint cyc);
    if (ch_cyc.size() != 0 && ch_cyc[0] <= cyc) begin
      vif.slot_valid = 1'b1;
      vif.slot_tag   = ch_tag[0];
      vif.slot_data  = ch_data[0];
      vif.slot_ctl   = ch_ctl[0];
    end else begin
      vif.slot_valid = 1'b0;
      vif.slot_tag   = '0;
      vif.slot_data  = '0;
      vif.slot_ctl   = '0;
    end
  endfunction

  // The input register in one cycle (link_up: the link reset is not applied): the entry leaves
  // for the router when the pipeline advances (o_slot_ready high), is dropped when it waited
  // through a link reset that has now ended, and otherwise waits.
  function void input_reg(bit link_up);
    for (int v = 0; v < NV; v++) acc_cyc[v] = 0;
    if (!in_valid) return;
    if (link_up && in_old) begin
      in_valid = 1'b0;
      n_old_drop++;
    end else if (vif.slot_ready) begin
      for (int unsigned p = 0; p < spr; p++) begin
        if (in_tag[p].valid) acc_cyc[in_tag[p].vc]++;
      end
      ref_m.take_entry(in_tag, in_data);
      if (in_old) n_old_kept++;
      in_valid = 1'b0;
    end else if (!link_up) begin
      in_old = 1'b1;
    end
  endfunction

  // Cut-through page, receive buffer: the open flit's slots leave the record of the port side;
  // each VC they belonged to records the rollback.
  function void rollback(longint cyc);
    bit hit[NV];
    for (int v = 0; v < NV; v++) hit[v] = 1'b0;
    foreach (open_tag[i]) begin
      for (int unsigned p = 0; p < spr; p++) if (open_tag[i][p].valid) hit[open_tag[i][p].vc] = 1;
    end
    for (int v = 0; v < NV; v++) if (hit[v]) rb_cyc[v].push_back(cyc);
    open = 1'b0;
    open_tag.delete();
    open_data.delete();
    n_rollback++;
  endfunction

  // A good verdict: the open flit's entries are committed, in order, and counted as taken.
  function void commit(longint cyc);
    ref_m.now = cyc;
    foreach (open_tag[i]) begin
      for (int unsigned p = 0; p < spr; p++) begin
        if (open_tag[i][p].valid) acc_cyc[open_tag[i][p].vc]++;
      end
      ref_m.take_entry(open_tag[i], open_data[i]);
    end
    open = 1'b0;
    open_tag.delete();
    open_data.delete();
    n_commit++;
  endfunction

  // An entry taken by the buffer in cut-through (valid and ready at the edge).
  function void ct_take(longint cyc, tagvec_t t, datvec_t d, gys_pkg::entry_ctl_t c);
    if (open && c.flit_tgl != open_tgl) begin
      rollback(cyc);
      n_rb_lost++;
    end
    if (!open) begin
      open = 1'b1;
      open_tgl = c.flit_tgl;
      last_first_cyc = cyc;
    end
    open_tag.push_back(t);
    open_data.push_back(d);
    if (c.verdict) begin
      last_verdict_cyc  = cyc;
      last_verdict_good = c.good;
      if (c.good) commit(cyc);
      else rollback(cyc);
    end
  endfunction

  // Removes the oldest rollback of VC v recorded in [lo, hi] after the message at the head of
  // the VC's committed queue was completed (head_commit; -1: none); returns 0 when there is none.
  // Rollbacks before lo can serve no later message and are dropped.
  function bit take_rb(int unsigned v, longint lo, longint hi, longint head_commit);
    while (rb_cyc[v].size() != 0 && rb_cyc[v][0] < lo) void'(rb_cyc[v].pop_front());
    foreach (rb_cyc[v][i]) begin
      if (rb_cyc[v][i] > hi) break;
      if (head_commit >= 0 && rb_cyc[v][i] >= head_commit) continue;
      rb_cyc[v].delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Once per cycle at the sample point: entry transfer, and the grants on their way back.
  function void sample (longint cyc, bit link_up);
    now = cyc;
    input_reg(link_up);
    // First cycle after a link reset: every entry taken before it has reached the model.
    if (link_up && !link_up_q) begin
      logic [NV-1:0] hit;
      hit = ref_m.cut_open();
      if (hit != '0) n_cut_rst++;
      if (ct) for (int v = 0; v < NV; v++) if (hit[v]) rb_cyc[v].push_back(cyc);
    end
    link_up_q = link_up;
    if (vif.slot_valid) begin
      n_valid_cyc++;
      if (vif.slot_ready) begin
        last_acc_eom = 1'b0;
        for (int unsigned p = 0; p < spr; p++)
        last_acc_eom |= ch_tag[0][p].valid && ch_tag[0][p].eom;
        last_acc_cyc = cyc;
        if (link_up && ct) begin
          ct_take(cyc, ch_tag[0], ch_data[0], ch_ctl[0]);
        end else if (link_up) begin
          in_valid = 1'b1;
          in_old   = 1'b0;
          in_tag   = ch_tag[0];
          in_data  = ch_data[0];
        end
        void'(ch_cyc.pop_front());
        void'(ch_tag.pop_front());
        void'(ch_data.pop_front());
        void'(ch_ctl.pop_front());
        n_ent_acc++;
      end else begin
        n_ready_low++;
      end
    end
    if (!link_up) return;
    gq_cyc.push_back(cyc);
    gq_val.push_back(vif.grant_cum);
    while (gq_cyc.size() != 0 && gq_cyc[0] + longint'(grant_delay) <= cyc) begin
      gvec_t g;
      g = gq_val.pop_front();
      void'(gq_cyc.pop_front());
      for (int unsigned v = 0; v < num_vcs; v++) begin
        if (gys_pkg::credit_fwd(r_far[v], g[v])) r_far[v] = g[v];
      end
    end
  endfunction
endclass
