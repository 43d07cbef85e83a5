gys_train: lane initialization and link control
================================================

``gys_train`` runs in the lane clock. It trains the physical lanes of one direction pair,
negotiates the transmit width and lane map, builds the receive map, keeps the lanes up,
retrains them on the causes of the protocol page (Training) and drives the link reset. The
ports are those of the interfaces page (gys_train); this page gives the microarchitecture.

Files and hierarchy
-------------------

===========================  ===============================================================
File (rtl/train/)            Content
===========================  ===============================================================
``gys_train.sv``             top: lane trackers, set status, maps, causes, FSM, fail reason
``gys_train_lane.sv``        receive tracker of one physical lane (NUM_LANES + 1 instances)
``gys_train_txmap.sv``       transmit width and logical-to-physical map, three stages
``gys_train_rxmap.sv``       receive map and width from the TS2 numbering, two stages
``gys_train_bip.sv``         BIP error monitor per logical lane
``gys_train_pkg.sv``         link state encoding and fixed timer lengths of the three modules
                             below
``gys_train_fsm.sv``         link state machine: next state, failed lanes, retrain count,
                             link down, link disable, far-end reset pulse, transmit modes,
                             outputs; instantiates the two modules below
``gys_train_tmr.sv``         timers: phase (link reset, hold, drain), TS2 mode, join hold and
                             numbering wait, attempt timer, alignment watchdog; expiry flags
``gys_train_fail.sv``        attempt restarts, retrain cause in S_UP, new lane failures by
                             cause, cause code of the last retrain
``gys_train_ctl.sv``         fail reports for the sideband, return to full width, lane-state
                             generations, far-end return, far-end request filter
``gys_train_fec.sv``         FEC negotiation: this end's offer, the link's FEC mode, the far
                             end's offer (section FEC negotiation)
``train.f``                  file list in compile order
===========================  ===============================================================

Parameters: ``NUM_LANES`` (a power of two, 2 to ``MAX_LANES``; checked at elaboration in every
module) and ``CFG_ID`` (compared with the configuration identity of every received TS). The
physical lanes are ``0..NUM_LANES``; lane ``NUM_LANES`` is the spare. SOCKET (8 lanes, widths
x8/x4/x2/x1) and TESTCHIP (2 lanes, widths x2/x1) both elaborate; the widest width is always
x ``NUM_LANES``. No RAM. Every input is in the lane clock except ``i_phy_sig_det`` (PHY signal
detect, asynchronous), which passes a ``gys_sync`` of two stages.

Lane sets
---------

* *Enabled*: ``i_cfg.lane_enable``.
* *Failed*: ``o_lane_failed``, kept by the FSM. A failed lane is excluded from training in both
  directions (off: ``LTX_OFF``, or ``LTX_WAIT`` while its reason waits on the far end, section
  Return to full width; not in the good receive set, not usable for transmit). The set is
  cleared by link reset (block reset, transmit ready drop, link down, link disable, no lane
  left to train, a far end's FEC offer changed in a retrain) and by ``i_clear_failed``; single
  lanes leave it by a return to full width or a far-end return (sections below). Each failed
  lane carries its reason in ``o_lane_fail_reason`` (section Failure reason).
* *Training* lanes: enabled and not failed.
* *Ready* (per lane, receive side): block lock and ``READY_CNT`` = 4 good TS in a row from the
  same far-end physical lane since the attempt start.
* *Good receive set* ``o_tx_ts_rx_good``: bit *p* set when a ready training lane receives TS
  whose ``phy_lane`` field is *p* (far-end numbering, so crossed wiring is allowed). It follows
  the ready lanes in the lock and join states and is frozen from the settle state on; it is
  cleared at each attempt start.
* *Far-end good set*: the ``rx_good`` field of the last good TS of each ready lane, ANDed over
  the ready lanes (a lane that the far end stops reporting is never used). Once any ready lane
  has received TS2 the AND is taken over the lanes that have received TS2 only: the far end's
  set is frozen when it sends TS2, while lanes with a longer path may still deliver its older
  TS1 with a smaller set (lane skew would otherwise lose a lane at the join end).
* *Transmit used* and *receive used*: the lanes of the transmit map and of the latched receive
  map.

Per-lane tracker (gys_train_lane)
---------------------------------

A received TS is *good* when ``i_rx_ts_valid`` is set, ``i_rx_ts_inv`` is clear, the pattern
is ``TS_PATTERN``, the type is TS1 or TS2 of either kind (TS1F and TS2F are a TS1 and a TS2
that offer FEC: ``gys_pkg::is_ts1``, ``is_ts2``), ``cfg_id`` equals ``CFG_ID`` and ``phy_lane``
is at most ``NUM_LANES``; any other valid TS is *bad* and restarts the counts.

* Readiness count (0..4), cleared at each attempt start, by a bad TS and by loss of lock.
* TS2 count of identical (``log_lane``, ``width``) in a row, 0..16: ``o_ts2_ok`` at 16 (the
  protocol page's "16 consistent TS2 received"), ``o_ts2_join`` at 4 (the far end has
  settled). A good TS1 clears it; ``o_ts2_seen`` remembers a TS2 since the attempt start, so a
  later TS1 means the far end restarted its attempt.
* Polarity: in the lock and join states, ``INV_CNT`` = 4 inverted TS in a row flip
  ``o_rx_invert``; then TS are ignored for ``POL_HOLD`` = 64 cycles while the PCS applies the
  inversion and the descrambler resynchronizes (58 bits). The inversion is kept across
  retrains and link resets (it is a property of the wiring) and cleared by block reset only.
* Silent lane: block lock held for ``SILENT_CYCLES`` = 128 cycles without any TS (also
  inverted or malformed) since the attempt start. The far end sends TS1 on every lane it
  trains from its hold state on, and LIDLE (``LTX_OFF``) on the lanes it has failed, so a
  silent lane is one the far end has taken out.
* The far end's AM interval: the ``am_int`` field of the last good TS2 (``o_ts2_am_int``).
* TS1 of either polarity (``o_ts1_any_pulse``): a TS1 that passes the checks above but the
  polarity, outside the polarity hold; ``o_ts_lsg`` is the generation of the last TS of either
  polarity. Only the far-end return uses them (section Far-end return).
* The far end's FEC offer: whether the last good TS was TS1F or TS2F (``o_ts_fec``,
  ``gys_pkg::ts_fec_offer``).
* All outputs are registered: one cycle from the TS block (``o_ready`` also falls with
  ``i_rx_locked``).

Transmit width and map (gys_train_txmap)
----------------------------------------

Input at the end of the join hold: *usable* = far-end good set AND training AND ready (a lane
whose receive side did not become ready is failed at that moment, so both directions leave it
out). Three register stages:

1. capture the usable set;
2. rank of each physical lane among the usable lanes in physical order (prefix count over at
   most nine bits) and the usable count;
