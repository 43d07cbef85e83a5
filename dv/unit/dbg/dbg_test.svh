// dbg_test: the tests of the debug-unit bench, selected by +test=<name> (all when absent).
//
// Function: regs, counters, snapshot, overflow, hist, fec, trace_sw, trace_code, trace_cnt,
//           trace_wrap, trace_clamp, trace_drop, trace_burst, drain_split, drain_err, retrain,
//           pstrb0;
//           each is
//           written from the register map and the event table and checks against the model
//           (test page: doc/tests/dbg.rst).
// Latency:  none.
// Handshakes: none.
class dbg_test;

  localparam gmask_t ALL_GROUPS = '1;

  dbg_env env;
  dbg_reg_driver regs;
  dbg_evt_driver evt;
  dbg_model model;

  function new(dbg_env env);
    this.env   = env;
    this.regs  = env.regs;
    this.evt   = env.evt;
    this.model = env.model;
  endfunction

  function int unsigned rand_code();
    codes_t v;
    int unsigned c;
    v = valid_codes(env.num_vcs, env.num_lanes);
    do c = $urandom_range(NCODES - 1); while (!v[c]);
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  task t_regs();
    bit [31:0] d;
    int unsigned half;
    half = env.depth / 2;
    regs.rd_check(R_DBG_CTRL, 1, "DBG_CTRL reset");
    regs.rd_check(R_HIST_CFG, 32'h0002_0000, "HIST_CFG reset");
    regs.rd_check(R_HIST_MIN, 16'hFFFF, "HIST_MIN reset");
    regs.rd_check(R_HIST_COUNT, 0, "HIST_COUNT reset");
    for (int i = 0; i < 15; i++) regs.rd_check(R_HIST_THRESH0 + 4 * i, 16 * (i + 1), "HIST_THRESH");
    regs.rd_check(R_TRACE_PRE, half, "TRACE_PRE reset");
    regs.rd_check(R_TRACE_POST, half, "TRACE_POST reset");
    regs.rd_check(R_TRACE_MASK, 32'h7FF, "TRACE_MASK reset");
    regs.wr(R_TRACE_MASK, 32'hFFFF_FFFF);
    regs.rd_check(R_TRACE_MASK, 32'h7FF, "TRACE_MASK fields: one bit per trace group");
    regs.wr(R_TRACE_MASK, 32'h0000_0400);
    regs.rd_check(R_TRACE_MASK, 32'h400, "TRACE_MASK bit 10 (FEC) alone");
    regs.wr(R_TRACE_MASK, 32'h7FF);
    regs.rd_check(R_TRACE_STATUS, 0, "TRACE_STATUS reset");
    regs.rd_check(R_DRAIN_SIZE, 32'h1000, "DRAIN_SIZE reset");
    regs.rd_check(R_DRAIN_CTRL, 16, "DRAIN_CTRL reset");
    regs.rd_check(R_DRAIN_STATUS, 0, "DRAIN_STATUS reset");
    regs.rd_check(R_CNT_SEL0, 0, "CNT_SEL reset");
    regs.rd_check(R_CNT_VAL0, 0, "CNT_VAL reset");
    // RW with byte enables, fields only
    regs.wr(R_TRACE_TRIG, 32'hFFFF_FFFF);
    regs.rd_check(R_TRACE_TRIG, 32'h31FF_01FF, "TRACE_TRIG fields");
    regs.wr(R_TRACE_TRIG, 32'h0000_0000, 0, 4'b0001);
    regs.rd_check(R_TRACE_TRIG, 32'h31FF_0100, "TRACE_TRIG byte enables");
    regs.wr(R_TRACE_TRIG, 0);
    regs.wr(R_DRAIN_BASE_LO, 32'hFFFF_FFFF);
    regs.rd_check(R_DRAIN_BASE_LO, 32'hFFFF_FFF0, "DRAIN_BASE_LO alignment");
    // DRAIN_SIZE holds whole beats: [3:0] read as zero, above [23] nothing.
    regs.wr(R_DRAIN_SIZE, 32'hFFFF_FFFF);
    regs.rd_check(R_DRAIN_SIZE, 32'h00FF_FFF0, "DRAIN_SIZE rounded to whole beats");
    regs.wr(R_DRAIN_SIZE, 32'h0000_0109);
    regs.rd_check(R_DRAIN_SIZE, 32'h0000_0100, "DRAIN_SIZE 0x109 rounded");
    regs.wr(R_DRAIN_SIZE, 32'h0000_000F);
    regs.rd_check(R_DRAIN_SIZE, 32'h0000_0000, "DRAIN_SIZE below one beat");
    regs.wr(R_DRAIN_SIZE, 32'h1000);
    regs.wr(R_CNT_SEL0 + 4 * (env.num_counters - 1), 32'hFFFF_FFFF);
    regs.rd_check(R_CNT_SEL0 + 4 * (env.num_counters - 1), 32'h0001_01FF, "CNT_SEL fields");
    regs.wr(R_CNT_SEL0 + 4 * (env.num_counters - 1), 0);
    // RO writes and unmapped offsets answer err; WO reads return 0
    regs.wr(R_HIST_COUNT, 1, 1);
    regs.wr(R_TRACE_STATUS, 1, 1);
    regs.wr(R_CNT_VAL0, 1, 1);
    regs.wr(R_DRAIN_WPTR, 1, 1);
    regs.rd(R_DBG_CMD, d);
    if (d != 0) fail("DBG_CMD reads nonzero");
    regs.rd(16'h1010, d, 1);
    regs.rd(16'h1500, d, 1);
    regs.rd(16'h14BC, d, 1);
    regs.rd(16'h1FFC, d, 1);
    regs.wr(16'h1FFC, 0, 1);
    if (env.num_counters < 64) begin
      regs.rd(R_CNT_SEL0 + 4 * env.num_counters, d, 1);
      regs.rd(R_CNT_VAL0 + 8 * env.num_counters, d, 1);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Counters: every event class, exact values; per-counter, global enable and freeze.
  task check_counters(int unsigned sel[], bit en[], bit all_zero, string what);
    regs.cmd(DC_CNT_SNAPSHOT);
    for (int c = 0; c < env.num_counters; c++) begin
      longint unsigned v, x;
      env.read_cnt(c, v);
      x = (en[c] && !all_zero) ? model.cnt_expect(sel[c]) : 0;
      if (v != x)
        fail($sformatf("%s: counter %0d code 0x%03x = %0d, expected %0d", what, c, sel[c], v, x));
    end
  endtask

  task t_counters();
    int unsigned sel[], classes[8];
    bit en[];
    sel = new[env.num_counters];
    en = new[env.num_counters];
    classes = '{
        'h001,
        'h00A,
        vc_code(0, env.num_vcs - 1),
        vc_code(1, 0),
        'h02E,
        lane_code(0, env.num_lanes),
        lane_code(9, env.num_lanes - 1),
        vc_code(8, 0)
    };
    for (int round = 0; round < 5; round++) begin
      for (int c = 0; c < env.num_counters; c++) begin
        sel[c] = (c < 8 && round == 0) ? classes[c] : rand_code();
        en[c]  = (round == 0) || ($urandom_range(9) != 0);
        env.set_sel(c, sel[c], en[c]);
      end
      regs.wr(R_DBG_CTRL, 1);
      env.clear_counters();
      evt.set_codes('1);
      evt.dense   = 1;
      evt.density = (round == 1) ? 0 : $urandom_range(3);
      evt.core_on = 1;
      evt.lane_on = 1;
      env.wait_core(1500);
      evt.quiesce();
      check_counters(sel, en, 0, $sformatf("counters round %0d density %0d", round, evt.density));
    end
    // Global enable off and freeze: nothing counted.
    for (int m = 1; m <= 2; m++) begin
      regs.wr(R_DBG_CTRL, (m == 1) ? 0 : 3);
      env.clear_counters();
      evt.core_on = 1;
      evt.lane_on = 1;
      env.wait_core(500);
      evt.quiesce();
      check_counters(sel, en, 1, (m == 1) ? "global enable off" : "freeze");
    end
    regs.wr(R_DBG_CTRL, 1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Snapshot: counters on the same code agree in every snapshot taken while counting.
  task t_snapshot();
    int unsigned sel[];
    bit en[];
    longint unsigned prev[], v[];
    int unsigned half;
    sel = new[env.num_counters];
    en = new[env.num_counters];
    prev = new[env.num_counters];
    v = new[env.num_counters];
    half = env.num_counters / 2;
    for (int c = 0; c < half; c++) begin
      sel[c] = rand_code();
      sel[c+half] = sel[c];
    end
    if (env.num_counters % 2 == 1) sel[env.num_counters-1] = rand_code();
    foreach (sel[c]) begin
      en[c] = 1;
      env.set_sel(c, sel[c], 1);
      prev[c] = 0;
    end
    env.clear_counters();
    evt.set_codes('1);
    evt.dense   = 1;
    evt.density = 1;
    evt.core_on = 1;
    evt.lane_on = 1;
    for (int s = 0; s < 6; s++) begin
      env.wait_core($urandom_range(400, 50));
      regs.cmd(DC_CNT_SNAPSHOT);
      for (int c = 0; c < env.num_counters; c++) begin
        longint unsigned x;
        env.read_cnt(c, x);
        v[c] = x;
      end
      for (int c = 0; c < half; c++) begin
        if (v[c] != v[c+half])
          fail($sformatf(
               "snapshot %0d: counters %0d and %0d on 0x%03x: %0d, %0d",
               s,
               c,
               c + half,
               sel[c],
               v[c],
               v[c+half]
               ));
      end
      foreach (v[c]) begin
        longint unsigned again;
        if (v[c] < prev[c]) fail($sformatf("snapshot %0d: counter %0d went back", s, c));
        prev[c] = v[c];
        env.read_cnt(c, again);
        if (again != v[c]) fail($sformatf("snapshot %0d: counter %0d changed between reads", s, c));
      end
    end
    evt.quiesce();
    check_counters(sel, en, 0, "final snapshot");
  endtask

  // ---------------------------------------------------------------------------------------
  // Overflow: SLOTS_IN of VC 0 at full rate wraps a short counter; sticky W1C and interrupt.
  task t_overflow();
    int unsigned sel[];
    bit en[];
    bit [31:0] d;
    codes_t s;
    longint unsigned need;
    int unsigned ovf0;
    sel = new[env.num_counters];
    en  = new[env.num_counters];
    foreach (sel[c]) begin
      sel[c] = (c == 0) ? vc_code(1, 0) : vc_code(0, 0);
      en[c]  = 1;
      env.set_sel(c, sel[c], 1);
    end
    env.clear_counters();
    regs.wr(R_CNT_OVF0, '1);
    regs.wr(R_CNT_OVF1, '1);
    ovf0 = env.irq_cnt[3];
    s = '0;
    s[vc_code(0, 0)] = 1;
    evt.set_codes(s);
    evt.dense = 1;
    evt.density = 0;
    evt.core_on = 1;
    need = (env.cnt_w < 20) ? (longint'(1) << env.cnt_w) / 3 + 2000 : 3000;
    env.wait_core(int'(need));
    evt.quiesce();
    check_counters(sel, en, 0, "overflow values");
    regs.rd(R_CNT_OVF0, d);
    if (model.tot[vc_code(1, 0)] >= (longint'(1) << env.cnt_w)) begin
      if (d[0] != 1) fail("CNT_OVF0 bit 0 not set after a wrap");
      if (env.irq_cnt[3] == ovf0) fail("no counter-overflow interrupt cause");
      if (d[31:1] != 0) fail($sformatf("CNT_OVF0 0x%08x: counters without a wrap flagged", d));
      regs.wr(R_CNT_OVF0, 32'h2);
      regs.rd_check(R_CNT_OVF0, 1, "CNT_OVF0 after W1C of another bit");
      regs.wr(R_CNT_OVF0, 32'h1);
      regs.rd_check(R_CNT_OVF0, 0, "CNT_OVF0 after W1C");
    end else begin
      if (d != 0) fail("CNT_OVF0 set without a wrap");
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Histogram in both modes.
  task check_hist(int unsigned base, int unsigned log2w, bit thr_mode, int unsigned th[15],
                  string what);
    longint unsigned hb[16], sum;
    int unsigned mn, mx, last;
    bit [31:0] d, dh;
    foreach (hb[i]) hb[i] = 0;
    sum  = 0;
    mn   = 16'hFFFF;
    mx   = 0;
    last = 0;
    foreach (model.samples[i]) begin
      int unsigned r;
      r = model.samples[i];
      hb[model.bin_of(r, base, log2w, thr_mode, th)]++;
      sum += r;
      if (r < mn) mn = r;
      if (r > mx) mx = r;
      last = r;
    end
    for (int i = 0; i < 16; i++)
      regs.rd_check(R_HIST_BIN0 + 4 * i, hb[i], $sformatf("%s bin %0d", what, i));
    regs.rd_check(R_HIST_COUNT, model.samples.size(), {what, " count"});
    regs.rd_check(R_HIST_MIN, mn, {what, " min"});
    regs.rd_check(R_HIST_MAX, mx, {what, " max"});
    regs.rd_check(R_HIST_LAST, last, {what, " last"});
    regs.rd(R_HIST_SUM_LO, d);
    regs.rd(R_HIST_SUM_HI, dh);
    if ({dh[15:0], d} != sum) fail($sformatf("%s sum %0d, expected %0d", what, {dh[15:0], d}, sum));
  endtask

  task t_hist();
    int unsigned th[15];
    int unsigned base, log2w;
    for (int m = 0; m < 4; m++) begin
      bit thr_mode;
      thr_mode = m[0];
      base = $urandom_range(300);
      log2w = (m == 2) ? 15 : $urandom_range(6);
      th[0] = $urandom_range(40, 1);
      for (int i = 1; i < 15; i++) th[i] = th[i-1] + $urandom_range(40, 1);
      for (int i = 0; i < 15; i++) regs.wr(R_HIST_THRESH0 + 4 * i, th[i]);
      regs.wr(R_HIST_CFG, {7'd0, thr_mode, 4'd0, 4'(log2w), 16'(base)});
      regs.cmd(DC_HIST_CLEAR);
      model.samples.delete();
      check_hist(base, log2w, thr_mode, th, "hist after clear");
      evt.set_codes('0);
      evt.rtt_pct = (m == 3) ? 100 : 40;
      evt.rtt_lo  = 0;
      evt.rtt_hi  = thr_mode ? th[14] + 20 : ((m == 2) ? 65535 : base + (18 << log2w));
      evt.lane_on = 1;
      env.wait_core(2500);
      evt.quiesce();
      check_hist(base, log2w, thr_mode, th, $sformatf("hist mode %0d", m));
    end
    evt.rtt_pct = 0;
  endtask

  // ---------------------------------------------------------------------------------------
  // FEC events (event table; FEC page, events and counters): the four singletons, the
  // histogram bins and the corrected symbols per physical lane, a count of 0 to 8 added in
  // one lane cycle; then the trace: TRG_FEC alone captures the singletons and nothing of the
  // FEC groups, every other group without TRG_FEC captures no FEC event.
  task t_fec();
    int unsigned sel[], pool[$];
    bit en[];
    entry_t e[$];
    codes_t set;
    int unsigned pre, post, n_fec;
    gmask_t mask;
    sel  = new[env.num_counters];
    en   = new[env.num_counters];
    // The weighted lane codes first (the heaviest ones: all symbols on one lane), then the
    // rest of the FEC codes, then random codes.
    pool = '{lane_code(12, 0), lane_code(12, env.num_lanes), 'h039, lane_code(11, 7)};
    for (int l = 1; l < env.num_lanes; l++) pool.push_back(lane_code(12, l));
    pool.push_back('h03A);
    pool.push_back('h03B);
    pool.push_back('h03C);
    for (int k = 0; k < 7; k++) pool.push_back(lane_code(11, k));
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < env.num_counters; c++) begin
        sel[c] = (c < pool.size()) ? pool[(c+round)%pool.size()] : rand_code();
        en[c]  = 1;
        env.set_sel(c, sel[c], 1);
      end
      regs.wr(R_DBG_CTRL, 1);
      env.clear_counters();
      set = '0;
      for (int c = 'h039; c <= 'h03C; c++) set[c] = 1;
      if (round == 2) set = '1;
      evt.set_codes(set);
      evt.dense = 1;
      evt.density = (round == 0) ? 0 : 1;  // round 0: a corrected flit every lane cycle
      evt.sym_one_pct = (round == 0) ? 60 : 30;
      evt.sym_k_min = (round == 0) ? 6 : 1;  // round 0: up to 8 symbols on one lane
      evt.core_on = 1;
      evt.lane_on = 1;
      env.wait_core(1500);
      evt.quiesce();
      if (model.tot['h039] == 0 || model.tot[lane_code(12, 0)] == 0)
        fail($sformatf("fec round %0d: no corrected flit or no symbol on lane 0 driven", round));
      if (round == 0 && model.tot[lane_code(11, 7)] == 0)
        fail("fec: no corrected flit of 8 symbols driven");
      check_counters(sel, en, 0, $sformatf("fec counters round %0d", round));
    end
    evt.sym_one_pct = 30;
    evt.sym_k_min   = 1;
    // Trace: TRG_FEC alone, FEC singletons with other lane events around them.
    for (int m = 0; m < 2; m++) begin
      pre = $urandom_range(32, 1);
      post = $urandom_range(32, 1);
      mask = '0;
      mask[10] = 1;
      if (m == 1) mask = ALL_GROUPS & ~gmask_t'(1 << 10);
      env.trace_setup(pre, post, mask);
      set = '0;
      for (int c = 'h035; c <= 'h03C; c++) set[c] = 1;
      for (int l = 0; l <= env.num_lanes; l++) set[lane_code(0, l)] = 1;
      traffic_sparse(set, 30);
      regs.cmd(DC_TRACE_ARM);
      env.wait_core(60 * pre + 100);
      regs.cmd(DC_TRACE_TRIGGER);
      trace_run_and_drain(pre, post, mask, e);
      n_fec = 0;
      foreach (e[i]) if (!e_marker(e[i]) && group_of(e_code(e[i])) == 10) n_fec++;
      if (m == 0 && n_fec != pre + post)
        fail($sformatf("fec trace, TRG_FEC alone: %0d FEC entries of %0d", n_fec, pre + post));
      if (m == 1 && n_fec != 0)
        fail($sformatf("fec trace without TRG_FEC: %0d FEC entries", n_fec));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Trace helpers
  task trace_run_and_drain(int unsigned pre, int unsigned post, gmask_t mask, output entry_t e[$]);
    int unsigned st, held;
    bit wr;
    bit [31:0] d;
    longint unsigned base;
    env.wait_trace_state(3, 400000);
    evt.quiesce();
    env.trace_status(st, held, wr);
    if (held != pre + 1 + post)
      fail($sformatf("trace held %0d, expected %0d", held, pre + 1 + post));
    regs.rd_check(R_TRACE_DROPPED, 0, "TRACE_DROPPED");
    base = 64'h1_0000_0000 + 4096 * $urandom_range(16);
    env.drain_setup(base, 65536, 16);
    env.drain(base, 65536, 16, held, e);
    if (env.tchk.check(e, mask, 1, "trace") != 0) return;
    if (!e_marker(e[pre])) fail($sformatf("trace: entry %0d is not the trigger marker", pre));
    foreach (e[i]) if (i != pre && e_marker(e[i])) fail($sformatf("trace: extra marker at %0d", i));
  endtask

  task traffic_sparse(codes_t set, int unsigned pct);
    evt.set_codes(set);
    evt.dense = 0;
    evt.sparse_pct = pct;
    evt.core_on = 1;
    evt.lane_on = 1;
  endtask

  task t_trace_sw();
    entry_t e[$];
    int unsigned pre, post, t0, d0;
    bit [31:0] ti, si;
    pre  = $urandom_range(env.depth / 2, 1);
    post = $urandom_range(env.depth / 2 - 1, 1);
    env.trace_setup(pre, post, ALL_GROUPS);
    t0 = env.irq_cnt[0];
    d0 = env.irq_cnt[1];
    traffic_sparse('1, 6);
    regs.cmd(DC_TRACE_ARM);
    env.wait_trace_state(1, 100);
    env.wait_core(30 * pre + 100);
    regs.cmd(DC_TRACE_TRIGGER);
    trace_run_and_drain(pre, post, ALL_GROUPS, e);
    if (e.size() > pre && e_index(e[pre]) != 1) fail("trace_sw: marker cause is not software");
    regs.rd(R_TRACE_TRIG_IDX, ti);
    regs.rd(R_TRACE_START_IDX, si);
    if (ti != (si + pre) % env.depth) fail($sformatf("TRACE_TRIG_IDX %0d, START_IDX %0d", ti, si));
    if (env.irq_cnt[0] != t0 + 1 || env.irq_cnt[1] != d0 + 1) fail("trace trigger/done causes");
  endtask

  task t_trace_code();
    entry_t e[$];
    int unsigned pre, post, tc;
    codes_t set;
    gmask_t mask;
    pre = $urandom_range(env.depth / 4, 1);
    post = $urandom_range(env.depth / 4, 1);
    // Trigger on any lane of the HDR_ERR group: code 0x100, code mask 0x1F0.
    tc = lane_code(0, 0);
    mask = ALL_GROUPS;
    mask[$urandom_range(6)] = 0;
    env.trace_setup(pre, post, mask);
    regs.wr(R_TRACE_TRIG, {3'd0, 1'b1, 3'd0, 9'h1F0, 7'd0, 9'(tc)});
    set = '1;
    for (int l = 0; l < 16; l++) set[lane_code(0, l)] = 0;
    traffic_sparse(set, 6);
    regs.cmd(DC_TRACE_ARM);
    env.wait_core(30 * pre + 100);
    evt.set_codes('1);
    trace_run_and_drain(pre, post, mask, e);
    regs.wr(R_TRACE_TRIG, 0);
    if (e.size() <= pre) return;
    if (e_index(e[pre]) != 2) fail("trace_code: marker cause is not the code");
    begin
      bit found;
      found = 0;
      for (int i = pre + 1; i < e.size() && e_ts(e[i]) == e_ts(e[pre]); i++)
      if ((e_code(e[i]) & 'h1F0) == tc) found = 1;
      if (!found) fail("trace_code: the trigger event is not in the marker's cycle");
      for (int i = 0; i < pre; i++)
      if ((e_code(e[i]) & 'h1F0) == tc) fail("trace_code: a matching event before the trigger");
    end
  endtask

  task t_trace_cnt();
    entry_t e[$];
    int unsigned pre, post, code, thr;
    longint unsigned c_clear;
    pre  = $urandom_range(env.depth / 4, 1);
    post = $urandom_range(env.depth / 4, 1);
    code = 'h002;  // PACK_TIMEOUT, core domain
    env.set_sel(0, code, 1);
    env.clear_counters();
    c_clear = evt.ccyc;
    thr = $urandom_range(60, 20);
    env.trace_setup(pre, post, ALL_GROUPS);
    regs.wr(R_TRACE_TRIG_CNT, 0);
    regs.wr(R_TRACE_TRIG_THR_LO, thr);
    regs.wr(R_TRACE_TRIG_THR_HI, 0);
    regs.wr(R_TRACE_TRIG, {2'd0, 1'b1, 29'd0});
    traffic_sparse('1, 6);
    regs.cmd(DC_TRACE_ARM);
    trace_run_and_drain(pre, post, ALL_GROUPS, e);
    regs.wr(R_TRACE_TRIG, 0);
    if (e.size() <= pre || !env.tchk.ts_found) return;
    if (e_index(e[pre]) != 4) fail("trace_cnt: marker cause is not the counter");
    begin
      // Count of the code since the clear up to a core cycle, from the model's records.
      longint unsigned mcyc, n_at, n_early;
      mcyc = longint'(e_ts(e[pre])) - env.tchk.ts_off;
      n_at = 0;
      n_early = 0;
      foreach (model.core_q[j]) begin
        if (model.core_q[j].cyc <= c_clear || !model.core_q[j].bits[code]) continue;
        if (model.core_q[j].cyc <= mcyc) n_at++;
        if (model.core_q[j].cyc + 16 <= mcyc) n_early++;
      end
      if (n_at < thr) fail($sformatf("trace_cnt: trigger at count %0d, threshold %0d", n_at, thr));
      if (n_early >= thr) fail("trace_cnt: trigger more than 16 cycles after the threshold");
    end
  endtask

  task t_trace_wrap();
    entry_t e[$];
    int unsigned st, held;
    bit wr;
    env.trace_setup(env.depth - 1, 0, ALL_GROUPS);
    traffic_sparse('1, 6);
    regs.cmd(DC_TRACE_ARM);
    env.wait_core(40 * env.depth);
    env.trace_status(st, held, wr);
    if (!wr) fail("trace_wrap: ring wrapped bit not set");
    if (held != env.depth - 1) fail($sformatf("trace_wrap: held %0d while armed", held));
    regs.cmd(DC_TRACE_TRIGGER);
    trace_run_and_drain(env.depth - 1, 0, ALL_GROUPS, e);
  endtask

  // PRE and POST beyond the ring: the effective values of the debug unit's page.
  task t_trace_clamp();
    entry_t e[$];
    for (int k = 0; k < 2; k++) begin
      env.trace_setup((k == 0) ? 16'hFFFF : 0, (k == 0) ? 5 : 16'hFFFF, ALL_GROUPS);
      traffic_sparse('1, 6);
      regs.cmd(DC_TRACE_ARM);
      env.wait_core(30 * env.depth + 100);
      regs.cmd(DC_TRACE_TRIGGER);
      if (k == 0) trace_run_and_drain(env.depth - 1, 0, ALL_GROUPS, e);
      else trace_run_and_drain(0, env.depth - 1, ALL_GROUPS, e);
    end
  endtask

  // k core codes at random (no MSG_IN: it brings SLOTS_IN along).
  function codes_t pick_core_codes(int unsigned k);
    codes_t v, set;
    int unsigned q[$];
    v   = valid_codes(env.num_vcs, env.num_lanes);
    set = '0;
    for (int c = 1; c < NCODES; c++) begin
      if (v[c] && !is_lane(c) && !is_slots(c) && !(c >= 'h040 && c < 'h048)) q.push_back(c);
    end
    q.shuffle();
    for (int i = 0; i < k && i < q.size(); i++) set[q[i]] = 1;
    return set;
  endfunction

  // nb cycles in a row with the k codes of set each, from an idle capture; returns the events
  // offered, the entries held (the marker not counted) and TRACE_DROPPED after the trigger.
  task exact_burst(codes_t set, int unsigned nb, output longint unsigned offered,
                   output int unsigned held, output bit [31:0] dropped);
    int unsigned st, h;
    bit wr;
    longint unsigned n0;
    env.trace_setup(env.depth - 1, 0, ALL_GROUPS);
    evt.quiesce();
    evt.set_codes(set);
    regs.cmd(DC_TRACE_ARM);
    env.wait_core(20);
    n0 = evt.n_core_events + evt.n_lane_events;
    evt.core_burst = nb;
    env.wait_core(nb + 4);
    evt.quiesce();
    offered = evt.n_core_events + evt.n_lane_events - n0;
    regs.cmd(DC_TRACE_TRIGGER);
    env.wait_trace_state(3, 20000);
    env.trace_status(st, h, wr);
    held = h - 1;
    regs.rd(R_TRACE_DROPPED, dropped);
  endtask

  // FIFO overflow: every offered event is either held or counted as dropped. A dense random
  // burst of both domains (SOCKET), and an exact one of two core events per cycle for three
  // times the guaranteed burst (both configurations): the first cap_burst() cycles are kept
  // whole, and some vectors after them are dropped.
  task t_trace_drop();
    entry_t e[$];
    int unsigned st, held;
    bit wr;
    bit [31:0] dropped;
    longint unsigned n0, n1, offered;
    longint unsigned base;
    if (env.depth > 256) begin
      env.trace_setup(env.depth - 1, 0, ALL_GROUPS);
      evt.quiesce();
      regs.cmd(DC_TRACE_ARM);
      env.wait_core(20);
      n0 = evt.n_core_events + evt.n_lane_events;
      evt.set_codes('1);
      evt.dense   = 1;
      evt.density = 1;
      evt.core_on = 1;
      evt.lane_on = 1;
      env.wait_core(20);
      evt.quiesce();
      n1 = evt.n_core_events + evt.n_lane_events;
      regs.cmd(DC_TRACE_TRIGGER);
      // The FIFO's vectors (up to about 1,700 entries) are written first, one per cycle.
      env.wait_trace_state(3, 20000);
      env.trace_status(st, held, wr);
      regs.rd(R_TRACE_DROPPED, dropped);
      $display("trace_drop: %0d offered, %0d held, %0d dropped", n1 - n0, held - 1, dropped);
      if (dropped == 0) fail("trace_drop: no entry dropped by the burst");
      if (held >= env.depth) fail("trace_drop: ring full, the count check cannot hold");
      if (longint'(held - 1) + dropped != n1 - n0)
        fail($sformatf(
             "trace_drop: %0d held + %0d dropped != %0d offered", held - 1, dropped, n1 - n0));
      base = 64'h2000;
      env.drain_setup(base, 65536, 16);
      env.drain(base, 65536, 16, held, e);
      void'(env.tchk.check(e, ALL_GROUPS, 0, "trace_drop"));
    end
    exact_burst(pick_core_codes(2), 3 * env.cap_burst(), offered, held, dropped);
    $display("trace_drop: exact burst of %0d cycles: %0d offered, %0d held, %0d dropped",
             3 * env.cap_burst(), offered, held, dropped);
    if (offered != 2 * 3 * env.cap_burst()) fail("trace_drop: exact burst not as driven");
    if (dropped == 0) fail("trace_drop: no entry dropped by the exact burst");
    if (held + 1 >= env.depth) fail("trace_drop: ring full, the count check cannot hold");
    if (held + dropped != offered)
      fail($sformatf("trace_drop: %0d held + %0d dropped != %0d offered", held, dropped, offered));
    if (held < 2 * env.cap_burst())
      fail($sformatf(
           "trace_drop: %0d held, the first %0d cycles give %0d",
           held,
           env.cap_burst(),
           2 * env.cap_burst()
           ));
    base = 64'h2000;
    env.drain_setup(base, 65536, 16);
    env.drain(base, 65536, 16, held + 1, e);
    void'(env.tchk.check(e, ALL_GROUPS, 0, "trace_drop exact"));
    regs.cmd(DC_TRACE_ARM);
    regs.rd_check(R_TRACE_DROPPED, 0, "TRACE_DROPPED after the arm");
    regs.cmd(DC_TRACE_STOP);
  endtask

  // Capture burst (unit page): cap_burst() cycles in a row of many core events each, from an
  // idle capture: nothing dropped, every event held, the entries exactly the model's events.
  task t_trace_burst();
    entry_t e[$];
    int unsigned held, k;
    bit [31:0] dropped;
    longint unsigned offered;
    longint unsigned base;
    k = (env.depth - 2) / env.cap_burst();
    if (k > 48) k = 48;
    exact_burst(pick_core_codes(k), env.cap_burst(), offered, held, dropped);
    $display("MEASURED dbg trace_burst_cycles %0d events_per_cycle %0d dropped %0d",
             env.cap_burst(), k, dropped);
    if (offered != longint'(k) * env.cap_burst()) fail("trace_burst: burst not as driven");
    if (dropped != 0) fail($sformatf("trace_burst: %0d events dropped", dropped));
    if (held != offered) fail($sformatf("trace_burst: %0d held of %0d offered", held, offered));
    base = 64'h6000;
    env.drain_setup(base, 65536, 16);
    env.drain(base, 65536, 16, held + 1, e);
    void'(env.tchk.check(e, ALL_GROUPS, 1, "trace_burst"));
    regs.cmd(DC_TRACE_STOP);
  endtask

  // ---------------------------------------------------------------------------------------
  // Drain: 4 KB split, ring wrap, burst lengths, back-pressure; throughput figures at 16-beat and
  // one-beat bursts; ring sizes that are not a multiple of 16.
  task make_trace(int unsigned n, output int unsigned held);
    int unsigned st;
    bit wr;
    env.trace_setup(n - 1, 0, ALL_GROUPS);
    traffic_sparse('1, 6);
    regs.cmd(DC_TRACE_ARM);
    env.wait_core(30 * n + 200);
    regs.cmd(DC_TRACE_TRIGGER);
    env.wait_trace_state(3, 2000);
    evt.quiesce();
    env.trace_status(st, held, wr);
    regs.rd_check(R_TRACE_DROPPED, 0, "TRACE_DROPPED");
  endtask

  task t_drain_split();
    entry_t e0[$], e[$];
    int unsigned held, rate1;
    bit [31:0] blen_rd;
    longint unsigned base;
    make_trace(env.depth, held);
    base = 64'h4000_0000;
    env.mem.ready_pct = 100;
    env.mem.b_delay_max = 0;
    env.mem.beats = 0;
    env.drain_setup(base, 65536, 16);
    env.drain(base, 65536, 16, held, e0);
    void'(env.tchk.check(e0, ALL_GROUPS, 1, "drain reference"));
    $display("MEASURED dbg drain_beats_per_cycle_x100 %0d (target 100)",
             100 * env.mem.beats / (env.mem.last_beat_cyc - env.mem.first_beat_cyc + 1));
    // One-beat bursts (DRAIN_CTRL = 1), no back-pressure: one AW and one beat per cycle.
    env.mem.beats = 0;
    env.drain_setup(base, 65536, 1);
    env.drain(base, 65536, 1, held, e);
    foreach (e[i]) if (e[i] != e0[i]) fail($sformatf("one-beat drain: entry %0d differs", i));
    rate1 = 100 * env.mem.beats / (env.mem.last_beat_cyc - env.mem.first_beat_cyc + 1);
    $display("MEASURED dbg drain_beats_per_cycle_blen1_x100 %0d (target >= 95)", rate1);
    if (rate1 < 95) fail($sformatf("one-beat drain: %0d beats per 100 cycles", rate1));
    // DRAIN_SIZE not a multiple of 16: the ring is the size rounded down to whole beats (not
    // a power of two here, so the ring end is not a 4 KB boundary), and a size below one beat
    // acts as one beat.
    for (int r = 0; r < 2; r++) begin
      int unsigned raw, size;
      raw = (r == 0) ? 32'h0000_01F8 : 32'h0000_0007;
      size = env.drain_size_of(raw);
      base = 64'h5000_0000 - 16 * $urandom_range(20);
      env.mem.ready_pct = $urandom_range(100, 50);
      env.mem.b_delay_max = $urandom_range(10);
      env.drain_setup(base, raw, 1 + $urandom_range(15));
      regs.rd_check(R_DRAIN_SIZE, raw & 32'h00FF_FFF0, "DRAIN_SIZE read back");
      regs.rd(R_DRAIN_CTRL, blen_rd);
      for (int k = 0; k < 2; k++) env.drain(base, size, blen_rd, held, e);
    end
    env.mem.ready_pct = 100;
    env.mem.b_delay_max = 0;
    env.mem.beats = 0;
    for (int r = 0; r < 8; r++) begin
      int unsigned size, blen;
      size = 256 << $urandom_range(6);
      blen = (r == 0) ? 0 : ((r == 1) ? 31 : $urandom_range(16, 1));
      base = 64'h8000_0000_0000 - 4096 * $urandom_range(8) - 16 * $urandom_range(40);
      base = base - base % size + ((r % 2) ? 16 * $urandom_range(size / 16 - 1) : 0);
      env.mem.ready_pct = $urandom_range(100, 30);
      env.mem.b_delay_max = $urandom_range(30);
      env.drain_setup(base, size, blen);
      // Several drains into one ring: the offset carries on and wraps at the ring end.
      for (int k = 0; k < 2; k++) begin
        env.drain(base, size, blen, held, e);
        if (16 * held <= size) begin
          foreach (e[i]) if (e[i] != e0[i]) fail($sformatf("drain %0d: entry %0d differs", r, i));
        end
      end
    end
    if (env.mem.max_outstanding < 2) fail("drain: never two writes outstanding");
    $display("drain: at most %0d writes outstanding", env.mem.max_outstanding);
  endtask

  // SLVERR and DECERR: logged address and response, counts, stop, resume and abort.
  task t_drain_err();
    entry_t e0[$], e[$];
    int unsigned held, bi;
    longint unsigned base;
    dbg_axi_mem::aw_t q[$];
    bit [31:0] d, w0;
    make_trace(env.depth, held);
    base = 64'h1234_5000;
    env.drain_setup(base, 65536, 4);
    env.drain(base, 65536, 4, held, e0);
    void'(env.tchk.check(e0, ALL_GROUPS, 1, "drain_err reference"));
    for (int kind = 0; kind < 2; kind++) begin
      int unsigned a0, a1, s0, nerr;
      env.mem.ready_pct   = $urandom_range(100, 50);
      env.mem.b_delay_max = $urandom_range(20, 4);
      regs.rd(R_DRAIN_WPTR, w0);
      env.expect_bursts(base, 65536, 4, w0, held, q);
      bi = $urandom_range(q.size() - 1, q.size() / 3);
      if (kind == 0) begin
        env.mem.slv_lo = q[bi].addr + 16 * q[bi].len;
        env.mem.slv_hi = env.mem.slv_lo + 16;
      end else begin
        env.mem.dec_lo = q[bi].addr;
        env.mem.dec_hi = env.mem.dec_lo + 16;
      end
      a0   = env.mem.aw_log.size();
      s0   = env.irq_cnt[4];
      nerr = env.mem.n_slverr + env.mem.n_decerr;
      regs.cmd(DC_DRAIN_START);
      env.wait_drain(100000);
      regs.rd(R_DRAIN_STATUS, d);
      if (d[2:0] != 3'b010) fail($sformatf("DRAIN_STATUS 0x%0h after an error", d));
      regs.rd_check(R_DRAIN_ERR_ADDR_LO, q[bi].addr[31:0], "DRAIN_ERR_ADDR_LO");
      regs.rd_check(R_DRAIN_ERR_ADDR_HI, q[bi].addr[47:32], "DRAIN_ERR_ADDR_HI");
      regs.rd_check(R_DRAIN_ERR_RESP, {1'b1, 29'd0, (kind == 0) ? 2'b10 : 2'b11}, "DRAIN_ERR_RESP");
      regs.rd_check(kind == 0 ? R_DRAIN_SLVERR_CNT : R_DRAIN_DECERR_CNT,
                    env.mem.n_slverr + env.mem.n_decerr - nerr, "error count");
      regs.rd_check(R_DRAIN_WPTR, (w0 + q[bi].addr - q[0].addr) % 65536, "DRAIN_WPTR at the stop");
      if (env.irq_cnt[4] == s0) fail("no axi_err interrupt cause");
      env.mem.clear_errors();
      if (kind == 0) begin
        a1 = env.mem.aw_log.size();
        regs.cmd(DC_DRAIN_RESUME);
        env.wait_drain(100000);
        regs.rd(R_DRAIN_STATUS, d);
        if (d[2:0] != 3'b100) fail($sformatf("DRAIN_STATUS 0x%0h after the resume", d));
        regs.rd_check(R_DRAIN_WPTR, (w0 + 16 * held) % 65536, "DRAIN_WPTR after the resume");
        if (env.mem.aw_log.size() <= a1 || env.mem.aw_log[a1].addr != q[bi].addr)
          fail("resume does not restart at the failed burst");
        env.read_ring(base, 65536, w0, held, e);
        foreach (e[i]) if (e[i] != e0[i]) fail($sformatf("resumed drain: entry %0d differs", i));
        regs.rd_check(R_DRAIN_ERR_RESP, {1'b1, 29'd0, 2'b10}, "DRAIN_ERR_RESP kept by the resume");
      end else begin
        regs.cmd(DC_DRAIN_ABORT);
        env.wait_drain(1000);
        regs.rd_check(R_DRAIN_STATUS, 0, "DRAIN_STATUS after the abort");
        regs.rd_check(R_DRAIN_WPTR, (w0 + q[bi].addr - q[0].addr) % 65536,
                      "DRAIN_WPTR after the abort");
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Retrain and lane clock stop while counting, capturing and draining.
  task t_retrain();
    entry_t e0[$], e[$];
    int unsigned held, sel[];
    bit en[];
    longint unsigned base;
    bit [31:0] w0;
    sel = new[env.num_counters];
    en  = new[env.num_counters];
    foreach (sel[c]) begin
      sel[c] = (c % 3 == 0) ? 'h036 : ((c % 3 == 1) ? 'h038 : rand_code());
      en[c]  = 1;
      env.set_sel(c, sel[c], 1);
    end
    env.clear_counters();
    make_trace(env.depth, held);
    base = 64'h3000_0000;
    env.drain_setup(base, 65536, 16);
    env.drain(base, 65536, 16, held, e0);
    void'(env.tchk.check(e0, ALL_GROUPS, 1, "retrain reference"));
    // A slow drain of the same entries while the lane domain retrains and its clock stops.
    env.mem.ready_pct   = 20;
    env.mem.b_delay_max = 10;
    regs.rd(R_DRAIN_WPTR, w0);
    regs.cmd(DC_DRAIN_START);
    evt.set_codes('1);
    evt.dense   = 1;
    evt.density = 2;
    evt.lane_on = 1;
    evt.core_on = 1;
    env.wait_core(300);
    env.lvif.clk_stop = 1;
    env.wait_core(400);
    env.lvif.clk_stop = 0;
    env.wait_core(300);
    evt.quiesce();
    env.wait_drain(200000);
    env.read_ring(base, 65536, w0, held, e);
    foreach (e[i]) if (e[i] != e0[i]) fail($sformatf("retrain: drained entry %0d differs", i));
    check_counters(sel, en, 0, "counters across the retrain");
  endtask

  // ---------------------------------------------------------------------------------------
  // PSTRB 0: a write with no byte enabled does nothing and completes without error on every
  // mapped word of the block (registers page, APB4 protocol), RO words included; an unmapped
  // offset still answers err. The configuration is changed from its reset first, so a write
  // that took its data would show.
  task t_pstrb0();
    int unsigned words[$];
    bit [31:0] val0, val1, d, trace0, drain0;
    regs.wr(R_HIST_CFG, 32'h0103_0040);
    regs.wr(R_TRACE_PRE, 5);
    regs.wr(R_TRACE_TRIG, 32'h1000_0123);
    regs.wr(R_DRAIN_BASE_LO, 32'h0000_1230);
    regs.wr(R_CNT_SEL0, 32'h0001_0005);
    words = '{
        R_DBG_CTRL,
        R_DBG_CMD,
        R_CNT_OVF0,
        R_CNT_OVF1,
        R_HIST_CFG,
        R_HIST_COUNT,
        R_HIST_MIN,
        R_HIST_MAX,
        R_HIST_LAST,
        R_HIST_SUM_LO,
        R_HIST_SUM_HI,
        R_TRACE_PRE,
        R_TRACE_POST,
        R_TRACE_MASK,
        R_TRACE_TRIG,
        R_TRACE_TRIG_CNT,
        R_TRACE_TRIG_THR_LO,
        R_TRACE_TRIG_THR_HI,
        R_TRACE_STATUS,
        R_TRACE_DROPPED,
        R_TRACE_TRIG_IDX,
        R_TRACE_START_IDX,
        R_DRAIN_BASE_LO,
        R_DRAIN_BASE_HI,
        R_DRAIN_SIZE,
        R_DRAIN_CTRL,
        R_DRAIN_WPTR,
        R_DRAIN_STATUS,
        R_DRAIN_ERR_ADDR_LO,
        R_DRAIN_ERR_ADDR_HI,
        R_DRAIN_ERR_RESP,
        R_DRAIN_SLVERR_CNT,
        R_DRAIN_DECERR_CNT,
        R_DRAIN_BEATS
    };
    for (int c = 0; c < env.num_counters; c++) begin
      words.push_back(R_CNT_SEL0 + 4 * c);
      words.push_back(R_CNT_VAL0 + 8 * c);
      words.push_back(R_CNT_VAL0 + 8 * c + 4);
    end
    for (int i = 0; i < 16; i++) words.push_back(R_HIST_BIN0 + 4 * i);
    for (int i = 0; i < 15; i++) words.push_back(R_HIST_THRESH0 + 4 * i);
    regs.rd(R_TRACE_STATUS, trace0);
    regs.rd(R_DRAIN_STATUS, drain0);
    foreach (words[k]) begin
      regs.rd(words[k], val0);
      // Every data bit set: a write that acted would change a field or give a command.
      regs.wr(words[k], 32'hFFFF_FFFF, 0, 4'h0);
      regs.rd(words[k], val1);
      if (val1 != val0) begin
        fail($sformatf("PSTRB 0 write to 0x%04x changed it: 0x%08x to 0x%08x", words[k], val0, val1
             ));
      end
    end
    // DBG_CMD with PSTRB 0 gave no command: the trace and the drain are where they were.
    regs.rd_check(R_TRACE_STATUS, trace0, "TRACE_STATUS after PSTRB 0 writes");
    regs.rd_check(R_DRAIN_STATUS, drain0, "DRAIN_STATUS after PSTRB 0 writes");
    regs.wr(16'h1FFC, 0, 1, 4'h0);
    regs.rd(16'h1FFC, d, 1);
    $display("tb_dbg: pstrb0: %0d mapped words written with PSTRB 0", words.size());
  endtask

  // ---------------------------------------------------------------------------------------
  task run(string name);
    bit all;
    all = (name == "");
    if (all || name == "regs") t_regs();
    if (all || name == "counters") t_counters();
    if (all || name == "snapshot") t_snapshot();
    if (all || name == "overflow") t_overflow();
    if (all || name == "hist") t_hist();
    if (all || name == "fec") t_fec();
    if (all || name == "trace_sw") t_trace_sw();
    if (all || name == "trace_code") t_trace_code();
    if (all || name == "trace_cnt") t_trace_cnt();
    if (all || name == "trace_wrap") t_trace_wrap();
    if (all || name == "trace_clamp") t_trace_clamp();
    if (all || name == "trace_drop") t_trace_drop();
    if (all || name == "trace_burst") t_trace_burst();
    if (all || name == "drain_split") t_drain_split();
    if (all || name == "drain_err") t_drain_err();
    if (all || name == "retrain") t_retrain();
    if (all || name == "pstrb0") t_pstrb0();
  endtask

endclass
