Events
======

Every event output of every unit reaches the debug unit (counters, trace) and the register unit
(interrupt causes) through two structs of ``gys_evt_pkg``: ``evt_core_t`` (core clock) and
``evt_lane_t`` (lane clock; the receive-clock events of gys_pcs arrive there already crossed without
loss). Each field is a single-cycle pulse per event, except ``slots_in``, which carries the slot
count of the message accepted in that cycle, and ``fec_sym``, which carries the corrected symbols of
each physical lane in the cycle of a corrected flit (0 to 8). Codes are 9 bits, fixed at the largest
configuration (eight VCs, nine physical lanes): a code means the same event in every configuration,
and codes of absent VCs or lanes never fire.

Singletons
----------

=====  ====================  ==========  =====================================================
code   name                  source      meaning
=====  ====================  ==========  =====================================================
0x000  EVT_NONE              --          never fires (a counter selecting it stays at zero)
0x001  EVT_PACK_FLIT         flit_pack   flit body closed
0x002  EVT_PACK_TIMEOUT      flit_pack   partial flit closed by the flush timeout
0x003  EVT_CREDIT_REQ        credit      standalone credit flit requested
0x008  EVT_SB_TX_PKT         sb          sideband packet sent (resends included)
0x009  EVT_SB_RX_PKT         sb          CRC-good sideband packet received
0x00A  EVT_SB_CRC_ERR        sb          sideband packet dropped on a CRC error
0x00B  EVT_SB_RETRY          sb          sideband packet resent
0x00C  EVT_SB_TIMEOUT        sb          sideband retransmit timer expired
0x00D  EVT_SB_DOWN           sb          sideband retry limit reached
0x00E  EVT_SB_DUP            sb          duplicate sideband packet discarded
0x00F  EVT_SB_RMT_REQ        sb          far-end register access served here
0x010  EVT_SB_INJ_CRC        sb          injected sideband CRC error applied
0x011  EVT_SB_REPAIR_TX      sb          repair request sent
0x012  EVT_SB_REPAIR_RX      sb          repair request received
0x013  EVT_SB_WAKE_TX        sb          planned (low-power page, not built): low-power wake
                                         packet sent (resends not counted)
0x014  EVT_SB_WAKE_RX        sb          planned: low-power wake packet received with a good
                                         CRC (before its epoch is checked)
0x020  EVT_TX_DATA           replay      data flit sent on the lanes (first sending or replay)
0x021  EVT_TX_CTRL           replay      control flit sent on the lanes (null idle flits not
                                         counted)
0x022  EVT_REPLAY            replay      go-back-N replay that resends a flit on the lanes
0x023  EVT_REPLAY_FLIT       replay      data flit resent on the lanes (its SEQ was on them
                                         before)
0x024  EVT_TIMER_EXPIRY      replay      replay timer expired
0x025  EVT_NACK_SENT         replay      NACK flit sent on the lanes
0x026  EVT_NACK_RCVD         replay      NACK received
0x027  EVT_ACK_SENT          replay      standalone ACK flit sent on the lanes
0x028  EVT_INJ_CRC           replay      injected flit CRC error sent on the lanes
0x029  EVT_INJ_SEQ           replay      injected SEQ error sent on the lanes
0x02A  EVT_INJ_ACK_DROP      replay      standalone ACK flit suppressed
0x02B  EVT_INJ_NACK_DROP     replay      NACK flit suppressed
0x02C  EVT_RX_DATA           rx_check    data flit accepted in sequence (CRC-good, SEQ = E)
0x02D  EVT_RX_CTRL           rx_check    CRC-good control flit received
0x02E  EVT_CRC_ERR           rx_check    flit with a CRC error
0x02F  EVT_SEQ_GAP           rx_check    sequence gap
0x030  EVT_DUP               rx_check    duplicate data flit discarded
0x031  EVT_EPISODE           rx_check    error episode opened
0x032  EVT_BAD_CTRL          rx_check    bad control flit
0x033  EVT_BAD_SLOT          rx_check    bad slot code
0x034  EVT_SLOT_OVERFLOW     rx_check    credit overrun seen by the receive check
0x035  EVT_ALIGN_LOST        mlane       alignment lost
0x036  EVT_RETRAIN           train       retrain started
0x037  EVT_LANE_FAIL         train       a lane failed
0x038  EVT_LINK_DOWN         train       link taken down after repeated retrain failure
0x039  EVT_FEC_CORR          fec         corrected flit delivered to the receive check
                                         (``fec_corr``, the final verdict *corrected*)
