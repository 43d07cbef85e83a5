Core transmit path
==================

Testbench ``tb_tx_path`` (folder ``dv/unit/tx_path``) checks gys_tx_qos and gys_flit_pack
connected as at the top level: the message ports of gys_tx_qos (``o_msg_*``) drive those of
gys_flit_pack (``i_msg_*``). gys_tx_qos gets the block reset and gys_flit_pack the link reset.
Every expected value comes from models written from the specification: Unit interfaces
(gys_tx_qos, gys_flit_pack), Protocol (Messages and framing, Credits) and Flit format (data-flit
header, slot rules, POISON). The units are black boxes; only their ports are used.

Runs: seeds 1 to 5 at CONFIG 0 (SOCKET: 8 VCs, 512-bit rows) and seeds 1 to 4 at CONFIG 1
(TESTCHIP: 2 VCs, 128-bit rows); ``make test`` runs seed 1 of each configuration, ``make
regress`` all nine. Each run executes every test below in order for its seed;
``+test=NAME`` runs the latency test and then only NAME (rates, framing, prio, tokens, rr, ts,
random, reset, events, qos, token_return, fec). The FEC-mode test runs only when named: the
lines ``0 1 +test=fec`` and ``1 1 +test=fec`` (about 3 s of CPU at SOCKET, 1.5 s at
TESTCHIP); every other test runs with ``i_fec_mode`` low. A run takes about 11 s of CPU at
SOCKET and 6 s at TESTCHIP; the nine runs together about 80 s (55 s of wall time on two jobs
with token_return, ``JOBS=2 dv/bin/run_tests tx_path``).

Verdict: the last line is ``TEST PASSED`` only when every test of the seed has passed. Every
check of the bench classes fails through ``tx_log``, which prints ``TEST FAILED tx_path cycle
<n>: <reason>`` and stops the run with ``$fatal``. A concurrent assertion of the units stops the
run with the simulator's own assertion message, so no ``TEST PASSED`` line appears. A cycle
watchdog fails the run at 4,000,000 cycles, and every drain fails when it does not finish in its
bound.

Random initial state and reset under traffic: the runner starts every register from a random
value (``+verilator+rand+reset+2``, built with ``--x-initial unique``); the bench applies a block
reset first and checks everything from the first cycle after it. The reset test applies link
resets and a block reset in the middle of traffic (see Tests); the priority, event and
time-slot tests also reset on a quiet path.

Bench structure
---------------

One class per file:

* ``tx_log``: the failure verdict (``TEST FAILED`` line, then ``$fatal``).
* ``tx_msg``: a message and its AXI4-Stream beats; the reference framing check.
* ``tx_vc_driver``: ingress master per VC; sizes 16 to 80 bytes (or a chosen set), random
  idle cycles between beats and messages, random poison, framing errors of three kinds (bad
  TKEEP on a middle or last beat, a sixth slot before TLAST, a last and only beat with fewer
  than 16 bytes kept), random bytes outside TKEEP and random TUSER on beats other than the last.
* ``tx_credit_model``: the sender side of gys_credit by its contract: ``o_avail = (R - C) mod
  2048`` with C registered (a consumption in cycle t shows from t+1), R moved forward by returns
  (modes: plenty, trickle, bursts, none), both cleared at link reset. Counts are kept per link
  reset as unbounded integers.
* ``tx_scoreboard``: port rules, hold rule, per-VC order and bytes from ingress to the message
  ports, credit and consumption checks, framing-error events and sticky flags.
* ``tx_qos_model``: reference of the arbitration (see below).
* ``tx_pack_model``: reference of slot packing and flit closing.
* ``tx_row_monitor``: row output hold rule, rows per flit, last flag.
* ``tx_env``: runs everything once per cycle, drives backpressure, sticky-flag clears, tuning
  values and both resets, checks TREADY against the queued messages.
* ``tx_test_base``: what the test classes share; ``tx_test``: the sequences and their order;
  ``tx_rate_test``: the slot-rate tests; ``tx_event_test``: the exact event counts;
  ``tx_fec_test``: the packer in FEC mode.