3. width = the largest ``2^c`` (``c`` up to log2 ``NUM_LANES``) not above the count; physical
   lane *p* is used when usable and its rank is below the width; its TS2 logical number is the
   rank, ``LANE_UNUSED`` otherwise; ``o_tx_map[i]`` is the OR of the physical numbers selected
   by a one-hot compare (rank = *i*), ``LANE_UNUSED`` for *i* at or above the width.

So logical lane *i* is on the *i*-th usable physical lane and the spare, the last physical
lane, replaces any failed lane; with fewer usable lanes than ``NUM_LANES`` the width degrades
to the next power of two. No usable lane (``o_none``) restarts the attempt.

Receive map (gys_train_rxmap)
-----------------------------

Evaluated every cycle over the training lanes with ``o_ts2_ok``. Stage 1 registers, for each
logical lane *l*, the one-hot set of physical lanes whose TS2 carry *l*, and flags a number at
or above ``NUM_LANES`` (other than ``LANE_UNUSED``). Stage 2 takes the width from the lane
carrying logical lane 0 and reports *consistent* when every numbered lane reports that width,
the width is supported, logical lanes below the width are each on exactly one lane and no
logical lane at or above the width is seen. The map and width are latched into ``o_rx_map``
and ``o_rx_width`` when the FSM leaves S_TS2, and held until the next latch.

With them ``gys_train`` latches the far end's AM interval: the ``am_int`` field (units of 32
data blocks) of the TS2 on the physical lane that carries logical lane 0, given to gys_mlane's
deskew as ``o_rx_am_interval`` for its AM timeout and its first AM position. Each end sends its
own ``AM_INTERVAL`` (taken at its link reset) in every TS, so the ends may run different
intervals; the deskew handles every pair the register allows (the AM timeout counter holds
twice the largest interval plus the margin), so no combination fails training. A far end that
changes its interval does so at its link reset, which retrains this end and latches the new
value.

FEC negotiation (gys_train_fec)
-------------------------------

The FEC page (FEC mode in the block) fixes the rule; this is how the unit applies it. Outputs
``o_fec_offer`` (to gys_mlane), ``o_fec_mode`` (the link's mode, to gys_mlane and, at the top
level, gys_fec, gys_rx_check and gys_flit_pack) and ``o_fec_far_offer`` (status), all
registers.

* Offer: ``i_cfg.fec_req`` is taken in every cycle of S_RESET (a link-reset field), so the
  offer is the request of the last link reset and holds through every retrain. gys_mlane sends
  TS1F/TS2F instead of TS1/TS2 while it is set; in S_RESET the lanes send LIDLE, so no TS ever
  carries a half-changed offer.
* Far end's offer per physical lane: the tracker's ``o_ts_fec`` (last good TS).
* Mode: decided when the FSM latches the receive map (``o_rx_latch``, S_TS2 to S_TS2_DONE):
  FEC on when this end's offer is set and every physical lane of the new receive map has the
  far end's offer. Those lanes have 16 identical TS2 in a row (``o_ts2_ok``; a TS1 clears the
  count), so their last good TS is a TS2: this is the page's "every lane of the receive map
  received the far end's offer in its last TS2". The mode register is set one cycle after the
  latch (in S_TS2_DONE), before the lanes enter data mode. It is decided at every latch until
  the lanes have been up once since the link reset, then holds (a retrain keeps it) until the
  next S_RESET, which clears it.
* Why at the latch and not at lanes up: each end enters data mode on its own schedule and
  comes up when its deskew has aligned on the far end's first AM, so the two ends' lanes-up
  cycles differ by up to the difference of their S_TS2_DONE entries (tens of lane cycles).
  A mode that changed at lanes up would let the end that comes up first decode, in FEC mode,
  the framer-form null idle flits the other end still sends (a framer-form null flit decodes
  to all zeros, whose CRC fails: a CRC error and a NACK in the first cycles of every link),
  and send line-form null flits that the other end, once up, would still check in the other
  mode. Decided at the latch, the mode is in place at each end before its first data block
  leaves (data mode starts ``TS2_TX_CYCLES`` after the latch) and before its deskew delivers
  the first row (the deskew is enabled only from the latch on), so every flit of the link is
  sent and received in one mode at both ends. The link layer starts only at lanes up and the
  mode is stable from then on, so gys_flit_pack, gys_replay and gys_rx_check never see it
  change while they hold a flit.
* Far end's offer (status): captured at each latch over the lanes of the new receive map and
  given to ``o_fec_far_offer`` in every cycle the lanes are up; zero from the block reset until
  the first lanes up, then the value of the training that last brought the lanes up.
* Changed far-end offer: the far-end offer of the latch that decided the mode is kept (the
  *deciding* offer, cleared in S_RESET). At a latch after the lanes have been up since the link
  reset (a retrain), a far-end offer on the new map that differs from the deciding one sets
  ``o_fec_reset`` (to gys_train_fsm) for one cycle, one cycle after the latch. It is a
  register, for 390.625 MHz: the comparison only lengthens the path into the mode register by
  one gate, and the state machine takes the request from a flop. gys_train_fsm then goes from
  S_TS2_DONE to S_RESET, the same override as the other link restarts (no lane left, a
  transmit ready drop, the link disable): ``o_link_rst_n`` low, the failed set and the retrain
  count cleared, the mode cleared, the offer latched again. It is neither a retrain nor a link
  down (no ``o_evt_retrain``, no ``o_evt_link_down``, no sticky flag); ``o_retrain_cause``
  becomes FAR_FEC (the far end changed its FEC offer), which nothing else loads: a far end that
  restarts with its offer unchanged is a retrain of its own cause (FAR_TS1 for its TS1 on a
  lane in use), so software tells the two apart.
* Assertions: the offer changes only after an S_RESET cycle; the mode needs the offer, changes
  only at S_RESET or at a latch before the first lanes up, and never while the lanes are up;
  a latch happens with the lanes down and at least one lane in the map; ``o_fec_reset`` is a
  single-cycle pulse exactly one cycle after a retrain's latch with a changed far-end offer,
  with the lanes down, and the state machine takes it in S_TS2_DONE to S_RESET without a
  retrain event; a set mode has a set deciding offer; the cause is FAR_FEC after it, and
  becomes FAR_FEC only after it.

