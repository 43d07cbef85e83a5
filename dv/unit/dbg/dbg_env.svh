// dbg_env: the debug-unit bench environment: model, event driver, register driver, AXI
// memory, trace checker, interrupt monitor, and the register-level procedures the tests share.
//
// Function: procedures written from the register map: program counters, snapshot and read
//           them; arm, trigger and wait for the trace; run a drain and read the ring back from
//           the memory; predict the bursts of a drain from the drain rules (burst length,
//           4 KB and ring-end splits).
// Latency:  none.
// Handshakes: none.
class dbg_env;

  virtual dbg_core_if cvif;
  virtual dbg_lane_if lvif;
  int unsigned num_vcs, num_lanes, depth, num_counters, cnt_w;
  dbg_model model;
  dbg_evt_driver evt;
  dbg_reg_driver regs;
  dbg_axi_mem mem;
  dbg_trace_check tchk;
  int unsigned irq_cnt[5];  // trace trigger, trace done, drain done, overflow, axi err

  function new(virtual dbg_core_if cvif, virtual dbg_lane_if lvif, int unsigned num_vcs,
               int unsigned num_lanes, int unsigned depth, int unsigned num_counters,
               int unsigned cnt_w);
    this.cvif         = cvif;
    this.lvif         = lvif;
    this.num_vcs      = num_vcs;
    this.num_lanes    = num_lanes;
    this.depth        = depth;
    this.num_counters = num_counters;
    this.cnt_w        = cnt_w;
    model             = new(cnt_w, num_vcs, num_lanes);
    evt               = new(cvif, lvif, model);
    regs              = new(cvif);
    mem               = new(cvif);
    tchk              = new(model);
  endfunction

  task irq_monitor();
    forever begin
      @(negedge cvif.clk);
      if (!cvif.rst_n) continue;
      if (cvif.irq.trace_trigger) irq_cnt[0]++;
      if (cvif.irq.trace_done) irq_cnt[1]++;
      if (cvif.irq.drain_done) irq_cnt[2]++;
      if (cvif.irq.cnt_ovf) irq_cnt[3]++;
      if (cvif.irq.axi_err) irq_cnt[4]++;
    end
  endtask

  task start();
    cvif.req_valid = 0;
    cvif.req = '0;
    cvif.evt = '0;
    cvif.ctx = '0;
    lvif.evt = '0;
    lvif.ctx = '0;
    lvif.rtt_valid = 0;
    lvif.rtt = 0;
    lvif.clk_stop = 0;
    fork
      regs.monitor();
      mem.run();
      irq_monitor();
    join_none
    evt.start();
  endtask

  task wait_core(int unsigned n);
    repeat (n) @(negedge cvif.clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------
  task set_sel(int unsigned c, int unsigned code, bit en);
    regs.wr(R_CNT_SEL0 + 4 * c, {15'd0, en, 7'd0, 9'(code)});
  endtask

  task clear_counters();
    regs.cmd(DC_CNT_CLEAR);
    model.clear_counts();
  endtask

  task read_cnt(int unsigned c, output longint unsigned v);
    regs.rd48(R_CNT_VAL0 + 8 * c, v);
  endtask

  // ---------------------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------------------
  task trace_setup(int unsigned pre, int unsigned post, gmask_t mask);
    regs.wr(R_TRACE_PRE, pre);
    regs.wr(R_TRACE_POST, post);
    regs.wr(R_TRACE_MASK, 32'(mask));
  endtask

  // Cycles in a row of captured events, however many per cycle, that the capture takes without
  // a drop (unit page: a capture FIFO of an eighth of the ring, at most 9 vectors, and the
  // vector in the serializer).
  function int unsigned cap_burst();
    return ((depth / 8 < 9) ? depth / 8 : 9) + 1;
  endfunction

  task trace_status(output int unsigned state, output int unsigned held, output bit wrapped);
    bit [31:0] d;
    regs.rd(R_TRACE_STATUS, d);
    state   = d[1:0];
    held    = d[27:16];
    wrapped = d[31];
  endtask

  task wait_trace_state(int unsigned want, int unsigned timeout);
    int unsigned st, held;
    bit wr;
    for (int i = 0; i < timeout; i += 8) begin
      trace_status(st, held, wr);
      if (st == want) return;
      wait_core(4);
    end
    fail($sformatf("trace state %0d not reached (state %0d)", want, st));
  endtask

  // ---------------------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------------------
  task drain_setup(longint unsigned base, int unsigned size, int unsigned blen);
    regs.wr(R_DRAIN_BASE_LO, base[31:0]);
    regs.wr(R_DRAIN_BASE_HI, {16'd0, base[47:32]});
    regs.wr(R_DRAIN_SIZE, size);
    regs.wr(R_DRAIN_CTRL, blen);
  endtask

  // The ring size a DRAIN_SIZE write gives (register map): whole 16-byte beats, bits [3:0]
  // read as zero; a size of zero acts as one beat.
  function int unsigned drain_size_of(int unsigned written);
    int unsigned s;
    s = written & 32'h00FF_FFF0;
    return (s == 0) ? 16 : s;
  endfunction

  task drain_status(output bit busy, output bit stopped, output bit done);
    bit [31:0] d;
    regs.rd(R_DRAIN_STATUS, d);
    busy    = d[0];
    stopped = d[1];
    done    = d[2];
  endtask

  // Waits until the drain is neither busy nor waiting.
  task wait_drain(int unsigned timeout);
    bit b, s, d;
    for (int i = 0; i < timeout; i += 8) begin
      drain_status(b, s, d);
      if (!b) return;
      wait_core(4);
    end
    fail("drain did not finish");
  endtask

  // The bursts a drain of n entries from ring offset off makes (drain rules).
  function void expect_bursts(longint unsigned base, int unsigned size, int unsigned blen,
                              int unsigned off, int unsigned n, ref dbg_axi_mem::aw_t q[$]);
    int unsigned bl;
    bl = (blen == 0) ? 1 : ((blen > 16) ? 16 : blen);
    q.delete();
    while (n > 0) begin
      dbg_axi_mem::aw_t a;
      int unsigned len;
      a.addr = base + off;
      len = bl;
      if (n < len) len = n;
      if ((4096 - a.addr % 4096) / 16 < len) len = (4096 - a.addr % 4096) / 16;
      if ((size - off) / 16 < len) len = (size - off) / 16;
      a.len = len - 1;
      q.push_back(a);
      off = (off + 16 * len) % size;
      n -= len;
    end
  endfunction

  function void read_ring(longint unsigned base, int unsigned size, int unsigned off,
                          int unsigned n, ref entry_t e[$]);
    e.delete();
    for (int i = 0; i < n; i++) begin
      longint unsigned a;
      a = base + (off + 16 * i) % size;
      if (!mem.mem.exists(a)) begin
        fail($sformatf("ring entry %0d at 0x%0h never written", i, a));
        e.push_back('0);
      end else begin
        e.push_back(mem.mem[a]);
      end
    end
  endfunction

  // Starts a drain, waits for it, checks the bursts and the status, returns the entries.
  task drain(longint unsigned base, int unsigned size, int unsigned blen, int unsigned n,
             ref entry_t e[$]);
    bit [31:0] w0, w1, d;
    dbg_axi_mem::aw_t exp_q[$];
    int unsigned log0;
    regs.rd(R_DRAIN_WPTR, w0);
    log0 = mem.aw_log.size();
    foreach (mem.mem[a]) mem.mem[a] = '1;  // stale contents cannot pass for entries
    regs.cmd(DC_DRAIN_START);
    wait_drain(200000);
    expect_bursts(base, size, blen, w0, n, exp_q);
    if (mem.aw_log.size() - log0 != exp_q.size()) begin
      fail($sformatf("drain: %0d bursts, expected %0d", mem.aw_log.size() - log0, exp_q.size()));
    end else begin
      foreach (exp_q[i]) begin
        if (mem.aw_log[log0+i] != exp_q[i]) begin
          fail($sformatf(
               "drain burst %0d: 0x%0h len %0d, expected 0x%0h len %0d",
               i,
               mem.aw_log[log0+i].addr,
               mem.aw_log[log0+i].len,
               exp_q[i].addr,
               exp_q[i].len
               ));
        end
      end
    end
    regs.rd(R_DRAIN_WPTR, w1);
    if (w1 != (w0 + 16 * n) % size) fail($sformatf("DRAIN_WPTR 0x%0h after %0d entries", w1, n));
    regs.rd(R_DRAIN_STATUS, d);
    if (d[2:0] != 3'b100 || d[11:8] != 0) fail($sformatf("DRAIN_STATUS 0x%0h after a drain", d));
    regs.rd_check(R_DRAIN_BEATS, n, "DRAIN_BEATS");
    read_ring(base, size, w0, n, e);
  endtask

endclass
