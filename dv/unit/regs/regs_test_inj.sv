// regs_test_inj: the injection generator. Each kind of INJ_CTRL, one-shot, gives exactly one
// pulse on its unit hook (right lane, VC and bit) and none elsewhere; REPEAT gives one
// injection every INJ_SPACING APB cycles (values below 64 act as 64) until STOP; INJ_COUNT
// counts the requests. FEC symbols (kind 8): the INJ_FEC fields of each request with the
// mappings of the FEC page (count 0 acts as 1, above 16 as 16; value 0 acts as 0x01), stable
// from the pulse to the next one, also across requests of other kinds.
class regs_test_inj extends regs_test_base;
  int unsigned n_hook[int unsigned];  // pulses seen per hook key
  bit mon_on;
  bit [23:0] fec_seen[$];  // {val, count, pos, lane} of each FEC pulse, lane bits 2:0
  bit [23:0] fec_last;
  bit fec_started;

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
        if (vif.inj_fec) begin
          seen(128);
          fec_seen.push_back(fec_now());
        end else if (fec_started && (fec_now() != fec_last)) begin
          regs_log::fail(
              $sformatf(
              "FEC injection fields changed from 0x%06h to 0x%06h, no pulse", fec_last, fec_now()));
        end
        fec_last = fec_now();
        fec_started = 1;
      end
      while (mon_on) begin
        @(negedge vif.clk_core);
        for (int v = 0; v < num_vcs; v++) if (vif.inj_poison[v]) seen(80 + v);
        if (vif.inj_sb_crc) seen(96);
      end
    join_none
  endtask

  function bit [23:0] fec_now();
    return {vif.inj_fec_val, 3'd0, vif.inj_fec_count, vif.inj_fec_pos, 5'd0, vif.inj_fec_lane};
  endfunction

  // The fields a request with INJ_FEC word w carries (FEC page, registers).
  static function bit [23:0] fec_expect(bit [31:0] w);
    bit [7:0] val;
    bit [4:0] cnt;
    cnt = w[20:16];
    if (cnt == 0) cnt = 1;
    if (cnt > 16) cnt = 16;
    val = w[31:24];
    if (val == 0) val = 8'h01;
    return {val, 3'd0, cnt, w[15:8], 5'd0, w[2:0]};
  endfunction

  // An INJ_FEC word with random fields; the count and value often at their special values.
  function bit [31:0] fec_word();
    bit [31:0] w;
    w = rand32();
    case (urand(
        5
    ))
      0: w[20:16] = 0;
      1: w[20:16] = 5'(17 + urand(15));
      2: w[20:16] = 5'(1 + urand(16));
      default: ;
    endcase
    if (urand(4) == 0) w[31:24] = 0;
    return w;
  endfunction

  // FEC symbol injection: one-shot with the field mappings, fields held across other kinds,
  // REPEAT with the fields of each request.
  task check_fec(ref int unsigned count);
    bit [31:0] w, c0, c1;
    bit [23:0] held;
    int unsigned t;
    regs_log::check((vif.inj_fec_count == 1) && (vif.inj_fec_val == 1),
                    "FEC injection fields before the first request not count 1, value 0x01");
    for (int n = 0; n < 24; n++) begin
      w = fec_word();
      env.wr_ok(gys_reg_pkg::R_INJ_FEC, w);
      env.rd_expect(gys_reg_pkg::R_INJ_FEC, w & 32'hFF1F_FF07, "INJ_FEC read back");
      env.wr_ok(gys_reg_pkg::R_INJ_CTRL,
                32'(gys_reg_pkg::INJ_FEC_SYM) | (rand32() & 32'h007F_0F00));
      n_hook.delete();
      fec_seen.delete();
      env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
      count++;
      env.apb_cycles(8);
      regs_log::check((total() == 1) && n_hook.exists(128) && (fec_seen.size() == 1), $sformatf(
                      "FEC one-shot: %0d hook pulses, %0d FEC pulses", total(), fec_seen.size()));
      if (fec_seen.size() == 1) begin
        regs_log::check(fec_seen[0] == fec_expect(w), $sformatf(
                        "FEC one-shot, INJ_FEC 0x%08h: fields 0x%06h, expected 0x%06h",
                        w,
                        fec_seen[0],
                        fec_expect(
                            w
                        )
                        ));
      end
      env.rd_expect(gys_reg_pkg::R_INJ_COUNT, count, "INJ_COUNT FEC one-shot");
      // Another lane kind with a new INJ_FEC word: the FEC fields stay (the monitor checks
      // every lane cycle).
      held = fec_expect(w);
      env.wr_ok(gys_reg_pkg::R_INJ_FEC, fec_word());
      env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'(urand(4)));
      env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
      count++;
      env.apb_cycles(8);
      regs_log::check(fec_now() == held, "FEC fields changed by a request of another kind");
    end
    // REPEAT: each request samples INJ_FEC; a new word mid-way reaches the later pulses.
    env.wr_ok(gys_reg_pkg::R_INJ_SPACING, 100);
    w = fec_word();
    env.wr_ok(gys_reg_pkg::R_INJ_FEC, w);
    env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'h8000_0000 | 32'(gys_reg_pkg::INJ_FEC_SYM));
    n_hook.delete();
    fec_seen.delete();
    env.rd_ok(gys_reg_pkg::R_INJ_COUNT, c0);
    env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
    env.apb_cycles(520);
    begin
      bit [31:0] w2;
      int unsigned n1;
      w2 = fec_word();
      w2[2:0] = w[2:0] + 3'd1;  // differs from the first word
      env.wr_ok(gys_reg_pkg::R_INJ_FEC, w2);
      n1 = fec_seen.size();
      env.apb_cycles(500);
      env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h2);
      env.apb_cycles(200);
      env.rd_ok(gys_reg_pkg::R_INJ_COUNT, c1);
      count = c1;
      t = fec_seen.size();
      regs_log::check(
          (t >= 10) && (t <= 12) && (total() == t), $sformatf(
          "FEC REPEAT: %0d FEC pulses, %0d hook pulses in about 1,024 cycles", t, total()));
      regs_log::check(c1 - c0 == t, $sformatf("INJ_COUNT counted %0d, FEC hook saw %0d", c1 - c0, t
                      ));
      // Pulses before the new word carry the first fields, the last ones the second; the one
      // crossing while the word changed may carry either.
      for (int i = 0; i < t; i++) begin
        if (i + 1 < n1) begin
          regs_log::check(
              fec_seen[i] == fec_expect(w), $sformatf(
              "FEC REPEAT pulse %0d: 0x%06h, expected 0x%06h", i, fec_seen[i], fec_expect(w)));
        end else if (i > n1) begin
          regs_log::check(fec_seen[i] == fec_expect(w2), $sformatf(
                          "FEC REPEAT pulse %0d after the new word: 0x%06h, expected 0x%06h",
                          i,
                          fec_seen[i],
                          fec_expect(
                              w2
                          )
                          ));
        end else begin
          regs_log::check((fec_seen[i] == fec_expect(w)) || (fec_seen[i] == fec_expect(w2)),
                          $sformatf("FEC REPEAT pulse %0d: 0x%06h from neither word", i, fec_seen[i]
                          ));
        end
      end
      regs_log::check((n1 >= 4) && (t > n1 + 2), $sformatf(
                      "FEC REPEAT: %0d pulses before the new word, %0d in all", n1, t));
    end
    env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'h0);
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
    check_fec(count);
    env.rd_expect(gys_reg_pkg::R_INJ_COUNT, count, "INJ_COUNT after the FEC requests");
    // Kinds 9..15 inject nothing but count as requests.
    for (int k = 9; k < 16; k++) begin
      n_hook.delete();
      env.wr_ok(gys_reg_pkg::R_INJ_CTRL, 32'(k));
      env.wr_ok(gys_reg_pkg::R_INJ_CMD, 32'h1);
      count++;
      env.apb_cycles(8);
      regs_log::check(total() == 0, $sformatf("kind %0d gave a hook pulse", k));
    end
    env.rd_expect(gys_reg_pkg::R_INJ_COUNT, count, "INJ_COUNT after kinds 9..15");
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