A far end's link reset reaches this end as a retrain (the far end's lanes go LIDLE, this end
loses alignment), and as ``i_far_reset`` once the link-init flit of the far end arrives, which
resets this end's link layer only: this end does not pass S_RESET for it. A far end that
changed its offer at its link reset (its software changed ``FEC_CTRL.REQ``, or its block reset
put it back to 0) decides a new mode at its training. This end, in its retrain, sees the new
offer at its receive-map latch and takes the link reset above, so the FEC page's rule holds: a
far end that changed its offer went through a link reset, which resets this end's link as
well. Ordering: this end's latch needs 16 identical TS2 from the far end, so the far end is in
S_TS2 or later of its first training; it cannot come up, since this end never enters data mode
in that attempt. Once this end's lanes go LIDLE (S_RESET) and then TS1 (S_HOLD), the far end
restarts (TS1 after TS2, or its alignment watchdog) and, its lanes never having been up since
its link reset, decides again at its next latch. This end's training after its link reset is a
first one, so it decides too and checks nothing: both ends decide with the same two offers and
no further link reset follows. The cost is one link reset and one training at this end, about
220 lane cycles more than the retrain alone in the lane bench. A retrain with the far end's
offer unchanged (the far end's link reset kept the request, or there was none) compares equal
and keeps the mode and the link layer's state.

Link states (gys_train_fsm, gys_train_tmr, gys_train_fail)
----------------------------------------------------------

``o_state`` gives the encoding. Transmit mode is per lane: training lanes as listed, failed
and disabled lanes ``LTX_OFF`` (except in link reset, where every enabled lane sends LIDLE); a
failed enabled lane whose reason is NO_TRAIN or FAR_REQ is sent as ``LTX_WAIT`` instead of
``LTX_OFF`` (the state machine takes the wait flags from the reason register into its mode).

=====  ============  ==============================================  ==========================
Code   State         Lanes transmit                                  Leaves when
=====  ============  ==============================================  ==========================
0      S_RESET       LIDLE on enabled lanes; ``o_link_rst_n`` low    transmit ready high on all
                                                                     enabled lanes for
                                                                     ``LINK_RST_CYCLES``
1      S_HOLD        TS1; receive trackers held clear                ``HOLD_CYCLES``
2      S_LOCK        TS1                                             a training lane ready
3      S_JOIN        TS1; join hold timer runs                       join end (below)
4      S_SETTLE      TS1; transmit map computed                      map valid (3 cycles)
5      S_TS2         TS2 with logical numbers and width              receive map consistent
6      S_TS2_DONE    TS2; ``o_rx_align_en`` set, receive map held    ``TS2_TX_CYCLES`` in TS2
7      S_ALIGN       data on the map, LIDLE on other training lanes  ``i_rx_aligned``
8      S_UP          data; ``o_lanes_up``, ``o_tx_up``               a retrain cause
9      S_DRAIN       data; ``o_retrain``, ``o_tx_up`` set            ``DRAIN_CYCLES``, to S_HOLD
=====  ============  ==============================================  ==========================

Join end, from S_JOIN: every training lane that is not silent is ready and the far end
reports every such lane good for transmit; or the join hold (``join_hold`` cycles since the
first ready lane) expires; or a ready lane has seen four identical TS2 (the far end has
settled its width and frozen its good set, so waiting longer changes nothing). Leaving the
silent lanes out matters after a lane failure seen by one end only: the other end still
counts that lane as a training lane, and without the rule both ends would wait for the whole
join hold. This is the join hold of the
SpaceFibre node core user guide (section 10) as the protocol page restates it, extended to
both directions: a late lane joins if it becomes ready in either direction within the hold.

Restarts of an attempt (to S_HOLD, or to S_RESET when no training lane is left: below):

* S_HOLD with no training lane; S_SETTLE with no usable transmit lane;
* S_TS2, S_TS2_DONE, S_ALIGN: a TS1 after a TS2 on a training lane (the far end restarted);
* S_SETTLE, S_TS2, S_TS2_DONE: lock lost on a lane ready in this attempt (the lane fails);
* S_TS2: the far end's numbering not consistent within the larger of ``join_hold`` and
  ``TS2_WAIT_MIN`` = 256 cycles;
* S_ALIGN: alignment watchdog (``watchdog`` cycles not aligned), or lock lost on a receive
  lane in use (the lane fails);
* S_SETTLE to S_ALIGN: a failed lane taken back by a far-end return (section Far-end return),
  or a change of the enabled lanes (section Enabled lanes);
* any training state: attempt timer (``init_timeout`` cycles since the attempt start) expired;
  the training lanes without block lock fail (reason "no lock").

Lanes fail: lock lost on a receive lane in use (S_ALIGN, S_UP); lock lost on a lane that was
ready in this attempt (S_SETTLE, S_TS2, S_TS2_DONE, with a restart); lock lost on any training
lane in S_HOLD, S_LOCK and S_JOIN during a retrain (without a restart, so that the join ends
without waiting for the lane; in the first training such a lane may relock and still join
within the join hold); BIP errors over ``bip_thresh`` in one AM interval (S_UP); no lock at
the attempt timeout; not ready at the join end.

No lane left to train: when the training set after the failures of the cycle is empty (every
enabled lane failed, no ``i_clear_failed`` in that cycle) in any training state (S_HOLD to
S_ALIGN) or at the end of S_DRAIN, the next state is S_RESET whatever the other terms, and the
failed set clears as at any link reset. This covers the NO_LOCK failures at the end of S_HOLD
that take the last lanes (a spare that lost its lock before the drain started, while not in
use, fails only there), lock losses in S_LOCK and S_JOIN of a retrain, the failures at the
join end and at the attempt timeout, and software or far-end failures of the last training
lanes. An attempt without a lane could only end at the attempt timer (``init_timeout``), while
the far end, up or training on the same wires, receives this end's repair requests for lanes
that both ends will train again after that reset. The move is neither a retrain nor a link
down: no retrain event, no link-down flag or event, the retrain count restarts from zero as at
any link reset. The retrain cause keeps its rules (a restart condition of the same cycle loads
its code, otherwise the cause of the last retrain stays). ``i_link_disable`` and a transmit
ready drop lead to S_RESET anyway and keep their own effects (cause LINK_DISABLE, the
transmit-ready sticky flag). Software that fails every training lane (``i_force_fail``) thus
causes a link reset, which clears its failures with the others: software failures last until
the software clear or the next link reset (Lane sets), and a lane software wants kept out
while no other lane is left has to be disabled in ``lane_enable``. With lanes up, every lane
failed in S_UP still drains the current flit first, then resets.

Failure reason
--------------

The FSM gives its new failures split by cause (``o_fail_no_lock``, ``o_fail_no_train``,
``o_fail_lost``, ``o_fail_bip``, ``o_fail_num``, ``o_fail_align``, ``o_fail_sw``,
``o_fail_far``; their OR is the term added to the failed set) and its next failed set
(``o_failed_nxt``). ``gys_train`` loads the reason register of a lane from these terms in the
same clock edge that sets its failed bit, keeps it while the lane stays failed (the first
reason wins) and clears it in the edge the failed bit clears (link reset, software clear,
return to width, far-end return), so ``o_lane_fail_reason[p]`` is nonzero exactly when
``o_lane_failed[p]`` is high. The codes are ``gys_pkg::lane_fail_e`` (4 bits).

===========  =====  ==========================================================================
name         code   set when the lane fails by
===========  =====  ==========================================================================
NONE         0      (not failed)
NO_LOCK      1      no block lock: at the attempt timeout, at the join end, or at the end of
                    S_HOLD in a retrain
NO_TRAIN     2      block lock but not ready (TS exchange not done) at the join end
BIP          3      errored BIP-8 bits of one AM interval over ``bip_thresh`` (S_UP)
LOCK_LOST    4      lock lost: ready lane in S_SETTLE, S_TS2, S_TS2_DONE; lane in use in
                    S_ALIGN, S_UP; training lane in S_DRAIN or in S_HOLD, S_LOCK, S_JOIN of a
                    retrain
SIG_LOST     5      NO_LOCK or LOCK_LOST while the synchronized signal detect is low
ALIGN        6      a lane in use named by gys_mlane's deskew at two alignment losses in a
                    row (S_UP), or named at a watchdog expiry in S_ALIGN
NUM_TIMEOUT  7      S_TS2, numbering wait expired: a ready training lane whose TS2 numbering
                    is not consistent (``o_ts2_ok`` low), provided some training lane is not
                    in that set (otherwise the attempt only restarts)
SW_FORCE     8      ``i_force_fail``
FAR_REQ      9      ``i_far_fail_valid`` with ``i_far_fail_lane``
===========  =====  ==========================================================================

When several causes fail a lane in one cycle the order is SIG_LOST, LOCK_LOST, NO_LOCK, BIP,
NO_TRAIN, ALIGN, NUM_TIMEOUT, SW_FORCE, FAR_REQ. Timing of SIG_LOST: gys_pcs synchronizes
signal detect into the receive clock, drops block lock and passes the lock status through its
own crossing before ``i_evt_lock_lost`` or ``i_rx_locked`` change here, which takes longer
than the two stages of the signal-detect synchronizer here; a signal loss is therefore visible
when the lock-loss failure arrives. A signal-detect glitch shorter than the PCS path may still
be reported as LOCK_LOST.

Naming a lane at an alignment loss: at the loss (all heads valid, AMs and data mixed) the
deskew names the lanes behind it (gys_mlane unit page): with the AM position known from the
data blocks counted since the last AM, at that position the lanes without a good AM (late, or
a damaged AM), before it the lanes showing an AM (early: a block lost); this works at every
width, x2 and x1 included. Without a known position (AM interval 0) the minority is named,
none on a tie; none at an overflow or at an alignment timeout. The named physical lanes
(``i_align_bad``) come with ``i_evt_align_lost``; ``gys_train`` keeps the set of the last loss
(cleared at link reset) and fails with ALIGN the lanes named at this loss and the last one,
through the FSM in S_UP. While hunting, the deskew also gives the active lanes that have shown
no AM at their head since hunting began, once some lane has, and the lanes it has found too
late at a deskew overflow (``i_align_no_am``); at a watchdog expiry in S_ALIGN those fail with
ALIGN.

Software and far-end controls
-----------------------------

* ``i_force_fail[p]`` and ``i_far_fail_valid`` (decoded to one physical lane; a number above
  ``NUM_LANES`` is ignored) add enabled, not yet failed lanes to the failed set outside S_RESET
  with reason SW_FORCE or FAR_REQ. In S_UP a lane of the transmit or receive map makes the
  move to S_DRAIN at once (cause FORCE_FAIL or FAR_REQ); in a training state a training lane
  restarts the attempt; any other lane (the unused spare, say) just fails and goes off.
* ``i_clear_failed``: the failed set clears in the next edge (a failure of the same cycle is
  lost) and the link retrains from S_UP (cause CLEAR_FAILED) or the attempt restarts. The far
  end, which has failed the same wires when this end stopped training them, sees this end's
  TS1 on them with this end's new lane-state generation and takes them back, in any state but
  link reset (section Far-end return), so a clear at one end restores the lanes at both ends
  without the sideband, also when the far end retrains by itself at the same time.
* ``i_link_disable``: the next state is S_RESET whatever the state, and S_RESET is not left
  while it is high; in S_RESET with the disable every lane is LTX_OFF (otherwise LIDLE on
  enabled lanes); ``o_link_rst_n`` is low from the cycle after S_RESET. The failed set clears
  as at any link reset. No sticky flag is set (a transmit ready drop still sets its own).
* Fail reports (``gys_train_ctl``): a lane whose failed bit rises with a reason other than
  FAR_REQ is queued in a pending set; one report at a time, lowest lane first, once no lane
  has newly failed for ``LOST_HOLD`` = 64 cycles, and only while ``i_fail_report_ready`` is
  high and no report left in the cycle before (the report register writes the crossing one
  cycle after the choice, so the room seen then is still there). Lanes failing together wait
  in the set: no report is lost (``gys_c2c``'s 4-deep FIFO to the sideband fills when PRBS
  fails all nine lanes). In
  S_RESET the pending set is emptied, and a pending lane that leaves the failed set (software
  clear, return) leaves it: such a report would name a lane that both ends train again. A
  report already in the report register, and those already in ``gys_c2c``'s FIFO, still reach
  the far end, carrying this end's generation: after this end's clear or link reset the far end
  ignores them (section Far-end return). A lost link is not a lane repair: lanes that lose
  lock together (the far end's block reset or near-end loopback, every wire gone) fail within
  the lane skew and the PCS lock-loss window, well inside ``LOST_HOLD``, and while no enabled
  lane has block lock the pending set is emptied, so no report leaves for them; the link
  reset that follows (no lane left to train) clears the failed set, and the far end, reset
  or not, ignores any older request by its generation. Lanes of a lost link that lose lock a
  few lane cycles apart (a far-end PHY whose lanes drop one after another) need the hold:
  without it the first lane's report leaves while the others still have lock (top-level
  ``far_reset_stagger``: the far end's lanes down 6 lane cycles apart, its block reset 4,000
  lane cycles later). The hold delays
  a real lane repair report by 64 lane cycles, against the sideband's packet time of about
  1,000 lane cycles.
  The lane number reported is the last TS ``phy_lane`` received on that wire since the block
  reset (the trackers' value is kept past their clear at each attempt start), or this
  end's number if none. A far-end request never produces a report, so a request cannot bounce
  between the ends.

Return to full width
--------------------

Each end sees only its own receive wire of a lane. Block lock on a failed lane shows that the
wire from the far end works; it says nothing about the other direction, and a far end that has
failed the lane still sends ``LTX_OFF`` blocks on it, which keep the lock here. So lock is
taken as a lane coming back only where that wire is what failed the lane here: reasons NO_LOCK,
LOCK_LOST, SIG_LOST, BIP, ALIGN and NUM_TIMEOUT (the *own-wire* reasons). A lane failed with
NO_TRAIN (lock, but the far end did not train it) or FAR_REQ (the far end's receiver failed it)
waits for the far end: it comes back when the far end trains it again (section Far-end return).
A lane failed by software (SW_FORCE) stays failed until software clears it.

Both ends waiting. A far end may hold the same lane failed for a reason that waits on this end
(it was not trained there because this end did not train it, or this end's repair request
failed it there), and then neither end would ever train it again. So each end sends an enabled
lane it holds failed with NO_TRAIN or FAR_REQ as the *wait LIDLE* (``LTX_WAIT``: LIDLE with
lane-off code ``LOFF_WAIT``, lane format page), every other failed lane and every disabled lane
(also one taken out of the enabled set while failed) as the plain LIDLE (``LTX_OFF``), and
gys_mlane tells gys_train which lanes receive the wait LIDLE
(``i_rx_far_wait``; also the inverted wait LIDLE on a lane that carries no aligned logical
lane, since the polarity of a lane this end has never trained may be unknown). A lane failed
here with NO_TRAIN or FAR_REQ on which the wait LIDLE arrives is counted like an own-wire lane,
but at any width, full width included: neither end has seen a fault of its own wire, so with
the spare in its place both ends would otherwise hold a clean lane failed for good. Both ends
wait, both count it from about the same time, and the first count to ``RETURN_CYCLES``
retrains with both taking the lane in (the other end's count is past half, or its far-end
return takes it). A far end that failed the lane for
its own receive wire, by software, or has it disabled sends the plain LIDLE: the lane is not
counted here and costs no retrain (lane bench ``disable_failed``). A lane whose TS still do not
get through while both ends keep lock on it is returned and failed again at the hold-off's rate
below.

``gys_train_ctl`` keeps one 13-bit count per physical lane. While the FSM is in S_UP, the count
of a lane that is enabled, with synchronized signal detect and block lock, and failed for an
own-wire reason while the transmit or receive width is below the widest width of the enabled
lanes, or failed waiting on a far end that waits as well (at any width), rises (saturating at
4096); otherwise it is zero. An own-wire lane at full width (the spare in its place) is not
counted: it has shown a fault, and it stays failed until its width is needed or software
clears it. The
cycle a count reaches 4096 (``RETURN_CYCLES``) ``o_return_now`` pulses (registered) and the FSM
retrains from S_UP (cause RETURN). At any retrain from S_UP, whatever its cause, every lane whose
count is 2048 or more (``o_return_set``) leaves the failed set in that edge. The return steps this
end's generation, so the far end, which has the lane failed as not trained (or by this end's
request), takes it back on this end's TS1 (far-end return) in the same retrain. When both directions
of a lane broke and came back together, both ends count their own wire from about the same time; the
far end's count is then past half when this end's retrain reaches it as far-end TS1, and it takes
the lane in at that retrain.

Hold-off: the count of a lane advances every cycle until the lane has returned by this rule,
then every second cycle, after two returns every fourth, after three or more every eighth
(a shared free-running 3-bit prescaler and a 2-bit level per lane), until the next link reset
or ``i_clear_failed`` here clears the level. So a lane comes back 4096 lane cycles (10.5 us)
after its lock, the next time 8192, then 16,384, then 32,768 (84 us), however often it failed:
a lane that keeps failing costs ever fewer retrains and still returns once it stays good. A
far-end return is never held off.

A lane whose own wire came back while the other direction is still broken (both directions failed,
one healed) returns here and costs one retrain: the far end receives nothing on it and keeps it
failed, this end finds it not trained at its join end and fails it again with NO_TRAIN, which it
does not count (the far end sends the plain LIDLE). It returns when the far end's count of the other
wire returns it (far-end return).

Far-end return
--------------

A lane failed here is taken back when the far end is seen to train it again. The far end
sends TS on a wire only while that lane is a training lane there, and ``LTX_OFF`` blocks
(LIDLE, no SKIP) once it has failed it. Which TS1 mean that the far end has cleared its failed
lanes since this end failed the lane is told by the *lane-state generation*:

* Each end keeps a generation (``o_tx_ts_lsg``, ``LSG_W`` = 8 bits, modulo 256) that steps at
  the events after which it trains lanes it had failed or had not trained: its
  ``i_clear_failed``, the first cycle of each of its link resets, a change of its enabled lanes
  outside link reset (section Enabled lanes), and every lane leaving its failed set otherwise
  (a return to full width or a far-end return). The far-end return steps it too so that a repair
  request this end made for a lane before taking it back is stale at the far end (below). It
  steps only once its current value has left this
  end: in a TS block (some lane in a TS mode for ``PUB_CYCLES`` = 2 cycles since the last
  step, the cycle of the event included: gys_mlane builds the TS of a cycle from that cycle's
  mode and generation, and a SKIP takes at most one block time of any two) or in a fail
  report (one selected since the last step or in the cycle of the event). An event while the
  value has not left merges into the step already taken. The value goes in every TS (lane
  format page, bits 25:18) and in every repair request this end makes (``o_fail_report_lsg``;
  REPAIR payload bits 11:4, gys_sb unit page). A block reset restarts it at zero.
* Each end keeps the far end's generation from the last good TS on any enabled lane (unknown
  after the block reset until the first one), and per failed lane the far end's generation at
  the edge the lane failed.

Rule (``gys_train_ctl``): per physical lane a count of TS1 of either polarity (the tracker's
``o_ts1_any_pulse``: pattern, type, configuration identity and lane number checked, outside the
polarity hold; this end need not know the polarity of a failed lane's wire, for instance of a
lane it has never trained on an inverted wire, and learns it when the lane trains in S_LOCK and
S_JOIN) that carry a far-end generation
other than the one recorded when the lane failed, 0 to ``FAR_TS1_CNT`` = 4. It rises by one
per such TS1 in any state but S_RESET while the lane is failed, enabled, not failed by
software (reason other than SW_FORCE), with synchronized signal detect and block lock;
otherwise it is zero. At 4 the lane leaves the failed set in the next edge (``o_far_back``,
from registers, to the FSM; a new failure of the same cycle wins) and its reason clears.
Nothing but the generation holds a far-end return back: the lane returns once per change of
the far end's generation, however often the far end clears or returns it and whatever this
end's own returns were (the hold-off of the return to full width does not apply). The return
is not a retrain
cause: in S_UP the far end's TS1 on the lanes in use retrain this end in the same few cycles
(cause FAR_TS1). In S_HOLD, S_LOCK and S_JOIN the lane simply becomes a training lane of the
attempt; from S_SETTLE to S_ALIGN, where the lane sets of the attempt are settled, the return
restarts the attempt (to S_HOLD), so that both ends number the lane. The tracker's readiness is
not used: it is cleared only at the attempt start, so it may date from the attempt in which the
lane failed.

A repair request from the far end (``i_far_fail_valid``) counts only when its generation
(``i_far_fail_lsg``, the far end's generation when it made the request) equals the far end's
generation in its last TS, and not before the first far-end TS since the block reset: a request made
before the far end's last clear, link reset or return of a lane names a lane the far end has trained
again since, and is ignored. That covers a request made before this end's clear as well: the far end
failed the lane because this end had stopped training it; this end's TS1 after the clear carry its
new generation, the far end takes the lane back on them and steps, and its TS with the new value
reach this end about 130 + 2 *L* cycles after the clear (section Latency from each retrain cause to
lanes up), against the sideband's packet time of about 1,000 lane cycles. Delivered after them the
request is ignored (lane bench ``req_after_clear``); delivered before, it fails the lane here
(FAR_REQ), and the far end's TS1 of its new generation return it at once (far-end return): either
way the clear is in force at both ends. The in-band training repairs whatever an ignored request
would have.

Why a change cannot hide. Let X be the far end, Y this end, with lane *p* failed at Y and the
generation *g* of the last TS that Y received from X before the failure recorded for it. A
change at X (clear, link reset, return of either kind) is hidden when the TS1 that Y counts
on *p* carry *g*
again: when X's generation took a multiple of 256 steps between sending the TS that Y
recorded and sending those TS1.
Likewise a stale request passes when X stepped a multiple of 256 times between the request
and X's last TS at Y.

* One far-end TS interval (from one TS that X sends to the next) holds one step at most,
  whatever the number and kind of events in it: the first event steps, the new value has not
  left, and every later event merges into it. This covers every run of events without TS
  between them: a link reset or link disable of any length with software clearing during it,
  several clears and a return inside one drain, a link reset right after a clear. The next
  TS then carries a value X has not sent in its last 255 steps, so no such run can hide a
  change, at any length the timers and software allow. The lane bench's ``gen_clears``
  makes one to five clears inside one such interval; a generation that steps per event and
  wraps at four hides the fourth.
* Merging loses nothing Y could tell: Y records generations only from TS, and compares a
  request's only with a TS's, so a value that never left is known to nobody. A report counts
  as leaving because a request carries the value: a request made between two events of one
  interval carries the first step's value, the second event steps past it, and X's next TS
  make the request stale.
* Across intervals a hidden change takes 256 steps, so at least 255 TS intervals of X, each
  with TS sent and each closed by a new clear, link reset or return, in none of which Y counts
  four TS1 on *p* with another value. After a clear or a link reset X trains every enabled lane
  it has, *p* included, and sends TS1 on it for its whole hold (``HOLD_CYCLES`` = 128) and
  more; Y counts them in any state but link reset while *p* is locked with signal detect
  there, and its own link reset clears *p* and the record. So the 255 intervals must pass
  while Y cannot receive on *p* (the wire from X broken or without lock at Y) and Y keeps
  *p* failed: in practice X's software clearing 255 times during such a fault (each clear a
  register write and a retrain of X). That is the one remaining case (Known limitations).

Ordering hazards, with X the end whose software clears and Y the far end (cycles from X's
clear, *L* the one-way latency of the section below):

* Only a far end with a new generation returns a lane. X drains and sends TS1 from about 65
  on every enabled lane, with X's new generation; they reach Y at 65 + *L*, normally while Y
  is up, and start Y's drain (64 cycles): the count reaches 4 within 4 blocks plus the lane
  skew (at most ``DESKEW_DEPTH`` blocks), inside the drain. TS1 that answer this end's own retrain
  carry the far end's old generation: they never return a lane. So a lane this end has failed
  itself (lock lost, BIP, alignment, numbering) while the far end still trains it is not taken
  back by the far end's reaction; the far end finds it silent in that attempt and fails it too.
* Both ends retraining in turn: Y's lane is back before Y's hold starts, so Y sends TS1 on it
  from its hold start like on its other lanes. At X the lane's TS1 arrive with the others
  (from about 130 + 2 *L*); X's hold-end "no lock" check finds it locked (Y's ``LTX_OFF``
  blocks kept X's lock), and X's silent detection (128 cycles of lock without TS after X's
  hold end) does not fire for *L* up to about 95. The join and numbering of both ends then
  include the lane, and no attempt is longer than usual: the far end's attempt timer and
  join hold see an ordinary attempt.
* A retrain that Y starts by itself between X's clear and the arrival of X's TS1 (65 + *L*
  cycles) moves Y out of S_UP before the TS1 arrive: they reach Y in its drain, hold or join
  and return the lane there (a training lane of Y's attempt), or in a later state and restart
  Y's attempt with it. Both ends then train the lane (``clear_race``, far_retrain).
* A lane broken one way. X to Y broken: Y receives no good TS1 on it and keeps it failed; X finds it
  silent or not ready and fails it again at its join end, without extra delay. X's lock on Y's
  ``LTX_OFF`` blocks is no return (NO_TRAIN under the plain LIDLE is not counted): when the wire to
  Y heals, Y's count returns the lane and X takes it back on Y's TS1 (``come_back``). Y to X broken:
  Y takes the lane back and trains it; X has no lock on it at its hold end (NO_LOCK) or no TS
  exchange at its join end (NO_TRAIN) and turns it off; Y then finds it silent and fails it at its
  own join end (NO_TRAIN, or at the latest when the join hold expires). Each further clear at X
  returns it at Y again with the same outcome, within the retrains the clear costs anyway
  (``clear_one_way``). When the wire from Y heals, X's count returns the lane (NO_LOCK and LOCK_LOST
  are own-wire reasons) and Y takes it back on X's TS1.
* Software failure: a lane failed by this end's software (SW_FORCE) is never returned; it
  stays failed and ``LTX_OFF`` until this end's software clears it, and the far end fails it
  again at its join end. A lane failed by the far end's software never carries TS from there,
  so it is never returned here; failed here as not trained, its lock on the far end's
  ``LTX_OFF`` blocks is not counted for a return to full width either, so it costs no retrain
  (``far_sw_held``).
* A repair request still on its way through the sideband when software clears (the report of
  a lane failed before the clear) carries X's old generation. Delivered after X's TS1 have
  reached Y, it is ignored (``clear_race``, stale_request); delivered before them it fails the
  lane at Y (if not failed there already), and X's TS1 with the new generation return it right
  after. Either way the clear is in force at both ends. Reports still pending in X at the
  clear are dropped (their lanes are no longer failed).
* The far end's link reset (transmit ready drop, link down, link disable released) clears its
  failed set and trains every enabled lane: this end, still up, returns its failed lanes by
  the same rule. A far end in link reset sends LIDLE, not TS1, so nothing returns before its
  training starts.

Enabled lanes
-------------

``i_cfg.lane_enable`` is a link-reset field: the register unit applies it while
``o_link_rst_n`` is low. Most link resets pass S_RESET, where the attempt that follows trains
the new set. The link-init handshake's link reset (``i_far_reset``: the far end reset its link)
keeps the lanes up, so the set changes in S_UP, and without a rule the lanes it adds would be
neither trained nor failed here while the far end, which trains them, fails them as not
trained. ``gys_train`` registers the set and flags a change outside S_RESET (``en_change``):
from S_UP the link retrains (cause LANE_ENABLE); from S_SETTLE to S_ALIGN, where the lane sets
of the attempt are settled, the attempt restarts (cause LANE_ENABLE); in S_HOLD, S_LOCK and
S_JOIN the lanes added join the attempt and the lanes removed leave it. The change steps this
end's generation, so a far end that holds the added lanes failed (NO_TRAIN, from when this end
did not train them) takes them back on this end's TS1 (far-end return); a far end that holds a
removed lane failed gets the plain LIDLE on it and does not count it. The link then runs on the
new set (lane bench ``enable_far_reset``, top-level ``enable_return``).

