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
                         slot-entry sequencer and output registers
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
            ``o_slot_*``, events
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
its entry is out (asserted). Positions without a valid tag carry zero data.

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
``ROW_W`` 128 to 512 (``MAX_ROW_W`` of gys_pkg), not the 1024 of gys_fec's third width.

Assertions of the mode: a verdict only in the cycle after a complete copy; in FEC mode every
complete copy gets one while the lanes are up (gys_fec gives a verdict to every copy it sends;
a copy whose verdict was lost with the lanes going down is decided by its CRC); never drop and
uncorrectable together; a drop copy gives no field, decision or CRC result.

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
  ``o_rx_other_valid`` for the rest, all credit counts as forward moves, ``o_evt_rx_ctrl``.
* CRC-good data flit, once initialized: ACK to ``o_rx_ack``, ``o_rx_other_valid``, its CREDIT
  for VC = SEQ mod NUM_VCS as a forward move; SEQ = E accepted (L = E, episode
  closed, ``o_local_acc``, ``o_evt_rx_data``, slots out unless a bad slot code, which gives
  ``o_evt_bad_slot`` and no slots); a gap ``(SEQ - E) mod 1024`` in 1..511 is an error
  (``o_evt_seq_gap``, episode as above); otherwise a duplicate (``o_evt_dup``).

Choices where the specification is silent
-----------------------------------------

* Before ``i_init_done`` only CK_INIT flits give their fields (init fields and ACK), and no
  flit gives credit: after this end's link reset the far end may still send flits of its old
  session, and its first CK_INIT flits may carry counts from before its own reset; taken as
  forward moves they would put ``o_fe_credit`` ahead of every later grant. The far end keeps
  sending CK_INIT (with all counts) until it receives a flit from this end sent after this end
  is initialized, so current counts arrive. Data flits then are discarded whole; CRC failures
  are counted but open no episode and ask no NACK. A CK_NACK or any other control flit but
  CK_INIT gives nothing either (no ``o_rx_ack_valid``, no ``o_rx_nack``): it belongs to the far
  end's old session, and this end, just reset, has no flit outstanding that it could concern.
  The decision uses ``i_init_done`` of the decision cycle (t+2).
* The VC-change rule is checked inside a flit (between consecutive used slots, the first
  without EOM); a message left open at the end of a flit is not compared with the next flit
  (the format allows other VCs' whole messages between its parts; the receive buffer's length
  rule ends a message broken by dropped slots).
* ``o_evt_rx_ctrl`` counts CRC-good, well-formed non-null control flits.
* A row without ``i_row_first`` outside an open flit (the rest of a flit cut by a retrain) is
  dropped; the lanes going down drops the open flit. L, the episode and the credits are kept.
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
no row overwritten before its entry is out; every entry sent has a valid slot.
