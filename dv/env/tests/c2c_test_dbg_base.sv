// c2c_test_dbg_base: frame of the debug-unit tests: trace set-up and arming, the drain into
// the trace-memory slave of an end, and the drain registers checked against the slave's log
// (beats written OKAY, SLVERR and DECERR counts, the address and response of the first failed
// burst, the write pointer, and the ring order of the bursts).
class c2c_test_dbg_base extends c2c_test_reg_base;
  localparam logic [47:0] RING_BASE = 48'h0000_4000_0000;

  function new(c2c_env env, string name);
    super.new(env, name);
  endfunction

  task automatic dbg_cmd(int d, int unsigned bit_idx);
    env.regs[d].check_wr(16'h1004, 32'd1 << bit_idx);
  endtask

  // Trace of end d triggered on an event code, PRE and POST entries, then armed.
  task automatic trace_arm_on_code(int d, logic [8:0] code, int unsigned pre, int unsigned post);
    env.regs[d].check_wr(16'h1600, pre);
    env.regs[d].check_wr(16'h1604, post);
    env.regs[d].check_wr(16'h160C, 32'h1000_0000 | (32'h1FF << 16) | 32'(code));
    dbg_cmd(d, gys_reg_pkg::DC_TRACE_ARM);
  endtask

  task automatic wait_trace_state(int d, logic [1:0] state, output logic [31:0] st);
    logic err;
    for (int i = 0; i < 20_000; i++) begin
      env.regs[d].rd(16'h161C, st, err);
      if (st[1:0] == state) return;
    end
    $fatal(1, "%s: end %0d trace never reached state %0d: TRACE_STATUS 0x%08h", name, d, state, st);
  endtask

  task automatic drain_setup(int d, logic [47:0] base, int unsigned size, int unsigned burst);
    env.regs[d].check_wr(16'h1700, base[31:0]);
    env.regs[d].check_wr(16'h1704, 32'(base[47:32]));
    env.regs[d].check_wr(16'h1708, size);
    env.regs[d].check_wr(16'h170C, burst);
  endtask

  // Polls DRAIN_STATUS until busy falls; returns it.
  task automatic wait_drain(int d, output logic [31:0] st);
    logic err;
    for (int i = 0; i < 50_000; i++) begin
      env.regs[d].rd(16'h1714, st, err);
      if (!st[0]) return;
    end
    $fatal(1, "%s: end %0d drain still busy: DRAIN_STATUS 0x%08h", name, d, st);
  endtask

  task automatic rd32(int d, logic [15:0] a, output logic [31:0] v);
    logic err;
    env.regs[d].rd(a, v, err);
    if (err) $fatal(1, "%s: end %0d read of 0x%04h gave PSLVERR", name, d, a);
  endtask

  // The drain registers of end d against its slave's log. The bursts go round the ring in
  // order: each starts where the last one (OKAY or not) ended, modulo the ring size.
  task automatic check_drain_regs(int d, logic [47:0] base, int unsigned size);
    c2c_axi_mem_slave s;
    logic [31:0] v, hi;
    longint unsigned off;
    s = env.axi[d];
    s.check_idle();
    rd32(d, 16'h172C, v);
    if (v != s.n_beats_okay) begin
      $fatal(1, "%s: DRAIN_BEATS %0d, the memory took %0d OKAY beats", name, v, s.n_beats_okay);
    end
    rd32(d, 16'h1724, v);
    if (v != s.n_slverr)
      $fatal(1, "%s: DRAIN_SLVERR_CNT %0d, the memory gave %0d", name, v, s.n_slverr);
    rd32(d, 16'h1728, v);
    if (v != s.n_decerr)
      $fatal(1, "%s: DRAIN_DECERR_CNT %0d, the memory gave %0d", name, v, s.n_decerr);
    // A failed burst may be retried at its own address after a resume.
    off = 0;
    foreach (s.bursts[i]) begin
      longint unsigned at;
      at = (s.bursts[i].addr - base) % size;
      if ((i > 0) && (at != off % size)) begin
        if (!((s.bursts[i-1].resp != 0) && (s.bursts[i].addr == s.bursts[i-1].addr))) begin
          $fatal(1, "%s: burst %0d at 0x%012h, the ring continues at 0x%012h", name, i,
                 s.bursts[i].addr, base + 48'(off % size));
        end
      end
      off = at + 16 * (s.bursts[i].len + 1);
    end
    rd32(d, 16'h1710, v);
    if ((s.bursts.size() != 0) && (v[23:0] != 24'((off) % size))) begin
      $fatal(1, "%s: DRAIN_WPTR 0x%06h, the next write is at offset 0x%06h", name, v[23:0],
             (off) % size);
    end
  endtask

  // The first failed burst of the log (SLVERR or DECERR) against DRAIN_ERR_*.
  task automatic check_drain_err(int d);
    logic [31:0] lo, hi, r;
    c2c_axi_burst f;
    f = null;
    foreach (env.axi[d].bursts[i]) begin
      if ((f == null) && (env.axi[d].bursts[i].resp != 0)) f = env.axi[d].bursts[i];
    end
    if (f == null) $fatal(1, "%s: no failed burst in the log", name);
    rd32(d, 16'h1718, lo);
    rd32(d, 16'h171C, hi);
    rd32(d, 16'h1720, r);
    if (({hi[15:0], lo} != f.addr) || (r != {1'b1, 29'd0, f.resp})) begin
      $fatal(1, "%s: DRAIN_ERR_ADDR 0x%04h%08h RESP 0x%08h, the first failed burst is %s", name,
             hi[15:0], lo, r, f.sprint());
    end
  endtask
endclass
