// rx_sender: the far end of the link as the receive path sees it. It keeps per-VC queues of
// messages, accepts this end's cumulative grants (o_grant_cum, delayed by the grant half of the
// round trip) as forward moves only (credit_fwd), and sends a message only with credit for all
// its slots, consuming the credit when it picks the message, as the far end's arbiter does. It
// packs the messages into flits as the flit format does (15 slots, messages contiguous and
// crossing flit boundaries, a flit closed right after a poisoned message, poison on the EOM
// slot; optionally whole flits of other VCs between the two parts of a split message), and
// cuts each flit into slot entries of SLOTS_PER_ROW positions as gys_rx_check does (16
// positions, only entries with a valid slot sent). The entries wait out the data half of the
// round trip in a channel queue, then the class drives them into gys_rx_buf under AXI rules.
// An entry the buffer takes goes to the reference model when the buffer's router takes it from
// the input register (unit page, ingress pipeline): in the first later cycle with o_slot_ready
// high; one that waited through a whole link reset is dropped in the first cycle after it.
// Pacing: one flit per flit time at the line rate (one entry per lane cycle, the core clock
// 1.28 times the lane clock), or as fast as the buffer takes entries. A VC marked break_rule
// sends without credit (overrun stimulus).
class rx_sender;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned SPRM = gys_pkg::MAX_ROW_W / gys_pkg::SLOT_W;
  localparam int unsigned FLIT_POS = 16;  // slot positions per flit: 15 slots and one empty

  typedef gys_pkg::slot_tag_t [SPRM-1:0] tagvec_t;
  typedef logic [SPRM-1:0][gys_pkg::SLOT_W-1:0] datvec_t;
  typedef gys_pkg::credit_t [NV-1:0] gvec_t;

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
    for (int v = 0; v < NV; v++) begin
      break_rule[v] = 1'b0;
      sent_all[v]   = 0;
    end
    link_reset();
    clear_counts();
    clear_input();
  endfunction

  // Block reset: the buffer's input register empties.
  function void clear_input();
    in_valid = 1'b0;
    in_old   = 1'b0;
    in_tag   = '0;
    in_data  = '0;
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
  endfunction

  // The far end's link layer restarts: grants and consumption clear, entries on the way and the
  // rest of a message being sent are lost. Messages not yet picked stay queued.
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
    cur = null;
    cur_pos = 0;
    skip_cur_next = 1'b0;
    acc = 0;
    rr = 0;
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
    return ch_cyc.size() == 0 && cur == null;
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

  // Builds one flit and queues its entries; returns the number of entries (0: nothing to send).
  function int unsigned build_flit(longint cyc);
    gys_pkg::slot_tag_t tag[FLIT_POS];
    logic [gys_pkg::SLOT_W-1:0] dat[FLIT_POS];
    int unsigned n;
    int unsigned nent;
    int excl;
    bit only_whole;
    bit close;
    n = 0;
    excl = -1;
    only_whole = 1'b0;
    close = 1'b0;
    for (int p = 0; p < FLIT_POS; p++) begin
      tag[p] = '0;
      dat[p] = '0;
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
        tag[n].valid = 1'b1;
        tag[n].vc = gys_pkg::vc_t'(cur.vc);
        tag[n].eom = last;
        tag[n].poison = last && cur.poison;
        dat[n] = cur.data[cur_pos];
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
            tag[n].valid = 1'b1;
            tag[n].vc = gys_pkg::vc_t'(m.vc);
            tag[n].eom = (s == m.nslots() - 1);
            tag[n].poison = tag[n].eom && m.poison;
            dat[n] = m.data[s];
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
    nent = 0;
    for (int unsigned e = 0; e < ent_per_flit; e++) begin
      tagvec_t t;
      datvec_t d;
      bit any;
      t   = '0;
      d   = '0;
      any = 1'b0;
      for (int unsigned p = 0; p < spr; p++) begin
        t[p] = tag[spr*e+p];
        d[p] = dat[spr*e+p];
        any |= tag[spr*e+p].valid;
      end
      if (!any) continue;
      ch_cyc.push_back(cyc + longint'(data_delay));
      ch_tag.push_back(t);
      ch_data.push_back(d);
      nent++;
    end
    n_flits++;
    return nent;
  endfunction

  // Once per cycle before the inputs are driven: the packer's pacing.
  function void tick(longint cyc);
    int cost;
    cost = int'(ent_per_flit) * 128;
    if (pace_line) begin
      acc += 100;
      if (acc > 2 * cost) acc = 2 * cost;
      if (acc >= cost) begin
        if (build_flit(cyc) != 0) acc -= cost;
      end
    end else if (ch_cyc.size() < 2 * ent_per_flit) begin
      void'(build_flit(cyc));
    end
  endfunction

  function void drive(longint cyc);
    if (ch_cyc.size() != 0 && ch_cyc[0] <= cyc) begin
      vif.slot_valid = 1'b1;
      vif.slot_tag   = ch_tag[0];
      vif.slot_data  = ch_data[0];
    end else begin
      vif.slot_valid = 1'b0;
      vif.slot_tag   = '0;
      vif.slot_data  = '0;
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

  // Once per cycle at the sample point: entry transfer, and the grants on their way back.
  function void sample (longint cyc, bit link_up);
    input_reg(link_up);
    if (vif.slot_valid) begin
      n_valid_cyc++;
      if (vif.slot_ready) begin
        last_acc_eom = 1'b0;
        for (int unsigned p = 0; p < spr; p++)
        last_acc_eom |= ch_tag[0][p].valid && ch_tag[0][p].eom;
        last_acc_cyc = cyc;
        if (link_up) begin
          in_valid = 1'b1;
          in_old   = 1'b0;
          in_tag   = ch_tag[0];
          in_data  = ch_data[0];
        end
        void'(ch_cyc.pop_front());
        void'(ch_tag.pop_front());
        void'(ch_data.pop_front());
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
