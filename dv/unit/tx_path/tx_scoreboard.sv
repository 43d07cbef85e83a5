// tx_scoreboard: ingress-to-packer checks. Keeps per VC the complete good messages accepted at
// the ingress (reference framing check) in order, and checks at the message ports: port rules
// (port 1 only with port 0, two different VCs, 1..5 slots, zero above the slot count), the AXI
// hold rule, per-VC order, bytes and poison; credit: no handover beyond the credit the model
// granted, and consumption reports equal to the slots handed over in the same cycle. Also
// counts framing errors and their events and follows the sticky framing-error flags.
class tx_scoreboard;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned MSG_W = gys_pkg::MSG_MAX_SLOTS * gys_pkg::SLOT_W;
  localparam longint STICKY_LAG = 3;

  virtual tx_path_if vif;
  int unsigned num_vcs;
  tx_credit_model cm;
  tx_pack_model pm;

  tx_msg inq[NV][$];
  longint n_in_good[NV];
  longint n_in_err[NV];
  longint n_err_started[NV];
  longint n_hand[NV];
  longint n_hand_slots[NV];
  longint n_hand_lost[NV];  // handed over while the packer was in link reset
  longint n_evt_msg[NV];
  longint n_evt_msg_slots[NV];
  longint n_evt_ferr[NV];
  longint n_evt_cstall[NV];
  longint n_evt_tempty[NV];
  longint n_hand_cycles;
  longint n_dual;
  // Poison injection model (interfaces page, gys_tx_qos i_inj_poison): armed by a request in
  // cycle c, it poisons the next good message of the VC whose TLAST beat is taken from c+1 on.
  bit inj_armed[NV];
  longint inj_from[NV];
  longint n_inj_exp[NV];
  longint n_evt_inj[NV];
  // Sticky flag model
  bit exp_sticky[NV];
  longint sticky_chg[NV];
  // Hold rule
  bit prev_wait[2];
  logic [gys_pkg::VC_W-1:0] prev_vc[2];
  logic [gys_pkg::MSG_SLOTS_W-1:0] prev_slots[2];
  logic prev_poison[2];
  logic [MSG_W-1:0] prev_data[2];
  // The credit falls to zero at a link reset; a message offered but not taken may then be
  // withdrawn (see the report: the hold rule and the credit rule conflict there).
  longint hold_exempt_until;
  // This cycle's handovers, for the QoS model
  bit [NV-1:0] hand_mask;
  int unsigned hand_slots[NV];
  int unsigned hand_port_vc[2];
  int unsigned hand_cnt;

  function new(virtual tx_path_if vif_, int unsigned num_vcs_, tx_credit_model cm_,
               tx_pack_model pm_);
    vif = vif_;
    num_vcs = num_vcs_;
    cm = cm_;
    pm = pm_;
    clear_counts();
    block_reset(0);
  endfunction

  function void clear_counts();
    for (int v = 0; v < NV; v++) begin
      n_in_good[v] = 0;
      n_in_err[v] = 0;
      n_err_started[v] = 0;
      n_hand[v] = 0;
      n_hand_slots[v] = 0;
      n_hand_lost[v] = 0;
      n_evt_msg[v] = 0;
      n_evt_msg_slots[v] = 0;
      n_evt_ferr[v] = 0;
      n_evt_cstall[v] = 0;
      n_evt_tempty[v] = 0;
      n_inj_exp[v] = 0;
      n_evt_inj[v] = 0;
    end
    n_hand_cycles = 0;
    n_dual = 0;
  endfunction

  function void block_reset(longint cyc);
    for (int v = 0; v < NV; v++) begin
      inq[v].delete();
      inj_armed[v]  = 1'b0;
      exp_sticky[v] = 1'b0;
      sticky_chg[v] = cyc;
    end
    prev_wait[0] = 1'b0;
    prev_wait[1] = 1'b0;
    hold_exempt_until = cyc;
  endfunction

  function int unsigned queued();
    int unsigned n;
    n = 0;
    for (int v = 0; v < NV; v++) n += inq[v].size();
    return n;
  endfunction

  function void first_beat(tx_msg m);
    if (m.kind != tx_msg::MK_GOOD) n_err_started[m.vc]++;
  endfunction

  // A poison injection requested in cycle cyc; a request while armed merges.
  function void inject_poison(int unsigned v, longint cyc);
    if (!inj_armed[v]) inj_from[v] = cyc + 1;
    inj_armed[v] = 1'b1;
  endfunction

  function void ingress_done(tx_msg m);
    if (m.kind == tx_msg::MK_GOOD && inj_armed[m.vc] && m.t_last >= inj_from[m.vc]) begin
      m.poison = 1'b1;
      inj_armed[m.vc] = 1'b0;
      n_inj_exp[m.vc]++;
    end
    if (m.kind == tx_msg::MK_GOOD) begin
      inq[m.vc].push_back(m);
      n_in_good[m.vc]++;
    end else begin
      n_in_err[m.vc]++;
    end
  endfunction

  // Message ports and credit consumption, once per cycle, before the credit model takes the
  // consumption of this cycle.
  function void sample_ports(longint cyc, int unsigned ft);
    bit link_up;
    bit [NV-1:0] exp_cons;
    int unsigned exp_cons_slots[NV];
    link_up = (vif.link_rst_n === 1'b1);
    if (!link_up) hold_exempt_until = cyc + 2;
    hand_mask = '0;
    hand_cnt  = 0;
    for (int v = 0; v < NV; v++) begin
      hand_slots[v] = 0;
      exp_cons[v] = 1'b0;
      exp_cons_slots[v] = 0;
    end
    if ($isunknown(vif.msg_valid)) tx_log::fail($sformatf("cycle %0d: o_msg_valid unknown", cyc));
    if (vif.msg_valid[1] && !vif.msg_valid[0])
      tx_log::fail($sformatf("cycle %0d: o_msg_valid[1] without o_msg_valid[0]", cyc));
    if (vif.msg_valid == 2'b11 && vif.msg_vc[0] == vif.msg_vc[1])
      tx_log::fail($sformatf("cycle %0d: both message ports carry VC %0d", cyc, vif.msg_vc[0]));
    for (int p = 0; p < 2; p++) begin
      if (prev_wait[p] && cyc > hold_exempt_until) begin
        if (!vif.msg_valid[p] || vif.msg_vc[p] != prev_vc[p] || vif.msg_slots[p] != prev_slots[p]
            || vif.msg_poison[p] != prev_poison[p] || vif.msg_data[p] != prev_data[p])
          tx_log::fail($sformatf(
                       "cycle %0d: port %0d changed before taken: valid %0b VC %0d->%0d n %0d->%0d",
                       cyc,
                       p,
                       vif.msg_valid[p],
                       prev_vc[p],
                       vif.msg_vc[p],
                       prev_slots[p],
                       vif.msg_slots[p]
                       ));
      end
      prev_wait[p] = 1'b0;
    end
    if (vif.msg_valid != 0 && vif.msg_ready !== 1'b1 && vif.msg_ready !== 1'b0)
      tx_log::fail($sformatf("cycle %0d: i_msg_ready unknown with a valid message", cyc));
    for (int p = 0; p < 2; p++) begin
      int unsigned v;
      int unsigned n;
      tx_msg m;
      if (!vif.msg_valid[p]) continue;
      v = vif.msg_vc[p];
      n = vif.msg_slots[p];
      if (v >= num_vcs) tx_log::fail($sformatf("cycle %0d: port %0d VC %0d", cyc, p, v));
      if (n < 1 || n > gys_pkg::MSG_MAX_SLOTS)
        tx_log::fail($sformatf("cycle %0d: port %0d slot count %0d", cyc, p, n));
      for (int unsigned k = n; k < gys_pkg::MSG_MAX_SLOTS; k++) begin
        if (vif.msg_data[p][k*gys_pkg::SLOT_W+:gys_pkg::SLOT_W] != 0)
          tx_log::fail(
              $sformatf(
              "cycle %0d: port %0d slot %0d above the slot count %0d is not zero", cyc, p, k, n));
      end
      if (vif.msg_ready !== 1'b1) begin
        prev_wait[p] = 1'b1;
        prev_vc[p] = vif.msg_vc[p];
        prev_slots[p] = vif.msg_slots[p];
        prev_poison[p] = vif.msg_poison[p];
        prev_data[p] = vif.msg_data[p];
        continue;
      end
      // Handover
      if (inq[v].size() == 0)
        tx_log::fail(
            $sformatf(
            "cycle %0d: port %0d hands over a VC %0d message that was never accepted", cyc, p, v));
      m = inq[v].pop_front();
      if (n != m.nslots || vif.msg_poison[p] != m.poison)
        tx_log::fail($sformatf(
                     "cycle %0d: port %0d VC %0d msg %0d: %0d slots poison %0b, expected %0d %0b",
                     cyc,
                     p,
                     v,
                     m.id,
                     n,
                     vif.msg_poison[p],
                     m.nslots,
                     m.poison
                     ));
      for (int unsigned k = 0; k < n; k++) begin
        if (vif.msg_data[p][k*gys_pkg::SLOT_W+:gys_pkg::SLOT_W] !== m.slot[k])
          tx_log::fail($sformatf(
                       "cycle %0d: port %0d VC %0d message %0d slot %0d: got %h expected %h",
                       cyc,
                       p,
                       v,
                       m.id,
                       k,
                       vif.msg_data[p][k*gys_pkg::SLOT_W+:gys_pkg::SLOT_W],
                       m.slot[k]
                       ));
      end
      if (m.t_last >= cyc)
        tx_log::fail($sformatf("cycle %0d: message handed over before its last beat was taken", cyc
                     ));
      n_hand[v]++;
      n_hand_slots[v] += n;
      hand_mask[v] = 1'b1;
      hand_slots[v] = n;
      hand_port_vc[hand_cnt] = v;
      hand_cnt++;
      exp_cons[v] = 1'b1;
      exp_cons_slots[v] = n;
      if (link_up) begin
        // Credit: everything consumed so far plus this message within the grants.
        if (cm.c_cum[v] + longint'(n) > cm.r_cum[v])
          tx_log::fail($sformatf(
                       "cycle %0d: VC %0d message of %0d slots, no credit (granted %0d used %0d)",
                       cyc,
                       v,
                       n,
                       cm.r_cum[v],
                       cm.c_cum[v]
                       ));
        pm.handover(m, cyc, ft);
      end else begin
        n_hand_lost[v]++;
        m.t_hand = cyc;
      end
    end
    if (hand_cnt > 0) n_hand_cycles++;
    if (hand_cnt == 2) n_dual++;
    // Consumption reports in the handover cycle.
    for (int v = 0; v < num_vcs; v++) begin
      if (vif.credit_consume[v] !== exp_cons[v])
        tx_log::fail($sformatf(
                     "cycle %0d: o_credit_consume[%0d] = %0b, handovers of VC %0d: %0b",
                     cyc,
                     v,
                     vif.credit_consume[v],
                     v,
                     exp_cons[v]
                     ));
      if (exp_cons[v] && vif.credit_consume_slots[v] != exp_cons_slots[v])
        tx_log::fail($sformatf(
                     "cycle %0d: o_credit_consume_slots[%0d] = %0d, handed over %0d",
                     cyc,
                     v,
                     vif.credit_consume_slots[v],
                     exp_cons_slots[v]
                     ));
    end
  endfunction

  // Events and sticky flags, once per cycle.
  function void sample_events(longint cyc);
    for (int v = 0; v < num_vcs; v++) begin
      if (vif.evt_msg[v] === 1'b1) begin
        n_evt_msg[v]++;
        n_evt_msg_slots[v] += vif.evt_msg_slots[v];
        if (vif.evt_msg_slots[v] < 1 || vif.evt_msg_slots[v] > gys_pkg::MSG_MAX_SLOTS)
          tx_log::fail($sformatf(
                       "cycle %0d: o_evt_msg_slots[%0d] = %0d", cyc, v, vif.evt_msg_slots[v]));
      end
      if (vif.evt_credit_stall[v] === 1'b1) n_evt_cstall[v]++;
      if (vif.evt_inj_poison[v] === 1'b1) n_evt_inj[v]++;
      if (vif.evt_token_empty[v] === 1'b1) n_evt_tempty[v]++;
      if (vif.evt_frame_err[v] === 1'b1) begin
        n_evt_ferr[v]++;
        if (n_evt_ferr[v] > n_err_started[v])
          tx_log::fail($sformatf(
                       "cycle %0d: framing-error event on VC %0d without a framing error", cyc, v));
        exp_sticky[v] = 1'b1;
        sticky_chg[v] = cyc;
      end
      if (vif.frame_err_clr[v] === 1'b1) begin
        // A clear in the same cycle as an error leaves the result open for a few cycles.
        if (vif.evt_frame_err[v] !== 1'b1) exp_sticky[v] = 1'b0;
        sticky_chg[v] = cyc;
      end
      if (cyc - sticky_chg[v] >= STICKY_LAG && vif.frame_err_sticky[v] !== exp_sticky[v])
        tx_log::fail($sformatf(
                     "cycle %0d: o_frame_err_sticky[%0d] = %0b, expected %0b",
                     cyc,
                     v,
                     vif.frame_err_sticky[v],
                     exp_sticky[v]
                     ));
    end
  endfunction
endclass
