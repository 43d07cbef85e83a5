// rx_test: the tests of the receive-path bench, one task each, selected by +test=NAME (default
// random). Each test sets the sender, TREADY and credit values, runs traffic, drains and runs
// the end-of-test checks. Measured figures are printed as "MEASURED rx_path <name> <value>
// <unit> (target ...)" and compared with their targets, which come from the specification
// (targets page and architecture budgets) scaled to the row width where the text says so.
class rx_test;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam real CORE_PER_LANE = 1.28;  // 500 MHz core clock over 390.625 MHz lane clock
  localparam int unsigned RX_LAT_BUDGET = 8;  // receive buffer and egress, core cycles
  localparam int unsigned LAT_TARGET = 60;  // fabric in to far fabric out, core cycles
  localparam int unsigned RTT_LANE = 160;  // channel round trip of the one-VC target
  localparam real MSG_RATE_TARGET = 0.68;  // messages per lane cycle at SOCKET
  localparam int unsigned BACKLOG_WIN = 8;  // cycles of the backlog egress measurement

  rx_env env;
  int unsigned num_vcs;
  int unsigned spr;
  int unsigned cfg_num;
  string name;

  function new(rx_env env_);
    env = env_;
    num_vcs = env.num_vcs;
    spr = env.spr;
    cfg_num = env.cfg_num;
    if (!$value$plusargs("test=%s", name)) name = "random";
    env.test_name = name;
  endfunction

  static function int unsigned urand(int unsigned n);
    int unsigned r;
    r = $urandom;
    return r % n;
  endfunction

  function void measured(string what, real value, string unit, string target);
    $display("MEASURED rx_path %s %0.3f %s (target %s)", what, value, unit, target);
  endfunction

  function void check_min(string what, real value, real bound);
    if (value < bound) env.fail($sformatf("%s %0.3f below its target %0.3f", what, value, bound));
  endfunction

  function void check_max(string what, real value, real bound);
    if (value > bound) env.fail($sformatf("%s %0.3f above its target %0.3f", what, value, bound));
  endfunction

  // Queues n random messages on the VCs of mask: 1 to 5 slots (or fixed), some poisoned, some
  // (bad_pct per mille) longer than five slots with a single EOM.
  function void queue_msgs(int unsigned n, logic [NV-1:0] mask, int unsigned slots = 0,
                           int unsigned poison_pct = 10, int unsigned bad_pm = 0);
    int unsigned k;
    k = 0;
    while (k < n) begin
      int unsigned v;
      int unsigned s;
      v = urand(num_vcs);
      if (!mask[v]) continue;
      s = (slots != 0) ? slots : 1 + urand(gys_pkg::MSG_MAX_SLOTS);
      if (bad_pm != 0 && urand(1000) < bad_pm)
        env.snd.add_msg(v, gys_pkg::MSG_MAX_SLOTS + 1 + urand(7), urand(100) < poison_pct, 1'b1);
      else env.snd.add_msg(v, s, urand(100) < poison_pct);
      k++;
    end
  endfunction

  // Keeps at least depth messages queued on each VC of mask.
  function void top_up(int unsigned depth, logic [NV-1:0] mask, int unsigned slots = 0,
                       int unsigned poison_pct = 0);
    for (int unsigned v = 0; v < num_vcs; v++) begin
      if (!mask[v]) continue;
      while (env.snd.queued(
          v
      ) < depth)
      env.snd.add_msg(v, (slots != 0) ? slots : 1 + urand(5), urand(100) < poison_pct);
    end
  endfunction

  function logic [NV-1:0] all_vcs();
    return NV'((1 << num_vcs) - 1);
  endfunction

  function void random_tready(int unsigned lo);
    for (int v = 0; v < NV; v++) env.tready_pct[v] = lo + urand(101 - lo);
  endfunction

  function void random_sender();
    env.snd.grant_delay = urand(4) == 0 ? 0 : urand(60);
    env.snd.data_delay = urand(4) == 0 ? 0 : urand(60);
    env.snd.pace_line = urand(2);
    env.snd.interleave_pct = urand(30);
    env.snd.partial_pct = urand(15);
  endfunction

  task start();
    env.block_reset(20);
  endtask

  task run();
    $display("rx_path: CONFIG %0d, %0d VCs, %0d slots per entry, %0d pages, test %s", cfg_num,
             num_vcs, spr, env.num_pages, name);
    start();
    case (name)
      "random": t_random();
      "random_cfg": t_random_cfg();
      "backpressure": t_backpressure();
      "len_err": t_len_err();
      "overrun": t_overrun();
      "link_reset": t_link_reset();
      "block_reset": t_block_reset();
      "credit_req": t_credit_req();
      "avail": t_avail();
      "in_rate": t_in_rate();
      "out_rate": t_out_rate();
      "vc_alone": t_vc_alone();
      "reserve": t_reserve();
      "latency": t_latency();
      "link_reset_open": t_link_reset_open();
      default: t_other();
    endcase
    env.final_checks();
    $display("rx_path: %0d cycles, %0d messages delivered, %0d link resets, %0d block resets",
             env.cyc, env.sb.out_all(), env.n_link_resets, env.n_block_resets);
    $display("rx_path: credit balance (o_held_slots) checked %0d times since the last block reset",
             env.cc.n_held_checks);
  endtask

  // A test of a file of its own (a subclass) overrides this.
  virtual task t_other();
    env.fail($sformatf("unknown test %s", name));
  endtask

  // All VCs, random sizes, poison, split messages, partial flits, random TREADY with stalls,
  // random round trip and pacing.
  task t_random();
    for (int r = 0; r < 40; r++) begin
      random_sender();
      random_tready(30);
      env.stall_pct = urand(8);
      env.stall_max = 1 + urand(300);
      queue_msgs(num_vcs * 250, all_vcs());
      env.drain(200000);
    end
  endtask

  // Random tuning values, set under block reset as the unit takes them (steady values): caps
  // from 8 to 1023 slots (half the rounds below 64, so that credit limits the far end all the
  // time), reserves from 0 to twice the reset value (their sum may pass the usable pages, which
  // the unit clamps), thresholds and timer random; then random traffic with TREADY stalls,
  // drained and counted before the next round.
  task t_random_cfg();
    gys_pkg::credit_cfg_t d;
    d = gys_pkg::credit_cfg_default(num_vcs, gys_cfg_pkg::RXBUF_BYTES_TAB[cfg_num], 16 * spr);
    for (int r = 0; r < 12; r++) begin
      gys_pkg::credit_cfg_t c;
      bit low_cap;
      c = d;
      low_cap = urand(2);
      for (int v = 0; v < num_vcs; v++) begin
        c.cap_slots[v] = 11'(low_cap ? 8 + urand(56) : 8 + urand(1016));
        c.reserve_pages[v] = 10'(urand(2 * int'(d.reserve_pages[v]) + 1));
        c.thresh_slots[v] = 11'(urand(100));
      end
      c.credit_timer = 16'(urand(500));
      env.set_ccfg(c);
      env.block_reset(20);
      random_sender();
      random_tready(30);
      env.stall_pct = urand(8);
      env.stall_max = 1 + urand(300);
      queue_msgs(num_vcs * 120, all_vcs());
      env.drain(300000);
      $display("rx_path: round %0d, caps %0s, %0d messages delivered", r,
               low_cap ? "below 64" : "up to 1023", env.sb.out_all());
      env.final_checks();
    end
  endtask

  // VCs held without TREADY for long stretches while the others run: the buffer fills, no
  // slot of a sender that keeps the rule is lost, the other VCs keep moving.
  task t_backpressure();
    for (int r = 0; r < 30; r++) begin
      logic [NV-1:0] frozen;
      longint out0;
      random_sender();
      env.snd.pace_line = 1'b0;
      random_tready(50);
      frozen = '0;
      for (int v = 0; v < num_vcs; v++) frozen[v] = urand(3) == 0;
      if (num_vcs > 1 && frozen == all_vcs()) frozen[urand(num_vcs)] = 1'b0;
      for (int v = 0; v < NV; v++) env.freeze[v] = frozen[v];
      queue_msgs(num_vcs * 150, all_vcs());
      out0 = 0;
      for (int v = 0; v < num_vcs; v++) if (!frozen[v]) out0 += env.sb.n_out[v];
      env.run(1500 + urand(3000));
      if (frozen != all_vcs()) begin
        longint out1;
        out1 = 0;
        for (int v = 0; v < num_vcs; v++) if (!frozen[v]) out1 += env.sb.n_out[v];
        if (out1 == out0) env.fail("no VC delivered while some VCs were held without TREADY");
      end
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
      env.drain(200000);
    end
    $display("rx_path: largest page sum of grants and held slots %0d of %0d", env.cc.max_pages,
             env.num_pages);
  endtask

  // Messages longer than five slots with a single EOM: the fifth slot ends the message, which is
  // delivered poisoned and counted; the rest is a message of its own.
  task t_len_err();
    longint n;
    for (int r = 0; r < 20; r++) begin
      random_sender();
      random_tready(40);
      queue_msgs(num_vcs * 150, all_vcs(), 0, 20, 150);
      env.drain(200000);
    end
    n = 0;
    for (int v = 0; v < num_vcs; v++) n += env.ref_m.n_len_err[v];
    if (n == 0) env.fail("no length error was stimulated");
    $display("rx_path: %0d length errors predicted and counted", n);
  endtask

  // One VC sends far beyond its credit with its TREADY held low: the overrun is counted on that
  // VC only, and every other VC, keeping the rule and sending throughout, is delivered exactly
  // and keeps moving. The overrunning VC stays out of the grant checks to the end.
  task t_overrun();
    int unsigned ov;
    longint out0;
    longint out1;
    logic [NV-1:0] others;
    ov = urand(num_vcs);
    env.sb.loose[ov] = 1'b1;
    env.ref_m.track_all[ov] = 1'b1;
    env.snd.break_rule[ov] = 1'b1;
    random_tready(60);
    env.freeze[ov] = 1'b1;
    env.snd.pace_line = 1'b0;
    others = all_vcs();
    others[ov] = 1'b0;
    for (int i = 0; i < 2 * env.num_pages * spr / 5 + 40; i++) env.snd.add_msg(ov, 5, 1'b0);
    top_up(4, others);
    env.run(200);
    out0 = env.sb.out_all();
    while (env.snd.queued(
        ov
    ) != 0) begin
      env.run(1);
      top_up(4, others);
      if (env.cyc > 200000) env.fail("the overrunning VC could not send");
    end
    for (int i = 0; i < 1000; i++) begin
      env.run(1);
      top_up(4, others);
    end
    out1 = env.sb.out_all();
    $display("rx_path: VC %0d sent %0d slots on %0d granted: %0d overrun events, %0d received", ov,
             env.snd.sent_sr[ov], env.cc.g_sr[ov], env.cc.n_overrun[ov], env.cc.rcvd_all[ov]);
    if (env.cc.n_overrun[ov] == 0)
      env.fail($sformatf(
               "VC %0d sent %0d slots on %0d granted, no overrun counted",
               ov,
               env.snd.sent_sr[ov],
               env.cc.g_sr[ov]
               ));
    if (others != '0 && out1 == out0) env.fail("other VCs stopped while one VC overran");
    env.freeze[ov] = 1'b0;
    env.drain(200000);
    // The overrunning VC empties too: what was reported received is freed, and what was freed
    // was delivered (no page leaks, the credit unit's resident count returns to zero). A dropped
    // EOM leaves an open message of up to four slots stored; a last one-slot message, sent into
    // the now empty buffer, ends it.
    env.snd.add_msg(ov, 1, 1'b0);
    for (int i = 0; i < 40000; i++) begin
      if (env.cc.freed_all[ov] == env.cc.rcvd_all[ov] && !env.vif.m_tvalid[ov]) break;
      env.run(1);
    end
    env.run(60);
    $display("rx_path: VC %0d after the release: %0d messages, %0d slots delivered, %0d received",
             ov, env.sb.n_out_loose[ov], env.sb.n_slots_loose[ov], env.cc.rcvd_all[ov]);
    if (env.cc.freed_all[ov] != env.cc.rcvd_all[ov])
      env.fail($sformatf(
               "VC %0d: %0d slots received, %0d freed after the drain",
               ov,
               env.cc.rcvd_all[ov],
               env.cc.freed_all[ov]
               ));
    if (env.sb.n_slots_loose[ov] != env.cc.freed_all[ov])
      env.fail($sformatf(
               "VC %0d: %0d slots delivered, %0d freed",
               ov,
               env.sb.n_slots_loose[ov],
               env.cc.freed_all[ov]
               ));
    if (env.sb.n_out_loose[ov] == 0) env.fail($sformatf("VC %0d delivered nothing", ov));
  endtask

  // Link resets under traffic: the credit unit clears its counts, the buffer keeps the whole
  // messages it holds and delivers them, the new grants still fit the buffer. Clean resets wait
  // until nothing is on the way; the others cut entries on the way and a message in the middle
  // (its slots taken before the reset are an open message, which the model drops).
  task t_link_reset();
    for (int r = 0; r < 40; r++) begin
      bit clean;
      random_sender();
      random_tready(30);
      clean = (r % 2 == 0) || r == 39;
      queue_msgs(num_vcs * 60, all_vcs());
      env.run(300 + urand(1500));
      if (clean) begin
        env.snd.paused = 1'b1;
        while (!env.snd.idle()) env.run(1);
      end
      // Some VCs keep their slots in the buffer across the reset and for a while after it.
      for (int v = 0; v < NV; v++) env.freeze[v] = urand(2);
      env.link_reset(16 + urand(20));
      env.snd.paused = 1'b0;
      queue_msgs(num_vcs * 20, all_vcs());
      env.run(300 + urand(2000));
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
      queue_msgs(num_vcs * 20, all_vcs());
      env.drain(200000);
    end
  endtask

  // Open messages cut by a link reset (protocol page: a message lost with a link reset may be lost
  // whole, two messages are never delivered as one; cut-through page: every message completes
  // exactly once and in order). Each round sends directed flits: on every VC (on the round's VC
  // always, on the others in three rounds of four) whole messages of 1 to 5 slots and then the
  // first 1 to 4 slots of a message whose EOM never comes, the VCs' slots interleaved; some VCs'
  // TREADY is held, with more whole messages before the open one, so that whole messages wait in
  // the buffer through the reset and the open message's pages are still in the page list. In
  // cut-through the flits commit, and in half of the rounds a further flit with the rest of the
  // open messages (their EOM slots) is taken without its verdict. Then a link reset of 1 to 3 or of
  // 16 and more cycles, new messages on every VC, and the drain: the scoreboard compares every
  // delivered message with the model, which drops each open message at the reset, so a cut
  // message delivered as good, alone or merged with the VC's next one, fails; in cut-through a
  // begun one ends with an abort beat checked against the reset. Counts: the cut messages the
  // model saw, the messages and slots delivered, received and freed (final_checks).
  task t_link_reset_open();
    int unsigned rounds;
    longint n_cut;
    longint n_cut_slots;
    rounds = 2 * num_vcs + 6;
    for (int unsigned r = 0; r < rounds; r++) begin
      gys_pkg::slot_tag_t t[$];
      logic [gys_pkg::SLOT_W-1:0] d[$];
      gys_pkg::slot_tag_t seq_t[NV][$];
      logic [gys_pkg::SLOT_W-1:0] seq_d[NV][$];
      int unsigned need_c[NV];
      int unsigned left;
      int unsigned nfl;
      bit tail;
      longint t0;
      env.snd.pace_line = 1'b0;
      env.snd.grant_delay = urand(3) == 0 ? urand(40) : 0;
      env.snd.data_delay = 0;
      env.snd.interleave_pct = 0;
      env.snd.partial_pct = 0;
      env.snd.bad_pm = 0;
      env.snd.lost_pm = 0;
      env.snd.gbn_max = 0;
      env.stall_pct = 0;
      random_tready(50);
      for (int v = 0; v < NV; v++) env.freeze[v] = (urand(4) == 0);
      // Per VC: whole messages, then the open part.
      left = 0;
      for (int unsigned v = 0; v < num_vcs; v++) begin
        int unsigned nw;
        seq_t[v].delete();
        seq_d[v].delete();
        need_c[v] = 0;
        if (v != r % num_vcs && urand(4) == 0) continue;
        // A VC held without TREADY gets more whole messages, so that its egress queue is full
        // and the open message's pages stay in its page list.
        nw = env.freeze[v] ? 3 + urand(5) : urand(3);
        for (int unsigned m = 0; m <= nw; m++) begin
          rx_msg x;
          int unsigned n;
          bit open;
          open = (m == nw);
          n = open ? 1 + urand(gys_pkg::MSG_MAX_SLOTS - 1) : 1 + urand(gys_pkg::MSG_MAX_SLOTS);
          x = new(v, !open && urand(10) == 0, env.snd.next_id);
          env.snd.next_id++;
          x.fill(n);
          for (int unsigned i = 0; i < n; i++) begin
            gys_pkg::slot_tag_t g;
            g = '0;
            g.valid = 1'b1;
            g.vc = gys_pkg::vc_t'(v);
            g.eom = !open && (i == n - 1);
            g.poison = g.eom && x.poison;
            seq_t[v].push_back(g);
            seq_d[v].push_back(x.data[i]);
          end
        end
        need_c[v] = seq_t[v].size();
        left += seq_t[v].size();
      end
      // Credit for all of it (and the ends of the last flit), then the slots interleaved over
      // the VCs in flits of 15.
      t0 = env.cyc;
      for (int unsigned v = 0; v < num_vcs; v++) begin
        while (env.snd.avail_far(
            v
        ) < gys_pkg::credit_t'(need_c[v] + 2)) begin
          env.run(1);
          if (env.cyc - t0 > 20000) env.fail("link_reset_open: no credit for the directed flits");
        end
      end
      t.delete();
      d.delete();
      nfl = 0;
      while (left != 0) begin
        int unsigned v;
        v = urand(num_vcs);
        if (seq_t[v].size() == 0) continue;
        t.push_back(seq_t[v].pop_front());
        d.push_back(seq_d[v].pop_front());
        left--;
        if (t.size() == gys_pkg::SLOTS_PER_FLIT || left == 0) begin
          if (env.ct) plan_verdict(env.snd.V_GOOD);
          env.snd.direct_flit(t, d);
          t.delete();
          d.delete();
          nfl++;
        end
      end
      // Cut-through: the flits go out and commit; in half of the rounds a last flit with an end
      // of one or two slots on every VC loses its verdict entry, so that the link reset finds it
      // open and rolls it back.
      tail = env.ct && (r % 2 == 1);
      if (tail) begin
        for (int unsigned v = 0; v < num_vcs; v++) begin
          rx_msg x;
          x = new(v, 1'b0, env.snd.next_id);
          env.snd.next_id++;
          x.fill(1 + urand(2));
          foreach (x.data[i]) begin
            gys_pkg::slot_tag_t g;
            g = '0;
            g.valid = 1'b1;
            g.vc = gys_pkg::vc_t'(v);
            g.eom = (i == x.nslots() - 1);
            t.push_back(g);
            d.push_back(x.data[i]);
          end
        end
        plan_verdict(env.snd.V_LOST);
        env.snd.direct_flit(t, d);
        t.delete();
        d.delete();
        nfl++;
      end
      t0 = env.cyc;
      if (env.ct) begin
        env.snd.hold = 1'b0;
        env.snd.tx_left = int'(nfl);
        while (!(env.snd.hold && env.snd.ch_cyc.size() == 0)) begin
          env.run(1);
          if (env.cyc - t0 > 20000) env.fail("link_reset_open: the directed flits were not sent");
        end
      end else begin
        while (env.snd.ch_cyc.size() != 0) begin
          env.run(1);
          if (env.cyc - t0 > 20000) env.fail("link_reset_open: the directed entries not taken");
        end
      end
      env.run(urand(3) == 0 ? 0 : urand(12));
      if (env.ct && (tail != env.snd.open)) env.fail("link_reset_open: open flit not as planned");
      env.link_reset((urand(3) == 0) ? 1 + urand(3) : 16 + urand(20));
      env.snd.hold = 1'b0;
      env.snd.tx_left = -1;
      queue_msgs(num_vcs * 8, all_vcs());
      env.run(200 + urand(600));
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
      env.drain(200000);
    end
    n_cut = 0;
    n_cut_slots = 0;
    for (int unsigned v = 0; v < num_vcs; v++) begin
      n_cut += env.ref_m.n_cut[v];
      n_cut_slots += env.ref_m.n_cut_slots[v];
    end
    $display("rx_path: link_reset_open: %0d rounds, %0d open messages (%0d slots) cut, %0d %s",
             rounds, n_cut, n_cut_slots, env.sb.out_all(), "messages delivered");
    for (int unsigned v = 0; v < num_vcs; v++) begin
      $display("rx_path: link_reset_open: VC %0d: %0d messages cut, %0d delivered, %0d aborts", v,
               env.ref_m.n_cut[v], env.sb.n_out[v], env.sb.n_abort[v]);
      // Every VC has an open message in at least the rounds it is the round's VC.
      if (env.ref_m.n_cut[v] < longint'(rounds / num_vcs))
        env.fail($sformatf(
                 "link_reset_open: VC %0d: %0d open messages cut, at least %0d sent",
                 v,
                 env.ref_m.n_cut[v],
                 rounds / num_vcs
                 ));
    end
    if (env.snd.n_cut_rst < longint'(rounds))
      env.fail(
          $sformatf(
          "link_reset_open: %0d of %0d link resets found an open message", env.snd.n_cut_rst, rounds
          ));
  endtask

  // The verdict of the sender's next cut-through transmission.
  function void plan_verdict(int unsigned verdict);
    env.snd.plan_v.push_back(verdict);
    env.snd.plan_gbn.push_back(0);
  endfunction

  // Block resets under traffic: everything clears, then traffic restarts and is checked from
  // scratch.
  task t_block_reset();
    for (int r = 0; r < 30; r++) begin
      random_sender();
      random_tready(30);
      queue_msgs(num_vcs * 80, all_vcs());
      env.run(200 + urand(2000));
      env.block_reset(16 + urand(20));
      env.run(urand(200));
    end
    queue_msgs(num_vcs * 40, all_vcs());
    env.drain(200000);
  endtask

  // Standalone credit-flit requests, by threshold (timer out of reach) and by timer (threshold
  // out of reach), with slow traffic; then both with reports of other control flits; the reset
  // values last.
  task t_credit_req();
    gys_pkg::credit_cfg_t c;
    gys_pkg::credit_cfg_t d;
    d = gys_pkg::credit_cfg_default(num_vcs, gys_cfg_pkg::RXBUF_BYTES_TAB[cfg_num], 16 * spr);
    // Threshold
    c = d;
    for (int v = 0; v < NV; v++) c.thresh_slots[v] = 11'(4 + urand(40));
    c.credit_timer = 16'hFFFF;
    env.set_ccfg(c);
    env.block_reset(20);
    env.snd.pace_line = 1'b1;
    queue_msgs(num_vcs * 60, all_vcs());
    env.drain(200000);
    if (env.cf.n_rise_thr == 0) env.fail("no credit flit requested by threshold");
    $display("rx_path: threshold phase: %0d requests by threshold, %0d credit flits sent",
             env.cf.n_rise_thr, env.cf.n_sent);
    env.final_checks();
    // Timer
    c = d;
    for (int v = 0; v < NV; v++) c.thresh_slots[v] = 11'h7FF;
    c.credit_timer = 16'(60 + urand(200));
    env.set_ccfg(c);
    env.block_reset(20);
    env.snd.pace_line = 1'b1;
    env.tready_pct[0] = 100;
    for (int i = 0; i < 12; i++) begin
      queue_msgs(num_vcs * 4, all_vcs());
      env.drain(200000);
      env.run(urand(3 * c.credit_timer));
    end
    if (env.cf.n_rise_timer == 0) env.fail("no credit flit requested by the timer");
    measured("credit_timer_req_min", real'(env.cf.min_timer_delay), "cycles", $sformatf(
             ">= credit_timer %0d", c.credit_timer));
    measured("credit_timer_req_max", real'(env.cf.max_timer_delay), "cycles",
             "timer plus pipeline after credit unreturned");
    env.final_checks();
    // Threshold and timer with reports of other control flits (ACK, NACK, ...) at random, with
    // or without a request: unreturned credit and the timer restart at each.
    c = d;
    for (int v = 0; v < NV; v++) c.thresh_slots[v] = 11'(4 + urand(40));
    c.credit_timer = 16'(60 + urand(200));
    env.set_ccfg(c);
    env.block_reset(20);
    env.cf.p_other = 5 + urand(20);
    env.snd.pace_line = 1'b1;
    for (int i = 0; i < 8; i++) begin
      queue_msgs(num_vcs * 8, all_vcs());
      env.drain(200000);
      env.run(urand(3 * c.credit_timer));
    end
    if (env.cf.n_other == 0) env.fail("no report of another control flit");
    if (env.cf.n_rise == 0) env.fail("no credit flit requested with other control flits");
    $display("rx_path: other-flit phase: %0d reports of other control flits, %0d requests, %s",
             env.cf.n_other, env.cf.n_rise, $sformatf("%0d by threshold, %0d by timer",
                                                      env.cf.n_rise_thr, env.cf.n_rise_timer));
    env.final_checks();
    env.cf.p_other = 0;
    // Reset values
    env.set_ccfg(d);
    env.block_reset(20);
    random_sender();
    queue_msgs(num_vcs * 60, all_vcs());
    env.drain(200000);
  endtask

  // Sender side: many snapshots, a quarter to a half of them behind R or outside the forward
  // window, consumption up to the available credit, link resets between.
  task t_avail();
    env.am.valid_pct = 60;
    env.am.bad_pct = 40;
    env.am.consume_pct = 60;
    for (int r = 0; r < 5; r++) begin
      queue_msgs(num_vcs * 10, all_vcs());
      env.run(3000);
      env.link_reset(16);
      env.am.bad_pct = 10 + urand(50);
    end
    env.drain(200000);
    if (env.am.n_ignored == 0 || env.am.n_taken == 0) env.fail("window cases not covered");
    $display(
        "rx_path: o_avail checked %0d times; %0d snapshots taken, %0d ignored, %0d consumptions",
        env.am.n_checks, env.am.n_taken, env.am.n_ignored, env.am.n_consumed);
  endtask

  // Input rate: entries offered in every cycle (all VCs, random sizes, TREADY high).
  task t_in_rate();
    longint c0;
    longint e0;
    longint v0;
    longint lo0;
    longint s0;
    longint s1;
    real slots_pc;
    real ready_pct;
    real target;
    env.snd.pace_line = 1'b0;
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
    slots_pc = real'(s1 - s0) / real'(env.cyc - c0);
    ready_pct = 100.0 * real'((env.snd.n_valid_cyc - v0) - (env.snd.n_ready_low - lo0)) /
        real'(env.snd.n_valid_cyc - v0);
    target = 15.0 / (16.0 / real'(spr) * CORE_PER_LANE);
    measured("in_entries_per_cycle", real'(env.snd.n_ent_acc - e0) / real'(env.cyc - c0),
             "entries/cycle", "1 entry per cycle offered");
    measured("in_slot_ready_high", ready_pct, "% of offered cycles", "100");
    measured("in_slots_per_cycle", slots_pc, "slots/cycle", $sformatf(
             ">= %0.3f (15 slots per flit time)", target));
    check_min("in_slot_ready_high", ready_pct, 100.0);
    check_min("in_slots_per_cycle", slots_pc, target);
    for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
    env.drain(100000);
  endtask

  // Output rate: 80-byte messages on every VC, offered at one entry per cycle, TREADY high.
  task t_out_rate();
    longint c0;
    longint b0;
    real beats_pc;
    real target;
    int unsigned beats_per_msg;
    env.snd.pace_line = 1'b0;
    beats_per_msg = (5 + spr - 1) / spr;
    // 0.68 messages per lane cycle at eight lanes, scaled to the lane count, in core cycles.
    target = MSG_RATE_TARGET * real'(spr) / 4.0 / CORE_PER_LANE * real'(beats_per_msg);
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
    measured("out_beats_per_cycle", beats_pc, "beats/cycle", $sformatf(">= %0.3f", target));
    check_min("out_beats_per_cycle", beats_pc, target);
    for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
    env.drain(100000);
    // Backlog: every VC held without TREADY while the sender uses all its credit, then all
    // released at once. Over the first BACKLOG_WIN cycles every VC still has a message stored
    // (each holds at least its reserve), so the aggregate is the egress alone: more than one
    // beat per cycle (Unit interfaces, gys_rx_buf), and at least 1.06 at SOCKET (Targets).
    begin
      longint b1;
      longint held;
      real bound;
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b1;
      for (int i = 0; i < 3000; i++) begin
        env.run(1);
        top_up(8, all_vcs(), 5);
      end
      for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
      env.snd.paused = 1'b1;
      while (!env.snd.idle()) env.run(1);
      env.run(20);
      held = 0;
      for (int v = 0; v < num_vcs; v++) held += env.ref_m.pending(v);
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
      b1 = env.sb.n_beats;
      env.run(BACKLOG_WIN);
      beats_pc = real'(env.sb.n_beats - b1) / real'(BACKLOG_WIN);
      bound = (cfg_num == gys_cfg_pkg::CFG_SOCKET) ? 1.06 : 1.0 + 1.0 / real'(BACKLOG_WIN);
      measured("out_backlog_beats_per_cycle", beats_pc, "beats/cycle", $sformatf(
               ">= %0.3f, %0d messages stored at the release", bound, held));
      check_min("out_backlog_beats_per_cycle", beats_pc, bound);
      env.snd.paused = 1'b0;
      env.drain(100000);
    end
    // One VC alone: one beat per cycle on its port (Unit interfaces, gys_rx_buf), or the input
    // rate where that is lower (15 slots per 16 positions at one entry per cycle).
    begin
      int unsigned v;
      real offered;
      v = urand(num_vcs);
      offered = real'(spr) * 15.0 / 16.0 / 5.0 * real'(beats_per_msg);
      if (offered > 1.0) offered = 1.0;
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
      measured("out_one_vc_beats_per_cycle", beats_pc, "beats/cycle", $sformatf(
               ">= %0.3f (one beat per cycle per VC, or the input rate)", 0.99 * offered));
      check_min("out_one_vc_beats_per_cycle", beats_pc, 0.99 * offered);
      for (int w = 0; w < NV; w++) env.snd.pend[w].delete();
      env.drain(100000);
    end
  endtask

  // One VC alone, 64-byte messages at the line rate, reset credit values, and a round trip of
  // the 160-lane-cycle channel plus both ends' pipelines (the 60-core-cycle latency target each
  // way) plus the wait for a data flit carrying this VC's CREDIT field (one in NUM_VCS flits).
  task t_vc_alone();
    real loop_lane;
    real need_slots;
    int unsigned loop_core;
    longint c0;
    longint m0;
    real rate;
    loop_lane = real'(RTT_LANE) + 2.0 * real'(LAT_TARGET) / CORE_PER_LANE +
        real'(num_vcs) * 16.0 / real'(spr);
    loop_core = int'(loop_lane * CORE_PER_LANE + 0.999);
    need_slots = MSG_RATE_TARGET * 4.0 * loop_lane;
    env.snd.pace_line = 1'b1;
    env.snd.grant_delay = loop_core / 2;
    env.snd.data_delay = loop_core - loop_core / 2;
    for (int i = 0; i < 4000; i++) begin
      env.run(1);
      top_up(8, 1, 4);
    end
    env.cc.clear_max();
    c0 = env.cyc;
    m0 = env.sb.n_out[0];
    for (int i = 0; i < 8000; i++) begin
      env.run(1);
      top_up(8, 1, 4);
    end
    rate = real'(env.sb.n_out[0] - m0) / (real'(env.cyc - c0) / CORE_PER_LANE);
    measured("vc_alone_loop", loop_lane, "lane cycles", "160 round trip plus pipelines");
    measured("vc_alone_credit_needed", need_slots * 16.0, "bytes", $sformatf(
             "%0.0f slots for 0.68 msg/lane cycle", need_slots));
    if (cfg_num == gys_cfg_pkg::CFG_SOCKET) begin
      measured("vc_alone_credit_held", real'(env.cc.max_hold[0]) * 16.0, "bytes", $sformatf(
               ">= %0.0f", need_slots * 16.0));
      measured("vc_alone_msgs_per_lane_cycle", rate, "msg/lane cycle", ">= 0.68");
      check_min("vc_alone_credit_held", real'(env.cc.max_hold[0]), need_slots);
      check_min("vc_alone_msgs_per_lane_cycle", rate, MSG_RATE_TARGET);
    end else begin
      measured("vc_alone_credit_held", real'(env.cc.max_hold[0]) * 16.0, "bytes",
               "none at TESTCHIP, the figure is SOCKET's");
      measured("vc_alone_msgs_per_lane_cycle", rate, "msg/lane cycle",
               "none at TESTCHIP, the figure is SOCKET's");
    end
    for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
    env.drain(100000);
  endtask

  // Reserved share: one VC grows alone over a long round trip, then every VC sends over the same
  // round trip with TREADY high. Each VC must come to hold at least its reserve
  // (reserve_pages pages, that is (reserve_pages - 1) * SLOTS_PER_ROW slots with one partial
  // tail page counted) within the phase, whatever the first VC took from the pool.
  task t_reserve();
    int unsigned res_slots;
    longint m0[NV];
    env.snd.pace_line   = 1'b1;
    env.snd.grant_delay = 150;
    env.snd.data_delay  = 150;
    for (int i = 0; i < 4000; i++) begin
      env.run(1);
      top_up(8, 1, 4);
    end
    env.cc.clear_max();
    for (int v = 0; v < num_vcs; v++) m0[v] = env.sb.n_out[v];
    for (int i = 0; i < 8000; i++) begin
      env.run(1);
      top_up(8, all_vcs(), 4);
    end
    for (int v = 0; v < num_vcs; v++) begin
      res_slots = (int'(env.ccfg.reserve_pages[v]) - 1) * spr;
      $display("rx_path: VC %0d held up to %0d slots (reserve %0d pages), %0d messages", v,
               env.cc.max_hold[v], env.ccfg.reserve_pages[v], env.sb.n_out[v] - m0[v]);
      if (env.cc.max_hold[v] < res_slots)
        env.fail($sformatf(
                 "VC %0d held at most %0d slots, its reserve is %0d slots",
                 v,
                 env.cc.max_hold[v],
                 res_slots
                 ));
      if (env.sb.n_out[v] == m0[v]) env.fail($sformatf("VC %0d delivered nothing", v));
    end
    for (int v = 0; v < NV; v++) env.snd.pend[v].delete();
    env.drain(100000);
  endtask

  // Idle buffer: one message at a time, cycles from the edge that takes its EOM entry to TVALID,
  // on every VC, for a message end that stays in the partial tail page and for one that
  // completes a page (sizes SLOTS_PER_ROW, 1, 5, 2 in turn from an empty VC: at SOCKET the
  // first and the last end on a page boundary, at TESTCHIP every slot fills a page). Both are
  // held to the receive buffer and egress budget of the architecture's latency budget.
  task t_latency();
    int unsigned worst_tail;
    int unsigned worst_page;
    int unsigned sizes[4];
    int unsigned fill[NV];
    sizes = '{spr, 1, 5, 2};
    worst_tail = 0;
    worst_page = 0;
    for (int v = 0; v < NV; v++) fill[v] = 0;
    env.snd.pace_line = 1'b0;
    for (int i = 0; i < 4 * num_vcs; i++) begin
      int unsigned v;
      int unsigned n;
      bit page;
      longint lat;
      v = i % num_vcs;
      n = sizes[i/num_vcs];
      page = ((fill[v] + n) % spr) == 0;
      fill[v] = (fill[v] + n) % spr;
      env.run(100);
      env.sb.first_valid_cyc[v] = -1;
      env.snd.add_msg(v, n, 1'b0);
      while (env.sb.first_valid_cyc[v] < 0) env.run(1);
      lat = env.sb.first_valid_cyc[v] - env.snd.last_acc_cyc;
      $display("rx_path: VC %0d, %0d-slot message, end %s: %0d cycles entry to TVALID", v, n,
               page ? "completes a page" : "in the tail page", lat);
      if (page && lat > worst_page) worst_page = int'(lat);
      if (!page && lat > worst_tail) worst_tail = int'(lat);
      env.drain(1000);
    end
    measured("latency_entry_to_tvalid_page", real'(worst_page), "core cycles", $sformatf(
             "<= %0d (receive buffer and egress budget)", RX_LAT_BUDGET));
    check_max("latency_entry_to_tvalid_page", real'(worst_page), real'(RX_LAT_BUDGET));
    if (spr > 1) begin
      measured("latency_entry_to_tvalid_tail", real'(worst_tail), "core cycles", $sformatf(
               "<= %0d (receive buffer and egress budget)", RX_LAT_BUDGET));
      check_max("latency_entry_to_tvalid_tail", real'(worst_tail), real'(RX_LAT_BUDGET));
    end
  endtask
endclass
