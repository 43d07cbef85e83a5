gys_replay: SEQ, replay buffer, go-back-N and framer
====================================================

One instance per link, lane clock, reset by the link reset. Ports and handshake rules are those
of the unit interfaces page, section gys_replay. The protocol page (sequence numbers, ACK and
replay, credits, link initialization, retrain) and the flit format page (headers, control
flits, CRC-32) define the behaviour; this page gives the microarchitecture.

Structure
---------

=====================  ====================================================================
Module                 Function
=====================  ====================================================================
``gys_replay``         window (A, next SEQ to send, outstanding count), ACK intake,
                       go-back-N state (request, replay pointer, replay in progress), NACK
                       and CK_RESYNC requests, link-init handshake, framer decision, events;
                       the sub-modules below
``gys_replay_ack``     ACK coalescing (acceptance count and timer: ACK due), credit-flit
                       spacing (credit flit due), the credit report (``o_credit_flit_sent``,
                       ``o_credit_sent_cum``)
``gys_replay_timer``   replay timer and its expiry, replay count, retrain request
                       (``o_retrain_req``)
``gys_replay_patch``   send-time bits of the flit started (ACK, CREDIT, control content,
                       link-init fields, the SEQ injection's patch); combinational
``gys_replay_rtt``     round-trip samples: first-send time per entry (flops), ``o_rtt``
``gys_replay_inj``     the four error-injection one-shots
``gys_replay_prep``    body intake, SEQ into row 0, body CRC-32 (``gys_crc32_row``), two-flit
                       stage FIFO (``gys_fifo``, flops)
``gys_replay_tx``      issue stage, replay buffer (``gys_ram_sp``), send stage (ACK, CREDIT
                       and control content, CRC fix), output FIFO (``gys_fifo``) to gys_mlane,
                       the tags of the flits started and not yet on the lanes (``gys_fifo``)
=====================  ====================================================================

The framer decision stays in ``gys_replay`` and reads its terms from the sub-modules in the
cycle they are formed: ``o_ack_due`` and ``o_cred_due`` of ``gys_replay_ack`` and
``o_expire`` of ``gys_replay_timer`` are combinational from their registers, the tuning values
and the credit request; the flit starts of the decision go back to them as the next-state
inputs (counted go-back-N start, ACK restart, credit answer and report). The window and
go-back-N registers stay in ``gys_replay``: the other sub-modules take the one-bit and
entry-index terms they need (flits outstanding, ACK progress, entry of the new flit and of the
ACK). No register sits between a sub-module and the decision, so the latencies on this page
are those of the unit as a whole.

Datapath
--------

Body path (not in the error loop)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gys_replay_prep`` takes body rows while the stage has room and, for the first row of a body,
while the flits holding a SEQ (outstanding, staged and in the pipeline) are fewer than
``REPLAY_DEPTH``; ``o_body_ready`` is also low while the lanes are down, during a retrain and
before the link-init handshake completes.

=======  ==================================================================================
Stage    Registers
=======  ==================================================================================
P1       the row with SEQ written into row 0 and the ACK and CREDIT fields cleared; first and
         last flags. Feeds ``gys_crc32_row``.
P2, P3   the row delayed alongside the two CRC stages
stage    ``gys_fifo`` of ``2 * ROWS_PER_FLIT`` rows (4,096 bits in both configurations); the
         last row gets the body CRC (ACK and CREDIT zero) in its CRC field
=======  ==================================================================================

A flit is offered to the framer from the cycle after its last row is taken, while its rows are
still in the pipeline: the pipeline never stalls, so row *k* reaches the stage head 4 cycles
after its take, and the framer, which pops row 0 at the earliest in the first cycle the flit is
offered and row *k* at least *k* cycles later, finds every row there as long as a flit has at
least 4 rows (``ROW_W`` at most 512; checked at elaboration). A started new flit never waits
for the core-to-lane FIFO. Latency: with the rows taken on consecutive cycles, the flit is
offered when its first row reaches the stage head, 4 lane cycles after that row's take (the
rest of the flit does not add to it).

