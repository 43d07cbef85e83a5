gys_rx_check: receive CRC, sequence check and slot output
=========================================================

One instance per link, lane clock, reset by the link reset. Ports and handshake rules are those
of the unit interfaces page, section gys_rx_check. The receiver rules of the protocol page and
the receiver checks of the flit format page define the behaviour; this page gives the
microarchitecture.

Structure
---------

=======================  ==================================================================
Module                   Function
=======================  ==================================================================
``gys_rx_check``         row intake and flit framing, CRC (``gys_crc32_row``), control-flit
                         reserved-bit check, classification pipeline, receiver state (L,
                         episode, far-end credit), outputs to gys_replay, events
``gys_rx_check_hdr``     data-flit slot-code checks, slot tags, entry count (combinational)
``gys_rx_check_hold``    two flit hold buffers (flops), low-row read-out for control fields,
                         store-and-forward entry sequencer, cut-through entry pipeline
                         (rows to entries, verdict, flit toggle), output registers of both
                         modes
=======================  ==================================================================

Pipeline
--------

Let *t* be the cycle of a flit's last row at ``i_row_*``.

==========  ================================================================================
Cycle       Work and registers
==========  ================================================================================
each row    row index (``i_row_first`` restarts it), row into the hold buffer being written
            and into ``gys_crc32_row`` (no input register: the CRC cell's first stage takes
            the row); row 0's header into ``hdr_r``; the must-be-zero bits of a control flit
            checked row by row into ``mz_acc_r`` (the kind from row 0)
t           the complete flit: buffer index, header, must-be-zero flag and the received CRC
            field into the C1 registers; the written buffer alternates
t+1         C1: slot-code checks and tags (``gys_rx_check_hdr``), control fields (credit
            counts, init fields) from the hold buffer, credit candidates (``credit_fwd``
            against ``o_fe_credit``), distance of SEQ from E = L+1; FEC mode: the verdict
            inputs of the copy (drop, uncorrectable); into the C2 registers
t+2         C2 with the finished CRC (``o_crc`` of the cell): decision by the receiver rules;
            L, the episode flag and ``o_fe_credit`` updated; the first slot entry loaded
t+3         ``o_nack_req``, ``o_rx_*``, ``o_local_acc`` and ``o_local_ack``, the first entry at
            ``o_slot_*`` (cut-through: the verdict entry), events
==========  ================================================================================

Latency from the last row of a flit in to ``o_nack_req`` or the first entry out: **3 lane
cycles**, in normal and in FEC mode. Later entries follow one per cycle. L and ``o_fe_credit``
used at t+1 are final: the previous flit was decided at t-2 at the latest (flits are at least
``ROWS_PER_FLIT`` >= 4 rows apart).

Hold buffers
~~~~~~~~~~~~

Two buffers of ``ROWS_PER_FLIT`` rows (2 x 2,048 bits of flops). A complete flit switches the
written buffer; a flit cut short (a first row inside an open flit, or the lanes going down)
leaves it, and its rows are overwritten by the next flit. Entry *e* of an accepted flit is flit
bits ``ROW_W*e+96`` to ``ROW_W*e+ROW_W+95`` (slot positions ``SLOTS_PER_ROW*e`` onward), read
from rows *e* and *e+1* in cycle t+2+e. The next flit but one writes row *j* of the same buffer
in cycle t+ROWS_PER_FLIT+1+j or later, after entry *j* was read, so no row is overwritten before
its entry is out (asserted). Positions without a valid tag carry zero data. In cut-through the
buffers are still written (the control fields are read from them at t+1), but no entry is read
from them.

Cut-through
-----------

``i_rx_mode`` (``gys_pkg::rx_mode_e``, lane domain) selects the mode; it is static while the link
is up (asserted: it changes only with no flit open, in C1 or C2, and no entry at the output). In
store-and-forward nothing changes: the sequencer above sends the entries and ``o_slot_ctl`` is
zero (asserted). In cut-through (specification: cut-through page, "Slot stream in cut-through")
the decision of the pipeline above is unchanged and taken in the same cycle, so every ACK,
credit, NACK, event and sequence decision is that of store-and-forward; ``d_fwd`` (accepted in
order with slots: CRC good, SEQ = E, ``i_init_done``, no bad slot code, in FEC mode neither a
drop nor an uncorrectable copy) does not start the sequencer but becomes the flit's verdict.

