Link-layer test (tb_link)
=========================

Test plan of ``dv/unit/link``: two link ends, A and B, each a ``gys_replay`` and a
``gys_rx_check`` wired as at the top level (interfaces page), joined back to back through a
flit-level channel model per direction. The bench is written from the specification (flit
format, protocol and interfaces pages); it uses only the port lists of the two units.

Structure
---------

=====================  ====================================================================
File                   Content
=====================  ====================================================================
tb_link.sv             top: the four units for ``CONFIG``, lane clock, sampling of every
                       output at each rising edge, handshake assertions
link_tb_pkg.sv         types, flit field helpers, the class files below
link_crc.svh           bit-serial CRC-32 of the flit format page, checked at start against
                       its three worked examples and ``NULL_FLIT_CRC``
link_log.svh           cycle count, failure report, one xorshift generator seeded from +seed
link_body_gen.svh      flit-body source in place of the packer and the core-to-lane FIFO
link_channel.svh       channel of one direction in place of both ``gys_mlane`` and the lanes
link_ref_model.svh     go-back-N sender model and receiver-rule model of one direction
link_scoreboard.svh    bodies against new data flits, accepted flits against slot entries
link_credit_src.svh    grants ``G[v]`` of one end, credit-flit requests, far-end credit checks
link_fec_dec.svh       stand-in for gys_fec's receive half of one direction: verdicts and
                       stream rules of the FEC page
link_env.svh           the two ends, train stand-in (lanes up, retrain, link reset), checks
link_test.svh          the test sequences
link_test_fec.svh      the FEC-mode sequences (``+test=fec``)
link_test_inj.svh      the error-injection sequences
link_test_rt.svh       the retrain-end sweep (``+test=retrain_end``)
link_ct_mon.svh        slot stream of one receiving end in cut-through, against its rows and
                       the receiver model
link_l2c_mon.svh       model of the lane-to-core FIFO and the receive buffer's intake behind
                       one receiving end: the stream must never fill the FIFO
link_test_ct.svh       the cut-through sequences (``+test=ct``)
link_test_init.svh     the link-init race sweep (``+test=init_race``) and the lost CK_INIT
                       with SEEN = 1 before a retrain (``+test=init_lost_seen1``)
link_test_flush.svh    the flit events at retrains under load (``+test=retrain_flush``)
=====================  ====================================================================

Stimulus
--------

* Bodies: valid data-flit bodies by the flit format page: TYPE 1 to 15, messages of 1 to 5
  slots of one VC kept whole in one stream and continued across flits, EOM on each message's
  last slot, POISON only on a flit closed right after a poisoned message, unused slots and
  codes zero. Rows under valid/ready with optional idle cycles between rows; full load
  (a body always offered) for the measurements.
* Channel: pulls rows with ``i_row_ready`` one row slot every ``pace`` cycles (1 at full
  width, 2 for half width), optionally one slot skipped at a flit boundary every 8 flits (an
  alignment marker); when ``o_row_valid`` is low at a flit boundary it sends the null idle
  flit itself, as ``gys_mlane`` does. Rows reach the far ``gys_rx_check`` after a programmable
  delay. Faults: a single bit flipped (CRC error) in chosen or random flits, null flits
  included; a data flit or an ACK, NACK or credit flit dropped (sent as a null idle flit) by
  rule (SEQ and transmission number, or kind and occurrence) or at random; everything dropped;
  every CK_INIT with SEEN = 1 a CRC failure (its SEEN bit inverted in the row that holds it).
* Train stand-in: lanes up some cycles after a reset; on ``o_retrain_req`` a retrain
  (``i_retrain`` high, the current flit finishes, lanes down 200 cycles, flits in flight lost,
  partial flits at the receiver, lanes up with ``i_retrain`` low); on ``o_far_reset`` a link
  reset of that end. Link resets of one end or both, with or without the lanes going down.
  Retrains the test starts itself, with a drain (lanes up, ``i_retrain`` high) and a down time
  of its choice, from zero. A row the channel puts out as the lanes go down is not received
  (the flit is partial for the receiver). The flit starts a retrain discards before their first
  row (``o_evt_tx_data`` and ``o_evt_tx_ctrl`` less the first rows on the wire) count as lost
  starts in the event bounds; at a requested retrain the request allows for them.
