gys_credit: per-VC credits, sender and receiver side
====================================================

Ports and handshakes are those of the *Unit interfaces* page, section gys_credit; the rules are
those of the *Protocol* page, sections "Credits" and "Link initialization, link reset,
retrain". Core clock domain. ``i_rst_n`` (block reset) clears everything; ``i_link_rst_n`` (link
reset) clears the cumulative counts R, C, G, the outstanding credit and the credit-flit
request, and keeps the resident slots and the pages they hold.

Terms: ``SPR = ROW_W / 128``; ``NUM_PAGES = RXBUF_BYTES / ROW_BYTES`` (512 at SOCKET, 128 at
TESTCHIP); ``MAX_CMT = min(SPR, NUM_VCS)`` (4 at SOCKET, 1 at TESTCHIP), the most pages one
entry commits in gys_rx_buf; ``GUARD = USABLE / (2 * NUM_VCS)`` (30 pages in both
configurations), the least reserve of every VC; ``MARGIN = 2 * MAX_CMT + 2 * NUM_VCS``
(24 pages at SOCKET, 6 at TESTCHIP), the pages never granted; ``USABLE = NUM_PAGES - MARGIN``
(488 and 122 pages).

Files
-----

=====================  ========================================================================
Module                 Function
=====================  ========================================================================
``gys_credit``         top: the three parts below
``gys_credit_tx``      sender side: R, C, ``o_avail``
``gys_credit_rx``      receiver side: resident, outstanding, G, entitlement, shared pool
``gys_credit_req``     standalone credit-flit request: threshold and timer
=====================  ========================================================================

``gys_credit_sent_hold`` (lane clock domain, link reset) sits outside ``gys_credit``, in front
of the crossing that brings the framer's control-flit reports to ``gys_credit_req`` (section
"Standalone credit flit").

Sender side
-----------

Per VC, R (11 bits) takes ``i_fe_credit[v]`` when ``i_fe_credit_valid`` is high and the value
is a forward move from R (``gys_pkg::credit_fwd``, 1 to 1023 ahead). The available credit
``A = (R - C) mod 2048``, C being the slots consumed since the link reset, is itself a register
(``avail_r``, driving ``o_avail`` directly); C is not kept. Its next state is A plus the forward
move (the new R less the old, zero when the value is not taken) less ``i_consume_slots[v]`` on
``i_consume[v]``, so a consumption or a far-end value of cycle *t* is in ``o_avail[v]`` from
cycle *t+1*, as with separate R and C. Both registers clear at block or link reset.