What is checked
---------------

Ingress (every cycle):

* ``o_s_tready[v]`` low with a beat offered only while VC *v* has at least one whole good
  message accepted and not yet handed over (a queue that cannot take the beat is not empty).
  The fewest such messages seen is reported (``tready_low_min_queued_msgs``); the queue depth
  itself is the unit's choice.

Message ports (every cycle):

* ``o_msg_valid[1]`` only with ``o_msg_valid[0]``; two valid ports carry different VCs; VC below
  NUM_VCS; 1 to 5 slots; data slots at and above ``o_msg_slots`` zero.
* Valid and payload held until ``i_msg_ready`` (exception below, link reset).
* Each handed-over message is the oldest good message of its VC accepted at the ingress: slot
  count, every data bit, poison (TUSER of the TLAST beat). It is handed over only after its last
  beat was taken.
* Credit: for every handover, the slots consumed so far in the current link-reset epoch plus the
  message's slots do not exceed the credit the model granted in that cycle.
* ``o_credit_consume[v]`` and ``o_credit_consume_slots[v]`` are high exactly in the cycle a VC v
  message is handed over, with its slot count.

Flit bodies (every flit, from the row output):

* ``ROWS_PER_FLIT`` rows, ``o_row_last`` on the last row only; valid, data and last held until
  ``i_row_ready``; no unknown bits.
* TYPE 1 to 15 (1 to 14 in FEC mode, which the packing model takes from ``i_fec_mode`` at each
  link reset; the mode changing outside a link reset fails the run); SEQ, ACK, CREDIT and the
  CRC field zero; slot codes and slot data of slots at and above TYPE zero, so in FEC mode slot
  14 and its code always.
* Every used slot: VC below NUM_VCS, EOM exactly on a message's last slot, data equal to the
  message's slot; slots of a VC in the VC's order; no VC change inside a message within a flit; a
  message left open at the end of a flit continues only at slot 0 of a later flit; a message is
  at most its own length.
* POISON set exactly when slot TYPE-1 ends a poisoned message; every poisoned message ends its
  flit.
* A flit with TYPE below 15 (14 in FEC mode) ends on a message boundary and is closed by poison
  or by the flush timeout; a timeout close needs at least max(flush_timeout, 1) cycles without a
  handover after the flit's last message.
* A message handed over after the packer was ready, without a new message and without a row to
  send for flush_timeout + 2 cycles must start a new flit.
* Messages appear in handover order (port 0 before port 1); see the notes.

Counts (at the end of every phase, after a drain):

* Per VC: good messages in = handed over = out + lost at link reset; framing errors sent =
  ``o_evt_frame_err`` pulses; ``o_evt_msg`` pulses and their slot counts = handovers and slots.
* Without a link reset in the phase: no message lost; ``o_evt_flit`` = flits out;
  ``o_evt_flit_timeout`` = flits closed by the timeout (TYPE below 15, no POISON).

Framing errors: dropped whole (nothing of them reaches a port: the data check would see it);
an event never fires without an erroneous message having started on that VC; the sticky flag
follows a model set by each event and cleared by ``i_frame_err_clr`` (pulsed at random while no
error is in progress on the VC), compared three cycles after its last change.

