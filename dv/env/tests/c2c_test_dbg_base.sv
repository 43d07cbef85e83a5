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
    // The bursts continue the ring; after a failure the bursts already issued complete, and
    // a resume restarts at the first failed burst (doc/units/dbg.rst, drain).
    off = 0;
    begin
      bit pending_retry;
      longint unsigned retry_at;
      pending_retry = 0;
      foreach (s.bursts[i]) begin
        longint unsigned at;
        at = (s.bursts[i].addr - base) % size;
        if ((i > 0) && (at != off % size)) begin
          if (!(pending_retry && (at == retry_at))) begin
            s.dump();
            $fatal(1, "%s: burst %0d at 0x%012h, the ring continues at 0x%012h", name, i,
                   s.bursts[i].addr, base + 48'(off % size));
          end
          pending_retry = 0;
        end
        if ((s.bursts[i].resp != 0) && !pending_retry) begin
          pending_retry = 1;
          retry_at = at;
        end
        off = at + 16 * (s.bursts[i].len + 1);
      end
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

  // The drained entries of end d, read back from its memory in ring order from the first
  // burst: exactly `held` of them (doc/units/dbg.rst, entry format): timestamps in order, one
  // marker entry (code 0, count 0) with the trigger cause `cause_bit` in its index field,
  // every other entry a code of the event list with count 1 but for SLOTS_IN (1 to 5), the
  // lane flag set exactly for lane-domain codes, and the zero fields zero. Returns the codes.
  task automatic check_entries(int d, logic [47:0] base, int unsigned size, int unsigned held,
                               int unsigned cause_bit, output logic [8:0] codes[$],
                               output int marker_at);
    c2c_axi_mem_slave s;
    longint unsigned off;
    logic [31:0] last_ts;
    int unsigned markers;
    s = env.axi[d];
    codes.delete();
    markers   = 0;
    marker_at = -1;
    if (s.bursts.size() == 0) $fatal(1, "%s: no burst drained", name);
    off = (s.bursts[0].addr - base) % size;
    for (int i = 0; i < int'(held); i++) begin
      logic [127:0] e;
      logic [8:0] code;
      bit lane_code;
      e = s.entry(base + 48'((off + 16 * i) % size));
      if ($isunknown(e)) $fatal(1, "%s: entry %0d of %0d not written to memory", name, i, held);
      code = e[44:36];
      if ((i > 0) && !e[32] && (e[31:0] < last_ts)) begin
        $fatal(1, "%s: entry %0d timestamp %0d before the previous %0d", name, i, e[31:0], last_ts);
      end
      last_ts = e[31:0];
      if ((e[35] != 0) || (e[127:94] != 0)) $fatal(1, "%s: entry %0d zero fields: %h", name, i, e);
      if (e[33]) begin
        markers++;
        marker_at = i;
        if ((code != 0) || (e[47:45] != 0) || !e[48+cause_bit]) begin
          $fatal(1, "%s: marker entry %0d: code 0x%03h count %0d causes %b", name, i, code,
                 e[47:45], e[51:48]);
        end
        codes.push_back(9'h000);
        continue;
      end
      lane_code = ((code >= 9'h020) && (code < 9'h040)) || (code >= 9'h100);
      if (e[34] != lane_code)
        $fatal(1, "%s: entry %0d code 0x%03h lane flag %b", name, i, code, e[34]);
      if (!valid_code(code)) $fatal(1, "%s: entry %0d code 0x%03h not an event", name, i, code);
      if ((code >= 9'h048) && (code < 9'h050)) begin
        if ((e[47:45] < 1) || (e[47:45] > 5)) $fatal(1, "%s: SLOTS_IN count %0d", name, e[47:45]);
      end else if (e[47:45] != 1) begin
        $fatal(1, "%s: entry %0d code 0x%03h count %0d", name, i, code, e[47:45]);
      end
      codes.push_back(code);
    end
    if (markers != 1) $fatal(1, "%s: %0d marker entries in %0d", name, markers, held);
  endtask

  // A code of the event list that can fire in this configuration.
  function bit valid_code(logic [8:0] c);
    int unsigned vcs, phy;
    vcs = env.num_vcs;
    phy = env.num_phy;
    if ((c >= 9'h001) && (c <= 9'h003)) return 1;
    if ((c >= 9'h008) && (c <= 9'h012)) return 1;
    if ((c >= 9'h020) && (c <= 9'h03C)) return 1;
    if ((c >= 9'h040) && (c < 9'h090)) return (c[2:0] < vcs);  // RXB_ABORT group included
    if ((c >= 9'h100) && (c < 9'h1B0)) return (c[3:0] < phy);
    if ((c >= 9'h1D0) && (c < 9'h1E0)) return (c[3:0] < phy - 1);  // AM_BAD, logical lanes
    return 0;
  endfunction
endclass
