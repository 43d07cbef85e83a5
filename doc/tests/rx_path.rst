Core receive path
=================

Testbench ``tb_rx_path`` (folder ``dv/unit/rx_path``) checks gys_rx_buf and gys_credit connected as
at the top level: ``o_rcvd_slots`` and ``o_freed_slots`` of gys_rx_buf drive ``i_rcvd_slots`` and
``i_freed_slots`` of gys_credit. Both units get the block reset and the link reset, as at the top
level (Protocol, "Link initialization, link reset, retrain": the link reset loses the flits on their
way; the receive buffer keeps the whole messages it holds). The ports used are those of the Unit
interfaces page. Every expected value comes from models written from the specification: Unit
interfaces (gys_credit, gys_rx_buf, and gys_rx_check for the slot entries), Protocol (Messages and
framing, Credits, link reset), Flit format (slot codes, EOM, POISON, receiver checks), Errors,
Targets, and the architecture's rates and latency budget. The units are black boxes; only their
ports are observed.

The bench plays four parts around the units: the lane-to-core FIFO feeding slot entries, the far
end whose sending this end's grants (``o_grant_cum``) bound, the arbiter consuming credit on the
sender side (``i_consume``, ``i_consume_slots``, ``i_fe_credit``), and the framer answering
``o_credit_flit_req`` with ``i_credit_flit_sent``. The fabric side takes the egress streams with
random TREADY per VC.

Runs
----

The ``runs`` file has one line per run, ``<CONFIG> <SEED> +test=NAME``: SOCKET (``CONFIG`` 0:
8 VCs, 512-bit rows, 512 pages of four slots) and TESTCHIP (``CONFIG`` 1: 2 VCs, 128-bit rows,
128 pages of one slot), with several seeds for the random tests (``make test`` runs the first
seed of each test and configuration, ``make regress`` every line). Build and run, as the
project's runner does::

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1fs \
     --x-assign unique --x-initial unique -O2 -CFLAGS -O1 -GCONFIG=<0|1> \
     -f dv/unit/rx_path/files.f --top-module tb_rx_path -Mdir <build>/obj --build-jobs 2
   <build>/obj/Vtb_rx_path +verilator+rand+reset+2 +verilator+seed+<S> +seed=<S> +test=<NAME>

Every run starts from a random initial state, applies a block reset first and fails at
1,500,000 cycles (watchdog) or when a drain does not finish within its bound. A check that fails
prints ``TEST FAILED <test>: <reason> (cycle N)`` and ends the run; an RTL assertion ends it with
Verilator's error; ``TEST PASSED`` is printed only when no check failed (a failed-check flag, so
a failure in the end-of-test checks cannot be followed by it). The 48 runs of the per-landing
set took 74 s of CPU together in the last run (the longest, ``reset_entry`` at SOCKET, 16 s);
the bench builds in 130 to 180 s of CPU per configuration.

Bench structure
---------------

One class per file:

* ``rx_msg``: a message: VC, 16-byte slots, poison; optionally longer than five slots with a
  single EOM (length-rule stimulus).
* ``rx_sender``: the far end. Per-VC message queues; this end's cumulative grants reach it after
  the grant half of the round trip and are taken as forward moves only (``credit_fwd``); a
  message is picked only with credit for all its slots and its credit is consumed at the pick.
  The packer follows the flit format: 15 slots per flit, messages contiguous and crossing flit
  boundaries, a flit closed right after a poisoned message (poison on the EOM slot), partial
  flits, and optionally whole flits of other VCs between the two parts of a split message; or
  directed flits of given slots (open messages, over-long runs without EOM). Each
  flit is cut into entries of ``SLOTS_PER_ROW`` positions as gys_rx_check sends them (16
  positions per flit, only entries with a valid slot). Entries wait out the data half of the
  round trip and are driven under AXI rules. Pacing: one flit per flit time at the line rate (one
  entry per lane cycle, the core clock 1.28 times the lane clock), or one entry per core cycle.
  A VC can be set to send without credit (overrun stimulus). It also models the buffer's input
  register (gys_rx_buf unit page, Ingress pipeline and Link reset): an entry taken there goes on
  to the router in the first later cycle with ``o_slot_ready`` high, and one that the pipeline
  holds through every cycle of a link reset is dropped in the first cycle after it; what goes on
  feeds the reference model and the credit check's count of slots taken.
