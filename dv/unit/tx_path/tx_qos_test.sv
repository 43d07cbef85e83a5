// tx_qos_test: directed tests of gys_tx_qos against the bench's models (interfaces page,
// gys_tx_qos: credit rule, time-slot table, poison injection).
// * zero_credit: VC z holds messages in both stages (rows held, its queue full) when a link
//   reset takes every credit away; after it z gets no credit at all (a reserve of zero and no
//   share of the pool), the other VCs get plenty. The others must fill the row output while z
//   hands over nothing; then z gets credit and every message comes out once, in order, with
//   the credit never exceeded (scoreboard).
// * ts_exact: random table with slots of 1 to 4 cycles, every VC backlogged, rows always
//   taken. A message handed over in cycle t was loaded into the output stage in the last cycle
//   L < t in which that stage moved (empty or handed over, visible at the ports), and granted
//   in [L', L - 1], L' the stage's move before L. The table must allow its VC in some cycle of
//   that window; when L' = L - 1 the window is the grant cycle itself, an exact check.
// * token_return: VC a has a small token rate and every other VC tokens without limit, all at one
//   priority; a sends 64-byte messages, the others one-beat messages of a row of slots, one per
//   cycle each (a beat or more each, so under congestion the second grant never goes to a lower
//   class, and the others always request): a is served on its tokens only. Many times over a long
//   window, a link reset takes the credit away while a message of a waits in the output stage
//   (granted, paid, not handed over), so the flush returns it and it is granted again (a's credit
//   comes back a little after the others', once the packer is full again). a's handed-over slots
//   over the window must match the model's reserved share (rate times cycles), within the bucket
//   depth and two messages: a message returned pays once.
// * poison: poison injections at random times on random VCs under random traffic: the
//   scoreboard's model poisons the next good message of the VC whose TLAST beat follows the
//   request, checks it at the port, and the done events must equal the injections it made.
//   After the window, good messages go on until every request is placed, then the drain.
class tx_qos_test extends tx_test_base;
  localparam int unsigned HIST = 1 << 16;
  // Cycles allowed for every pending poison request to reach a good message after the
  // injection window: a few messages per VC with gaps of up to 20 cycles and rows taken at
  // no less than half the cycles.
  localparam longint PLACE_LIMIT = 20000;

  function new(tx_env env_);
    super.new(env_);
  endfunction

  task zero_credit();
    int unsigned z;
    longint h0[NV];
    longint s0[NV];
    real served;
    quiet_drivers();
    env.set_qos(flat_qos(16'hFFFF, 64));
    env.pcfg = gys_pkg::pack_cfg_default();
    z = urand(num_vcs);
    for (int v = 0; v < num_vcs; v++) env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    // VC z alone, rows never taken: its messages fill the queue, grant and output stages.
    env.row_ready_pct  = 0;
    env.drv[z].enabled = 1'b1;
    env.drv[z].set_sizes(1, 5);
    env.run(300);
    if (env.sb.inq[z].size() < 3)
      tx_log::fail($sformatf(
                   "zero_credit: only %0d messages of VC %0d waiting before the reset",
                   env.sb.inq[z].size(),
                   z
                   ));
    env.cm.mode[z] = tx_credit_model::CM_NONE;
    env.link_reset(3);
    env.row_ready_pct = 100;
    for (int v = 0; v < num_vcs; v++) begin
      if (v == int'(z)) continue;
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
    end
    env.run(200);
    for (int v = 0; v < NV; v++) begin
      h0[v] = env.hand_msgs_vc[v];
      s0[v] = env.hand_slots_vc[v];
    end
    env.run(3000);
    served = 0.0;
    for (int v = 0; v < num_vcs; v++) begin
      if (v != int'(z)) served += real'(env.hand_slots_vc[v] - s0[v]) / 3000.0;
    end
    if (env.hand_msgs_vc[z] != h0[z])
      tx_log::fail($sformatf(
                   "zero_credit: VC %0d without credit handed over %0d messages",
                   z,
                   env.hand_msgs_vc[z] - h0[z]
                   ));
    measured("zero_credit_slot_rate_other_vcs", served, "slots/cycle", $sformatf(
             ">= %0.4f", 0.7 * row_slot_max));
    if (served < 0.7 * row_slot_max)
      tx_log::fail($sformatf(
                   "zero_credit: the VCs with credit got %0.4f slots/cycle beside VC %0d", served, z
                   ));
    env.cm.mode[z] = tx_credit_model::CM_PLENTY;
    env.drain("zero_credit");
    env.phase_end("zero_credit", 1'b1);
    env.phase_begin();
  endtask

  task ts_exact();
    gys_pkg::qos_cfg_t c;
    bit adv[HIST];
    longint t0;
    longint n_exact;
    longint n_judged;
    quiet_drivers();
    c = flat_qos(16'hFFFF, 64);
    c.ts_en = 1'b1;
    c.ts_period = 16'(1 + urand(4));
    for (int t = 0; t < gys_pkg::TS_ENTRIES; t++) begin
      c.ts_table[t] = 8'(urand(256));
      if (urand(8) == 0) c.ts_table[t] = '0;
    end
    for (int v = 0; v < NV; v++) c.ts_table[urand(gys_pkg::TS_ENTRIES)][v] = 1'b1;
    env.set_qos(c);
    env.pcfg = gys_pkg::pack_cfg_default();
    env.block_reset(4);
    env.run(2);
    env.phase_begin();
    env.row_ready_pct = 100;
    for (int v = 0; v < num_vcs; v++) begin
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    end
    t0 = env.cyc;
    n_exact = 0;
    n_judged = 0;
    for (int i = 0; i < 8000; i++) begin
      longint t;
      longint l;
      longint lp;
      env.run(1);
      t = env.cyc - 1;
      // The output stage moves when it is empty or handed over (credit is plenty, so a held
      // message is always offered).
      adv[t%HIST] = (vif_valid0() == 1'b0) || (env.vif.msg_ready === 1'b1);
      if (env.sb.hand_mask == '0) continue;
      l = t - 1;
      while (l > t0 && !adv[l%HIST]) l--;
      lp = l - 1;
      while (lp > t0 && !adv[lp%HIST]) lp--;
      if (lp <= t0 + 2) continue;
      n_judged++;
      if (lp == l - 1) n_exact++;
      for (int v = 0; v < num_vcs; v++) begin
        bit ok;
        if (!env.sb.hand_mask[v]) continue;
        ok = 1'b0;
        for (longint g = lp; g < l; g++) ok |= env.qm.ts_allowed(v, g);
        if (!ok)
          tx_log::fail($sformatf(
                       {
                         "ts_exact: VC %0d handed over in cycle %0d, ",
                         "granted in %0d..%0d, not allowed"
                       },
                       v,
                       t,
                       lp,
                       l - 1
                       ));
      end
    end
    measured("ts_exact_grant_cycles_judged", real'(n_exact), "hand-overs", $sformatf(
             "of %0d judged, > 0", n_judged));
    if (n_exact == 0) tx_log::fail("ts_exact: no hand-over with a one-cycle grant window");
    env.drain("ts_exact");
    env.phase_end("ts_exact", 1'b0);
    env.set_qos(gys_pkg::qos_cfg_default());
    env.block_reset(4);
    env.run(2);
    env.phase_begin();
  endtask

  function bit vif_valid0();
    return env.vif.msg_valid[0] === 1'b1;
  endfunction

  task token_return();
    longint win;  // window: held messages of a are rarer at TESTCHIP, so it is longer there
    localparam longint GAP = 120;  // cycles at least between two link resets
    localparam int unsigned A_HOLD = 40;  // cycles of the others' credit before a's
    gys_pkg::qos_cfg_t c;
    int unsigned a;
    int unsigned rate;
    longint t0;
    longint s0;
    longint last_rst;
    longint n_ret;
    longint got;
    real exp_slots;
    real tol;
    quiet_drivers();
    win = (num_vcs > 2) ? 12000 : 36000;
    a = urand(num_vcs);
    // Rows taken at random (70 %), so that the packer also holds a message just loaded into
    // the output stage. a's share is a third of what round-robin among all VCs would give it,
    // so its tokens alone limit it.
    rate = int'(row_slot_max * 0.7 * 256.0 / real'(3 * num_vcs));
    c = flat_qos(16'hFFFF, 64);
    c.tb_rate[a] = 16'(rate);
    c.tb_depth[a] = 12'd16;
    env.set_qos(c);
    env.pcfg = gys_pkg::pack_cfg_default();
    env.block_reset(4);
    env.run(2);
    env.phase_begin();
    env.row_ready_pct = 70;
    // The others send one-beat messages of a row of slots, one per cycle per VC, so that they
    // always request, also through the packer's bursts of hand-overs; a sends 64 bytes.
    for (int v = 0; v < num_vcs; v++) begin
      env.drv[v].enabled = 1'b1;
      if (v == int'(a)) env.drv[v].set_sizes(4, 4);
      else env.drv[v].set_sizes(spr, spr);
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    end
    env.run(500);
    t0 = env.cyc;
    s0 = env.hand_slots_vc[a];
    last_rst = t0;
    n_ret = 0;
    while (env.cyc < t0 + win) begin
      bit held_a;
      env.run(1);
      // A message of a in the output stage and not taken this cycle is still there in the
      // next one, when the link reset takes the credit: the flush returns it.
      held_a = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (env.vif.msg_valid[p] === 1'b1 && env.vif.msg_vc[p] == gys_pkg::vc_t'(a)) held_a = 1'b1;
      end
      held_a &= env.vif.msg_ready !== 1'b1;
      if (held_a && env.cyc - last_rst >= GAP && env.cyc + 10 + A_HOLD < t0 + win) begin
        n_ret++;
        // a's credit comes back A_HOLD cycles after the others', rows held meanwhile: by then
        // the others have filled the packer's flit buffers and the path is congested, so a is not
        // served beyond its tokens by the pairing rule's uncongested case. Its bucket gains
        // meanwhile and stays below its depth.
        env.cm.mode[a] = tx_credit_model::CM_NONE;
        env.row_ready_pct = 0;
        env.link_reset(3);
        env.run(A_HOLD);
        env.cm.mode[a] = tx_credit_model::CM_PLENTY;
        env.row_ready_pct = 70;
        last_rst = env.cyc;
      end
    end
    got = env.hand_slots_vc[a] - s0;
    exp_slots = env.qm.reserved_slots(a, env.cyc - t0);
    tol = env.qm.share_tol(a);
    measured("token_return_share", real'(got) / real'(env.cyc - t0), "slots/cycle", $sformatf(
             "%0.4f +- %0.4f", exp_slots / real'(env.cyc - t0), tol / real'(env.cyc - t0)));
    measured("token_return_returned_msgs", real'(n_ret), "link resets", ">= 20");
    if (n_ret < 20)
      tx_log::fail($sformatf(
                   "token_return: only %0d link resets with a message of VC %0d held", n_ret, a));
    if (real'(got) < exp_slots - tol || real'(got) > exp_slots + tol)
      tx_log::fail($sformatf(
                   {
                     "token_return: VC %0d handed over %0d slots in %0d cycles, ",
                     "reserved %0.1f +- %0.1f"
                   },
                   a,
                   got,
                   env.cyc - t0,
                   exp_slots,
                   tol
                   ));
    env.drain("token_return");
    env.phase_end("token_return", 1'b1);
    env.set_qos(gys_pkg::qos_cfg_default());
    env.block_reset(4);
    env.run(2);
    env.phase_begin();
  endtask

  // True while a poison request of some VC waits in the model for a good message.
  function bit inj_pending();
    for (int v = 0; v < num_vcs; v++) if (env.sb.inj_armed[v]) return 1'b1;
    return 1'b0;
  endfunction

  task poison();
    longint n_req;
    longint t0;
    quiet_drivers();
    env.set_qos(flat_qos(16'hFFFF, 64));
    env.pcfg = gys_pkg::pack_cfg_default();
    env.row_ready_pct = 50 + urand(51);
    for (int v = 0; v < num_vcs; v++) begin
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
      env.drv[v].p_gap_pct = urand(50);
      env.drv[v].max_gap = 1 + urand(20);
      env.drv[v].p_err_pct = urand(10);
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    end
    n_req = 0;
    for (int i = 0; i < 6000; i++) begin
      if (urand(40) == 0) begin
        int unsigned v;
        v = urand(num_vcs);
        env.inj_poison_q[v] = 1'b1;
        env.sb.inject_poison(v, env.cyc);
        n_req++;
      end
      env.run(1);
    end
    // A request late in the window may find no good message of its VC after it (the VC
    // between messages when the drain stops the drivers, or its last message a framing error):
    // it would stay armed, in the model and in the unit, and go unchecked. Traffic goes on
    // with good messages only until the model has placed every request, so that each one is
    // checked at the port (poison bit) and by its done event; a request the unit drops then
    // shows as a mismatch there.
    for (int v = 0; v < num_vcs; v++) env.drv[v].p_err_pct = 0;
    t0 = env.cyc;
    while (inj_pending()) begin
      env.run(1);
      if (env.cyc - t0 > PLACE_LIMIT)
        tx_log::fail($sformatf("poison: injections not placed in %0d cycles", PLACE_LIMIT));
    end
    env.drain("poison");
    for (int v = 0; v < num_vcs; v++) begin
      if (env.sb.inj_armed[v])
        tx_log::fail($sformatf("poison: VC %0d injection still armed after the drain", v));
      if (env.sb.n_evt_inj[v] != env.sb.n_inj_exp[v])
        tx_log::fail($sformatf(
                     "poison: VC %0d: %0d injections done by the model, %0d o_evt_inj_poison",
                     v,
                     env.sb.n_inj_exp[v],
                     env.sb.n_evt_inj[v]
                     ));
    end
    measured("poison_injection_requests", real'(n_req), "requests", "events equal to the model");
    env.phase_end("poison", 1'b0);
    env.phase_begin();
  endtask

  task run();
    zero_credit();
    ts_exact();
    poison();
  endtask
endclass