Send path (in the error loop)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ================================================================================
Cycle      Work and registers
=========  ================================================================================
d          framer decision (combinational, from registers and the pulses of gys_rx_check);
           issue of row 0: stage pop and replay-buffer write (new flit), buffer read
           (replay) or nothing (control flit). Registered: row source and index, the stage
           row, the send-time bits ``patch_r`` (flit bits 0 to 351), the open-flit state.
d+1        send stage: row = source row XOR the send-time bits of that row; in the last row
           the CRC field is XORed with ``fix_r``. Written into the output FIFO. ``fix_r`` is
           registered at d+1 from ``patch_r`` and used by the last row (d+3 or later).
d+2        row at the output FIFO head (``o_row_*``), taken by gys_mlane
=========  ================================================================================

Latency from a framer decision to its first row at ``o_row_*``: **2 lane cycles**. Rows are
issued one per cycle while fewer than 3 rows are owed to gys_mlane (issued and not taken):
exactly enough for one row per cycle at x8 (one in the send stage, one at the head being taken,
one behind it); more would only move the decision earlier. The output FIFO holds 4 rows.

CRC at send time
~~~~~~~~~~~~~~~~

The CRC-32 is linear in the flit bits once the length is fixed: the CRC of a flit with bits *m*
changed is the old CRC XOR the contributions of the changed bits (the preset and the final
complement cancel). ``gys_replay_tx`` holds a constant table of the contribution of every bit
of flit bits 0 to 351 (header, slot 0, slot 1), computed at elaboration from
``gys_pkg::crc32_bit``. So:

* data flits (first sending and replay): the stored CRC is that of the body with SEQ and with
  ACK and CREDIT zero; at send time ACK and CREDIT are XORed into row 0 and their
  contribution (21 inputs per CRC bit) into the stored CRC;
* control flits: the CRC of the all-zero flit (``NULL_FLIT_CRC``) XOR the contribution of the
  kind, ACK, credit counts and init fields (at most 128 inputs per CRC bit).

The result is bit-exact with the definition (the smoke bench checks every flit on the wire
against a bit-serial CRC), and no CRC stage sits between a framer decision and the wire: the
two ``gys_crc32_row`` stages run in the body path.

Replay buffer
~~~~~~~~~~~~~

One ``gys_ram_sp`` of ``REPLAY_DEPTH * ROWS_PER_FLIT`` words of ``ROW_W`` bits (256 x 512 at
SOCKET, 128 x 128 at TESTCHIP); flit SEQ *s* is entry ``s mod REPLAY_DEPTH``, row *r* at word
``entry * ROWS_PER_FLIT + r``. A new flit is written through as it is sent (with SEQ and its
body CRC), a replayed flit is read; the framer sends one or the other in any cycle, so one port
carries both at one row per cycle and no second bank is needed. Entries are released by moving
A; nothing is written during a replay (new flits wait until the replay is over), so a replayed
entry is never overwritten under the read.

Control
-------

Framer decision
~~~~~~~~~~~~~~~

Taken at each framer boundary (``o_boundary`` of ``gys_replay_tx``: no flit part-way issued,
fewer than 3 rows owed, not stopped), in this order:

1. CK_RESYNC, pending from the first cycle of a retrain (``i_retrain`` high) until it starts.
2. CK_NACK, pending from ``i_nack_req`` (also in the cycle of the pulse).
3. Replay: a go-back-N request (a NACK received, in the cycle of ``i_rx_nack``; a replay-timer
   expiry; the end of a retrain) restarts from A+1, where A already includes the ACK carried by
   the same flit; otherwise a replay in progress continues with the next SEQ, skipping flits
   that ACKs released meanwhile.
4. A new data flit from the stage, once initialized.
5. CK_INIT, until a CRC-good non-null flit other than CK_INIT and CK_RESYNC has been received
   once initialized (``i_rx_other_valid``; a far end not yet initialized sends CK_RESYNC after
   a retrain too).
6. CK_ACK when the ACK is due (``ack_coal_count`` acceptances, or ``ack_coal_timer`` lane
   cycles since the first unsent one), else CK_CREDIT on ``i_credit_flit_req``.
7. Nothing: gys_mlane sends the null idle flit.

Every flit started carries ACK = ``i_local_ack`` of that cycle, so any start clears the pending
ACK count.

