// tx_test: the test sequences of the transmit-path bench. run() executes every test in order for
// the seed, or only the one named by +test=NAME (the latency test always runs first: it sets the
// QoS model's decision window). Each test sets the drivers, credit, QoS and packer values, runs
// traffic, drains and checks the counts. The rate tests are in tx_rate_test, the exact event
// counts in tx_event_test, the FEC mode of the packer in tx_fec_test (run only by +test=fec).
class tx_test extends tx_test_base;
  // Bounds (cycles) for the idle-path latencies; the specification gives three packer stages
  // and leaves the arbiter latency to the unit.
  localparam int unsigned QOS_LAT_BOUND = 10;
  localparam int unsigned PATH_LAT_BOUND = 20;
  localparam int unsigned PACK_STAGES = 3;

  tx_rate_test  rates;
  tx_event_test events;
  tx_qos_test   qos;
  tx_fec_test   fec;

  function new(tx_env env_);
    super.new(env_);
    rates  = new(env_);
    events = new(env_);
    qos    = new(env_);
    fec    = new(env_);
  endfunction

  task start();
    env.rst_n = 1'b0;
    env.link_rst_n = 1'b0;
    env.set_qos(gys_pkg::qos_cfg_default());
    env.pcfg = gys_pkg::pack_cfg_default();
    env.block_reset(6);
    env.run(4);
    env.phase_begin();
  endtask

  // Idle-path latencies, one message at a time; sets the QoS model's decision window. With
  // flush_timeout 0 a flit closes at the first cycle without a message, with N > 0 after N
  // cycles without one.
  task t_latency();
    int unsigned ftv[5];
    int unsigned lat[5];
    int unsigned latmin[5];
    int unsigned qlat_max;
    int unsigned plat_max;
    ftv = '{0, 2, 0, 1, 9};
    qlat_max = 0;
    plat_max = 0;
    quiet_drivers();
    for (int pass = 0; pass < 5; pass++) begin
      int unsigned lmin;
      int unsigned lmax;
      env.pcfg.flush_timeout = 16'(ftv[pass]);
      lmin = 1000;
      lmax = 0;
      for (int i = 0; i < 10; i++) begin
        int unsigned v;
        tx_msg m;
        v = urand(num_vcs);
        env.drv[v].limited = 1'b1;
        env.drv[v].burst_left = 1;
        env.drv[v].enabled = 1'b1;
        env.drv[v].p_poison_pct = (pass == 2) ? 100 : 0;
        env.run(1);
        env.drain("latency");
        env.drv[v].limited = 1'b0;
        env.drv[v].p_poison_pct = 0;
        m = env.pm.out_q[env.pm.out_q.size()-1];
        if (m.t_out - m.t_first < lmin) lmin = int'(m.t_out - m.t_first);
        if (m.t_out - m.t_first > lmax) lmax = int'(m.t_out - m.t_first);
        if (m.t_hand - m.t_last > qlat_max) qlat_max = int'(m.t_hand - m.t_last);
        if (pass == 2 && m.t_out - m.t_hand > plat_max) plat_max = int'(m.t_out - m.t_hand);
        env.run(20 + urand(10));
      end
      lat[pass] = lmax;
      latmin[pass] = lmin;
      $display("INFO latency pass %0d (flush_timeout %0d poison %0b): %0d..%0d cycles", pass,
               ftv[pass], pass == 2, lmin, lmax);
    end
    measured("latency_first_beat_to_row_ft0", real'(lat[0]), "cycles", $sformatf(
             "<= %0d", PATH_LAT_BOUND));
    measured("latency_first_beat_to_row_ft2", real'(lat[1]), "cycles", "poison case + 1..3");
    measured("latency_first_beat_to_row_poison", real'(lat[2]), "cycles", $sformatf(
             "<= %0d", PATH_LAT_BOUND));
    measured("latency_first_beat_to_row_ft1", real'(lat[3]), "cycles", "poison case - 1..+2");
    measured("latency_first_beat_to_row_ft9", real'(lat[4]), "cycles", "poison case + 7..10");
    measured("latency_last_beat_to_handover", real'(qlat_max), "cycles", $sformatf(
             "<= %0d", QOS_LAT_BOUND));
    // Three packer stages: the first row of a flit closed by a poisoned message is offered
    // three cycles after the message is taken.
    measured("latency_handover_to_row_poison", real'(plat_max), "cycles", $sformatf(
             "<= %0d", PACK_STAGES));
    if (plat_max > PACK_STAGES)
      tx_log::fail($sformatf(
                   "latency: %0d cycles from handover to the first row of a poisoned flit (%0d)",
                   plat_max,
                   PACK_STAGES
                   ));
    if (lat[0] > PATH_LAT_BOUND)
      tx_log::fail(
          $sformatf(
          "latency: %0d cycles from first beat to first row (bound %0d)", lat[0], PATH_LAT_BOUND));
    // Against the poisoned message, which closes its flit at once: flush_timeout N closes
    // max(N, 1) - 1 to N + 1 cycles later (the latency itself varies by a cycle).
    for (int pass = 0; pass < 5; pass++) begin
      int lo;
      int hi;
      if (pass == 2) continue;
      lo = int'(latmin[2]) + ((ftv[pass] == 0) ? 0 : int'(ftv[pass]) - 1) - 1;
      hi = int'(lat[2]) + int'(ftv[pass]) + 1;
      if (int'(latmin[pass]) < lo || int'(lat[pass]) > hi)
        tx_log::fail($sformatf(
                     "latency: flush_timeout %0d gives %0d cycles, a poisoned message %0d",
                     ftv[pass],
                     lat[pass],
                     lat[2]
                     ));
    end
    if (qlat_max > QOS_LAT_BOUND)
      tx_log::fail(
          $sformatf(
          "latency: %0d cycles from last beat to handover (bound %0d)", qlat_max, QOS_LAT_BOUND));
    env.qm.lw = (qlat_max + 3 > 6) ? int'(qlat_max) + 3 : 6;
    env.qm.hold_off(env.cyc);
    env.phase_end("latency", 1'b0);
    env.phase_begin();
  endtask

  // Random traffic knobs for one VC.
  function void rand_driver(int v, int unsigned p_err);
    int unsigned lo;
    int unsigned hi;
    env.drv[v].enabled = 1'b1;
    lo = 1 + urand(5);
    hi = lo + $urandom % (6 - lo);
    env.drv[v].set_sizes(lo, hi);
    if (urand(3) == 0) env.drv[v].set_sizes(1, 5);
    env.drv[v].p_gap_pct = (urand(2)) ? 0 : urand(60);
    env.drv[v].max_gap = 1 + urand(6);
    env.drv[v].p_err_pct = p_err;
    env.drv[v].p_poison_pct = urand(20);
  endfunction

  function void rand_credit(int v);
    case (urand(
        5
    ))
      0: env.cm.mode[v] = tx_credit_model::CM_NONE;
      1: env.cm.mode[v] = tx_credit_model::CM_TRICKLE;
      2: env.cm.mode[v] = tx_credit_model::CM_BURST;
      default: env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    endcase
    env.cm.trickle_pct[v] = 5 + urand(60);
  endfunction

  function gys_pkg::qos_cfg_t rand_qos(bit ts);
    gys_pkg::qos_cfg_t c;
    c = gys_pkg::qos_cfg_default();
    for (int v = 0; v < NV; v++) begin
      c.prio[v] = 4'(urand(4) + ((urand(4) == 0) ? 12 : 6));
      c.tb_rate[v] = 16'((urand(4) == 0) ? 0 : urand(400));
      c.tb_depth[v] = 12'((urand(4) == 0) ? 0 : 1 + urand(80));
    end
    c.ts_en = ts;
    c.ts_period = 16'(12 + urand(60));
    for (int t = 0; t < gys_pkg::TS_ENTRIES; t++) begin
      c.ts_table[t] = 8'(urand(256));
      if (urand(8) == 0) c.ts_table[t] = '0;
    end
    // Every VC appears in some entry, so every queue drains.
    for (int v = 0; v < NV; v++) c.ts_table[urand(gys_pkg::TS_ENTRIES)][v] = 1'b1;
    return c;
  endfunction

  task t_framing();
    longint kinds[4];
    quiet_drivers();
    env.set_qos(gys_pkg::qos_cfg_default());
    env.pcfg.flush_timeout = 16'(urand(4));
    env.clr_pct = 20;
    env.row_ready_pct = 60 + urand(41);
    for (int v = 0; v < num_vcs; v++) begin
      rand_driver(v, 25);
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    end
    env.run(15000);
    env.drain("framing");
    env.clr_pct = 0;
    for (int v = 0; v < num_vcs; v++) begin
      if (env.sb.n_in_err[v] == 0)
        tx_log::fail($sformatf("framing: no framing error sent on VC %0d", v));
    end
    if (env.n_clr == 0) tx_log::fail($sformatf("framing: no sticky-flag clear driven"));
    $display("INFO framing: errors per VC 0: %0d, clears %0d", env.sb.n_in_err[0], env.n_clr);
    env.phase_end("framing", 1'b0);
    env.phase_begin();
  endtask

  task t_prio();
    gys_pkg::qos_cfg_t c;
    longint h0[NV];
    longint st0[NV];
    longint te0[NV];
    longint hs0[NV];
    real served;
    quiet_drivers();
    c = flat_qos(16'hFFFF, 64);
    for (int v = 0; v < NV; v++) c.prio[v] = 4'(urand(16));
    env.set_qos(c);
    env.pcfg = gys_pkg::pack_cfg_default();
    // Half the VCs (at least one) without credit at first: they must block nobody. A link
    // reset on the quiet path clears the credit counts.
    for (int v = 0; v < num_vcs; v++)
      env.cm.mode[v] = (v % 2 == 1) ? tx_credit_model::CM_NONE : tx_credit_model::CM_PLENTY;
    env.link_reset(3);
    env.run(2);
    env.phase_begin();
    for (int v = 0; v < num_vcs; v++) begin
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
      env.cm.mode[v] = (v % 2 == 1) ? tx_credit_model::CM_NONE : tx_credit_model::CM_PLENTY;
    end
    env.run(200);
    for (int v = 0; v < NV; v++) h0[v] = env.hand_msgs_vc[v];
    for (int v = 0; v < NV; v++) st0[v] = env.sb.n_evt_cstall[v];
    for (int v = 0; v < NV; v++) te0[v] = env.sb.n_evt_tempty[v];
    for (int v = 0; v < NV; v++) hs0[v] = env.hand_slots_vc[v];
    env.run(4000);
    served = 0.0;
    for (int v = 0; v < num_vcs; v += 2) served += real'(env.hand_slots_vc[v] - hs0[v]) / 4000.0;
    for (int v = 0; v < num_vcs; v++) begin
      if (v % 2 == 1 && env.hand_msgs_vc[v] != h0[v])
        tx_log::fail($sformatf("prio: VC %0d without credit was granted", v));
      // A VC with a message waiting and no credit raises the stall event every cycle: its
      // queue has been full since long before the window.
      if (v % 2 == 1 && env.sb.n_evt_cstall[v] - st0[v] != 4000)
        tx_log::fail($sformatf(
                     "prio: VC %0d without credit: %0d stall events in 4000 cycles, expected 4000",
                     v,
                     env.sb.n_evt_cstall[v] - st0[v]
                     ));
      // Every bucket refills 256 slots per cycle up to 64 slots: never empty.
      if (env.sb.n_evt_tempty[v] != te0[v])
        tx_log::fail($sformatf(
                     "prio: VC %0d raised o_evt_token_empty %0d times with a full bucket",
                     v,
                     env.sb.n_evt_tempty[v] - te0[v]
                     ));
      if (v % 2 == 0 && env.sb.n_evt_cstall[v] != st0[v])
        tx_log::fail($sformatf("prio: VC %0d with plenty of credit raised the stall event", v));
      $display("INFO prio: VC %0d prio %0d credit %0d messages %0d", v, c.prio[v], v % 2 == 0,
               env.hand_msgs_vc[v] - h0[v]);
    end
    // The VCs with credit fill the row output although the others have messages waiting.
    measured("prio_slot_rate_credited_vcs", served, "slots/cycle", $sformatf(
             ">= %0.4f", 0.9 * row_slot_max));
    if (served < 0.9 * row_slot_max)
      tx_log::fail($sformatf(
                   "prio: VCs with credit got %0.4f slots/cycle, blocked by VCs without", served));
    for (int v = 0; v < num_vcs; v++) env.cm.mode[v] = tx_credit_model::CM_TRICKLE;
    env.run(3000);
    for (int v = 0; v < num_vcs; v++) env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    env.run(2000);
    env.drain("prio");
    env.phase_end("prio", 1'b0);
    env.phase_begin();
  endtask

  task t_tokens();
    gys_pkg::qos_cfg_t c;
    real cap;
    real sum;
    real share[NV];
    real rate[NV];
    real w[NV];
    real wsum;
    longint s0[NV];
    longint s1[NV];
    longint te0[NV];
    real total;
    real lo;
    real hi;
    int unsigned win;
    quiet_drivers();
    c = flat_qos(0, 0);
    // Rows taken every other cycle: the path carries half a row per cycle. Three quarters of it
    // is reserved, spread at random over the VCs (some get no reservation).
    cap = 0.5 * row_slot_max;
    wsum = 0.0;
    for (int v = 0; v < num_vcs; v++) begin
      w[v] = (v != 0 && urand(4) == 0) ? 0.0 : real'(1 + urand(8));
      wsum += w[v];
    end
    sum = 0.0;
    for (int v = 0; v < num_vcs; v++) begin
      rate[v] = 0.75 * cap * w[v] / wsum;
      c.tb_rate[v] = 16'(int'(rate[v] * 256.0));
      rate[v] = real'(c.tb_rate[v]) / 256.0;
      c.tb_depth[v] = 12'((w[v] == 0.0) ? 0 : 8 + urand(40));
      sum += rate[v];
    end
    env.set_qos(c);
    env.pcfg = gys_pkg::pack_cfg_default();
    env.row_ready_alt = 1'b1;
    for (int v = 0; v < num_vcs; v++) begin
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    end
    env.run(2000);
    for (int v = 0; v < NV; v++) s0[v] = env.hand_slots_vc[v];
    for (int v = 0; v < NV; v++) te0[v] = env.sb.n_evt_tempty[v];
    win = 16000;
    env.run(win);
    // A VC without a bucket (depth 0) and with messages waiting is empty every cycle.
    for (int v = 0; v < num_vcs; v++) begin
      if (c.tb_depth[v] == 0 && env.sb.n_evt_tempty[v] - te0[v] < longint'(win) * 9 / 10)
        tx_log::fail($sformatf(
                     "tokens: VC %0d without a bucket: %0d token-empty events in %0d cycles",
                     v,
                     env.sb.n_evt_tempty[v] - te0[v],
                     win
                     ));
    end
    total = 0.0;
    for (int v = 0; v < num_vcs; v++) begin
      s1[v] = env.hand_slots_vc[v];
      share[v] = real'(s1[v] - s0[v]) / real'(win);
      total += share[v];
    end
    for (int v = 0; v < num_vcs; v++) begin
      real excess;
      excess = total - sum;
      // A grant cycle takes at most one message of a VC (two ports, two VCs), so a VC gets at
      // most about half of the messages whatever its reservation; with two VCs the VC over
      // its reservation is granted on the second port alongside every grant of the other.
      lo = (rate[v] < total / 2.0) ? rate[v] : total / 2.0;
      hi = rate[v] + excess;
      if (num_vcs == 2 && hi < total / 2.0) hi = total / 2.0;
      measured($sformatf("token_share_vc%0d_rate_%0.4f", v, rate[v]), share[v], "slots/cycle",
               $sformatf(
               "%0.4f..%0.4f", 0.95 * lo - real'(c.tb_depth[v] + 10) / real'(win), hi + 0.02));
      if (share[v] < 0.95 * lo - real'(c.tb_depth[v] + 10) / real'(win))
        tx_log::fail($sformatf(
                     "tokens: VC %0d got %0.4f slots/cycle, reserved %0.4f", v, share[v], rate[v]));
      if (share[v] > hi + 0.02)
        tx_log::fail($sformatf(
                     "tokens: VC %0d got %0.4f slots/cycle, reserved %0.4f, unreserved %0.4f",
                     v,
                     share[v],
                     rate[v],
                     excess
                     ));
    end
    // Work conserving: the VCs together fill what the row output takes.
    measured("token_total_slot_rate", total, "slots/cycle", $sformatf(">= %0.4f", 0.95 * cap));
    if (total < 0.95 * cap)
      tx_log::fail($sformatf(
                   "tokens: %0.4f slots/cycle in all, the row output takes %0.4f", total, cap));
    env.drain("tokens");
    no_stall("tokens");
    env.phase_end("tokens", 1'b0);
    env.phase_begin();
  endtask

  task t_rr();
    longint h0[NV];
    real mean;
    for (int pass = 0; pass < 2; pass++) begin
      quiet_drivers();
      // Pass 0: every VC always within its reservation; pass 1: none ever.
      env.set_qos((pass == 0) ? flat_qos(16'hFFFF, 64) : flat_qos(0, 0));
      env.pcfg = gys_pkg::pack_cfg_default();
      env.qm.rr_check = 1'b1;
      for (int v = 0; v < num_vcs; v++) begin
        env.drv[v].enabled = 1'b1;
        env.drv[v].set_sizes(1, 5);
        env.cm.mode[v] = tx_credit_model::CM_PLENTY;
      end
      env.run(500);
      for (int v = 0; v < NV; v++) h0[v] = env.hand_msgs_vc[v];
      env.run(5000);
      mean = 0.0;
      for (int v = 0; v < num_vcs; v++) mean += real'(env.hand_msgs_vc[v] - h0[v]);
      mean = mean / real'(num_vcs);
      for (int v = 0; v < num_vcs; v++) begin
        real d;
        d = real'(env.hand_msgs_vc[v] - h0[v]) / mean;
        if (d < 0.85 || d > 1.15)
          tx_log::fail($sformatf("rr: VC %0d got %0.3f of the mean message count", v, d));
      end
      measured($sformatf("rr_max_wait_grants_pass%0d", pass), real'(env.qm.rr_wait_max), "grants",
               $sformatf("<= %0d", num_vcs));
      env.qm.rr_check = 1'b0;
      env.drain("rr");
      no_stall("rr");
      env.phase_end("rr", 1'b0);
      env.phase_begin();
    end
  endtask

  task t_ts();
    gys_pkg::qos_cfg_t c;
    quiet_drivers();
    c = rand_qos(1'b1);
    env.set_qos(c);
    env.pcfg = gys_pkg::pack_cfg_default();
    env.block_reset(4);
    env.run(2);
    env.phase_begin();
    env.qm.ts_lat_max = 0;
    env.qm.ts_lat_raw_max = 0;
    for (int v = 0; v < num_vcs; v++) begin
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    end
    $display("INFO ts: period %0d cycles", c.ts_period);
    env.run(longint'(c.ts_period) * longint'(gys_pkg::TS_ENTRIES) + 500);
    measured("ts_grant_after_slot_end_ready_cycles", real'(env.qm.ts_lat_max), "cycles", $sformatf(
             "<= %0d", env.qm.lw));
    measured("ts_grant_after_slot_end_cycles", real'(env.qm.ts_lat_raw_max), "cycles",
             "reported, includes packer backpressure");
    if (env.qm.ts_lat_max > env.qm.lw)
      tx_log::fail(
          $sformatf(
          "ts: VC granted %0d packer-ready cycles after its time slot ended", env.qm.ts_lat_max));
    env.drain("ts");
    no_stall("ts");
    env.phase_end("ts", 1'b0);
    env.set_qos(gys_pkg::qos_cfg_default());
    env.block_reset(4);
    env.run(2);
    env.phase_begin();
  endtask

  task t_random(int unsigned phases);
    for (int ph = 0; ph < phases; ph++) begin
      bit ts;
      int unsigned ftc[5];
      ftc = '{0, 1, 2, 5, 24};
      quiet_drivers();
      ts = (urand(3) == 0);
      env.set_qos(rand_qos(ts));
      if (ts) begin
        env.block_reset(4);
        env.run(2);
        env.phase_begin();
      end
      env.pcfg.flush_timeout = 16'(ftc[urand(5)]);
      env.row_ready_pct = 30 + urand(71);
      env.clr_pct = urand(10);
      for (int v = 0; v < num_vcs; v++) begin
        rand_driver(v, (urand(2)) ? 5 : 0);
        rand_credit(v);
      end
      for (int seg = 0; seg < 4; seg++) begin
        env.run(1500 + urand(1500));
        for (int v = 0; v < num_vcs; v++) if (urand(3) == 0) rand_credit(v);
        env.row_ready_pct = 30 + urand(71);
      end
      env.clr_pct = 0;
      env.drain($sformatf("random%0d", ph));
      env.phase_end($sformatf("random%0d", ph), 1'b0);
      env.phase_begin();
    end
    env.set_qos(gys_pkg::qos_cfg_default());
    env.pcfg = gys_pkg::pack_cfg_default();
  endtask

  task t_reset();
    quiet_drivers();
    env.set_qos(rand_qos(1'b0));
    env.pcfg.flush_timeout = 16'(urand(4));
    for (int v = 0; v < num_vcs; v++) begin
      rand_driver(v, 3);
      env.cm.mode[v] = (urand(2)) ? tx_credit_model::CM_PLENTY : tx_credit_model::CM_TRICKLE;
    end
    // Link reset in the middle of traffic: the packer and the credit counts restart, the
    // ingress queues keep their messages.
    for (int i = 0; i < 3; i++) begin
      env.row_ready_pct = 50 + urand(51);
      env.run(500 + urand(1500));
      env.link_reset(2 + urand(8));
    end
    env.run(1500);
    env.drain("link_reset");
    env.phase_end("link_reset", 1'b1);
    $display("INFO link_reset: %0d messages lost in the packer", env.total_lost());
    // Block reset in the middle of traffic: everything restarts; then a clean phase.
    for (int v = 0; v < num_vcs; v++) rand_driver(v, 3);
    env.run(700 + urand(700));
    env.block_reset(3 + urand(5));
    env.phase_begin();
    for (int v = 0; v < num_vcs; v++) rand_driver(v, 3);
    env.run(3000);
    env.drain("block_reset");
    env.phase_end("block_reset", 1'b0);
    env.phase_begin();
  endtask

  task run();
    start();
    t_latency();
    if (sel("rates")) rates.run();
    if (sel("framing")) t_framing();
    if (sel("prio")) t_prio();
    if (sel("tokens")) t_tokens();
    if (sel("rr")) t_rr();
    if (sel("ts")) t_ts();
    if (sel("random")) t_random(14);
    if (sel("reset")) for (int i = 0; i < 3; i++) t_reset();
    if (sel("events")) events.run();
    if (sel("qos")) qos.run();
    if (sel("token_return")) qos.token_return();
    // FEC mode only when named: the other tests run with the mode low.
    if (only == "fec") fec.run();
    if (env.n_tready_low > 0)
      measured("tready_low_min_queued_msgs", real'(env.tready_low_min_q), "messages", $sformatf(
               ">= 1, over %0d cycles with TREADY low", env.n_tready_low));
    $display("INFO checked grants %0d idle cycles %0d priority cases %0d token cases %0d",
             env.qm.n_checked_grants, env.qm.n_checked_idle, env.qm.n_prio_cases,
             env.qm.n_token_cases);
  endtask
endclass
