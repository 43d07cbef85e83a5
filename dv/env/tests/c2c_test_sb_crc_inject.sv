// c2c_test_sb_crc_inject: the sideband CRC injection (INJ_CTRL kind 6). Each end in turn makes
// single injections, each followed at once by a remote write and read of the far end's
// SCRATCH; then end A injects repeatedly (REPEAT, INJ_SPACING) under a stream of remote
// accesses until STOP. The injection inverts bit 0 of the CRC of the next packet sent, so per
// injection the model (c2c_sb_inject_model, from the frame log of the far end's wires)
// predicts: one failed frame, one CRC error at the far end (SB_CRC_ERRS, its event counter,
// IRQ_ERR cause 12, SB_STICKY.CRC), one resend by the sender when the packet was sequenced
// (SB_RETRIES, its event counter) and none for a bare ACK (the next acknowledge covers it),
// the resent frame equal to the lost one but for its ACK field and CRC; every access completes
// without PSLVERR with the far end's value; INJ_COUNT counts the requests, and each request is
// applied once (the spacing exceeds the longest gap between two packets of an end).
class c2c_test_sb_crc_inject extends c2c_test_reg_evt;
  localparam int unsigned N_SINGLE = 2;
  localparam int unsigned SB_TIMEOUT = 2048;  // core cycles, above the round trip at H = 4
  // APB cycles between repeated injections: above the longest time between two packets of an
  // end (a retransmit timeout and a packet, about 2,800 core cycles), so none merge.
  localparam int unsigned SPACING = 1000;
  localparam int unsigned N_REPEAT = 4;  // injections of the repeat run
  // Lane cycles at most for the resends of a part to be acknowledged (a few retransmit
  // timeouts): each part starts and is counted with no sideband packet outstanding.
  localparam longint unsigned QUIET_MAX = 20_000;
  localparam real APB_PS = 10_000.0;
  // Counters at each end: injections applied, CRC errors, resends, duplicates discarded
  localparam int unsigned N_CNT = 4;
  localparam logic [8:0] EVT_CODE[N_CNT] = '{9'h010, 9'h00A, 9'h00B, 9'h00E};
  c2c_sb_frame_log log[2];  // log[d]: the frames end d sends, as end 1-d receives them
  c2c_sb_inject_model pred;

  function new(c2c_env env);
    super.new(env, "sb_crc_inject");
  endfunction

  // A remote write and read of the far end's SCRATCH from end d.
  task automatic access (int d);
    logic [31:0] v;
    env.regs[d].check_wr(16'h800C, $urandom());
    env.regs[d].check_rd(16'h800C, v);
  endtask

  // The sideband counters of both ends: injections, CRC errors, retries.
  task automatic read_counts(output longint unsigned c[2][]);
    for (int e = 0; e < 2; e++) cnt_read(e, N_CNT, c[e]);
  endtask

  task automatic read_regs(output logic [31:0] crc[2], output logic [31:0] rty[2]);
    for (int e = 0; e < 2; e++) begin
      logic err;
      env.regs[e].rd(16'h2018, crc[e], err);
      env.regs[e].rd(16'h201C, rty[e], err);
    end
  endtask

  // Counts of a part in which end d injected n_inj times (requests), against the frames of
  // the log and the counters read before (c0, crc0, rty0).
  task automatic check_part(string part, int d, longint unsigned n_inj, int unsigned first_frame,
                            longint unsigned c0[2][], logic [31:0] crc0[2], logic [31:0] rty0[2]);
    longint unsigned c1[2][];
    logic [31:0] crc1[2], rty1[2];
    read_counts(c1);
    read_regs(crc1, rty1);
    pred.analyse(part, log[d], first_frame);
    pred.check_count(part, "failed frames on the wires", pred.n_bad, n_inj);
    pred.check_count(part, "injections applied (sender's event)", c1[d][0] - c0[d][0], n_inj);
    pred.check_count(part, "CRC errors (far end's event)", c1[1-d][1] - c0[1-d][1], n_inj);
    pred.check_count(part, "SB_CRC_ERRS at the far end", 64'(crc1[1-d] - crc0[1-d]), n_inj);
    pred.check_count(part, "SB_RETRIES at the sender", 64'(rty1[d] - rty0[d]), pred.n_seq);
    pred.check_count(part, "resends (sender's event)", c1[d][2] - c0[d][2], pred.n_seq);
    // Nothing was lost the other way; but a lost packet may have carried the acknowledge of a
    // far-end packet, whose timer may then expire first: a resend the sender discards as a
    // duplicate. At most one per injection.
    pred.check_count(part, "CRC errors at the sender", c1[d][1] - c0[d][1], 0);
    pred.check_range(part, "resends of the far end", c1[1-d][2] - c0[1-d][2], 0, n_inj);
    pred.check_count(part, "duplicates discarded by the sender (far end's resends)",
                     c1[d][3] - c0[d][3], c1[1-d][2] - c0[1-d][2]);
    pred.check_count(part, "duplicates discarded by the far end (sender's resends)",
                     c1[1-d][3] - c0[1-d][3], 0);
    $display("MEASURED %s %s end %0d injections %0d hit %s", name, part, d, n_inj, pred.hits);
  endtask

  virtual task body();
    longint unsigned c0[2][];
    logic [31:0] crc0[2], rty0[2];
    logic [31:0] v;
    realtime t_go;
    realtime t_stop;
    longint unsigned n_req;
    bring_up(1);
    pred = new(name);
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_wr(16'h2000, 32'h1_0804);  // shortest half period: H = 4
      env.regs[d].check_wr(16'h2004, SB_TIMEOUT);
      for (int c = 0; c < int'(N_CNT); c++) cnt_program(d, c, EVT_CODE[c]);
      log[d] = new(env.sb[d]);
      log[d].run();
    end
    wait_sb_up();
    env.send_random(0, 20, 1, 5, '1, 10);
    env.send_random(1, 20, 1, 5, '1, 10);
    // Single injections, each end in turn.
    for (int d = 0; d < 2; d++) begin
      int unsigned first;
      wait_sb_quiet(QUIET_MAX);
      for (int e = 0; e < 2; e++) env.regs[e].check_wr(16'h0500, '1);
      env.regs[1-d].check_wr(16'h200C, 32'h7);
      read_counts(c0);
      read_regs(crc0, rty0);
      first = log[d].size();
      for (int i = 0; i < int'(N_SINGLE); i++) begin
        inject(d, gys_reg_pkg::INJ_SB_CRC);
        access (d);
        wait_sb_quiet(QUIET_MAX);
      end
      check_part($sformatf("single_%0d", d), d, N_SINGLE, first, c0, crc0, rty0);
      rd(d, 16'h060C, v);  // INJ_COUNT: the requests made
      expect_irq(1 - d, 16'h0500, 32'h1000, "sideband CRC error");
      rd(1 - d, 16'h200C, v);
      if (!v[1]) $fatal(1, "%s: end %0d SB_STICKY 0x%08h: CRC error flag clear", name, 1 - d, v);
      env.regs[1-d].check_wr(16'h200C, v);
    end
    // Repeated injections at A under a stream of remote accesses.
    begin
      int unsigned first;
      logic [31:0] c_before;
      logic [31:0] c_after;
      logic err;
      wait_sb_quiet(QUIET_MAX);
      read_counts(c0);
      read_regs(crc0, rty0);
      first = log[0].size();
      env.regs[0].check_wr(16'h0604, SPACING);
      env.regs[0].rd(16'h060C, c_before, err);
      // One thread on A's port: the GO, the accesses, the STOP.
      inject(0, gys_reg_pkg::INJ_SB_CRC, 0, 0, 0, 1);
      t_go = $realtime;
      while ($realtime - t_go < APB_PS * SPACING * (real'(N_REPEAT) - 0.5)) access (0);
      inject_stop(0);
      t_stop = $realtime;
      wait_sb_quiet(QUIET_MAX);
      env.regs[0].rd(16'h060C, c_after, err);
      n_req = 64'(c_after - c_before);
      // The agent counted the GO as one request: the model takes the count read.
      env.regs[0].model.find(16'h060C).mirror = c_after;
      pred.check_range("repeat", "requests in the repeat run", n_req,
                       longint'((t_stop - t_go) / (APB_PS * SPACING)),
                       longint'((t_stop - t_go) / (APB_PS * SPACING)) + 1);
      check_part("repeat", 0, n_req, first, c0, crc0, rty0);
    end
    check_sb_counts();
    pred.report();
    report_regs();
  endtask
endclass
