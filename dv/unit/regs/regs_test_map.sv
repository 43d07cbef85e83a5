// regs_test_map: every register of the model: reset value, access type, wait states (none in
// the APB-domain blocks), PSTRB byte enables, PSLVERR on unmapped addresses and on writes to
// RO registers, forwarding to the DBG, SB and window targets, LAST_ACCESS; the field bits of
// FEC_CTRL, INJ_FEC and RX_CTRL.
class regs_test_map extends regs_test_base;
  function new(regs_env env_);
    super.new(env_);
  endfunction

  task check_reset();
    bit [31:0] d;
    foreach (m.regs[i]) begin
      regs_reg r = m.regs[i];
      if (r.name == "LAST_ACCESS") continue;
      env.rd_ok(16'(r.addr), d);
      regs_log::check(
          d == r.rst, $sformatf(
          "reset value of %s (0x%03h): read 0x%08h, expected 0x%08h", r.name, r.addr, d, r.rst));
      if (r.apb_dom) begin
        regs_log::check(env.last_waits == 0, $sformatf(
                        "%s: %0d wait states in the APB domain", r.name, env.last_waits));
      end else begin
        regs_log::check(env.last_waits > 0, $sformatf("%s: no wait state in the core domain", r.name
                        ));
      end
    end
  endtask

  task check_access();
    bit [31:0] d;
    bit [31:0] p;
    bit err;
    foreach (m.regs[i]) begin
      regs_reg r = m.regs[i];
      case (r.acc)
        AT_RO: begin
          env.wr(16'(r.addr), ~r.rst, err);
          regs_log::check(err, $sformatf("write to RO %s without PSLVERR", r.name));
          if (!r.volatile) env.rd_expect(16'(r.addr), r.rst, {"RO ", r.name, " after a write"});
        end
        AT_RW: begin
          p = rand32();
          env.wr_ok(16'(r.addr), p);
          m.write(r.addr, p, 4'hF);
          env.rd_expect(16'(r.addr), r.val, {"RW ", r.name});
          env.wr_ok(16'(r.addr), ~p);
          m.write(r.addr, ~p, 4'hF);
          env.rd_expect(16'(r.addr), r.val, {"RW ", r.name, " complement"});
        end
        AT_WO: begin
          // Commands with every bit: apply, retrain, clear failed, fail lanes, inject and stop.
          env.wr_ok(16'(r.addr), r.name == "INJ_CMD" ? 32'h2 : '1);
          env.rd_expect(16'(r.addr), 0, {"WO ", r.name, " reads zero"});
        end
        AT_W1C, AT_WC: begin
          env.wr_ok(16'(r.addr), '1);
          env.rd_expect(16'(r.addr), 0, {r.name, " after a clearing write"});
        end
        AT_W1S: begin
          env.wr_ok(16'(r.addr), 0);
          env.rd_expect(16'(r.addr), 0, {"W1S ", r.name, " reads zero"});
        end
        default: ;
      endcase
    end
  endtask

  task check_pstrb();
    bit [31:0] d;
    bit [31:0] p;
    bit [3:0] s;
    bit err;
    int unsigned addrs[3] = '{'h00C, 'h108, 'h200};
    foreach (addrs[k]) begin
      for (int n = 0; n < 24; n++) begin
        p = rand32();
        s = 4'(urand(16));
        env.wr(16'(addrs[k]), p, err, s);
        regs_log::check(!err, $sformatf("PSTRB 0x%0h write to 0x%03h: PSLVERR", s, addrs[k]));
        m.write(addrs[k], p, s);
        env.rd_expect(16'(addrs[k]), m.v(addrs[k]), $sformatf("PSTRB 0x%0h merge", s));
      end
    end
    // No byte enabled: nothing changes and no error, on RW, RO and W1C words alike.
    env.wr(gys_reg_pkg::R_ID, '0, err, 4'h0);
    regs_log::check(!err, "write with PSTRB 0 to RO ID answered PSLVERR");
    env.wr(gys_reg_pkg::R_SCRATCH, ~m.v('h00C), err, 4'h0);
    regs_log::check(!err, "write with PSTRB 0 answered PSLVERR");
    env.rd_expect(gys_reg_pkg::R_SCRATCH, m.v('h00C), "SCRATCH after a PSTRB 0 write");
    env.wr(gys_reg_pkg::R_LINK_STATUS, '1, err, 4'h0);
    regs_log::check(!err, "write with PSTRB 0 to RO LINK_STATUS answered PSLVERR");
    // Every word of the map, every access type and block: all data bits set, PSTRB 0, no
    // PSLVERR and the same value read before and after (LAST_ACCESS records each access).
    foreach (m.regs[k]) begin
      regs_reg r;
      bit [31:0] v0;
      bit [31:0] v1;
      r = m.regs[k];
      if (r.name == "LAST_ACCESS") continue;
      env.rd(16'(r.addr), v0, err);
      regs_log::check(!err, {"read of ", r.name, " answered PSLVERR"});
      env.wr(16'(r.addr), '1, err, 4'h0);
      regs_log::check(!err, {"write with PSTRB 0 to ", r.name, " answered PSLVERR"});
      env.rd(16'(r.addr), v1, err);
      regs_log::check(v1 == v0, $sformatf(
                      "%s changed by a PSTRB 0 write: 0x%08h to 0x%08h", r.name, v0, v1));
    end
  endtask

  task check_unmapped();
    bit [31:0] d;
    bit err;
    int unsigned holes[] = '{
        'h01C,
        'h02C,
        'h0FC,
        'h144,
        'h15C,
        'h1C8,
        'h1FC,
        'h300,
        'h3FC,
        'h42C,
        'h43C,
        'h460,
        'h4A4,
        'h4FC,
        'h530,
        'h5FC,
        'h614,
        'h6FC,
        'h700,
        'h0FFC,
        'h2100,
        'h3000,
        'h7FFC
    };
    foreach (holes[k]) begin
      regs_log::check(!m.mapped(holes[k]), "bench hole list names a register");
      env.rd(16'(holes[k]), d, err);
      regs_log::check(err && (d == 0), $sformatf(
                      "read of unmapped 0x%04h: err %0d data 0x%08h", holes[k], err, d));
      env.wr(16'(holes[k]), '1, err);
      regs_log::check(err, $sformatf("write to unmapped 0x%04h without PSLVERR", holes[k]));
    end
  endtask

  // The bench targets answer reads with a tag and the address, and an error at their last word.
  task check_targets();
    bit [31:0] d;
    bit err;
    bit [15:0] a;
    int unsigned n0;
    for (int k = 0; k < 12; k++) begin
      case (k % 3)
        0: a = 16'h1000 + 16'(4 * urand('h3FF));
        1: a = 16'h2000 + 16'(4 * urand('h3F));
        default: a = 16'h8000 + 16'(4 * urand('h1FFF));
      endcase
      env.rd(a, d, err);
      regs_log::check(
          !err && (d == {(k % 3 == 0) ? 8'hDB : (k % 3 == 1) ? 8'h5B : 8'hEE, 8'h00, a}), $sformatf(
          "target read 0x%04h: 0x%08h err %0d", a, d, err));
      env.wr(a, 32'h1234_0000 + k, err, 4'h5);
      regs_log::check(!err, $sformatf("target write 0x%04h: PSLVERR", a));
    end
    regs_log::check(
        vif.dbg_last.write && (vif.dbg_last.wstrb == 4'h5) && (vif.dbg_last.wdata[15:0] == 16'd9),
        "DBG write forwarded wrongly");
    env.rd(16'h1FFC, d, err);
    regs_log::check(err, "DBG error answer not PSLVERR");
    env.rd(16'h20FC, d, err);
    regs_log::check(err, "SB error answer not PSLVERR");
    env.rd(16'hFFFC, d, err);
    regs_log::check(err, "window error answer not PSLVERR");
    // The window target sees the full address; the window offset is bits 14:0.
    n0 = vif.win_reqs;
    env.rd(16'h8010, d, err);
    regs_log::check((vif.win_reqs == n0 + 1) && (vif.win_last.addr == 16'h8010),
                    "window request not forwarded once");
  endtask

  task check_last_access();
    bit [31:0] d;
    bit err;
    env.apb(1'b1, gys_reg_pkg::R_SCRATCH, 32'h5A5A_0000, 4'hF, 3'd5, d, err);
    env.rd_expect(gys_reg_pkg::R_LAST_ACCESS, {22'd0, 1'b0, 1'b1, 5'd0, 3'd5}, "LAST_ACCESS write");
    env.apb(1'b0, 16'h0030, '0, 4'h0, 3'd3, d, err);
    env.rd_expect(gys_reg_pkg::R_LAST_ACCESS, {22'd0, 1'b1, 1'b0, 5'd0, 3'd3},
                  "LAST_ACCESS error read");
    env.apb(1'b0, gys_reg_pkg::R_LINK_STATUS, '0, 4'h0, 3'd6, d, err);
    env.rd_expect(gys_reg_pkg::R_LAST_ACCESS, {22'd0, 1'b0, 1'b0, 5'd0, 3'd6},
                  "LAST_ACCESS core-domain read");
    m.write('h00C, 32'h5A5A_0000, 4'hF);
  endtask

  // The FEC registers' fields (FEC page, registers) and RX_CTRL (cut-through page, registers):
  // all ones and all zeros read back as the field bits only.
  task check_fec_fields();
    int unsigned addrs[3] = '{'h1C0, 'h610, 'h1C4};
    bit [31:0] fields[3] = '{32'hFFFF_1F01, 32'hFF1F_FF07, 32'h0000_0001};
    foreach (addrs[k]) begin
      env.wr_ok(16'(addrs[k]), '1);
      m.write(addrs[k], '1, 4'hF);
      regs_log::check(m.v(addrs[k]) == fields[k], "bench model of the FEC and RX_CTRL fields");
      env.rd_expect(16'(addrs[k]), fields[k], "FEC or RX_CTRL register written with all ones");
      env.wr_ok(16'(addrs[k]), '0);
      m.write(addrs[k], '0, 4'hF);
      env.rd_expect(16'(addrs[k]), '0, "FEC or RX_CTRL register written with zeros");
    end
    env.rd_expect(gys_reg_pkg::R_FEC_STATUS, 0, "FEC_STATUS with the status inputs at zero");
    // The shadow alone changes nothing: the mode in effect stays store-and-forward.
    env.rd_expect(gys_reg_pkg::R_LINK_STATUS, 0, "LINK_STATUS after RX_CTRL writes, no apply");
  endtask

  virtual task run();
    check_reset();
    check_fec_fields();
    check_access();
    check_pstrb();
    check_unmapped();
    check_targets();
    check_last_access();
  endtask
endclass
