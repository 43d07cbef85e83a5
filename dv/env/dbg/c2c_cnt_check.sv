// c2c_cnt_check: the debug unit's event counters of both ends against the bench's own view.
// After every block reset, before the PHYs' transmit ready rises (so before the first flit),
// it programs every counter of each end (CNT_SEL) with a plan chosen by test, clears them and
// takes the lane models' counts; at the end of the test it takes a snapshot (DBG_CMD) and
// compares every CNT_VAL with its prediction. Sources: the reference model (messages and slots
// accepted per VC, messages delivered per VC, the NACK, replay and timer counts of the errors
// the test causes), the register agents (injections requested), and the lane models (flits
// entering each channel by kind, new and resent data flits, replay runs, retrains, and the
// receiver of the protocol page applied to those flits). A count with no prediction in a run
// (a fault the lane model cannot place in a flit, a link reset, a retrain) is set aside and
// listed with its reason; events the stimulus never causes (framing errors, bad control
// flits, overruns) must stay at zero. A receive count predicted from the far channel may lag
// it by the flits still between the channel entry and the receiving end's counters: at most
// the flits that fit in that latency (specification's stage budgets, the flit time).
class c2c_cnt_check;
  typedef enum int {
    P_MSG_IN,
    P_SLOTS_IN,
    P_MSG_OUT,
    P_FRAME_ERR,
    P_RXB_OVERRUN,
    P_PACK_FLIT,
    P_TX_DATA,
    P_TX_CTRL,
    P_REPLAY,
    P_REPLAY_FLIT,
    P_TIMER,
    P_NACK_SENT,
    P_NACK_RCVD,
    P_ACK_SENT,
    P_INJ_CRC,
    P_INJ_SEQ,
    P_INJ_ACK_DROP,
    P_INJ_NACK_DROP,
    P_RX_DATA,
    P_RX_CTRL,
    P_CRC_ERR,
    P_SEQ_GAP,
    P_DUP,
    P_EPISODE,
    P_BAD_CTRL,
    P_BAD_SLOT,
    P_SLOT_OVERFLOW,
    P_ALIGN_LOST,
    P_RETRAIN,
    P_LANE_FAIL,
    P_LINK_DOWN,
    P_RXB_ABORT  // cut-through only: planned by the cut-through tests (ct_plan)
  } pred_e;

  // Plans: which events come first, for the configurations with few counters.
  typedef enum int {
    PLAN_TRAFFIC,
    PLAN_CONTROL,
    PLAN_LINK,
    PLAN_INJECT,
    PLAN_LANES,
    PLAN_CT
  } plan_e;

  // Lane-model counts of one direction (c2c_lane_if), at the clear and at the check.
  typedef enum int {
    W_DATA,
    W_NEW,
    W_REPLAY_RUNS,
    W_CTRL,
    W_ACK,
    W_NACK,
    W_TRAININGS,
    W_TRAININGS_IDLE,
    W_LINK_INITS,
    W_UNTRACKED,
    W_BLOCK_HITS,
    W_NACK_HITS,
    W_RX_ACC,
    W_RX_CTRL,
    W_RX_CRC,
    W_RX_GAP,
    W_RX_DUP,
    W_RX_EPISODES,
    W_NUM
  } wire_e;

  int unsigned num_vcs;
  int unsigned num_counters;
  int unsigned num_lanes;
  string test;
  plan_e plan_sel;
  pred_e what[$];
  int unsigned vc[$];
  logic [8:0] code[$];
  bit programmed[2];
  longint unsigned base[2][W_NUM];
  realtime t_clear[2];  // when each end's counters were cleared
  bit hi_read[2];  // the snapshot read the high words of end e

  // A counter grows by at most MAX_INC per core cycle (the count field of an event), and the
  // core clocks of the bench run at 500 MHz (period 2 ns, ppm offsets only): MIN_CORE_PERIOD
  // bounds the core cycles since the clear from below with a margin of two.
  localparam int unsigned MAX_INC = (1 << gys_evt_pkg::EVT_CNT_W) - 1;
  localparam realtime MIN_CORE_PERIOD = 1ns;
  localparam real CNT_LO_RANGE = 4294967296.0;  // 2^32: values the low word holds alone

  // Latency from a flit's header block entering the channel (where the lane model counts the
  // flit) to its receive event in the counter value a snapshot latches, by stage, from the
  // specification: the rest of the flit (the flit time less one lane cycle: 32 blocks striped
  // over the width) and one SKIP inside it (lane format page); the channel model's delay of
  // the latest lane and its word register (the PHY's); the receive front end through deskew
  // at its latency budget, 12 core cycles (no stage page bounds the elastic buffer's phase;
  // the lane bench's latency test holds the lane path to the budget); the receive check from
  // the last row to its events (3 lane cycles); the lane events' crossing into the debug unit
  // (4 lane and 3 core cycles) and an event to the counter's low half (4 core cycles: debug
  // unit page); gys_replay's NACK_RCVD one lane cycle after the receive check's report (replay
  // page). Lane cycles at 390.625 MHz and core cycles at 500 MHz, CLK_TOL above the bench's
  // ppm offsets, so that the bound holds.
  localparam int unsigned FLIT_BLKS = gys_pkg::FLIT_W / gys_pkg::BLOCK_W;  // blocks of a flit
  localparam int unsigned WORD_W = 66;  // bits of a lane word
  localparam int unsigned RX_SKIP_IN_FLIT = 1;  // lane cycles
  localparam int unsigned RX_CHAN_REG = 1;  // lane cycles
  localparam int unsigned RX_FRONT_CORE = 12;  // core cycles
  localparam int unsigned RX_CHECK_LANE = 3;  // lane cycles
  localparam int unsigned DBG_XING_LANE = 4;  // lane cycles
  localparam int unsigned DBG_XING_CORE = 3;  // core cycles
  localparam int unsigned DBG_CNT_CORE = 4;  // core cycles
  localparam int NACK_RCVD_LANE = 1;  // lane cycles after the receive check's events
  localparam real LANE_PERIOD_NS = 2.56;
  localparam real CORE_PERIOD_NS = 2.0;
  localparam real CLK_TOL = 0.0005;
  // The width a direction runs at, from the lane model's flit headers during the snapshot:
  // at least GRID_MIN_FLITS headers, their mean spacing below GRID_TOL flit times (AM and
  // SKIP blocks add under 7 % at the bench's intervals, counting adds one flit at most).
  localparam longint unsigned GRID_MIN_FLITS = 8;
  localparam real GRID_TOL = 1.25;

  // The lane model's flit grid of one direction at one view.
  typedef struct {
    longint unsigned cycle;  // lane cycles of the transmitting end's clock
    longint unsigned flits;  // flit headers seen on logical lane 0
    bit data_mode;  // not training
  } grid_t;

  // Tests whose counters the bench cannot predict, with the reason (the bench page lists
  // them); "" for the others.
  static function string excluded(string t);
    case (t)
      "far_reset", "far_reset_stagger":
      return "block reset of one end alone: its counters restart, the far end's do not";
      "reg_loopback": return "near-end loopback: the looped flits never cross the lane model";
      "reg_credit_thresh", "sb_crc_inject": return "the test programs and clears counters itself";
      default: return "";
    endcase
  endfunction

  // Whether a run checks the counters: every test but the excluded ones; +nocounters turns
  // the check off.
  static function bit wanted();
    string t;
    if ($test$plusargs("nocounters")) return 0;
    if (!$value$plusargs("test=%s", t)) t = "linkup";
    return excluded(t) == "";
  endfunction

  static function plan_e plan_of(string t);
    if (ct_test(t)) return PLAN_CT;
    case (t)
      "crc_error", "ber", "nack_in_replay", "seq_wrap", "dbg_drain": return PLAN_LINK;
      "reg_inject", "reg_timer": return PLAN_INJECT;
      "latency", "linkup", "one_vc", "reg_flush", "dbg_hist_near", "dbg_hist_far", "sb_remote":
      return PLAN_CONTROL;
      "lane_death", "degrade", "degrade_status", "width_return", "join_late_within",
          "join_late_beyond", "am_watchdog", "am_watchdog_stuck", "death_in_replay", "clear_race",
          "sb_repair", "reg_repair", "reg_clear_failed", "dbg_race", "dbg_trace", "am_far":
      return PLAN_LANES;
      default: return PLAN_TRAFFIC;
    endcase
  endfunction

  function new(int unsigned cfg);
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg];
    num_counters = gys_cfg_pkg::NUM_COUNTERS_TAB[cfg];
    num_lanes = gys_cfg_pkg::NUM_LANES_TAB[cfg];
    if (!$value$plusargs("test=%s", test)) test = "linkup";
    plan_sel = plan_of(test);
    plan();
  endfunction

  function int index_of(pred_e p, int unsigned v = 0);
    foreach (what[i]) if ((what[i] == p) && (vc[i] == v)) return i;
    return -1;
  endfunction

  // One counter; an event already planned or a counter beyond the last is left out.
  function void add(pred_e p, int unsigned v = 0);
    logic [8:0] c;
    if ((what.size() >= num_counters) || (index_of(p, v) >= 0)) return;
    case (p)
      P_MSG_IN:        c = 9'h040 + 9'(v);
      P_SLOTS_IN:      c = 9'h048 + 9'(v);
      P_FRAME_ERR:     c = 9'h050 + 9'(v);
      P_MSG_OUT:       c = 9'h070 + 9'(v);
      P_RXB_OVERRUN:   c = 9'h078 + 9'(v);
      P_PACK_FLIT:     c = 9'h001;
      P_TX_DATA:       c = 9'h020;
      P_TX_CTRL:       c = 9'h021;
      P_REPLAY:        c = 9'h022;
      P_REPLAY_FLIT:   c = 9'h023;
      P_TIMER:         c = 9'h024;
      P_NACK_SENT:     c = 9'h025;
      P_NACK_RCVD:     c = 9'h026;
      P_ACK_SENT:      c = 9'h027;
      P_INJ_CRC:       c = 9'h028;
      P_INJ_SEQ:       c = 9'h029;
      P_INJ_ACK_DROP:  c = 9'h02A;
      P_INJ_NACK_DROP: c = 9'h02B;
      P_RX_DATA:       c = 9'h02C;
      P_RX_CTRL:       c = 9'h02D;
      P_CRC_ERR:       c = 9'h02E;
      P_SEQ_GAP:       c = 9'h02F;
      P_DUP:           c = 9'h030;
      P_EPISODE:       c = 9'h031;
      P_BAD_CTRL:      c = 9'h032;
      P_BAD_SLOT:      c = 9'h033;
      P_SLOT_OVERFLOW: c = 9'h034;
      P_ALIGN_LOST:    c = 9'h035;
      P_RETRAIN:       c = 9'h036;
      P_LANE_FAIL:     c = 9'h037;
      P_RXB_ABORT:     c = 9'h088 + 9'(v);
      default:         c = 9'h038;  // P_LINK_DOWN
    endcase
    what.push_back(p);
    code.push_back(c);
    vc.push_back(v);
  endfunction

  function void add_vcs(pred_e p);
    for (int v = 0; v < int'(num_vcs); v++) add(p, v);
  endfunction

  // The plan's events first (eight fit at TESTCHIP), then every other event, so that SOCKET's
  // 64 counters hold them all; the zero-predicted per-VC error counts fill the rest.
  function void plan();
    case (plan_sel)
      PLAN_CONTROL: begin
        add(P_TX_CTRL);
        add(P_RX_CTRL);
        add(P_ACK_SENT);
        add(P_PACK_FLIT);
        add(P_TX_DATA);
        add(P_RX_DATA);
        add_vcs(P_MSG_IN);
      end
      PLAN_LINK: begin
        add(P_REPLAY);
        add(P_REPLAY_FLIT);
        add(P_NACK_SENT);
        add(P_NACK_RCVD);
        add(P_CRC_ERR);
        add(P_EPISODE);
        add(P_DUP);
        add(P_SEQ_GAP);
      end
      PLAN_INJECT: begin
        add(P_INJ_CRC);
        add(P_INJ_SEQ);
        add(P_INJ_ACK_DROP);
        add(P_INJ_NACK_DROP);
        add(P_REPLAY);
        add(P_TIMER);
        add(P_NACK_SENT);
        add(P_NACK_RCVD);
      end
      PLAN_LANES: begin
        add(P_RETRAIN);
        add(P_TX_DATA);
        add(P_RX_DATA);
        add(P_REPLAY);
        add(P_REPLAY_FLIT);
        add(P_TX_CTRL);
        add(P_MSG_IN, 0);
        add(P_MSG_OUT, 0);
      end
      PLAN_CT: ct_plan();
      default: begin
        add_vcs(P_MSG_IN);
        add_vcs(P_MSG_OUT);
        add_vcs(P_SLOTS_IN);
        add(P_TX_DATA);
        add(P_RX_DATA);
      end
    endcase
    add_vcs(P_MSG_IN);
    add_vcs(P_SLOTS_IN);
    add_vcs(P_MSG_OUT);
    for (int p = P_PACK_FLIT; p <= P_LINK_DOWN; p++) add(pred_e'(p));
    add_vcs(P_FRAME_ERR);
    add_vcs(P_RXB_OVERRUN);
  endfunction

  // ---- Cut-through receive ----
  // The cut-through tests (ct_*): their aborts per VC first (eight fit at TESTCHIP with the
  // delivered messages and the link events of their flit errors).
  static function bit ct_test(string t);
    return (t.len() > 3) && (t.substr(0, 2) == "ct_");
  endfunction

  function void ct_plan();
    add_vcs(P_RXB_ABORT);
    add_vcs(P_MSG_OUT);
    add(P_CRC_ERR);
    add(P_NACK_SENT);
    add(P_REPLAY);
    add(P_EPISODE);
    add_vcs(P_MSG_IN);
  endfunction
  // ---- end cut-through receive ----

  static function void wire_now(virtual c2c_lane_if l, output longint unsigned w[W_NUM]);
    w[W_DATA] = l.data_flits_seen;
    w[W_NEW] = l.new_data_seen;
    w[W_REPLAY_RUNS] = l.replay_runs_seen;
    w[W_CTRL] = 0;
    for (int k = 1; k < 16; k++) w[W_CTRL] += l.ctrl_seen[k];
    w[W_ACK] = l.ctrl_seen[gys_pkg::CK_ACK];
    w[W_NACK] = l.ctrl_seen[gys_pkg::CK_NACK];
    w[W_TRAININGS] = l.trainings_seen;
    w[W_TRAININGS_IDLE] = l.trainings_idle;
    w[W_LINK_INITS] = l.link_inits_seen;
    w[W_UNTRACKED] = l.faults_untracked;
    w[W_BLOCK_HITS] = l.data_block_hits;
    w[W_NACK_HITS] = l.nacks_corrupted;
    w[W_RX_ACC] = l.rx_accepted;
    w[W_RX_CTRL] = l.rx_ctrl_good;
    w[W_RX_CRC] = l.rx_crc_err;
    w[W_RX_GAP] = l.rx_seq_gap;
    w[W_RX_DUP] = l.rx_dup;
    w[W_RX_EPISODES] = l.rx_episodes;
  endfunction

  // Bulk accesses back to back: the check's cost is its register accesses.
  task automatic fast(c2c_reg_agent ag, bit on, inout int unsigned saved);
    if (on) begin
      saved = ag.drv.back_to_back_pct;
      ag.drv.back_to_back_pct = 100;
    end else begin
      ag.drv.back_to_back_pct = saved;
    end
  endtask

  // Programs and clears end e's counters. Called with the PHYs' transmit ready low: no flit
  // has been sent since the block reset, so the lane models' counts start here too.
  task automatic setup(c2c_reg_agent ag, int e);
    int unsigned saved;
    programmed[e] = 0;
    fast(ag, 1, saved);
    for (int c = 0; c < what.size(); c++)
      ag.check_wr(16'(16'h1100 + 4 * c), 32'h1_0000 | 32'(code[c]));
    ag.check_wr(16'h1004, 32'h1);
    t_clear[e] = $realtime;
    fast(ag, 0, saved);
    programmed[e] = 1;
  endtask

  // The lane models' counts at the clear (both directions).
  function void take_base(virtual c2c_lane_if lane[2]);
    for (int d = 0; d < 2; d++) wire_now(lane[d], base[d]);
  endfunction

  function longint unsigned injections(c2c_reg_agent ag);
    longint unsigned n;
    n = ag.inj_repeat;
    for (int k = 0; k <= int'(gys_reg_pkg::INJ_POISON); k++) n += ag.inj_kinds[k];
    return n;
  endfunction

  // Injections other than single flit CRC errors and ACK or NACK suppressions, at either end.
  function bit crc_other_inj(c2c_reg_agent ag[2]);
    for (int e = 0; e < 2; e++) begin
      if (ag[e].inj_repeat != 0) return 1;
      for (int k = 0; k <= int'(gys_reg_pkg::INJ_POISON); k++) begin
        if ((k != int'(gys_reg_pkg::INJ_FLIT_CRC)) && (k != int'(gys_reg_pkg::INJ_ACK_DROP)) &&
            (k != int'(gys_reg_pkg::INJ_NACK_DROP)) && (ag[e].inj_kinds[k] != 0))
          return 1;
      end
    end
    return 0;
  endfunction

  // The prediction for counter c of end e; known is 0 with the reason when there is none;
  // at_least: the prediction is a lower bound; lag: -1, or the prediction counts flits of the
  // far channel as they enter it, and the event is counted lag lane cycles after the receive
  // check's events. t: what end e sent into its channel, r: what it received, both since the
  // clear. The transmit events count the framer's decisions: a retrain drops the flits in the
  // transmit pipeline after the framer counted them, so with a retrain the flits seen on the
  // wire bound those counts from below. An injected SEQ error sends a wrong SEQ, which the
  // SEQ-based counts of the wire would take for a replay.
  function longint unsigned predict(pred_e p, int unsigned v, int e, c2c_ref_model m,
                                    c2c_reg_agent ag[2], longint unsigned t[W_NUM],
                                    longint unsigned r[W_NUM], bit lanes_quiet, output bit known,
                                    output bit at_least, output int lag, output string why);
    bit inj;
    bit rx_exact;
    bit crc_exact;
    bit clean;
    bit seq_ok;
    bit far_seq_ok;
    inj = (injections(ag[0]) + injections(ag[1])) != 0;
    seq_ok = (ag[e].inj_kinds[gys_reg_pkg::INJ_SEQ] == 0) && (ag[e].inj_repeat == 0);
    far_seq_ok = (ag[1-e].inj_kinds[gys_reg_pkg::INJ_SEQ] == 0) && (ag[1-e].inj_repeat == 0);
    // The receiver model is exact when the lane model placed every fault in a flit itself;
    // the CRC errors also when the only injections are single flit CRC errors at the far end
    // (one CRC error each) and suppressed ACK or NACK flits (a flit not sent)
    crc_exact = (r[W_UNTRACKED] == 0) && (r[W_TRAININGS] == 0) && !crc_other_inj(ag);
    rx_exact = crc_exact && (r[W_BLOCK_HITS] == 0) && !inj;
    clean = !m.unpredicted_errors && (m.episodes[0] == 0) && (m.episodes[1] == 0) &&
        (m.timer_episodes[0] == 0) && (m.timer_episodes[1] == 0);
    known = 1;
    at_least = 0;
    lag = -1;
    why = "";
    case (p)
      P_MSG_IN: return m.sent_msgs[e][v];
      P_SLOTS_IN: return m.sent_slots[e][v];
      P_MSG_OUT: return m.delivered[1-e][v];
      P_RXB_ABORT: return m.aborted_msgs[1-e][v];
      P_FRAME_ERR, P_RXB_OVERRUN, P_BAD_CTRL, P_BAD_SLOT, P_SLOT_OVERFLOW: return 0;
      P_TX_DATA, P_TX_CTRL, P_ACK_SENT, P_NACK_SENT: begin
        at_least = (t[W_TRAININGS] != 0);
        case (p)
          P_TX_DATA: return t[W_DATA];
          P_TX_CTRL: return t[W_CTRL];
          P_ACK_SENT: return t[W_ACK];
          default: return t[W_NACK];
        endcase
      end
      P_REPLAY_FLIT: begin
        at_least = (t[W_TRAININGS] != 0);
        if (seq_ok) return t[W_DATA] - t[W_NEW];
        why = "injected SEQ errors";
      end
      P_INJ_CRC: return ag[e].inj_kinds[gys_reg_pkg::INJ_FLIT_CRC];
      P_INJ_SEQ: return ag[e].inj_kinds[gys_reg_pkg::INJ_SEQ];
      P_INJ_NACK_DROP: return ag[e].inj_kinds[gys_reg_pkg::INJ_NACK_DROP];
      P_INJ_ACK_DROP: begin
        if (ag[e].inj_repeat == 0) return ag[e].inj_kinds[gys_reg_pkg::INJ_ACK_DROP];
        why = "repeated injections";
      end
      P_PACK_FLIT: begin
        if (!seq_ok) why = "injected SEQ errors";
        else if (t[W_LINK_INITS] == 0) return t[W_NEW];
        else why = "link reset: flits in the packer and row FIFOs lost";
      end
      P_RX_DATA: begin
        if (!far_seq_ok) why = "injected SEQ errors at the far end";
        else if (r[W_LINK_INITS] == 0) begin
          lag = 0;
          return r[W_NEW];
        end else why = "link reset: flits in the replay buffer lost";
      end
      P_REPLAY: begin
        if ((t[W_TRAININGS] == 0) && seq_ok) return t[W_REPLAY_RUNS];
        if (!m.unpredicted_errors) return m.episodes[e] + m.timer_episodes[e];
        why = "retrain or SEQ injection with errors the model does not count";
      end
      P_TIMER: begin
        if (!m.unpredicted_errors) return m.timer_episodes[e] + m.pred_timer[e];
        why = "errors the model does not count";
      end
      P_NACK_RCVD: begin
        if ((r[W_UNTRACKED] == 0) && (r[W_BLOCK_HITS] == 0) && (r[W_TRAININGS] == 0) && !inj) begin
          lag = NACK_RCVD_LANE;
          return r[W_NACK] - r[W_NACK_HITS];
        end
        if (!m.unpredicted_errors) return m.episodes[e] - m.nack_drops[e];
        why = "NACK flits may meet faults the model does not place";
      end
      P_RX_CTRL: begin
        if (rx_exact) begin
          lag = 0;
          return r[W_RX_CTRL];
        end
        why = "faults the lane model does not place in a flit, injections or a retrain";
      end
      P_CRC_ERR: begin
        if (crc_exact) begin
          lag = 0;
          return r[W_RX_CRC] + r[W_BLOCK_HITS] + ag[1-e].inj_kinds[gys_reg_pkg::INJ_FLIT_CRC];
        end
        why = "random or lane faults, injections or a retrain";
      end
      P_EPISODE: begin
        if (rx_exact) begin
          lag = 0;
          return r[W_RX_EPISODES];
        end
        if (!m.unpredicted_errors) return m.episodes[1-e];
        why = "errors the model does not count";
      end
      P_SEQ_GAP, P_DUP: begin
        if (rx_exact) begin
          lag = 0;
          return (p == P_DUP) ? r[W_RX_DUP] : r[W_RX_GAP];
        end
        if (clean) return 0;
        why = "data flits hit by faults the lane model does not place";
      end
      P_RETRAIN: begin
        // Every retrain of an end trains its transmit lanes: none on its channel, none at the
        // end. The training phases on the wire do not give the retrain starts (a restart within
        // one phase, a phase at one end only before the link layer ran)
        if (t[W_TRAININGS] == 0) return 0;
        why = "the wire shows training phases, not retrain starts";
      end
      P_ALIGN_LOST, P_LANE_FAIL, P_LINK_DOWN: begin
        if (lanes_quiet) return 0;
        why = "lane faults or retrains";
      end
      default: why = "no prediction";
    endcase
    known = 0;
    return 0;
  endfunction

  // Whether a counter of end e may have reached 2^32 since the clear: the largest count the
  // elapsed time allows (core cycles bounded by MIN_CORE_PERIOD, MAX_INC each).
  function bit may_pass_lo(int e);
    real cycles;
    cycles = ($realtime - t_clear[e]) / MIN_CORE_PERIOD + 1.0;
    return (cycles * MAX_INC) >= CNT_LO_RANGE;
  endfunction

  // The snapshot of end e. The high words (counter bits 47:32) are read only when a counter
  // may have reached 2^32 since the clear; otherwise every counter of a correct design is
  // below 2^32, its high word zero, and the low word is the whole value. That relies on the
  // bound above and on the debug unit's own bench, which reads all 48 bits of every counter
  // (snapshots, clear from a random initial state, wrap): a top-level run checks which events
  // each counter counts, and a DBG access costs 8 to 12 APB cycles.
  task automatic snapshot(c2c_reg_agent ag, int e, output longint unsigned v[]);
    int unsigned saved;
    fast(ag, 1, saved);
    ag.check_wr(16'h1004, 32'h2);
    hi_read[e] = may_pass_lo(e);
    v = new[what.size()];
    foreach (what[c]) begin
      logic [31:0] lo, hi;
      logic err;
      ag.rd(16'(16'h1200 + 8 * c), lo, err);
      if (err) $fatal(1, "%s: CNT_VAL[%0d] read gave PSLVERR", ag.name, c);
      hi = '0;
      if (hi_read[e]) begin
        ag.rd(16'(16'h1204 + 8 * c), hi, err);
        if (err) $fatal(1, "%s: CNT_VAL[%0d] high read gave PSLVERR", ag.name, c);
      end
      v[c] = {hi[15:0], lo};
    end
    fast(ag, 0, saved);
  endtask

  function string cname(int c);
    if (what[c] inside {P_MSG_IN, P_SLOTS_IN, P_MSG_OUT, P_FRAME_ERR, P_RXB_OVERRUN, P_RXB_ABORT})
      return $sformatf("%s[%0d]", what[c].name(), vc[c]);
    return what[c].name();
  endfunction

  // The lane models' counts of both directions since the clear.
  function void wire_since_clear(virtual c2c_lane_if lane[2], output longint unsigned w[2][W_NUM]);
    for (int d = 0; d < 2; d++) begin
      wire_now(lane[d], w[d]);
      for (int i = 0; i < int'(W_NUM); i++) w[d][i] -= base[d][i];
    end
  endfunction

  static function grid_t grid_now(virtual c2c_lane_if l);
    grid_t g;
    g.cycle = l.cycle;
    g.flits = l.flits_seen;
    g.data_mode = l.data_mode;
    return g;
  endfunction

  // Flit time of one direction in lane cycles (32 blocks over the width): that of the width
  // the lane model saw the direction stream at from g0 to g1, with no training in between;
  // the configuration's full width (the shortest flit time) when the headers do not show one.
  // The flits in flight at g0 left the transmitter at that width too: a training lasts
  // hundreds of lane cycles, far longer than the receive latency, and sends no flit.
  function int unsigned flit_time(grid_t g0, grid_t g1, longint unsigned trainings0,
                                  longint unsigned trainings1);
    int unsigned full;
    int unsigned t;
    real mean;
    full = FLIT_BLKS / num_lanes;
    if (!g0.data_mode || !g1.data_mode || (trainings1 != trainings0) ||
        ((g1.flits - g0.flits) < GRID_MIN_FLITS))
      return full;
    mean = real'(g1.cycle - g0.cycle) / real'(g1.flits - g0.flits);
    t = full;
    while (((2 * t) <= FLIT_BLKS) && (mean >= real'(2 * t))) t = 2 * t;
    if ((mean < real'(t)) || (mean >= (GRID_TOL * real'(t)))) return full;
    return t;
  endfunction

  // The most flits of the channel l that can be between its entry and the receiving end's
  // counters at one moment, for an event counted extra lane cycles after the receive check's:
  // headers enter at least one flit time apart, so at most ceil(latency / flit time) of them
  // entered within the latency before that moment.
  function int unsigned in_flight(virtual c2c_lane_if l, int unsigned t_flit, int extra);
    int unsigned chan;
    real lane_cyc;
    real lat_ns;
    chan = 0;
    for (int p = 0; p < int'(gys_pkg::MAX_PHY); p++) begin
      int unsigned k;
      k = (l.skew_bits[p] + WORD_W * l.delay_words + WORD_W - 1) / WORD_W;
      if (k > chan) chan = k;
    end
    lane_cyc = real'(t_flit - 1 + RX_SKIP_IN_FLIT + chan + RX_CHAN_REG + RX_CHECK_LANE +
                     DBG_XING_LANE) + real'(extra);
    lat_ns = (lane_cyc * LANE_PERIOD_NS + real'(RX_FRONT_CORE + DBG_XING_CORE + DBG_CNT_CORE) *
              CORE_PERIOD_NS) * (1.0 + CLK_TOL);
    return int'($ceil(lat_ns / (real'(t_flit) * LANE_PERIOD_NS * (1.0 - CLK_TOL))));
  endfunction

  // The snapshot latches the counters while its DBG_CMD write is served, after the lane
  // models' counts w0 (taken as the write starts) and before w1 (taken after the reads, a
  // few microseconds later at SOCKET). Flits may still cross the channels in between: a
  // standalone credit or ACK flit, or a retrain and its CK_RESYNC. The transmit counts lead
  // the wire (the framer counts a flit before it enters the channel), so an exact one lies
  // between its predictions from w0 and from w1, equal on a quiet link, and a lower bound
  // holds from w0, the earlier view. The receive counts follow the wire: a flit counted in
  // w0 may still be inside the receiving end's pipeline at the latch, which comes after w0 by
  // an access time the specification does not give, so their prediction from w0 is lowered
  // by the flits that can be in flight at w0 (in_flight), and nothing is added to their
  // prediction from w1: every flit counted at the latch entered the channel before w1. A
  // count is set aside when either view has no prediction.
  task automatic check(c2c_reg_agent ag[2], c2c_ref_model m, virtual c2c_lane_if lane[2],
                       string name);
    longint unsigned v[2][];
    longint unsigned w0[2][W_NUM];
    longint unsigned w[2][W_NUM];
    grid_t g0[2];
    grid_t g1[2];
    int unsigned t_flit[2];
    bit lanes_quiet;
    bit quiet0;
    int unsigned n;
    int unsigned n_bound;
    int unsigned n_range;
    int unsigned n_lag;
    longint unsigned lag_max;  // the largest lag behind the first view seen, in flits
    string lag_where;
    string aside;
    string words;
    for (int e = 0; e < 2; e++) begin
      if (!programmed[e]) $fatal(1, "%s: counters of end %0d never programmed", name, e);
    end
    wire_since_clear(lane, w0);
    for (int d = 0; d < 2; d++) g0[d] = grid_now(lane[d]);
    // Both ends read at once: the reads are the cost of the check
    fork
      snapshot(ag[0], 0, v[0]);
      snapshot(ag[1], 1, v[1]);
    join
    wire_since_clear(lane, w);
    for (int d = 0; d < 2; d++) begin
      g1[d] = grid_now(lane[d]);
      t_flit[d] = flit_time(g0[d], g1[d], w0[d][W_TRAININGS], w[d][W_TRAININGS]);
      $display("%s: end %0d's channel: flit time %0d lane cycles, at most %0d flits %s %0d", name,
               d, t_flit[d], in_flight(lane[d], t_flit[d], 0),
               "between its entry and the receive counters of end", 1 - d);
    end
    for (int d = 0; d < 2; d++) begin
      string moved;
      moved = "";
      for (int i = 0; i < int'(W_NUM); i++) begin
        wire_e k;
        k = wire_e'(i);
        if (w[d][i] != w0[d][i])
          moved = {moved, $sformatf(" %s +%0d", k.name(), w[d][i] - w0[d][i])};
      end
      if (moved != "")
        $display("%s: lane model of end %0d's channel during the snapshot:%s", name, d, moved);
    end
    lanes_quiet = 1;
    quiet0 = 1;
    for (int d = 0; d < 2; d++) begin
      if ((w[d][W_TRAININGS] != 0) || (w[d][W_UNTRACKED] != 0)) lanes_quiet = 0;
      if ((w0[d][W_TRAININGS] != 0) || (w0[d][W_UNTRACKED] != 0)) quiet0 = 0;
    end
    n = 0;
    n_bound = 0;
    n_range = 0;
    n_lag = 0;
    lag_max = 0;
    lag_where = "";
    aside = "";
    for (int e = 0; e < 2; e++) begin
      foreach (what[c]) begin
        bit known0, known;
        bit at_least0, at_least;
        int lag0, lag;
        string why;
        longint unsigned want0, want;
        longint unsigned fly;
        want0 =
            predict(what[c], vc[c], e, m, ag, w0[e], w0[1-e], quiet0, known0, at_least0, lag0, why);
        want =
            predict(what[c], vc[c], e, m, ag, w[e], w[1-e], lanes_quiet, known, at_least, lag, why);
        if (!known0 || !known) continue;
        n++;
        // Flits of the far channel in flight at w0: end e has not counted them yet
        fly = 0;
        if (lag0 >= 0) begin
          fly = in_flight(lane[1-e], t_flit[1-e], lag0);
          if (fly > want0) fly = want0;
          n_lag++;
          if ((v[e][c] < want0) && ((want0 - v[e][c]) > lag_max)) begin
            lag_max   = want0 - v[e][c];
            lag_where = $sformatf("end %0d %s, at most %0d", e, cname(c), fly);
          end
        end
        if (at_least0 || at_least) begin
          n_bound++;
          if (v[e][c] < (want0 - fly)) begin
            $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the bench predicts %s%0d",
                   name, e, c, cname(c), code[c], v[e][c], "at least ", want0 - fly);
          end
        end else begin
          longint unsigned lo, hi;
          string span;
          lo   = ((want0 < want) ? want0 : want) - fly;
          hi   = (want0 < want) ? want : want0;
          span = "";
          if (lo != hi) begin
            n_range++;
            span = $sformatf(" to %0d (%0d in flight at w0, %0d during the snapshot)", hi, fly,
                             hi - lo - fly);
          end
          if ((v[e][c] < lo) || (v[e][c] > hi)) begin
            $fatal(1, "%s: end %0d counter %0d (%s, code 0x%03h): %0d, the bench predicts %0d%s",
                   name, e, c, cname(c), code[c], v[e][c], lo, span);
          end
        end
      end
    end
    // Every event of the list, planned or not (VC 0 for the per-VC ones): those the bench
    // cannot predict in this run, with the reason
    for (int e = 0; e < 2; e++) begin
      for (int p = P_MSG_IN; p <= P_LINK_DOWN; p++) begin
        bit known;
        bit at_least;
        int lag;
        string why;
        pred_e ev;
        ev = pred_e'(p);
        void'(predict(ev, 0, e, m, ag, w0[e], w0[1-e], quiet0, known, at_least, lag, why));
        if (known) begin
          void'(predict(ev, 0, e, m, ag, w[e], w[1-e], lanes_quiet, known, at_least, lag, why));
        end
        if (!known) aside = {aside, $sformatf(" end %0d %s (%s);", e, ev.name(), why)};
      end
    end
    if (n == 0) $fatal(1, "%s: no counter predicted", name);
    $display("%s: %0d counter values of %0d counters per end match the bench's predictions %s",
             name, n, what.size(),
             $sformatf("(%0d of them lower bounds, %0d ranges, %0d allowing for flits in flight)",
                       n_bound, n_range, n_lag));
    if (lag_where != "") begin
      $display("%s: largest receive count behind the first view: %0d flits (%s)", name, lag_max,
               lag_where);
    end
    if (hi_read[0] || hi_read[1]) words = "low and high (a count may have reached 2^32)";
    else words = "low only (no count can have reached 2^32 since the clear)";
    $display("%s: counter words read: %s", name, words);
    if (aside != "") $display("%s: events not predicted in this run:%s", name, aside);
  endtask
endclass