Credit counts and the report
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every non-null control flit (CK_RESYNC, CK_NACK, CK_INIT, CK_ACK, CK_CREDIT) carries the
cumulative count of every VC (``i_credit_cum`` of its start cycle), so each one returns all
credit granted so far and restarts the far end's view of it. Every such flit started is
reported: ``o_credit_flit_sent`` pulses one cycle after its start and ``o_credit_sent_cum``
holds the counts it carried from the pulse until the next report. A flit that an injection
suppresses (ACK drop, NACK drop) starts nothing and is not reported; data flits carry one VC's
count each and are not reported. The credit unit measures unreturned credit and restarts its
credit timer at every report, and every report drops its credit-flit request.

A standalone credit flit (CK_CREDIT, step 6) goes only on ``i_credit_flit_req`` and only when
``CRED_GAP`` = 16 lane cycles (``gys_replay_ack``) or more have passed since the last control
flit started while ``i_credit_flit_req`` was high. The report of that flit drops the request in
the core, and the level seen here stays high until the drop comes back: the report's wait for a
busy crossing (see below), its ``gys_bus_sync``, the request register and the request's
``gys_sync``, at most 14 lane cycles with a 500 MHz core and a 390.625 MHz lane clock. Without
the spacing a second credit flit would answer the same request. The spacing holds standalone
credit flits only: ACK, NACK, link-init and resync flits never wait for it, and an ACK flit due
with the request answers it. A request that rose while a report was on its way (the level here
not yet high at that flit's start) may still be seen for a few cycles after the report drops it;
a credit flit then sent returns nothing new but is harmless, the counts being cumulative.

The reports reach the core domain through one ``gys_bus_sync``, which takes no new word for its
request/acknowledge round trip (3 core plus 2 lane cycles, and up to one of each for sampling),
while control flits may start at consecutive flit boundaries (four lane cycles apart at x8).
``gys_credit_sent_hold`` (credit unit page) keeps a report that finds the crossing busy until it
frees; a newer report meanwhile replaces it, and since ``o_credit_sent_cum`` holds the newest
counts, the report that crosses carries them. No report is lost in effect: the counts are
cumulative, so the newest report covers every older one, and a request pending at the older
report is answered by it.

Error injection
~~~~~~~~~~~~~~~

``gys_replay_inj`` holds four one-shots (CRC, SEQ, ACK drop, NACK drop). A pulse arms one; it
acts on the next eligible item at a framer decision; a pulse while armed, or in the cycle it
acts, merges with it. The link reset disarms them. The ACK and NACK drops pulse
``o_evt_inj_ack_drop`` and ``o_evt_inj_nack_drop`` one cycle after the decision (no flit
starts). ``o_evt_inj_crc`` and ``o_evt_inj_seq`` come from the tag of the flit sent with the
error, one cycle after that flit's last row is taken at ``o_row_*``, and never for a flit that a
flush discards (flit events, below).

* CRC: the next data flit started (new or replay) is sent with CRC bit 0 inverted. The flag is
  taken with the start by ``gys_replay_tx`` and XORed into the CRC field of the last row after
  the stored CRC and its send-time fix, so nothing before the wire changes.
* SEQ: the next new data flit's send-time bits also carry SEQ xor (SEQ + 1) at the SEQ field.
  The patch is XORed over the stored header and its linear CRC contribution goes into the CRC
  fix like that of ACK and CREDIT, so the wire shows SEQ + 1 with a CRC over that header,
  while the replay buffer (written with the stage row before the patch) and every replay keep
  the right SEQ. The far end sees a sequence gap.
* ACK drop: at a decision that would start a standalone ACK flit (step 6 with the ACK due) no
  flit starts; the ACK count and timer restart as if it had been sent, so the next ACK is due
  after the next ``ack_coal_count`` acceptances. A credit request pending with it is answered at
  the next boundary.
* NACK drop: at a decision that would start CK_NACK no flit starts and the NACK is no longer
  pending; ``o_evt_nack_sent`` does not pulse. The far end's replay timer recovers.

The suppression gates the start strobes only (a registered one-shot into the decision
terms), so the decision path grows by one gate.

Window and ACK
~~~~~~~~~~~~~~

``ack_r`` (A, reset ``ACK_NONE``), ``sent_r`` (next SEQ to send, reset 0) and ``out_cnt_r``
(outstanding, ``o_outstanding``). A received ACK *a* is taken when
``seq_fwd(A, a, outstanding)``; it releases the flits up to *a*, clears the replay count,
restarts the replay timer and gives one round-trip sample: ``o_rtt`` is the lane cycles from
the first sending of flit *a* (time stamps per entry, flops, in ``gys_replay_rtt``) to this
ACK.

Go-back-N, replay count, retrain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay timer and the replay count are ``gys_replay_timer``; the go-back-N state is
``gys_replay``'s.

* The replay timer counts lane cycles while flits are outstanding and the link is not stopped;
  it restarts on ACK progress and when a replay starts; at ``replay_timer`` it expires
  (``o_evt_timer_expiry``) and requests go-back-N.
* A replay start caused by a NACK or the timer increments the replay count (after the clear of
  an ACK progress in the same cycle); at ``replay_limit`` ``o_retrain_req`` pulses and the count
  clears. The replay itself still starts.
* ``i_retrain`` high: no new flit starts. The output finishes the flit on the wire; at its end
  (or at once when ``i_lanes_up`` falls; the top level gives it gys_train's ``o_tx_up``, which
  stays high through the drain) every row issued and not taken is discarded. A new flit
  cut by this is still written completely into the replay buffer and popped from the stage
  (drain), since it holds a SEQ and is replayed later. A pending NACK is dropped (the far end
  replays everything after the retrain anyway). When ``i_retrain`` falls: CK_RESYNC, then
  go-back-N from the oldest outstanding flit; this replay is not counted.
* Retrain end. The flush leaves nothing owed, so the cycle ``i_retrain`` falls is a framer
  boundary unless a drain is still running, and every request of that cycle (a credit request,
  a due ACK, a NACK request, a staged new flit, a timer expiry or a NACK received) competes for
  it. ``resync_pend_r`` is therefore set while ``i_retrain`` is high, not at its fall: at the
  first boundary from the cycle of the fall on, CK_RESYNC is the first flit of any kind. The
  go-back-N request is set in the cycle of the fall (registered: wanted from the next cycle)
  and CK_RESYNC holds the framer for a flit time, so at the next boundary the replay of every
  outstanding flit comes before any new flit. The decision reads both as registers;
  ``i_retrain`` enters only their next-state logic, off the decision path.
* A retrain shorter than a flit time: a new flit cut by the flush may still be draining into
  the replay buffer when the stop ends. The drain goes on without a flush, one row per cycle,
  and holds the boundary low until its last row is written; its rows go to the buffer only and
  are not counted as owed to gys_mlane. The first boundary after it then takes CK_RESYNC.

Link-init handshake
~~~~~~~~~~~~~~~~~~~

The rule is the protocol page's (link-init handshake); the registers:

* ``epoch_r`` (EPOCH) and ``link_run_r`` are reset by the lane domain's block reset
  (``i_blk_rst_n``), the unit's only registers outside the link reset: ``link_run_r`` is
  ``i_rst_n`` of the cycle before, and ``epoch_r`` steps by one (modulo 256) in a cycle with the
  link reset asserted after one with it released. The block reset holds the link reset as well,
  so EPOCH is 0 for the first link after it.
* ``echo_valid_r``, ``echo_r`` (ECHO): loaded from every CK_INIT reported by gys_rx_check
  (``i_rx_init_valid``: CRC-good, CFG_ID good) except one that tells of a far-end reset; cleared
  by the link reset and in every cycle the lanes are out of data mode (``i_retrain`` high or
  ``i_lanes_up`` low). Not echoing the CK_INIT that tells of a far-end reset closes a window:
  this end's link reset comes a few cycles after ``o_far_reset`` (through the top level's reset
  path), and a CK_INIT sent meanwhile with SEEN = 1 and the far end's new EPOCH as its echo
  would be current there and initialize the far end on this end's old link.
