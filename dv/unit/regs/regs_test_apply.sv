// regs_test_apply: the shadows and APPLY. Shadows do not reach the units before GO; GO moves
// the whole set, each domain switching in one cycle; BUSY, IGNORED and the apply count; the
// link-reset fields (credit reserves and caps, AM interval, lane enable, loopback, FEC offer,
// receive mode) wait for the link reset of their domain, the core domain's receive mode being
// the one the lane domain latched (LINK_STATUS.CUT_THROUGH reads it); with an APPLY landing at
// every point of a link reset's end, both domains still run one mode; the time-slot table switches
// at once while the table is disabled and otherwise at the table wrap. Expected unit values are
// built from the register words with the field positions of doc/registers.rst and the rules of
// the register unit's page (APPLY and the effect of each tuning value).
class regs_test_apply extends regs_test_base;
  int unsigned core_switches;
  int unsigned lane_switches;
  bit mon_on;
  bit mode_mon_on;
  int unsigned mode_changes_lane;  // changes of the lane domain's receive mode
  int unsigned mode_changes_core;  // changes of the core domain's receive mode

  function new(regs_env env_);
    super.new(env_);
  endfunction

  function bit [31:0] w(int unsigned a);
    return m.v(a);
  endfunction

  // Random legal values for every TUNE and TSTAB word (PRBS mode 0..2), written and modelled.
  task write_random_shadows(bit ts_en);
    bit [31:0] d;
    foreach (m.regs[i]) begin
      regs_reg r = m.regs[i];
      if ((r.addr < 'h100) || (r.addr >= 'h300)) continue;
      d = rand32();
      if (r.addr == 'h138) d[1:0] = 2'(urand(3));
      if (r.addr == 'h13C) d[16] = ts_en;
      if (r.addr == 'h1C0) d[0] = !m.v('h1C0) [0];  // the FEC offer always changes
      if (r.addr == 'h1C4) d[0] = !m.v('h1C4) [0];  // and the receive mode
      env.wr_ok(16'(r.addr), d);
      m.write(r.addr, d, 4'hF);
    end
  endtask

  // Apply fields of the core domain (everything but the link-reset fields and the table).
  function void check_core(string what);
    for (int v = 0; v < num_vcs; v++) begin
      regs_log::check(vif.qos_cfg.prio[v] == w('h140) [4*v+:4], $sformatf("%s: prio[%0d]", what, v
                      ));
      regs_log::check(vif.qos_cfg.tb_rate[v] == w('h160 + 4 * v) [15:0], $sformatf(
                      "%s: tb_rate[%0d]", what, v));
      regs_log::check(vif.qos_cfg.tb_depth[v] == w('h160 + 4 * v) [27:16], $sformatf(
                      "%s: tb_depth[%0d]", what, v));
      regs_log::check(vif.credit_cfg.thresh_slots[v] == w('h1A0 + 4 * v) [26:16], $sformatf(
                      "%s: thresh[%0d]", what, v));
    end
    regs_log::check(vif.qos_cfg.ts_period == w('h13C) [15:0], {what, ": ts_period"});
    regs_log::check(vif.qos_cfg.ts_en == w('h13C) [16], {what, ": ts_en"});
    regs_log::check(vif.pack_cfg.flush_timeout == w('h110) [15:0], {what, ": flush_timeout"});
    regs_log::check(vif.credit_cfg.credit_timer == w('h10C) [15:0], {what, ": credit_timer"});
  endfunction

  function void check_core_lr(string what, bit [31:0] res[8], bit [31:0] cap[8]);
    for (int v = 0; v < num_vcs; v++) begin
      regs_log::check(vif.credit_cfg.reserve_pages[v] == res[v][9:0], $sformatf(
                      "%s: reserve[%0d] 0x%0h, expected 0x%0h",
                      what,
                      v,
                      vif.credit_cfg.reserve_pages[v],
                      res[v][9:0]
                      ));
      regs_log::check(vif.credit_cfg.cap_slots[v] == cap[v][10:0], $sformatf("%s: cap[%0d]", what, v
                      ));
    end
  endfunction

  function void check_table(string what, bit [31:0] tab[64]);
    for (int t = 0; t < 64; t++) begin
      regs_log::check(
          (vif.qos_cfg.ts_table[t] & 8'(m.ones(num_vcs))) == tab[t][7:0], $sformatf(
          "%s: ts_table[%0d] 0x%02h, expected 0x%02h", what, t, vif.qos_cfg.ts_table[t], tab[t][7:0]
          ));
    end
  endfunction

  function void check_lane(string what);
    bit [1:0] mode;
    regs_log::check(vif.replay_cfg.replay_timer == w('h100) [15:0], {what, ": replay_timer"});
    regs_log::check(vif.replay_cfg.replay_limit == w('h104) [3:0], {what, ": replay_limit"});
    regs_log::check(vif.replay_cfg.ack_coal_count == w('h108) [5:0], {what, ": ack_coal_count"});
    regs_log::check(vif.replay_cfg.ack_coal_timer == w('h108) [31:16], {what, ": ack_coal_timer"});
    regs_log::check(vif.lane_cfg.skip_interval == w('h118) [15:0], {what, ": skip_interval"});
    regs_log::check(vif.lane_cfg.init_timeout == w('h11C) [19:0], {what, ": init_timeout"});
    regs_log::check(vif.lane_cfg.join_hold == w('h120) [15:0], {what, ": join_hold"});
    regs_log::check(vif.lane_cfg.watchdog == w('h124) [19:0], {what, ": watchdog"});
    regs_log::check(vif.lane_cfg.bip_thresh == w('h128) [7:0], {what, ": bip_thresh"});
    for (int p = 0; p < num_phy; p++) begin
      regs_log::check(vif.lane_cfg.tx_invert[p] == w('h130) [p], {what, ": tx_invert"});
      regs_log::check(vif.lane_cfg.prbs_lanes[p] == w('h138) [16+p], {what, ": prbs_lanes"});
    end
    mode = w('h138) [1:0];
    regs_log::check(vif.lane_cfg.prbs_mode == gys_pkg::prbs_mode_e'(mode), {what, ": prbs_mode"});
    // FEC_CTRL: [12:8] UNC_WIN and [31:16] UNC_THRESH are apply fields.
    regs_log::check(vif.lane_cfg.fec_unc_win == w('h1C0) [12:8], {what, ": fec_unc_win"});
    regs_log::check(vif.lane_cfg.fec_unc_thresh == w('h1C0) [31:16], {what, ": fec_unc_thresh"});
  endfunction

  // am, en, fec, rx, lb: the AM_INTERVAL, LANE_ENABLE, FEC_CTRL, RX_CTRL and LOOPBACK words the
  // lane link reset latched.
  function void check_lane_lr(string what, bit [31:0] am, bit [31:0] en, bit [31:0] fec,
                              bit [31:0] rx, bit [31:0] lb);
    regs_log::check(vif.lane_cfg.fec_req == fec[0], {what, ": fec_req"});
    regs_log::check(vif.rx_mode == gys_pkg::rx_mode_e'(rx[0]), $sformatf(
                    "%s: rx_mode %0d, expected %0d", what, vif.rx_mode, rx[0]));
    regs_log::check(vif.lane_cfg.am_interval == am[15:0], {what, ": am_interval"});
    for (int p = 0; p < num_phy; p++) begin
      regs_log::check(vif.lane_cfg.lane_enable[p] == en[p], {what, ": lane_enable"});
      regs_log::check(vif.lane_cfg.loopback[p] == lb[p], {what, ": loopback"});
    end
  endfunction

  // The core domain's receive mode (LINK_STATUS[16] and the unit output): the mode the lane
  // domain had latched when the core's last link reset ended.
  task check_core_mode(string what, bit exp);
    regs_log::check(vif.cut_thru == exp, $sformatf(
                    "%s: cut_thru %0d, expected %0d", what, vif.cut_thru, exp));
    env.rd_expect(gys_reg_pkg::R_LINK_STATUS, 32'(exp) << 16, {what, ": LINK_STATUS.CUT_THROUGH"});
  endtask

  // Whole-test monitor of the two receive-mode outputs: the lane one changes only in a cycle
  // that follows a lane cycle of link reset, the core one only within the core link reset and
  // the two core cycles after it (register unit page: the crossing's hold).
  task mode_monitor();
    fork
      begin
        gys_pkg::rx_mode_e m0;
        bit lr0;
        m0  = vif.rx_mode;
        lr0 = vif.link_rst_lane_n;
        while (mode_mon_on) begin
          @(negedge vif.clk_lane);
          if (vif.rx_mode != m0) begin
            mode_changes_lane++;
            regs_log::check(!lr0, "lane receive mode changed outside the lane link reset");
          end
          m0  = vif.rx_mode;
          lr0 = vif.link_rst_lane_n;
        end
      end
      begin
        bit c0;
        bit [2:0] lr;  // the core link reset at the last three falling edges, newest in bit 0
        c0 = vif.cut_thru;
        lr = {3{vif.link_rst_core_n}};
        while (mode_mon_on) begin
          @(negedge vif.clk_core);
          if (vif.cut_thru != c0) begin
            mode_changes_core++;
            regs_log::check(lr != 3'b111, "core receive mode changed outside the link reset hold");
          end
          c0 = vif.cut_thru;
          lr = {lr[1:0], vif.link_rst_core_n};
        end
      end
    join_none
  endtask

  // One round of an APPLY of a changed receive mode landing near a link reset's end. The link
  // resets are driven as the block makes them: the core's follows the lane's through a reset
  // synchronizer (2 or 3 core cycles later at both edges, d). Both resets low, the RX_CTRL
  // shadow flipped (and REPLAY_TIMER, an apply field that shows when the lane domain takes the
  // set), GO; then the lane reset is released n lane cycles after GO completes (at_load 0) or
  // at the n-th lane edge after the one at which the lane domain took the set (at_load 1: n = 1
  // makes that set the last one the lane link reset latches). Whether this link reset took the
  // new mode depends on the timing; both domains must agree either way, and the next link
  // reset takes it in both. Returns whether the first link reset took it.
  task mode_round(string what, bit at_load, int unsigned n, int unsigned d, output bit took);
    bit [31:0] rx;
    bit [31:0] rt;
    bit exp;
    int unsigned k;
    rx = m.v('h1C4) ^ 32'h1;
    env.wr_ok(gys_reg_pkg::R_RX_CTRL, rx);
    m.write('h1C4, rx, 4'hF);
    rt = 32'(16'(m.v('h100) + 1));
    env.wr_ok(gys_reg_pkg::R_REPLAY_TIMER, rt);
    m.write('h100, rt, 4'hF);
    @(posedge vif.clk_lane);
    #1 vif.link_rst_lane_n = 1'b0;
    env.core_cycles(d);
    #1 vif.link_rst_core_n = 1'b0;
    env.lane_cycles(4);
    fork
      env.wr_ok(gys_reg_pkg::R_APPLY, 32'h1);
      if (at_load) begin
        k = 0;
        do begin
          @(negedge vif.clk_lane);
          if (++k > 1000) regs_log::fail({what, ": the apply never reached the lane domain"});
        end while (vif.replay_cfg.replay_timer != rt[15:0]);
        env.lane_cycles(n);
        #1 vif.link_rst_lane_n = 1'b1;
      end
    join
    if (!at_load) begin
      env.lane_cycles(n);
      #1 vif.link_rst_lane_n = 1'b1;
    end
    env.core_cycles(d);
    #1 vif.link_rst_core_n = 1'b1;
    env.wait_apply();
    env.core_cycles(8);
    exp  = rx[0];
    took = (vif.rx_mode == gys_pkg::rx_mode_e'(exp));
    regs_log::check(vif.cut_thru == (vif.rx_mode == gys_pkg::RXM_CUT_THRU), $sformatf(
                    "%s: lane mode %0d, core mode %0d", what, vif.rx_mode, vif.cut_thru));
    check_core_mode(what, vif.rx_mode == gys_pkg::RXM_CUT_THRU);
    @(posedge vif.clk_lane);
    #1 vif.link_rst_lane_n = 1'b0;
    env.core_cycles(3);
    #1 vif.link_rst_core_n = 1'b0;
    env.lane_cycles(6);
    #1 vif.link_rst_lane_n = 1'b1;
    env.core_cycles(3);
    #1 vif.link_rst_core_n = 1'b1;
    env.core_cycles(4);
    check_lane_lr({what, ", next link reset"}, w('h114), w('h12C), w('h1C0), w('h1C4), w('h134));
    check_core_mode({what, ", next link reset"}, exp);
  endtask

  // Rounds with the lane reset's end swept over the apply's arrival in the lane domain, then
  // placed at the lane edges right after it (the last latching edge taking the new set).
  task check_mode_race();
    int unsigned took_n[2];
    int unsigned missed_n[2];
    bit took;
    for (int a = 0; a < 2; a++) begin
      took_n[a]   = 0;
      missed_n[a] = 0;
    end
    for (int unsigned j = 0; j < 16; j++) begin
      for (int unsigned d = 2; d <= 3; d++) begin
        mode_round($sformatf("race: reset end %0d lane cycles after GO, core %0d later", j, d),
                   1'b0, j, d, took);
        if (took) took_n[0]++;
        else missed_n[0]++;
      end
    end
    for (int unsigned n = 1; n <= 3; n++) begin
      for (int unsigned d = 2; d <= 3; d++) begin
        mode_round($sformatf("race: reset end at lane edge %0d after the set, core %0d later", n, d
                   ), 1'b1, n, d, took);
        // The lane link reset latches in every cycle it is low: a set taken before its last
        // latching edge is latched.
        regs_log::check(took, $sformatf("race at lane edge %0d: the lane did not latch the set", n
                        ));
        if (took) took_n[1]++;
        else missed_n[1]++;
      end
    end
    $display(
        "regs apply: receive-mode race, sweep %0d rounds new mode at once, %0d %s; %s %0d and %0d",
        took_n[0], missed_n[0], "at the next link reset", "at the arrival", took_n[1], missed_n[1]);
    // The sweep spans the apply's arrival: some rounds took the new mode, some did not.
    regs_log::check(
        (took_n[0] > 0) && (missed_n[0] > 0), $sformatf(
        "race sweep did not span the apply's arrival: %0d taken, %0d missed", took_n[0], missed_n[0]
        ));
  endtask

  // Counts the cycles in which the apply fields of each domain change.
  task monitor();
    logic [$bits(gys_pkg::qos_cfg_t)+16+8*11+16-1:0] q0;
    logic [$bits(gys_pkg::replay_cfg_t)+$bits(gys_pkg::lane_cfg_t)-1:0] l0;
    fork
      begin
        gys_pkg::qos_cfg_t q;
        q = vif.qos_cfg;
        q.ts_table = '0;
        q0 = {
          q, vif.pack_cfg.flush_timeout, vif.credit_cfg.thresh_slots, vif.credit_cfg.credit_timer
        };
        while (mon_on) begin
          @(negedge vif.clk_core);
          q = vif.qos_cfg;
          q.ts_table = '0;
          if (q0 != {q, vif.pack_cfg.flush_timeout, vif.credit_cfg.thresh_slots,
                     vif.credit_cfg.credit_timer})
            core_switches++;
          q0 = {
            q, vif.pack_cfg.flush_timeout, vif.credit_cfg.thresh_slots, vif.credit_cfg.credit_timer
          };
        end
      end
      begin
        gys_pkg::lane_cfg_t l;
        l = vif.lane_cfg;
        l.am_interval = '0;
        l.lane_enable = '0;
        l.fec_req = '0;
        l0 = {vif.replay_cfg, l};
        while (mon_on) begin
          @(negedge vif.clk_lane);
          l = vif.lane_cfg;
          l.am_interval = '0;
          l.lane_enable = '0;
          l.fec_req = '0;
          if (l0 != {vif.replay_cfg, l}) lane_switches++;
          l0 = {vif.replay_cfg, l};
        end
      end
    join_none
  endtask

  virtual task run();
    bit [31:0] d;
    bit [31:0] res0[8], cap0[8], res1[8], cap1[8], tab0[64], tab1[64], tab2[64];
    bit [31:0] am0, en0, fec0, rx0, lb0;
    for (int v = 0; v < 8; v++) begin
      res0[v] = w('h180 + 4 * v);
      cap0[v] = w('h1A0 + 4 * v);
    end
    for (int t = 0; t < 64; t++) tab0[t] = w('h200 + 4 * t);
    am0  = w('h114);
    lb0  = w('h134);
    en0  = w('h12C);
    fec0 = w('h1C0);
    rx0  = w('h1C4);
    regs_log::check(fec0 == (20 << 8), "bench model: FEC_CTRL reset value");
    regs_log::check(rx0 == 0, "bench model: RX_CTRL reset value");
    mode_mon_on = 1;
    mode_changes_lane = 0;
    mode_changes_core = 0;
    mode_monitor();
    // Reset values reach the units.
    env.core_cycles(20);
    check_core("reset");
    check_core_lr("reset", res0, cap0);
    check_table("reset", tab0);
    check_lane("reset");
    check_lane_lr("reset", am0, en0, fec0, rx0, lb0);
    check_core_mode("reset", 1'b0);

    // New shadows, table disabled: nothing moves before GO.
    write_random_shadows(1'b0);
    env.apb_cycles(40);
    regs_log::check(vif.replay_cfg.replay_timer == 16'd1024, "a shadow reached the lane domain");
    regs_log::check(vif.pack_cfg.flush_timeout == 16'd0, "a shadow reached the core domain");
    // GO twice back to back: the second is ignored.
    mon_on = 1;
    core_switches = 0;
    lane_switches = 0;
    monitor();
    env.wr_ok(gys_reg_pkg::R_APPLY, 32'h1);
    env.wr_ok(gys_reg_pkg::R_APPLY, 32'h1);
    env.wait_apply();
    env.rd_ok(gys_reg_pkg::R_APPLY_STATUS, d);
    regs_log::check(d == {16'd0, 8'd1, 6'd0, 1'b1, 1'b0}, $sformatf(
                    "APPLY_STATUS after an ignored GO: 0x%08h", d));
    env.core_cycles(10);
    mon_on = 0;
    env.core_cycles(4);
    regs_log::check(core_switches == 1, $sformatf(
                    "core domain switched in %0d cycles", core_switches));
    regs_log::check(lane_switches == 1, $sformatf(
                    "lane domain switched in %0d cycles", lane_switches));
    check_core("after GO");
    check_lane("after GO");
    for (int t = 0; t < 64; t++) tab1[t] = w('h200 + 4 * t);
    check_table("table disabled, at once", tab1);
    // Link-reset fields wait for the link reset of their domain.
    check_core_lr("before the core link reset", res0, cap0);
    check_lane_lr("before the lane link reset", am0, en0, fec0, rx0, lb0);
    check_core_mode("before the link resets", rx0[0]);
    for (int v = 0; v < 8; v++) begin
      res1[v] = w('h180 + 4 * v);
      cap1[v] = w('h1A0 + 4 * v);
    end
    env.link_reset_core(5);
    env.core_cycles(2);
    check_core_lr("after the core link reset", res1, cap1);
    check_lane_lr("lane fields after the core link reset", am0, en0, fec0, rx0, lb0);
    // The core domain takes the lane domain's latched mode, still the old one.
    check_core_mode("after the core link reset alone", rx0[0]);
    env.link_reset_lane(5);
    env.lane_cycles(2);
    check_lane_lr("after the lane link reset", w('h114), w('h12C), w('h1C0), w('h1C4), w('h134));
    check_core_mode("after the lane link reset, before the core's", rx0[0]);
    env.link_reset_core(5);
    env.core_cycles(2);
    check_core_mode("after the lane, then the core link reset", w('h1C4) [0]);
    regs_log::check(mode_changes_lane == 1, $sformatf(
                    "lane receive mode changed %0d times, expected once", mode_changes_lane));
    regs_log::check(mode_changes_core == 1, $sformatf(
                    "core receive mode changed %0d times, expected once", mode_changes_core));

    // An accepted GO clears IGNORED and counts.
    env.wr_ok(gys_reg_pkg::R_APPLY, 32'h1);
    env.wait_apply();
    env.rd_expect(gys_reg_pkg::R_APPLY_STATUS, {16'd0, 8'd2, 8'd0}, "APPLY_STATUS second apply");

    // Table enabled from disabled: the new table at once.
    write_random_shadows(1'b1);
    for (int t = 0; t < 64; t++) tab1[t] = w('h200 + 4 * t);
    env.wr_ok(gys_reg_pkg::R_APPLY, 32'h1);
    env.wait_apply();
    env.core_cycles(4);
    check_core("table enabled");
    check_table("enabled from disabled", tab1);
    // Enabled to enabled: the table waits for the wrap.
    for (int t = 0; t < 64; t++) begin
      d = rand32();
      env.wr_ok(16'('h200 + 4 * t), d);
      m.write('h200 + 4 * t, d, 4'hF);
      tab2[t] = w('h200 + 4 * t);
    end
    env.wr_ok(gys_reg_pkg::R_APPLY, 32'h1);
    env.wait_apply();
    env.core_cycles(30);
    check_table("before the wrap", tab1);
    @(posedge vif.clk_core);
    #1 vif.ts_wrap = 1'b1;
    // The new table is given to the unit in the wrap cycle itself.
    @(negedge vif.clk_core);
    check_table("in the wrap cycle", tab2);
    @(posedge vif.clk_core);
    #1 vif.ts_wrap = 1'b0;
    env.core_cycles(2);
    check_table("after the wrap", tab2);
    env.rd_expect(gys_reg_pkg::R_APPLY_STATUS, {16'd0, 8'd4, 8'd0}, "APPLY_STATUS fourth apply");

    // The receive mode with applies landing around the end of a link reset.
    check_mode_race();
    mode_mon_on = 0;
    env.core_cycles(4);
  endtask
endclass