*Stream decision.* Only a data flit whose SEQ is E at its decision can be accepted, so only such
a flit streams (``str_r``); any other is discarded whatever its CRC and gives no entry, which
spares the receive buffer a rollback for each flit of an error episode. The decision is taken
from row 0 at the input: at most one earlier flit *P* is still undecided then (complete flits
are at least ``ROWS_PER_FLIT`` >= 4 rows apart, and a flit is decided 2 cycles after its last
row), and accepting it moves E by one. Row 0 compares its SEQ with L+1 and L+2; ``str_r`` takes
the L+2 result if *P* is accepted in that cycle (``d_accept``), else the L+1 result, and
``str2_r`` keeps the L+2 result for *P*'s acceptance in a later cycle, which is then the cycle
of row 1. So ``str_r`` is final from the cycle after row 1, and it is the open flit's until the
end of the cycle after its last row (the next flit's row 0 replaces it at that edge). Asserted
exact: in C1 a data flit's ``str_r`` equals its SEQ check against the final L
(``a_stream_exact``), so no flit that can be accepted is left without its entries. A flit whose
SEQ a bit error made E streams and gets the verdict 0 from its CRC; a flit with a damaged TYPE
streams or not by its received TYPE, and its CRC fails either way.

The entries are built in ``gys_rx_check_hold`` from the rows as they arrive, bypassing the hold
buffers. Let *a* be the cycle of row *e+1* at ``i_row_*`` and *t* that of the flit's last row.

==========  ================================================================================
Cycle       Work and registers
==========  ================================================================================
each row    upper ``ROW_W-96`` bits of the row into ``prev_hi_r`` (the start of its entry)
a           capture, entry *e* = *a*'s row index - 1: ``{row[95:0], prev_hi_r}`` into
            ``ct_data_r`` (no multiplexer on the row), the entry's ``SLOTS_PER_ROW`` tags from
            the registered header (``hdr_r`` through ``gys_rx_check_hdr``, selected by the row
            index) into ``ct_tag_r``; only when the entry's first position holds a slot
            (``SLOTS_PER_ROW*e`` < TYPE); the flit's stream decision may still change in this
            cycle (row 1), so the capture does not wait for it
a+1         stage B: dropped unless the flit streams (``str_r``, final now); slots without a
            valid tag zeroed, entry control ``tentative``, ``flit_tgl``, into the output
            registers (shared with store-and-forward through a multiplexer selected by the
            static mode)
a+2         entry *e* at ``o_slot_*``, tentative
t+1         capture of the verdict entry (entry ``ROWS_PER_FLIT-1``) of a data flit (C1, TYPE
            1 or more) that streams: ``prev_hi_r`` still holds the last row's upper part and
            ``hdr_r`` the flit's header (the next flit's row 0, if any, replaces both at the end
            of t+1)
t+2         stage B with the decision: ``good`` = ``d_fwd`` and no tentative entry of the flit
            lost (``ovf_flit_r``, and the entry at the output in this cycle)
t+3         the verdict entry at ``o_slot_*``, with ``tentative``, ``verdict``, ``good``
==========  ================================================================================

