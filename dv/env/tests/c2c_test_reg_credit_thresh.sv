// c2c_test_reg_credit_thresh: the credit-flit threshold (CREDIT_CAP[26:16], apply) and the
// credit timer (CREDIT_TIMER, apply) of end B against the standalone credit flits B sends.
// B's cap is set to CAP slots per VC first (a link reset latches it), below what a phase sends
// per VC. End A sends bursts of messages with idle gaps, end B sends no data, so B's control
// flits are the only return of A's credit and data stops at B at every boundary. The same
// bursts run in four phases at B: thresholds of 1, the reset value and one above the cap, with
// the timer at its longest, then one above the cap with a short timer. Predictions from the
// specification's rule (c2c_credit_rule): at every quiet gap each VC's unreturned credit (B's
// grant less what A accepted) is below the threshold, and zero with the short timer; above the
// cap exactly no request and no credit flit (unreturned credit never exceeds the cap); a lower
// threshold sends at least as many credit flits; credit flits <= requests <= control flits.
// The flits are counted on B's lanes (logical lane 0) and against B's event counters (credit
// requests, control flits, standalone ACK flits).
class c2c_test_reg_credit_thresh extends c2c_test_reg_evt;
  localparam int unsigned N_PHASES = 4;
  localparam int unsigned N_CNT = 3;  // counters: credit request, control flit, ACK flit
  localparam int unsigned GAP = 600;  // lane cycles of quiet after each burst
  localparam int unsigned TIMER_SHORT = 200;  // core cycles
  localparam int unsigned CAP = 64;  // slots: B's cap per VC, below the traffic of a phase
  c2c_credit_rule rule;
  int unsigned n_bursts;
  int unsigned burst_len;
  int unsigned burst_vc[$];
  int unsigned burst_slots[$];
  // Control flits B sent, by kind, seen on its lanes
  longint unsigned wire_kind[gys_pkg::MAX_VCS+24];
  bit watching;

  function new(c2c_env env);
    super.new(env, "reg_credit_thresh");
  endfunction

  // B's flits on logical lane 0 of its transmit lanes, from the lane model (one header at most
  // every four lane cycles, polled every cycle).
  task automatic watch_flits();
    longint unsigned seen;
    seen = env.lane[1].flits_seen;
    foreach (wire_kind[k]) wire_kind[k] = 0;
    while (watching) begin
      env.lane_cycles(1);
      if (env.lane[1].flits_seen == seen) continue;
      if (env.lane[1].flits_seen != seen + 1) begin
        $fatal(1, "%s: %0d flits between two polls", name, env.lane[1].flits_seen - seen);
      end
      seen = env.lane[1].flits_seen;
      if (env.lane[1].last_flit_type >= 16) wire_kind[env.lane[1].last_flit_type-16]++;
    end
  endtask

  // The cap of every VC at B (effect link reset) set to CAP, latched by a link reset of B
  // (CONTROL.LINK_DISABLE) before any traffic: the cumulative counts restart from zero.
  task automatic set_cap();
    int unsigned busy;
    longint unsigned took;
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      logic [15:0] a;
      a = 16'(16'h01A0 + 4 * v);
      env.regs[1].check_wr(a, {env.regs[1].model.find(a).mirror[31:16], 5'd0, 11'(CAP)});
    end
    env.regs[1].apply(busy);
    env.regs[1].check_wr(16'h0020, 32'h1);
    while (env.probe[1].lanes_up) env.lane_cycles(1);
    env.regs[1].check_wr(16'h0020, 32'h0);
    env.wait_link_up(200_000, took);
    // Flits cut by B's link reset and the retrain it causes at A give CRC errors and NACKs
    // before any traffic, some after the link is up: the error counts of the link (the probes)
    // restart once it has settled, as they do at a reset of both ends.
    env.lane_cycles(2000);
    env.wait_link_up(200_000, took);
    env.clear_probes();
  endtask

  // Threshold of every VC and the credit timer at B, applied together.
  task automatic set_rule(int unsigned thresh, int unsigned timer);
    int unsigned busy;
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      logic [15:0] a;
      a = 16'(16'h01A0 + 4 * v);
      env.regs[1].check_wr(a, {5'd0, 11'(thresh), env.regs[1].model.find(a).mirror[15:0]});
    end
    env.regs[1].check_wr(16'h010C, timer);
    env.regs[1].apply(busy);
    rule.set(thresh, timer);
  endtask

  // Unreturned credit of A's VCs at B after a gap: B's grant less what A has accepted (its
  // available credit plus the slots it consumed since the link reset).
  function void check_gap(int unsigned phase, int unsigned burst);
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      logic [gys_pkg::CREDIT_W-1:0] u;
      u = env.probe[1].grant_cum[v] - env.probe[0].credit_avail[v] -
          gys_pkg::CREDIT_W'(env.model.sent_slots[0][v]);
      rule.check_quiet(phase, burst, v, int'(u));
    end
  endfunction

  task automatic run_phase(int unsigned p, output longint unsigned cnt[],
                           output longint unsigned kinds[], output longint unsigned cycles);
    longint unsigned c0 [];
    longint unsigned c1 [];
    longint unsigned k0 [gys_pkg::MAX_VCS+24];
    longint unsigned t0;
    env.lane_cycles(GAP);
    // The lanes' count and the snapshot at one time: B sends null idle flits only by now.
    k0 = wire_kind;
    cnt_snapshot(1);
    cnt_values(1, N_CNT, c0);
    t0 = env.probe[0].lane_cycles;
    for (int b = 0; b < int'(n_bursts); b++) begin
      for (int i = 0; i < int'(burst_len); i++) begin
        int unsigned k;
        k = b * burst_len + i;
        env.drv[0].push(env.make_msg(burst_vc[k], 16 * burst_slots[k], 0));
      end
      env.wait_drained(50_000);
      env.lane_cycles(GAP);
      check_gap(p, b);
    end
    cycles = env.probe[0].lane_cycles - t0;
    kinds  = new[16];
    foreach (kinds[k]) kinds[k] = wire_kind[k] - k0[k];
    cnt_snapshot(1);
    cnt_values(1, N_CNT, c1);
    cnt = new[N_CNT];
    foreach (cnt[c]) cnt[c] = c1[c] - c0[c];
  endtask

  virtual task body();
    int unsigned thresh[N_PHASES];
    int unsigned timer[N_PHASES];
    int unsigned cap;
    longint unsigned n_req[N_PHASES];
    longint unsigned n_cf[N_PHASES];
    bring_up(1);
    set_cap();
    cap = CAP;
    rule = new(name, env.num_vcs, cap);
    // 8 bursts of 8 messages per VC pair (about 100 slots per VC and phase, more than the cap).
    n_bursts = 8;
    burst_len = 4 * env.num_vcs;
    for (int k = 0; k < int'(n_bursts * burst_len); k++) begin
      burst_vc.push_back(env.pick(env.num_vcs));
      burst_slots.push_back(1 + env.pick(5));
    end
    thresh[0] = 1;
    thresh[1] = env.regs[1].model.find(16'h01A0).mirror[26:16];
    thresh[2] = cap + 1;
    thresh[3] = cap + 1;
    for (int p = 0; p < 3; p++) timer[p] = 16'hFFFF;
    timer[3] = TIMER_SHORT;
    cnt_program(1, 0, 9'h003);  // EVT_CREDIT_REQ
    cnt_program(1, 1, 9'h021);  // EVT_TX_CTRL
    cnt_program(1, 2, 9'h027);  // EVT_ACK_SENT
    watching = 1;
    fork
      watch_flits();
    join_none
    // Until each end receives a flit other than CK_INIT after the link-init handshake, it sends
    // CK_INIT where it would send a null idle flit: a first burst ends that (and lets the
    // receive buffer's pool lending settle) before the phases.
    for (int i = 0; i < int'(burst_len); i++) env.send_random(0, 1, 1, 5, '1, 0);
    env.wait_drained(50_000);
    for (int p = 0; p < int'(N_PHASES); p++) begin
      longint unsigned cnt[];
      longint unsigned kinds[];
      longint unsigned cycles;
      set_rule(thresh[p], timer[p]);
      run_phase(p, cnt, kinds, cycles);
      n_req[p] = cnt[0];
      n_cf[p]  = kinds[gys_pkg::CK_CREDIT];
      $display("MEASURED %s phase %0d threshold %0d timer %0d credit_flits %0d %s", name, p,
               thresh[p], timer[p], n_cf[p],
               $sformatf("requests %0d ack_flits %0d ctrl_flits %0d lane_cycles %0d", cnt[0],
                         cnt[2], cnt[1], cycles));
      begin
        string k;
        k = "";
        for (int i = 1; i < 16; i++)
        if (kinds[i] != 0) k = {k, $sformatf(" kind%0d:%0d", i, kinds[i])};
        $display("%s: phase %0d control flits on B's lanes by kind:%s", name, p, k);
      end
      // The design's events against B's wires: every control flit and every ACK flit.
      rule.check_wire(p, cnt[1], wire_ctrl_of(kinds), cnt[2], kinds[gys_pkg::CK_ACK]);
      rule.check_phase(p, n_cf[p], cnt[0], cnt[1], cycles);
    end
    watching = 0;
    rule.check_order(thresh, timer, n_cf);
    rule.report();
    report_regs();
  endtask

  function longint unsigned wire_ctrl_of(longint unsigned kinds[]);
    longint unsigned n;
    n = 0;
    for (int k = 1; k < 16; k++) n += kinds[k];
    return n;
  endfunction
endclass