* ``rx_ref_model``: reassembly by the rules of gys_rx_buf: a VC's slots up to its EOM slot make
  a message with that slot's poison; a fifth slot without EOM ends the message, poisoned, and
  counts a length error. Fed with every entry the buffer's router takes. A link reset loses the
  rest of every VC's open message (Protocol: link reset; Messages and framing: two messages are
  never one), so in the first cycle after it, when every entry taken before it is in, the model
  drops each VC's open message (counted): it may never be delivered as good, and the VC's next
  slot starts a new message. The whole messages are cleared only by a block reset.
* ``rx_scoreboard``: egress monitor and scoreboard (below).
* ``rx_credit_check``: the receiver-side credit balance (below).
* ``rx_cflit``: the framer's side of the credit flit and the request rules (below).
* ``rx_avail_model``: the sender side of gys_credit (below).
* ``rx_env``: runs everything once per core cycle (inputs 1 time unit after the rising edge,
  sampling 2 time units before the next one), drives TREADY, tuning values and both resets,
  enforces the watchdog and runs the end-of-test checks; it can also start a link reset in the
  cycle of a pipeline stall (``o_slot_ready`` low at the drive point); ``rx_test``: the tests;
  ``rx_test_reset_entry``: the ``reset_entry`` test (a subclass of ``rx_test``);
  ``rx_test_ct``: the cut-through tests (a subclass of ``rx_test``, section "Cut-through"
  below).

What is checked
---------------

Egress, every cycle and VC:

* TVALID never unknown; TVALID and the whole payload held until TREADY; no unknown TKEEP, TLAST
  or TUSER on a beat.
* Framing (Protocol, "Messages and framing", egress): every beat but the last full; the last
  beat's TKEEP a nonzero run of whole 16-byte groups from byte 0; no TKEEP above the row; TUSER
  zero on beats before TLAST; no message longer than five slots.
* No beat before the model holds its whole message (Unit interfaces, gys_rx_buf: a message is
  eligible for egress once its EOM slot is in).
* Each delivered message equals the head of the model's queue for its VC: slot count, every
  byte, poison (TUSER). A message delivered with nothing expected (a duplicate or a spurious one)
  fails, and so does one never delivered (end-of-test counts).

Input: ``o_slot_ready`` never unknown out of reset.

Credit balance, every cycle and VC (Protocol, "Credits"), with G unwrapped from ``o_grant_cum``
(modulo 2048; a move that is not forward by at most 1023 fails):

* granted minus consumed by the far end never negative (the far end keeps the rule);
* received (``o_rcvd_slots``) never above granted, and granted minus received never above the
  cap (``cap_slots``, at most 1023);
* the buffer never reports more slots received than it took, nor more freed than received; no
  unknown slot report or event;
* granted and held fit the buffer with page rounding: the sum over the VCs of
  ``ceil(c / SLOTS_PER_ROW) + 1`` pages, with ``c`` = slots held plus granted not yet received,
  never above the number of pages (a VC holding *n* slots uses at most ``ceil(n /
  SLOTS_PER_ROW) + 1`` pages, Unit interfaces, gys_rx_buf);
* where a test sets a VC's entitlement (``reset_entry``), that VC's ``c`` never above
  ``(E - 1) x SLOTS_PER_ROW`` slots (gys_credit unit page, allocation rule);
