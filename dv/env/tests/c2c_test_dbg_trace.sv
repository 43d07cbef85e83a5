// c2c_test_dbg_trace: the traces of both ends, entry by entry, against the events the bench
// observes itself: the lane events of the probes (c2c_evt_watch), the flits entering the lane
// models with their receiver model, and the reference model's messages. Trace groups 0 and 2
// to 6 (core singletons; transmit, receive and training singletons; the VC groups of both
// sides), PRE at the ring depth less one and POST 0: every entry from the arm to the software
// trigger is held, then drained and compared (c2c_trace_check). The link carries
// only the test's own messages, so the ring does not wrap and the capture FIFO drops nothing
// (both checked). Three captures, each armed and triggered on a quiet link: a series of data
// flits corrupted on the wire (two per direction, one message each: CRC error, NACK sent and
// received, replay start, the data flit and its resend), a software retrain, and a lane that
// dies (lane failure, retrain onto the spare, the errors the garbage causes).
class c2c_test_dbg_trace extends c2c_test_dbg_base;
  localparam int unsigned FLIPS = 2;
  localparam int unsigned SETTLE_CYCLES = 1500;  // lane cycles for a replay to finish
  localparam logic [31:0] TRACE_GROUPS = 32'h7D;
  c2c_evt_watch watch[2];
  c2c_trace_check tc;
  int unsigned depth;
  longint unsigned w_arm[2][c2c_cnt_check::W_NUM];  // lane-model counts at the arm

  function new(c2c_env env);
    super.new(env, "dbg_trace");
  endfunction

  // Flits the lane models saw, both directions: a quiet link keeps it.
  function longint unsigned flits_both();
    return env.lane[0].flits_seen - env.lane[0].ctrl_seen[gys_pkg::CK_NULL] +
        env.lane[1].flits_seen - env.lane[1].ctrl_seen[gys_pkg::CK_NULL];
  endfunction

  // Arms both ends on a quiet link: a flit other than the null idle flit during the arming
  // would fall between the two ends' starts, so it fails the test.
  task automatic arm_both();
    longint unsigned f0;
    f0 = flits_both();
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_wr(16'h1608, TRACE_GROUPS);
      env.regs[d].check_wr(16'h1600, depth - 1);
      env.regs[d].check_wr(16'h1604, 0);
      env.regs[d].check_wr(16'h160C, 0);
      dbg_cmd(d, gys_reg_pkg::DC_TRACE_ARM);
      watch[d].start();
    end
    for (int d = 0; d < 2; d++) begin
      env.lane[d].log_code.delete();
      env.lane[d].log_t.delete();
      env.lane[d].log_on = 1'b1;
      env.model.log_code[d].delete();
      env.model.log_count[d].delete();
      env.model.log_t[d].delete();
      c2c_cnt_check::wire_now(env.lane[d], w_arm[d]);
    end
    env.model.log_on = 1;
    if (flits_both() != f0) $fatal(1, "%s: flits on the link while the traces were armed", name);
  endtask

  // The timed events end d's trace must hold: what it sent into its channel and what its
  // receiver model took from the far end's (lane models), and its messages (model).
  function void timed_events(int d, output c2c_trace_check::tev_t exp[$]);
    exp.delete();
    foreach (env.lane[d].log_code[i]) begin
      c2c_trace_check::tev_t x;
      x.code = env.lane[d].log_code[i];
      if (!(tc.cls_of(x.code) inside {0, 4})) continue;
      x.count = 1;
      x.core  = watch[d].core_at(env.lane[d].log_t[i]);
      exp.push_back(x);
    end
    foreach (env.lane[1-d].log_code[i]) begin
      c2c_trace_check::tev_t x;
      x.code = env.lane[1-d].log_code[i];
      if (tc.cls_of(x.code) != 1) continue;
      x.count = 1;
      x.core  = watch[d].core_at(env.lane[1-d].log_t[i]);
      exp.push_back(x);
    end
    foreach (env.model.log_code[d][i]) begin
      c2c_trace_check::tev_t x;
      x.code  = env.model.log_code[d][i];
      x.count = env.model.log_count[d][i];
      x.core  = watch[d].core_at(env.model.log_t[d][i]);
      exp.push_back(x);
    end
  endfunction

  // One message of one to three slots each way, delivered.
  task automatic one_each_way();
    for (int d = 0; d < 2; d++) env.send_random(d, 1, 1, 3, 1, 0);
    env.wait_drained(50_000);
  endtask

  // The probe-compared codes of end d's entries also by count against the lane models, which
  // see the flits at the channel's entrance: data flits, resends, replay runs and NACK flits
  // sent by end d (exact without a retrain in the capture, a lower bound with one: the retrain
  // drops flits the framer counted), and the CRC errors and duplicates of the receiver model of
  // the far end's flits (when it holds).
  function void wire_counts(int d, logic [127:0] entries[$], bit rx_ok, string w);
    longint unsigned t[c2c_cnt_check::W_NUM];
    longint unsigned r[c2c_cnt_check::W_NUM];
    bit bound;
    c2c_cnt_check::wire_now(env.lane[d], t);
    c2c_cnt_check::wire_now(env.lane[1-d], r);
    for (int i = 0; i < int'(c2c_cnt_check::W_NUM); i++) begin
      t[i] -= w_arm[d][i];
      r[i] -= w_arm[1-d][i];
    end
    bound = (t[c2c_cnt_check::W_TRAININGS] != 0);
    wire_count(entries, 9'h020, t[c2c_cnt_check::W_DATA], bound, w);
    wire_count(entries, 9'h023, t[c2c_cnt_check::W_DATA] - t[c2c_cnt_check::W_NEW], bound, w);
    wire_count(entries, 9'h025, t[c2c_cnt_check::W_NACK], bound, w);
    if (!bound) wire_count(entries, 9'h022, t[c2c_cnt_check::W_REPLAY_RUNS], 0, w);
    if (rx_ok) begin
      wire_count(entries, 9'h02E, r[c2c_cnt_check::W_RX_CRC], 0, w);
      wire_count(entries, 9'h030, r[c2c_cnt_check::W_RX_DUP], 0, w);
    end
  endfunction

  function void wire_count(logic [127:0] entries[$], logic [8:0] code, longint unsigned want,
                           bit at_least, string w);
    longint unsigned n;
    n = tc.count_code(entries, code);
    if (at_least ? (n < want) : (n != want)) begin
      $fatal(1, "%s: %s: %0d entries of code 0x%03h, the lane models give %s%0d", name, w, n, code,
             at_least ? "at least " : "", want);
    end
  endfunction

  task automatic capture_end(string what);
    bit rx_ok[2];
    bit lanes_quiet;
    env.lane_cycles(SETTLE_CYCLES);
    // The receiver model holds for end d when the far end's channel had no fault it cannot
    // place in a flit and no retrain in the capture
    lanes_quiet = 1;
    for (int d = 0; d < 2; d++) begin
      longint unsigned w[c2c_cnt_check::W_NUM];
      env.lane[d].log_on = 1'b0;
      c2c_cnt_check::wire_now(env.lane[d], w);
      rx_ok[1-d] = (w[c2c_cnt_check::W_UNTRACKED] == w_arm[d][c2c_cnt_check::W_UNTRACKED]) &&
          (w[c2c_cnt_check::W_BLOCK_HITS] == w_arm[d][c2c_cnt_check::W_BLOCK_HITS]) &&
          (w[c2c_cnt_check::W_TRAININGS] == w_arm[d][c2c_cnt_check::W_TRAININGS]);
      if (!rx_ok[1-d]) lanes_quiet = 0;
    end
    env.model.log_on = 0;
    for (int d = 0; d < 2; d++) begin
      c2c_trace_check::tev_t exp[$];
      logic [31:0] st;
      logic [31:0] tst;
      logic [31:0] dropped;
      int unsigned held;
      int unsigned ring;
      logic [8:0] codes[$];
      int marker_at;
      logic [127:0] entries[$];
      string w;
      w = $sformatf("end %0d %s", d, what);
      watch[d].stop();
      dbg_cmd(d, gys_reg_pkg::DC_TRACE_TRIGGER);
      wait_trace_state(d, gys_reg_pkg::TRACE_DONE, tst);
      held = tst[27:16];
      if (watch[d].events.size() == 0) $fatal(1, "%s: %s: the bench saw no event", name, w);
      ring = 4096;
      while (ring < 16 * held) ring *= 2;
      env.axi[d].clear();
      drain_setup(d, RING_BASE, ring, 16);
      dbg_cmd(d, gys_reg_pkg::DC_DRAIN_START);
      wait_drain(d, st);
      if (!st[2] || st[1]) $fatal(1, "%s: %s: drain not done: DRAIN_STATUS 0x%08h", name, w, st);
      check_drain_regs(d, RING_BASE, ring);
      if (env.axi[d].n_beats_okay != held) begin
        $fatal(1, "%s: %s: %0d beats drained for %0d entries", name, w, env.axi[d].n_beats_okay,
               held);
      end
      // Format, one marker (software trigger), the marker last (POST 0)
      check_entries(d, RING_BASE, ring, held, 0, codes, marker_at);
      if (marker_at != int'(held) - 1) begin
        $fatal(1, "%s: %s: marker at entry %0d of %0d", name, w, marker_at, held);
      end
      tc.read_entries(env.axi[d], RING_BASE, ring, held, entries);
      // Every entry since the arm held, none dropped (the codes are listed when not)
      rd32(d, 16'h1620, dropped);
      if (tst[31] || (dropped != 0) || (held >= depth)) begin
        tc.list_codes(entries, name, w);
        $fatal(1, "%s: %s: trace not complete: TRACE_STATUS 0x%08h, TRACE_DROPPED %0d", name, w,
               tst, dropped);
      end
      tc.check(entries, watch[d].events, name, w, lanes_quiet);
      wire_counts(d, entries, rx_ok[d], w);
      timed_events(d, exp);
      tc.check_timed(entries, exp, rx_ok[d], name, w);
      // Of the codes set aside, RX_DATA by count: every new SEQ the far end sent in the
      // capture, accepted in order once (go-back-N), and nothing else
      if (tc.count_code(entries, 9'h02C) != watch[1-d].n_new) begin
        $fatal(1, "%s: %s: %0d RX_DATA entries, the far end sent %0d new data flits", name, w,
               tc.count_code(entries, 9'h02C), watch[1-d].n_new);
      end
    end
  endtask

  virtual task body();
    int unsigned victim;
    longint unsigned took;
    bit went_down;
    depth = gys_cfg_pkg::TRACE_DEPTH_TAB[env.cfg];
    tc = new();
    for (int d = 0; d < 2; d++) begin
      watch[d] = new(env.probe[d], env.vif[d], env.ctrl, d);
      watch[d].run();
    end
    bring_up(1);
    // A message each way ends the link-init handshake, whose CK_INIT flits take the place of
    // the null idle flit until then
    one_each_way();
    env.lane_cycles(SETTLE_CYCLES);
    // Corrupted data flits: the next new flit of one direction, one message to carry it; one
    // capture each (the TESTCHIP ring holds 63 entries)
    for (int i = 0; i < int'(FLIPS); i++) begin
      for (int d = 0; d < 2; d++) begin
        longint unsigned t;
        arm_both();
        env.lane[d].corrupt_seq = int'(env.probe[d].next_seq);
        env.lane[d].corrupt_seq_cnt = 1;
        env.model.episodes[d]++;
        env.send_random(d, 1, 1, 3, 1, 0);
        t = 0;
        while (env.lane[d].corrupt_seq_cnt != 0) begin
          env.lane_cycles(1);
          t++;
          if (t > 20_000) $fatal(1, "%s: dir %0d: the flit to corrupt never sent", name, d);
        end
        env.wait_drained(50_000);
        capture_end($sformatf("corrupted flit %0d of direction %0d", i, d));
      end
    end
    // Software retrain at end B, then a message each way
    arm_both();
    cmd(1, gys_reg_pkg::CMD_SW_RETRAIN);
    env.wait_relink(2000, 200_000, took, went_down);
    one_each_way();
    capture_end("software retrain");
    // A lane of direction A to B dies: lane failure and a retrain onto the spare. The garbage
    // it carries before the failure causes errors the model cannot count.
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    arm_both();
    victim = env.pick(env.num_phy - 1);
    env.lane[0].dead[victim] = 1'b1;
    env.wait_relink(2000, 200_000, took, went_down);
    if (!went_down) $fatal(1, "%s: lane %0d died and the link stayed up", name, victim);
    one_each_way();
    capture_end($sformatf("lane %0d failure", victim));
    report_regs();
  endtask
endclass
