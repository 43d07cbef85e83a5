gys_mlane: multi-lane striping, markers and deskew
==================================================

One instance per direction pair, lane clock. Ports and handshake rules are those of the unit
interfaces page, section gys_mlane, with one added parameter ``CFG_ID`` (default ``8'h77``;
the top passes ``gys_pkg::cfg_id(NUM_VCS, NUM_LANES)``), carried in TS1/TS2, and two inputs
from gys_train for FEC (FEC page, FEC mode in the block): ``i_fec_offer`` (this end offers FEC:
every TS1/TS2 goes out as TS1F/TS2F) and ``i_fec_mode`` (the link is in FEC mode: the null
idle flit goes out in its line form). Both are levels that change only while the lanes are out
of data mode (asserted). The lane format page defines the block types, striping, AM, BIP-8,
SKIP and deskew rules implemented here. The file list ``mlane.f`` starts with
``rtl/fec/gys_fec_pkg.sv`` (the null idle flit's line form), which needs ``gys_pkg`` before it.

Structure
---------

========================  =================================================================
Module                    Function
========================  =================================================================
``gys_mlane``             top, parameter checks
``gys_mlane_tx``          block-time sequencer, striper, null idle flit (both forms), AM with
                          BIP-8, SKIP, TS1/TS2 (or TS1F/TS2F) and LIDLE per physical lane,
                          transmit lane map
``gys_mlane_rx_class``    per physical lane: block classification (good and damaged AMs),
                          bad-control count, TS decode of both kinds (also inverted), the
                          register stage of the kept blocks
``gys_mlane_deskew``      receive lane map, one ``gys_fifo`` deskew FIFO per logical lane,
                          AM alignment and check, failed-check count and ``AM_BAD`` per
                          logical lane, BIP-8 check, deskew overflow, the set of physical
                          lanes carrying aligned logical lanes
``gys_mlane_destripe``    row assembly, flit grid, ``o_row_first``
========================  =================================================================

Transmit
--------

Sequencer
~~~~~~~~~

The sequencer decides one cycle ahead what the next block time carries, and registers it
(``slot_r``: none, AM, SKIP, data), so ``o_row_ready`` is a register output, masked only in
the cycle where the lanes have just left data mode (link reset, end of a drain): that block
time is not sent, so no row is taken in it:

1. Some physical lane has just entered ``LTX_DATA``: AM (the width ``i_tx_width`` is latched
   for the data session).
2. In data mode, at a flit boundary, after at least ``am_interval`` data block times since the
   last AM: AM.
3. ``skip_interval`` block times since the last SKIP: SKIP, on every physical lane not off
   (data, TS1/TS2 and LIDLE lanes alike, so the far-end elastic buffers are compensated also
   during training). A SKIP due together with an AM comes right after it. A SKIP may fall inside
   a flit; it shifts nothing since the receiver drops it.
4. In data mode otherwise: a data block time of the current flit.

``am_interval = 0`` sends only the AM on entering data mode; ``skip_interval = 0`` disables
SKIP. The AM counter counts data block times (null flits included). The sequencer uses
``am_interval`` with its low five bits taken as zero, the value the TS carry to the far end
(``am_int``, in units of 32 data blocks: lane format page), so every AM falls exactly after
that many data blocks per lane and the far end's deskew counts the same interval.

Striper
~~~~~~~

At width code *w* (W = 2^w logical lanes) a flit is 32/W block times and a row
``R = NUM_LANES/W`` block times. In block time *bt* of a flit logical lane *l* sends row block
``(bt mod R)*W + l``. The row is pulled (``o_row_ready``) in the block time that starts it: the
first block time of a row sends straight from ``i_row_data`` and stores the row, later block
times send from the stored row.

* At a flit boundary ``o_row_ready`` is high whatever ``i_row_valid`` is. With no row offered the
  flit is the null idle flit: all blocks zero except block 31 (logical lane W-1, last block
  time), whose high half is ``NULL_FLIT_CRC`` (flit bits 2016..2047). With ``i_fec_mode`` the
  null idle flit is its line form instead: bytes 0 to 235 zero and
  ``gys_fec_pkg::FEC_NULL_TAIL`` in bytes 236 to 255 (the CRC field and the parity: the high
  half of block 29, then blocks 30 and 31), a constant selected by the block index, as the
  framer form is. The mode is stable in data mode (asserted), so a flit never mixes the two
  forms. No row is pulled during a null flit.
* Once a flit's first row is taken, ``o_row_ready`` pulls every further row at the width's pace;
  ``gys_replay`` offers them back to back (asserted).
* Pull rate: one row per data block time at full width, one per two block times at half width,
  and so on; none in AM and SKIP block times.

Physical lanes
~~~~~~~~~~~~~~

Per physical lane *p*, by ``i_tx_mode[p]``:

===========  ==================================================================================
Mode         Block
===========  ==================================================================================
LTX_IDLE     LIDLE (SKIP in SKIP block times)
LTX_TS1/TS2  TS block: pattern, ``CFG_ID``, ``i_tx_ts_rx_good``, physical lane *p*, this end's
             AM interval in units of 32 data blocks (``am_int``), ``i_tx_ts_lsg``; TS2 also
             carries ``i_tx_ts_log_lane[p]`` and the width. These two fields are zero in TS1
             (the lane format page marks them "(TS2)"). Type TS1/TS2, or TS1F/TS2F while
             ``i_fec_offer`` is set. SKIP in SKIP block times.
LTX_DATA     the block of the active logical lane *l* with ``i_tx_map[l] = p`` (AM or data), or
             SKIP; LIDLE if no active logical lane maps to *p*
LTX_OFF      constant LIDLE, no SKIP (the PCS scrambles it)
LTX_WAIT     constant wait LIDLE (lane-off code ``LOFF_WAIT`` in bits 15:8), no SKIP: the lane
             is failed here for a reason that waits on the far end (gys_train)
===========  ==================================================================================

AM fields: logical lane, width (latched), BIP-8 and its complement, ``AM_PATTERN``. BIP-8 per
logical lane is the XOR of the byte lanes of every data block sent since the previous AM,
before scrambling; the AM on entering data mode carries zero.

Transmit latency: **1 lane cycle** from the row transfer to ``o_tx_blk_*`` (then 1 in
``gys_pcs``: 2 lane cycles from the row to the PHY word).

Receive
-------

Cycle A (from the ``gys_pcs`` output registers to the classification register):

* ``gys_mlane_rx_class``, every physical lane whatever the map. AM candidate test
  (``gys_pkg::am_kind``, a function of one 64-bit block and its header, so a wider lane word
  applies it per block): a *good AM* has header SH_CTRL, type ``BT_AM`` and ``AM_PATTERN``
  exactly; a *damaged AM* is any other block whose header is not SH_DATA (SH_CTRL, 00 or 11)
  and whose type and pattern (40 bits) differ from ``BT_AM`` and ``AM_PATTERN`` in at most
  ``AM_TOL_BITS`` = 6 bits. Kept for deskew: data blocks (header SH_DATA, and blocks with an
  invalid header that are not damaged AMs, so the lane's block count stays right; the CRC
  catches their content), good AMs and damaged AMs. Dropped: SKIP, LIDLE, TS. A control block
  of unknown type, a TS with a wrong pattern, or a block of type ``BT_AM`` beyond the
  tolerance pulses ``o_evt_bad_ctrl[p]`` and is dropped; a damaged AM never does (asserted).
  No block is both: a good TS is at least nine of the 40 bits from an AM, LIDLE and SKIP (zero
  payload) twenty.
* Mismatch count: the 40 compare bits are XORed with the constants, counted per byte by a
  tree of two-input adds (2, 3, then 4 bits: 0 to 8), and the five byte counts summed by a
  second tree, ``(type + pattern byte 0) + (byte 1 + byte 2)``, plus byte 3, into 6 bits
  compared with ``AM_TOL_BITS``: six levels of adds of at most 6 bits, then the compare, no
  carry chain across the 40 bits.
* Classification register, per physical lane: the kept flag (reset), and with it the 64-bit
  block and its AM kind (loaded with each kept block). The mismatch count does not feed the
  FIFO write and pop decision in the same cycle, and every lane, AM or data, takes the same
  cycle, so the lanes stay in step. FIFO entry flag, ``gys_pkg::am_kind_e`` (2 bits):
  ``AMK_DATA`` 0 (not an AM), ``AMK_GOOD`` 1, ``AMK_DAMAGED`` 2; 3 is never written
  (asserted).
* TS decode: a control block of type TS1, TS2, TS1F or TS2F (``gys_pkg::is_ts1``,
  ``is_ts2``) with ``TS_PATTERN`` gives ``o_rx_ts_valid`` (registered) with the block in
  ``o_rx_ts``, its type kept, so gys_train sees the far end's FEC offer; a data-header block
  whose complement is such a TS gives the complemented (true) fields with ``o_rx_ts_inv``.
* Wait flag ``o_rx_far_wait[p]`` (registered, reset clear): set by a wait LIDLE (header SH_CTRL,
  payload exactly ``{LOFF_WAIT, BT_LIDLE}``), or by its inverted form (header SH_DATA, payload
  the complement) where inverted decode is on, cleared by any other valid block but SKIP, which
  the far end never sends on a failed lane and the elastic buffer may repeat. A far end sends
  one kind of block on a lane it has failed for as long as it stays failed, so the flag tells
  gys_train what the far end holds the lane failed for. The inverted form counts because this
  end may not know the polarity of a failed lane it has never trained; it is off on aligned
  data lanes as inverted TS decode is, so no data block is taken for it.
  Inverted decode is off on the physical lanes that carry an active logical lane while
  aligned: their polarity was set during training, and a data block whose complement happens
  to match (the eight-bit type, one of four values, and the ten-bit pattern: about 6,000 per
  second per lane at line rate) must not
  look like a TS (it would read as a far-end retrain request). On the other lanes such a
  false inverted TS can only come before alignment and is a bad TS to the training tracker
  (it restarts the readiness count, which no longer matters there).
  Normal TS decode (control header) stays on everywhere.

Cycle B (from the classification register):

* Lane map: logical lane *l* takes physical lane ``i_rx_map[l]`` and writes its deskew FIFO
  (``gys_fifo``, ``DESKEW_DEPTH`` entries of 66 bits: AM kind and block) when active
  (``l < 2^i_rx_width``) and ``i_rx_align_en``.

FIFO heads, first-word fall-through, in the same cycle B. A lane whose FIFO is empty offers the
block arriving in the same cycle as its head (bypass); the block is written into the FIFO only when
it is not popped in that cycle (an AM waiting for the other lanes), and the FIFO is empty then. The
bypass matters at the largest skew: ``gys_fifo`` frees a popped entry for a push only in the next
cycle, so without it the latest lane would spend a cycle in its FIFO and the earliest lane, full,
could not take its block in the cycle of the common pop, one block less of tolerance. Timing: the
bypass puts the lane-map select, the head compares and the pop decision in one lane cycle, from the
classification register to the FIFO write enables (no RAM); the AM kinds arrive there as register
bits, so the 40-bit mismatch count stays in cycle A.

===========  ====================================================================================
State        Action
===========  ====================================================================================
DSK_OFF      ``i_rx_align_en`` low: FIFOs flushed, nothing written
DSK_HUNT     data at a head is popped and dropped; an AM (good or damaged) waits. When every
             active head is an AM, all pop together; if every AM is good and carries its own
             logical lane number and the width the lanes are aligned (``o_rx_aligned``), the
             BIP-8 accumulators clear and the flit grid starts; otherwise hunting goes on
DSK_ALIGNED  all active heads valid and data: all pop, BIP-8 accumulates. All heads AMs (good or
             damaged, any fields): the AM check (see AM check): all pop, BIP-8 compared per
             lane (``o_evt_bip_err`` and ``o_bip_err_bits``, see BIP check), accumulators
             clear, the grid restarts; a failed check fires ``o_evt_am_bad[l]`` and a lane's
             ``AM_LOSS_CHECKS``-th failed check in a row also loses the alignment
             (``o_evt_align_lost``, back to hunting). Any other mix with all heads valid:
             ``o_evt_align_lost``, back to hunting on the heads as they are. Some head empty:
             wait. A timeout (see Alignment timeouts) comes before all of these but an
             overflow: ``o_evt_align_lost``, back to hunting, nothing pops
===========  ====================================================================================

A write into a full FIFO flushes all FIFOs the next cycle and restarts hunting (with
``o_evt_align_lost`` if aligned), and names the lanes too late (see Lanes too late). In the
flush cycle nothing pops and no alignment is taken: the heads of that cycle are being discarded
and the overflowed lane has lost a block, so an alignment there would shift that lane by one
block. Skew tolerance: up to ``DESKEW_DEPTH - 1`` blocks between the earliest and the latest
lane (15 at SOCKET, 3 at TESTCHIP), counted at the FIFO inputs, so it includes the lanes'
elastic-buffer phases.

Lanes too late
~~~~~~~~~~~~~~

The lane format page's rule, "a FIFO that fills before alignment marks the skew too large for
that lane", names the late lane, not the FIFO that filled:

* While hunting a lane that has shown its AM holds it at the head of its FIFO; the FIFO fills
  ``DESKEW_DEPTH`` blocks after the AM arrived. At the overflow the active lanes with no AM held
  in their FIFO (data at the head, an empty head, or an AM arriving in this very cycle through
  the bypass: a skew of exactly ``DESKEW_DEPTH``) are too late (``late``).
* After the flush the late lane's own AM arrives first and fills its FIFO while the early lanes
  wait for their next AM; seen alone that overflow would name the early lanes. The two
  overflows of an AM period lie the skew apart one way and the AM period less the skew the
  other, so an overflow names lanes only when at least half the far end's AM interval
  (``i_am_interval / 2`` lane cycles) has passed since the last flush or the start of hunting:
  ``hunt_cnt_r`` (15 bits, saturating) counts the hunting cycles and restarts at every flush
  (``flush_r``) and whenever the deskew is not hunting; its compare is registered
  (``timed_r``). With ``i_am_interval = 0`` the far end sends one AM, on entering data mode,
  and the first overflow since hunting began (``hunt_ovf_r``) names lanes. A skew of half an
  AM interval or more (hundreds of blocks, far beyond any FIFO) is not told apart.
* While aligned a FIFO fills only when some lane stops delivering blocks (its head empty, no
  pop): the lanes whose FIFO is empty are named.
* The named lanes pulse ``o_evt_deskew_ovf[l]`` (registered, the cycle after the overflow); an
  overflow that names no lane pulses nothing, so the count per logical lane (``DESKEW_OVF``)
  is the late lane's. While hunting the named lanes are also kept (``late_r``, cleared when
  the deskew is not hunting) and given in ``o_align_no_am``, so gys_train fails them at its
  alignment watchdog expiry (reason ALIGN) and retrains without them. A late lane is named
  within about one AM period of the first AMs reaching the hunting receiver, then once per AM
  period (the lane bench, ``skew_beyond``: 15 pulses on the late lane in a watchdog of 4,096
  lane cycles at an AM interval of 256), well inside the watchdog.
