gys_tx_qos: ingress queues and QoS arbiter
==========================================

One instance per link, core clock, reset by the block reset (``i_rst_n``). The link reset
(``i_link_rst_n``) clears only the registered credit flags, since the credit unit's available
credit is zero in the cycle after it; queued messages survive a link reset. Ports and handshake
rules are those of the *Unit interfaces* page, section gys_tx_qos; the framing rules are those
of the *Protocol* page, section "Messages and framing", and the credit rule that of its section
"Credits". This page gives the microarchitecture.

Parameters: ``NUM_VCS`` (power of two, 1 to 8), ``ROW_W`` (128, 256 or 512), both checked at
elaboration. Terms: ``BEAT_SLOTS = ROW_W / 128`` (4 at SOCKET, 1 at TESTCHIP), ``QDEPTH = 5``
whole messages per VC.

Files
-----

==========================  ===================================================================
Module                      Function
==========================  ===================================================================
``gys_tx_qos``              top: per-VC instances, time-slot table, arbiter, grant stage,
                            output stage, credit consumption, message events
``gys_tx_qos_ingress``      one VC's AXI4-Stream slave: framing check, assembly of a message
                            into one entry, queue of ``QDEPTH`` whole messages with read,
                            commit and rewind, poison injection
``gys_tx_qos_vc``           one VC's arbitration state: descriptor copy of the queue, slots in
                            flight, token bucket, registered request
``gys_tx_qos_pick``         two-grant arbiter: priority, token sub-class, age-matrix
                            round-robin
==========================  ===================================================================

Interface summary
-----------------

=================================  =====================  ======================================
Port group                         Width (SOCKET)         Handshake
=================================  =====================  ======================================
``i_s_t*``, ``o_s_tready`` per VC  512-bit TDATA, 64-bit  AXI4-Stream slave; one beat per cycle
                                   TKEEP, TLAST, TUSER    per VC; TREADY low only when the VC's
                                                          queue is full
``i_cfg`` (``qos_cfg_t``)          prio, tb_rate,         static while traffic runs
                                   tb_depth, ts_table,
                                   ts_period, ts_en
``i_credit_avail`` per VC          11 bits                level, a register of gys_credit;
                                                          counts consumption reported up
                                                          to the previous cycle
``o_credit_consume[_slots]``       1 + 3 bits per VC      pulse in the hand-over cycle
``o_msg_*``, ``i_msg_ready``       two ports: VC, 3-bit   both valid ports taken together; port
                                   slot count, poison,    1 only with port 0, different VCs;
                                   640-bit data           held until taken
``i_frame_err_clr``,               1 bit per VC           clear pulse / sticky level
``o_frame_err_sticky``
``i_inj_poison``,                  1 bit per VC           request pulse / done pulse
``o_evt_inj_poison``
``o_evt_*``                        per VC                 one-cycle pulses (see Events)
=================================  =====================  ======================================

Pipeline
--------

For a message whose TLAST beat is taken in cycle *t*, with the path idle and credit present:

=======  ====================================================================================
Cycle    Work and registers
=======  ====================================================================================
t        ``gys_tx_qos_ingress``: framing check of the beat (combinational, from TKEEP and the
         beat index); the entry (five slots, zero above the message, slot count, TUSER of the
         TLAST beat) is written into the VC's queue; ``o_push`` tells
         ``gys_tx_qos_vc``, which writes the slot count into its descriptor copy.
t+1      ``gys_tx_qos_vc``: the message is counted as queued; the request (queued, time
         slot, tokens) and the credit flag for the next cycle are computed and registered.
t+2      ``gys_tx_qos_pick`` grants up to two VCs (combinational from the registered
         requests); the VCs update pointer, slots in flight and bucket; the grant stage
         registers VC, one-hot select and slot count of each grant.
