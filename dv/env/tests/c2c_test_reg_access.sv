// c2c_test_reg_access: the register map of both ends through their APB ports, checked
// against the register model: the reset value of every register; RW registers written with
// random data and read back, then with random byte strobes (PSTRB all zero included: no change,
// no error); RO registers refuse writes with PSLVERR and keep their value; W1C, WC, WO and
// W1S behaviour; the IRQ registers and the three interrupt outputs (raise by SET, mask by
// EN, clear by RAW); APPLY with APPLY_STATUS (BUSY, IGNORED, count); LAST_ACCESS after
// accesses with random PPROT; PSLVERR on a random sample of the holes of each block and on
// the first and last word of every block and of every space between blocks. Both ends run
// at once; a block reset then brings every register back to its reset value, and traffic
// checks that the link still carries it. The blocks checked are the constructor's (gys_regs'
// blocks here; the DBG and SB tests extend this one).
class c2c_test_reg_access extends c2c_test_base;
  string blocks[$];
  int unsigned holes_per_block;

  function new(c2c_env env, string name = "reg_access");
    super.new(env, name);
    if (name == "reg_access") blocks = '{"GEN", "TUNE", "TSTAB", "STATUS", "IRQ", "INJ", ""};
    holes_per_block = 12;
  endfunction

  function bit selected(c2c_reg r);
    foreach (blocks[i]) if (blocks[i] == r.block) return 1;
    return 0;
  endfunction

  task automatic check_all_reads(c2c_reg_agent ag);
    logic [31:0] d;
    foreach (ag.model.regs[a]) begin
      if (selected(ag.model.regs[a])) ag.check_rd(a, d);
    end
  endtask

  // Every RW register: random data, its complement, a write with PSTRB zero and one with
  // random strobes, each read back; then the reset value again. Of the time-slot table's 64
  // entries (one storage pattern) a random eight.
  task automatic check_rw(c2c_reg_agent ag);
    logic [31:0] d;
    int unsigned ts_left;
    ts_left = 8;
    foreach (ag.model.regs[a]) begin
      c2c_reg r;
      r = ag.model.regs[a];
      if (!selected(r) || (r.access != REG_RW)) continue;
      if (r.block == "TSTAB") begin
        if ((ts_left == 0) || (($urandom() % 8) != 0)) continue;
        ts_left--;
      end
      ag.check_wr(a, $urandom());
      ag.check_rd(a, d);
      ag.check_wr(a, ~r.mirror);
      ag.check_rd(a, d);
      ag.check_wr(a, $urandom(), 4'h0);
      ag.check_wr(a, $urandom(), 4'($urandom()));
      ag.check_rd(a, d);
      ag.check_wr(a, r.reset);
      ag.check_rd(a, d);
    end
  endtask

  // RO: PSLVERR and no change. W1C and WC: writes of ones leave the clear value. WO and W1S:
  // the write completes, the read returns zero. Commands are written as zero (no effect).
  task automatic check_other(c2c_reg_agent ag);
    logic [31:0] d;
    foreach (ag.model.regs[a]) begin
      c2c_reg r;
      r = ag.model.regs[a];
      if (!selected(r)) continue;
      case (r.access)
        REG_RO: begin
          ag.check_wr(a, $urandom(), 4'($urandom()) | 4'h1);
          ag.check_rd(a, d);
        end
        REG_W1C:
        if (!r.live) begin
          ag.check_wr(a, '1);
          ag.check_rd(a, d);
        end
        REG_WC: begin
          ag.check_wr(a, $urandom());
          ag.check_rd(a, d);
        end
        REG_WO: begin
          ag.check_wr(a, 32'h0);
          ag.check_rd(a, d);
        end
        default: ;
      endcase
    end
  endtask

  // Unmapped addresses: a random sample of the holes of each selected block, and the first
  // and last word of every block and space (those the model calls unmapped fail, the others
  // are read and checked).
  task automatic check_holes(c2c_reg_agent ag);
    logic [15:0] q[$];
    logic [31:0] d;
    logic [15:0] edges[$];
    edges = '{
        16'h0000,
        16'h00FC,
        16'h0100,
        16'h01FC,
        16'h0200,
        16'h02FC,
        16'h0300,
        16'h03FC,
        16'h0400,
        16'h04FC,
        16'h0500,
        16'h05FC,
        16'h0600,
        16'h06FC,
        16'h0700,
        16'h0FFC,
        16'h1000,
        16'h1FFC,
        16'h2000,
        16'h20FC,
        16'h2100,
        16'h7FFC
    };
    foreach (blocks[b]) begin
      ag.model.holes(blocks[b], q);
      if (q.size() == 0) continue;  // TSTAB: every word is a table entry
      for (int i = 0; i < int'(holes_per_block); i++) begin
        logic [15:0] a;
        a = q[$urandom()%q.size()];
        ag.check_rd(a, d);
        ag.check_wr(a, $urandom());
      end
    end
    foreach (edges[i]) begin
      c2c_reg r;
      string blk;
      bit mine;
      blk  = c2c_reg_model::block_of(edges[i]);
      mine = 0;
      foreach (blocks[b]) if (blocks[b] == blk) mine = 1;
      if (!mine) continue;
      r = ag.model.find(edges[i]);
      ag.check_rd(edges[i], d);
      if (r == null) ag.check_wr(edges[i], $urandom());
    end
  endtask

  // LAST_ACCESS after random accesses of every kind with random PPROT.
  task automatic check_last_access(c2c_reg_agent ag);
    logic [31:0] d;
    logic [15:0] q [$];
    ag.model.holes("GEN", q);
    for (int i = 0; i < 24; i++) begin
      case ($urandom() % 5)
        0: ag.check_rd(16'h000C, d);
        1: ag.check_wr(16'h000C, $urandom());
        2: ag.check_wr(16'h0000, $urandom());  // RO: PSLVERR
        3: ag.check_rd(q[$urandom()%q.size()], d);
        default: ag.check_wr(q[$urandom()%q.size()], $urandom());
      endcase
      ag.check_rd(16'h0018, d);
    end
  endtask

  // Each interrupt line: every cause bit set by SET, seen in RAW, masked by EN (STATUS and the
  // output), then cleared by writing RAW. Causes that fire by themselves on a quiet, up link
  // are none but link up (IRQ_LINK bit 0), which is cleared first.
  task automatic check_irq(c2c_reg_agent ag, virtual c2c_apb_if vif);
    logic [15:0] base[3];
    int unsigned width[3];
    logic [31:0] far_bits[3];
    base = '{16'h0500, 16'h0510, 16'h0520};
    width = '{18, 8, 5};
    // The far end's interrupt bits follow the far end's own raw causes, which this end's SET
    // writes may change through the sideband: they are not compared but when under test.
    far_bits = '{32'h2_0000, 32'h80, 32'h10};
    for (int l = 0; l < 3; l++) begin
      logic [31:0] raw, st, d;
      logic err;
      ag.check_wr(base[l] + 4, 0);
      ag.check_wr(base[l], '1);  // clear what the bring-up raised
      ag.rd(base[l], raw, err);
      if ((raw & ~far_bits[l]) != 0) begin
        $fatal(1, "%s: %s IRQ line %0d RAW 0x%08h after clearing", name, ag.name, l, raw);
      end
      for (int b = 0; b < int'(width[l]); b++) begin
        logic [31:0] cmp;
        cmp = ~far_bits[l] | (32'd1 << b);
        ag.check_wr(base[l] + 12, 32'd1 << b);
        ag.rd(base[l], raw, err);
        if ((raw & cmp) != (32'd1 << b)) begin
          $fatal(1, "%s: %s IRQ line %0d: SET bit %0d gives RAW 0x%08h", name, ag.name, l, b, raw);
        end
        ag.rd(base[l] + 8, st, err);
        if (st != 0) $fatal(1, "%s: %s IRQ line %0d STATUS 0x%08h with EN 0", name, ag.name, l, st);
        if (irq_out(vif, l) !== 1'b0)
          $fatal(1, "%s: %s IRQ output %0d high with EN 0", name, ag.name, l);
        ag.check_wr(base[l] + 4, 32'd1 << b);
        ag.rd(base[l] + 8, st, err);
        if (st != (32'd1 << b)) begin
          $fatal(1, "%s: %s IRQ line %0d STATUS 0x%08h, RAW & EN is bit %0d", name, ag.name, l, st,
                 b);
        end
        env.lane_cycles(8);
        if (irq_out(vif, l) !== 1'b1) begin
          $fatal(1, "%s: %s IRQ output %0d low with STATUS 0x%08h", name, ag.name, l, st);
        end
        // EN keeps the bit; clearing RAW drops STATUS and the output
        ag.check_wr(base[l], 32'd1 << b);
        ag.rd(base[l], raw, err);
        ag.rd(base[l] + 8, st, err);
        if (((raw & cmp) != 0) || (st != 0)) begin
          $fatal(1, "%s: %s IRQ line %0d bit %0d: RAW 0x%08h STATUS 0x%08h after W1C", name,
                 ag.name, l, b, raw, st);
        end
        env.lane_cycles(8);
        if (irq_out(vif, l) !== 1'b0) begin
          $fatal(1, "%s: %s IRQ output %0d high after RAW cleared", name, ag.name, l);
        end
        ag.check_wr(base[l] + 4, 0);
      end
      ag.check_rd(base[l] + 12, d);
    end
  endtask

  function logic irq_out(virtual c2c_apb_if vif, int l);
    case (l)
      0: return vif.irq_err;
      1: return vif.irq_link;
      default: return vif.irq_dbg;
    endcase
  endfunction

  // APPLY while BUSY is ignored (IGNORED set, count unchanged); BUSY must be caught at least
  // once in a few back-to-back pairs of writes.
  task automatic check_apply(c2c_reg_agent ag);
    int unsigned busy;
    int unsigned caught;
    caught = 0;
    ag.apply(busy);
    for (int i = 0; i < 4; i++) begin
      logic [31:0] st0, st;
      logic   err;
      c2c_reg as;
      as = ag.model.find(16'h0014);
      ag.rd(16'h0014, st0, err);
      ag.drv.back_to_back_pct = 100;
      ag.wr(16'h0010, 1, err);
      ag.wr(16'h0010, 1, err);
      ag.drv.back_to_back_pct = 30;
      do ag.rd(16'h0014, st, err); while (st[0]);
      if (st[15:8] == st0[15:8] + 8'd1) begin
        if (!st[1])
          $fatal(1, "%s: %s second APPLY lost without IGNORED: 0x%08h", name, ag.name, st);
        caught++;
      end else if (st[15:8] == st0[15:8] + 8'd2) begin
        if (st[1]) $fatal(1, "%s: %s both APPLYs taken but IGNORED: 0x%08h", name, ag.name, st);
      end else begin
        $fatal(1, "%s: %s APPLY_STATUS 0x%08h after two APPLYs from 0x%08h", name, ag.name, st,
               st0);
      end
      as.mirror = st;
    end
    if (caught == 0) $fatal(1, "%s: %s APPLY while BUSY never seen in 4 tries", name, ag.name);
    // The next accepted GO clears IGNORED
    ag.apply(busy);
  endtask

  task automatic one_end(int d);
    c2c_reg_agent ag;
    ag = env.regs[d];
    check_other(ag);
    check_holes(ag);
    check_last_access(ag);
    foreach (blocks[i]) if (blocks[i] == "GEN") check_apply(ag);
    check_all_reads(ag);
  endtask

  function bit has_block(string b);
    foreach (blocks[i]) if (blocks[i] == b) return 1;
    return 0;
  endfunction

  virtual task body();
    env.reset_both();
    // Reset values right after the reset, before the link comes up
    fork
      check_all_reads(env.regs[0]);
      check_all_reads(env.regs[1]);
    join
    env.wait_link_up(200_000, link_up_cycles);
    // RW registers: CONTROL.LINK_DISABLE takes the link down while set, so the other checks
    // wait until it is up again. The checks of each end compare no register that follows the
    // link; the interrupt checks, which need a quiet link (no cause raised by a late retrain,
    // such as one on a repair request over the sideband), come after them.
    fork
      check_rw(env.regs[0]);
      check_rw(env.regs[1]);
    join
    env.wait_link_up(400_000, link_up_cycles);
    fork
      one_end(0);
      one_end(1);
    join
    // One end at a time: an end's raw interrupt causes are reported to the far end.
    if (has_block("IRQ")) begin
      check_irq(env.regs[0], env.apb[0]);
      check_irq(env.regs[1], env.apb[1]);
    end
    // A block reset restores every register; the link comes up and carries traffic.
    bring_up(0);
    fork
      check_all_reads(env.regs[0]);
      check_all_reads(env.regs[1]);
    join
    env.send_random(0, 40, 1, 5, '1, 10);
    env.send_random(1, 40, 1, 5, '1, 10);
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_counts();
      $display("%s: end %0d: %0d register accesses, %0d PSLVERR, %0d wait states", name, d,
               env.regs[d].n_calls, env.regs[d].mon.n_errors, env.regs[d].mon.n_waits);
    end
  endtask
endclass