QoS arbitration (``tx_qos_model``): the decision pipeline of gys_tx_qos is not visible, so a
handover in cycle t is judged against every cycle of a decision window that reaches back LW
cycles in which the packer was ready. LW is the idle latency from last beat to handover
(measured in the first test, bounded by 10) plus 3, at least 6. A VC counts as eligible only
when it was eligible for certain through the window: its next message completed LW cycles
before the window, its previous grant LW cycles before the window, credit for the whole
message at the window start after all its handovers, allowed by the time-slot table at every
cycle of the window (origin at the first cycle after the block reset, two cycles of tolerance),
and no grant of it in the LW cycles after t. Token buckets are modelled exactly (tb_rate/256
slot per cycle up to tb_depth, the message's slots paid at the handover, floored at zero), as an
interval because the reset value of a bucket is not specified, with a margin of the rate times
the window. Checks:

* Precedence: no VC is granted while another certainly eligible VC has a higher priority, or the
  same priority with tokens for its whole message while the granted VC certainly has none.
* Work conservation: no cycle with the packer ready and no grant while a VC is certainly
  eligible.
* Time slots: a granted VC was allowed at some cycle of its window; the grant latency after the
  end of a VC's slot is measured in packer-ready cycles and bounded by LW.
* Round robin (equal priorities and token classes): at a grant of a VC whose message was waiting
  at its previous grant, the grants to other VCs since LW cycles after that previous grant are
  at most NUM_VCS - 1 plus one for the second port; message counts of backlogged VCs within 15 %
  of their mean.
* A VC without credit blocks nobody: in the priority test half the VCs have no credit; they get
  no grant, raise ``o_evt_credit_stall`` in at least 3,900 of 4,000 cycles, and the others are
  served.
* ``o_evt_credit_stall`` never fires while the VC has five slots of credit after its pending
  grants, and never in a phase where every VC has plenty of credit; ``o_evt_token_empty`` never
  fires while the bucket certainly holds five slots, and fires in at least 90 % of the cycles for
  a backlogged VC with tb_depth 0.
* Token shares: rows taken every other cycle (the path carries half a row per cycle, C), three
  quarters of C reserved over the VCs at random (some get none), equal priorities, all VCs
  backlogged: over 16,000 cycles each VC gets at least 95 % of min(rate, half the total), less
  its bucket depth over the window, and at most its rate plus the unreserved part.

Tests
-----

``latency``
   Idle path, single messages on random VCs, flush_timeout 0, 1, 2, 9 and poisoned messages.
``rates``
   Credit plenty, rows always taken: one VC with 80-byte messages fed by its port; one VC with
   80-byte messages from a full queue (rows held until TREADY has been low for 16 cycles, then
   released; eight rounds on random VCs); two VCs and all VCs with 32, 48, 64 and 80-byte
   messages and a mix of 32 to 80 bytes; one VC with 64-byte messages.
``framing``
   All VCs, a quarter of the messages framing errors, random poison, gaps, backpressure and
   sticky-flag clears.
``prio``
   Random priorities, buckets always full, half the VCs without credit (after a link reset), then
   trickling credit, then plenty.
``tokens``
   Token shares as above.
``rr``
   Equal priorities, buckets always full, then no buckets at all.
``ts``
   Time-slot table enabled (random masks, some empty, every VC in some entry, period 12 to 71
   cycles), block reset to fix the origin, 64 slots of backlogged traffic.
``random``
   Fourteen phases, each with random priorities, buckets, time slots (a third of the phases),
   flush_timeout (0, 1, 2, 5, 24), sizes, gaps, poison, framing errors, credit modes changed
   during the phase, row backpressure from 30 % to 100 %, sticky-flag clears.
``reset``
   Three times: three link resets in the middle of traffic (the packer restarts, credit falls
   to zero, the ingress queues keep their messages; lost messages are counted and everything
   after the reset is checked as usual), then a block reset in the middle of traffic and a clean
   phase.
``events``
   Exact event counts. Stall: one message at a time per VC, credit trickling from zero after a
   link reset, random sizes, gaps, poison and backpressure; ``o_evt_credit_stall`` per VC equals
   the model's count of cycles after the TLAST beat with the available credit below the
   message's slots, and no token-empty event with full buckets. Steady: no credit on any VC,
   every VC backlogged, even VCs with a bucket of depth 0, odd VCs with one never paid; over
   2,000 cycles every VC stalls in every cycle and gets no grant, even VCs are token-empty in
   every cycle, odd VCs in none.
``qos``
   ``zero_credit`` (a VC's credit gone at a link reset with its messages in both stages; the
   others keep the row output), ``ts_exact`` (grant windows against the time-slot table, exact
   for a one-cycle window) and ``poison`` (injections against the scoreboard's model; after
   the injection window good messages go on until the model has placed every request, so that
   none is left armed and unchecked at the drain).
``token_return``
   One VC *a* served on its tokens alone: a rate of a third of its round-robin share, bucket
   depth 16 slots, 64-byte messages; every other VC with unlimited tokens and one-beat messages
   of a row of slots (they always request, and under congestion the second grant never goes to
   a lower class); equal priorities; rows taken at 70 %. Whenever a message of *a* waits in the
   output stage (offered, not taken) and 120 cycles have passed since the last one, a link
   reset of 3 cycles takes every credit away, so the flush returns that granted and paid
   message. *a*'s credit comes back 40 cycles after the others' (rows held meanwhile), so the
   others fill the empty packer first and the path is congested again when *a* competes.
   Over 12,000 cycles (36,000 at TESTCHIP) *a*'s handed-over slots must equal the model's
   reserved share, rate times cycles over 256 (``tx_qos_model::reserved_slots``), within the
   bucket depth plus two messages; at least 20 link resets must have returned a message.
``rst_tvalid``
   Only with ``+test=rst_tvalid``, alone. One VC slave (``gys_tx_qos_ingress``, a queue of one)
   whose reset is a block reset input through ``gys_rst_sync``, as at the top level, with the
   pin check ``gys_c2c_port_chk`` on that input: one message queued, a second beat kept waiting
   (TREADY low) for five cycles, then the reset input and TVALID fall together. AXI4-Stream
   lets the source do that: no assertion may fire, and TREADY is back after the reset.
``fec``
   Only with ``+test=fec``. ``i_fec_mode`` set in a link reset of a drained path (FEC page, "FEC
   mode in the block"); six random phases on all VCs (random sizes, gaps, long gaps in every
   third phase, poison, framing errors, credit modes, flush_timeout 0, 1, 3, 12, row
   backpressure 40 % to 100 %), each ending with the count checks; full 14-slot, poisoned and
   timed-out flits must all occur. Then the rates of the FEC mode: two VCs and all VCs, 32, 48,
   64, 80 bytes and a mix, credit plenty, rows always taken, measured over whole flits (from
   the end of one flit to the end of another, about 2,000 cycles): at least 14 slots per 16 row
   positions. Then the mode off again in a link reset and a phase of all VCs in which 15-slot
   flits must return.

Cover points
------------

Reported on ``INFO`` lines and partly asserted: flits closed full, by poison and by the
timeout; messages split across flits; two messages handed over in one cycle; framing errors per
VC and kind; sticky-flag clears; credit stalls; token-empty cycles; messages lost at link reset;
grants judged, cycles judged for work conservation, grants made while a VC of lower priority or
without tokens was eligible. The framing test fails when a VC saw no framing error or no clear
was driven.

Measured
--------

Printed as ``MEASURED tx_path <name> <value>``:

* ``latency_first_beat_to_row_ft0`` (bound 20), ``_ft1``, ``_ft2``, ``_ft9``, ``_poison``: first
  beat taken to first row of its flit on an idle path; with flush_timeout N the latency lies
  between max(N - 2, -1) and N + 1 cycles above the poisoned case (which closes at once).
* ``latency_last_beat_to_handover`` (bound 10), ``latency_handover_to_row_poison`` (bound 3, the
  three packer stages).
* ``slot_rate_one_vc_80B_port_fed``: at least 95 % of the port bound (5 slots per 2 beats at
  SOCKET, 2.5 slots per cycle; the row bound 0.9375 at TESTCHIP). Measured 2.50 [0.935]. The
  specified 2.93 cannot be reached by one VC of 80-byte messages through a 512-bit port at one
  beat per core cycle; the unit pages state it as a missed target.
* ``slot_rate_one_vc_80B_preloaded`` (at least 2.93, scaled at TESTCHIP): slots the packer takes
  per cycle from a full queue until it is first ready with nothing offered; measured 3.89
  [0.95]. ``preloaded_window_cycles`` and ``row_slot_rate_one_vc_80B_after_release`` are
  reported.
* ``slot_rate_2vcs_<size>`` and ``slot_rate_8vcs_<size>`` for 32B, 48B, 64B, 80B and
  32B_to_80B: at least 2.93 slots per cycle at SOCKET, scaled by the row width at TESTCHIP
  (0.7325); measured 3.75 [0.9375], the row bound.
* ``msg_per_ready_cycle_one_vc_64B``: messages handed over per packer-ready cycle, at least 95 %
  of one per cycle at SOCKET (one per four at TESTCHIP, one beat per cycle at the ingress);
  ``slot_rate_one_vc_64B`` and ``row_rate_one_vc_64B``.
* ``token_share_vc<v>_rate_<r>`` per VC and ``token_total_slot_rate``.
* ``rr_max_wait_grants_pass0``/``pass1``.
* ``ts_grant_after_slot_end_ready_cycles`` (bound LW) and ``ts_grant_after_slot_end_cycles``.
* ``credit_stall_cycles_serial``: total of the exact stall counts of the events test.
* ``token_return_share`` (the reserved share within the bucket depth and two messages over the
  window) and ``token_return_returned_msgs`` (at least 20): 0.1090 [0.1094] slots per cycle for
  0.1094 reserved, 60 [45] returns at seed 1 (SOCKET 0.0004 below the reservation since the
  link reset clears the credit flags; the other seeds were within 0.0001 before that change).
* ``tready_low_min_queued_msgs``: measured 4 in every run (the unit's queue depth).
* ``fec_slot_rate_2vcs_<size>`` and ``fec_slot_rate_8vcs_<size>`` (32B, 48B, 64B, 80B,
  32B_to_80B; test ``fec``): at least 3.5 slots per cycle at SOCKET (14 slots per flit of 16
  positions, the row bound), 0.875 at TESTCHIP; measured 3.5000 [0.8750] in every case, seed 1
  (501 flits in 2,004 cycles [126 in 2,016]).

Interpretations where the specification is silent
-------------------------------------------------

* The slot order out of the packer is the handover order (port 0, then port 1); the flit format
  page requires only per-VC order.
* A flush-timeout close is judged in handover cycles with one cycle of tolerance each way; a flit
  must have closed only when the packer also had no row to send (a close while the previous
  flit is still leaving changes nothing for the user).
* A message on the message port may be withdrawn during the two cycles after a link reset, when
  its credit falls to zero; the hold rule applies at every other time.
* The time-slot counter starts at slot 0 in the first cycle after the block reset; slot k lasts
  ts_period cycles.
* A bucket's value after reset or a change of the tuning values is unknown (anywhere from empty
  to full).
* With two VCs, both message ports drain together, so a VC over its reservation is granted on
  the second port with every grant of the other: reservations order the ports but do not shape
  the long-run shares. The share bounds allow for it.
* Events may lag their cause by up to two cycles.

Self-test of the bench
----------------------

``+bench_mutate=NAME`` gives the units a wrong view of one input; each of these must make the
run fail in the matching check (all do, at CONFIG 0 seed 1, each with a ``TEST FAILED`` line):
``prio`` (priorities inverted), ``tokens`` (rates mirrored over the VCs), ``ts`` (time slots
off), ``credit`` (two slots more credit), ``ft`` (flush_timeout four cycles longer), ``rr``
(VC 0 one priority higher), ``data`` (one ingress data bit flipped), ``block`` (VC 1 sees no
credit).

Not tested
----------

* The exact cycle of each grant and of each flush-timeout close (the pipeline is not visible;
  the checks allow the measured window).
* ``o_s_tready`` falling exactly when the queue is full: the bench checks only that the queue is
  not empty (the depth is the unit's choice; the unit's own assertion checks full). One beat
  per cycle per VC is covered by the rate tests only.
* Tuning values changed in the middle of traffic (they change only on a quiet path here); the
  token state and time-slot phase after such a change.
* ts_period 0 and tb_depth values above 80 slots.
* The token-share bounds are loose at TESTCHIP (two VCs, see above).
* Credit values near the 11-bit wrap within one epoch (the credit model stays below 1023
  outstanding, as the receiver's cap guarantees).
* Behaviour with unknown (X) inputs.