* ``seen_r`` (a current CK_INIT received), ``rcvd_seen1_r`` (a current one with SEEN = 1),
  ``sent_seen1_r`` (one with SEEN = 1 sent), ``other_rcvd_r``. A CK_INIT is current when its
  SEEN is 0 or its ECHO_VALID is 1 with ECHO equal to ``epoch_r`` (an 8-bit compare on
  gys_rx_check's registered fields). ``o_init_done`` is ``rcvd_seen1_r && sent_seen1_r``.
* ``far_epoch_r``: the EPOCH of the current CK_INIT with SEEN = 1 that set ``rcvd_seen1_r``.
  ``o_far_reset`` pulses, one cycle after it, for a CK_INIT received after initialization with
  SEEN = 0 or with an EPOCH other than ``far_epoch_r``.

CFG_ID is checked by gys_rx_check (a mismatch is a bad control flit, so the handshake cannot
complete).

Choices where the specification is silent
-----------------------------------------

* ``ack_coal_count = 0`` acts as 1; ``replay_timer = 0`` disables the timer; ``replay_limit = 0``
  never requests a retrain.
* A credit request is answered by any non-null control flit (all carry the counts), and every
  one is reported to the credit unit, whether a request was pending or not.
* Flit events, one pulse each, count what the lanes carry (events page): each flit started
  leaves a tag with ``gys_replay_tx`` (data and its SEQ, first flit of a go-back-N, control,
  NACK, ACK, injected CRC or SEQ error), which keeps the tags of the flits started and not yet
  wholly taken (two at most: the flit being taken and the one being issued) and returns a tag
  when its flit's last row is taken at ``o_row_*``; a flush drops the tags of the flits it
  discards. ``lanes_next_r`` is the SEQ after the last first sending on the lanes (reset 0):
  first sendings reach the lanes in SEQ order, so a data flit with another SEQ is a resend.
  The events are registered from the tag, one cycle after that row: ``o_evt_tx_data`` per data
  flit (first sending or resend), ``o_evt_replay_flit`` per resend, ``o_evt_tx_ctrl`` per
  control flit, ``o_evt_replay`` per go-back-N whose first flit reaches the lanes as a resend
  (the flits never on the lanes are the newest outstanding, so a replay whose first flit is
  not a resend resends none, and a flush ends the replay), ``o_evt_nack_sent``
  per NACK flit, ``o_evt_ack_sent`` per CK_ACK flit, ``o_evt_inj_crc`` and ``o_evt_inj_seq``
  per flit sent with the injected error. At their cause, one cycle later: ``o_evt_nack_rcvd``
  per NACK received (``i_rx_nack``: gys_rx_check reports none before the link-init handshake),
  ``o_evt_timer_expiry`` per expiry, ``o_evt_inj_ack_drop`` and ``o_evt_inj_nack_drop`` per
  suppression (no flit starts). Events still in the pipeline when the link reset comes are
  lost with the rest of the link-layer state.
* The credit report ``o_credit_flit_sent`` stays at the start of every non-null control flit
  (credit counts and the report, above): a control flit that a flush discards was reported,
  and the CK_RESYNC after the retrain carries every count again. The round-trip samples time
  a flit from its first start (``gys_replay_rtt``).
* A NACK is acted on in the cycle ``i_rx_nack`` arrives: a flit started in an earlier cycle is
  outstanding and is replayed, even when the NACK was sent before that flit reached the far
  end (go-back-N resends every outstanding flit); a NACK arriving with nothing outstanding
  starts nothing.
* For the window a flit counts as sent when its first row is issued; flits discarded at a
  retrain are outstanding and replayed.

Error-loop latency (SOCKET, x8, one row per lane cycle, flit time F = 4)
------------------------------------------------------------------------

Cycle counts from the first row of a corrupted flit taken by this end's gys_mlane to the first
row of its replay taken by gys_mlane, with a 100-lane-cycle channel round trip:

=============================================================  =========  ===========
Stage                                                          Cycles     Budgeted in
=============================================================  =========  ===========
this end's transmit lane path (gys_mlane striping, gys_pcs)    about 5    those units
channel, this end to far end                                   50         round trip
far-end front end (gys_pcs, gys_mlane receive)                 about 10   those units
rest of the corrupted flit (last row after the first)          F-1 = 3    flit time
far gys_rx_check: CRC (2 stages) and decision, to o_nack_req   3          this block
far gys_replay: wait for the framer boundary                   0 to 3     this block
far gys_replay: decision to the NACK's first row               2          this block
far-end transmit lane path                                     about 5    those units
channel back                                                   50         round trip
this end's front end                                           about 10   those units
rest of the NACK flit                                          F-1 = 3    flit time
this gys_rx_check: CRC and decision, to o_rx_nack              3          this block
this gys_replay: wait for the framer boundary                  0 to 3     this block
this gys_replay: decision to the replayed flit's first row     2          this block
=============================================================  =========  ===========

Total 146 plus the two boundary waits by this count (the lane path, transmit and receive, is 15
lane cycles per direction: ``lane`` latency); the lane-path rows are estimates, and the measure
below gives 142 with both waits zero and no AM or SKIP in the loop. Replays start on the flit
grid of the wire, so the loss is near a multiple of F. Of the 40 that the target gives above the
round trip, the two lane paths take 30 and the two flit times 6, which leaves 4 for this block's
10 cycles (rx check 3 + 3, framer 2 + 2) and the grid alignment: the target is not met.

Measured through the whole block (``c2c`` crc_loss, SOCKET, 161 phases of the error in the far
end's flit grid: seed 1 with ``+crc_loss_wait`` from 0 to 20,000 in steps of 125; README, known
issues): the replay leaves the sender's pins 144, 145, 148 or 149 lane cycles after the first
sending (144 at 84 of the 161 points). It leaves on the sender's own flit grid, so the two
boundary waits sum to 2 or 6, and each AM or SKIP the sender sends in the loop adds one. The far
end's part, pins to pins, is 21.5 to 26.5 lane cycles (to its CRC-error event 17.5 to 18.7, then
its boundary wait and the NACK's first row), this end's 19.4 to 23.5 (to the NACK-received event
16.3 to 17.5, then the replay). The loss is 141.0 to 151.5 lane cycles (mean 145.0): within 3.5
of the pins figure, since a message is about 1.3 lane cycles and the windows hold different
numbers of AMs and SKIPs. The link bench (two ends back to back, a 60-cycle one-way delay
standing for channel and receive front end, no lane path) measures 120 to 122.

At TESTCHIP (x2, F = 16) the two flit times alone are 30 lane cycles and the boundary waits up
to 15 each: 160 to 192 lane cycles measured; there the 8-flit replay window (128 lane cycles of
flits) is also shorter than the ACK round trip, so the sender stalls on the window at full load
with a 100-cycle channel, whatever the error loop.

Assertions
----------

In ``gys_replay``: outstanding count equals the SEQ pointers and never exceeds ``REPLAY_DEPTH``; no
new flit into a full buffer; a staged flit's SEQ equals the next SEQ to send; SEQs assigned stay
within the window; a replayed SEQ is outstanding; flit starts are one-hot; nothing starts while
stopped; no data before the handshake; the first flit of any kind after a retrain is CK_RESYNC, the
cycle ``i_retrain`` falls included; the go-back-N is wanted from the cycle after that fall; a
standalone credit flit only when due (on request and with the spacing); no body taken while stopped;
initialized only by a current CK_INIT with SEEN = 1, whose EPOCH is the one recorded; EPOCH changes
only by one step at a link reset. In ``gys_replay_ack``: every non-null control flit started is
reported with its counts. In ``gys_replay_timer``: ``o_retrain_req`` is a pulse; a counted replay is
a go-back-N start. In ``gys_replay_prep``: body last flag matches ``ROWS_PER_FLIT``; AXI hold on the
body port; stage never overflows nor underflows (so every pop of an early offered flit finds its
row); a flit starts only once its last row is taken; row reservation equals the rows held; CRC
pipeline in step with the row delay. In ``gys_replay_tx``: one start per cycle, only at a boundary;
owed rows equal the rows held and never exceed the output FIFO; rows of a flit back to back at the
output; AXI hold on the row port (an offered row stays until it is taken or a flush discards it: a
drop, or a stop at a flit boundary, which below full width can find a first row waiting for its
pull); drain only inside a new flit; replayed rows known; every flit started has room for its tag,
every last row taken finds one, and no row is issued or owed without a tag (but for a drain).
