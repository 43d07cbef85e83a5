// c2c_cnt_predict: the predictions of the link-layer events (MSG_IN to LINK_DOWN of the event
// list) for one counter of one end, from the reference model (messages and slots accepted per
// VC, messages delivered per VC, the NACK, replay and timer counts of the errors the test
// causes), the register agents (injections requested) and the lane models' view of both
// channels since the clear (c2c_cnt_wire: flits entering each channel by kind, new and resent
// data flits, replay runs, retrains, and the receiver of the protocol page applied to those
// flits). A count with no prediction in a run (a fault the lane model cannot place in a flit,
// a link reset, a retrain) is returned unknown with its reason. Called twice per counter at
// the end of a test; no per-cycle work.
class c2c_cnt_predict;
  // Set by a test that asks the transmit events to count what went on the lanes across its
  // retrains (Events page: a flit sent is a flit on the lanes): TX_DATA, TX_CTRL, ACK_SENT,
  // NACK_SENT and REPLAY_FLIT are then predicted exactly from the wire, not bounded, and
  // REPLAY from the replay runs as the sender starts them (W_REPLAY_STARTS: a resend after a new
  // flit, or one that goes back; the resync replay after a retrain skips the flits that the
  // far end's ACKs released meanwhile, which the SEQ gap alone would count twice).
  bit tx_wire_exact;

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
  // clear. The transmit events count the flits the lanes carried (a flit counts when its last
  // row is taken, events page), so a retrain's flush takes nothing from the wire counts; a
  // retrain still leaves them a lower bound only. A link reset has no prediction: a flit on
  // the lanes just before it loses its event with the reset, and a flit cut by it shows its
  // header to the lane model without counting. An injected SEQ error sends a wrong SEQ, which
  // the SEQ-based counts of the wire would take for a replay.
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
        at_least = (t[W_TRAININGS] != 0) && !tx_wire_exact;
        if (t[W_LINK_INITS] != 0) why = "link reset: flits on the lanes at the reset";
        else begin
          case (p)
            P_TX_DATA: return t[W_DATA];
            P_TX_CTRL: return t[W_CTRL];
            P_ACK_SENT: return t[W_ACK];
            default: return t[W_NACK];
          endcase
        end
      end
      P_REPLAY_FLIT: begin
        at_least = (t[W_TRAININGS] != 0) && !tx_wire_exact;
        if (t[W_LINK_INITS] != 0) why = "link reset: flits on the lanes at the reset";
        else if (seq_ok) return t[W_DATA] - t[W_NEW];
        else why = "injected SEQ errors";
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
        if (tx_wire_exact && seq_ok) return t[W_REPLAY_STARTS];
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
          lag = c2c_cnt_wire::NACK_RCVD_LANE;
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
endclass
