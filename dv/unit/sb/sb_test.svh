// sb_test: the tests of the sideband bench (doc/tests/sb.rst), one per run, chosen by +test=.
class sb_test;
  sb_env       env;
  string       name;
  int unsigned half  = 4;

  function new(sb_env env_i, string name_i);
    env  = env_i;
    name = name_i;
  endfunction

  task automatic start();
    env.set_half(half);
    env.wait_up(0, 20000);
    env.wait_up(1, 20000);
  endtask

  task automatic both_ways(int unsigned n, int unsigned p_err_addr);
    fork
      env.traffic(0, n, p_err_addr, 1'b0);
      env.traffic(1, n, p_err_addr, 1'b0);
    join
  endtask

  // Remote reads and writes both ways at once on a clean channel.
  task automatic t_rmt();
    start();
    both_ways(150, 5);
    env.wait_quiet(200000);
    env.check_accesses(1'b1);
    env.check_counts(1'b1);
    for (int e = 0; e < 2; e++)
      if (env.cnt[e].retry != 0 || env.cnt[e].crc_err != 0)
        env.model.fail($sformatf("end %0d: retries or CRC errors on a clean channel", e));
  endtask

  // Bit errors on data both ways: retry counts predicted from the errors.
  task automatic t_biterr();
    start();
    env.ch[0].p_bit_err = 400;
    env.ch[1].p_bit_err = 400;
    both_ways(150, 5);
    env.ch[0].p_bit_err = 0;
    env.ch[1].p_bit_err = 0;
    env.wait_quiet(400000);
    env.check_accesses(1'b1);
    env.check_counts(1'b1);
    if (env.cnt[0].retry + env.cnt[1].retry == 0) env.model.fail("no retry happened");
  endtask

  // Injected CRC errors: each one a CRC error at the far end and a resend.
  task automatic t_inj();
    start();
    fork
      env.traffic(0, 60, 0, 1'b1);
      for (int i = 0; i < 6; i++) begin
        repeat (3000 + $urandom_range(2000)) @(posedge env.ev[0].clk);
        env.ev[0].inj_crc <= 1'b1;
        @(posedge env.ev[0].clk);
        env.ev[0].inj_crc <= 1'b0;
        // Requests made while one is pending merge: the next waits for this one to apply.
        while (env.cnt[0].inj_crc < i + 1) @(posedge env.ev[0].clk);
      end
    join
    env.wait_quiet(200000);
    env.check_accesses(1'b1);
    env.check_counts(1'b1);
    $display("MEASURED sb_retry_access_latency min %0d max %0d core cycles (H=%0d, %s)",
             env.lat_min, env.lat_max, half,
             "timer 4096: the slowest access met an injected error");
    if (env.cnt[0].inj_crc != 6)
      env.model.fail($sformatf("%0d injections applied, 6 requested", env.cnt[0].inj_crc));
    if (env.cnt[1].crc_err != 6)
      env.model.fail($sformatf("far end counted %0d CRC errors, 6 injected", env.cnt[1].crc_err));
  endtask

  // Stuck data line: the access fails, down flag and interrupt, then recovery.
  task automatic t_stuck();
    bit [31:0] v;
    bit err;
    longint unsigned t0;
    gys_reg_pkg::reg_rsp_t rsp;
    int unsigned c;
    int unsigned k0[2];
    start();
    env.traffic(0, 10, 0, 1'b0);
    env.wait_quiet(100000);
    env.ch[0].stuck_data = 1'b1;
    env.ch[0].stuck_val  = $urandom_range(1);
    env.drv[0].access(1'b0, 16'h8000 | 16'h0040, '0, '0, rsp, c);
    if (!rsp.err) env.model.fail("remote read over a stuck line did not fail");
    $display("stuck line: access failed after %0d cycles", c);
    // Both ends go down: A hears nothing back, B's packets are never acknowledged.
    for (int e = 0; e < 2; e++) begin
      int unsigned n;
      n = 0;
      while (env.cnt[e].irq_down == 0 && n < 400000) begin
        @(posedge env.ev[e].clk);
        n++;
      end
      env.rd(e, gys_reg_pkg::R_SB_STICKY, v);
      if (!v[0]) env.model.fail($sformatf("end %0d: SB_STICKY down not set", e));
      env.rd(e, gys_reg_pkg::R_SB_STATUS, v);
      if (v[0]) env.model.fail($sformatf("end %0d: SB_STATUS up while down", e));
    end
    if (env.cnt[0].irq_down != 1 || env.cnt[1].irq_down != 1)
      env.model.fail(
          $sformatf(
          "down interrupts %0d, %0d (1 each expected)", env.cnt[0].irq_down, env.cnt[1].irq_down));
    if (env.cnt[0].irq_rmt == 0) env.model.fail("no remote-access interrupt");
    env.drv[0].access(1'b0, 16'h8000, '0, '0, rsp, c);
    if (!rsp.err) env.model.fail("remote read while down did not fail");
    // Recovery
    repeat (5000) @(posedge env.ev[0].clk);
    env.ch[0].stuck_data = 1'b0;
    t0 = env.cyc[0];
    env.wait_up(0, 100000);
    env.wait_up(1, 100000);
    $display("MEASURED sb_recovery_cycles %0d (from the line released to both ends up, H=%0d)",
             env.cyc[0] - t0, half);
    env.wr(0, gys_reg_pkg::R_SB_STICKY, 32'h7);
    env.rd(0, gys_reg_pkg::R_SB_STICKY, v);
    if (v[0]) env.model.fail("SB_STICKY down not cleared by W1C");
    k0[0] = env.model.issued[0].size();
    k0[1] = env.model.issued[1].size();
    both_ways(30, 0);
    env.wait_quiet(200000);
    env.check_accesses(1'b0);
    for (int e = 0; e < 2; e++)
      for (int k = k0[e]; k < env.model.issued[e].size(); k++)
        if (env.model.issued[e][k].rsp.err)
          env.model.fail($sformatf("end %0d: access %0d failed after the recovery", e, k));
  endtask

  // Parameters: exchanged at start and on change; a mismatch on both ends.
  task automatic t_param();
    gys_reg_pkg::sb_param_t p[2];
    bit [31:0] v;
    for (int e = 0; e < 2; e++) begin
      p[e] = '0;
      p[e].good_lanes = 9'((1 << (env.num_lanes + 1)) - 1) & 9'($urandom);
      p[e].spare_avail = $urandom_range(1);
      p[e].width = 2'($urandom_range(3));
      p[e].cfg_id = 8'h00;  // replaced by CFG_ID inside gys_sb
      p[e].ready = 1'b1;
      p[e].am_interval = 16'd1024;
      p[e].skip_interval = 16'd512;
      env.ev[e].local_param = p[e];
    end
    start();
    repeat (20000) @(posedge env.ev[0].clk);
    for (int e = 0; e < 2; e++) begin
      gys_reg_pkg::sb_param_t f;
      f = env.ev[e].far_param;
      if (f.good_lanes != p[1-e].good_lanes || f.width != p[1-e].width ||
          f.spare_avail != p[1-e].spare_avail || f.ready != 1'b1 ||
          f.am_interval != 16'd1024 || f.skip_interval != 16'd512)
        env.model.fail($sformatf("end %0d: far parameters %p, sent %p", e, f, p[1-e]));
      if (env.cnt[e].far_param_valid == 0) env.model.fail("no far-parameter strobe");
      env.rd(e, gys_reg_pkg::R_SB_STATUS, v);
      if (v[1] || !v[2])
        env.model.fail($sformatf("end %0d: status 0x%h, mismatch or not valid", e, v));
      env.rd(e, gys_reg_pkg::R_SB_FAR_INTERVALS, v);
      if (v != {16'd512, 16'd1024}) env.model.fail("SB_FAR_INTERVALS wrong");
      env.rd(e, gys_reg_pkg::R_SB_FAR_PARAM, v);
      if (v[8:0] != p[1-e].good_lanes || v[11:10] != p[1-e].width)
        env.model.fail("SB_FAR_PARAM wrong");
      if (env.cnt[e].irq_mism != 0) env.model.fail("mismatch interrupt with equal parameters");
    end
    // Change B's AM interval: a new set goes out, both ends see the mismatch.
    p[1].am_interval = 16'd2048;
    env.ev[1].local_param = p[1];
    repeat (20000) @(posedge env.ev[0].clk);
    if (env.ev[0].far_param.am_interval != 16'd2048) env.model.fail("changed parameter not sent");
    for (int e = 0; e < 2; e++) begin
      env.rd(e, gys_reg_pkg::R_SB_STATUS, v);
      if (!v[1]) env.model.fail($sformatf("end %0d: mismatch not flagged", e));
      if (env.cnt[e].irq_mism != 1)
        env.model.fail($sformatf("end %0d: %0d mismatch interrupts", e, env.cnt[e].irq_mism));
    end
    // Back to equal: the mismatch clears.
    p[1].am_interval = 16'd1024;
    env.ev[1].local_param = p[1];
    repeat (20000) @(posedge env.ev[0].clk);
    for (int e = 0; e < 2; e++) begin
      env.rd(e, gys_reg_pkg::R_SB_STATUS, v);
      if (v[1]) env.model.fail($sformatf("end %0d: mismatch stays", e));
    end
  endtask

  task automatic pulse_fail(int e, int unsigned l);
    @(posedge env.ev[e].clk);
    env.ev[e].fail_lane  <= 4'(l);
    env.ev[e].fail_lsg   <= ~2'(l);
    env.ev[e].fail_valid <= 1'b1;
    @(posedge env.ev[e].clk);
    env.ev[e].fail_valid <= 1'b0;
  endtask

  // Repair requests both ways at once.
  task automatic t_repair();
    int unsigned lanes[2][$];
    bit [31:0] v;
    start();
    for (int i = 0; i < 8; i++) begin
      int unsigned l0, l1;
      l0 = $urandom_range(env.num_lanes);
      l1 = $urandom_range(env.num_lanes);
      lanes[0].push_back(l0);
      lanes[1].push_back(l1);
      fork
        pulse_fail(0, l0);
        pulse_fail(1, l1);
      join
      repeat ($urandom_range(3000)) @(posedge env.ev[0].clk);
    end
    repeat (30000) @(posedge env.ev[0].clk);
    for (int e = 0; e < 2; e++) begin
      int f;
      f = 1 - e;
      if (env.far_fail_lanes[f] != lanes[e])
        env.model.fail(
            $sformatf(
            "repair from %0d: lanes %p delivered as %p", e, lanes[e], env.far_fail_lanes[f]));
      env.rd(e, gys_reg_pkg::R_SB_REPAIR_CNT, v);
      if (v != {16'd8, 16'd8}) env.model.fail($sformatf("end %0d: SB_REPAIR_CNT 0x%h", e, v));
      if (env.mon_tx[f].n_type[gys_sb_pkg::T_REPAIR_ACK] != 8 &&
          env.mon_tx[f].n_type[gys_sb_pkg::T_REPAIR_ACK] == 0)
        env.model.fail("no repair acknowledge");
    end
  endtask

  // Events: raw causes delivered; far interrupts on rising bits.
  task automatic t_events();
    gys_reg_pkg::irq_vec_t r[2];
    int unsigned exp_err[2], exp_link[2], exp_dbg[2];
    bit [31:0] v;
    start();
    for (int e = 0; e < 2; e++) begin
      r[e] = '0;
      exp_err[e] = 0;
      exp_link[e] = 0;
      exp_dbg[e] = 0;
    end
    for (int i = 0; i < 12; i++) begin
      for (int e = 0; e < 2; e++) begin
        gys_reg_pkg::irq_vec_t n;
        gys_reg_pkg::irq_vec_t rise;
        int unsigned b;
        n = r[e];
        // Any cause but the far end's own (FAR_ERR, FAR_LINK, FAR_DBG), whose rise raises no
        // interrupt at the other end (no echo): one of the other bits of the chosen line.
        case ($urandom_range(
            3
        ))
          0: begin
            b = $urandom_range(gys_reg_pkg::IRQ_ERR_W - 2);
            if (b >= gys_reg_pkg::IE_FAR_ERR) b++;
            n.err[b] = 1'b1;
          end
          1: begin
            b = $urandom_range(gys_reg_pkg::IRQ_LINK_W - 2);
            if (b >= gys_reg_pkg::IL_FAR_LINK) b++;
            n.link[b] = 1'b1;
          end
          2: begin
            b = $urandom_range(gys_reg_pkg::IRQ_DBG_W - 2);
            if (b >= gys_reg_pkg::ID_FAR_DBG) b++;
            n.dbg[b] = 1'b1;
          end
          default: n = '0;
        endcase
        rise = n & ~r[e];
        if (rise.err != 0) exp_err[1-e]++;
        if (rise.link != 0) exp_link[1-e]++;
        if (rise.dbg != 0) exp_dbg[1-e]++;
        r[e] = n;
        env.ev[e].irq_raw <= n;
      end
      // Long enough apart that each change travels on its own.
      repeat (6000) @(posedge env.ev[0].clk);
    end
    for (int e = 0; e < 2; e++) begin
      int f;
      f = 1 - e;
      if (env.ev[f].far_irq_raw != r[e])
        env.model.fail($sformatf(
                       "end %0d: far raw causes %h, sent %h", f, env.ev[f].far_irq_raw, r[e]));
      env.rd(f, gys_reg_pkg::R_SB_FAR_IRQ_ERR, v);
      if (v != 32'(r[e].err)) env.model.fail("SB_FAR_IRQ_ERR wrong");
      env.rd(f, gys_reg_pkg::R_SB_FAR_IRQ_LINK, v);
      if (v != 32'(r[e].link)) env.model.fail("SB_FAR_IRQ_LINK wrong");
      env.rd(f, gys_reg_pkg::R_SB_FAR_IRQ_DBG, v);
      if (v != 32'(r[e].dbg)) env.model.fail("SB_FAR_IRQ_DBG wrong");
      if (env.cnt[f].irq_far_err != exp_err[f] || env.cnt[f].irq_far_link != exp_link[f] ||
          env.cnt[f].irq_far_dbg != exp_dbg[f])
        env.model.fail($sformatf(
                       "end %0d: far interrupts %0d/%0d/%0d, predicted %0d/%0d/%0d",
                       f,
                       env.cnt[f].irq_far_err,
                       env.cnt[f].irq_far_link,
                       env.cnt[f].irq_far_dbg,
                       exp_err[f],
                       exp_link[f],
                       exp_dbg[f]
                       ));
    end
  endtask

  // Clock-line glitches with traffic: nothing lost or done twice, order kept.
  task automatic t_glitch();
    start();
    env.ch[0].p_glitch = 3000;
    env.ch[1].p_glitch = 3000;
    both_ways(100, 5);
    env.ch[0].p_glitch = 0;
    env.ch[1].p_glitch = 0;
    env.wait_quiet(400000);
    env.check_accesses(1'b1);
    env.check_counts(1'b0);
    if (env.ch[0].glitches + env.ch[1].glitches == 0) env.model.fail("no glitch injected");
  endtask

  // Throughput of remote reads: one way, then both ways at once.
  task automatic t_tput(int unsigned h);
    longint unsigned t0;
    half = h;
    start();
    env.wait_quiet(100000);
    env.lat_n = 0;
    env.lat_sum = 0;
    t0 = env.cyc[0];
    env.reads(0, 100);
    $display("MEASURED sb_read_latency_h%0d min %0d avg %0d max %0d core cycles", h, env.lat_min,
             env.lat_sum / env.lat_n, env.lat_max);
    $display("MEASURED sb_read_rate_h%0d %0d reads per ms at 500 MHz (one way)", h,
             100 * 500_000 / (env.cyc[0] - t0));
    t0 = env.cyc[0];
    fork
      env.reads(0, 100);
      env.reads(1, 100);
    join
    $display("MEASURED sb_read_rate_h%0d_both %0d reads per ms each way at 500 MHz", h,
             100 * 500_000 / (env.cyc[0] - t0));
    env.wait_quiet(100000);
    env.check_accesses(1'b1);
    env.check_counts(1'b1);
  endtask

  // The far end resets under traffic: both ends resynchronize and remote access works again.
  task automatic t_reset();
    int unsigned k0[2];
    longint unsigned t0;
    start();
    fork
      env.traffic(0, 40, 0, 1'b0);
      begin
        repeat (20000) @(posedge env.ev[1].clk);
        env.ev[1].rst_n <= 1'b0;
        env.mon_rx[0].armed = 1'b0;
        repeat (50) @(posedge env.ev[1].clk);
        env.ev[1].rst_n <= 1'b1;
        env.mon_rx[0].armed = 1'b1;
        t0 = env.cyc[0];
      end
    join
    // B is back at its reset values (H=8): A keeps H=4; both rates work.
    env.wait_up(0, 100000);
    env.wait_up(1, 100000);
    $display("MEASURED sb_far_reset_resync_cycles %0d (far end out of reset to this end up)",
             env.cyc[0] - t0);
    k0[0] = env.model.issued[0].size();
    k0[1] = env.model.issued[1].size();
    both_ways(30, 0);
    env.wait_quiet(200000);
    env.check_accesses(1'b0);
    for (int e = 0; e < 2; e++)
      for (int k = k0[e]; k < env.model.issued[e].size(); k++)
        if (env.model.issued[e][k].rsp.err)
          env.model.fail($sformatf("end %0d: access %0d failed after the resync", e, k));
  endtask

  // SB_CTRL.ENABLE low on A: A stops, B goes down; enabled again: both up, accesses succeed.
  task automatic t_enable();
    bit [31:0] v;
    gys_reg_pkg::reg_rsp_t rsp;
    int unsigned c;
    int unsigned k0[2];
    int unsigned n;
    start();
    env.traffic(0, 10, 0, 1'b0);
    env.wr(0, gys_reg_pkg::R_SB_CTRL, {15'd0, 1'b0, 8'd8, 8'(half)});
    env.rd(0, gys_reg_pkg::R_SB_STATUS, v);
    if (v[0]) env.model.fail("A up while disabled");
    env.drv[0].access(1'b0, 16'h8000, '0, '0, rsp, c);
    if (!rsp.err || c > 3) env.model.fail("window access while disabled did not fail at once");
    n = 0;
    while (env.cnt[1].irq_down == 0 && n < 200000) begin
      @(posedge env.ev[1].clk);
      n++;
    end
    if (env.cnt[1].irq_down != 1) env.model.fail("B did not go down with A disabled");
    if (env.cnt[0].irq_down != 0) env.model.fail("A counted down while disabled");
    env.wr(0, gys_reg_pkg::R_SB_CTRL, {15'd0, 1'b1, 8'd8, 8'(half)});
    env.wait_up(0, 100000);
    env.wait_up(1, 100000);
    k0[0] = env.model.issued[0].size();
    k0[1] = env.model.issued[1].size();
    both_ways(20, 0);
    env.wait_quiet(200000);
    env.check_accesses(1'b0);
    for (int e = 0; e < 2; e++)
      for (int k = k0[e]; k < env.model.issued[e].size(); k++)
        if (env.model.issued[e][k].rsp.err)
          env.model.fail($sformatf("end %0d: access %0d failed after re-enable", e, k));
  endtask

  // One EVENT per protocol start: with the interrupt causes held at zero, each end sends its
  // causes once after the start and never again (unit page: Events; EVENT is type 9 of the
  // packet table). A resend carries the same sequence number and is not counted.
  task automatic t_event_once();
    start();
    repeat (20000) @(posedge env.ev[0].clk);
    for (int e = 0; e < 2; e++) begin
      bit [7:0] seqs;
      int unsigned n;
      seqs = '0;
      n = 0;
      foreach (env.mon_tx[e].frames[i]) begin
        bit [47:0] b;
        b = env.mon_tx[e].frames[i].body;
        if (env.mon_tx[e].frames[i].ok && sb_pkt::ptype(b) == 9 && !seqs[sb_pkt::seq(b)]) begin
          seqs[sb_pkt::seq(b)] = 1'b1;
          n++;
        end
      end
      if (n != 1) begin
        env.model.fail(
            $sformatf(
            "end %0d: %0d EVENT packets after one protocol start without a cause change", e, n));
      end
    end
  endtask

  task automatic run();
    case (name)
      "rmt": t_rmt();
      "biterr": t_biterr();
      "inj": t_inj();
      "stuck": t_stuck();
      "param": t_param();
      "repair": t_repair();
      "events": t_events();
      "glitch": t_glitch();
      "reset": t_reset();
      "enable": t_enable();
      "event_once": t_event_once();
      "event_pulse": begin
        sb_test_event_pulse t;
        t = new(env);
        t.run();
      end
      "tput": t_tput(4);
      "tput8": t_tput(8);
      default: env.model.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