t+3      the granted queue heads are read through an AND-OR multiplexer on the registered
         one-hot selects (the queue's read pointer moves on); the output stage registers them.
t+4      the output stage is offered on ``o_msg_*``; the hand-over is the cycle of
         ``i_msg_ready``, ``o_credit_consume`` reports the slots in that cycle and the queue
         commits the message (its entry is free for a push the next cycle).
=======  ====================================================================================

Latency from the TLAST beat taken to ``o_msg_valid``: **4 core cycles** (measured 4 in both
configurations). The grant stage moves on when the output stage is free or handed over in the
cycle; the arbiter grants only when the grant stage moves on, so a held packer stops the
grants without losing one. Throughput: two messages of different VCs per cycle at the message
ports, and per VC one message per cycle (the request for a VC's next message is computed
ahead, see Credit accounting).

Ingress and framing check
-------------------------

Each beat is checked as it is taken: every beat but the last must have TKEEP all ones, the last
a nonzero run of whole 16-byte groups from byte 0, and the running slot count (beat index times
``BEAT_SLOTS`` plus kept groups) may not pass five. A message that breaks a rule on any beat is
marked bad; its later beats are taken as usual and nothing of it is written. At its TLAST
beat ``o_evt_frame_err`` pulses once and the sticky flag sets (both registered, one cycle after
that beat); a clear in the same cycle as a set loses to the set.
The slots of earlier beats are held in a datapath register (four slots, written with the beat
enable); the TLAST beat completes the entry in the cycle it is taken, so a one-beat message
costs no cycle. The queue holds whole good messages only: the arbiter never sees a partial
message. ``o_s_tready`` is the queue's write ready, low only when ``QDEPTH`` messages are
queued and not yet handed over; a hand-over frees the entry for the next cycle. The queue has
three pointers (write, read, commit, each wrapping by compare): a read moves the read pointer
when the output stage loads a message, a commit moves the commit pointer at the hand-over, and
a rewind (see Credit fall) sets the read pointer back to the commit pointer, so every message
read and not handed over is at the head again, in order. An entry is held from its push to its
hand-over, five cycles on an idle path, so ``QDEPTH = 5`` keeps one message per cycle flowing
from one VC.

Poison injection: ``i_inj_poison[v]`` arms a one-shot; the next good message pushed into the
queue (its TLAST beat, from the cycle after the pulse) is pushed with poison set, and
``o_evt_inj_poison[v]`` pulses one cycle later. A pulse while armed, or in the push cycle,
merges with the armed injection; a bad message is dropped without taking it.

QoS scheme
----------

Eligibility
~~~~~~~~~~~

A VC is eligible when it requests (a complete message queued and not yet granted, and the
current time slot allows it) and its credit flag is set (``i_credit_avail`` at least the slots
in flight plus the message's slots). Both are registers of ``gys_tx_qos_vc``, and the pick
ranks only eligible VCs: a VC without credit, or not allowed, is never in the ranking and so
never blocks another VC.

Classes and round-robin
~~~~~~~~~~~~~~~~~~~~~~~

The class of a requesting VC is {``prio[v]``, tokens for the whole message}. A higher class
wins; within a class the least recently granted VC wins. Recency is an age matrix (one bit per
VC pair, ``older_r[i][j]`` for i < j, reset to lower VC numbers first): a granted VC becomes
younger than every VC not granted, and of two granted in one cycle the port 1 VC is the younger.
That is round-robin for any set of requesters. Work-conserving: tokens only order the VCs, so a
VC over its reservation still sends when nothing of a higher class requests.

Two grants per cycle
~~~~~~~~~~~~~~~~~~~~

Port 0 goes to the VC that no other requester outranks; port 1 to the VC that exactly one
requester (the port 0 VC) outranks, subject to the pairing rule: the second grant may go to a
lower class than the first only when the first VC's message is shorter than a beat
(``BEAT_SLOTS`` slots; that VC alone cannot fill the row rate) or the path is not congested.
Congested means the packer held the output stage within the last 15 cycles (a counter reloaded
on each held cycle). Under congestion the bandwidth the packer gives therefore goes by priority
and reservation; without it both ports are used whenever two VCs request.

Token buckets
~~~~~~~~~~~~~

Per VC a 20-bit bucket counts 1/256 slot. Each cycle it gains ``tb_rate`` up to
``256 * tb_depth``; at a grant it pays 256 per slot of the granted message and floors at zero
(a grant beyond the tokens empties it). The request's token bit is min(B + ``tb_rate``, D) at
least the message's cost. The next value max(min(B + rate, D) - cost, 0) is computed as three
sums side by side (B + rate - cost, D - cost, D - B - rate) with their sign bits selecting, so
the path is one carry chain and two multiplexers; the late grant only selects at the end. The
buckets reset empty. A bucket shallower than a message's slots never gives that message tokens.

Time-slot table
~~~~~~~~~~~~~~~

With ``ts_en`` set, a 6-bit index walks the 64 entries of ``ts_table``, each lasting
``ts_period`` cycles (0 and 1 both mean one cycle). The request registered in cycle *c* serves
the pick of cycle *c+1*, so it is computed with the mask of the slot of cycle *c+1*: the table
entry at the index register or the one after it (both read from the register in parallel),
selected by the period compare. The grants therefore follow the table from the cycle a slot
starts, with no lag; a granted message is handed over two cycles after its grant (more while
the packer holds the output stage). With ``ts_en`` clear the index and count hold at zero and
every VC is allowed. The block reset starts at entry 0 in the first cycle after the reset.

Credit accounting of grants in flight
-------------------------------------

``i_credit_avail`` is a register of the credit unit (``gys_credit_tx``) and counts only
consumption already reported, so each VC keeps the slots granted and not yet handed over
(``o_inflight``, at most two messages of five slots: one in the grant stage, one in the output
stage). The credit flag says ``i_credit_avail >= in flight + head``. The request and the flag
for cycle *c+1* are computed in cycle *c* twice, as if the VC is not granted in *c* (head
message, in-flight count as it is) and as if it is (the next message, in flight plus the
granted message, the bucket after paying), and the grant of *c* selects. So a VC can be granted
in consecutive cycles and the flag is exact although the pick works from registered state:

* back-to-back grants of one VC: the flag for *c+1* already counts the message granted in *c*;
* two grants per cycle: they go to different VCs, each VC's flag counts only its own grants;
* a new head message: a message pushed in *c* is counted from *c+1* and requested from *c+2*,
  its descriptor read from the register written in *c*;
* a hand-over in *c*: the reported slots leave the in-flight count in *c+1*, the same cycle
  that ``i_credit_avail`` starts to show them (the credit unit registers the consumption), so
  the sum never counts a message twice or not at all and the flag is unchanged by it;
* a far-end update in *c*: seen in ``i_credit_avail`` from *c+1*, in the flag from *c+2*
  (credit only rises, so the flag is late by one cycle but never wrong);
* a link reset in *c*: the credit unit's credit is zero in *c+1*, and the link reset clears
  every credit flag for *c+1*, so no VC is granted on credit that is gone.

No path runs from the credit unit's register through a compare into the pick: the compares end
in the credit flags and the output stage's flags (below), and the pick, the grant stage and the
hand-over start from registers.

Credit fall
-----------

``i_credit_avail`` falls only by the consumption of messages handed over, or to zero at a link
reset. The output stage is offered only while the credit covers each of its messages (they are
their VCs' oldest grants, so nothing else of those VCs is unreported). That check is a
registered flag per message port, computed in the cycle before: when the stage holds (no
hand-over, hence no consumption) the flag stays; when it loads the grant stage, the flag of the
grant-stage message of VC *v* compares ``i_credit_avail[v]`` with its slots plus those of a
message of *v* handed over from the output stage in that cycle (that consumption shows in
``i_credit_avail`` one cycle later); a link reset clears the flags; ``i_msg_ready`` only
selects between the cases. A far-end rise of that cycle is left out, so the flag is never high
without credit (assertion), and it is low with a message only after a link reset (assertion),
since a message is granted only with credit for itself and its VC's older messages in flight.
When the flag of a held message is low, the next cycle is a flush: no hand-over and no grant;
both stages empty; every queue rewinds (its messages read and not handed over are at the head
again, in order); every VC's descriptor state returns its grant pointer to its oldest message
not handed over, its in-flight count to zero and makes no request that cycle. From the cycle
after, a VC requests its head message again only with credit for it. A VC left with no credit
at all (a reserve of zero and no share of the pool) holds nothing but its own queue, so the
other VCs keep both message ports; the credit count is exact since a returned message is
reported only at its hand-over. The flush is taken from a registered flag, so it adds nothing
to the ``i_msg_ready`` paths.

Tokens are paid at the grant and refunded at a flush, so a message pays its bucket once however
often it is granted and returned. Each VC keeps what each of its grants in flight paid
(at most two, the grant and the output stage, handed over oldest first): a grant pays
min(min(B + ``tb_rate``, D), cost), the bucket before paying or the whole cost, selected by the
sign bits the bucket update already computes (no adder after the late grant). In the flush
cycle the bucket becomes min(B + ``tb_rate`` + refund, D), the refund being the sum of what the
returned messages paid; all operands are registers, so the path is the refund add and one
three-operand sum, apart from the grant paths. With a constant rate this is exactly the bucket
had the returned grants not been made (the gains capped at the depth in between).

Events
------

All registered, one pulse per event in the core clock:

* ``o_evt_msg[v]`` with ``o_evt_msg_slots[v]``: one cycle after each hand-over of VC *v*, with
  the message's slot count (zero when no event); a message returned by a flush counts once.
* ``o_evt_inj_poison[v]``: one cycle after the push of the message the injection poisoned.
* ``o_evt_credit_stall[v]``: each cycle (one cycle late) VC *v* has a queued message not yet
  granted whose slots, with the slots in flight, exceed ``i_credit_avail``.
* ``o_evt_token_empty[v]``: each cycle (one cycle late) VC *v* has a queued message and its
  bucket holds zero tokens.
* ``o_evt_frame_err[v]``: one cycle after the TLAST beat of each bad message.

Assertions
----------

* ``gys_tx_qos_ingress``: TREADY low only with the
  queue full; queued and head messages of 1 to 5 slots; no read from an empty queue, no commit
  of a message not read, a rewind never with a read or commit; queue levels in range; beat
  index in range; an error event only at a
  TLAST beat and never with a push.
* The source's hold rule (an AXI4-Stream beat holds until taken) is checked at the block's
  pins, ``gys_c2c_port_chk`` in gys_c2c, disabled while either the block's reset input or the
  core domain's synchronized reset is low: the source may drop TVALID in the cycle the reset
  input asserts, two to three core cycles before this unit's reset arrives. The transmit-path
  bench instantiates the same check on its reset input (test ``rst_tvalid``).
* ``gys_tx_qos_vc``: a grant only of a queued message and only with a registered request and
  credit flag; descriptor counts within ``QDEPTH``; a flush never with a grant or hand-over;
  hand-over report never above the slots in flight; at most ten slots in flight; at most two
  messages in flight and a refund never above their cost; the credit flag never set without
  credit for the head message and the slots in flight, neither when computed nor in the cycle
  it is used; granted length legal; bucket never above its depth.
* ``gys_tx_qos_pick``: grants one-hot per port and disjoint; port 1 only with port 0; grants
  only to requesters and only to VCs with the credit flag; work conservation (an eligible VC
  with the grant stage free gives a grant); two eligible VCs with pairing open give two grants;
  port 0 of the highest eligible class, never of a lower class than port 1.
* ``gys_tx_qos``: no hand-over without credit for all slots; in-flight count equals the slots held
  in the two stages; consumption of legal length, only in a hand-over cycle and exactly for the VCs
  handed over; message events with legal slot counts; a grant never beyond the credit of its cycle;
  the output stage's credit flags never high without credit for the message and low with a message
  only after a link reset; port order and different VCs in both stages; the output stage holds until
  handed over; a granted message is its queue's head with the granted slot count; one-hot selects
  match the VC numbers; grants only when the grant stage moves on; a flush only after a cycle whose
  output stage the credit did not cover.

Measured
--------

By the transmit-path bench (testbench ``tb_tx_path``, built as the project runner builds a unit
bench and run as ``Vtb_tx_path +verilator+rand+reset+2 +verilator+seed+1 +seed=1``, CONFIG 0
and 1). Figures at SOCKET; TESTCHIP in brackets.

=============================================================  ===============================
Figure                                                         Measured
=============================================================  ===============================
TLAST beat taken to hand-over, idle path                       4 cycles [4]
first beat taken to first row, flush_timeout 0, with           7 to 8 cycles [7 to 11, by
gys_flit_pack                                                  message length]
all VCs or two VCs, 32 to 80 bytes, rows always taken          3.75 slots/cycle [0.9375]: the
                                                               row output's 15 of 16 positions
one VC, 64-byte messages                                       1.0 message per packer-ready
                                                               cycle, 3.75 slots/cycle
one VC, 80-byte messages, fed by its port                      2.50 slots/cycle [0.935]
one VC, 80-byte messages, from a full queue (9 cycles)         3.89 slots/cycle [0.95]
half the VCs without credit, the others backlogged             3.75 slots/cycle to the others
one VC's credit gone at a link reset with its messages in      3.75 slots/cycle [0.94] to the
both stages, the others backlogged                             others (``zero_credit``)
one VC on its tokens alone (a third of its round-robin         0.1090 slots/cycle [0.1094] for
share), a link reset while its message waits in the output     a reservation of 0.1094
stage (60 [45] returns over 12,000 [36,000] cycles)            (``token_return``; with no
                                                               refund 0.0890 [0.1083])
=============================================================  ===============================

The time-slot check of ``ts_exact`` finds the grant cycle of each hand-over from the ports
(the output stage moves when it is empty or handed over; a message was granted between the two
moves before its hand-over) and requires the table to allow the VC there; with slots of one to
four cycles about 70 % of the hand-overs have a one-cycle window, an exact check.

One VC with 80-byte messages at SOCKET: a message is two beats of the 512-bit port and the port
takes one beat per core cycle, so one VC delivers at most 2.5 slots (half a message) per core
cycle, which is 0.64 messages per lane cycle. The target of at least 2.93 slots per core cycle
for one VC of 80-byte messages (the full lane rate, 0.75 messages per lane cycle) would need
1.17 beats per core cycle on one port, and the requirement's 0.68 messages per lane cycle for
one VC would need 1.06 (2.66 slots per core cycle). Both are therefore **not met for 80-byte
messages from one VC, and cannot be met at this port width**. The bound is the fabric port
(512-bit TDATA and the core clock, fixed by the requirements and the architecture), not this
unit: from a full queue the unit and the packer take 3.89 slots per cycle for that VC over the
nine cycles the queue and stages hold (sustained, the row output bounds every source at 3.75).
With 64-byte messages (one beat each) one VC reaches 3.75 slots per cycle and the target is
met; with two or more VCs it is met for every size from 32 to 80 bytes.

Choices where the specification is silent
-----------------------------------------

* ``QDEPTH`` is 5 whole messages per VC, enough for one message per cycle from one VC (an
  entry is held five cycles from push to hand-over).
* The pairing rule and its congestion state (see Two grants per cycle) are this unit's; the
  interface page fixes only the ranking.
* The token bucket resets empty; ``tb_depth`` 0 disables the reservation (the VC is always
  over it).
* ``ts_period`` 0 acts as 1. A change of the tuning values in the middle of traffic takes effect
  at once; the bucket keeps its value, capped at the new depth from the next gain.
* The credit-stall event counts the oldest message not yet granted, with the slots in flight,
  so a VC whose queue head is granted and whose next message lacks credit also stalls.

Timing
------

TESTCHIP, the flow's synthesis step (``syn/pnr.mk`` with ``GYS_UNIT=gys_tx_qos``) timed against
``syn/pnr_unit.sdc`` before placement (OpenROAD, WC, fanout buffered by ``repair_design``, ideal
clocks, no wires), as on the integration page, section Layout, with ``i_msg_ready`` at the 50 % of
a port between two units: 46,273 cells, worst setup slack +19.2 ps, TNS 0. The worst path is
``i_msg_ready`` (the packer's ready) through the hand-over AND, the per-VC select and the buffers
of the hand-over's fanout to ``o_credit_consume`` (27.5 % output budget; +69.2 ps at 25 %), 22.5 %
of the period in this unit. ``syn/pnr_unit.sdc`` gives ``i_msg_ready`` the 15 % of a registered
driver (``io_reg_in``: gys_flit_pack's ``ready_r``), which leaves this unit 57.5 % of the period on
that path; the unit has not been synthesized against that budget. The credit loop itself has wide
margins: from ``i_credit_avail`` (a register of gys_credit, 15 % budget) the latest endpoint, a
credit flag of ``gys_tx_qos_vc``, meets by 1,272.3 ps; from ``i_link_rst_n`` by 1,318.1 ps. The
compares end in registered flags, so the available credit does not run through the arbitration and
the consumption within one cycle.

Known limitations
-----------------

* ``i_msg_ready`` comes from a register of gys_flit_pack (its stage 1 empty; no path from the
  packer's inputs) and gates the hand-over, the grant enable and, through the
  grants, the next-request and bucket logic here: one register-to-register path through both
  units, with the output-stage enable fanning out to about 1,300 flops at SOCKET. At TESTCHIP
  this unit meets its budgets before placement (Timing); at SOCKET ``make synth`` meets the core
  clock with it (README, Results).
