// rx_test_ct: the cut-through tests of the receive-path bench (cut-through page, receive buffer in
// cut-through), selected by +test=ct_*. The buffer runs with i_cut_thru high from the first block
// reset; the sender sends every flit as tentative entries and a verdict entry, resends bad and
// lost flits as go-back-N does, and records what the buffer must commit and roll back; the
// scoreboard drops aborted messages and checks every abort against that record; every committed
// message must arrive once, in order, with its data; the credit checks count only committed
// slots as received and slots freed only at a delivered message's TLAST. Each test fails unless
// its stimulus happened (bad and lost verdicts, rollbacks, aborts where they are due).
// ct_random   random traffic, random verdicts and go-back-N depth, TREADY backpressure
// ct_abort    directed: a message begun in the flit before, then a bad flit; the same with the
//             master held without TREADY; two bad flits in a row (the same flit twice, and a bad
//             flit with the next one bad by the gap); a message over three flits (interleaved)
// ct_lost_verdict  lost verdict entries, directed and random
// ct_link_reset    link resets with a flit open (tentative entries, no verdict)
// ct_latency  cycles from the good verdict entry's acceptance to the TLAST beat
// ct_rate     input and egress rates in cut-through with no bad verdict
// ct_link_reset_open  open messages cut by a link reset (rx_test link_reset_open in cut-through):
//             dropped, or ended by an abort beat when begun; never delivered as good
// ct_len_rollback  slot codes without EOM over five slots of a VC in a bad flit (a damaged
//             header): no length event; a committed over-long message: one
class rx_test_ct extends rx_test;
  localparam int unsigned CT_LAT_TARGET = 3;  // verdict entry taken to TLAST, core cycles
  localparam int unsigned VERDICT_LAG = 24;  // verdict entry held back in ct_latency, cycles
  localparam real RATE_MARGIN = 0.95;  // store-and-forward figure less 5 %
  localparam int unsigned WAIT_MAX = 20000;  // cycles for a directed step

  int unsigned n_pages_flit;  // NUM_PAGES_FLIT of the cut-through page

  function new(rx_env env_);
    super.new(env_);
    env.set_ct(1'b1);
    n_pages_flit = (gys_pkg::SLOTS_PER_FLIT + num_vcs * (spr - 1) + spr - 1) / spr;
  endfunction

  virtual task t_other();
    case (name)
      "ct_random": t_ct_random();
      "ct_abort": t_ct_abort();
      "ct_lost_verdict": t_ct_lost_verdict();
      "ct_link_reset": t_ct_link_reset();
      "ct_latency": t_ct_latency();
      "ct_rate": t_ct_rate();
      "ct_link_reset_open": t_ct_link_reset_open();
      "ct_len_rollback": t_ct_len_rollback();
      default: super.t_other();
    endcase
  endtask

  function longint aborts(int unsigned v);
    return env.sb.n_abort[v];
  endfunction

  function longint aborts_all();
    longint n;
    n = 0;
    for (int unsigned v = 0; v < num_vcs; v++) n += env.sb.n_abort[v];
    return n;
  endfunction

  function void ct_report();
    rx_sender s;
    s = env.snd;
    $display("rx_path: cut-through: %0d transmissions (%0d good, %0d bad, %0d lost), %0d replays",
             s.n_tx, s.n_tx_good, s.n_tx_bad, s.n_tx_lost, s.n_replay);
    $display("rx_path: cut-through: %0d commits, %0d rollbacks (%0d lost verdict, %0d link reset)",
             s.n_commit, s.n_rollback, s.n_rb_lost, s.n_rb_reset);
    $display("rx_path: cut-through: %0d abort beats, o_slot_ready low at most %0d cycles in a row",
             aborts_all(), env.ready_low_max);
  endfunction

  function void need(string what, longint got, longint lo);
    if (got < lo)
      env.fail($sformatf("stimulus missing: %s %0d, at least %0d needed", what, got, lo));
  endfunction

  function void random_verdicts(int unsigned bad_max, int unsigned lost_max);
    env.snd.bad_pm  = urand(bad_max + 1);
    env.snd.lost_pm = urand(lost_max + 1);
    env.snd.gbn_max = urand(4);
  endfunction

  // Waits until the sender holds and its channel and the buffer's input are empty.
  task wait_sent();
    longint t0;
    t0 = env.cyc;
    while (!(env.snd.hold && env.snd.ch_cyc.size() == 0)) begin
      env.run(1);
      if (env.cyc - t0 > WAIT_MAX) env.fail("directed step: the sender did not send its flit");
    end
    env.run(4);
  endtask

  // ---------------------------------------------------------------------------------------
  task t_ct_random();
    for (int r = 0; r < 24; r++) begin
      random_sender();
      random_tready(30);
      random_verdicts(150, 40);
      env.stall_pct = urand(8);
      env.stall_max = 1 + urand(300);
      queue_msgs(num_vcs * 150, all_vcs());
      env.drain(300000);
    end
    ct_report();
    need("bad verdicts", env.snd.n_tx_bad, 1);
    need("lost verdicts", env.snd.n_tx_lost, 1);
    need("abort beats", aborts_all(), 1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed: a quiet sender (no delay, one entry per cycle), TREADY high.
  function void directed_setup();
    env.snd.pace_line = 1'b0;
    env.snd.grant_delay = 0;
    env.snd.data_delay = 0;
    env.snd.interleave_pct = 0;
    env.snd.partial_pct = 0;
    env.snd.bad_pm = 0;
    env.snd.lost_pm = 0;
    env.snd.gbn_max = 0;
    env.stall_pct = 0;
    for (int v = 0; v < NV; v++) begin
      env.tready_pct[v] = 100;
      env.freeze[v] = 1'b0;
    end
  endfunction

  function void plan(int unsigned verdict, int unsigned gbn = 0);
    env.snd.plan_v.push_back(verdict);
    env.snd.plan_gbn.push_back(gbn);
  endfunction

  // Flit k: messages of 5, 5 and 1 slots on VC v and the first four slots of a 5-slot message D,
  // committed; its fifth slot goes into the next flit. Returns with D's first beat out (or, with
  // hold_master, presented and held without TREADY), the sender holding.
  task split_first(int unsigned v, bit hold_master, bit interleave);
    longint n0;
    longint t0;
    directed_setup();
    n0 = env.sb.n_out[v];
    env.snd.tx_left = 1;
    if (interleave) env.snd.interleave_pct = 100;
    plan(env.snd.V_GOOD);
    env.snd.add_msg(v, 5, 1'b0);
    env.snd.add_msg(v, 5, 1'b0);
    env.snd.add_msg(v, 1, 1'b0);
    env.snd.add_msg(v, 5, 1'b0);
    wait_sent();
    env.snd.interleave_pct = 0;
    t0 = env.cyc;
    while (env.sb.n_out[v] < n0 + 3) begin
      env.run(1);
      if (env.cyc - t0 > WAIT_MAX) env.fail("directed step: the first three messages not out");
    end
    if (hold_master) begin
      env.freeze[v] = 1'b1;
      while (!(env.vif.m_tvalid[v] && env.sb.got[v].size() == 0)) begin
        env.run(1);
        if (env.cyc - t0 > WAIT_MAX) env.fail("directed step: the split message not presented");
      end
      env.run(10);
      if (env.sb.got[v].size() != 0) env.fail("directed step: a beat moved without TREADY");
    end else begin
      while (env.sb.got[v].size() == 0) begin
        env.run(1);
        if (env.cyc - t0 > WAIT_MAX) env.fail("directed step: the split message did not begin");
      end
    end
  endtask

  function void expect_aborts(string what, int unsigned v, longint a0, longint lo, longint hi);
    longint n;
    n = aborts(v) - a0;
    $display("rx_path: %s: %0d abort beats on VC %0d", what, n, v);
    if (n < lo || n > hi)
      env.fail($sformatf("%s: %0d abort beats on VC %0d, expected %0d to %0d", what, n, v, lo, hi));
  endfunction

  task t_ct_abort();
    int unsigned v;
    int unsigned w;
    longint a0;
    longint aw;
    for (int r = 0; r < 2 * num_vcs; r++) begin
      v  = r % num_vcs;
      w  = (v + 1) % num_vcs;
      // A message begun in the flit before, its first beats out, then a bad flit: the abort beat,
      // then the message again, whole, after the replay.
      a0 = aborts(v);
      split_first(v, 1'b0, 1'b0);
      plan(env.snd.V_BAD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      env.drain(100000);
      expect_aborts("begun, then a bad flit", v, a0, 1, 1);
      // The same with the first beat presented and held without TREADY through the rollback: it
      // is not withdrawn, it transfers when TREADY comes, then the abort beat.
      a0 = aborts(v);
      split_first(v, 1'b1, 1'b0);
      plan(env.snd.V_BAD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      env.run(60 + urand(100));
      env.freeze[v] = 1'b0;
      env.drain(100000);
      // Whether a first beat presented but not yet transferred at the rollback takes the abort
      // beat after it, or goes on as the first beat of the redelivery, the page leaves open.
      expect_aborts("begun and held without TREADY, then a bad flit", v, a0, 0, 1);
      // Two bad flits in a row: the flit twice. The second rollback aborts the message again only
      // if its first beat was sent again in between.
      a0 = aborts(v);
      split_first(v, 1'b0, 1'b0);
      plan(env.snd.V_BAD);
      plan(env.snd.V_BAD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      env.drain(100000);
      expect_aborts("the same flit bad twice", v, a0, 1, 2);
      // Two bad flits in a row: a bad flit holding the split message's end and the start of a
      // second message, and the next flit bad by the sequence gap; both resent. The second flit's
      // slots follow the split message's first part in the buffer, so the message may be sent
      // again before their rollback and aborted a second time.
      a0 = aborts(v);
      split_first(v, 1'b0, 1'b0);
      for (int i = 0; i < 4; i++) env.snd.add_msg(v, 5, 1'b0);
      plan(env.snd.V_BAD, 1);
      plan(env.snd.V_GOOD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      env.drain(100000);
      expect_aborts("a bad flit and the next one", v, a0, 1, 2);
      // A message over three flits: its first four slots in flit k, a flit of another VC's whole
      // messages, its end in the third flit. A bad verdict of the middle flit holds none of its
      // slots (no abort on its VC); a bad verdict of the third one aborts it.
      a0 = aborts(v);
      aw = aborts(w);
      split_first(v, 1'b0, 1'b1);
      for (int i = 0; i < 3; i++) env.snd.add_msg(w, 5, 1'b0);
      plan(env.snd.V_BAD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = 2;
      wait_sent();
      expect_aborts("three flits, the middle one bad", v, a0, 0, 0);
      plan(env.snd.V_BAD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      env.drain(100000);
      expect_aborts("three flits, the last one bad", v, a0, 1, 1);
      expect_aborts("three flits, the other VC's flit bad", w, aw, 0, 1);
    end
    ct_report();
    // The rollback keeps o_slot_ready low for at most NUM_PAGES_FLIT + 2 cycles; the light
    // directed traffic has no other stall (2 cycles of margin for the input register).
    measured("ct_slot_ready_low_max", real'(env.ready_low_max), "cycles", $sformatf(
             "<= %0d (NUM_PAGES_FLIT + 2, plus 2)", n_pages_flit + 4));
    check_max("ct_slot_ready_low_max", real'(env.ready_low_max), real'(n_pages_flit + 4));
  endtask

  // ---------------------------------------------------------------------------------------
  task t_ct_lost_verdict();
    longint a0;
    // Directed: the split message's second flit loses its verdict entry; the next flit (its
    // replay, the other flit_tgl) rolls it back, which aborts the message.
    for (int r = 0; r < 2 * num_vcs; r++) begin
      int unsigned v;
      v  = r % num_vcs;
      a0 = aborts(v);
      split_first(v, r % 4 >= 2, 1'b0);
      plan(env.snd.V_LOST);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      if (r % 4 >= 2) begin
        env.run(60 + urand(100));
        env.freeze[v] = 1'b0;
      end
      env.drain(100000);
      expect_aborts("lost verdict of the split message's end", v, a0, r % 4 >= 2 ? 0 : 1, 1);
    end
    // Random: lost verdicts mostly, some bad ones, backpressure.
    for (int r = 0; r < 16; r++) begin
      random_sender();
      random_tready(30);
      env.snd.lost_pm = 50 + urand(150);
      env.snd.bad_pm  = urand(50);
      env.snd.gbn_max = urand(4);
      env.stall_pct   = urand(8);
      env.stall_max   = 1 + urand(300);
      queue_msgs(num_vcs * 120, all_vcs());
      env.drain(300000);
    end
    ct_report();
    need("lost verdicts", env.snd.n_tx_lost, 20);
    // Every lost verdict is followed by a flit of the other flit_tgl (its replay at the latest).
    if (env.snd.n_rb_lost != env.snd.n_tx_lost)
      env.fail($sformatf(
               "%0d verdicts lost, %0d found by the next flit's flit_tgl",
               env.snd.n_tx_lost,
               env.snd.n_rb_lost
               ));
  endtask

  // ---------------------------------------------------------------------------------------
  // Link resets with a flit open at the buffer: its tentative entries taken, no verdict. The
  // reset rolls it back (an abort where its message had begun); the far end's flits not yet
  // committed are lost with the reset, the committed ones are delivered.
  task t_ct_link_reset();
    for (int r = 0; r < 30; r++) begin
      random_sender();
      random_tready(30);
      random_verdicts(100, 20);
      queue_msgs(num_vcs * 60, all_vcs());
      env.run(300 + urand(1500));
      queue_msgs(num_vcs * 10, all_vcs());  // a flit to cut, whatever was sent meanwhile
      env.snd.cut_next = 1'b1;
      wait_sent();
      if (!env.snd.open) env.fail("link reset round: no flit open at the buffer");
      for (int v = 0; v < NV; v++) env.freeze[v] = urand(3) == 0;
      env.link_reset(16 + urand(20));
      env.snd.hold = 1'b0;
      queue_msgs(num_vcs * 20, all_vcs());
      env.run(300 + urand(2000));
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
      queue_msgs(num_vcs * 20, all_vcs());
      env.drain(300000);
    end
    ct_report();
    need("link resets with a flit open", env.snd.n_rb_reset, 30);
  endtask

  // ---------------------------------------------------------------------------------------
  task t_ct_link_reset_open();
    t_link_reset_open();
    ct_report();
    need("link resets with a flit open", env.snd.n_rb_reset, 1);
    need("abort beats", aborts_all(), 1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Length rule and rollback (events page, RXB_LEN_ERR: a received message longer than five
  // slots). Per round on one VC: whole messages of 5, 5 and 1 slots and the first four slots of
  // a split message D committed (split_first's flit, so the VC's open message has four slots),
  // then the flit with D's end and two more messages sent with every EOM cleared (a damaged
  // header: the length rule meets a fifth slot without EOM) and a bad verdict, then its replay
  // intact: no length event may come. Then over-long messages (seven slots, one EOM) in good
  // flits: one event each, as the model predicts (final_checks compares the counts exactly).
  task t_ct_len_rollback();
    longint n_bad;
    for (int unsigned r = 0; r < 2 * num_vcs; r++) begin
      int unsigned v;
      v = r % num_vcs;
      split_first(v, 1'b0, 1'b0);
      for (int i = 0; i < 2; i++) env.snd.add_msg(v, 3, 1'b0);
      env.snd.damage_next = 1'b1;
      plan(env.snd.V_BAD);
      plan(env.snd.V_GOOD);
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      env.drain(100000);
      for (int unsigned w = 0; w < num_vcs; w++) begin
        if (env.cc.n_len_err[w] != 0)
          env.fail($sformatf(
                   "VC %0d: %0d length events for slots that a rollback removed (round %0d)",
                   w,
                   env.cc.n_len_err[w],
                   r
                   ));
      end
    end
    n_bad = env.snd.n_tx_bad;
    $display("rx_path: ct_len_rollback: %0d damaged flits rolled back, no length event", n_bad);
    need("damaged flits with a bad verdict", n_bad, 2 * num_vcs);
    directed_setup();
    for (int unsigned r = 0; r < 2 * num_vcs; r++) begin
      env.snd.add_msg(r % num_vcs, gys_pkg::MSG_MAX_SLOTS + 2, 1'b0, 1'b1);
      env.snd.add_msg(r % num_vcs, 2, 1'b0);
    end
    env.drain(100000);
    for (int unsigned v = 0; v < num_vcs; v++) begin
      $display("rx_path: ct_len_rollback: VC %0d: %0d length events, %0d predicted", v,
               env.cc.n_len_err[v], env.ref_m.n_len_err[v]);
      need("length errors of committed slots", env.ref_m.n_len_err[v], 2);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // One message at a time on every VC, sizes 5, 1, SLOTS_PER_ROW + 1 and 2, the verdict entry
  // held back VERDICT_LAG cycles behind the flit's other entries so that every beat but the
  // TLAST one has left (checked for messages of more than one beat): cycles from the cycle the
  // verdict entry is taken to the TLAST beat.
  task t_ct_latency();
    int unsigned sizes[4];
    int unsigned worst;
    longint lead_min;
    sizes = '{5, 1, spr + 1, 2};
    worst = 0;
    lead_min = -1;
    directed_setup();
    env.snd.verdict_delay = VERDICT_LAG;
    for (int i = 0; i < 4 * num_vcs; i++) begin
      int unsigned v;
      int unsigned n;
      longint m0;
      longint lat;
      longint t0;
      v = i % num_vcs;
      n = sizes[i/num_vcs];
      env.run(100);
      m0 = env.sb.n_out[v];
      env.snd.add_msg(v, n, 1'b0);
      t0 = env.cyc;
      while (env.sb.n_out[v] == m0) begin
        env.run(1);
        if (env.cyc - t0 > WAIT_MAX) env.fail("ct_latency: message not delivered");
      end
      lat = env.sb.last_tlast_cyc[v] - env.snd.last_verdict_cyc;
      $display("rx_path: VC %0d, %0d-slot message: %0d cycles verdict entry to TLAST, %s %0d", v,
               n, lat, "first beat out before the verdict by",
               env.snd.last_verdict_cyc - env.sb.last_beat0_cyc[v]);
      if (!env.snd.last_verdict_good) env.fail("ct_latency: the last verdict was not good");
      if (lat > worst) worst = int'(lat);
      if (n > spr) begin
        longint lead;
        lead = env.snd.last_verdict_cyc - env.sb.last_beat0_cyc[v];
        if (lead <= 0)
          env.fail($sformatf(
                   "VC %0d: first beat of a %0d-slot message not out before its verdict (%0d)",
                   v,
                   n,
                   lead
                   ));
        if (lead_min < 0 || lead < lead_min) lead_min = lead;
      end
      env.drain(2000);
    end
    measured("ct_latency_verdict_to_tlast", real'(worst), "core cycles", $sformatf(
             "<= %0d (unit figure)", CT_LAT_TARGET));
    measured("ct_first_beat_before_verdict_min", real'(lead_min), "core cycles", $sformatf(
             "> 0, verdict entry %0d cycles behind", VERDICT_LAG));
    check_max("ct_latency_verdict_to_tlast", real'(worst), real'(CT_LAT_TARGET));
  endtask

  // ---------------------------------------------------------------------------------------
  // Rates with every verdict good, against the store-and-forward figures of the gys_rx_buf unit
  // page (rx_path bench; SOCKET: 1.000 entry, 3.75 slots, 1.50 beats on all VCs, 1.00 beat on one
  // VC per cycle; TESTCHIP: 1.000 entry, 1.00 slot, 1.00 beat) less 5 %. In cut-through a flit's
  // verdict entry is always sent, so at one entry per cycle the input carries at most
  // 15 / ent_per_flit slots per cycle (3.75 at SOCKET, 0.9375 at TESTCHIP): where that is below
  // the store-and-forward figure, the bound is that figure less 5 %.
  task t_ct_rate();
    real sf_slots;
    real sf_out;
    real sf_one;
    real in_bound;
    real out_bound;
    real one_bound;
    real slots_pc;
    real entries_pc;
    real ready_pct;
    real beats_pc;
    int unsigned beats_per_msg;
    int unsigned ent;
    longint c0;
    longint e0;
    longint v0;
    longint lo0;
    longint s0;
    longint s1;
    longint b0;
    ent = 16 / spr;
    beats_per_msg = (5 + spr - 1) / spr;
    sf_slots = (cfg_num == gys_cfg_pkg::CFG_SOCKET) ? 3.75 : 1.00;
    sf_out = (cfg_num == gys_cfg_pkg::CFG_SOCKET) ? 1.50 : 1.00;
    sf_one = 1.00;
    in_bound = 15.0 / real'(ent);
    if (in_bound > sf_slots) in_bound = sf_slots;
    out_bound = in_bound / 5.0 * real'(beats_per_msg);
    if (out_bound > sf_out) out_bound = sf_out;
    one_bound = out_bound;
    if (one_bound > sf_one) one_bound = sf_one;
    directed_setup();
    // Input: entries offered in every cycle, all VCs, random sizes.
    top_up(16, all_vcs());
    for (int i = 0; i < 1000; i++) begin
      env.run(1);
      top_up(16, all_vcs());
    end
    c0  = env.cyc;
    e0  = env.snd.n_ent_acc;
    v0  = env.snd.n_valid_cyc;
    lo0 = env.snd.n_ready_low;
    s0  = 0;
    for (int v = 0; v < num_vcs; v++) s0 += env.cc.acc_all[v];
    for (int i = 0; i < 6000; i++) begin
      env.run(1);
      top_up(16, all_vcs());
    end
    s1 = 0;
    for (int v = 0; v < num_vcs; v++) s1 += env.cc.acc_all[v];
    entries_pc = real'(env.snd.n_ent_acc - e0) / real'(env.cyc - c0);
    slots_pc = real'(s1 - s0) / real'(env.cyc - c0);
    ready_pct = 100.0 * real'((env.snd.n_valid_cyc - v0) - (env.snd.n_ready_low - lo0)) /
        real'(env.snd.n_valid_cyc - v0);
    measured("ct_in_entries_per_cycle", entries_pc, "entries/cycle", $sformatf(
             ">= %0.3f", RATE_MARGIN));
    measured("ct_in_slot_ready_high", ready_pct, "% of offered cycles", "reported");
    measured("ct_in_slots_per_cycle", slots_pc, "slots/cycle", $sformatf(
             ">= %0.3f (store-and-forward %0.2f)", RATE_MARGIN * in_bound, sf_slots));
    check_min("ct_in_entries_per_cycle", entries_pc, RATE_MARGIN);
    check_min("ct_in_slots_per_cycle", slots_pc, RATE_MARGIN * in_bound);
    for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
    env.drain(100000);
    // Egress: 80-byte messages on every VC at one entry per cycle, TREADY high.
    for (int i = 0; i < 1500; i++) begin
      env.run(1);
      top_up(8, all_vcs(), 5);
    end
    c0 = env.cyc;
    b0 = env.sb.n_beats;
    for (int i = 0; i < 6000; i++) begin
      env.run(1);
      top_up(8, all_vcs(), 5);
    end
    beats_pc = real'(env.sb.n_beats - b0) / real'(env.cyc - c0);
    measured("ct_out_beats_per_cycle", beats_pc, "beats/cycle", $sformatf(
             ">= %0.3f (store-and-forward %0.2f)", RATE_MARGIN * out_bound, sf_out));
    check_min("ct_out_beats_per_cycle", beats_pc, RATE_MARGIN * out_bound);
    for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
    env.drain(100000);
    // One VC alone.
    begin
      int unsigned v;
      v = urand(num_vcs);
      for (int i = 0; i < 1500; i++) begin
        env.run(1);
        top_up(8, NV'(1) << v, 5);
      end
      c0 = env.cyc;
      b0 = env.sb.n_beats_vc[v];
      for (int i = 0; i < 6000; i++) begin
        env.run(1);
        top_up(8, NV'(1) << v, 5);
      end
      beats_pc = real'(env.sb.n_beats_vc[v] - b0) / real'(env.cyc - c0);
      measured("ct_out_one_vc_beats_per_cycle", beats_pc, "beats/cycle", $sformatf(
               ">= %0.3f (store-and-forward %0.2f)", RATE_MARGIN * one_bound, sf_one));
      check_min("ct_out_one_vc_beats_per_cycle", beats_pc, RATE_MARGIN * one_bound);
      for (int w = 0; w < NV; w++) env.snd.pend[w].delete();
      env.drain(100000);
    end
    need("good verdicts", env.snd.n_tx_good, 100);
    if (env.snd.n_tx_bad + env.snd.n_tx_lost != 0) env.fail("ct_rate: a verdict was not good");
  endtask
endclass