0x03A  EVT_FEC_UNCORR        fec         uncorrectable flit delivered (``fec_uncorr``); the
                                         receive check counts it as a CRC error too
0x03B  EVT_INJ_FEC           fec         injected symbol errors applied: the injected flit's
                                         last row taken (``inj_fec``, ``o_inj_done``)
0x03C  EVT_FEC_UNC_IRQ       fec         uncorrectable flits reached FEC_CTRL.UNC_THRESH in
                                         the current window (``fec_unc_irq``, the error
                                         interrupt cause FEC_UNC)
=====  ====================  ==========  =====================================================

The flit events of the replay unit (TX_DATA, TX_CTRL, REPLAY, REPLAY_FLIT, NACK_SENT, ACK_SENT,
INJ_CRC, INJ_SEQ) count what the lanes carry: a flit counts when its last row is taken by the
lane side (gys_fec, then gys_mlane), from when no flush can discard it, one lane cycle after
that row. A flit decided and then discarded by a retrain's flush or by the lanes going down
(its rows not all taken) is not counted; a data flit among them holds a SEQ and is counted when
the replay after the retrain sends it, as a first sending on the lanes (TX_DATA, not
REPLAY_FLIT). A data flit is a resend (REPLAY_FLIT) when the lanes carried its SEQ before since
the link reset. EVT_REPLAY counts a go-back-N replay (NACK, timer or retrain) when its first
flit reaches the lanes as a resend. The flits the lanes never carried are always the newest
outstanding ones and a replay sends the oldest first, so these are exactly the replays that
resend at least one flit on the lanes; a replay whose flits were all discarded before the
lanes (the replay after a retrain that flushed every flit outstanding) counts none, and a
flush ends a replay, whose remaining flits belong to the replay after the retrain. The
injection events count the flit that carries the error, so an
injection whose flit is flushed is not counted; INJ_ACK_DROP and INJ_NACK_DROP, which suppress a
flit at the framer decision, count there. Events of flits on the lanes in the last lane cycle
before a link reset are lost with it.

The FEC events fire in FEC mode only, with the final verdict of a flit (a *drop* copy gives
none); FEC page, events and counters.

Groups
------

Per VC: code = 0x040 + 8 * group + VC. Per lane: code = 0x100 + 16 * group + lane (physical
lane, except BIP, deskew and AM_BAD, which are per logical lane).

=====  =====  ==================  ==========  ================================================
base   group  name                source      meaning
=====  =====  ==================  ==========  ================================================
0x040  0      MSG_IN              tx_qos      message accepted into the VC's ingress queue
0x048  1      SLOTS_IN            tx_qos      its slots (counts 1 to 5 per message)
0x050  2      FRAME_ERR           tx_qos      message dropped by the framing check
0x058  3      CREDIT_STALL        tx_qos      head message waits for credit (per cycle)
0x060  4      TOKEN_EMPTY         tx_qos      head message waits for tokens (per cycle)
0x068  5      INJ_POISON          tx_qos      injected poison applied
0x070  6      MSG_OUT             rx_buf      message delivered at the VC's master
0x078  7      RXB_OVERRUN         rx_buf      slots beyond the VC's grants dropped
0x080  8      RXB_LEN_ERR         rx_buf      received message longer than five slots
0x088  9      RXB_ABORT           rx_buf      cut-through: message ended by the abort beat (a
                                              flit holding part of it was bad, or a link reset
                                              lost its rest, after its egress began;
                                              ``o_evt_abort``, cut-through page)
