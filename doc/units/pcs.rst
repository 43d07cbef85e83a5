gys_pcs: physical coding sublayer
=================================

One instance per physical lane (``NUM_LANES + 1`` per direction). Ports and handshake rules
are those of the unit interfaces page, section gys_pcs; the lane format page defines the
scrambler, block lock, SKIP, PRBS and polarity behaviour implemented here.

Structure
---------

======================  ===================================================================
Module                  Function
======================  ===================================================================
``gys_pcs``             top: transmit path, receive reset sequence and loopback clock
                        switch, control synchronizers, status and event crossings
``gys_pcs_tx``          scrambler, PRBS generator with error insertion, transmit polarity,
                        loopback word register and PHY word register with the loopback mute
``gys_pcs_prbs_step``   combinational 66-bit PRBS-7 / PRBS-31 step (shared by generator and
                        checker)
``gys_pcs_rx``          receive front end: source select, valid gating, polarity, PRBS
                        checker, block lock, descrambler
``gys_pcs_prbs_chk``    self-seeding PRBS checker
``gys_pcs_blk_lock``    66-position barrel and block-lock state machine
``gys_pcs_eb``          16-block elastic buffer, receive clock to lane clock, SKIP deletion
                        and repetition, overflow and underflow restart
``gys_pcs_evt_xing``    exact event-count crossing, receive clock to lane clock
======================  ===================================================================

Clock domains
-------------

* Lane clock ``i_clk``: transmit path, loopback control, elastic-buffer read side, event
  outputs, status outputs.
* Receive clock ``rx_clk``: the output of ``gys_clk_mux`` (``i_phy_rx_clk`` normally, ``i_clk``
  in near-end loopback). Its reset comes from ``gys_rst_sync``.

Every crossing goes through common cells or the gray-pointer principle of the common
asynchronous FIFO:

==============================  ==========================================================
Signal                          Crossing
==============================  ==========================================================
loopback select, rx invert,     ``gys_sync`` into ``rx_clk`` (quasi-static levels; they
PRBS mode                       change while the receive domain is in reset or rarely)
``i_phy_sig_det``               ``gys_sync`` into ``rx_clk``
block lock, PRBS lock           ``gys_sync`` into ``i_clk`` (``o_rx_locked``, ``o_prbs_locked``)
elastic-buffer pointers         5-bit gray pointers, ``gys_sync`` in each direction
receive events                  ``gys_pcs_evt_xing``: gray event counters, ``gys_sync`` in each
                                direction
PRBS error count and its clear  the count and the receive side's toggle: ``gys_bus_sync``
                                snapshot; the clear: a toggle through ``gys_sync``
receive reset                   ``gys_rst_sync`` of a lane-clock register
receive clock                   ``gys_clk_mux``
==============================  ==========================================================

Loopback words: the transmit loopback register (the word sent, before the PHY mute) feeds the
receive word register through the source select. In loopback the receive clock is ``i_clk`` through
the clock mux, so this is a same-clock path (the mux insertion delay is balanced in clock tree
synthesis); with loopback off the select (synchronized, changed only in receive reset) keeps the
path unselected, and it is constrained as a false path, as are the PHY inputs while in loopback.

Transmit path
-------------

One lane-clock stage (``gys_pcs_tx``): the scrambler (64 bits unrolled; state the last 58
scrambled bits; bit *i* needs bit *i*-39 of the same block, so the XOR chain is two deep), the
PRBS word from ``gys_pcs_prbs_step`` (each output bit is the XOR of a constant mask of state
bits computed at elaboration, at most 31 inputs), the PRBS/data select and the polarity XOR all
feed two 66-bit registers loaded with the same word: the loopback register (to the receive
source select) and the PHY register ``o_phy_tx_*``, whose input has one more AND level for the
mute.

* Near-end loopback mute: while the lane-clock loopback select ``lb_sel_r`` (the register that
  drives the clock mux) is set, the PHY register loads the constant all-zero word instead; the
  loopback register keeps the stream (scrambled data, PRBS, polarity, injections). The sync
  header of a repeated all-zero word is 00 at every one of the 66 bit offsets, so a far-end
  block lock finds no valid header at any position: a locked far end sees 64 bad headers per
  window and loses lock (16 bad headers), a hunting one never locks. A pattern with a steady 01
  or 10 at some offset (all ones but one zero, alternating bits) would give a false lock. The
  mute word is not inverted by ``i_tx_invert`` (all ones would do as well: header 11 is invalid
  too). The far PHY's signal detect may stay high; the far end sees a lane that lost lock.