Retrain cause
-------------

``o_retrain_cause`` is registered with the retrain event. From S_UP it names the first of:
lock lost on a lane in use (LOCK_LOST), BIP (BIP), a software-failed lane in use
(FORCE_FAIL), a far-end request for a lane in use (FAR_REQ), ``i_clear_failed``
(CLEAR_FAILED), a return (RETURN), a change of the enabled lanes (LANE_ENABLE), then the
causes of ``gys_train``: ``i_retrain_req`` (REPLAY), the software edge (SW), far-end TS1 on a
lane in use (FAR_TS1), alignment lost (ALIGN_LOST). A restart in training loads CLEAR_FAILED,
FORCE_FAIL, FAR_REQ, FAR_TS1 (TS1 after TS2), WATCHDOG (S_ALIGN watchdog), LOCK_LOST or
LANE_ENABLE, in that order; timeout restarts
(attempt timer, numbering wait, no usable map) keep the cause. The link reset for a changed
far-end FEC offer loads FAR_FEC (section FEC negotiation). While ``i_link_disable`` is high it
is LINK_DISABLE. It is RC_NONE after the block reset.

Retrain causes in S_UP (any of them moves to S_DRAIN and sets ``o_retrain``): ``i_retrain_req``;
rising edge of ``i_sw_retrain``; a good TS1 on a receive lane in use (far-end request);
``i_evt_align_lost`` or ``i_rx_aligned`` low; ``i_evt_lock_lost`` on a receive lane in use; the BIP
monitor; a change of the enabled lanes. In S_DRAIN the lanes stay in data mode so that gys_replay
finishes the current flit (it stops at a flit boundary on ``o_retrain``; the longest flit is 32
block times at x1); then every training lane sends TS1.