* the balance ``o_held_slots`` = granted minus freed (resident plus outstanding, gys_credit unit
  page, receiver side: resident and the grant are registers and the status is one cycle old, so
  the value of cycle *t* is the grant of cycle *t-1* less the slots freed up to cycle *t-2*,
  saturated at 2047), exactly, in every cycle except the few after a link reset while slots taken
  before it are still being reported;
* no ``o_evt_overrun`` on a VC whose sender keeps the rule;
* G is zero during a link reset. Slots the buffer took before a link reset and reports after it
  count as held, not as received against the new grants.

At the end of each test, after a drain: every slot taken reported received and freed (the slots
of a cut open message included); per VC ``o_evt_msg_out`` equal to the messages delivered,
messages delivered equal to messages predicted, ``o_evt_len_err`` equal to the predicted length
errors; no TVALID left; one ``o_evt_credit_flit_req`` per rise of the request.

Credit-flit request (Protocol, "Credits": requested when a VC's unreturned credit, G minus the
value carried by the last control flit sent, reaches its threshold, or any credit is unreturned
when the timer expires; Unit interfaces, gys_credit: ``i_credit_flit_sent`` reports every
non-null control flit and comes with ``i_credit_sent_cum``, the counts that flit carried). The
framer answers a request after 1 to 12 cycles; it takes its snapshot of ``o_grant_cum`` for the
flit 0 to that many cycles before the pulse and returns it on ``i_credit_sent_cum`` with the
pulse, so grants made in between stay unreturned. Where a test sets it, the framer also reports
other control flits at random (a snapshot 0 to 3 cycles old), with or without a request. A rise
needs unreturned credit; a rise without a threshold reached comes no earlier than
``credit_timer`` after the last report; a threshold reached for 8 cycles, or credit unreturned
for the timer plus 16 cycles, without a request fails; the request falls within 8 cycles of a
report unless a threshold is reached again.

Sender side (Unit interfaces, gys_credit; Protocol, "Credits"): snapshots on
``i_fe_credit_valid`` with forward moves, equal values, values behind R and values outside the
forward window (ignored); consumption of 1 to 5 slots never above ``o_avail``; the far end never
more than 1023 slots ahead of the consumption. Every cycle ``o_avail = (R - C) mod 2048`` with
the inputs of cycle *t* seen from cycle *t+1*; R and C clear at link and block reset. This runs
in every test.

Tests
-----

``random``
   Forty rounds of 250 messages per VC on average: all VCs, 1 to 5 slots, 10 % poison, split
   messages with other VCs' flits between the parts, partial flits, random round trip (0 to 60
   cycles each half), line-rate or full-rate pacing, TREADY 30 to 100 % per VC with stalls of up
   to 300 cycles; drained after each round.
``random_cfg``
   Twelve rounds, each under a new block reset with random tuning values (the unit takes them as
   steady): caps of 8 to 63 slots in half the rounds (credit then limits the far end all the
   time) and of 8 to 1023 in the others, reserves of 0 to twice the reset value (their sum may
   pass the usable pages, which the unit clamps), thresholds of 0 to 99 slots, timer 0 to 499
   cycles; random traffic as in ``random``, drained and counted at the end of every round.
``backpressure``
   Thirty rounds with a random set of VCs held without TREADY for 1,500 to 4,500 cycles while
   the others run at one entry per cycle: the buffer fills (the page sum of granted and held
   reached 488 of 512 pages at SOCKET, 122 of 128 at TESTCHIP), no slot is lost, the other VCs
   keep delivering (checked).
``len_err``
   Twenty rounds with 15 % of messages 6 to 12 slots long with one EOM: each fifth slot without
   EOM ends a message, delivered poisoned and counted (4,625 length errors at SOCKET seed 1).
``overrun``
   One random VC, its TREADY held low, sends far beyond its credit (two buffers' worth of 5-slot
   messages) while the others keep the rule and keep sending: the overrun must be counted on that
   VC, and every other VC delivered exactly, without overrun, and still moving. The overrunning
   VC is left out of the grant checks; its egress is checked for framing and for delivering only
   slots the buffer took, in order, each at most once. After the release it must empty: a last
   one-slot message ends a message whose EOM was dropped, then every slot reported received is
   freed and every slot freed was delivered.
