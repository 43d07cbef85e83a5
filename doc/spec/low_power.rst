Low-power link state
====================

This page fixes the low-power state of the link: how an end asks for it, how both ends quiesce
and agree, the control flits and the lane block of the handshake, the PHY's electrical idle,
what stops and what keeps running in the state, the exit and what it keeps, the clock gates,
the races and their resolutions, the sideband wake packet, the registers, events and interrupt
cause, and the targets. Flits, blocks, lanes, training, retrains and credits are those of the
flit format, lane format, protocol and unit interfaces pages; the training states are those of
the gys_train unit page.

Status: specified, not built. Nothing on this page has been implemented or measured yet; the
figures below are budgets derived from the other pages, not results. Until it is built, the
control-flit kinds, the block type, the sideband packet type, the register fields and the event
codes named here stay reserved (a receiver of today takes the flits as bad control flits and the
block as a bad control block).

Overview
--------

* The state is a mode of the link in both directions at once: both ends enter it together and
  leave it together. Either end may ask for it, by software (``CMD.LP_ENTER``) or by its idle
  timer, and either end may end it.
* It is entered only with the link layer empty in both directions: no data flit unacknowledged
  at either end and nothing granted and unsent. The link layer state (SEQ, ACK, replay window,
  cumulative credit counts, link-init state) is kept through the state, so the exit is a retrain
  and nothing is lost or duplicated across any number of entries and exits.
* In the state every transmitter of both ends is in electrical idle (new per-lane PHY outputs),
  the lane-domain transmit logic is clock-gated, and the receive side ignores the loss of its
  lanes. The core domain, the fabric ports, the receive buffer's egress, the sideband, the
  registers and the debug unit keep running.
* The controller is ``gys_train_lp``, a new module of gys_train (lane clock): the link state
  machine of gys_train gains three states (S_LP_EOT, S_LP_IDLE, S_LP_WAKE), and gys_replay,
  gys_rx_check, gys_mlane, gys_pcs, gys_tx_qos, gys_flit_pack, gys_credit, gys_sb, gys_dbg and
  gys_regs gain the ports of the unit interfaces page (section Low-power ports, planned).

Terms
~~~~~

* *Requester*: an end that sends a low-power request (CK_LP_REQ). *Responder*: an end that
  answers one. Both ends may be requesters at once (race 1).
* *Traffic queued* at an end: any beat in any of its ingress queues (a whole or partial
  message), as gys_tx_qos's ``o_ingress_busy``, seen in the lane domain through a ``gys_sync``.
* *Quiesced*: the end grants no new message; every message it granted has left its packer and
  core-to-lane FIFO as a data flit; and every data flit it has sequenced is acknowledged
  (``o_outstanding`` = 0, no replay in progress or pending, no NACK pending). See Quiesce.
* *LP epoch*: an 8-bit count (``LP_EPOCH_W``) of entries, kept by both ends alike, carried in
  every low-power flit and wake packet; it names one stay in the state, so that a late answer
  or wake packet of an earlier stay is recognized and ignored. ``E``, this end's epoch, clears
  at every link reset and at ``i_far_reset`` (so both ends start from zero together), and takes
  the stay's epoch when the end reaches ENTER; a request proposes ``E + 1``.

States and transitions
----------------------

``gys_train_lp`` keeps ``lp_state_e`` (``gys_pkg``, 3 bits, ``LP_STATUS.STATE``); the link
state machine of gys_train (``o_state``, ``LINK_STATUS[3:0]``) gains codes 10 to 12. The two
move together as the table says: an LP state outside ACTIVE that has the lanes up is in link
state S_UP; ENTER is S_LP_EOT, IDLE is S_LP_IDLE, EXIT is S_LP_WAKE and then the training
states S_HOLD to S_ALIGN of a retrain.

=====  ===========  =============  ===============================================================
Code   LP state     Link state     Meaning; lanes transmit
=====  ===========  =============  ===============================================================
0      ACTIVE       any            no low-power activity; the link runs as the other pages say
1      QUIESCE      S_UP           this end's own request: grants stopped, packer flushed,
                                   waiting until quiesced; data mode
2      REQUEST      S_UP           CK_LP_REQ sent, waiting for the answer; grants stopped; data
                                   mode (control flits only)
3      RESPOND      S_UP           the far end's CK_LP_REQ taken: grants stopped, waiting until
                                   quiesced before the answer; data mode
4      ENTER        S_LP_EOT       agreed: the framer stopped, EOT on the lanes in use, the tail,
                                   electrical idle; the receive side waits for the far end's
                                   EOT
5      IDLE         S_LP_IDLE      in the state: every transmitter in electrical idle, the
                                   transmit clocks gated, the receive side quiet
6      EXIT         S_LP_WAKE,     the clocks open, the transmitters leave electrical idle, the
                    S_HOLD to      lanes retrain (TS1, TS2, data mode); ends at lanes up
                    S_ALIGN
=====  ===========  =============  ===============================================================

Transitions (evaluated in the lane clock, in this priority order per state; "withdraw" means:
back to ACTIVE, grants resume in the same cycle, the idle timer restarts, ``LP_WITHDRAW``
event, ``LP_STATUS.LAST_REFUSAL`` set to the reason):

===========  ==================================================================  ============
From         Condition                                                           To
===========  ==================================================================  ============
any          link reset (``o_link_rst_n`` low: transmit ready drop, link         ACTIVE
             disable, link down, no lane left, far FEC change) or
             ``i_far_reset``; a stay in the state ends with exit cause
             LINK_RESET, an unfinished handshake is withdrawn (reason RETRAIN)
