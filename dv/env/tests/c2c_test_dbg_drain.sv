// c2c_test_dbg_drain: the trace of end B triggered by an injected flit CRC error from end A
// (TRACE_TRIG on EVT_CRC_ERR) under full load, PRE and POST depths programmed; the trace
// reaches done with the trigger and done interrupts. The ring is drained into end B's memory
// model with a base close below a 4 KB boundary (a burst there must split), random
// backpressure on AW, W and B; the drain registers match the memory's log, every burst
// continues the ring, one beat per entry held, and the entries read back from memory follow
// the entry format with the marker after PRE entries and the CRC error beside it. A second
// drain meets SLVERR at one address range: the drain stops on the error with the address and
// response logged and the error interrupt; after the range is cleared the resume finishes it.
// A third meets DECERR likewise.
class c2c_test_dbg_drain extends c2c_test_dbg_base;
  int unsigned held;
  function new(c2c_env env);
    super.new(env, "dbg_drain");
  endfunction

  task automatic drain_once(logic [47:0] base, int unsigned size, logic [1:0] err_kind);
    logic [31:0] st;
    c2c_axi_mem_slave s;
    s = env.axi[1];
    s.clear();
    if (err_kind == 2'b10) begin
      s.slverr_lo = base + 48'h100;
      s.slverr_hi = base + 48'h200;
    end
    if (err_kind == 2'b11) begin
      s.decerr_lo = base + 48'h100;
      s.decerr_hi = base + 48'h200;
    end
    drain_setup(1, base, size, 1 + env.pick(16));
    dbg_cmd(1, gys_reg_pkg::DC_DRAIN_START);
    wait_drain(1, st);
    if (err_kind != 0) begin
      if (!st[1]) $fatal(1, "%s: drain into an error range not stopped: 0x%08h", name, st);
      check_drain_err(1);
      expect_irq(1, 16'h0500, 32'h800, "trace master SLVERR or DECERR");
      s.slverr_lo = '1;
      s.slverr_hi = '1;
      s.decerr_lo = '1;
      s.decerr_hi = '1;
      dbg_cmd(1, gys_reg_pkg::DC_DRAIN_RESUME);
      wait_drain(1, st);
    end
    if (!st[2] || st[1]) $fatal(1, "%s: drain not done: DRAIN_STATUS 0x%08h", name, st);
    check_drain_regs(1, base, size);
  endtask

  virtual task body();
    logic [31:0] st;
    int unsigned depth;
    logic [8:0] codes[$];
    int marker_at;
    int unsigned ring;
    depth = gys_cfg_pkg::TRACE_DEPTH_TAB[env.cfg];
    bring_up(1);
    // After the bring-up: the block reset clears the model.
    env.model.inj_predicted = 1;
    env.regs[1].check_wr(16'h0520, '1);
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    // Capture only trace group 3 (the receive check's events, 0x02C-0x034): few enough for
    // the capture FIFO never to drop one, so the triggering CRC error is in the ring.
    env.regs[1].check_wr(16'h1608, 32'h8);
    trace_arm_on_code(1, 9'h02E, depth / 4, depth / 4);
    env.lane_cycles(4000);  // more than PRE entries of the group before the trigger
    inject(0, gys_reg_pkg::INJ_FLIT_CRC);
    env.model.episodes[0]++;
    wait_trace_state(1, gys_reg_pkg::TRACE_DONE, st);
    $display("MEASURED %s trace_entries_held %0d", name, st[27:16]);
    // Under full load more than PRE entries precede the trigger: held is PRE + 1 + POST.
    if (st[27:16] != depth / 2 + 1) begin
      $fatal(1, "%s: %0d entries held for PRE %0d and POST %0d", name, st[27:16], depth / 4,
             depth / 4);
    end
    held = st[27:16];
    expect_irq(1, 16'h0520, 32'h3, "trace trigger and trace done");
    env.lane_cycles(2000);
    env.stop_feeding();
    // Base 64 bytes below a 4 KB page: bursts of up to 16 beats must split there. The ring
    // holds every entry (a power of two of at least 4 KB).
    ring = 4096;
    while (ring < 16 * held) ring *= 2;
    drain_once(RING_BASE + 48'h1000 - 48'h40, ring, 2'b00);
    if (env.axi[1].n_beats_okay != held) begin
      $fatal(1, "%s: %0d beats drained for %0d entries held", name, env.axi[1].n_beats_okay, held);
    end
    check_entries(1, RING_BASE + 48'h1000 - 48'h40, ring, held, 1, codes, marker_at);
    // The marker is the PRE+1-th entry; the CRC error that triggered it is beside it (the
    // cause marks the next vector to enter the capture FIFO). Only group 3 codes are held.
    if (marker_at != int'(depth / 4)) begin
      $fatal(1, "%s: marker at entry %0d, PRE is %0d", name, marker_at, depth / 4);
    end
    rd32(1, 16'h1620, st);
    if (st != 0) $fatal(1, "%s: TRACE_DROPPED %0d with one group captured", name, st);
    foreach (codes[i]) begin
      if ((i != marker_at) && ((codes[i] < 9'h02C) || (codes[i] > 9'h034))) begin
        $fatal(1, "%s: entry %0d code 0x%03h outside trace group 3", name, i, codes[i]);
      end
    end
    begin
      bit seen;
      seen = 0;
      for (int i = marker_at - 4; i <= marker_at + 4; i++) begin
        if ((i >= 0) && (i < codes.size()) && (codes[i] == 9'h02E)) seen = 1;
      end
      if (!seen) $fatal(1, "%s: no EVT_CRC_ERR entry beside the marker", name);
    end
    drain_once(RING_BASE, ring, 2'b10);
    drain_once(RING_BASE, ring, 2'b11);
    report_regs();
  endtask
endclass