``link_reset``
   Forty link resets under traffic, half clean (nothing on the way) and half cutting entries on
   the way and a message in the middle (its slots taken before the reset an open message, which
   the model drops), with random VCs holding their slots in the buffer across the reset for up
   to 2,300 cycles; the new grants must fit beside the resident slots.
``link_reset_open``
   Open messages cut by a link reset, directed (``2 x NUM_VCS + 6`` rounds: 22 at SOCKET, 10 at
   TESTCHIP). Each round's flits carry, per VC (the round's VC always, each other VC in three
   rounds of four), whole messages of 1 to 5 slots (10 % poisoned) and then the first 1 to 4
   slots of a message whose EOM never comes, the VCs' slots interleaved; a VC held without TREADY
   (one in four) gets three to seven whole messages first, so that whole messages wait in the
   buffer through the reset and the open message's pages are still in its page list (the
   buffer's read-back of a boundary page). After 0 to 11 cycles a link reset of 1 to 3 cycles
   (one round in three) or 16 to 35, then new messages on every VC and a drain. The scoreboard
   compares every message with the model, so a cut message delivered as good, alone or with the
   VC's next message appended, fails; counts as at every end of test (the cut slots freed).
   Fails unless every VC had an open message cut in at least ``rounds / NUM_VCS`` rounds and
   every link reset found one. Store-and-forward; ``ct_link_reset_open`` runs it in
   cut-through.
``reset_entry``
   Link resets that land while an entry is in the buffer's router, with each VC's entitlement known:
   the reserves fill the usable pages (``NUM_PAGES - 2 x min(SLOTS_PER_ROW, NUM_VCS) - 2 x
   NUM_VCS``, gys_credit unit page), so the pool lends nothing and E is the reserve (61 pages: 240
   slots at SOCKET, 60 at TESTCHIP), the cap 1023. Per-VC bound above, checked every cycle. 120
   rounds: traffic at one entry per cycle with TREADY 70 to 100 %, then a link reset while an entry
   is in the input register. In a third of the rounds every egress is first stopped until the VCs
   hold their entitlements and then released with TREADY high (the fetchers read the banks while
   entries arrive, and the bank writer falls behind; at SOCKET up to three times in the round
   until a stall comes), and the link reset starts in the first cycle
   with ``o_slot_ready`` low and an entry in the input register (seen at the drive point), so the
   router holds an old entry; with a one-cycle reset it is dropped, with a longer one it may move on
   in the reset. In three rounds of four every egress is stopped from the reset on (no free hides an
   excess). The link reset lasts 1 to 3 cycles (three rounds of four) or 16 to 23, then 60 to 260
   cycles of traffic; drained at the end. Fails unless there were 60 link resets or more, half of
   them with an entry in the router and half short, and every VC reached its entitlement; at SOCKET
   also unless 5 resets started in a stall and old entries were both taken in a reset and dropped
   after one (at TESTCHIP, two VCs on four banks, the writer does not fall behind and no stall was
   found).
``block_reset``
   Thirty block resets at random moments under traffic; everything restarts and is checked from
   scratch.
``credit_req``
   Requests by threshold (random thresholds 4 to 43 slots, timer out of reach), by timer (timer
   60 to 259 cycles, thresholds out of reach), by both with reports of other control flits at
   5 to 24 per mille per cycle (at least one such report and one request), then the reset
   values.
``avail``
   The sender side with 60 % snapshot rate, 10 to 60 % of values behind R or outside the window,
   and link resets.
``reserve``
   One VC grows alone over a 300-cycle round trip, then all VCs send: each must come to hold at
   least its reserve (``(reserve_pages - 1) x SLOTS_PER_ROW`` slots) and deliver.
