// regs_test_remote: the remote port. While a local APB access to the REMOTE window waits for
// the far end (the bench's window target holds its answer), remote accesses to every kind of
// register (APB-domain storage, STATUS, IRQ, DBG, SB) still complete, in order, with the
// access rules of the map; a remote access at or above 0x8000 or to a hole answers with an
// error. Then local and remote accesses run concurrently on separate registers and each side
// reads back its own writes.
class regs_test_remote extends regs_test_base;
  function new(regs_env env_);
    super.new(env_);
  endfunction

  task rmt_expect(bit write, bit [15:0] addr, bit [31:0] wdata, bit [31:0] exp, bit exp_err,
                  string what);
    bit [31:0] d;
    bit err;
    env.rmt(write, addr, wdata, 4'hF, d, err);
    regs_log::check(err == exp_err, $sformatf(
                    "remote %s: error %0d, expected %0d", what, err, exp_err));
    if (!write && !exp_err) begin
      regs_log::check(d == exp, $sformatf("remote %s: read 0x%08h, expected 0x%08h", what, d, exp));
    end
  endtask

  task remote_set();
    rmt_expect(1, gys_reg_pkg::R_SCRATCH, 32'hCAFE_0001, 0, 0, "write SCRATCH");
    m.write('h00C, 32'hCAFE_0001, 4'hF);
    rmt_expect(0, gys_reg_pkg::R_SCRATCH, 0, 32'hCAFE_0001, 0, "read SCRATCH");
    rmt_expect(0, gys_reg_pkg::R_ID, 0, m.v('h000), 0, "read ID");
    rmt_expect(1, gys_reg_pkg::R_ID, 32'h0, 0, 1, "write RO ID");
    rmt_expect(1, gys_reg_pkg::R_REPLAY_LIMIT, 32'h7, 0, 0, "write REPLAY_LIMIT");
    m.write('h104, 32'h7, 4'hF);
    rmt_expect(0, gys_reg_pkg::R_REPLAY_LIMIT, 0, 32'h7, 0, "read REPLAY_LIMIT");
    rmt_expect(1, 16'h0208, 32'h1, 0, 0, "write TS_TABLE[2]");
    m.write('h208, 32'h1, 4'hF);
    rmt_expect(0, 16'h0208, 0, 32'h1, 0, "read TS_TABLE[2]");
    rmt_expect(1, gys_reg_pkg::R_INJ_SPACING, 32'h200, 0, 0, "write INJ_SPACING");
    m.write('h604, 32'h200, 4'hF);
    rmt_expect(0, gys_reg_pkg::R_LINK_STATUS, 0, 32'h0, 0, "read LINK_STATUS");
    rmt_expect(1, gys_reg_pkg::R_IRQ_LINK_EN, 32'h5A, 0, 0, "write IRQ_LINK_EN");
    rmt_expect(0, gys_reg_pkg::R_IRQ_LINK_EN, 0, 32'h5A, 0, "read IRQ_LINK_EN");
    rmt_expect(1, gys_reg_pkg::R_IRQ_LINK_EN, 32'h0, 0, 0, "write IRQ_LINK_EN back");
    rmt_expect(0, 16'h1010, 0, 32'hDB00_1010, 0, "read DBG");
    rmt_expect(0, 16'h2004, 0, 32'h5B00_2004, 0, "read SB");
    rmt_expect(0, 16'h1FFC, 0, 0, 1, "DBG error");
    rmt_expect(0, 16'h9000, 0, 0, 1, "read through the window");
    rmt_expect(0, 16'h0030, 0, 0, 1, "read of a hole");
    rmt_expect(0, 16'h0700, 0, 0, 1, "read of a hole after INJ");
  endtask

  virtual task run();
    bit [31:0] d;
    bit err;
    bit local_done;
    int unsigned n0;
    // A local window access held by the far end; remote accesses go on meanwhile.
    vif.win_hold = 1'b1;
    local_done = 0;
    n0 = vif.win_reqs;
    fork
      begin
        bit [31:0] ld;
        bit lerr;
        env.rd(16'h8124, ld, lerr);
        regs_log::check(!lerr && (ld == 32'hEE00_8124), $sformatf(
                        "held window read: 0x%08h err %0d", ld, lerr));
        local_done = 1;
      end
      begin
        env.core_cycles(100);
        regs_log::check(vif.win_reqs == n0 + 1, "window request not at its target");
        remote_set();
        regs_log::check(!local_done, "the held window access completed early");
        vif.win_hold = 1'b0;
      end
    join
    regs_log::check(local_done, "the window access did not complete");

    // Local and remote accesses at the same time, each on its own registers, with a local
    // window access among them.
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          bit [31:0] p;
          p = rand32();
          case (urand(
              4
          ))
            0: begin
              env.wr_ok(gys_reg_pkg::R_SCRATCH, p);
              m.write('h00C, p, 4'hF);
            end
            1: env.rd_expect(gys_reg_pkg::R_SCRATCH, m.v('h00C), "local SCRATCH");
            2: begin
              bit [15:0] a;
              a = 16'h8000 + 16'(4 * urand(100));
              env.rd_expect(a, {16'hEE00, a}, "local window read");
            end
            default: env.rd_expect(gys_reg_pkg::R_LINK_STATUS, 0, "local LINK_STATUS");
          endcase
        end
      end
      begin
        bit [31:0] rv;
        rv = m.v('h10C);
        for (int n = 0; n < 60; n++) begin
          bit [31:0] p;
          p = rand32() & 32'hFFFF;
          case (urand(
              4
          ))
            0: begin
              rmt_expect(1, gys_reg_pkg::R_CREDIT_TIMER, p, 0, 0, "concurrent write");
              rv = p;
            end
            1: rmt_expect(0, gys_reg_pkg::R_CREDIT_TIMER, 0, rv, 0, "concurrent read");
            2: begin
              bit [15:0] a;
              a = 16'h2010 + 16'(4 * urand(4));
              rmt_expect(0, a, 0, {16'h5B00, a}, 0, "concurrent SB read");
            end
            default: rmt_expect(0, gys_reg_pkg::R_IRQ_ERR_RAW, 0, 0, 0, "concurrent IRQ read");
          endcase
        end
      end
    join
  endtask
endclass