Timing: the available credit leaves a flop, so ``gys_tx_qos`` compares a register into its own
registered credit flags and no subtract, arbitration and add lie between two flops. The far-end
value is early (a register of the credit crossing) and the consumption late (the hand-over
follows the packer's ready): A plus the forward move, and its upper eight bits less one, are
formed first; the consumption (at most five slots) is subtracted from the low three bits and
the borrow selects the upper bits. The mapping (abc, which does not see the ports' input delays)
still puts the consumption through the carry chain, about 440 ps at WC. TESTCHIP, the flow's
synthesis step (``syn/pnr.mk``, ``GYS_UNIT=gys_credit``) timed against ``syn/pnr_unit.sdc``
before placement (OpenROAD, WC, fanout buffered, no wires): 4,032 cells, worst setup slack
+33.3 ps from ``i_consume`` into the available-credit register (the consumption's budget 72.5 %
at this unit's input; -16.7 ps at 75 %), +103.6 ps from ``i_fe_credit``, +140.6 ps at
``o_avail`` (85 %, a registered driver); TNS 0. The earlier form, ``o_avail = R - C`` through
an 11-bit subtract, missed by 113.6 ps before placement and by 219.5 ps after route.

Receiver side: allocation rule
------------------------------

Per VC the unit keeps:

* ``res`` resident slots: ``+ i_rcvd_slots - i_freed_slots`` every cycle; kept across a link
  reset, so slots still in the buffer keep their space.
* ``out`` outstanding credit, granted and not yet received; cleared at link reset.
* ``G`` the cumulative grant (``o_grant_cum``, modulo 2048); cleared at link reset.
* ``E = reserve + lent`` the page entitlement: the VC's reserve (``reserve_pages``) and the
  pages lent to it from the shared pool. The pool is ``USABLE - sum(reserve)``. A reserve below
  GUARD counts as GUARD (every VC starts with a share whatever the tuning values). If the reserves
  together exceed USABLE, each reserve is clamped to ``USABLE / NUM_VCS``.

With ``c = res + out`` (committed slots), the rule is:

* ``c <= (E - 1) * SPR``, that is ``ceil(c / SPR) + 1 <= E``: page rounding and one partial tail
  page per VC are counted;
* ``out <= cap`` (``cap_slots``, clamped to 1023), so ``G - received`` stays within the cap and
  within the sender's forward window.

Grants run in a four-cycle round, all VCs in step:

0. *sample*: ``c``, ``(E - 1) * SPR`` and ``cap - out`` are registered from the state;
1. *room*: ``room = (E - 1) * SPR - c`` and ``cap - out`` are latched;
2. *size*: the grant ``d = max(0, min(room, cap - out))`` and two flags are latched: *limited*
   (the entitlement, not the cap, limits the VC) and *spare* (after the grant at least
   ``2 * SPR`` slots of room are left);
3. *apply*: ``G += d``, ``out += d``; pool loans and returns.

Each step is one add or compare of at most 14 bits. Between the sample and the apply, receipts
move slots from ``out`` to ``res`` (c unchanged) and frees lower ``c``; E changes only at the
apply. So the room only grows after the sample, and a grant sized from the sample keeps the rule.

The one receipt that raises ``c`` is one that finds no outstanding credit: after a link reset,
which clears ``out``, gys_rx_buf still reports the slots it took before the reset, up to the
first cycle after it (gys_rx_buf unit page, Link reset). The round holds at the sample phase
while the link reset is applied, and the first round after it applies nothing (no grant, loan or
return): every report up to that round's apply phase is in ``res`` at the second round's sample,
whose grant is the first. The first grant after a link reset therefore comes 8 cycles after it
ends (an apply phase 4 cycles later than without the rule).

The pool lends to VCs that deliver to the fabric ("consuming"): freed slots of a *limited* VC
earn growth credit; at the apply it borrows one page per SPR slots of growth credit, at most four
pages per round. When the pool holds at least ``4 * NUM_VCS`` pages every candidate borrows; else
one candidate per round (round robin) borrows what is left. A VC whose entitlement is below one
longest message plus a page (``ceil(5 / SPR) + 1`` pages) borrows one page per round without
growth credit, so a VC with a zero reserve still starts. A VC that the cap limits returns one
page per round while it has two pages of room to spare. Under pressure (the pool short and a VC
waiting to borrow) a VC holding more than its equal share of the pool grants nothing and returns
a page per round as its slots drain, so a VC that grew alone gives way when others start. Since
freed slots drive the growth, a VC whose fabric port stalls stops growing: its outstanding
credit is used up and its resident slots stay within its entitlement.

Why the buffer never overflows when the sender keeps the rule
-------------------------------------------------------------

1. *Entitlements fit.* ``sum(reserve) <= USABLE`` (clamp), and a loan never exceeds the pool's
   free pages (the pool count is refreshed every cycle and loans happen only at the apply, once
   per round), so ``sum(E) <= USABLE`` at all times (assertion ``a_pool``).
2. *Each VC stays within its entitlement.* Grants keep ``c <= (E - 1) * SPR`` (above); a return
   happens only with at least ``2 * SPR`` slots of room left after the round's grant, so it
   keeps the rule. A sender keeping the rule sends only granted slots, so every slot in the
   buffer or on its way is in ``c``.
3. *Pages used.* gys_rx_buf holds a VC's slots in at most ``ceil(n / SPR)`` pages for *n* slots
   (the tail page is in flops, pages are freed when read), and counts as *used* only the full
   pages it holds, at most ``floor(c / SPR) <= E - 1``. A page freed in the last cycle, which the
   buffer's lagging counts do not show yet, adds at most one page per VC.
4. *The commit check passes.* gys_rx_buf commits the *k*-th filling page of an entry (k from 0)
   when ``k`` is below its lagging count of free pages less ``MAX_CMT``. With ``sum(E) <= USABLE``
   that count is at least ``MARGIN - MAX_CMT - NUM_VCS`` plus the pages the entry commits, so
   every commit passes.
5. *The grant check passes.* gys_rx_buf stores a slot of VC *v* only while the slots of *v*
   stored since the link reset stay within ``G[v]`` (``i_grant_cum``). A sender keeping the rule
   never goes past ``G[v]``, so none of its slots is dropped; a sender breaking it loses only
   its own slots beyond ``G[v]``, and the space of every other VC stays as granted.

The rx_path bench (rx_buf and credit together, a sender that keeps the rule, egress stopped
until hundreds of messages are stored, then released) sees no overrun, with every assertion
enabled.

Standalone credit flit
----------------------

``gys_credit_req`` keeps per VC the G carried by the last control flit sent: every non-null
control flit (CK_CREDIT, CK_ACK, CK_NACK, CK_INIT, CK_RESYNC) carries the cumulative count of
every VC, and the framer reports each one with ``i_credit_flit_sent`` and the counts it carried
on ``i_credit_sent_cum``. Unreturned credit is G minus that value. The carried counts are older
than G by the snapshot crossing to the lane domain, the wait for a flit boundary and the
report's way back (some 10 to 40 core cycles); taking G of the report's cycle instead would mark
the grants of that window as returned, and at quiescence the sender would stay short of them
for good. ``o_credit_flit_req`` rises when a VC's unreturned credit reaches its
``thresh_slots`` (zero counts as one) or when the timer reaches ``credit_timer`` with any credit
unreturned; the timer counts core cycles while credit is unreturned and restarts at every
report. Every report drops the request, whichever kind of control flit it came from, since that
flit returned the credit counted up to its send time; a request whose cause the reported counts
do not cover (grants made after the flit's snapshot) rises again two cycles later. The compare
of the cycle of a report is masked because it still sees the old value. The request is a level
and ``o_evt_credit_flit_req`` pulses once per rise. All clear at link reset.

The reports cross from the lane to the core domain through one ``gys_bus_sync``, busy for its
request/acknowledge round trip (3 core plus 2 lane cycles, and up to one of each for sampling),
while standalone ACK flits may go out at consecutive flit boundaries (four lane cycles apart at
x8). ``gys_credit_sent_hold``, on the lane side of that crossing, coalesces them: a report that
finds the crossing busy waits until it frees, and a newer report meanwhile takes its place. The
framer's register of the counts (``o_credit_sent_cum`` of gys_replay) holds the latest report's
counts, so the waiting report always crosses with the newest counts sent. Nothing is lost by the
coalescing: the counts are cumulative, so the newer report covers everything the older one
carried, and the request of a pending credit flit is answered by whichever report crosses next.
A report waits at most one busy time of the crossing.

Latency
-------

``o_avail``: one cycle. A freed slot is granted again 4 to 8 cycles later (the round); the first
grant after a link reset comes at the apply phase of the second round, 8 cycles after it. The
credit-flit request rises two cycles after the grant that crosses the threshold.

Measured (smoke benches, SOCKET, reset values of ``credit_cfg_default``)
--------------------------------------------------------------------------

============================================================  ==============================
Pattern                                                       Measured
============================================================  ==============================
one VC, 64-byte messages, 205-cycle round trip, link 3 slots   0.96 messages per lane cycle
per core cycle                                                (link-bound), 1014 slots held
all VCs, 80-byte messages                                     0.396 slots per cycle each,
                                                              equal shares, 252 slots each
VC 0 alone first, then all VCs                                VC 0 gives back to an equal
                                                              share within the phase
pair bench, egress frozen                                     no overrun
============================================================  ==============================

At TESTCHIP the reset values give a cap of 64 slots per VC (half the 128-slot buffer); over a
205-cycle round trip one VC then carries about 0.31 slots per core cycle.

The smoke-bench figures above are of the unit without the reserve floor and with a smaller margin.
The rx_path bench (gys_rx_buf with gys_credit), at SOCKET with the reset values: one VC over a
285.75-lane-cycle credit loop held 16,384 bytes of credit (12,436 needed) and carried 0.853
messages per lane cycle; the standalone credit-flit request rose 100 to 344 cycles after credit
became unreturned (credit timer 89 in that test); a 384-message backlog built with every egress
stopped was held with no overrun.

Choices where the specification is silent
-----------------------------------------

* "Consuming" is read as delivering to the fabric (freed slots), so that a VC whose fabric port
  stalls does not take the pool.
* ``o_held_slots[v]`` is ``res + out`` (the buffer space the VC holds), saturated at 2047, one
  cycle old.
* ``thresh_slots = 0`` asks for a credit flit as soon as any credit is unreturned;
  ``credit_timer = 0`` expires at once.
* Tuning values are taken as steady. A smaller reserve or cap takes effect within two rounds and
  never revokes credit already granted; the conservation assertions assume steady values.
* Slots reported received during a link reset and in the first round after it (accepted by the
  buffer before it) are added to ``res``; ``out`` saturates at zero. The formal harness
  (dv/formal/credit_rx) takes such reports in the link reset and in the four cycles after it;
  gys_rx_buf makes them up to the first cycle after it.
* A far end that sends beyond its credit is legal stimulus (a credit overrun): its slots are
  added to ``res`` as received, ``out`` saturates at zero, and gys_rx_buf drops what its page
  guard cannot hold (``o_evt_overrun``). Slots received beyond ``out``, 15 cycles or more after a
  link reset, are recorded per VC until the next block reset; the fit assertions below assume a
  sender keeping the rule and are off once that happened.

Assertions
----------

* ``gys_credit_tx``: a consumption never exceeds ``o_avail``; consumption of 1 to 5 slots;
  ``o_avail`` never above 1023 (the largest cap).
* ``gys_credit_rx``: conservation (G equals outstanding plus received since the link reset, less
  the receipts that found no outstanding credit); freed never above resident; outstanding never
  above the cap; no grant in the first round after a block or link reset; while every sender kept
  the rule, resident and outstanding of all VCs fit USABLE pages with page rounding and one partial
  page per VC counted, and resident slots fit the buffer; lent pages sum to the pool count and fit
  the pages not reserved; borrow grant consistent.
* ``gys_credit_req``: event only with the request; the request drops after a report and holds
  otherwise.
* ``gys_credit_sent_hold``: a waiting report is offered until the crossing takes it; the
  crossing takes a report only when one is offered.
* ``gys_credit``: grants zero after a link reset; request never unknown.