``in_rate``, ``out_rate``, ``vc_alone``, ``latency``
   The measured figures below.

Measured figures
----------------

Printed as ``MEASURED rx_path <name> <value> <unit> (target ...)`` and asserted:

* ``in_slots_per_cycle``, ``in_entries_per_cycle``, ``in_slot_ready_high``: entries offered in
  every cycle for 6,000 cycles, all VCs, TREADY high. Target: 15 slots per flit time, that is
  ``15 / (16 / SLOTS_PER_ROW x 1.28)`` slots per core cycle (2.93 at SOCKET, 0.73 at TESTCHIP),
  with ``o_slot_ready`` high in every offered cycle (Unit interfaces, gys_rx_buf: it stays high
  at the sustained rate of one entry per cycle).
* ``out_beats_per_cycle``: 80-byte messages on all VCs offered at one entry per cycle, TREADY
  high, 6,000 cycles. Target 1.06 beats per core cycle at SOCKET (Targets: 0.68 messages per
  lane cycle, two beats each, over 1.28); scaled to the lane count at TESTCHIP (0.664, five
  beats per message).
* ``out_backlog_beats_per_cycle``: every VC held without TREADY while the far end uses all its
  credit, then all released at once; beats over the first 8 cycles, while every VC still has
  messages stored, so the figure is the egress alone. Target: more than one beat per cycle in
  aggregate (Unit interfaces, gys_rx_buf), at least 1.06 at SOCKET.
* ``out_one_vc_beats_per_cycle``: one VC alone, 80-byte messages. Target one beat per cycle on
  its port, or the input rate where that is lower (within 1 %).
