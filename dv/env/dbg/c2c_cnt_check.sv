// c2c_cnt_check: the debug unit's event counters of both ends against the reference model.
// After every block reset it programs each end's counters (CNT_SEL: event code and enable)
// with a plan that fits the configuration's counter count, while the link trains and before
// any traffic; at the end of a test it takes a snapshot (DBG_CMD) and compares every CNT_VAL
// with the model's prediction: messages and slots accepted per VC at the sender, messages
// delivered per VC at the receiver, replays, NACKs sent and received, timer expiries and the
// injections the test requested; data flits sent equal data flits received when the run had
// no error; the counts the model does not predict (CRC errors, duplicates, retrains) must
// equal the design's own event pulses seen by the probes.
class c2c_cnt_check;
  typedef enum int {
    P_MSG_IN,
    P_SLOTS_IN,
    P_MSG_OUT,
    P_TX_DATA,
    P_RX_DATA,
    P_REPLAY,
    P_REPLAY_FLIT,
    P_TIMER,
    P_NACK_SENT,
    P_NACK_RCVD,
    P_CRC_ERR,
    P_DUP,
    P_RETRAIN,
    P_INJ_CRC,
    P_INJ_SEQ,
    P_INJ_ACK_DROP,
    P_INJ_NACK_DROP
  } pred_e;

  int unsigned num_vcs;
  int unsigned num_counters;
  pred_e what[$];
  int unsigned vc[$];
  logic [8:0] code[$];
  bit programmed[2];
  realtime t_programmed[2];

  // Whether a run checks the counters: with +counters, and without it in the tests listed here
  // (the debug-unit tests and the random test, where the cost is small; the bench page gives
  // it); +nocounters turns the check off.
  static function bit wanted();
    string t;
    if ($test$plusargs("nocounters")) return 0;
    if ($test$plusargs("counters")) return 1;
    if (!$value$plusargs("test=%s", t)) return 0;
    return ((t.len() > 4) && (t.substr(0, 3) == "dbg_")) || (t == "random");
  endfunction

  function new(int unsigned cfg);
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg];
    num_counters = gys_cfg_pkg::NUM_COUNTERS_TAB[cfg];
    plan();
  endfunction

  function void add(pred_e p, logic [8:0] c, int unsigned v = 0);
    if (what.size() >= num_counters) return;
    what.push_back(p);
    code.push_back(c);
    vc.push_back(v);
  endfunction

  // The same plan at both ends; per-VC counters first, so that a small configuration keeps
  // the message counts.
  function void plan();
    for (int v = 0; v < int'(num_vcs); v++) begin
      add(P_MSG_IN, 9'h040 + 9'(v), v);
      add(P_MSG_OUT, 9'h070 + 9'(v), v);
    end
    add(P_TX_DATA, 9'h020);
    add(P_RX_DATA, 9'h02C);
    add(P_REPLAY, 9'h022);
    add(P_NACK_SENT, 9'h025);
    for (int v = 0; v < int'(num_vcs); v++) add(P_SLOTS_IN, 9'h048 + 9'(v), v);
    add(P_NACK_RCVD, 9'h026);
    add(P_TIMER, 9'h024);
    add(P_REPLAY_FLIT, 9'h023);
    add(P_CRC_ERR, 9'h02E);
    add(P_DUP, 9'h030);
    add(P_RETRAIN, 9'h036);
    add(P_INJ_CRC, 9'h028);
    add(P_INJ_SEQ, 9'h029);
    add(P_INJ_ACK_DROP, 9'h02A);
    add(P_INJ_NACK_DROP, 9'h02B);
  endfunction

  task automatic setup(c2c_reg_agent ag, int e);
    programmed[e] = 0;
    for (int c = 0; c < what.size(); c++)
      ag.check_wr(16'(16'h1100 + 4 * c), 32'h1_0000 | 32'(code[c]));
    // Clear all counters: nothing may have counted before the enables.
    ag.check_wr(16'h1004, 32'h1);
    programmed[e]   = 1;
    t_programmed[e] = $realtime;
  endtask

  function int index_of(pred_e p);
    foreach (what[i]) if (what[i] == p) return i;
    return -1;
  endfunction

  // The prediction for counter c of end e; returns 0 when the model has none (then `known`
  // is 0 and the caller compares with another source).
  function longint unsigned predict(int c, int e, c2c_ref_model m, virtual c2c_probe_if pr[2],
                                    c2c_reg_agent ag, output bit known);
    bit clean;
    clean = !m.unpredicted_errors && (m.episodes[0] == 0) && (m.episodes[1] == 0);
    known = 1;
    case (what[c])
      P_MSG_IN:        return m.sent_msgs[e][vc[c]];
      P_SLOTS_IN:      return m.sent_slots[e][vc[c]];
      P_MSG_OUT:       return m.delivered[1-e][vc[c]];
      P_REPLAY:        if (!m.unpredicted_errors) return m.episodes[e] + 0;
      P_NACK_SENT:     if (!m.unpredicted_errors) return m.episodes[1-e] - m.nack_drops[1-e];
      P_NACK_RCVD:     if (!m.unpredicted_errors) return m.episodes[e] - m.nack_drops[e];
      P_TIMER:         if (m.inj_predicted || clean) return m.pred_timer[e];
      P_REPLAY_FLIT:   if (clean) return 0;
      P_CRC_ERR:       return pr[e].n_crc_err;
      P_DUP:           return pr[e].n_dup;
      P_RETRAIN:       return pr[e].n_retrain;
      P_INJ_CRC:       return ag.inj_kinds[gys_reg_pkg::INJ_FLIT_CRC];
      P_INJ_SEQ:       return ag.inj_kinds[gys_reg_pkg::INJ_SEQ];
      P_INJ_ACK_DROP:  if (ag.inj_repeat == 0) return ag.inj_kinds[gys_reg_pkg::INJ_ACK_DROP];
      P_INJ_NACK_DROP: return ag.inj_kinds[gys_reg_pkg::INJ_NACK_DROP];
      default:         ;
    endcase
    known = 0;
    return 0;
  endfunction

  task automatic snapshot(c2c_reg_agent ag, output longint unsigned v[]);
    ag.check_wr(16'h1004, 32'h2);
    v = new[what.size()];
    foreach (what[c]) begin
      logic [31:0] lo, hi;
      logic err;
      ag.rd(16'(16'h1200 + 8 * c), lo, err);
      if (err) $fatal(1, "%s: CNT_VAL[%0d] read gave PSLVERR", ag.name, c);
      ag.rd(16'(16'h1204 + 8 * c), hi, err);
      if (err) $fatal(1, "%s: CNT_VAL[%0d] high read gave PSLVERR", ag.name, c);
      v[c] = {hi[15:0], lo};
    end
  endtask

  task automatic check(c2c_reg_agent ag[2], c2c_ref_model m, virtual c2c_probe_if pr[2],
                       string name);
    longint unsigned v[2][];
    bit clean;
    int unsigned n;
    clean = !m.unpredicted_errors && (m.episodes[0] == 0) && (m.episodes[1] == 0);
    for (int e = 0; e < 2; e++) begin
      if (!programmed[e]) $fatal(1, "%s: counters of end %0d never programmed", name, e);
    end
    // Both ends read at once: the reads are the cost of the check
    fork
      snapshot(ag[0], v[0]);
      snapshot(ag[1], v[1]);
    join
    n = 0;
    for (int e = 0; e < 2; e++) begin
      foreach (what[c]) begin
        bit known;
        longint unsigned want;
        want = predict(c, e, m, pr, ag[e], known);
        if (!known) continue;
        n++;
        if (v[e][c] != want) begin
          $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the model predicts %0d", name,
                 e, c, what[c].name(), code[c], v[e][c], want);
        end
      end
      // Data flits: what one end sent the other received, when nothing was lost
      if ((index_of(P_TX_DATA) >= 0) && (index_of(P_RX_DATA) >= 0)) begin
        longint unsigned tx, rx;
        tx = v[e][index_of(P_TX_DATA)];
        rx = v[1-e][index_of(P_RX_DATA)];
        n++;
        if (clean ? (tx != rx) : (tx < rx)) begin
          $fatal(1, "%s: end %0d sent %0d data flits, end %0d received %0d", name, e, tx, 1 - e,
                 rx);
        end
      end
    end
    $display("%s: %0d counter values of %0d counters per end match the model", name, n,
             what.size());
  endtask
endclass