* Timing: ``late`` is an AND-OR of the FIFO valid flags and the head AM kinds already used by
  the pop decision; with ``any_ovf`` and ``timed_r`` it feeds only registers (``ovf_r``,
  ``late_r``). The 15-bit count, its increment and its compare with ``i_am_interval[15:1]``
  (a tuning value, stable while hunting) are register to register.

AM check
~~~~~~~~

At each AM pop while aligned every active lane's head is checked: the check passes for a good
AM with the lane's own logical lane number and the width (the compares of the acquisition);
it fails for a damaged AM and for a good AM that names another lane or width. Either way the
block is taken as the lane's AM: its BIP-8 fields are compared (a bit error in them is a BIP
error), the accumulators clear and the flit grid restarts, so one damaged AM costs neither
the alignment nor a flit.

* Failed-check count per logical lane (``chk_cnt_r``, 3 bits, reset): a failed check adds
  one, a passed check clears it, and it clears whenever the deskew is not aligned, so it
  starts at zero with every acquisition and inactive lanes stay at zero (asserted).
* Loss: a lane whose count holds ``AM_LOSS_CHECKS`` - 1 = 3 and fails again loses the
  alignment at that check. The check is still complete (the AMs pop, BIP-8 is compared,
  ``AM_BAD`` fires), then the deskew goes back to hunting and re-acquires at the next AMs
  with every lane good; ``o_align_bad`` names the lanes whose count ran out (see Lanes behind
  an alignment loss). The count in the register therefore never reaches ``AM_LOSS_CHECKS``
  (asserted). Random line errors make four damaged AMs in a row on one lane practically
  impossible; they come from a lane that is failing (or whose far end names another lane),
  which then fails with the ALIGN reason at the second such loss in a row.