* ``vc_alone_*``: one VC, 64-byte messages at the line rate, reset credit values. The loop is the
  160-lane-cycle channel round trip, plus both ends' pipelines at the 60-core-cycle latency
  target (46.9 lane cycles each way), plus the wait for a data flit carrying this VC's CREDIT
  field (one in NUM_VCS flits, 32 lane cycles at either configuration): 285.75 lane cycles
  (366 core cycles, split between the grant and data halves of the bench's round trip). Credit
  needed for 0.68 messages per lane cycle: ``0.68 x 4 x 285.75`` = 777 slots, 12,436 bytes (the
  architecture's "about 12 KB"). Asserted at SOCKET: the credit the VC holds reaches that figure
  and the VC delivers at least 0.68 messages per lane cycle. At TESTCHIP the figures are printed
  without a target (the target is SOCKET's; the reset cap there is 64 slots).
* ``latency_entry_to_tvalid_page`` / ``_tail``: idle buffer, one message at a time on every VC,
  sizes ``SLOTS_PER_ROW``, 1, 5, 2 in turn, cycles from the edge that takes the EOM entry to
  TVALID, split by whether the message end completes a page or stays in the partial tail page
  (at TESTCHIP every slot completes a page). Target 8 core cycles (Architecture, latency budget:
  receive buffer and egress).
* ``credit_timer_req_min`` / ``_max``: cycles from the last report to a request by the
  timer (reported; the lower bound is asserted as above).

Results
-------

Measured with the commands above (Verilator 5.052, seed 1, ``+test=<name>``):

============================================  =================  =================
Figure                                        SOCKET             TESTCHIP
============================================  =================  =================
``in_slots_per_cycle`` (target)               3.75 (2.93)        1.00 (0.73)
``in_entries_per_cycle``                      1.000              1.000
``in_slot_ready_high``                        100 %              100 %
``out_beats_per_cycle`` (target)              1.50 (1.06)        1.00 (0.664)
``out_backlog_beats_per_cycle`` (target)      8.0 (1.06)         2.0 (above 1)
``out_one_vc_beats_per_cycle``                1.000              1.000
``vc_alone_msgs_per_lane_cycle`` (target)     0.853 (0.68)       0.053 (none)
``vc_alone_credit_held`` (needed 12,436 B)    16,384 B           1,072 B (none)
``latency_entry_to_tvalid_page`` / ``_tail``  5 / 5 (8)          5 / none (8)
============================================  =================  =================

Bench self-test: ``+bench_mutate=NAME`` corrupts one model so that the run must fail:
``data`` (one predicted bit), ``poison`` (one predicted poison), ``drop`` (one predicted
message missing, as for a design that delivers a message twice), ``credit`` (the far end sends
8 slots beyond its grants; caught where credit runs short: ``random_cfg``, ``backpressure``,
``vc_alone``; ``random`` at SOCKET never runs short of credit and does not catch it),
``window`` (the sender-side model accepts a value 1024 ahead, ``avail``), ``thresh``
(thresholds read doubled, ``credit_req``), ``held`` (one balance compare expects one slot more,
``link_reset``), ``carried`` (the framer returns the grants of the pulse's cycle instead of the
counts the flit carried, as a unit that records G at the pulse would behave: ``credit_req``,
``random_cfg``). Each was run at both configurations, seed 1, and fails in its check.

Cut-through
-----------

The tests named ``ct_*`` (``rx_test_ct``) run gys_rx_buf in cut-through (``i_cut_thru`` high from
the first block reset) by the Cut-through page, "Receive buffer in cut-through". Their lines are
in ``runs`` (seed 1 at each configuration, seeds 2 and 3 in the regression). Against the
store-and-forward behaviour, before the buffer's cut-through mode was built
(``i_cut_thru`` and ``i_slot_ctl`` ignored) every one of them fails at its first flit (runner,
seed 1): ``VC 0: 4 slots reported received, only 0 taken`` at SOCKET (3 slots in ``ct_rate``), 1
slot at TESTCHIP, that is ``o_rcvd_slots`` for tentative slots before their verdict; with the
received-slot checks (and the balance, which follows the reports) and the freed-slot check set
aside in a copy outside the repository, ``ct_random`` then fails on a
message delivered with none expected (the slots of a bad flit stored), ``ct_latency`` on a TLAST
beat before the verdict, ``ct_abort`` on a split message whose first beat never leaves before
its end is in; ``ct_rate`` (every verdict good) passes there with the figures of the
store-and-forward buffer, which checks the sender and the models.

Sender (``rx_sender`` with ``ct``): every flit is sent as gys_rx_check sends it in that mode: its
entries 0 to ``ROWS_PER_FLIT-2`` that hold a valid slot as tentative, then the verdict entry
(entry ``ROWS_PER_FLIT-1``, always, tentative, verdict and good set as decided), ``flit_tgl``
alternating per transmission. A verdict is good, bad (``bad_pm`` per mille) or lost
(``lost_pm``: no verdict entry), or given by a directed plan. After a bad or lost verdict up to
``gbn_max`` further flits go out, all bad (a sequence gap at the far end), then the bad flit and
every later flit again in order, as go-back-N resends them; so every message is eventually
committed. A transmission can end before its verdict entry and stop the sender (a flit left open
for a link reset), and the verdict entry can be held back behind the flit's other entries.
A link reset loses the flits not yet committed with the entries on the way.

Port-side record: the entries the buffer takes (valid and ready at an edge) make the open flit;
a good verdict commits it (its entries go to the reference model and count as taken for the
credit checks, in that cycle); a bad verdict, a tentative entry with the other ``flit_tgl``
(the lost verdict) or a link reset rolls it back, and each VC with slots in it records the
cycle. So the reference model predicts exactly the committed messages.

Checks added in cut-through, every cycle:

* Beats before TLAST may leave before their message is complete; the TLAST beat must complete a
  committed message of the model (the page: no TLAST before the end slot's commit), with every
  byte and the poison as in store-and-forward. Every committed message arrives exactly once, in
  order per VC.
* The abort beat (TLAST 1, TUSER 1, TKEEP zero; TDATA must be zero, and TKEEP zero with TUSER 0
  fails) drops the message so far. It must follow a transferred beat of its message, and a
  rollback of a flit holding slots of its VC recorded no earlier than ``NUM_PAGES_FLIT + 6``
  cycles before that message's first beat was presented (the input register and router, the
  rollback's ``NUM_PAGES_FLIT + 2`` cycles and 2 of margin; presented, not transferred: a
  presented beat is not withdrawn, so under backpressure it may transfer long after the
  rollback), not after the abort, and before the completion of the message at the head of the
  model's committed queue, if any (a committed message loses no slot). Each rollback allows one
  abort per VC.
* Slots freed never above the slots of the messages delivered (freed at the good TLAST beat)
  and of the open messages a link reset cut; ``o_rcvd_slots`` never ahead of the committed
  slots; the other credit checks unchanged (the grant and page-fit checks count tentative slots
  as granted and not received).
* A link reset records, for every VC whose committed open message the model drops, a rollback
  of that VC in the first cycle after the reset, so that the message's abort beat (if its egress
  had begun) passes the abort check above; the message is then never delivered again (the
  model does not hold it).

At the end of each test: ``o_evt_abort`` per VC equal to the abort beats, ``o_evt_msg_out``
equal to the messages delivered (an aborted message is not delivered), ``o_evt_len_err`` equal
to the committed length errors (events page: a received message; none for slots a rollback
removes), and the store-and-forward end-of-test checks (every committed slot received and
freed).

``ct_random``
   Twenty-four rounds of random traffic as in ``random`` with 0 to 15 % bad and 0 to 4 % lost
   verdicts per round, 0 to 3 flits after a bad one before the replay, TREADY 30 to 100 % with
   stalls. Fails unless bad and lost verdicts and abort beats occurred.
``ct_abort``
   Directed, twice per VC, one entry per cycle, TREADY high: messages of 5, 5 and 1 slots and the
   first four slots of a 5-slot message D in a committed flit, D's fifth slot in the next flit.
   (1) D's first beat out, then the next flit bad: exactly one abort beat, D redelivered whole
   after the replay. (2) D's first beat presented and held without TREADY through the bad flit
   and its replay: 0 or 1 abort beat (see the open points). (3) The same flit bad twice in a row:
   1 or 2 (the second only if D's first beat was sent again in between). (4) The flit with D's end
   and three more messages bad, the next flit bad by the sequence gap, both resent: 1 or 2 (the
   second flit's slots follow D's first part in the buffer). (5) D over three flits: its first
   four slots, then a flit of another VC's whole messages, then its end: the middle flit bad
   aborts nothing on D's VC (0, checked before the third flit is sent), the third flit bad aborts
   D (1), the other VC at most 1. Then ``ct_slot_ready_low_max``: the longest run of
   ``o_slot_ready`` low, at most ``NUM_PAGES_FLIT + 4`` cycles (the rollback's bound plus 2).
``ct_lost_verdict``
   Directed, twice per VC: D's end in a flit whose verdict entry is lost, its replay next: one
   abort (0 or 1 with D's first beat held without TREADY). Then sixteen rounds of random traffic
   with 5 to 20 % lost and 0 to 5 % bad verdicts. Fails unless every lost verdict was found by
   the next flit's ``flit_tgl`` (the port-side record) and 20 or more were sent.
``ct_link_reset``
   Thirty rounds: random traffic with verdicts, then a flit left open (its tentative entries
   taken, no verdict), a third of the VCs held without TREADY, a link reset of 16 to 35 cycles,
   more traffic and a drain. The open flit is rolled back (an abort where its message had
   begun); the flits the far end had not committed are lost with the reset, so a message begun
   in a committed flit is cut (dropped, or ended by an abort beat), as the model predicts.
   Fails unless all 30 resets found a flit open.
``ct_link_reset_open``
   ``link_reset_open`` in cut-through: the directed flits commit, and in every other round a
   further flit with an end of one or two slots on every VC loses its verdict entry, so the link
   reset finds it open (the rollback of the open messages' ends, then the cut). A cut message
   that had begun egress ends with an abort beat, checked as above. Fails also unless a link
   reset found a flit open and an abort beat came.
``ct_len_rollback``
   The length rule and rollbacks. Twice per VC: messages of 5, 5 and 1 slots and the first four
   slots of a 5-slot message D committed (as ``ct_abort``), then the flit with D's end and two
   3-slot messages sent with every EOM cleared (a damaged header: slot codes without EOM for
   eleven slots of the VC, five of them the length rule's) and a bad verdict, then its replay
   intact: no ``o_evt_len_err`` may have come (checked after each round). Then two messages of
   seven slots with one EOM per VC in good flits: two length errors per VC, as the model
   predicts (end-of-test count, exact).
``ct_latency``
   Idle buffer, one message at a time on every VC (5, 1, ``SLOTS_PER_ROW + 1`` and 2 slots), the
   verdict entry held 24 cycles behind the flit's other entries: ``ct_latency_verdict_to_tlast``,
   cycles from the cycle the good verdict entry is taken to the TLAST beat, at most 3 core
   cycles; and for messages of more than one beat the first beat must leave before the verdict
   (``ct_first_beat_before_verdict_min``).
``ct_rate``
   Every verdict good, as ``in_rate`` and ``out_rate``: ``ct_in_entries_per_cycle``,
   ``ct_in_slots_per_cycle``, ``ct_out_beats_per_cycle``, ``ct_out_one_vc_beats_per_cycle``, each
   at least the store-and-forward figure of the gys_rx_buf unit page (SOCKET 1.000 entry, 3.75
   slots, 1.50 beats, 1.00 beat per cycle; TESTCHIP 1.000, 1.00, 1.00, 1.00) less 5 %, or, where
   lower, the input's bound less 5 %: in cut-through the verdict entry is always sent, so one
   entry per cycle carries at most ``15 / (16 / SLOTS_PER_ROW)`` slots (3.75 at SOCKET, 0.9375 at
   TESTCHIP, where the slot figure and the egress of 5-slot messages are 0.9375 x the
   store-and-forward figure by the format).

Open points of the page that the tests leave open: whether a first beat presented but not yet
transferred at a rollback takes the abort beat after it or goes on as the redelivery's first
beat (both accepted); whether ``o_evt_msg_out`` counts an abort beat's TLAST (the tests expect
not); the 3-cycle verdict-to-TLAST figure is not on the Cut-through page (the page has only the
top-level latency target); ``o_slot_ready`` low is bounded only for the rollback.

Not checked
-----------

* Changes of the tuning values while traffic runs (the values are set under block reset, random
  in ``random_cfg``).
* Which slots of an overrunning VC are dropped (only that what it delivers was taken, in order,
  once), how its messages are cut, and ``o_held_slots`` of that VC.
* The pool's lending policy beyond its outcomes: the reserve each VC reaches, the one-VC rate,
  the fit in the buffer.
* Slot tags of a VC at or above NUM_VCS (gys_rx_check drops such flits before the buffer).
* Entries offered while the link reset is applied (the bench offers none, as the lane-to-core
  FIFO, in reset then, offers none at the top level); at TESTCHIP an entry held in the router
  through a link reset (no stall was found there).
* The exact cycle of ``o_rcvd_slots``, ``o_freed_slots`` and ``o_evt_msg_out`` beyond the bounds
  above (counts are exact at the end of each test).
* Cut-through: the free count after a rollback (not observable at the ports), a rollback racing
  a link reset with the verdict entry in the buffer's input register (the tests leave the input
  empty before a link reset), a lost verdict entry at the end of traffic (a lost verdict is
  always followed by the flit's replay), and changes of ``i_cut_thru`` (set once, under the first
  block reset).
