// regs_test_apply: the shadows and APPLY. Shadows do not reach the units before GO; GO moves
// the whole set, each domain switching in one cycle; BUSY, IGNORED and the apply count; the
// link-reset fields (credit reserves and caps, AM interval, lane enable, FEC offer) wait for
// the link reset of their domain; the time-slot table switches at once while the table is
// disabled and otherwise at the table wrap. Expected unit values are built from the register words
// with the field positions of doc/registers.rst.
class regs_test_apply extends regs_test_base;
  int unsigned core_switches;
  int unsigned lane_switches;
  bit mon_on;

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
      regs_log::check(vif.lane_cfg.loopback[p] == w('h134) [p], {what, ": loopback"});
      regs_log::check(vif.lane_cfg.prbs_lanes[p] == w('h138) [16+p], {what, ": prbs_lanes"});
    end
    mode = w('h138) [1:0];
    regs_log::check(vif.lane_cfg.prbs_mode == gys_pkg::prbs_mode_e'(mode), {what, ": prbs_mode"});
    // FEC_CTRL: [12:8] UNC_WIN and [31:16] UNC_THRESH are apply fields.
    regs_log::check(vif.lane_cfg.fec_unc_win == w('h1C0) [12:8], {what, ": fec_unc_win"});
    regs_log::check(vif.lane_cfg.fec_unc_thresh == w('h1C0) [31:16], {what, ": fec_unc_thresh"});
  endfunction

  // am, en, fec: the AM_INTERVAL, LANE_ENABLE and FEC_CTRL words the link reset latched.
  function void check_lane_lr(string what, bit [31:0] am, bit [31:0] en, bit [31:0] fec);
    regs_log::check(vif.lane_cfg.fec_req == fec[0], {what, ": fec_req"});
    regs_log::check(vif.lane_cfg.am_interval == am[15:0], {what, ": am_interval"});
    for (int p = 0; p < num_phy; p++) begin
      regs_log::check(vif.lane_cfg.lane_enable[p] == en[p], {what, ": lane_enable"});
    end
  endfunction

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
    bit [31:0] am0, en0, fec0;
    for (int v = 0; v < 8; v++) begin
      res0[v] = w('h180 + 4 * v);
      cap0[v] = w('h1A0 + 4 * v);
    end
    for (int t = 0; t < 64; t++) tab0[t] = w('h200 + 4 * t);
    am0  = w('h114);
    en0  = w('h12C);
    fec0 = w('h1C0);
    regs_log::check(fec0 == (20 << 8), "bench model: FEC_CTRL reset value");
    // Reset values reach the units.
    env.core_cycles(20);
    check_core("reset");
    check_core_lr("reset", res0, cap0);
    check_table("reset", tab0);
    check_lane("reset");
    check_lane_lr("reset", am0, en0, fec0);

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
    check_lane_lr("before the lane link reset", am0, en0, fec0);
    for (int v = 0; v < 8; v++) begin
      res1[v] = w('h180 + 4 * v);
      cap1[v] = w('h1A0 + 4 * v);
    end
    env.link_reset_core(5);
    env.core_cycles(2);
    check_core_lr("after the core link reset", res1, cap1);
    check_lane_lr("lane fields after the core link reset", am0, en0, fec0);
    env.link_reset_lane(5);
    env.lane_cycles(2);
    check_lane_lr("after the lane link reset", w('h114), w('h12C), w('h1C0));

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
  endtask
endclass