* ``o_evt_am_bad[l]``: registered, one lane cycle after the AM pop (the BIP event comes one
  cycle later still), one pulse per failed check, per logical lane; it fires only for a check
  while aligned (asserted), also at the losing check. The debug unit counts it as
  ``AM_BAD`` (code 0x1D0 + logical lane, trace group 7).
* Timing: ``chk_last`` (count equal to 3) comes from the count register alone, so the loss adds
  one AND-OR over the lanes to the next-state logic, beside the pop decision, which does not
  depend on the count.

Alignment timeouts
~~~~~~~~~~~~~~~~~~

A far end that stops sending on every lane this end receives on (its link disabled or reset,
every used lane failed at its end, a PHY that drops receive valid or delivers a constant word)
leaves the heads empty, or full of data without AMs; neither is a mix of AMs and data, so the
rules above would wait for ever. Two counters, cleared whenever the deskew is not aligned, turn
that into an alignment loss, so gys_train retrains (``i_evt_align_lost`` in S_UP):

* Stall: lane cycles in DSK_ALIGNED without a pop. At ``STALL_CYCLES`` = 128 alignment is lost.
  A healthy aligned link pops in every lane cycle but SKIP block times (one in
  ``skip_interval``, at least every other cycle), SKIP repetitions and deletions of the elastic
  buffers (one lane cycle each) and the far end's valid-low cycles, a few cycles in a row at
  most. The far end's own retrain sends TS1, which retrains this end within its decode time;
  this end's drain (64 cycles in S_DRAIN) ends before the stall count could fire.
