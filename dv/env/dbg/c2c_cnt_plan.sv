// c2c_cnt_plan: which events the counters of both ends select in a top-level test, and their
// codes (event list of the specification). The plan is chosen by test name when the
// environment is built: the test's own events first (those only that test can predict: the
// packer's flush timeout, the sideband, the per-VC waits, injections, the per-lane groups),
// then the events of its plan (the configurations with few counters take those first), then
// every other event of the link layer, until the counters are used up. No timing: the plan is
// fixed before the first block reset and read by the programming, the readout and the
// predictions (c2c_cnt_check, c2c_cnt_predict, c2c_cnt_expect).
class c2c_cnt_plan;
  int unsigned num_vcs;
  int unsigned num_counters;
  int unsigned num_phy;
  string test;
  plan_e plan_sel;
  pred_e what[$];
  int unsigned vc[$];  // VC or physical lane of the event, 0 for a singleton
  logic [8:0] code[$];

  // Tests whose counters the bench cannot predict, with the reason (the bench page lists
  // them); "" for the others.
  static function string excluded(string t);
    case (t)
      "far_reset", "far_reset_stagger", "block_reset_idle":
      return "block reset of one end alone: its counters restart, the far end's do not";
      "reg_loopback": return "near-end loopback: the looped flits never cross the lane model";
      // A link reset that the far end takes on a CK_INIT with its lanes up (no training) is
      // not seen by the lane model, whose counts go on from the old link.
      "link_disable", "enable_return", "enable_invert":
      return "far-end link reset without a training";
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

  // The cut-through tests (ct_*).
  static function bit ct_test(string t);
    return (t.len() > 3) && (t.substr(0, 2) == "ct_");
  endfunction

  static function plan_e plan_of(string t);
    if (ct_test(t)) return PLAN_CT;
    case (t)
      "crc_error", "ber", "nack_in_replay", "seq_wrap", "dbg_drain", "am_biterr", "am_biterr_fec":
      return PLAN_LINK;
      "reg_inject", "reg_timer": return PLAN_INJECT;
      "latency", "linkup", "one_vc", "reg_flush", "dbg_hist_near", "dbg_hist_far", "sb_remote":
      return PLAN_CONTROL;
      "lane_death", "degrade", "degrade_status", "width_return", "join_late_within",
          "join_late_beyond", "am_watchdog", "am_watchdog_stuck", "death_in_replay", "clear_race",
          "sb_repair", "reg_repair", "reg_clear_failed", "dbg_race", "dbg_trace", "am_far",
          "skew_beyond", "skew_depth", "repair_stale", "repair_stale_dead", "lane_return",
          "lane_return_sw", "clear_twice":
      return PLAN_LANES;
      default: return PLAN_TRAFFIC;
    endcase
  endfunction

  function new(int unsigned cfg);
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg];
    num_counters = gys_cfg_pkg::NUM_COUNTERS_TAB[cfg];
    num_phy = gys_cfg_pkg::NUM_LANES_TAB[cfg] + 1;
    if (!$value$plusargs("test=%s", test)) test = "linkup";
    plan_sel = plan_of(test);
    plan_own();
    plan_link();
  endfunction

  static function bit per_vc(pred_e p);
    return p inside {P_MSG_IN, P_SLOTS_IN, P_MSG_OUT, P_FRAME_ERR, P_RXB_OVERRUN, P_RXB_ABORT,
                     P_CREDIT_STALL,
                     P_TOKEN_EMPTY, P_INJ_POISON, P_RXB_LEN_ERR};
  endfunction

  static function bit per_lane(pred_e p);
    return p inside {P_HDR_ERR, P_LOCK_GAINED, P_LOCK_LOST, P_SKIP_INS, P_SKIP_DEL, P_EB_ERR,
                     P_PRBS_ERR, P_BAD_BLK, P_INJ_BIT_FLIP, P_AM_BAD, P_BIP_ERR,
                     P_DESKEW_OVF};
  endfunction

  // The event's code: singletons, per-VC groups 0x040 + 8 * group + VC, per-lane groups
  // 0x100 + 16 * group + lane.
  static function logic [8:0] code_of(pred_e p, int unsigned v);
    case (p)
      P_MSG_IN:        return 9'h040 + 9'(v);
      P_SLOTS_IN:      return 9'h048 + 9'(v);
      P_FRAME_ERR:     return 9'h050 + 9'(v);
      P_CREDIT_STALL:  return 9'h058 + 9'(v);
      P_TOKEN_EMPTY:   return 9'h060 + 9'(v);
      P_INJ_POISON:    return 9'h068 + 9'(v);
      P_MSG_OUT:       return 9'h070 + 9'(v);
      P_RXB_OVERRUN:   return 9'h078 + 9'(v);
      P_RXB_LEN_ERR:   return 9'h080 + 9'(v);
      P_RXB_ABORT:     return 9'h088 + 9'(v);
      P_HDR_ERR:       return 9'h100 + 9'(v);
      P_LOCK_GAINED:   return 9'h110 + 9'(v);
      P_LOCK_LOST:     return 9'h120 + 9'(v);
      P_SKIP_INS:      return 9'h130 + 9'(v);
      P_SKIP_DEL:      return 9'h140 + 9'(v);
      P_EB_ERR:        return 9'h150 + 9'(v);
      P_PRBS_ERR:      return 9'h160 + 9'(v);
      P_BAD_BLK:       return 9'h170 + 9'(v);
      P_INJ_BIT_FLIP:  return 9'h180 + 9'(v);
      P_BIP_ERR:       return 9'h190 + 9'(v);  // logical lane
      P_DESKEW_OVF:    return 9'h1A0 + 9'(v);  // logical lane
      P_AM_BAD:        return 9'h1D0 + 9'(v);  // logical lane
      P_PACK_FLIT:     return 9'h001;
      P_PACK_TIMEOUT:  return 9'h002;
      P_SB_TX_PKT:     return 9'h008;
      P_SB_RX_PKT:     return 9'h009;
      P_SB_CRC_ERR:    return 9'h00A;
      P_SB_RETRY:      return 9'h00B;
      P_SB_TIMEOUT:    return 9'h00C;
      P_SB_DOWN:       return 9'h00D;
      P_SB_DUP:        return 9'h00E;
      P_SB_RMT_REQ:    return 9'h00F;
      P_SB_REPAIR_TX:  return 9'h011;
      P_SB_REPAIR_RX:  return 9'h012;
      P_TX_DATA:       return 9'h020;
      P_TX_CTRL:       return 9'h021;
      P_REPLAY:        return 9'h022;
      P_REPLAY_FLIT:   return 9'h023;
      P_TIMER:         return 9'h024;
      P_NACK_SENT:     return 9'h025;
      P_NACK_RCVD:     return 9'h026;
      P_ACK_SENT:      return 9'h027;
      P_INJ_CRC:       return 9'h028;
      P_INJ_SEQ:       return 9'h029;
      P_INJ_ACK_DROP:  return 9'h02A;
      P_INJ_NACK_DROP: return 9'h02B;
      P_RX_DATA:       return 9'h02C;
      P_RX_CTRL:       return 9'h02D;
      P_CRC_ERR:       return 9'h02E;
      P_SEQ_GAP:       return 9'h02F;
      P_DUP:           return 9'h030;
      P_EPISODE:       return 9'h031;
      P_BAD_CTRL:      return 9'h032;
      P_BAD_SLOT:      return 9'h033;
      P_SLOT_OVERFLOW: return 9'h034;
      P_ALIGN_LOST:    return 9'h035;
      P_RETRAIN:       return 9'h036;
      P_LANE_FAIL:     return 9'h037;
      default:         return 9'h038;  // P_LINK_DOWN
    endcase
  endfunction

  function int index_of(pred_e p, int unsigned v = 0);
    foreach (what[i]) if ((what[i] == p) && (vc[i] == v)) return i;
    return -1;
  endfunction

  // One counter; an event already planned or a counter beyond the last is left out.
  function void add(pred_e p, int unsigned v = 0);
    if ((what.size() >= num_counters) || (index_of(p, v) >= 0)) return;
    what.push_back(p);
    code.push_back(code_of(p, v));
    vc.push_back(v);
  endfunction

  function void add_vcs(pred_e p);
    for (int v = 0; v < int'(num_vcs); v++) add(p, v);
  endfunction

  // Physical lanes first to last (the spare last); n lanes, or all of them.
  function void add_lanes(pred_e p, int unsigned n = 0);
    if ((n == 0) || (n > num_phy)) n = num_phy;
    for (int l = 0; l < int'(n); l++) add(p, l);
  endfunction

  // The test's own events, ahead of the link-layer plan. The tests that predict them, and
  // how, are listed with the predictions (c2c_cnt_expect) and on the bench page.
  function void plan_own();
    case (test)
      "reg_flush": begin
        add(P_PACK_TIMEOUT);
        add_lanes(P_BAD_BLK);
        add_lanes(P_EB_ERR);
      end
      "reg_inject": begin
        add(P_INJ_POISON, 0);
        add_lanes(P_INJ_BIT_FLIP, num_phy - 1);  // the lanes the test picks from
      end
      "reg_qos": begin
        add_vcs(P_TOKEN_EMPTY);
        add_vcs(P_CREDIT_STALL);
        add_vcs(P_RXB_LEN_ERR);
      end
      "sb_errors", "sb_stuck": begin
        add(P_SB_TX_PKT);
        add(P_SB_RX_PKT);
        add(P_SB_CRC_ERR);
        add(P_SB_RMT_REQ);
        add(P_SB_DOWN);
        add(P_SB_RETRY);
        add(P_SB_TIMEOUT);
        add(P_SB_DUP);
      end
      "sb_repair": begin
        add(P_SB_REPAIR_TX);
        add(P_SB_REPAIR_RX);
      end
      "reg_prbs": begin
        add_lanes(P_PRBS_ERR);
        add(P_SKIP_INS, 0);
        add(P_SKIP_DEL, 0);
        add_lanes(P_LOCK_LOST);
      end
      "lane_death": begin
        add_lanes(P_LOCK_LOST);
        add_lanes(P_LOCK_GAINED);
      end
      "am_biterr", "am_biterr_fec": begin
        // The failed AM checks and BIP errors of every logical lane (TESTCHIP's eight counters
        // hold its two lanes' and four link-layer events).
        add_lanes(P_AM_BAD, num_phy - 1);
        add_lanes(P_BIP_ERR, num_phy - 1);
      end
      "skew_beyond", "skew_depth": begin
        // The deskew overflows of every logical lane (the test reads them at link up).
        add_lanes(P_DESKEW_OVF, num_phy - 1);
      end
      "ct_len": begin
        add_vcs(P_RXB_LEN_ERR);
      end
      "retrain_counts": begin
        // The transmit events that a retrain under load must count as the lanes carry them
        add(P_TX_DATA);
        add(P_REPLAY_FLIT);
        add(P_REPLAY);
        add(P_TX_CTRL);
        add(P_NACK_SENT);
      end
      "linkup": begin
        add_lanes(P_LOCK_GAINED);
        add_lanes(P_LOCK_LOST);
        add_lanes(P_HDR_ERR);
        add_lanes(P_EB_ERR);
        add_lanes(P_SKIP_INS);
        add_lanes(P_SKIP_DEL);
      end
      default: ;
    endcase
  endfunction

  // The plan's link-layer events first (eight fit at TESTCHIP), then every other event, so
  // that SOCKET's 64 counters hold them all in a test without events of its own; the
  // zero-predicted per-VC error counts fill the rest.
  function void plan_link();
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
      PLAN_CT: begin
        // Their aborts per VC first (eight fit at TESTCHIP with the delivered messages and the
        // link events of their flit errors).
        add_vcs(P_RXB_ABORT);
        add_vcs(P_MSG_OUT);
        add(P_CRC_ERR);
        add(P_NACK_SENT);
        add(P_REPLAY);
        add(P_EPISODE);
        add_vcs(P_MSG_IN);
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
    for (int p = P_PACK_FLIT; p <= CNT_LINK_LAST; p++) add(pred_e'(p));
    add_vcs(P_FRAME_ERR);
    add_vcs(P_RXB_OVERRUN);
  endfunction

  function int unsigned size();
    return what.size();
  endfunction

  // Whether counter c carries one of the tests' own events.
  function bit own(int c);
    return what[c] >= CNT_OWN_FIRST;
  endfunction

  function string cname(int c);
    if (per_vc(what[c]) || per_lane(what[c])) return $sformatf("%s[%0d]", what[c].name(), vc[c]);
    return what[c].name();
  endfunction
endclass