0x100  0      HDR_ERR             pcs         sync-header error
0x110  1      LOCK_GAINED         pcs         block lock gained
0x120  2      LOCK_LOST           pcs         block lock lost
0x130  3      SKIP_INS            pcs         elastic buffer repeated a SKIP
0x140  4      SKIP_DEL            pcs         elastic buffer deleted a SKIP
0x150  5      EB_ERR              pcs         elastic buffer overflow or underflow
0x160  6      PRBS_ERR            pcs         PRBS checker error
0x170  7      BAD_BLK             mlane       bad control block
0x180  8      INJ_BIT_FLIP        pcs         injected lane bit error applied
0x190  9      BIP_ERR             mlane       BIP-8 error on a logical lane
0x1A0  10     DESKEW_OVF          mlane       deskew FIFO overflow, on each logical lane it
                                              names: while hunting the lanes too late, while
                                              aligned those whose FIFO is empty; none for an
                                              overflow that names no lane (lane format page,
                                              Deskew)
0x1B0  11     FEC_HIST            fec         corrected flit with k corrected symbols, index
                                              k - 1 (bins 0 to 7 for k = 1 to 8), with
                                              EVT_FEC_CORR
0x1C0  12     FEC_SYM             fec         corrected symbols the physical lane carried in a
                                              corrected flit (logical lane counts through the
                                              receive lane map): counts 0 to 8 per flit
0x1D0  13     AM_BAD              mlane       failed AM check on a logical lane (damaged AM
                                              taken, or an AM naming another lane or width)
0x1E0  14     LP                  train       planned (low-power page, not built): low-power
                                              events, index *k* the event kind (table below),
                                              not a lane
=====  =====  ==================  ==========  ================================================

Low-power group ``EVG_LP`` (planned, low-power page; codes 0x1E0 + *k*, lane domain, from
gys_train; none fires until the state is built):

=====  =====  ==============  ==========================================================
code   *k*    name            fires
=====  =====  ==============  ==========================================================
0x1E0  0      LP_REQ_SENT     this end started a CK_LP_REQ (first sending only)
0x1E1  1      LP_REQ_RCVD     a good CK_LP_REQ received
0x1E2  2      LP_ACC_SENT     this end started a CK_LP_ACC
0x1E3  3      LP_REF_SENT     this end started a CK_LP_REF (a refusal given)
0x1E4  4      LP_REF_RCVD     a CK_LP_REF for this end's request received
0x1E5  5      LP_WITHDRAW     this end withdrew its part of a handshake
0x1E6  6      LP_ENTRY        the state was entered (S_LP_IDLE reached)
0x1E7  7      LP_CYCLE        each lane cycle in S_LP_IDLE (counted, never traced)
0x1E8  8      LP_EXIT_MSG     exit, cause MSG (traffic queued here)
0x1E9  9      LP_EXIT_SW      exit, cause SW
0x1EA  10     LP_EXIT_SIG     exit, cause FAR_SIG (the far end's signal detect)
0x1EB  11     LP_EXIT_SB      exit, cause SB_WAKE (a sideband wake packet)
0x1EC  12     LP_EOT_MISS     receive side quiet without the far end's EOT
0x1ED  13     LP_UP           lanes up at the end of an exit
0x1EE  14     --              never fires
0x1EF  15     --              never fires
=====  =====  ==============  ==========================================================

SLOTS_IN and FEC_SYM are weighted: a counter on one of their codes adds the count of the cycle
(up to 5 and up to 8), any other code adds one per cycle it fires.

Trace groups
------------

``TRACE_MASK`` bit g enables capture of group g: 0 core singletons but the sideband's, 1 the
sideband singletons, 2 lane singletons 0x020-0x02B (transmit), 3 lane singletons 0x02C-0x034
(receive), 4 lane singletons 0x035-0x038 (training), 5 VC groups 0-5 (transmit side), 6 VC
groups 6-9 (receive side), 7 lane groups HDR_ERR, EB_ERR, PRBS_ERR, BAD_BLK, INJ_BIT_FLIP,
BIP_ERR, DESKEW_OVF, AM_BAD, 8 lane groups LOCK_GAINED and LOCK_LOST, 9 lane groups SKIP_INS and
SKIP_DEL, 10 lane singletons 0x039-0x03C (FEC); planned (low-power page): 11 the low-power
group ``EVG_LP`` but LP_CYCLE (``TRG_LP``). The sideband wake singletons 0x013 and 0x014 fall in
group 1 with the other sideband singletons. The FEC groups FEC_HIST and FEC_SYM are in no
trace group: they are counted and can trigger the trace (code compare) but are never captured
(the flit's corrected-symbol details follow from the counters; an entry's count field holds
at most 7).