* AM timeout: data pops since the last AM pop. At ``2 * am_interval + AM_MARGIN`` (64), with
  ``am_interval`` the far end's interval (``i_am_interval``: gys_train latches the ``am_int``
  field of the far end's TS2 with the receive map), not zero, alignment is lost. The far end
  sends an AM after ``am_interval`` data block times (a multiple of 32, so at a flit boundary),
  so the count reaches at most ``am_interval`` on a healthy link. It counts data blocks, not
  lane cycles: no SKIP rate and no clock offset moves it. The two ends may use different AM
  intervals (each ``AM_INTERVAL`` takes effect at its link reset, and every training carries it
  again). ``am_interval = 0`` disables the check.

Detection: a silent far end is seen ``STALL_CYCLES`` lane cycles after the last block it sent
left the lane skew, elastic buffer and receive stages (about 10 to 25 cycles), plus the event
register; a far end sending data without AMs between ``am_interval + 64`` and
``2 * am_interval + 64`` data blocks after it stopped the AMs. The lane bench measures both
(``far_mute``, ``far_stuck``). The two counts (8 and 18 bits) and their compares are registers
off the pop path: the timeout flags enter the pop decision early, from registers (the stall
count's compare with a constant, and the AM timeout flag registered one cycle late, which the
margin covers). A timeout names no lane (``o_align_bad`` zero): when every lane stops, the
far end, not a lane, is at fault.