Retrain count: a retrain starts at each cause in S_UP and at each restart while ``o_retrain``
is set. The retrain that brought the lanes up succeeded when ``i_progress`` was seen in S_UP,
unless the next cause is an alignment loss within twice ``watchdog`` cycles of lanes up (the
watchdog's "alignment lost again" clause). A success sets the count to 1 for the new retrain;
otherwise it grows by one. When a retrain would start with three failed retrains counted, the
link goes down instead: S_RESET, ``o_link_down_sticky``, ``o_evt_link_down``, failed lanes
cleared, and training restarts from link reset.

Link reset (``o_link_rst_n`` low): in S_RESET (block reset, transmit ready low on an enabled
lane in any state, link down, no lane left to train, link disable, a far end's FEC offer
changed in a retrain), and for ``LINK_RST_CYCLES`` after
``i_far_reset`` without leaving the current state (the lanes stay up and the link-init handshake
runs again). A transmit ready drop after the lanes have been up once since block reset sets
``o_tx_ready_drop_sticky`` (the transmit-ready hold and sticky flag of the SpaceFibre node core
user guide, section 4). The sticky flags clear only at block reset (there is no clear port).

Timers
------

===================  =================  ===================================================
Timer                Length             Use
===================  =================  ===================================================
``LINK_RST_CYCLES``  16                 shortest link reset, and far-end reset pulse
``HOLD_CYCLES``      128                received TS ignored at attempt start: covers the
                                        far end's TS2 still in flight after a restart
                                        (two one-way latencies plus detection)
``DRAIN_CYCLES``     64                 data mode after a cause: two x1 flits
``TS2_TX_CYCLES``    64                 TS2 mode cycles before data mode: 16 TS2, the
                                        largest lane skew (15 blocks plus the elastic-buffer
                                        phases) and the far end's receive-map pipeline
                                        (about 5 cycles), so the far end's deskew is enabled
                                        before the first AM reaches its earliest lane
``TS2_WAIT_MIN``     256                shortest numbering wait in S_TS2
``SILENT_CYCLES``    128                lock without TS that marks a lane silent; longer
                                        than any lane skew, shorter than ``HOLD_CYCLES``
                                        plus the far end's ready time
``join_hold``        register           join hold; numbering wait in S_TS2
``init_timeout``     register           attempt timer, "no lock" failure
``watchdog``         register           S_ALIGN timeout; twice it: stability after up
===================  =================  ===================================================

Latency from each retrain cause to lanes up
-------------------------------------------

Let *L* be the one-way latency of a TS block from this end's ``o_tx_mode`` to the far end's
``i_rx_ts_valid`` (gys_mlane and gys_pcs transmit, channel, gys_pcs receive with the elastic
buffer, gys_mlane decode) and *D* the detection time of the cause. X is the end that sees the
cause, Y the far end. Counting from the cause at X:

1. X drains (64) and sends TS1 from about 65.
2. Y sees TS1 on a lane in use at 65 + *L*, drains (64) and starts its hold at about 130 + *L*.
3. X's hold ends at 192; Y's at 258 + *L*. Each end is ready 6 cycles after TS1 arrive.
4. X's join ends when Y's good set (sent by Y from its hold end) reaches it: about
   268 + 2 *L*; X sends TS2 from about 272 + 2 *L*. Y's join ends on its own complete
   condition, or four cycles after X's TS2 arrive (the end without the failed lane): about
   285 + 3 *L* at the latest.
5. Each end needs 16 identical TS2 (plus three cycles of pipeline) and 64 cycles of TS2 mode;
   the alignment enable comes with the receive map, before the far end's first AM, which
   follows at once on data mode entry. A deskew enabled after the first AM reached some lanes
   would miss it there, overflow on the lanes that caught it and align only at the next AM.
6. Lanes up at both ends at about 360 + 5 *L* after the cause, plus *D*.

The causes differ only in *D* and in which end is X: lock lost (up to 64 words of the PCS
lock window plus the event crossing), BIP (the AM that closes the interval), alignment lost
(next AM),
replay count, software and far-end request (none). A far-end request makes this end Y
(steps 2 onward). With *L* = 50 cycles and *D* = 70 (a dying lane losing lock) the lanes are
up again about 680 lane cycles after the lane died, and the link layer then sends CK_RESYNC
and replays: well within the 8192-cycle target. The measured figures that follow were taken
with a 32-cycle TS2 phase, before it became 64 cycles; each training now takes up to 32
cycles more (not re-measured on these benches). The smoke bench (*L* = 25, immediate lock
loss, lane skew up to 35 cycles) measures 390 to 430 cycles from the lane death to both
ends up, with the spare in use; a second lane dying while the retrain numbers the lanes
(S_TS2) costs one restart: about 560 cycles from the retrain cause to both ends up. With the
real gys_mlane and gys_pcs at both ends (integration smoke bench, 12-cycle channel, lane skew
up to 3 blocks) a lane losing its signal under load is detected in 8 cycles and both ends are
up again, on the spare or at the degraded width, 414 to 434 cycles after the loss; the first
training with all lanes good takes 242 cycles from reset.

Worst case within one attempt: a lane that stays a training lane on both ends but never
carries TS (not detected as failed before the retrain) makes both joins wait for the join
hold: about 360 + 5 *L* + ``join_hold`` + *D*, 4.8k cycles with the default 4096 and
*L* = 50. Slower paths are abnormal and bounded by their timers: a numbering timeout restarts
the attempt (one more attempt of the same length), the alignment watchdog (65536 by default)
and the attempt timer (``init_timeout``).

Initialization from link reset follows the same steps without the drains; with one lane never
locking it waits for the join hold (smoke bench: 4.35k cycles with the default 4096, 32-cycle
TS2 phase). The lane bench (both real ends, width_full, seed 1, lane skew up to 12 blocks at
SOCKET and 1 at TESTCHIP) measures 416 lane cycles from reset to both ends up at SOCKET and
424 at TESTCHIP with the 64-cycle phase.

Choices where the specification is silent
-----------------------------------------

* Join hold exits early on a complete set in both directions or on the far end's TS2.
* A lane not ready at the join end is failed (it "did not initialize in time") and excluded in
  both directions until the next link reset.
* Failed lanes are cleared at every link reset, so a repaired lane joins after a link down;
  while up at a reduced width a lane whose receive wire was repaired returns by itself at the
  end that failed it for that wire (section Return to full width), and the other end takes it
  back on that end's TS1; a lane both ends hold failed waiting on each other returns at any
  width; a lane the far end trains again (after its software clear, link reset or return)
  returns at once, whatever the polarity of its wire (section Far-end return).
* A software-failed lane is reported to the far end like a receive failure (software takes the
  physical lane out in both directions).
* Unused training lanes send LIDLE in data mode (the spare keeps the far end's block lock),
  failed and disabled lanes ``LTX_OFF``. ``o_tx_map`` and ``o_rx_map`` entries at or above the
  width are ``LANE_UNUSED``.
* ``i_sw_retrain`` acts on its rising edge, in S_UP only.
* Alignment lost in S_UP retrains at once (the protocol page's lane-failure list); the watchdog's
  second clause makes such a retrain count as failed when it comes within twice ``watchdog``
  cycles of lanes up.
* ``i_far_reset`` resets the link layer only; the lanes stay up.
* Changes of ``lane_enable`` take effect at the next link reset; one that keeps the lanes up
  retrains them on the new set (section Enabled lanes).
* BIP: the protocol page fails a lane on BIP errors over ``bip_thresh`` in one AM interval.
  gys_mlane compares the BIP-8 once per AM and gives, with the lane's mismatch event, the
  number of errored BIP-8 bit positions (``i_bip_err_bits``, 1 to 8); that number is the
  interval's error count. ``gys_train_bip`` fails the logical lane when it is over
  ``bip_thresh`` (registered, one cycle), and the physical lane of the receive map fails in
  S_UP. So ``bip_thresh`` = 0 fails on any BIP error, the reset value 4 on five or more errored
  bits in one interval, and 8 or more never. One line bit error after the descrambler gives
  three payload errors on three different BIP bit positions, so it is counted as 3.

Assertions
----------

In every module, inside ``ifndef SYNTHESIS``:

* gys_train_tmr: phase and join counters restart at every state change; no expiry flag in
  the cycle after a state change; TS2 mode count in range.
* gys_train_fail: software and far-end failures name enabled lanes not yet failed, never both
  for one lane; restarts only in a training state; a disabled link names LINK_DISABLE.
* gys_train_fsm: legal state; transmit ready low puts the FSM in S_RESET and S_RESET holds
  ``o_link_rst_n`` low; S_RESET is left only with transmit ready; ``o_lanes_up`` only from
  S_UP/S_DRAIN with alignment; ``o_retrain`` with ``o_lanes_up`` only around S_DRAIN;
  ``o_retrain`` falls only as the lanes come up or at link reset; S_UP entered only from
  S_ALIGN, S_DRAIN only from S_UP; retrain count steps by one; link down event only in S_RESET
  and never with a retrain event; failed set only grows outside link reset, a software clear
  and a return; a far-end return never in S_RESET; failed lanes off outside
  S_RESET/S_DRAIN; disabled lanes off in the training states; a disabled link held in S_RESET
  with every lane off; a training state without a training lane only in the cycle after
  S_RESET or after a change of the enabled lanes, and then the next state is S_RESET.
* gys_train_ctl: one report at a time, of a legal lane; a return names failed enabled lanes failed
  for an own-wire reason or waiting on a far end that waits too; a return retrain always has a lane
  to take in; a far-end return names failed enabled lanes not failed by software, never in S_RESET;
  a far-end request is taken only with a known far-end generation; the far-end TS1 count stays in
  range; this end's generation moves only at an event, by one, and only once its value has left in a
  TS block or a report; the TS-mode count stays in range.
* gys_train: the good receive set has no bits past ``NUM_LANES``; each lane in data mode is in
  the transmit map; the latched receive map and the transmit map put each logical lane in use
  on a distinct legal physical lane of the used set, and the receive used set has one lane per
  logical lane of the width.
* gys_train_txmap: start spacing; one-hot select per logical lane; distinct legal map entries;
  used count equal to the width.
* gys_train_rxmap: distinct legal map entries and used count when consistent.
* gys_train_lane: counter ranges; TS2 count implies a TS2 seen; a polarity flip starts the
  hold-off; a ready lane's far-end number is legal.
* gys_train_bip: a failure report only for the lane's own mismatch event with an errored bit
  count over the threshold; the count with an event is at most 8; nothing is reported while
  disabled.
* gys_train (reason): a reason is nonzero exactly when the lane is failed, it is a defined code,
  and it holds while the lane stays failed.

Known limitations
-----------------

* A far end that turns off every lane this end receives on while this end is up is seen by
  the deskew's alignment timeouts (no block popped for 128 lane cycles, or no AM for twice the
  AM interval plus 64 data blocks: gys_mlane unit page), which lose alignment; the FSM retrains
  with cause ALIGN_LOST. A timeout names no lane.
* Lane-state generation: a failed lane whose wire from the far end cannot deliver TS (broken,
  no lock) while the far end's software clears 256 times, or a multiple of 256, and which then
  recovers before any other change at the far end, still sees the old generation and stays
  failed until the next clear or link reset at either end (section Far-end return).
* NUM_TIMEOUT names only ready lanes without 16 identical TS2. A far end whose numbering is
  stable but inconsistent (two lanes carrying the same logical lane, each with 16 identical
  TS2) fails no lane at the numbering timeout: the attempt restarts with the same lanes until
  the far end changes. The lane bench tests the unstable case only (``num_timeout``).

Lint: ``verilator --lint-only -Wall`` and slang are clean on these files for both
configurations; the remaining Verilator warnings are in the shared packages (unused package
parameters, unused bits of a package function argument). Yosys ``read_slang``, ``proc``,
``check -assert``: no problems, no latch.