* Grants: ``i_credit_cum`` grows at random per VC, within 900 slots of what the far end has
  taken; ``i_credit_flit_req`` raised as ``gys_credit`` would (threshold 64 slots or 64 cycles
  with credit not carried by a control flit), dropped by ``o_credit_flit_sent``.
* ``i_slot_ready`` high, low for six cycles (and on until an entry was offered) in the overflow
  sequence.
* Registers start random (``+verilator+rand+reset+2``); the first action is a link reset.

Checks
------

Data path:

* Every new data flit equals, field for field outside SEQ/ACK/CREDIT/CRC, the next body taken;
  SEQ starts at 0 after a link reset and counts up modulo 1024; at most REPLAY_DEPTH flits are
  unacknowledged.
* Every flit accepted by the receiver model comes out of ``gys_rx_check`` as its slot entries,
  exactly once and in order: ``SLOTS_PER_ROW`` positions per entry, tag valid/EOM/VC exact,
  poison on the last slot of a POISON flit, data exact, empty positions not valid, no entry
  without an accepted flit. Counts of flits and entries are compared at the end of each
  sequence. An entry offered with ``i_slot_ready`` low counts as lost and must be counted by
  ``o_evt_slot_overflow``.

Every flit on the channel, first sending and replay alike:

* CRC-32 right (bench's own CRC); control flits: kind 1 to 5, reserved header bits, slots 2 to
  14 and (except CK_INIT) slot 1 zero; null idle flits exactly the constant flit.
* ACK equals the receiver's last accepted SEQ (model) at some cycle of the send-time window
  (``4 * ROWS_PER_FLIT * pace + 40`` cycles before the first row); CREDIT of a data flit
  equals ``G[SEQ mod NUM_VCS]`` in the same window; every non-null control flit carries all
  ``G`` in that window, counts of absent VCs and high bits zero. After a sequence-number wrap
  replayed flits are checked in the same way (the random sequence requires a replay after the
  wrap).
* CK_INIT: CFG_ID of the configuration; SEEN = 1 only after a current CK_INIT was received
  (SEEN = 0, or ECHO_VALID = 1 with ECHO equal to the receiving end's EPOCH), and SEEN = 0 not
  long after one; EPOCH equal to the bench's count of that end's link resets since its block
  reset (0 after it, one more at every later link reset; the EPOCH before a reset accepted for
  four cycles after it); with ECHO_VALID = 1, ECHO the EPOCH of a CK_INIT that end received
  since its last link reset or lanes down; ECHO zero with ECHO_VALID = 0; bits 250 to 351
  zero. ``o_rx_init`` carries the 26 bits of the init fields received. Data flits only after
  that end's ``o_init_done``. No flit started more than three cycles after
  ``i_retrain`` rose; after the retrain the first non-null flit is CK_RESYNC, within
  ``4 * ROWS_PER_FLIT * pace + 40`` cycles of the fall, no CK_RESYNC otherwise.

Go-back-N (sender model):

* A data flit is the next new one or an outstanding one with the body of its first sending. A
  replay starts at the oldest outstanding flit (for an ACK value the design may still hold,
  window ``3 * ROWS_PER_FLIT * pace + 24`` cycles), only after a NACK, a timer expiry or a
  retrain, and resends every outstanding flit in order before any new flit; flits released
  during the replay may be skipped. After a retrain with flits outstanding no new SEQ goes
  before that replay starts. An ACK that releases every outstanding flit after a retrain makes
  its replay needless; a replay from the oldest flit reaching the wire within the receive
  window (``3 * ROWS_PER_FLIT * pace + 24`` cycles) of that ACK was decided before the design
  took it and counts as the retrain's replay.
* After a NACK, a timer expiry or the end of a retrain with flits outstanding, the replay
  starts within ``4 * ROWS_PER_FLIT * pace + 40`` cycles.
* Where the bench cannot tell from the wire whether the design took a NACK before or after a
  framer decision, a replay start from the oldest outstanding flit is allowed but not
  required (within the same bound), and the design may count it: a NACK received while
  nothing was outstanding, with a new flit being started; and a NACK received during a
  replay whose ACK makes the next flit of the replay also the oldest outstanding one, that
  flit reaching the wire five or more cycles after the NACK (the restart and the
  continuation send the same flit).
* Replay timer: an expiry no earlier than ``replay_timer`` minus the window since the last
  ACK progress, replay start or first outstanding flit; no run of more than ``replay_timer``
  plus the window without an expiry while flits are outstanding.
* Replay count: ``o_retrain_req`` only when the count of replays without progress reaches
  ``replay_limit`` (one less where the last replay is not yet visible), no more than one
  replay beyond it without a request. The replay after a retrain resumes the one before it
  and is not counted.

Receiver model (applied to the flits as they reach the far end):

* CRC errors, sequence gaps, duplicates and error episodes counted as the protocol page
  gives; the design's ``o_evt_crc_err``, ``o_evt_seq_gap``, ``o_evt_dup``, ``o_evt_episode``,
  ``o_nack_req`` (one per episode, never ahead of the model) and ``o_evt_bad_ctrl`` equal the
  model's counts at the end of each sequence; ``o_evt_bad_slot`` only for the data flits of
  TYPE 15 that the model accepts in FEC mode, never ahead of the model and equal at the end.
* ``o_local_acc``/``o_local_ack`` per accepted flit in order; ``o_rx_ack_valid`` with
  ``o_rx_ack``/``o_rx_nack`` per CRC-good non-null flit in order (flits before
  ``i_init_done`` other than CK_INIT may be left out: passed over when the pulse comes with
  ``o_rx_init_valid`` or with other values); ``o_rx_init_valid`` with the SEEN, EPOCH and
  CFG_ID fields per CK_INIT; ``o_rx_other_valid`` counted against the model's CRC-good non-null
  flits that are neither CK_INIT nor CK_RESYNC.
* Sender events: ``o_evt_nack_rcvd`` equals the NACK flits delivered good to an end that is
  initialized two cycles after the last row (the receive check's decision cycle; before the
  link-init handshake it reports no NACK), less at most those delivered in the 16 cycles
  before a link reset of that end (their events are lost in the reset), ``o_evt_nack_sent``
  the CK_NACK flits sent, ``o_evt_replay`` and ``o_evt_replay_flit`` the replays and replayed
  flits seen (plus at most one per retrain request: a replay decided with the request goes out
  after the retrain), ``o_evt_tx_data`` all data flits sent.

Credits:

* Far end's ``o_fe_credit[v]``: forward moves only (``credit_fwd``), never ahead of the grants
  (unwrapped), always a value some CRC-good flit carried, and equal to ``G[v]`` once the link
  is quiet. The receiver model takes counts only from flits that reach an initialized end
  (again judged two cycles after the last row): before the handshake a flit may be of the far
  end's old session, with counts from before its reset.
* Reports (replay page, "Credit counts and the report"): every CK_CREDIT, CK_ACK, CK_NACK,
  CK_INIT or CK_RESYNC flit on the wire has its ``o_credit_flit_sent`` pulse, in order, with
  exactly the counts the flit carried on ``o_credit_sent_cum``; the only pulses without a flit
  are those of flits cut or lost in a reset. A CK_CREDIT flit only with ``i_credit_flit_req``
  high at its start and at least 16 cycles after the last control flit started while the
  request was high; a request is served within 400 cycles while the end has nothing else to
  send.
* Standalone ACK: while an end has no data to send and an accepted flit is not yet
  acknowledged, a flit with the new ACK within ``ack_coal_timer + 4 * ROWS_PER_FLIT * pace +
  60`` cycles.

Flit events (every sequence), against the channel, which stands in for the lanes: every flit
whose last row the channel took gives, one cycle later, exactly its events (``o_evt_tx_data``
for a data flit, ``o_evt_replay_flit`` when its SEQ is not the model's next new one,
``o_evt_tx_ctrl`` for a control flit, ``o_evt_nack_sent``, ``o_evt_ack_sent``,
``o_evt_inj_crc`` and ``o_evt_inj_seq`` for the flit that carries the injected error,
``o_evt_replay`` when the model starts a replay run with it, or may, where a NACK restart and
the continuation send the same flit), and no flit event comes in any other cycle: a flit that a
flush or the lanes going down discard, or that the channel cut, is not counted. Only the
events of flits on the lanes just before a link reset of their end are lost with it; they are
counted and allowed for in the totals per sequence (data and replayed flits, replays, NACK
flits against the model and the channel).

Link init and reset:

* ``o_init_done`` rises only after a current CK_INIT with SEEN = 1 was received and one with
  SEEN = 1 was sent; both ends are initialized within a bound after lanes up; ``o_init_done``
  does not fall without a link reset.
* ``o_far_reset`` exactly when a CK_INIT with SEEN = 0, or with an EPOCH other than the one of
  the CK_INIT that initialized it, reaches an initialized end.

Assertions (tb_link.sv, both ends): row output held while not taken (AXI rules, outside retrain and
lanes down); ``o_far_reset`` only when initialized; ``o_body_ready`` low while the lanes are down;
``o_outstanding`` at most REPLAY_DEPTH; ``o_local_acc`` only when initialized; ``o_rx_init_valid``
and ``o_rx_other_valid`` never together, ``o_rx_nack`` only with ``o_rx_ack_valid``; position 0 of
every store-and-forward slot entry valid. The channel fails on ``o_row_valid`` low inside a flit and
on a wrong ``o_row_first``. A cycle watchdog (3,000,000 lane cycles) and a limit per sequence.

Sequences
---------

A run without ``+test`` executes all of them but ``retrain_end``, ``init_race``,
``retrain_flush`` and ``init_lost_seen1`` in this order (``runs``: CONFIG 0 seeds 1, 2, 3;
CONFIG 1 seeds 1, 2; ``make test`` runs seed 1 of each configuration, ``make regress`` all
five). ``+test=retrain_end``, ``+test=init_race``, ``+test=retrain_flush`` and
``+test=init_lost_seen1`` run ``init`` and then that sequence (``runs``: seed 1 at each
configuration in both sets; ``init_race`` also seed 2 in the regression).

==============  ===========================================================================
Sequence        Content and directed expectations
==============  ===========================================================================
init            link reset with lanes down, random delays; both ends initialize
basic           random traffic both ways, random delays, growing grants, no faults: no
                replay, NACK or timer expiry
perf_clean      link reset, channel delay 50 each way (round trip 100), full load both
                ways, 300 flits (100 at TESTCHIP) each way
perf_err        the same with the 60th (30th) A-to-B data flit corrupted once: one episode,
                one NACK, one replay, no timer expiry; cost measured and bounded
lost_nack       delay 8, timer 400, A at full load, B idle: data flit 20 dropped, the NACK
                dropped, flit 21 corrupted in the timer's replay: two episodes, two NACKs
                sent, one received (during the replay), one timer expiry, two replays
retrain         delay 20, timer 400, replay_limit 3: channel drops everything until the
                retrain request; one request from A, three timer expiries, CK_RESYNC from
                both ends, then the replay
random          long random traffic, random delays, pace and alignment-marker slots, random
                tuning, random corruption (also of null flits), data and control drops, 1300
                A-to-B flits (sequence wrap) with one flit after the wrap always corrupted
overflow        ``i_slot_ready`` low six cycles under load (longer, until an entry was
                offered meanwhile): lost entries counted
far_reset       B alone reset under traffic (lanes up): A reports the far-end reset once, is
                reset in turn, link initializes again, traffic completes. A flit cut by B's
                reset reaches A as a CRC error; A's NACK for it reaches B before B's
                handshake and is not counted as received, and the old session's counts
                that reach B then are not taken
reset_traffic   both ends reset under traffic with lanes down, random corruption
retrain_end     both ends at full load, channel delays 4 to 24, full width; the bench starts
                each retrain k cycles after a first row of A on the wire, with a drain of 0
                to a flit time + 2 cycles and drain + down making the fall of ``i_retrain``
                come at every offset of the flit time from that row (10 repetitions at
                SOCKET, 3 at TESTCHIP; half of them a flit time later), inside and after the
                drain of a new flit cut by the lanes going down; then one retrain per start
                offset with 200 cycles down. Both ends' grants grow past the credit-flit
                threshold at each retrain start, and A holds unacknowledged flits. Per
                retrain: CK_RESYNC first at both ends, the replay of every outstanding flit
                before any new SEQ. Per sequence: one CK_RESYNC per retrain and end, a replay
                after every retrain that left flits outstanding (unless ACKs released them
                first), no error episode, NACK-started replay, timer expiry or retrain
                request, every body sent once as a new flit and accepted once; at A every
                retrain had the credit request and unacknowledged flits, some had new data
                queued (bodies taken beyond the flits cut or discarded), and the falls hit
                every offset. Then sequence ``retrain_end_half``, the same at half width
                (pace 2, flit time twice as long, without the long retrains): the bodies come
                in twice as fast as the rows leave, so every retrain must find new data
                queued at A
init_race       per case a fresh link with the case's channel delays (1, 6, 17, 40, 80 and
                one drawn, paired short with long), idle, so both ends send CK_INIT with
                SEEN = 1 in place of null flits and the channels hold them; then one of: a
                link reset of one end with the lanes up, the same with the lanes down for 100
                to 700 cycles (LINK_DISABLE, a PHY transmit-ready drop), a block reset of one
                end (its EPOCH back to 0, the lanes of both ends down), both ends' link
                resets at once with the lanes up; the resetting end alternates. Per case: the
                resetting end's EPOCH one more (0 after its block reset) and on its CK_INIT
                flits; one far-end reset for a reset of one end, none for both at once; once
                both ends report ``o_init_done``, no further link reset while four bodies go
                each way, all accepted and delivered
retrain_flush   both ends at full load, delays 4 to 24, ACK coalescing 1, grants bumped past
                the credit-flit threshold at each retrain; retrains k cycles after a first
                row of A (every k of the flit time, 6 rounds at SOCKET, 2 at TESTCHIP), drain
                0 to a flit time + 2, 20 to 60 cycles down, so the flush meets flits at every
                point of the transmit pipeline. Per end: EVT_TX_DATA, EVT_REPLAY_FLIT,
                EVT_TX_CTRL, EVT_NACK_SENT, EVT_ACK_SENT equal to the flits of each kind the
                channel carried whole, EVT_REPLAY to the replays on it; the run must have
                flushed new data flits (a SEQ held, never whole on the wire) and control
                flits (reported to the credit unit, never on the wire)
==============  ===========================================================================

Sequence ``init_lost_seen1`` (``0 1 +test=init_lost_seen1``, ``1 1 +test=init_lost_seen1``):
a fresh link, idle, channel delays 4 to 40 each way; every CK_INIT with SEEN = 1 from A fails
its CRC on the way to B, so A is initialized and B is not, though B has sent SEEN = 1 (at least
two of A's lost, B not initialized a round trip after A). Then a retrain of both ends that the
bench starts, A's CK_INIT flits lost until the lanes go down, the channel clean from then on.
After it B sends CK_RESYNC and then only CK_INIT; by the protocol page neither ends A's CK_INIT
in place of null flits, so A's next CK_INIT with SEEN = 1, echoing B's EPOCH, initializes B.
Expected: B initialized within the bench's init bound from the lanes up after the retrain
(measured, ``init_lost_seen1_cycles``), then bodies both ways (20 each at SOCKET, 8 at
TESTCHIP), every one accepted and delivered once and in order with every count of the sequence
checked; one retrain, one CK_RESYNC from each end, no link reset. With a receive check that
reports CK_RESYNC as the other flit, A stops sending CK_INIT when B's CK_RESYNC arrives and the
run stops at the bound (``B not initialized 1176 cycles after the retrain`` at SOCKET seed 1,
1800 at TESTCHIP).

FEC mode (``+test=fec``)
------------------------

The lines ``0 1 +test=fec`` and ``1 1 +test=fec`` run the init sequence and then only the FEC
sequences. Between each channel and its receiving ``gys_rx_check`` a decoder stand-in
(``link_fec_dec``) gives every copy a verdict by the FEC page's stream rules, without decoding:
each flit arriving is given a result, by rule (SEQ and occurrence) or at random. Pass mode: rows
one cycle late, a good flit with the verdict good, a flit that is not good with the verdict drop
(its copy as sent, as when only parity bytes were wrong, or with one bit inverted), then the
held mode from the next row on: flits from a buffer in arrival order, each once its result is
known (good 2 cycles after its last row, corrected or uncorrectable copies from 14 cycles on),
back to back, with final verdicts, the not-good flit first as its second copy, error-free null
idle flits removed; back to the pass mode at the first row of a flit that arrives with nothing
left to send. Every verdict one cycle after its copy's last row (also when the lanes go down
right after it); lanes down or a reset of the receiving end discards everything not yet sent,
but the row already at the decoder's output leaves in the first cycle of the lanes down, as
gys_fec's output register does: if it is a copy's last row, that copy still gets its verdict in
the next cycle, and, the receive check dropping a row that comes with the lanes down, the copy
is not delivered to the model.
The reference model receives what the decoder delivers: good and corrected copies as they are,
uncorrectable copies as CRC failures (the copy itself may carry a good CRC), drop copies not at
all; so every receive check and count of the bench applies unchanged. The mode of both ends
changes only in a link reset with the lanes down; the bodies then hold at most 14 slots, but for
bodies forced to 15.

==============  ===========================================================================
Sequence        Content and directed expectations
==============  ===========================================================================
fec_directed    A to B, light load (null idle flits between the data flits), delay 8: three
                data flits not good on their first sending, each a drop copy first: two then
                corrected (one drop copy as sent, CRC-good, one with a wrong bit), one then
                uncorrectable (both copies CRC-good); one body with 15 slots. At B: one CRC
                failure, no duplicate, one episode, one NACK request; at A: one NACK
                received, one replay, no timer expiry; one bad slot code at B
fec_random      both ways, random delays and coalescing, 4 % of the flits not good (a quarter
                of them uncorrectable, half the drop and uncorrectable copies with a wrong
                bit), a tenth of the good flits in the held mode reported corrected, two
                15-slot bodies from A and one from B: every count against the model; drop,
                corrected, uncorrectable and held-mode copies seen both ways; bad slot codes
                two at B and one at A; at least one episode and one replay
fec_noise       the mode off again, random values on every verdict input each cycle, two
                15-slot bodies each way: nothing dropped or failed (every flit accepted once,
                no NACK, no replay), no bad slot code
==============  ===========================================================================

The lines ``0 1 +test=fec_lanes_down`` and ``1 1 +test=fec_lanes_down`` run the init sequence
and then sequence ``fec_lanes_down``: FEC on at both ends, traffic both ways, delays 4 to 20;
six retrains the bench starts itself (the replays of the one before done), each when B's
decoder stand-in has loaded a data flit's last row in the pass mode: three with the lanes going
down in the cycle that row reaches B's receive check, three in the cycle after (the verdict's
cycle). Expected: no assertion of ``gys_rx_check`` (``a_vrd_flit`` allows the verdict of a copy
whose last row came with the lanes down), exactly three copies whose last row came with the
lanes down, none of them delivered (every count of the receive check against the model, which
never saw them; the replay after each retrain brings the flit), six retrains, every body
delivered once.

