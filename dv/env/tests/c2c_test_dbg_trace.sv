// c2c_test_dbg_trace: the traces of both ends, entry by entry, against the events the bench
// observes itself: the lane events of the probes (c2c_evt_watch), the flits entering the lane
// models with their receiver model, and the reference model's messages. Trace groups 0 and 2
// to 6 (core singletons; transmit, receive and training singletons; the VC groups of both
// sides), PRE at the ring depth less one and POST 0: every entry from the arm to the software
// trigger is held, then drained and compared (c2c_trace_check). The link carries
// only the test's own messages, so the ring does not wrap and the capture FIFO drops nothing
// (both checked). Four captures, each armed and triggered on a quiet link: a series of data
// flits corrupted on the wire (two per direction, one message each: CRC error, NACK sent and
// received, replay start, the data flit and its resend), a software retrain, and a lane that
// dies (lane failure, retrain onto the spare, the errors the garbage causes). Trace groups 1,
// 7, 8 and 9 (sideband; lane errors and injections; block lock; SKIP corrections,
// c2c_trace_grp_check): a capture of them alone before the lane death, one injected bit flip in a
// sync header at end A on a quiet link (INJ_BIT_FLIP at A, one header error at B, the
// sideband's keepalive packets against the wire monitors, SKIP corrections within the clock
// offset's), and group 8 beside the others in the lane death's capture (block lock lost on
// the dead lane at B, at its death).
class c2c_test_dbg_trace extends c2c_test_dbg_base;
  localparam int unsigned FLIPS = 2;
  localparam int unsigned SETTLE_CYCLES = 1500;  // lane cycles for a replay to finish
  localparam logic [31:0] TRACE_GROUPS = 32'h7D;
  localparam logic [31:0] GROUPS_SB_LANE = 32'h382;  // groups 1, 7, 8 and 9
  localparam logic [31:0] GROUP_LOCK = 32'h100;  // group 8
  // Core cycles after the latest edge of a timed cause within which its entry must be stamped:
  // the injection's crossing into the lane domain and the transmit pipeline (pcs page: the
  // flipped word two lane cycles after the pulse), the channel with the run's skew, the
  // receive front end, the signal detect's synchronizer, and the lane events' crossing into
  // the debug unit (4 lane and 3 core cycles): well under 400 core cycles at SOCKET's largest
  // skew.
  localparam longint T_CAUSE = 400;
  // SKIP corrections within one capture: one slip per 5,000 blocks at the bench's 200 ppm
  // (rounded up), and two for the level's position when the capture starts.
  localparam int unsigned SKIP_EXTRA = 2;
  c2c_evt_watch watch[2];
  c2c_trace_check tc;
  c2c_trace_grp_check grp[2];
  bit grp_on;  // capture_end also checks groups 1, 7, 8 and 9 (grp)
  int unsigned depth;
  longint unsigned w_arm[2][W_NUM];  // lane-model counts at the arm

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
  task automatic arm_both(logic [31:0] groups = TRACE_GROUPS);
    longint unsigned f0;
    f0 = flits_both();
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_wr(16'h1608, groups);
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
      c2c_cnt_wire::wire_now(env.lane[d], w_arm[d]);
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
    longint unsigned t[W_NUM];
    longint unsigned r[W_NUM];
    bit bound;
    c2c_cnt_wire::wire_now(env.lane[d], t);
    c2c_cnt_wire::wire_now(env.lane[1-d], r);
    for (int i = 0; i < int'(W_NUM); i++) begin
      t[i] -= w_arm[d][i];
      r[i] -= w_arm[1-d][i];
    end
    bound = (t[W_TRAININGS] != 0);
    wire_count(entries, 9'h020, t[W_DATA], bound, w);
    wire_count(entries, 9'h023, t[W_DATA] - t[W_NEW], bound, w);
    wire_count(entries, 9'h025, t[W_NACK], bound, w);
    if (!bound) wire_count(entries, 9'h022, t[W_REPLAY_RUNS], 0, w);
    if (rx_ok) begin
      wire_count(entries, 9'h02E, r[W_RX_CRC], 0, w);
      wire_count(entries, 9'h030, r[W_RX_DUP], 0, w);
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
      longint unsigned w[W_NUM];
      env.lane[d].log_on = 1'b0;
      c2c_cnt_wire::wire_now(env.lane[d], w);
      rx_ok[1-d] = (w[W_UNTRACKED] == w_arm[d][W_UNTRACKED]) &&
          (w[W_BLOCK_HITS] == w_arm[d][W_BLOCK_HITS]) &&
          (w[W_TRAININGS] == w_arm[d][W_TRAININGS]);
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
      if (grp_on) grp[d].check(entries, name, w);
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

  // Drains end d's capture of groups 1, 7, 8 and 9 only, triggered, and compares it (grp[d]).
  task automatic groups_end(int d, string what);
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
    wait_trace_state(d, gys_reg_pkg::TRACE_DONE, tst);
    held = tst[27:16];
    ring = 4096;
    while (ring < 16 * held) ring *= 2;
    env.axi[d].clear();
    drain_setup(d, RING_BASE, ring, 16);
    dbg_cmd(d, gys_reg_pkg::DC_DRAIN_START);
    wait_drain(d, st);
    if (!st[2] || st[1]) $fatal(1, "%s: %s: drain not done: DRAIN_STATUS 0x%08h", name, w, st);
    check_drain_regs(d, RING_BASE, ring);
    check_entries(d, RING_BASE, ring, held, 0, codes, marker_at);
    if (marker_at != int'(held) - 1) begin
      $fatal(1, "%s: %s: marker at entry %0d of %0d", name, w, marker_at, held);
    end
    tc.read_entries(env.axi[d], RING_BASE, ring, held, entries);
    rd32(d, 16'h1620, dropped);
    if (tst[31] || (dropped != 0) || (held >= depth)) begin
      tc.list_codes(entries, name, w);
      $fatal(1, "%s: %s: trace not complete: TRACE_STATUS 0x%08h, TRACE_DROPPED %0d", name, w, tst,
             dropped);
    end
    grp[d].check(entries, name, w);
  endtask

  // The sideband frames on the wires now: sent by each end, received good and failed.
  function void sb_frames(output longint unsigned tx[2], output longint unsigned good[2],
                          output longint unsigned bad[2]);
    for (int d = 0; d < 2; d++) begin
      tx[d]   = env.sbmon_tx[d].n_good + env.sbmon_tx[d].n_bad;
      good[d] = env.sbmon_rx[d].n_good;
      bad[d]  = env.sbmon_rx[d].n_bad;
    end
  endfunction

  // Capture of groups 1, 7, 8 and 9 at both ends around one injected bit flip in the sync
  // header of a lane of end A, on a quiet link. Bench's record: the injection (INJ_BIT_FLIP at
  // A, lane p, stamped after the write) and its one sync-header error at B's lane p (pcs page:
  // a header bit gives one header error at a locked far end; the lock holds, 1 of 16), no other
  // lane error: the flip is in the header, outside the BIP (payload bits), and the flipped
  // block is kept as a data block whose flit fails its CRC; if it was an AM it is a damaged AM
  // (AM_BAD at most once, on the lane's logical lane, the physical one after a clean start). No
  // lock event. Sideband: no error, no remote access, no repair, nothing outstanding on a quiet
  // sideband, so only keepalives and their acknowledges: the frames each end's wires carried
  // in the capture (a frame at each end of the capture may fall either side), no other
  // sideband event. SKIP corrections: within the clocks' offset over the capture.
  task automatic capture_groups();
    int unsigned p;
    realtime t0;
    realtime t_arm;
    longint unsigned tx0[2], good0[2], bad0[2];
    longint unsigned tx1[2], good1[2], bad1[2];
    longint unsigned c0[2];
    longint unsigned c1[2];
    int unsigned skips;
    // The flit it hits is an error the model does not count (a null idle flit on a quiet link)
    env.model.unpredicted_errors = 1;
    arm_both(GROUPS_SB_LANE);
    t_arm = $realtime;
    sb_frames(tx0, good0, bad0);
    p  = env.pick(env.num_phy - 1);
    t0 = $realtime;
    for (int d = 0; d < 2; d++) c0[d] = watch[d].core_at(t0);
    inject(0, gys_reg_pkg::INJ_BIT_FLIP, p, 0);
    for (int d = 0; d < 2; d++) c1[d] = watch[d].core_at($realtime);
    env.lane_cycles(SETTLE_CYCLES);
    // Both triggers together, then the monitors: the frames of the capture lie between the two
    // views of each end
    for (int d = 0; d < 2; d++) begin
      watch[d].stop();
      dbg_cmd(d, gys_reg_pkg::DC_TRACE_TRIGGER);
    end
    sb_frames(tx1, good1, bad1);
    skips = int'($ceil(($realtime - t_arm) / 2.56ns * 200.0e-6)) + SKIP_EXTRA;
    for (int d = 0; d < 2; d++) begin
      grp[d].clear();
      grp[d].expect_code(9'h008, sat_sub(tx1[d] - tx0[d], 2), tx1[d] - tx0[d] + 2,
                         "frames on its sending wires");
      grp[d].expect_code(9'h009, sat_sub(good1[1-d] - good0[1-d], 2), good1[1-d] - good0[1-d] + 2,
                         "good frames on its receiving wires");
      for (int l = 0; l < int'(env.num_phy); l++) begin
        grp[d].expect_code(9'h130 + 9'(l), 0, skips, "SKIP repeated: the clocks' offset");
        grp[d].expect_code(9'h140 + 9'(l), 0, skips, "SKIP deleted: the clocks' offset");
      end
    end
    grp[0].expect_code(9'h180 + 9'(p), 1, 1, "the injected bit flip", c0[0], c1[0] + T_CAUSE);
    grp[1].expect_code(9'h100 + 9'(p), 1, 1, "the flipped header", c0[1], c1[1] + T_CAUSE);
    grp[1].expect_code(9'h1D0 + 9'(p), 0, 1, "the flipped block, if an AM");
    for (int d = 0; d < 2; d++) groups_end(d, $sformatf("header bit flip on lane %0d", p));
    $display("%s: groups 1, 7, 8, 9: sideband frames sent %0d and %0d during the capture", name,
             tx1[0] - tx0[0], tx1[1] - tx0[1]);
  endtask

  static function longint unsigned sat_sub(longint unsigned a, longint unsigned b);
    return (a > b) ? a - b : 0;
  endfunction

  virtual task body();
    int unsigned victim;
    longint unsigned took;
    bit went_down;
    depth = gys_cfg_pkg::TRACE_DEPTH_TAB[env.cfg];
    tc = new();
    for (int d = 0; d < 2; d++) grp[d] = new();
    grp_on = 0;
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
    capture_groups();
    // A lane of direction A to B dies: lane failure and a retrain onto the spare. The garbage
    // it carries before the failure causes errors the model cannot count. Group 8 too: end
    // B's dead lane loses block lock once, at the death (its signal detect drops), and no
    // other lane loses it; the spare of either end, idle until now, may gain it.
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    arm_both(TRACE_GROUPS | GROUP_LOCK);
    victim = env.pick(env.num_phy - 1);
    for (int d = 0; d < 2; d++) grp[d].clear();
    grp[1].expect_code(9'h120 + 9'(victim), 1, 1, "the dead lane's signal detect", watch[1].core_at(
                       $realtime), watch[1].core_at($realtime) + T_CAUSE);
    for (int d = 0; d < 2; d++) begin
      grp[d].expect_code(9'h110 + 9'(env.num_phy - 1), 0, 1, "the spare, locked before or not");
    end
    grp_on = 1;
    env.lane[0].dead[victim] = 1'b1;
    env.wait_relink(2000, 200_000, took, went_down);
    if (!went_down) $fatal(1, "%s: lane %0d died and the link stayed up", name, victim);
    one_each_way();
    capture_end($sformatf("lane %0d failure", victim));
    grp_on = 0;
    report_regs();
  endtask
endclass