* The select is a register, so the PHY word switches between the stream and the mute word at a
  word boundary. It changes between ``LB_HOLD`` and ``LB_SWITCH`` of the receive reset sequence:
  the first muted word (or the first unmuted one) is on ``o_phy_tx_*`` 18 lane cycles after the
  first lane cycle where ``i_loopback`` differs from the select (the state register,
  ``HOLD_CYC`` and the word register), and the same after the block reset with ``i_loopback``
  already set. The scrambler runs on in loopback, so the far-end descrambler is right again 58
  bits after the stream comes back; the far end regains block lock and retrains the lane.
* PRBS replaces the whole word in sending order: ``o_phy_tx_hdr[0]`` is PRBS bit 0,
  ``o_phy_tx_hdr[1]`` bit 1, ``o_phy_tx_data[i]`` bit 2+i. PRBS-7 is
  ``p[n] = p[n-6] ^ p[n-7]``, PRBS-31 ``p[n] = p[n-28] ^ p[n-31]``.
* The generator restarts from all ones whenever the mode is PRBS_OFF, so it can never stick
  at zero.
* ``i_prbs_err_inject``: every lane cycle it is high, payload bit 0 of the word sent is
  inverted; the generator state is not touched, so a locked far-end checker counts exactly one
  error per cycle of the pulse.
* Scrambler state resets to all ones (a chosen seed; the far-end descrambler is
  self-synchronizing).
* Bit-flip injection: a pulse on ``i_inj_bit_flip`` arms a one-shot and registers
  ``i_inj_bit_idx`` (a pulse while armed merges and its index is ignored). In the next cycle the
  one-shot acts: a 66-bit one-hot mask decoded from the registered index (0, 1 the header bits, 2 to
  65 payload bit idx - 2; above 65 no bit) is XORed into the word after the scrambler, PRBS and
  polarity, and the done event is registered with that word, so ``o_evt_inj_bit_flip`` is high in
  the cycle the flipped word is on ``o_phy_tx_*`` (two lane cycles after the pulse; in loopback the
  flipped word is the looped one). A header bit gives one sync-header error at a locked far end; a
  payload bit gives three descrambled bit errors there (the descrambler taps 39 and 58).

Latency: **1 lane cycle** from ``i_tx_blk_*`` to ``o_phy_tx_*`` and to the loopback register.

Receive path
------------

=====  ================  ===================================================================
Stage  Clock             Work
=====  ================  ===================================================================
R1     ``rx_clk``        source select (PHY or loopback), ``i_phy_rx_valid`` gating (always
                         valid in loopback), polarity, word register
R2     ``rx_clk``        PRBS compare; barrel select (``{word, previous word} >> position``),
                         header check and lock state; descrambler; SKIP detect; elastic-buffer
                         write (about 30 gate levels, no feedback into the barrel select)
R3     ``rx_clk``        PRBS error population count (PRBS events only)
EB     both              pointer crossing (2 flops), read decision, output register
=====  ================  ===================================================================

Block lock
~~~~~~~~~~

The barrel takes the last two words (132 bits) and selects the 66-bit block at the candidate
position 0..65. The header check, the lock state machine and the block select all use the same
position register in the same cycle, so no result is ever taken from a stale position.

* Hunting: a good header (01 or 10) counts; 64 in a row declare lock (``o_evt_lock_gained``);
  one bad header moves to the next position and clears the count.
* Locked: windows of 64 words; a bad header counts (``o_evt_hdr_err``); the 16th bad header of a
  window drops the lock (``o_evt_lock_lost``) and hunting restarts at the same position.
* ``i_phy_sig_det`` low (synchronized; ignored in loopback) holds the lane unlocked and counts a
  lock loss if it was locked.
* Header errors are counted while locked only. While hunting a bad header is the search
  mechanism (it moves the barrel); counting those would fill the error counter with every
  position tried. The lane format page says "each bad header is counted" in the block-lock
  paragraph; this unit reads it as the bad headers of a locked lane.
* Only blocks taken while locked go to the elastic buffer. The descrambler state is updated
  with every block out of the barrel, also while hunting, so the first block after lock is
  already descrambled right.

PRBS checker
~~~~~~~~~~~~

On the raw words after polarity, before block lock. Unlocked, the state is loaded from the last
31 bits of each received word and the next word is predicted from it; 64 consecutive words that
match give PRBS lock. Locked, the local generator runs free, so one wrong line bit gives one
error and the errored bits of each word are counted (0..66 per word, crossed exactly as events
and kept as a count, below). The lock
drops on a mode change, or when 16 words of a 64-word window have errors (the specification
gives no loss criterion; this mirrors the block-lock rule). PRBS_OFF holds the checker
unlocked and silent.

Elastic buffer
~~~~~~~~~~~~~~

16 entries of 67 bits (SKIP flag, header, payload) in flops; 5-bit binary pointers with gray
copies crossing through ``gys_sync``. The write side sees the level high and the read side
sees it low by the crossing delay (2 to 3 cycles each way), so the marks are set per side:

