Cut-through receive with late poison
====================================

This page fixes the receive mode in which a message may leave on its VC master before the CRC
of its flit is checked: the slot stream between gys_rx_check and gys_rx_buf in that mode, the
verdict that commits or rolls back a flit, the abort beat, the redelivery of an aborted message,
and the register fields, events and targets of the mode. Flits, rows, slots, entries and the
receiver rules are those of the flit format, protocol and unit interfaces pages.

Mode
----

* ``RX_CTRL.CUT_THROUGH`` (a link-reset field) selects the receive mode of this end:
  store-and-forward (0, the reset value) or cut-through (1). The mode in effect is taken at the
  link reset and reported in ``LINK_STATUS.CUT_THROUGH``; changing the field takes a link reset.
  The two ends may differ: nothing in the flit format, the protocol or the far end's behaviour
  changes (replay, NACK episodes and credits are those of the protocol page).
* Store-and-forward is the behaviour of the unit interfaces page: a flit's entries leave
  gys_rx_check only after its CRC and sequence check, and all of them are committed.
* The mode reaches gys_rx_check as ``i_rx_mode`` (lane domain, ``gys_pkg::rx_mode_e``) and
  gys_rx_buf as ``i_cut_thru`` (core domain); both are stable while the link is up and change
  only during the link reset, when neither unit holds an open flit.

Slot stream in cut-through
--------------------------

Each lane-to-core FIFO entry carries, beside its slot positions and tags, an
``gys_pkg::entry_ctl_t``: ``tentative``, ``verdict``, ``good`` and ``flit_tgl``. In
store-and-forward all four are zero.

In cut-through a flit *streams* when it is a data flit (header TYPE 1 or more) whose header SEQ,
as received in row 0, is E = L+1 of the receiver at the flit's decision. Every other flit is
discarded whatever its CRC and gives no entry at all, neither tentative nor verdict: control
flits, duplicates, sequence gaps, and so every flit of an error episode but the one with SEQ =
E. A flit whose SEQ a bit error turned into E streams and is rolled back by its verdict 0; one
whose SEQ a bit error turned away from E gives nothing, its CRC failing as well. Before
``i_init_done`` L keeps its link-reset value (E = 0). For every flit that streams:

* Entry *e* (slot positions ``SLOTS_PER_ROW*e`` onward, flit bits ``ROW_W*e+96`` up, as in
  store-and-forward) is sent as soon as rows *e* and *e+1* are in, for *e* = 0 to
  ``ROWS_PER_FLIT-2``, when it holds at least one valid slot; its tags come from the header
  (row 0) alone. Every such entry is ``tentative``.
* Entry ``ROWS_PER_FLIT-1`` is always sent, after the flit's decision, with ``tentative`` and
  ``verdict`` set, whether or not it holds a valid slot. ``good`` is the flit's verdict:
  1 when the flit is accepted in order with its slots (CRC good, link initialized, no bad slot
  code; in FEC mode a good or corrected final copy), 0 otherwise (CRC failure, bad slot code,
  before ``i_init_done``, a FEC *drop* or *uncorrectable* copy). A verdict of 0 covers the
  entry's own slots too.
* A tentative entry's tags never name a VC at or above ``NUM_VCS``: a slot code that does (a
  bad slot code, so the flit's verdict is 0) leaves its position without a valid tag.
* ``flit_tgl`` is the same on all entries of one flit and alternates from flit to flit (the
  flits that stream). The receive buffer takes a tentative entry with no flit open whatever its
  ``flit_tgl``, so the flits that stream nothing between two that do change nothing there.
* A flit cut short after it sent an entry (a first row inside the open flit, or the lanes going
  down) gets a verdict entry with ``good`` 0 and no valid slot.
* Sequence and duplicate decisions, ACK, credit fields, NACK episodes and events are those of
  store-and-forward and are taken at the same decision cycle; only the slots leave earlier.