Cut-through sequences
---------------------

The ``ct`` lines of ``runs`` (``0 1 +test=ct``, ``1 1 +test=ct``; seeds 2 and 3 in the regression)
run the init sequence and then the cut-through sequences (Cut-through page, "Slot stream in
cut-through"). Both per-landing lines pass against ``gys_rx_check``'s cut-through mode
(``dv/bin/run_tests link``). ``i_rx_mode`` of each end changes only in a link reset of
both ends with the lanes down. For an end in cut-through, ``link_ct_mon`` follows the rows at its
``gys_rx_check`` input and its entries, both at the bench's sample point (the same cycle numbering
in which store-and-forward sends a flit's first entry 3 lane cycles after its last row):

* a data flit (TYPE of the received row 0 not zero) streams when its received SEQ is E of the
  receiver model at its row 0 (the model has decided every flit complete before it); any other
  flit gives no entry at all (an entry while such a flit is the oldest open one fails), and the
  model must not accept it;
* per data flit that streams: entry *e* < ``ROWS_PER_FLIT-1`` when it
  holds a valid slot by that TYPE, tentative and not a verdict, exactly 2 lane cycles after the
  cycle its row *e+1* arrived; tags from the received header (valid, EOM, VC, poison on the last
  slot of a POISON flit), data from the received rows (skipped, and counted as odd headers, where
  a bit error in the header names a VC at or above NUM_VCS);
* then exactly one verdict entry (tentative and verdict set), exactly 3 lane cycles after the
  last row, ``good`` exactly when the receiver model accepts the flit (CRC good, SEQ = E,
  initialized), with its own slots checked when good;
* ``flit_tgl`` the same on every entry of a flit and different from the flit before (the flits
  that stream); an entry where none is due, or one missing in its cycle, fails;
* a flit cut short after it sent an entry (a first row inside it, or the lanes going down) gets
  a verdict entry with ``good`` 0 and no valid slot, before any entry of the next flit and within
  ``8 + 2 x ROWS_PER_FLIT`` lane cycles of the cut; a flit cut before its first entry gets none;
  control flits give none;
* the entries a good verdict commits (those with a valid slot) go to the direction's
  scoreboard as store-and-forward entries: they must equal, in order and exactly once, the slots
  of the flits the model accepted; at the end of each sequence the good verdicts equal the flits
  accepted and the committed entries the scoreboard's entries, and no data flit waits for an
  entry.

Every other check of the bench runs unchanged (receiver rules, events, ACK and credit fields,
replays, counts). The assertion that an entry starts at a valid position applies to
store-and-forward entries only: in cut-through a verdict entry may hold no slot, and a
tentative entry of a flit whose damaged header names a VC at or above NUM_VCS has no valid tag
there (receive check unit page); the monitor checks the tags of every other entry against the
received header (``regress 1 2 +test=ct`` reached such a header: with the assertion on
cut-through entries it stopped at the first corrupted flit).

Every end, in either mode, also feeds ``link_l2c_mon``, a model of the lane-to-core FIFO and of
the receive buffer's intake written from the cut-through page ("Sizing of the lane-to-core
FIFO") and the receive buffer unit page ("Rollback sequence"): lane clock 2.56 ns and core clock
2.0 ns at a core phase drawn per run, the FIFO's 16 entries with each pointer crossing through
two flops of the other clock, one pop per core edge while the buffer is ready, and a rollback
(a verdict 0 or a lost verdict with a flit open) holding the buffer not ready for ``2 + max(n,
1)`` core cycles, *n* the pages the open flit filled (per VC from the fill at its first entry,
at most ``NUM_PAGES_FLIT``). An entry that meets a full FIFO fails, and so does a write-side
level above the bound a sequence sets (the depth, 16, unless it sets the page's bound for its
case). The bench itself keeps ``i_slot_ready`` high; the model only judges the stream.

==============  ===========================================================================
Sequence        Content and directed expectations
==============  ===========================================================================
ct_directed     B in cut-through, A in store-and-forward; delay 8, A to B at light load,
                B to A light: A-to-B data flits 5, 12 and 13 after the start corrupted, 25
                dropped: at least 2 bad verdicts at B (5 and 12; 13 also when it comes
                after 12's replay, else it is discarded in the episode), at least one
                data flit streaming nothing (26, after the dropped 25), 3 replays at A, 3
                error episodes
ct_random       both ends in cut-through, random delays, pace and alignment-marker slots, 1 %
                of flits corrupted (null flits included), 0.4 % of data flits and 2 % of
                ACK, NACK and credit flits dropped, both ways: bad verdicts (at the two
                ends together: an error must hit a flit that streams), data flits that
                stream nothing at each end
ct_cut          both ends in cut-through at full load, delays 4 to 30, six retrains the bench
                starts 0 to ``ROWS_PER_FLIT-1`` cycles after a first row of A on the wire with
                a drain of 0 to ``ROWS_PER_FLIT-1`` cycles and 40 to 140 cycles down: the flits
                on the wire are cut at the receivers, at least one verdict of a cut flit
ct_back         both ends back in store-and-forward, clean traffic
==============  ===========================================================================

The lines ``0 1 +test=ct_episode`` and ``1 1 +test=ct_episode`` run the init sequence and then
sequence ``ct_episode``: both ends in cut-through, full load both ways, channel delay 50 each way
(round trip 100); A-to-B data flit 40 (20 at TESTCHIP) after the start corrupted on its first
sending and the next one on its second, in the replay, whose NACK reaches A while it is still
replaying at SOCKET (at TESTCHIP the replay, at most the 8 flits of the replay buffer, is over
by then). Expected: at B exactly two bad verdicts and two rollbacks in the FIFO model (only the
two corrupted flits stream), at least 20 (5) data flits discarded with no entry, two error
episodes, two NACKs received at A, at SOCKET one of them during the replay, no timer expiry, no
bad verdict at A; the FIFO model's write-side level at both ends at most 5 (the page's level of a
clean stream, ``MEASURED link ct_episode_l2c_level_max_*``).

Measured (``MEASURED link <name> <value>``)
-------------------------------------------

* ``full_load_cycles_per_1000_flits``: clean full-load run, from link reset to the last slot.
* ``corrupt_flit_cost_cycles``: lane cycles one corrupted flit adds to the full-load run
  against the same run without the error (round trip 100). Bound ``corrupt_flit_cost_bound``:
  140 at SOCKET (the 100 + 40 target); at TESTCHIP 140 + 4 x 12 = 188, since a 16-row flit
  takes 16 cycles at each of the two flit boundaries and the two whole-flit CRC waits of the
  NACK loop (the 100 + 40 target is out of reach at that flit time: see below).
* ``nack_to_replay_cycles`` and ``lost_nack_nack_to_replay_cycles``: from the NACK flit's last
  row at the sender's receive input to the first row of the replayed flit.
* ``overflow_entries``, ``total_cycles``.
* ``retrain_end_retrains`` and ``retrain_end_half_retrains`` (retrains and those with new data
  queued at A), ``*_resync_max_cycles`` (fall of ``i_retrain`` to the first row of CK_RESYNC,
  worst of both ends), ``*_replays_A`` and ``*_replays_B`` (replays after a retrain, retrains
  with flits outstanding, replays made needless by ACKs).

Not tested
----------

* EPOCH values (the replay unit is reset by every link reset, so it cannot count link resets
  itself; the specification gives no input for it): recorded, not checked.
* Bad control flits and bad slot codes from the far end (the channel does not forge flits with
  a good CRC), but TYPE 15 in FEC mode; a CFG_ID mismatch.
* FEC mode: the decoder stand-in does not decode (the bytes it would correct are never wrong on
  the channel); the FEC mode's link resets under traffic, and retrains other than those of
  ``fec_lanes_down`` (at a pass-mode copy's last row; none in the held mode); a copy whose
  verdict a real decoder loses (``gys_fec`` page, a known fault); the timing of a real
  decoder's held mode beyond the page's bounds.
* Exact ACK coalescing by count; only the timer bound while idle is checked.
* The exact cycle at which ACK and CREDIT are sampled (a window is used).
* The timer during a retrain (checks paused until the replay after it).
* Rows of a flit that overlap a receiver's link reset are not driven (the receiver sees whole
  flits only after its reset).
* Two clock domains: both ends run on one lane clock.
* Cut-through: FEC mode with cut-through (drop copies and their corrected copies), a lost
  entry (``i_slot_ready`` low) in cut-through, a flit that streams right behind a bad one (the
  FIFO's worst case of the cut-through page: the far end resending E at once needs a second
  fault within a round trip that the channel rules do not aim at), and the tags of tentative
  entries whose corrupted header names a VC at or above NUM_VCS (the page does not say what
  such a tag carries; the receive buffer ignores such slots).
* ``retrain_end``: whether a fall came inside the drain of a cut new flit is not observed (the
  sweep covers every offset of the fall and drain times from zero); new data queued at a
  retrain is a lower bound from the bodies taken, less the flits cut on the wire and the starts
  discarded, which are counted from ``o_evt_tx_data`` and ``o_evt_tx_ctrl``; at full width some
  retrains have none. Retrains shorter than a flit time are outside what ``gys_train`` makes
  (it trains for hundreds of cycles) but inside the unit's interface.
