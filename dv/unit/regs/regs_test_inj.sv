// regs_test_inj: the injection generator. Each kind of INJ_CTRL, one-shot, gives exactly one
// pulse on its unit hook (right lane, VC and bit) and none elsewhere; REPEAT gives one
// injection every INJ_SPACING APB cycles (values below 64 act as 64) until STOP; INJ_COUNT
// counts the requests.
class regs_test_inj extends regs_test_base;
  int unsigned n_hook[int unsigned];  // pulses seen per hook key
  bit mon_on;

  function new(regs_env env_);
    super.new(env_);
  endfunction

  // Hook key: kind * 16 + lane or VC.
  function void seen(int unsigned key);
    if (!n_hook.exists(key)) n_hook[key] = 0;
    n_hook[key]++;
  endfunction

  task monitor();
    fork
      while (mon_on) begin
        @(negedge vif.clk_lane);
        if (vif.inj_flit_crc) seen(0);
        if (vif.inj_seq) seen(16);
        if (vif.inj_ack_drop) seen(32);
        if (vif.inj_nack_drop) seen(48);
        for (int p = 0; p < num_phy; p++) begin
          if (vif.inj_bit_flip[p]) seen(64 + p + 1000 * int'(vif.inj_bit));
          if (vif.inj_prbs_err[p]) seen(112 + p);
        end
      end
      while (mon_on) begin
        @(negedge vif.clk_core);
        for (int v = 0; v < num_vcs; v++) if (vif.inj_poison[v]) seen(80 + v);
        if (vif.inj_sb_crc) seen(96);
      end
    join_none
  endtask

  function int unsigned total();
    int unsigned t;
    t = 0;
    foreach (n_hook[k]) t += n_hook[k];
    return t;
  endfunction

  virtual task run();
    bit [31:0] ctrl;
    int unsigned count;
    int unsigned lane, vc, bitn, key, t;
    mon_on = 1;
    monitor();
    count = 0;
    for (int rep = 0; rep < 3; rep++) begin
      for (int k = 0; k < 8; k++) begin
        lane = urand(num_phy);
        vc   = urand(num_vcs);
        bitn = urand(66);
        ctrl = k | (lane << 8) | (bitn << 16) | (vc << 24);
        env.wr_ok(gys_reg_pkg::R_INJ_CTRL, ctrl);
        n_hook.delete();
        env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
        count++;
        env.apb_cycles(8);
        case (k)
          4: key = 64 + lane + 1000 * bitn;
          5: key = 80 + vc;
          6: key = 96;
          7: key = 112 + lane;
          default: key = 16 * k;
        endcase
        regs_log::check(n_hook.exists(key) && (n_hook[key] == 1) && (total() == 1), $sformatf(
                        "kind %0d lane %0d vc %0d bit %0d: %0d hook pulses, %0d on the right one",
                        k,
                        lane,
                        vc,
                        bitn,
                        total(),
                        n_hook.exists(
                            key
                        ) ? n_hook[key] : 0
                        ));
        env.rd_expect(gys_reg_pkg::R_INJ_COUNT, count, "INJ_COUNT one-shot");
      end
    end
    // Kinds 8..15 inject nothing but count as requests.
    n_hook.delete();
    env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'h9);
    env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
    count++;
    env.apb_cycles(8);
    regs_log::check(total() == 0, "kind 9 gave a hook pulse");
    // REPEAT every 100 APB cycles, then a spacing below the minimum.
    for (int i = 0; i < 2; i++) begin
      int unsigned sp;
      int unsigned eff;
      bit [31:0] c0, c1;
      sp  = (i == 0) ? 100 : 10;
      eff = (sp < 64) ? 64 : sp;
      env.wr_ok(gys_reg_pkg::R_INJ_SPACING, sp);
      env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'h8000_0001);
      n_hook.delete();
      env.rd_ok(gys_reg_pkg::R_INJ_COUNT, c0);
      env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
      env.apb_cycles(10 * eff);
      env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h2);
      env.apb_cycles(2 * eff);
      env.rd_ok(gys_reg_pkg::R_INJ_COUNT, c1);
      t = (n_hook.exists(16)) ? n_hook[16] : 0;
      regs_log::check((t >= 10) && (t <= 12) && (total() == t), $sformatf(
                      "REPEAT spacing %0d: %0d SEQ injections in %0d cycles", sp, t, 10 * eff + 4));
      regs_log::check(c1 - c0 == t, $sformatf("INJ_COUNT counted %0d, hooks saw %0d", c1 - c0, t));
    end
    // Clearing REPEAT stops the repetition as well.
    env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
    env.apb_cycles(100);
    env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'h0000_0001);
    env.apb_cycles(10);
    n_hook.delete();
    env.apb_cycles(300);
    regs_log::check(total() == 0, "injections after REPEAT was cleared");
    mon_on = 0;
    env.core_cycles(4);
  endtask
endclass