* Latency: entry *e* < ``ROWS_PER_FLIT-1`` leaves 2 lane cycles after the cycle its row *e+1*
  arrives; the verdict entry leaves in the cycle store-and-forward sends its first entry (3 lane
  cycles after the flit's last row). So at most one entry per lane cycle leaves, flits back to
  back at x8 included.
* ``i_slot_ready`` low when an entry is offered is an overflow, as in store-and-forward (counted,
  the entry lost; the FIFO is sized so that it does not happen with one fault per round trip,
  and at SOCKET not at all; at TESTCHIP a second fault within a round trip can fill it, section
  "Sizing of the lane-to-core FIFO", worst case): the flit of a lost tentative entry gets the
  verdict 0. A lost verdict entry is found by the receive buffer from the next tentative
  entry's ``flit_tgl``.

In FEC mode a flit that needs correction first comes as a *drop* copy: if it streams, its
entries leave tentatively and its verdict is 0 with no NACK; the corrected copy follows as a new
flit (the other ``flit_tgl``) and takes the place of the rolled-back slots with no replay.

Sizing of the lane-to-core FIFO
-------------------------------

The FIFO (``gys_async_fifo`` in ``gys_c2c``: 16 entries, each pointer crossing through two
flops of the other clock) is written in the lane clock (2.56 ns) and read in the core clock
(2.0 ns) by the receive buffer, one entry per core cycle while its ``o_slot_ready`` is high. An
entry counts in the write side's level from its push until its pop is seen back there: the read
side sees the push at the third core edge after it and pops it then if the buffer is ready, and
the write side sees the pop at the second lane edge after it, so an entry counts for at most
3 x 2.0 + 2 x 2.56 = 11.12 ns, plus the core cycles the buffer is not ready before its pop.

* **Input rate.** At most one entry per lane cycle leaves gys_rx_check, flits back to back at
  x8 included (the four entries of a flit every 4 lane cycles at SOCKET, sixteen every 16 at
  TESTCHIP); store-and-forward is the same bound.
* **Clean stream.** At one entry per lane cycle and the buffer always ready, an entry counts for
  at most 11.12 ns, so the write-side level is at most 1 + floor(11.12 / 2.56) = **5**.
* **Rollback.** A verdict 0 of a flit that sent tentative entries (or a lost verdict) holds
  ``o_slot_ready`` low for ``2 + max(n, 1)`` core cycles, *n* the pages the flit filled, at
  most ``NUM_PAGES_FLIT + 2`` (12 at SOCKET, 17 at TESTCHIP: receive buffer unit page,
  "Rollback sequence"); a verdict 0 of a flit with no tentative entry costs nothing. Entries
  pushed behind the verdict entry wait that much longer: with *D* core cycles not ready and
  one entry per lane cycle behind it, the level is at most 1 + floor((11.12 + 2.0 D) / 2.56).
* **Error episode.** Only the flit with SEQ = E streams, so behind a flit with a bad verdict
  the next entries come from the next copy of SEQ E the far end sends: after a CRC failure
  opens an episode, the replay that its NACK starts, a NACK round trip later (the flits in
  between stream nothing); in the same way for a bad flit of a replay, whose NACK reaches the
  far end while it is still replaying. The NACK round trip is longer than the rollback (at zero
  channel delay the NACK alone takes a flit time to leave, and the rollback lasts at most 24 ns
  at SOCKET, 34 ns at TESTCHIP), and the entries in the FIFO ahead of the verdict entry are
  popped before it. So through an error episode, its bad flit's rollback and a NACK during the
  replay included, the level stays within that of a clean stream, **5** of 16 at SOCKET x8 and
  at TESTCHIP.
* **FEC drop copy.** Its corrected copy's first row leaves the decoder 13 lane cycles (33.3 ns)
  after the drop copy's last row (FEC page, decoder pipeline), so its first entry is pushed
  33.3 ns after the drop copy's verdict entry: at SOCKET the rollback is over by then (6 + 24
  ns) and the level stays at 5; at TESTCHIP (6 + 34 ns) the entries behind wait at most 6.7 ns
  more, a level of at most 1 + floor((11.12 + 6.72) / 2.56) = 7.
* **Worst case.** A flit that streams right behind a bad one (the far end resending E at once,
  which needs a second fault within a round trip: an error of the original E and a NACK or a
  timer expiry, received just after E was sent, of an episode that another bad flit opened)
  meets the full rollback: at SOCKET D <= 12 gives at most 14 of 16, so the FIFO never fills
  there; at TESTCHIP D <= 14 (a flit that filled at most 12 pages) gives at most 16, but a
  rollback of 13 to 15 pages (D 15 to 17) with a flit streaming right behind it would fill it.

Receive buffer in cut-through
-----------------------------

Terms: per VC the *slot stream* is the sequence of the VC's admitted slots in arrival order;
the *commit point* is the end of the slots of the last flit with a good verdict. Slots after the
commit point are *tentative*. Tentative slots always are the youngest slots of each VC.

* **Admission.** Tentative slots pass the grant check like committed ones, with the tentative
  slots of the open flit counted against the room (so a flit never exceeds the grants), but are
  neither in ``received`` nor in ``o_rcvd_slots`` until the verdict. A good verdict adds the
  flit's admitted slots of each VC to ``received`` and reports them in ``o_rcvd_slots`` in one
  cycle (``gys_pkg::RX_CNT_W`` bits per VC: up to ``SLOTS_PER_FLIT``).