A flit cut short (``row_cut``: a first row inside the open flit, or ``i_lanes_up`` low with a
flit open) that streams and had sent an entry (``sent_r``, ``str_r`` final by the cut, which
comes after an entry's row) captures a verdict entry in the cycle of the cut, with no valid
tag: it leaves 2 cycles after the cut with ``good`` 0 and no slot. A cut flit that sent nothing
gives nothing.

Latencies in lane cycles, the same at every ``ROW_W``:

==================================  =====================================  ===============
Entry                               leaves                                 from
==================================  =====================================  ===============
*e* = 0 to ``ROWS_PER_FLIT-2``      2 after its row *e+1*                  the rows
``ROWS_PER_FLIT-1`` (verdict)       3 after the flit's last row (t+3),     the decision
                                    as store-and-forward's first entry
verdict of a cut flit               2 after the cut                        the intake
==================================  =====================================  ===============

One entry per cycle at most, by construction: entry *e* is captured with the row *e+1* (a row
that is not the first of its flit); the verdict entry in t+1, when only a first row can arrive;
a cut flit's verdict in the cycle of the cut, whose row, if any, is a first row. The three
captures exclude each other (asserted), so flits back to back at x8 give entries 0 to R-2 in
t-R+4 to t+2 (R = ``ROWS_PER_FLIT``), the verdict in t+3 and the next flit's entry 0 in t+4 at
the earliest, with no entry delayed. Rows with gaps (narrower widths) only space the entries
further. These two properties, at most one entry per lane cycle and nothing from a flit that
does not stream, are what the sizing of the lane-to-core FIFO rests on (cut-through page,
"Sizing of the lane-to-core FIFO": at most 5 of its 16 entries through an error episode at
x8).

``flit_tgl`` toggles when a verdict entry (either kind) is loaded: every entry of a flit is
loaded before its verdict and every entry of the next flit after it. ``ovf_flit_r`` is set by a
tentative entry offered while ``i_slot_ready`` is low and cleared at the verdict's load; the
loss of the entry at the output in the verdict's load cycle (entry ``ROWS_PER_FLIT-2`` at t+2)
enters ``good`` in that cycle. A lost verdict entry changes nothing here (the receive buffer
finds it from the next flit's toggle). ``o_evt_slot_overflow`` counts every lost entry, as in
store-and-forward.

Timing (390.625 MHz lane clock, 2.56 ns): every new path starts at a flop or at
``i_row_data``. The capture is the row straight into ``ct_data_r`` (enable only: ``row_acc`` and
the tag-valid bit); the tags come from ``hdr_r`` (TYPE compare per position, a
``ROWS_PER_FLIT``-way select by the registered row count); stage B is one AND per data bit, the
2:1 mode multiplexer and, for ``good``, ``d_fwd`` (already the store-and-forward start signal)
and ``i_slot_ready`` through two gates; its load enable is one AND with ``str_r`` (a flop). The
stream decision is two 10-bit compares of the input row's SEQ with L+1 and L+2 (from the ``l_r``
flops) and a 2:1 select by ``d_accept`` into one flop, beside the ``l_r`` update that
``d_accept`` already selects. The outputs are registered. The mode adds no cycle: every entry
leaves in the cycle given above. The store-and-forward load
path (hold buffer, entry select, slot mask) gains the 2:1 multiplexer in front of the shared
output registers, one gate level. Flops added, counted from the RTL: ``prev_hi_r``
(``ROW_W``-96), ``ct_data_r`` (``ROW_W``), ``ct_tag_r`` and a few control bits (``str_r`` and
``str2_r`` among them), about 960 at
``ROW_W`` 512 beside the 4,096 of the hold buffers; the output registers are shared with
store-and-forward. Not synthesized yet (no timing figure).

Choices where the cut-through page is silent:

* A flit streams on its SEQ alone (above). Before ``i_init_done`` a data flit whose SEQ is E
  (with L at its link-reset value, E = 0) streams and gets the verdict 0; so does a flit with a
  bad slot code and SEQ = E (whose tags then carry its codes as received, a VC up to 7 at
  TESTCHIP too, but for the VC range rule below): its slots would be dropped either way, and
  the slot-code check is the decision's.
* The verdict entry of a complete data flit carries the tags and slots of its entry whatever
  the verdict (``good`` alone tells); a cut flit's verdict entry has no valid slot and zero
  data.
* A FEC drop copy is a data flit like another: if it streams, its entries leave and its
  verdict is 0; the final copy is the next flit (the other ``flit_tgl``), which streams too
  (the drop copy is not decided, so E does not move).
* ``ROW_W`` 1024 (two rows, eight slots per entry): ``gys_rx_check_hold`` and
  ``gys_rx_check_hdr`` take it (entry 0 from rows 0 and 1 in t+2, the verdict entry in t+3);
  ``gys_rx_check`` itself does not, since ``gys_cfg_pkg::params_ok`` allows at most
  ``MAX_LANES`` = 8 lanes and ``gys_crc32_row`` at most ``gys_pkg::MAX_ROW_W`` = 512 bits (its
  XOR matrices are sized by ``MAX_ROW_W``). What is missing: a 1024-bit configuration in
  ``gys_cfg_pkg`` (16 lanes, or a row width apart from the lane count), ``MAX_ROW_W`` 1024 or a
  1024-bit ``gys_crc32_row``, and the unit's own parameter check. No committed bench runs the
  hold module at 1024.

FEC mode
--------

``i_fec_mode`` is the link's mode from gys_train (lane domain, stable while the link is up;
asserted: it changes only with no flit open or in C1 or C2). With it set, gys_fec sits in front
of the unit and gives one verdict per copy (FEC page, "Stream and verdicts"): ``i_vrd_valid``
with ``i_vrd_drop`` or ``i_vrd_uncorr``, one lane cycle after the copy's last row, that is in
the cycle the copy is in C1 (t+1). The verdict is registered with the copy into C2
(``c2_drop_r``, ``c2_unc_r``, gated by the mode), so it meets the CRC result at the decision
(t+2) and the latency stays 3 lane cycles; the two flags enter the decision as one AND each
beside the CRC compare.