==================  =====================  ==================================================
Mark                Side, value            Action
==================  =====================  ==================================================
``START_LVL``       read, 3                reading starts (or restarts) at this level
``LOW_LVL``         read, 2                a SKIP at the head is sent and kept (repeated)
                                           while the level is at most 2
``HIGH_LVL``        write, 8               a received SKIP is not written (deleted) while
                                           the write-side level is above 8 (about 5 seen by
                                           the read side)
full                write, 16              overflow: the block is dropped, an error event is
                                           counted and writes are dropped until the level
                                           is back to ``MID_LVL`` (8)
empty               read, 0                underflow: an error event (only while the lane is
                                           locked, since an unlocked lane drains the buffer by
                                           design), reading restarts at ``START_LVL``
==================  =====================  ==================================================

The read side runs between levels 2 and 5 in steady state, so one SKIP per 1,024 blocks corrects
a 200 ppm offset (one slip per 5,000 blocks) with margin on both sides; the smoke bench measures
one deletion or repetition per lane per about 5,500 blocks at 195 ppm, without errors.

What an overflow or underflow does downstream (lane bench, ``eb_overflow`` and
``eb_underflow``, with the far end's SKIPs stopped at a 2,000 ppm offset until the first error):

* Overflow: the lane drops the blocks written while it recentres (about 8), so its blocks move
  earlier than the other lanes'. Every lane of a direction runs on the same two clocks, so the
  other lanes' buffers are near full too and often overflow within a few cycles. Lanes that
  dropped different counts lose alignment at the next AM (gys_train retrains); lanes in use
  that dropped the same count stay aligned and each shows a BIP error at the next AM, which over
  ``bip_thresh`` fails the lane although the clock, not the lane, was at fault. After the
  retrain the restarted buffer sits at ``MID_LVL`` while a lane that did not overflow stays near
  full until SKIP deletion recentres it (one block per SKIP): up to 8 blocks of extra skew
  between lanes for a few thousand cycles. The 16-block deskew at SOCKET absorbs it (error to
  both ends up 602 and 647 lane cycles, seeds 1 and 2); the 4-block deskew at TESTCHIP may not,
  and the receiving end stays in training, its deskew overflowing, until the levels meet (2,031
  cycles, seed 1), while the far end is already up and its flits are lost.
* Underflow: the buffer restarts at ``START_LVL`` and loses nothing; the lane falls behind by
  those blocks, which the deskew absorbs when the lane skew leaves room, else alignment is lost
  and the link retrains.

Receive reset and loopback switch
---------------------------------

A lane-clock state machine runs the sequence after the block reset and at every change of
``i_loopback``: ``LB_HOLD`` (receive reset requested, 16 lane cycles), ``LB_SWITCH`` (the
``gys_clk_mux`` select takes the new value, 16 lane cycles, well beyond the mux switch time of 3
cycles of each clock), ``LB_RUN`` (reset released). The clock select changes only while the receive
domain is held in reset. The lane side of the crossings (buffer read side, event destination
counters) is reset over the same interval: it enters reset before the receive domain does (the
receive reset takes 2 receive cycles through ``gys_rst_sync``), so it never sees the write pointer
jump back, and it leaves reset before the receive domain, whose pointers are still zero. The same
select mutes the PHY transmit word (Transmit path), so the far end loses the lane from the switch
into loopback until the switch back. The receive reset request is ANDed with ``i_rst_n`` so that it
is low from the first cycle of the block reset.

Usage rule: the receive clock (``i_phy_rx_clk``) must run while the block reset or the hold
is applied, as for ``gys_rst_sync`` and ``gys_clk_mux``; a domain without a clock cannot be
reset. In loopback the receive domain runs on ``i_clk`` and takes the loopback register
directly.

Event crossing
--------------

``gys_pcs_evt_xing`` per receive event: the source adds the events of each cycle into a
saturating pending count (8 bits; 16 bits for PRBS errors) and moves them one per cycle into a
4-bit gray counter; the lane side compares the synchronized counter with its own and gives one
pulse per lane cycle while they differ. Its counter crosses back so that at most 15 events are
in flight. Several events in one receive cycle therefore become as many lane-clock pulses; none
is lost unless the pending count saturates (255 events, or 65,535 PRBS error bits, waiting).
Crossed events: header error, lock gained, lock lost, SKIP deleted, buffer overflow, PRBS error.
SKIP repetition and buffer underflow happen in the lane clock. Overflow and underflow share
``o_evt_eb_err``: the underflow pulse is delayed one cycle and holds the crossed overflow for
that cycle, so neither is lost.

PRBS error count
----------------

The PRBS_ERR_CNT register reads ``o_prbs_cnt``, the wrong bits counted since the last clear or the
receive reset sequence (16 bits, saturating). The event crossing gives at most one pulse per lane
cycle, while a word may carry 66 wrong bits: a count built from those pulses would lag the wire by
one lane cycle per wrong bit beyond the first of each word, and its clear could not reach the bits
still waiting in the pending count. So the count is kept in the receive clock (``rx_tot_r``, the
checker's count of each word added) and crosses as a value through a ``gys_bus_sync`` offered every
receive cycle (``u_prbs_snap``): ``o_prbs_cnt`` is at most one round trip of it old, about 6 to 10
lane cycles behind the checker. The clear (``i_prbs_cnt_clr``, a lane-clock pulse) flips a
lane-clock toggle that crosses the other way through a ``gys_sync`` (``u_prbs_clr_sync``) and acts
in the receive clock at its change: the count restarts from the wrong bits of the word checked in
that cycle, so no bit found before the clear reached the receive clock is counted after it. The
receive side's copy of the toggle crosses back with the count; ``o_prbs_cnt_busy`` is high while a
clear waits or the count shown carries the other toggle, that is from the cycle after the pulse
until ``o_prbs_cnt`` is a count taken after the clear (10 to 11 lane cycles in the ``lane`` bench).
A clear is handed over only when the previous one is shown, so the toggle changes a full round trip
apart and a level synchronizer carries it (the receive side needs no handshake cell, whose
destination checks would need the receive domain known from its first cycles after power-up). Both
sides restart from zero with the receive reset sequence (block reset, every loopback change), which
also ends a clear in flight: the count is zero then.

Latency summary
---------------

===============================================================  ==========================
Path                                                             Lane cycles
===============================================================  ==========================
``i_tx_blk_*`` to ``o_phy_tx_*``                                 1
``i_loopback`` change to the PHY word muted or unmuted           18
``i_phy_rx_*`` to elastic-buffer write                           2 (receive cycles)
buffer write to ``o_rx_blk_*``, at the steady level              about 6 (2 to 3 crossing,
                                                                 3 entries, 1 output)
``i_phy_rx_*`` to ``o_rx_blk_*``, total                          about 8
receive event to lane-clock pulse                                4 to 5
PRBS error bit to pulse                                          5 to 6
PRBS error bit to ``o_prbs_cnt``                                 about 6 to 10
``i_prbs_cnt_clr`` to ``o_prbs_cnt_busy`` low                   10 to 11
===============================================================  ==========================

Assertions
----------

* Transmit: PRBS mode legal, generator never zero, block header legal, the PHY word either
  the mute word (after a muted cycle) or the loopback word.
* Block lock: position stable while locked, position moves stay in 0..65, unlocked after
  signal loss. PRBS checker: error count at most 66, unlocked with PRBS off, no errors counted
  while unlocked. Front end: no block passed unlocked, loopback words always valid.
  Receive-domain checks are written to hold from any register state, since the receive
  reset synchronizer holds random values for its first cycles after power-up.
* Elastic buffer: levels within 0..16 on each side, no write into a full buffer, no read from
  an empty one, each pointer moves at most one gray step per cycle (write-side checks wait for
  the read-side reset, which covers the whole reset sequence).
* Event crossing: destination counter one gray step per cycle, no pulse in a stalled cycle.
* Top: reset-sequence state legal, clock select changes only in receive reset, overflow and
  underflow pulses never merged, a PRBS count clear busy from the cycle after its pulse.

Choices where the specification is silent
------------------------------------------

* Header errors counted while locked only (see Block lock).
* PRBS lock loss after 16 errored words in a 64-word window, or a mode change.
* PRBS error insertion inverts payload bit 0 (sending-order bit 2), one bit per lane cycle of
  ``i_prbs_err_inject``.
* Elastic-buffer marks as in the table above; overflow recentres at level 8 by dropping
  writes, underflow restarts at level 3; both count one ``o_evt_eb_err`` per episode.
* ``i_phy_sig_det`` and ``i_phy_rx_valid`` are ignored in loopback.
* The PHY transmit word in loopback is all zeros (the specification names near-end loopback
  only; a user expects the far end to see a lost lane, not the looped end's stream, which it
  would otherwise train on and take data from). Messages in flight when LOOPBACK changes are
  not covered by the specification either. LOOPBACK is a link-reset field of the register
  unit: ``i_loopback`` changes only inside a link reset of this end, which loses what the link
  layer holds, so what this end sends after entering or leaving the loopback belongs to a new
  link (CK_INIT with SEEN 0), never to the link of before the switch.
* The PRBS error count restarts at zero with the receive reset sequence (every loopback change).
* Receive blocks with an invalid header (00, 11) are passed on while locked (counted as header
  errors); ``gys_mlane`` keeps them as data so the lane's block count stays right.
