// c2c_test_fec_base: frame of the top-level tests of the FEC mode (Forward error correction,
// "FEC mode in the block"). A test that counts the FEC events programs a counter plan of its
// own at both ends through the register agents once the link is up and before its first
// error (the bench's counter check is then off in the run: it takes every counter), and
// compares the snapshot after the final checks with the lane models' predictions: the
// reference decoder's verdicts of the flits each channel hit, the receiver model's CRC errors,
// and the NACK flits and replay runs seen entering the channels. Each count is exact: the
// snapshot is taken on a quiet link, after every error has been answered.
class c2c_test_fec_base extends c2c_test_reg_base;
  typedef enum int {
    C_FEC_CORR,
    C_FEC_UNCORR,
    C_INJ_FEC,
    C_FEC_UNC_IRQ,
    C_CRC_ERR,
    C_NACK_SENT,
    C_REPLAY,
    C_FEC_HIST,
    C_FEC_SYM
  } cnt_e;

  localparam logic [8:0] EVT_CRC_ERR = 9'h02E;
  localparam logic [8:0] EVT_NACK_SENT = 9'h025;
  localparam logic [8:0] EVT_REPLAY = 9'h022;
  localparam logic [15:0] R_CNT_SEL = 16'h1100;
  localparam logic [15:0] R_CNT_VAL = 16'h1200;
  localparam logic [15:0] R_DBG_CMD = 16'h1004;
  localparam logic [31:0] CNT_ENABLE = 32'h0001_0000;
  localparam logic [31:0] CMD_CLEAR = 32'h1;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h2;
  localparam int unsigned HIST_BINS = 8;
  // Lane cycles a flit takes to complete at the lane model after its error was placed
  // (32 lane cycles at x1, with a SKIP or an AM between)
  localparam longint unsigned FLIT_DONE_MAX = 200;
  localparam longint unsigned PLACE_MAX = 2000;  // lane cycles until a burst finds its blocks

  bit own_counters;
  bit programmed;
  cnt_e cnt_what[$];
  int unsigned cnt_idx[$];  // histogram bin (k - 1 symbols) or physical lane
  longint unsigned base[2][$];  // prediction at the clear, per end and counter

  function new(c2c_env env, string name, bit own_counters);
    super.new(env, name);
    this.own_counters = own_counters;
    programmed = 0;
    // The test programs the counters itself: the bench's counter check would need them all
    if (own_counters) env.cnt = null;
  endfunction

  // A test that needs the FEC mode at both ends fails at once without it.
  function void need_fec();
    if (!env.fec_link) $fatal(1, "%s: run with +fec=1 (FEC offered at both ends)", name);
  endfunction

  // Counter plan: one event per entry, up to the configuration's counters (the first entries
  // matter most: TESTCHIP has eight).
  function void plan(cnt_e what, int unsigned idx = 0);
    if (cnt_what.size() >= gys_cfg_pkg::NUM_COUNTERS_TAB[env.cfg]) return;
    foreach (cnt_what[c]) if ((cnt_what[c] == what) && (cnt_idx[c] == idx)) return;
    cnt_what.push_back(what);
    cnt_idx.push_back(idx);
  endfunction

  // The corrected-symbol histogram and the per-lane symbol counts after the main events.
  function void plan_groups();
    for (int k = 0; k < int'(HIST_BINS); k++) plan(C_FEC_HIST, k);
    for (int p = 0; p < int'(env.num_phy); p++) plan(C_FEC_SYM, p);
  endfunction

  function logic [8:0] code_of(cnt_e what, int unsigned idx);
    case (what)
      C_FEC_CORR: return gys_evt_pkg::EVT_FEC_CORR;
      C_FEC_UNCORR: return gys_evt_pkg::EVT_FEC_UNCORR;
      C_INJ_FEC: return gys_evt_pkg::EVT_INJ_FEC;
      C_FEC_UNC_IRQ: return gys_evt_pkg::EVT_FEC_UNC_IRQ;
      C_CRC_ERR: return EVT_CRC_ERR;
      C_NACK_SENT: return EVT_NACK_SENT;
      C_REPLAY: return EVT_REPLAY;
      C_FEC_HIST: return gys_evt_pkg::evt_lane_code(gys_evt_pkg::EVG_FEC_HIST, idx);
      default: return gys_evt_pkg::evt_lane_code(gys_evt_pkg::EVG_FEC_SYM, idx);
    endcase
  endfunction

  function string cnt_name(int c);
    if (cnt_what[c] inside {C_FEC_HIST, C_FEC_SYM}) begin
      return $sformatf("%s[%0d]", cnt_what[c].name(), cnt_idx[c]);
    end
    return cnt_what[c].name();
  endfunction

  // What counter c of end e counts from the bench's view: end e receives direction 1 - e
  // (the decoder's verdicts and the receiver's CRC errors) and sends direction e (its NACK
  // flits, replay runs and injected flits).
  function longint unsigned predict(int c, int e);
    virtual c2c_lane_if rx;
    virtual c2c_lane_if tx;
    rx = env.lane[1-e];
    tx = env.lane[e];
    case (cnt_what[c])
      C_FEC_CORR: return rx.fec_corr;
      C_FEC_UNCORR: return rx.fec_uncorr;
      C_INJ_FEC: return tx.fec_inj_seen;
      C_FEC_UNC_IRQ: return 0;  // UNC_THRESH at its reset value 0: never
      C_CRC_ERR: return rx.rx_crc_err;
      C_NACK_SENT: return tx.ctrl_seen[gys_pkg::CK_NACK];
      C_REPLAY: return tx.replay_runs_seen;
      C_FEC_HIST: return rx.fec_hist[cnt_idx[c]];
      default: return rx.fec_sym[cnt_idx[c]];
    endcase
  endfunction

  // Programs the plan at both ends and clears the counters; the predictions count from here.
  task automatic program_counters();
    if (!own_counters) $fatal(1, "%s: counters programmed without a plan of the test", name);
    if (cnt_what.size() == 0) $fatal(1, "%s: empty counter plan", name);
    fork
      program_end(0);
      program_end(1);
    join
    for (int e = 0; e < 2; e++) begin
      base[e].delete();
      foreach (cnt_what[c]) base[e].push_back(predict(c, e));
    end
    programmed = 1;
    $display("%s: %0d counters programmed per end", name, cnt_what.size());
  endtask

  task automatic program_end(int e);
    foreach (cnt_what[c]) begin
      env.regs[e].check_wr(16'(R_CNT_SEL + 4 * c), CNT_ENABLE | 32'(code_of(cnt_what[c], cnt_idx[c]
                           )));
    end
    env.regs[e].check_wr(R_DBG_CMD, CMD_CLEAR);
  endtask

  // Snapshot of end e: both words of every counter of the plan.
  task automatic snapshot(int e, output longint unsigned v[$]);
    env.regs[e].check_wr(R_DBG_CMD, CMD_SNAPSHOT);
    v.delete();
    foreach (cnt_what[c]) begin
      logic [31:0] lo;
      logic [31:0] hi;
      logic err;
      env.regs[e].rd(16'(R_CNT_VAL + 8 * c), lo, err);
      if (err) $fatal(1, "%s: end %0d CNT_VAL[%0d] gave PSLVERR", name, e, c);
      env.regs[e].rd(16'(R_CNT_VAL + 8 * c + 4), hi, err);
      if (err) $fatal(1, "%s: end %0d CNT_VAL[%0d] high word gave PSLVERR", name, e, c);
      v.push_back({hi[15:0], lo});
    end
  endtask

  // The counters of both ends against the predictions; every count exact.
  task automatic check_counters();
    longint unsigned v[2][$];
    if (!programmed) $fatal(1, "%s: the FEC counters were never programmed", name);
    fork
      snapshot(0, v[0]);
      snapshot(1, v[1]);
    join
    for (int e = 0; e < 2; e++) begin
      foreach (cnt_what[c]) begin
        longint unsigned want;
        want = predict(c, e) - base[e][c];
        $display("MEASURED %s end_%0d_%s %0d", name, e, cnt_name(c), v[e][c]);
        if (v[e][c] != want) begin
          $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the bench predicts %0d", name,
                 e, c, cnt_name(c), code_of(cnt_what[c], cnt_idx[c]), v[e][c], want);
        end
      end
    end
    $display("%s: %0d FEC counter values per end match the bench's predictions", name,
             cnt_what.size());
  endtask

  // Checks a test adds after the final checks (the link quiet, every error answered).
  virtual task post_checks();
  endtask

  virtual task run();
    env.start();
    body();
    env.wait_drained(200_000);
    env.final_checks();
    env.cnt_end_check(name);
    post_checks();
    if (own_counters) check_counters();
    report_regs();
    begin
      int unsigned hit;
      int unsigned all;
      env.model.coverage(hit, all);
      $display("MEASURED %s cover_bins_vc_size_poison %0d of %0d", name, hit, all);
    end
    $display("%s: %0d and %0d messages delivered, model balanced", name, env.model.total_delivered(
             0), env.model.total_delivered(1));
  endtask

  // Waits until end d's lane model has placed one more burst on physical lane p than before
  // (placed0) and the flit it hit is complete (the flits hit grow beyond hit0).
  task automatic wait_placed(int d, int unsigned p, longint unsigned placed0,
                             longint unsigned hit0);
    longint unsigned t;
    t = 0;
    while (env.lane[d].fec_err_placed[p] == placed0) begin
      env.lane_cycles(1);
      t++;
      if (t > PLACE_MAX) $fatal(1, "%s: dir %0d lane %0d: error not placed", name, d, p);
    end
    t = 0;
    while (env.lane[d].fec_flits_hit == hit0) begin
      env.lane_cycles(1);
      t++;
      if (t > FLIT_DONE_MAX) $fatal(1, "%s: dir %0d: the flit hit never completed", name, d);
    end
    // The echoes may reach the lane's next flit as well: it completes within a flit time
    env.lane_cycles(FLIT_DONE_MAX);
  endtask
endclass