* Drop copy: not decided at all (``c2_live`` low): no CRC check, no ACK, credit or link-init
  field, no event, no NACK, no sequence or duplicate decision; its hold buffer is left to be
  overwritten (the buffers alternate as for any complete flit, which only spaces the next use
  of this buffer further). The final copy of the same flit follows and is decided as any flit.
* Uncorrectable copy: a CRC failure whatever its CRC field (``o_evt_crc_err``; once
  initialized, the error episode with its one NACK).
* Good or corrected copy (the verdict gives neither flag): checked as any flit; its CRC decides.
* A data flit with TYPE 15 has a bad slot code (``gys_rx_check_hdr``, ``o_evt_bad_slot``: the
  flit is sequenced and acknowledged, its slots are dropped); a nonzero code of slot 14 with a
  lower TYPE already is one in both modes.

With ``i_fec_mode`` low the verdict inputs are ignored and TYPE 15 is legal: the unit behaves as
before the mode existed. The FEC logic does not depend on ``ROW_W``; the unit as a whole takes
``ROW_W`` 128 to 512 (``MAX_ROW_W`` of gys_pkg), not the 1024 of gys_fec's third width (section
Cut-through, last choice).

Assertions of the mode: a verdict only in the cycle after a copy's last row, that of a complete
copy or one that arrived with ``i_lanes_up`` low (``a_vrd_flit``: such a row is dropped here
with its flit, while gys_fec still gives that copy its verdict one cycle after the row, FEC
page, "Stream and verdicts"; the verdict is then ignored, since the decision registers load
only with a copy in C1); in FEC mode every complete copy gets one while the lanes are up
(gys_fec gives a verdict to every copy it sends; a copy whose verdict was lost with the lanes
going down is decided by its CRC); never drop and uncorrectable together; a drop copy gives no
field, decision or CRC result.

Receiver rules at the decision
------------------------------

* CRC failure (any flit, and in FEC mode every uncorrectable copy): ``o_evt_crc_err``; once
  initialized, an error: it opens an episode with one ``o_nack_req`` (``o_evt_episode``) unless
  one is open. A FEC drop copy is none of the cases below: it is not decided.
* CRC-good control flit: KIND above 5, a nonzero must-be-zero bit (header reserved bits, bits 11
  to 15 of each credit count, the counts of VCs at or above NUM_VCS, the reserved init bits,
  slots 2 to 14; also the init fields in kinds other than CK_INIT; also ACK, counts and init
  fields in the null idle flit) or a CK_INIT with another CFG_ID: bad control flit,
  ``o_evt_bad_ctrl``, nothing taken. The null idle flit gives nothing. Others: ACK to
  ``o_rx_ack``, ``o_rx_nack`` for CK_NACK, ``o_rx_init_valid`` with the fields for CK_INIT,
  ``o_rx_other_valid`` for the rest but CK_RESYNC (a far end not yet initialized sends it after
  a retrain too, so it must not end CK_INIT in place of null flits at gys_replay), all credit
  counts as forward moves, ``o_evt_rx_ctrl``.