* **Commit.** A good verdict moves every VC's commit point to the end of its slots.
* **Rollback.** A verdict of 0, a tentative entry with the other ``flit_tgl`` while slots of
  the open flit wait for their verdict (the verdict was lost: the open flit is rolled back before
  the new entry is taken), or a link reset with tentative slots, rolls every VC back to its
  state before the flit: its tentative slots are removed wherever they are (staging, pending
  pages, page lists, head queues, slot queue), the pages allocated for them are returned to
  the free list, the tail-page staging, fill and open-message length are restored, and the
  tentative grant count is cleared. Rollback takes a bounded number of cycles (at most
  ``NUM_PAGES_FLIT + 2``, where ``NUM_PAGES_FLIT = ceil((SLOTS_PER_FLIT + NUM_VCS * (SPR - 1))
  / SPR)`` is the most pages one flit can fill: 10 at SOCKET, 15 at TESTCHIP), with no loop or
  search over the buffer's pages (the unit keeps the pages the open flit took); ``o_slot_ready``
  is low while it lasts. The free count after the rollback equals the free count at the flit's
  first entry plus the pages egress freed since, less those of them that the open flit had
  taken: a page of the open flit that egress read (or copied from the pending queue) before the
  rollback is free already, and the rollback returns only the open flit's pages egress has not
  freed.
* **Egress.** A beat of a message's slots that does not hold the message's end slot leaves as
  soon as its slots are in the slot queue, tentative or not; the beat that holds the end slot
  (TLAST) is formed only when that slot is committed. So no TLAST beat leaves while a flit
  holding part of its message is unverified.
* **Abort beat.** When a rollback removes slots of a message whose first beat has already been
  transferred, that VC's master ends the message with the *abort beat*: TLAST 1, TUSER 1, TKEEP
  all zero, TDATA zero. A beat already presented (TVALID high) is not withdrawn: it transfers
  first, and the abort beat follows it. A message poisoned at its source still ends with a
  TLAST beat whose TKEEP is not zero, so the fabric tells the two apart by TKEEP. Each abort
  beat pulses ``o_evt_abort[v]``. A message that had not begun egress is rolled back silently.
* **Link reset.** After a link reset each VC's open message (its committed slots after its last
  message end, whose rest the link reset lost) is ended: with the abort beat if its first beat
  has been transferred (a presented beat transfers first), silently otherwise; it is not
  delivered again, and the VC's next slot starts a new message. The rollback of a flit open at
  the link reset comes first.
* **Redelivery.** The slots of the message at the head of a VC's egress stay in the unit until
  its good TLAST beat transfers; pages may be freed when read, as in store-and-forward, since
  the retained slots are in the slot queue, which holds at least five slots beyond one beat
  (``max(4 * SPR, 8)`` slots). After an abort at a rollback the message is sent again from its
  first slot, whole and in order, once the replay has brought its rolled-back slots; a first
  part that came in an earlier good flit (which go-back-N does not resend) is still there.
* **Freed slots.** In cut-through a message's slots are reported in ``o_freed_slots`` when its
  good TLAST beat transfers (all of them, at most five); in store-and-forward each beat's slots
  when the beat transfers. An aborted message's beats free nothing; the slots of a message ended
  after a link reset are freed then (both modes).
* Every message completes exactly once and in order per VC, but a message whose rest a link
  reset lost, which never completes; the credit balance holds.
* **Length rule.** A fifth slot without EOM counts in ``o_evt_len_err`` once it is committed;
  no event is counted for slots that a rollback removes.

In store-and-forward gys_rx_buf forms a beat only when its whole message is stored; the widths
of ``o_rcvd_slots`` and ``o_freed_slots`` below serve both modes.

Ports of the mode
-----------------

==============  ==========================  ====================================================
Unit            Port                        Meaning
==============  ==========================  ====================================================
gys_rx_check    ``i_rx_mode``               receive mode (``rx_mode_e``), lane domain
gys_rx_check    ``o_slot_ctl``              ``entry_ctl_t`` of the entry at ``o_slot_*``
gys_rx_buf      ``i_cut_thru``              cut-through egress rules, core domain
gys_rx_buf      ``i_slot_ctl``              ``entry_ctl_t`` of the entry at ``i_slot_*``
gys_rx_buf      ``o_evt_abort[v]``          abort beat transferred on VC *v*
gys_rx_buf      ``o_rcvd_slots[v]``,        ``gys_pkg::RX_CNT_W`` bits per VC
                ``o_freed_slots[v]``
gys_credit      ``i_rcvd_slots[v]``,        ``gys_pkg::RX_CNT_W`` bits per VC
                ``i_freed_slots[v]``
==============  ==========================  ====================================================

Registers, events, trace
------------------------

* ``RX_CTRL`` (0x1C4, tuning block, effect *link reset*, reset 0): [0] ``CUT_THROUGH``.
* ``LINK_STATUS`` [16] ``CUT_THROUGH``: the receive mode in effect since the last link reset.
* Per-VC event group ``EVG_RXB_ABORT`` (``gys_evt_pkg``, codes 0x088 + VC): aborted messages,
  counted by gys_dbg and traced in the ``TRG_VC_RX`` group.

Targets (SOCKET)
----------------

* Idle latency in cut-through, one message, zero-delay channel, worst of the arrival-phase sweep
  at x8, fabric in to the far TLAST: at most 52 core cycles (store-and-forward keeps at most 60).
* Throughput in cut-through: both directions, all VCs, 80-byte messages, at least 0.68 messages
  per lane cycle; one corrupted flit at full load with a 100-lane-cycle round trip loses at most
  the round trip plus 40 lane cycles.