Lanes behind an alignment loss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For gys_train's ALIGN reason, registered beside the pop logic so they add nothing to the pop
path. While aligned the deskew counts the data pops since the last AM pop; at each AM check
that count is the AM spacing (``gap_r``), the position at which the next AMs are due. At the
acquisition no spacing has been measured yet, and the far end's ``am_interval`` from its TS2
(the spacing its transmitter uses) stands in. At the loss of the failed-check count the lanes
whose count ran out are named (see AM check). At a loss with every head valid and AMs (good or
damaged) mixed with data:

* at the AM position (count equal to the spacing) the lanes without an AM are named: a lane
  late by a block, or whose AM is damaged beyond the tolerance (kept as data or dropped);
  a lane with a damaged AM there is not named, since it kept its position;
* before it, the lanes showing an AM are named: a lane early, that lost blocks (a word lost on
  the line, an elastic-buffer overflow);
* past it (every lane missed the AM position, so none is singled out) the rule below applies.

This works at every width: at x2 one head is an AM and the other data, and the AM position
tells which of the two moved. With ``am_interval = 0`` (no position known) the minority is named
instead: when most heads are AMs the lanes without one, when fewer than half are the lanes
showing an AM, on a tie (always at x2 with one lane each way) none. A far end with another AM
interval than the one its TS2 carried (not possible with this design's transmitter) would be
seen at its first AM (all heads AMs, not at the expected count): the AM check passes and the
measured spacing replaces the stand-in. At an overflow and at a
timeout none is named. The named physical
lanes (``o_align_bad``) come in the cycle of ``o_evt_align_lost``. While hunting, a set of the
active lanes that have shown a good AM at their head since hunting began gives, once it is not
empty, the others (``o_align_no_am``), so a watchdog expiry can name a lane whose AMs never
arrive good (none, or only damaged ones: the acquisition needs good AMs); it also gives the
lanes named too late at an overflow (see Lanes too late). gys_train fails a
lane only when it is named at two losses in a row, so one stray error on a lane costs a
retrain, not the lane. At x1 a single lane cannot be out of step with another: it loses
alignment only at its fourth failed AM check in a row (named) or by a timeout.

The destriper writes the popped blocks into row block ``(bt mod R)*W + l`` and sends the row
when its last block time is in (``o_row_valid`` registered, ``o_row_first`` on row 0 of a
flit). The grid restarts at each AM pop and whenever not aligned; a partial row is dropped.

BIP check
~~~~~~~~~

At the AM check lane *l*'s mismatch is ``(bip ^ acc) | (bip_inv ^ ~acc)`` (8 bits; ``acc`` the
lane's accumulator): a bit position is errored when either copy in the AM disagrees. The
mismatch is registered (stage 1); stage 2 registers its popcount as ``o_bip_err_bits[l]``
(0 to 8) and its OR as ``o_evt_bip_err[l]``, so the count and the event leave together, two
lane cycles after the AM pop, and the count is nonzero exactly with the event. The popcount of
8 bits sits alone in its stage, off the pop-decision path. gys_train compares the count with
``bip_thresh``; the event is the per-lane BIP error count for the counters (one per errored AM).

SKIP race
~~~~~~~~~

SKIP blocks never reach the deskew FIFOs, and aligned lanes pop only when every active head is
valid, so a SKIP deleted or repeated by a lane's elastic buffer in any block time, including the
block time where the other lanes carry an AM, changes neither the FIFO contents nor the pop
order. Valid-low cycles from the elastic buffers are absorbed the same way.

Receive latency
~~~~~~~~~~~~~~~

* ``i_rx_blk_*`` of the latest lane to ``o_row_valid``: **2 lane cycles** at full width
  (classification register, then the pop through the bypass and the row register); at smaller
  widths the row waits for its last block time (R - 1 more pops). The classification register
  adds one lane cycle (1.28 core cycles) to every received row, AM or data, on every lane.
* End to end in the smoke bench (two ends looped through wires, no skew, x8 SOCKET): row
  transfer at one end to ``o_row_valid`` at the other about 12 lane cycles, of which 2
  transmit, about 8 in ``gys_pcs`` receive (2 front end, about 6 elastic buffer) and 2 here.
  The lane bench (zero-delay channel that registers each word once, as a PHY does; ``lane``
  latency, ``make test``, seed 1) measures 15 lane cycles for every flit from the first row
  taken at one end to that row out of the other, at x8 SOCKET and x2 TESTCHIP, against a
  budget of 15 (14 before the classification register): the budget has no lane cycle left.

Assertions
----------

* Transmit: width within the configuration and stable in data mode, lane modes legal, per
  physical lane at most one logical lane mapped (one-hot), active logical lanes mapped to an
  existing physical lane, slot one-hot, rows inside a flit offered back to back, ``i_row_first``
  exactly on flit boundaries, rows pulled only in data block times, AM only at flit boundaries.
* Transmit FEC: ``i_fec_mode`` stable in data mode, ``i_fec_offer`` stable while a lane sends
  TS.
* Classification: TS and bad control blocks never kept, a damaged AM always kept and never a
  bad control block, no AM kind on a data-header block, kept blocks with a legal AM kind, TS
  reported with the right pattern and a TS type.
* Deskew: state legal, no pop from an empty FIFO, active lanes pop together, data and AM pops
  exclusive, overflow followed by a flush, no pop in a flush cycle, ``DESKEW_OVF`` only at an
  overflow that names lanes, lanes named too late active and kept only while hunting, the
  hunting count restarted by a flush, timeouts only while aligned
  and with no pop, stall count within its bound, a waiting bypassed block
  always written, FIFO levels within depth, no write to inactive lanes, BIP errored bit count
  at most 8 and nonzero exactly with the lane's BIP event, AM checks only while aligned,
  ``AM_BAD`` only after an AM check while aligned, the failed-check count below
  ``AM_LOSS_CHECKS`` and zero while not aligned or on an inactive lane, a count running out
  losing the alignment at that check,
  receive width within the configuration, receive map in range and unique over active lanes
  (the FIFOs carry their own assertions).
* Destripe and top: block time within the flit, rows only while aligned, transmit headers legal.

Choices where the specification is silent
------------------------------------------

* SKIP also during LIDLE and TS modes (not on off lanes), on the same schedule as in data mode.
* TS1 carries zero in the logical-lane and width fields.
* Inverted TS decode off on aligned data lanes (normal TS decode everywhere).
* Blocks with an invalid sync header are kept as data blocks.
* The AM of the acquisition is not BIP-checked (no previous AM); a BIP error is reported when the
  BIP-8 field or its complement field disagrees with the computed value.
* Acquisition needs the right logical lane numbers and width in the AMs, not only AMs at every
  head.
* The receive classification is registered (one lane cycle more than a combinational
  classification), so the 40-bit mismatch count never shares a lane cycle with the pop
  decision.
* The check that runs a lane's count out is complete (AMs taken, BIP-8 compared, ``AM_BAD``)
  before the loss. At a mix of AMs and data a lane with a damaged AM at the AM position is not
  named (it kept its position); the watchdog's naming counts only good AMs, so a lane whose
  AMs all arrive damaged is named there.
* ``am_interval = 0`` and ``skip_interval = 0`` disable the periodic AM and SKIP; the AM
  timeout is off with ``am_interval = 0``, the stall timeout stays on.
* Alignment timeouts (no pop for 128 lane cycles, no AM for ``2 * am_interval + 64`` data
  blocks, with the far end's AM interval from its TS2) for a far end silent on every lane.
* At an overflow the lanes too late are named (``DESKEW_OVF``, and at the watchdog the ALIGN
  failure), not the FIFOs that filled; while hunting only an overflow half an AM interval
  after the last flush names lanes.
* The lane named at an alignment loss is found from the AM position (measured at the previous
  AM check, the far end's AM interval before the first one), the majority only with
  ``am_interval = 0``.
* A width change while in data mode is not supported (asserted); leaving data mode and entering
  again restarts with an AM.