* CRC-good data flit, once initialized: ACK to ``o_rx_ack``, ``o_rx_other_valid``, its CREDIT
  for VC = SEQ mod NUM_VCS as a forward move; SEQ = E accepted (L = E, episode
  closed, ``o_local_acc``, ``o_evt_rx_data``, slots out unless a bad slot code, which gives
  ``o_evt_bad_slot`` and no slots); a gap ``(SEQ - E) mod 1024`` in 1..511 is an error
  (``o_evt_seq_gap``, episode as above); otherwise a duplicate (``o_evt_dup``).

Choices where the specification is silent
-----------------------------------------

* Before ``i_init_done`` only CK_INIT flits give their fields (init fields and ACK), and no flit
  gives credit (protocol page, Receiver). The far end keeps sending CK_INIT (with all counts)
  until it receives a flit from this end sent after this end is initialized, so current counts
  arrive. Data flits then are discarded whole; CRC failures are counted but open no episode and
  ask no NACK. A CK_NACK or any other control flit but CK_INIT gives nothing either (no
  ``o_rx_ack_valid``, no ``o_rx_nack``): it belongs to the far end's old session, and this end,
  just reset, has no flit outstanding that it could concern. The decision uses ``i_init_done``
  of the decision cycle (t+2).
* The VC-change rule is checked inside a flit (between consecutive used slots, the first
  without EOM); a message left open at the end of a flit is not compared with the next flit
  (the format allows other VCs' whole messages between its parts; the receive buffer's length
  rule ends a message broken by dropped slots).
* ``o_evt_rx_ctrl`` counts CRC-good, well-formed non-null control flits.
* A row without ``i_row_first`` outside an open flit (the rest of a flit cut by a retrain) is
  dropped; the lanes going down drops the open flit, also a last row that arrives with
  ``i_lanes_up`` low (and its FEC verdict in the next cycle). L, the episode and the credits
  are kept.
* ``o_evt_slot_overflow`` is one cycle after the lost entry.
* FEC mode, a complete copy without a verdict (only when the lanes go down in the verdict
  cycle): decided by its CRC, as a good or corrected copy. Treating it as a drop copy could
  lose a good flit; its CRC catches a copy that needed correction (a NACK and the replay).
* The unit takes only ``i_vrd_drop`` and ``i_vrd_uncorr`` of the verdict; a corrected copy is
  a good one here (its counts are gys_fec's events).

Assertions
----------

CRC result and classification pipeline finish the same flit in the same cycle; a NACK request
only outside an episode and every episode opened with one; the outcomes of a data flit are
exclusive; L moves by one; far-end credits move forward only; nothing is taken from a flit
with a failed CRC; rows known when valid; the FEC-mode assertions above. In
``gys_rx_check_hold``: a flit's entries never overlap the previous flit's; entry count in range;
no row overwritten before its entry is out; every entry sent has a valid slot (but a
cut-through verdict entry). Cut-through, in ``gys_rx_check_hold`` (the expected entries from
the intake and the stream flag alone, with their own flags): at most one entry per cycle (the
three captures and the two modes exclusive); for a flit that streams, a tentative entry exactly
2 cycles after a row *e+1* whose entry holds a slot; exactly one verdict entry per data flit
that streams, 3 cycles after its last row or 2 after the cut of one that had its row 1, a cut
flit's with ``good`` 0 and no slot; no entry of a flit that does not stream; ``good`` only with
the verdict, for a flit accepted with its slots (``d_fwd`` the cycle before) and with no
tentative entry lost; ``flit_tgl`` constant within a flit and the other value after a verdict;
``o_slot_ctl`` zero in store-and-forward. In ``gys_rx_check``: the mode changes only with no
flit in the unit; the stream decision of a data flit equals its SEQ check (``a_stream_exact``).