ACTIVE       far CK_LP_REQ with ``LP_CTRL.EN`` low: send CK_LP_REF (DISABLED)    ACTIVE
ACTIVE       far CK_LP_REQ with traffic queued: send CK_LP_REF (TRAFFIC)         ACTIVE
ACTIVE       far CK_LP_REQ, lanes up, no retrain pending: adopt its epoch        RESPOND
ACTIVE       ``LP_CTRL.EN`` and lanes up and (``i_lp_enter`` pulse, or           QUIESCE
             ``LP_CTRL.IDLE_EN`` and the idle timer's request)
QUIESCE      a retrain cause (any cause of S_UP) or lanes down: withdraw         ACTIVE
             (RETRAIN); the retrain runs as usual
QUIESCE      ``LP_CTRL.EN`` cleared or ``i_lp_exit``: withdraw (SW)              ACTIVE
QUIESCE      far CK_LP_REQ: adopt its epoch; this end's request merges into      RESPOND
             the far one
QUIESCE      quiesced and traffic queued: withdraw (TRAFFIC), no flit sent       ACTIVE
QUIESCE      quiesced, no traffic queued: send CK_LP_REQ with epoch ``E + 1``    REQUEST
REQUEST      a retrain cause or lanes down: withdraw (RETRAIN)                   ACTIVE
REQUEST      CK_LP_REF with this request's epoch: withdraw (far reason)          ACTIVE
REQUEST      CK_LP_ACC with this request's epoch, or the far end's EOT (its      ENTER
             acceptance whose flit was lost)
REQUEST      far CK_LP_REQ (the requests crossed): resolve the epoch (race 1),   ENTER
             send CK_LP_ACC
REQUEST      no answer for ``replay_timer`` lane cycles: send CK_LP_REQ again;   REQUEST /
             after ``LP_REQ_TRIES`` = 4 sends without answer: withdraw           ACTIVE
             (NO_ANSWER)
RESPOND      a retrain cause or lanes down: no answer; back to ACTIVE            ACTIVE
RESPOND      ``LP_CTRL.EN`` cleared: send CK_LP_REF (DISABLED)                   ACTIVE
RESPOND      quiesced and traffic queued: send CK_LP_REF (TRAFFIC)               ACTIVE
RESPOND      quiesced, no traffic queued: send CK_LP_ACC                         ENTER
ENTER        this end's transmit idle (below) and its receive side quiet         IDLE
ENTER        a good TS1 on a receive lane in use (the far end retrains           EXIT
             instead of entering): exit cause FAR_SIG
IDLE         an exit cause (section Exit), or one latched in ENTER               EXIT
EXIT         lanes up (``o_lanes_up``)                                           ACTIVE
===========  ==================================================================  ============

A CK_LP_REQ received in RESPOND (a resend of the request being answered) or in ENTER, IDLE or
EXIT is ignored; a CK_LP_ACC or CK_LP_REF outside REQUEST, or in REQUEST with another epoch,
is stale and ignored. A retrain cause in ENTER that comes from the far end going idle (lock
lost, alignment lost, BIP, no block for 128 lane cycles, on the receive side) is not a retrain
cause there (section Receive side in the state); a software retrain in ENTER is an exit cause
latched for IDLE.

Link states S_LP_EOT, S_LP_IDLE and S_LP_WAKE (gys_train_fsm):

=====  ==========  ==============================================  ===========================
Code   State       Lanes transmit                                  Leaves when
=====  ==========  ==============================================  ===========================
10     S_LP_EOT    data mode until the framer stops at a flit      transmit idle and receive
                   boundary, then EOT on the lanes of the map      quiet: S_LP_IDLE; a good
                   (``LTX_EOT``), LIDLE for ``EOT_TAIL``, then     TS1 on a lane in use:
                   electrical idle on every physical lane;         S_LP_WAKE
                   ``o_retrain`` high
11     S_LP_IDLE   electrical idle on every physical lane; the     an exit cause: S_LP_WAKE
                   transmit clocks gated; ``o_retrain`` high
12     S_LP_WAKE   the clocks open (``GATE_LEAD`` = 4 lane cycles   ``WAKE_CYCLES`` = 8 lane
                   before anything else), then electrical idle     cycles: S_HOLD (a retrain)
                   low and TS1 on the training lanes
=====  ==========  ==============================================  ===========================

From S_HOLD the exit is the retrain of the protocol page: S_HOLD, S_LOCK, S_JOIN, S_SETTLE,
S_TS2, S_TS2_DONE, S_ALIGN, S_UP. A link reset overrides every state as it does today
(S_RESET, electrical idle low, LIDLE on enabled lanes).

Control flits
-------------

Three control-flit kinds are added to ``ckind_e`` (flit format page, control-flit header,
KIND at flit bits 7:4). The codes 6, 7 and 8 are not used today (0 null idle, 1 ACK, 2 NACK,
3 credit, 4 link init, 5 resync; 6 to 15 make a bad control flit); 9 to 15 stay bad.

=====  =============  ==========================================================================
Code   Kind           Meaning
=====  =============  ==========================================================================
6      CK_LP_REQ      low-power request: the sender is quiesced, has no traffic queued and asks
                       to enter the state
7      CK_LP_ACC      acceptance: the sender is quiesced and will enter; also sent by a
                       requester that receives the far end's request while its own waits
8      CK_LP_REF      refusal: the sender stays active; its reason in the body
=====  =============  ==========================================================================

Like every non-null control flit they carry ACK (flit bits 24:15) and the cumulative credit
count of every VC in slot 0, are never replayed and carry no SEQ; the header's reserved bits
are zero. Slot 1 (flit bits 224 to 351) holds ``lp_fields_t`` in place of ``init_fields_t``:

================  ==============  ==============================================================
Flit bits         Field           Meaning
================  ==============  ==============================================================
231:224           EPOCH           REQ: the epoch the stay would have (the sender's ``E + 1``);
                                  ACC, REF: the epoch of the request answered
232               IDLE            REQ: 1 when the idle timer asked, 0 for software; zero in ACC
                                  and REF
235:233           REASON          REF: ``lp_ref_e`` 1 DISABLED (``LP_CTRL.EN`` low at the
                                  responder), 2 TRAFFIC (traffic queued at the responder); zero
                                  in REQ and ACC
351:236           reserved        zero
================  ==============  ==============================================================

Receiver checks (gys_rx_check): a CRC-good control flit of kind 6, 7 or 8 with a nonzero
reserved field, IDLE set in an ACC or REF, or REASON outside 1..2 in a REF (zero in REQ and
ACC) is a bad control flit (counted, ignored). A good one is given to gys_train with its kind
and ``lp_fields_t`` (``o_rx_lp_*``); its ACK and credit counts are taken as from any non-null
control flit.

Framer order (gys_replay, at each flit boundary): CK_RESYNC, NACK, replay or new data, CK_INIT,
then a pending low-power flit, then a standalone ACK or credit flit, then the null idle flit.
A low-power flit answers a due ACK and a pending credit request like any non-null control flit
(its start clears the ACK count; it is reported to gys_credit as a control flit sent). One
low-power flit is pending at a time; gys_train gives it (``i_lp_flit_*``) and gys_replay
reports its start (``o_lp_flit_sent``).

The null idle flit stays the only flit sent where nothing is pending, so a quiet link in the
states QUIESCE to RESPOND carries null idle flits between the low-power and ACK flits.

End-of-transmission block
-------------------------

A control block type is added to the lane format page's table:

============  =====  ==========================================================================
Type          Code   Payload
============  =====  ==========================================================================
EOT           0xFF   ``eot_blk_t``: 11:8 logical lane, 13:12 zero, 15:14 width code, 23:16
                     BIP-8 of the lane since the previous AM, 31:24 complement of BIP-8, 63:32
                     ``EOT_PATTERN`` = 0xA50F96C3
============  =====  ==========================================================================

Choice of the code. The lane format page requires every TS code to be at least four bits from
every other control block type and from each one's complement, and this block is held to the
same rule. The seven codes in use and their complements are fourteen of the sixteen words of an
8-bit code of minimum distance 4 (every pair differs in exactly 4 or 8 bits); a code at least
four bits from a word *x* and from its complement must differ from *x* in exactly four bits,
and the only two bytes that do so for all fourteen are 0x00 and 0xFF, the other two words of
that code. Distances of 0xFF:

=========  =====  =========  ========================  ======================
Type       Code   Distance   Complement of the type    Distance to 0xFF
=========  =====  =========  ========================  ======================
LIDLE      0x1E   4          0xE1                      4
SKIP       0x2D   4          0xD2                      4
AM         0x4B   4          0xB4                      4
TS1        0x55   4          0xAA                      4
TS2        0x66   4          0x99                      4
TS1F       0x33   4          0xCC                      4
TS2F       0x78   4          0x87                      4
=========  =====  =========  ========================  ======================

0xFF is taken rather than 0x00 because an all-zero byte is what a cleared or stuck register
gives, and such a word must not read as the end of transmission. With EOT the 8-bit type space
under the rule is used up: a further control block type cannot meet it (the next release's
other features need none on this page's knowledge).

Against the AM: type and pattern of an EOT differ from ``BT_AM`` and ``AM_PATTERN`` in
4 + 16 = 20 of the 40 bits the damaged-AM rule compares (``EOT_PATTERN`` is 16 bits from
``AM_PATTERN`` and 16 from its complement), far beyond ``AM_TOL_BITS`` = 6, so an EOT is never
taken as a damaged AM. Its pattern's top ten bits (0x294) are not ``TS_PATTERN`` (0x25B).

Sending (gys_mlane, transmit mode ``LTX_EOT``, a new ``ltx_mode_e`` value 5):

* gys_train sets ``LTX_EOT`` on the lanes of the transmit map when the state machine enters
  S_LP_EOT (``o_retrain`` rises in the same cycle). gys_replay finishes the flit on the wire and
  starts nothing more; at the first flit boundary after its last row gys_mlane sends one EOT
  block on every active logical lane in the same block time, then LIDLE. An AM due at that
  boundary goes first and the EOT follows it (its BIP-8 then covers no block); a SKIP due
  follows the EOT, as it follows an AM. ``o_tx_eot_sent`` pulses in the cycle the EOT blocks
  leave gys_mlane.
* Unused training lanes (the spare when it is not in the map) send LIDLE as in data mode;
  failed and disabled lanes stay off (``LTX_OFF``, or ``LTX_WAIT`` for a failed lane waiting on
  the far end).
* ``EOT_TAIL`` = 16 lane cycles after ``o_tx_eot_sent``, gys_train raises
  ``o_tx_elec_idle[p]`` on every physical lane (*transmit idle*, below).

Receiving (gys_mlane, with ``i_rx_eot_en`` from gys_train): EOT is recognized only while
``i_rx_eot_en`` is high, which gys_train sets from the cycle this end sends CK_LP_REQ or
CK_LP_ACC until S_LP_IDLE; otherwise an EOT is a bad control block (today's rule for an unknown
type). An EOT is *good* when its header is the control header and its type and pattern are
exact. It passes the deskew FIFOs like an AM. At the aligned pop whose head is a good EOT on at
least one active lane, gys_mlane compares the BIP-8 of every lane showing an EOT as at an AM
(a mismatch counts as a BIP error of the last interval, before the state), pulses
``o_rx_eot``, stops popping and leaves the aligned state without an alignment-loss event. One
good EOT on one lane is enough, so a bit error that damages the EOT on some lanes costs nothing.

PHY electrical idle and the lane model
--------------------------------------

* New per-lane PHY outputs ``o_phy_tx_elec_idle[p]`` (``p`` = 0 to ``NUM_PHY - 1``, lane clock,
  integration page): high asks the PHY to put lane *p*'s transmitter into electrical idle. It
  comes from a register of gys_pcs (``o_phy_tx_elec_idle``), in the same pipeline stage as
  ``o_phy_tx_data`` and ``o_phy_tx_hdr``, so it rises with the first word that is not sent
  and falls with the first word that is. The PHY sends every word given before the rise; the
  words given while it is high are ignored.
* While electrical idle, the PHY keeps ``i_phy_tx_ready`` high (its transmitter stays powered
  and ready to wake). A drop of transmit ready in the state is a transmit-ready drop as in any
  state: link reset and sticky flag.
* The PHY keeps ``i_phy_rx_clk[p]`` running on its reference while its receiver sees no signal
  (the receive-clock domain of gys_pcs holds its reset synchronizer and crossings only with a
  running clock), and reports ``i_phy_sig_det[p]`` low while no signal arrives.
* Wake: after ``o_phy_tx_elec_idle[p]`` falls, the PHY needs its wake time *W* (lane cycles)
  before the far receiver sees a signal. The block does not know *W*: it sends TS1 from the
  fall on, and the words given during the wake time are lost on the wire, which the training
  tolerates (the far end waits for block lock).
* Lane model (``c2c_lane_channel``, planned): per physical lane, a word sent while
  ``o_phy_tx_elec_idle`` is high, and every word for ``lp_wake`` lane cycles after it falls,
  arrives at the far receiver as no signal: ``i_phy_sig_det`` low and ``i_phy_rx_valid`` low
  (after the channel delay); the receive clock keeps running. ``lp_wake`` is the model's wake
  time *W*, a plusarg ``+lp_wake=<lane cycles>``, default 512 (1.31 us at 390.625 MHz),
  the same for every lane unless ``+lp_wake_skew`` spreads it (0 to the given number of lane
  cycles per lane, fixed per seed).

Quiesce
-------

Each end quiesces the same way, as requester (QUIESCE) or responder (RESPOND):

* gys_tx_qos stops granting: while ``i_lp_hold`` is high (``o_lp_hold`` of gys_train through a
  ``gys_sync``) no new message is granted. A message granted before it and not yet handed over
  is handed over ("sends what was granted"). The fabric slaves keep accepting beats until the
  ingress queues fill, as they always do. ``o_grant_idle`` is high while no grant is pending on
  the message ports.
* gys_flit_pack flushes: while ``i_lp_flush`` is high it closes its open flit as soon as no
  message is in its stages (as if ``flush_timeout`` had expired), and sends it; ``o_empty`` is
  high while it holds no message, no open flit and no row unsent.
* The top level forms ``lp_core_idle`` = ``o_grant_idle`` and ``o_empty`` and ``i_lp_hold``
  (registered, core clock) and crosses it into the lane domain with a ``gys_sync``.
* gys_replay sends what it was given and waits for the ACK of every sequenced flit: its
  ``o_tx_idle`` is high while no body row is offered (``i_body_valid`` low), its body pipeline
  and stage are empty, ``o_outstanding`` is 0, no replay is in progress or requested and no
  NACK is pending. It keeps sending ACK, credit and NACK flits and any replay as usual: only
  new data stops, and only because none arrives.
* gys_credit keeps its counts: nothing of R, C, G, the outstanding credit or the resident slots
  changes because of the quiesce; credit flits are sent as usual while the lanes are up.
* *Quiesced* (gys_train_lp): ``lp_core_idle`` seen high for ``QUIESCE_SETTLE`` = 4 consecutive
  lane cycles and ``i_tx_idle`` high in the last of them. The settle covers the core-to-lane
  FIFO: a row written before ``lp_core_idle`` rose reaches the FIFO's read side (its pointer
  crossing, ``gys_async_fifo``: two stages) no later than the level crosses (``gys_sync``: two
  stages) plus one cycle, so ``i_body_valid`` is high then and ``o_tx_idle`` low.
* ACKs keep moving in both directions during the quiesce: the responder acknowledges the
  requester's flits with standalone ACK flits (ACK coalescing) and the requester the
  responder's, so each end's outstanding count reaches 0 within one ACK round trip plus
  ``ack_coal_timer``, replays included.

At the end of the quiesce each end decides alike: no traffic queued and ``LP_CTRL.EN`` set
sends CK_LP_REQ (requester) or CK_LP_ACC (responder); traffic queued withdraws the request
(requester) or sends CK_LP_REF (TRAFFIC) (responder). A responder that is disabled or has
traffic queued when the request arrives refuses at once, without quiescing.

The state
---------

Transmit idle (this end, S_LP_EOT): ``EOT_TAIL`` lane cycles after the EOT, ``o_tx_elec_idle``
rises on every physical lane; 2 lane cycles later (the level has passed gys_pcs's transmit
register, whose latency is 1 lane cycle on the gys_pcs unit page, and reached
``o_phy_tx_elec_idle``) ``o_tx_clk_en`` falls and the transmit clocks stop (section Clock
gates). That cycle is *transmit idle*.

Receive side in the state (this end, from the cycle it is *quiet* until the exit's training):

* Quiet: from ``o_rx_eot`` (the far end's EOT), or, in S_LP_EOT, from the first of alignment
  lost, lock lost on a receive lane in use, or no block popped for 128 lane cycles (the far end
  went idle and its EOT was not seen: ``LP_EOT_MISS`` event), or ``EOT_WAIT`` = 4096 lane cycles
  after this end's own EOT (also ``LP_EOT_MISS``).
* gys_train lowers ``o_rx_align_en`` at quiet. Lock lost, lock gained, alignment lost, BIP
  errors, AM check failures, deskew overflow, header errors and elastic-buffer errors fail no
  lane, start no retrain and count no error: ``o_lp_rx_quiet[p]`` (gys_train, per physical
  lane) masks the per-lane events of gys_pcs and gys_mlane and ``EVT_ALIGN_LOST`` where the top
  level assembles ``evt_lane_t``, and the interrupt causes those events feed. The mask of a lane
  ends at its first block lock in the exit's training (its LOCK_GAINED event is not masked), or
  at lanes up for a lane that never locks (which then fails as in any retrain, below).
* A bad control block, a CRC error or any other receive event cannot arise: gys_mlane pops
  nothing from quiet until ``o_rx_align_en`` rises again in the exit's training.

What stops and what keeps running in S_LP_EOT (after the framer stops), S_LP_IDLE and
S_LP_WAKE:

==================================  ========================================================
Item                                In the state
==================================  ========================================================
replay timer (gys_replay)           stopped and held (``i_retrain`` high; nothing is
                                    outstanding anyway); restarts as after a retrain
ACK coalescing count and timer      held; nothing is accepted in the state; the CK_RESYNC
                                    of the exit carries the ACK
credit timer and credit-flit        stopped and held (``i_lp_quiet``); the request level
request (gys_credit)                may stay high; the CK_RESYNC of the exit answers it
credit grants (gys_credit, core)    keep running: the receive buffer keeps delivering to the
                                    fabric, frees grow G, and the CK_RESYNC of the exit
                                    carries the new counts (cumulative, so none is lost)
receive buffer egress, fabric       keep running; the slaves accept until the queues fill
ports                               (and a beat in a queue is an exit cause)
attempt timer, join hold, watchdog  not running (they belong to the training states); the
(gys_train)                         exit's training starts them as in any retrain
BIP monitor, lock-loss and          off for the quiet lanes (above); no lane fails
alignment-loss handling
return-to-full-width counts,        held at zero (they count in S_UP); far-end return
far-end return counts               counts nothing (no TS arrive)
retrain count                       kept; the exit's training counts as a retrain for the
                                    three-in-a-row rule and its lanes up counts as a
                                    success (below)
sideband (gys_sb)                   runs: retry, keepalive, remote access, events, wake
                                    packets
counters, trace, histogram          run; ``LP_CYCLE`` counts every lane cycle of S_LP_IDLE
(gys_dbg)
registers, interrupts (gys_regs)    run; tuning values may be applied in the state
==================================  ========================================================

Exit
----

Exit causes, taken in S_LP_IDLE (a cause seen in S_LP_EOT is latched and taken in the first
cycle of S_LP_IDLE, so the PHY always sees a whole idle entry), first listed wins when several
come in one cycle, recorded in ``LP_STATUS.LAST_EXIT`` (``lp_exit_e``):

=====  ==========  ===========================================================================
Code   Cause       Condition (this end)
=====  ==========  ===========================================================================
0      NONE        no exit since the block reset
1      MSG         traffic queued at this end (a fabric message)
2      SW          ``CMD.LP_EXIT``, ``LP_CTRL.EN`` cleared, ``CMD.SW_RETRAIN`` or
                   ``CMD.CLEAR_FAILED``
3      FAR_SIG     the far end woke: the synchronized signal detect of a receive lane in use,
                   seen low since S_LP_IDLE was entered, high for ``SIG_WAKE_CYCLES`` = 16
                   consecutive lane cycles; or a good TS1 on a receive lane in use (S_LP_EOT
                   or S_LP_IDLE: the far end may have woken before this end saw its signal
                   go low; gys_mlane decodes TS on every lane whatever the alignment)
4      SB_WAKE     a sideband wake packet with the current epoch
5      LINK_RESET  the stay ended by a link reset (not an exit: the link trains from reset)
=====  ==========  ===========================================================================

Exit sequence (gys_train):

1. S_LP_WAKE, cycle 0: ``o_tx_clk_en`` rises; the gated logic gets its clock back from the
   next rising edge (``gys_clk_gate``'s latch).
2. Cycle ``GATE_LEAD`` = 4: ``o_tx_elec_idle`` falls on every physical lane; training lanes
   send TS1, failed and disabled lanes off; an end that woke on its own (cause MSG or
   SW) asks gys_sb for a wake packet (``o_sb_wake_req``, with the epoch). An end woken by the
   far end (FAR_SIG, SB_WAKE) sends none.
3. Cycle ``WAKE_CYCLES`` = 8: S_HOLD with ``o_retrain`` still high; from here the exit is a
   retrain: hold, lock, join, settle, TS2, alignment, up.
4. The far end sees signal detect *W* + *L* lane cycles after the fall (or the wake packet
   first), exits with FAR_SIG (or SB_WAKE) and wakes its own transmitters, which reach this end
   *W* + *L* later.
5. Lanes up: CK_RESYNC (ACK and every credit count), then the go-back-N of the retrain, which
   finds nothing outstanding, then new data. ``LP_UP`` event, the interrupt cause, the exit
   time sample.

What is kept: SEQ (the next SEQ to send), A, the receiver's L, the replay buffer (empty by
construction), R, C and G of every VC, the resident slots, the link-init state (no CK_INIT
follows), the FEC mode and receive mode, the failed-lane set and reasons, the lane-state
generation (an exit is not a clear, a link reset or a return, so it does not step), the receive
polarity and the retrain cause history (``LINK_STATUS[15:12]`` becomes LP_EXIT, code 14 of
``retrain_cause_e``, at the exit's start). Since both ends were quiesced, no data flit is in
flight at the entry, and the exit's CK_RESYNC carries the cumulative counts: nothing is lost or
duplicated across any number of entries and exits.

Width and numbering: the exit trains the training lanes (enabled, not failed) with the rules of
the protocol page. When every lane of the transmit map and of the receive map comes back, the
usable set is the one before the entry, so the width and the logical numbering are those the
link had. A lane that does not come back (no lock at the join end, not ready, silent) fails as
in any retrain (NO_LOCK, NO_TRAIN or SIG_LOST), is reported to the far end over the sideband,
and the spare replaces it or the width degrades: the numbering then changes as any repair
changes it.

Retrain count: the exit starts with the count of a retrain that follows a success, restarts
inside the exit's training count as in any retrain (three failures in a row take the link down),
and the lanes up that end the exit count as a success without ``i_progress`` (the link may stay
without traffic after the exit, and an exit is not a failed retrain). ``o_evt_retrain`` does not
pulse for an exit (``LP_EXIT_*`` events do).

Exit time: ``gys_train_lp`` counts lane cycles from the exit cause (the cycle S_LP_WAKE is
entered) to lanes up at this end, saturating at 65535, and gives the count to gys_dbg
(``o_lp_exit_valid``, ``o_lp_exit_time``) at lanes up: ``LP_EXIT_TIME`` holds the last and the
largest.

Clock gates
-----------

All in the lane clock (``i_clk_lane``); no other domain is gated. Each gated region has its
own ``gys_clk_gate`` (common cells page) inside its unit, with ``i_en`` = ``i_tx_clk_en`` and
``i_test_en`` = ``i_test_en`` (a new top-level input, scan: forces every gate open; tied low in
functional use):

=========================  ==================================================================
Unit                       Gated logic (lane clock)
=========================  ==================================================================
gys_replay                 the send path: ``gys_replay_prep`` (body intake, SEQ, body CRC, the
                           stage FIFO) and ``gys_replay_tx`` (issue stage, the replay buffer's
                           ``gys_ram_sp``, send stage, output FIFO)
gys_fec                    the encoder (transmit side), FEC mode or not
gys_mlane                  the transmit side: striper, AM and SKIP counters, block and TS
                           builders
gys_pcs (each lane)        the transmit side: scrambler, PRBS generator, polarity, bit-flip
                           injection, the transmit output register with
                           ``o_phy_tx_elec_idle``
=========================  ==================================================================

Not gated: gys_train (it watches for the exit), the window, ACK, handshake, timer and RTT state
of gys_replay (small, and needed by the status), gys_rx_check, the receive sides of gys_mlane,
gys_pcs and gys_fec, the read side of the core-to-lane FIFO and every other crossing cell (their
pointer synchronizers must keep running), the lane-domain sides of gys_regs and gys_dbg.

Enable (``o_tx_clk_en`` of gys_train, a register; reset value 1): low from *transmit idle*
(above) until S_LP_WAKE; high in every other state, and forced high while ``o_link_rst_n`` is
low (the gated flops have synchronous resets, which need their clock). A gated flop keeps its
value: the replay buffer and the scrambler state are kept, ``o_phy_tx_elec_idle`` stays high
while gated, and the first edges after the gate opens (``GATE_LEAD`` cycles before any gated
logic is asked to act) find every register as it was left. Hazards: the enable changes only
from a register in the same clock, so the gate's latch sees a stable value through each high
phase; no gated register feeds an ungated one while the gate is closed except as a held level
(``o_row_ready`` of gys_mlane and ``o_row_valid`` of gys_replay are low at the stop, since the
framer is stopped and the flit finished, and stay low).

Races
-----

1. **Both ends request at once.** Each end sends CK_LP_REQ only once quiesced with no traffic
   queued, so each request says what an acceptance says. A CK_LP_REQ received in REQUEST counts
   as the acceptance of this end's own request: the end sends CK_LP_ACC (for the far request)
   and enters ENTER. Both ends do the same, so both enter, and neither waits for an answer the
   other will not send (each end's ACC reaches the other in ENTER, where it is ignored; a lost
   one costs nothing). A CK_LP_REQ received in QUIESCE (this end's request not yet sent) makes
   this end the responder for the far request. The epoch is the one rule both ends must compute
   alike: the stay's epoch is the far request's epoch in RESPOND; when the requests crossed,
   the later of the two in serial order (``(a - b) mod 256`` in 1..127 means *a* is later;
   equal is equal), which both ends compute from the same two values. Epochs are equal in
   normal running (both ends count the same entries from the same link reset); the rule also
   brings two that differ back together. The entry cause of each end is its own
   (``LP_STATUS.LAST_ENTRY``); no deadlock: every state of the handshake ends by an answer, a
   resend limit, a retrain or a link reset.
2. **A message arriving during quiesce.** At the requester before its CK_LP_REQ starts (as seen
   in the lane domain at the end of the quiesce): the request is withdrawn (TRAFFIC), no flit is
   sent, grants resume at once. After its CK_LP_REQ has started: the message waits in its queue;
   if the far end accepts, the state is entered and the exit starts in the first cycle of
   S_LP_IDLE (cause MSG); the message is granted after the exit. At the responder during its
   quiesce: CK_LP_REF (TRAFFIC) at its end. In S_LP_EOT at either end: the exit cause is latched
   and taken in the first cycle of S_LP_IDLE. A message is never lost or reordered: it stays in
   its ingress queue throughout.
3. **A refusal.** The requester takes CK_LP_REF in REQUEST (its epoch): withdraw with the far
   reason; grants resume in the same cycle (``o_lp_hold`` falls; through the core's
   synchronizer two to three core cycles later); the idle timer restarts from zero, so an idle
   end asks again only after another full idle period; a software entry is not retried
   (software reads ``LP_STATUS``). The responder that refused resumes at once too.
4. **A lane failing during the exit.** The exit is a retrain: the lane does not lock or not
   train within the join hold and fails (NO_LOCK, NO_TRAIN, SIG_LOST), its repair request goes
   over the sideband, the spare substitutes or the width degrades, and the link comes up without
   it. The exit time grows by up to the join hold. Nothing was in flight, so nothing is lost. A
   lane that fails after the exit is an ordinary lane failure.
5. **The sideband down in the state.** No wake packet is sent (gys_sb drops a wake request while
   ``SB_STATUS.UP`` is low) and none arrives: the exit is in-band only, the far end waking on
   signal detect (FAR_SIG). The sideband's own resync and down flag run as always. A wake packet
   still in the window when the sideband goes down is dropped with the window.
6. **A retrain request during quiesce.** Any retrain cause in QUIESCE, REQUEST or RESPOND
   (replay count, software retrain, lock or alignment lost, BIP, far-end TS1, a lane failure
   in use) withdraws this end's part of the handshake (reason RETRAIN, no answer sent) and the
   retrain runs as usual; after it the end is ACTIVE with grants resumed. The far end sees this
   end's TS1 and retrains too, which withdraws its part. A request or answer received after the
   retrain has been seen is stale (its epoch, or its state) and ignored. In S_LP_EOT a software
   retrain is an exit cause (SW), and the receive-side causes are the far end going idle.

Further hazards, resolved by the same rules:

* A lost CK_LP_REQ (CRC error at the far end; control flits are never replayed): no answer; the
  requester sends it again after ``replay_timer`` lane cycles (0 counts as 1024), up to
  ``LP_REQ_TRIES`` = 4 sends, then withdraws (NO_ANSWER). A far end of a release without this
  state (a bad control flit there) never answers, so the requester withdraws the same way.
* A lost CK_LP_ACC: the responder's EOT follows it; the requester takes the EOT as the
  acceptance. If the EOT is lost too, the requester sees the far end go idle in REQUEST as an
  alignment or lock loss, a retrain cause: it withdraws and retrains, its TS1 wake the far end
  (FAR_SIG in S_LP_IDLE, or a TS1 in S_LP_EOT), and both train back: an entry turned into an
  exit, with nothing in flight.
* A lost CK_LP_REF: the requester resends its request; the responder, ACTIVE again, decides
  anew.
* A wake packet arriving after the far end's in-band wake (this end already in EXIT), or with
  another epoch, or outside the state: ignored.
* Both ends wake at once: each is in EXIT when the other's signal or wake packet arrives, which
  is then ignored; the two retrains meet as any two retrains do.
* ``LP_CTRL.EN`` cleared in REQUEST: the request stays out (the far end may accept); the entry
  then completes and exits at once (SW).

Sideband wake packet
--------------------

A sideband packet type is added to the gys_sb unit page's table, taking the sequenced type 15,
reserved today ("acknowledged, otherwise ignored", so a far end without this state ignores it):

============  ======  ====  ===============================================================
type          value   seq   payload
============  ======  ====  ===============================================================
LP_WAKE       15      yes   [7:0] the sender's LP epoch of the stay it ends
============  ======  ====  ===============================================================

* Sent by gys_sb on ``i_lp_wake_req`` (a pulse from gys_train through a ``gys_pulse_sync``, the
  epoch through ``gys_bus_sync``) while ``SB_STATUS.UP`` is high; dropped while it is low. It
  shares the window, the retry and the line with the other messages, in order.
* Received: ``o_lp_wake_valid`` (a pulse, with ``o_lp_wake_epoch``) to gys_train through a
  ``gys_pulse_sync``; gys_train takes it as the exit cause SB_WAKE in S_LP_IDLE (or latched in
  S_LP_EOT) when the epoch is the stay's, and ignores it otherwise.
* Events: ``EVT_SB_WAKE_TX`` and ``EVT_SB_WAKE_RX`` (sideband singletons, below).
* A packet takes about 1,200 core cycles on the line at the reset divider (about 940 lane
  cycles), so with a PHY wake time *W* below that the in-band wake arrives first; the packet
  matters where the far receiver's signal detect is slow or unreliable in electrical idle.

Registers
---------

Fields on the register page (planned). The offsets 0x002C (GEN), 0x01C8 (TUNE), 0x042C
(STATUS) and 0x1800 (DBG) are unused in today's map (the register page and ``gys_reg_pkg``
name none of them), and so are bits 3:2 of ``CMD`` and cause 8 of ``IRQ_LINK``:

* ``LP_CTRL`` (0x002C, GEN block, RW, reset 0): [0] ``EN`` (this end may request the state and
  accepts the far end's requests; clearing it in the state exits with SW), [1] ``IDLE_EN`` (the
  idle timer may request the state; needs ``EN``). Immediate, no apply.
* ``CMD`` (0x0024, WO): [2] ``LP_ENTER`` (software entry command), [3] ``LP_EXIT`` (software
  exit command). The commands sit in the existing command register because access types are
  per register: a command bit in the RW ``LP_CTRL`` would read back as written.
* ``LP_IDLE_TIMER`` (0x01C8, TUNE block, effect *apply*, reset 65536): [23:0] core cycles
  without traffic and with nothing unacknowledged before the idle timer requests the state;
  values below 64 act as 64.
* ``LP_STATUS`` (0x042C, STATUS block, RO): [2:0] ``STATE`` (``lp_state_e``), [6:4]
  ``LAST_EXIT`` (``lp_exit_e``), [10:8] ``LAST_REFUSAL`` (``lp_ref_e``: 0 none, 1 DISABLED,
  2 TRAFFIC, 3 NO_ANSWER, 4 RETRAIN, 5 SW), [11] ``REFUSAL_FAR`` (the last refusal was the far
  end's CK_LP_REF; 0: this end withdrew or refused), [13:12] ``LAST_ENTRY`` (0 none, 1 SW,
  2 IDLE, 3 FAR: entered as responder), [23:16] ``EPOCH``.
* ``LP_EXIT_TIME`` (0x1800, DBG block, RO, reset 0): [15:0] the last exit time, [31:16] the
  largest since the last counter clear (``DBG_CMD[0]``), lane cycles from the exit cause to
  lanes up at this end, saturating.
* Interrupt: ``IRQ_LINK`` cause 8, ``LP``: the state was entered (S_LP_IDLE reached) or an
  exit completed (lanes up after an exit); ``LP_STATUS`` tells which.
* ``LINK_STATUS[3:0]`` takes the link states 10 to 12; ``LINK_STATUS[15:12]`` code 14
  ``LP_EXIT``.

Events, counters, trace
-----------------------

Lane group 14, ``EVG_LP`` (codes 0x1E0 + *k*, events page), from gys_train; the index *k* is
the event kind, not a lane (as the FEC histogram group's index is its bin):

=====  ==============  =====================================================================
*k*    Name            Fires
=====  ==============  =====================================================================
0      LP_REQ_SENT     this end started a CK_LP_REQ (first sending of a request only)
1      LP_REQ_RCVD     a good CK_LP_REQ received
2      LP_ACC_SENT     this end started a CK_LP_ACC
3      LP_REF_SENT     this end started a CK_LP_REF (a refusal given)
4      LP_REF_RCVD     a CK_LP_REF for this end's request received (a refusal taken)
5      LP_WITHDRAW     this end withdrew its part of a handshake (traffic, no answer, retrain,
                       software)
6      LP_ENTRY        the state was entered (S_LP_IDLE reached)
7      LP_CYCLE        every lane cycle in S_LP_IDLE (counted only, never traced)
8      LP_EXIT_MSG     exit with cause MSG
9      LP_EXIT_SW      exit with cause SW
10     LP_EXIT_SIG     exit with cause FAR_SIG
11     LP_EXIT_SB      exit with cause SB_WAKE
12     LP_EOT_MISS     receive side quiet without the far end's EOT
13     LP_UP           lanes up at the end of an exit
14-15  --              never fire
=====  ==============  =====================================================================

Sideband singletons: 0x013 ``EVT_SB_WAKE_TX`` (wake packet sent, resends not counted),
0x014 ``EVT_SB_WAKE_RX`` (wake packet received with a good CRC, before the epoch check).

Counters are the event counters of gys_dbg selecting these codes: entries (``LP_ENTRY``),
refusals (``LP_REF_SENT``, ``LP_REF_RCVD``, ``LP_WITHDRAW``), exits by cause
(``LP_EXIT_*``), cycles in the state (``LP_CYCLE``, 48 bits: over eight days at 390.625 MHz);
the exit time last and largest is ``LP_EXIT_TIME``. Trace: a new trace group 11,
``TRG_LP``, captures the group's events but ``LP_CYCLE``; the sideband singletons are in the
sideband trace group (1).

Targets
-------

* Nothing lost or duplicated across any number of entries and exits, under random traffic at
  both ends, at both configurations: every message once and in order, the credit balance, and
  every counter value against the reference model (test plan, low-power tests).
* Exit time (measured, stated with the make target and test that measured it, at the lane
  model's *W*): from the exit cause at the waking end to lanes up at both ends, and to the first
  message at the far fabric. Budget from the training latencies of the gys_train unit page,
  with *L* the one-way latency of a TS block: the far end wakes at about *W* + *L*, its TS1
  reach this end at about 2 *W* + 2 *L*, and the training that follows takes the steps of a
  retrain without the two drains, about 2 *W* + 5 *L* + 300 lane cycles in all (about 1,600
  lane cycles at *W* = 512, *L* = 50). Target of this page: at most 2 *W* + 1,024 lane cycles at
  SOCKET x8 with *L* up to 50 and every lane coming back; with a lane failing in the exit,
  at most 2 *W* + 8192 lane cycles (the lane-repair target). Not measured yet.
* Entry time (stated, not a target): from the request to S_LP_IDLE at both ends, about one ACK
  round trip plus ``ack_coal_timer`` plus a flit time for each flit of the handshake.
* The other SOCKET targets hold with the state enabled and not entered (the feature adds nothing
  on the data path).
