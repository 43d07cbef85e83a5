// rx_credit_check: the receiver-side credit balance of the protocol page (Credits), checked at
// every cycle against the sender model and the buffer's slot reports. Per VC it unwraps this
// end's cumulative grant G (modulo 2048, forward only, zero at link reset) and checks: granted
// minus consumed by the far end never negative; received never above granted and granted minus
// received never above the cap; the buffer never reports more slots received than it took, nor
// more freed than received; and, summed over the VCs, what is granted and held fits the buffer
// with page rounding counted (a VC holding n slots uses at most ceil(n / SLOTS_PER_ROW) + 1
// pages). A test may also set a VC's entitlement in slots (ent_bound, from the tuning values
// and the credit unit page): granted and held slots of the VC then never exceed it. A link
// reset clears G but not the buffer: slots taken before it and reported after it count as
// held, not as received against the new grants. Slots count as taken when the buffer's router
// takes them from its input register (sender's model); in cut-through at their flit's good
// verdict (only committed slots are received). Event counts are kept for the end-of-test checks;
// a VC marked break_rule in the sender is left out of the grant checks.
// Balance: o_held_slots is resident plus outstanding (received less freed, plus granted less
// received), that is granted less freed, saturated at 2047; the resident count and the grant
// are registers and the status output is one cycle old (credit unit page, receiver side), so
// the value seen in cycle t is the grant seen in cycle t-1 less the slots freed and plus the
// slots held before the link reset as reported up to cycle t-2. The balance is checked in
// every cycle but while slots taken before a link reset are still being reported.
class rx_credit_check;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;

  virtual rx_path_if vif;
  rx_sender snd;
  int unsigned num_vcs;
  int unsigned spr;
  int unsigned num_pages;
  longint cap[NV];
  string err;

  gys_pkg::credit_t g_prev[NV];
  longint g_sr[NV];  // grants since the link reset, unwrapped
  longint g_all[NV];
  longint rcvd_sr[NV];
  longint rcvd_all[NV];
  longint freed_all[NV];
  longint acc_all[NV];  // slots the buffer's router took
  longint acc_sr[NV];
  longint pre_pend[NV];  // taken before the link reset, not yet reported received
  longint max_hold[NV];  // largest granted-and-held (G - freed) seen
  longint ent_bound[NV];  // the VC's entitlement in slots, (E - 1) * SLOTS_PER_ROW; -1: none
  longint n_ent_top[NV];  // cycles the VC's granted and held slots were at ent_bound
  longint n_overrun[NV];
  longint n_len_err[NV];
  longint n_msg_out[NV];
  longint n_abort_evt[NV];  // o_evt_abort pulses
  int unsigned rst_cyc;  // cycles the link reset has been active
  int unsigned max_pages;  // largest page sum seen
  // Balance history: resident slots and received-since-link-reset of the last two samples, the
  // unwrapped grant of the last sample, and the samples since a link reset or a pending report
  longint res_h1[NV];
  longint res_h2[NV];
  longint rsr_h1[NV];
  longint rsr_h2[NV];
  longint gsr_h1[NV];
  int unsigned calm[NV];
  longint n_held_checks;
  string mutate;  // bench self-test: held expects one slot more in one compare

  function new(virtual rx_path_if vif_, rx_sender snd_, int unsigned num_vcs_, int unsigned spr_,
               int unsigned num_pages_);
    vif = vif_;
    snd = snd_;
    num_vcs = num_vcs_;
    spr = spr_;
    num_pages = num_pages_;
    err = "";
    mutate = "";
    for (int v = 0; v < NV; v++) ent_bound[v] = -1;
    block_reset();
  endfunction

  function void set_cfg(gys_pkg::credit_cfg_t c);
    for (int v = 0; v < NV; v++) cap[v] = (c.cap_slots[v] > 1023) ? 1023 : c.cap_slots[v];
  endfunction

  function void fail(string s);
    if (err == "") err = s;
  endfunction

  function void block_reset();
    for (int v = 0; v < NV; v++) begin
      g_prev[v] = '0;
      g_sr[v] = 0;
      g_all[v] = 0;
      rcvd_sr[v] = 0;
      rcvd_all[v] = 0;
      freed_all[v] = 0;
      acc_all[v] = 0;
      acc_sr[v] = 0;
      pre_pend[v] = 0;
      n_overrun[v] = 0;
      n_len_err[v] = 0;
      n_msg_out[v] = 0;
      n_abort_evt[v] = 0;
      max_hold[v] = 0;
      n_ent_top[v] = 0;
    end
    rst_cyc = 0;
    max_pages = 0;
    n_held_checks = 0;
    clear_hist();
  endfunction

  function void clear_hist();
    for (int v = 0; v < NV; v++) begin
      res_h1[v] = 0;
      res_h2[v] = 0;
      rsr_h1[v] = 0;
      rsr_h2[v] = 0;
      gsr_h1[v] = 0;
      calm[v]   = 0;
    end
  endfunction

  function void clear_max();
    for (int v = 0; v < NV; v++) max_hold[v] = 0;
    max_pages = 0;
  endfunction

  // rst_n / link_rst_n: the values the units take at the coming edge.
  function void sample (longint cyc, bit rst_n, bit link_rst_n);
    longint pages;
    bit all_rule;
    if (!rst_n) begin
      block_reset();
      return;
    end
    for (int unsigned v = 0; v < num_vcs; v++) begin
      longint r;
      longint take;
      if ($isunknown(
              vif.rcvd_slots[v]
          ) || $isunknown(
              vif.freed_slots[v]
          ) || $isunknown(
              {vif.evt_overrun[v], vif.evt_len_err[v], vif.evt_msg_out[v], vif.evt_abort[v]}
          )) begin
        fail($sformatf("VC %0d: unknown slot report or event (cycle %0d)", v, cyc));
        continue;
      end
      r = longint'(vif.rcvd_slots[v]);
      acc_all[v] += snd.acc_cyc[v];
      acc_sr[v] += snd.acc_cyc[v];
      rcvd_all[v] += r;
      take = (r < pre_pend[v]) ? r : pre_pend[v];
      pre_pend[v] -= take;
      rcvd_sr[v] += r - take;
      freed_all[v] += longint'(vif.freed_slots[v]);
      if (vif.evt_overrun[v]) n_overrun[v]++;
      if (vif.evt_len_err[v]) n_len_err[v]++;
      if (vif.evt_msg_out[v]) n_msg_out[v]++;
      if (vif.evt_abort[v]) n_abort_evt[v]++;
      if (rcvd_all[v] > acc_all[v])
        fail($sformatf(
             "VC %0d: %0d slots reported received, only %0d taken (cycle %0d)",
             v,
             rcvd_all[v],
             acc_all[v],
             cyc
             ));
      if (freed_all[v] > rcvd_all[v])
        fail($sformatf(
             "VC %0d: %0d slots freed, only %0d received (cycle %0d)",
             v,
             freed_all[v],
             rcvd_all[v],
             cyc
             ));
    end
    if (!link_rst_n) begin
      rst_cyc++;
      for (int unsigned v = 0; v < num_vcs; v++) begin
        if (rst_cyc > 2 && vif.grant_cum[v] != '0)
          fail($sformatf("VC %0d: grant %0d not zero in link reset", v, vif.grant_cum[v]));
        g_prev[v] = '0;
        g_sr[v] = 0;
        rcvd_sr[v] = 0;
        acc_sr[v] = 0;
        pre_pend[v] = acc_all[v] - rcvd_all[v];
        calm[v] = 0;
      end
      return;
    end
    rst_cyc = 0;
    pages = 0;
    all_rule = 1'b1;
    for (int unsigned v = 0; v < num_vcs; v++) begin
      gys_pkg::credit_t d;
      longint c;
      d = vif.grant_cum[v] - g_prev[v];
      if ($isunknown(vif.grant_cum[v])) begin
        fail($sformatf("VC %0d: grant unknown (cycle %0d)", v, cyc));
        continue;
      end
      if (d > gys_pkg::CREDIT_WINDOW)
        fail($sformatf(
             "VC %0d: grant moved from %0d to %0d, not forward (cycle %0d)",
             v,
             g_prev[v],
             vif.grant_cum[v],
             cyc
             ));
      g_prev[v] = vif.grant_cum[v];
      g_sr[v] += longint'(d);
      g_all[v] += longint'(d);
      if (snd.break_rule[v]) begin
        all_rule = 1'b0;
        continue;
      end
      if (g_sr[v] < snd.sent_sr[v])
        fail($sformatf(
             "VC %0d: far end consumed %0d slots, only %0d granted (cycle %0d)",
             v,
             snd.sent_sr[v],
             g_sr[v],
             cyc
             ));
      if (g_sr[v] < rcvd_sr[v])
        fail($sformatf(
             "VC %0d: %0d slots received, only %0d granted (cycle %0d)", v, rcvd_sr[v], g_sr[v], cyc
             ));
      if (g_sr[v] - rcvd_sr[v] > cap[v])
        fail($sformatf(
             "VC %0d: granted minus received %0d above the cap %0d (cycle %0d)",
             v,
             g_sr[v] - rcvd_sr[v],
             cap[v],
             cyc
             ));
      if (n_overrun[v] != 0)
        fail($sformatf(
             "VC %0d: overrun with a sender keeping the rule (%0d held, %0d granted on the way)",
             v,
             acc_all[v] - freed_all[v],
             g_sr[v] - rcvd_sr[v]
             ));
      check_held(v);
      c = (acc_all[v] - freed_all[v]) + (g_sr[v] - acc_sr[v]);
      if (c > max_hold[v]) max_hold[v] = c;
      if (ent_bound[v] >= 0 && c > ent_bound[v])
        fail($sformatf(
             "VC %0d: %0d slots granted and held, its entitlement is %0d (cycle %0d)",
             v,
             c,
             ent_bound[v],
             cyc
             ));
      if (ent_bound[v] >= 0 && c == ent_bound[v]) n_ent_top[v]++;
      if (c > 0) pages += (c + spr - 1) / spr + 1;
    end
    if (all_rule) begin
      if (pages > max_pages) max_pages = int'(pages);
      if (pages > num_pages)
        fail($sformatf(
             "granted and held slots need %0d pages, the buffer has %0d (cycle %0d)",
             pages,
             num_pages,
             cyc
             ));
    end
  endfunction

  // o_held_slots against granted less freed (see the class header); then the history moves on.
  function void check_held(int unsigned v);
    longint e;
    if ($isunknown(vif.held_slots[v])) fail($sformatf("VC %0d: o_held_slots unknown", v));
    else if (calm[v] >= 3) begin
      e = res_h2[v] + gsr_h1[v] - rsr_h2[v];
      if (e > 2047) e = 2047;
      if (mutate == "held" && n_held_checks == 1000) e++;
      n_held_checks++;
      if (longint'(vif.held_slots[v]) != e)
        fail($sformatf(
             "VC %0d: o_held_slots %0d, expected %0d (resident %0d, granted %0d, received %0d)",
             v,
             vif.held_slots[v],
             e,
             res_h2[v],
             gsr_h1[v],
             rsr_h2[v]
             ));
    end
    res_h2[v] = res_h1[v];
    rsr_h2[v] = rsr_h1[v];
    res_h1[v] = rcvd_all[v] - freed_all[v];
    rsr_h1[v] = rcvd_sr[v];
    gsr_h1[v] = g_sr[v];
    if (pre_pend[v] != 0) calm[v] = 0;
    else if (calm[v] < 3) calm[v]++;
  endfunction

  function longint overrun_all();
    longint n;
    n = 0;
    for (int v = 0; v < NV; v++) n += n_overrun[v];
    return n;
  endfunction
endclass
