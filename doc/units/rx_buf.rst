gys_rx_buf: shared receive buffer, reassembly and egress
=========================================================

Ports and handshakes are those of the *Unit interfaces* page, section gys_rx_buf; the egress
rules are those of the *Protocol* page, section "Messages and framing"; slots, EOM, POISON and
the five-slot length rule are those of the *Flit format* page. Core clock domain. The block reset
clears everything; the link reset clears the counts of the grant check, and the buffer keeps and
delivers the whole messages it holds. It drops two cases of entries in its input register and
router (section "Choices where the specification is silent", Link reset), and after the link
reset it cuts each VC's open message, whose rest the link reset lost (section "Link-reset
cut").

Terms: ``SPR = ROW_W / 128`` slots per row (4 at SOCKET, 1 at TESTCHIP); a *page* is one row,
``NUM_PAGES = RXBUF_BYTES / ROW_BYTES`` pages (512 at SOCKET, 128 at TESTCHIP).

Files
-----

===========================  ==================================================================
Module                       Function
===========================  ==================================================================
``gys_rx_buf``               top: input register, ingress pipeline control, instances
``gys_rx_buf_route``         stage 1: VC, rank and count of each slot, grant check, page
                             commit, overrun
``gys_rx_buf_stage``         stage 2, one per VC: tail-page staging, framing, pending pages
``gys_rx_buf_bank``          page RAM banks, bank writer, per-bank read arbiters
``gys_rx_buf_free``          free list of pages, one queue per bank
``gys_rx_buf_plist``         per-VC page lists: head/tail registers, link RAM, head queues
``gys_rx_buf_rb``            cut-through: rollback sequencer and the open flit's page log
``gys_rx_buf_cut``           link-reset cut of the open messages: sequencer and page walk
``gys_rx_buf_egress``        one per VC: fetcher, slot queue, realigner, AXI4-Stream master
===========================  ==================================================================

Structures
----------

* **Page RAM**: four banks of ``gys_ram_sp`` (single port), ``NUM_PAGES / 4`` words each. Page
  *p* is in bank ``p mod 4`` at index ``p / 4``. A word is one page: SPR slot records of
  130 bits (128 data bits, the *last* bit that ends a message, the *poison* bit). SOCKET:
  4 x 128 words x 520 bits; TESTCHIP: 4 x 32 words x 130 bits.
* **Free list**: the free pages of each bank in a queue of that bank (``gys_fifo``, flops:
  4 x 128 x 7 = 3,584 bits at SOCKET, below the 4,096-bit RAM threshold), plus a per-bank
  counter of pages never used since reset, so reset needs no walk over the pages.
* **Per-VC tail staging**: one row of flops per VC (the partial tail page, 0 to SPR-1 slots)
  and its fill; a two-page pending queue per VC for full pages waiting for the bank writer.
* **Per-VC page lists**: head and tail page registers, a chain count, and a next-page link RAM
  (``gys_ram_1r1w``, NUM_PAGES x page-number bits: 512 x 9 at SOCKET). The chain feeds a
  four-entry head queue of page numbers per VC (flops) that the fetcher reads. A history of the
  ``NPM`` tails before the last appends (``NPM = floor((SPR + 3) / SPR)``, the most pages one
  open message of at most four slots fills: 1 at SOCKET, 4 at TESTCHIP; 9 and 28 flops per VC)
  and its cut-through checkpoint.
* **Cut point**, per VC in the stage: the slot count, fill, length and page count of the open
  message, registered every cycle (13 + 2 + 3 + 1 flops at SOCKET); the length errors waiting
  (two 3-bit counts).
* **Per-VC egress**: a slot queue of ``max(4 x SPR, 8)`` slot records (16 at SOCKET, 8 at
  TESTCHIP, flops: 2,080 bits per VC at SOCKET; store-and-forward uses ``4 x SPR`` of them, so
  4 at TESTCHIP), the beat register, a count of whole messages stored.
* **Cut-through state** (section "Cut-through"): per VC a checkpoint of the staging row, fill,
  open-message length and slot count (SPR x 130 + 18 flops: 538 per VC at SOCKET), the tail
  checkpoint of the page list, counts of tentative slots, pages and ends; the page log of
  ``NUM_PAGES_FLIT`` entries (VC, page, rank: 10 x 16 flops at SOCKET, 15 x 12 at TESTCHIP).

A VC holding *n* slots uses at most ``ceil(n / SPR)`` pages, which is within the required
``ceil(n / SPR) + 1``: the partial tail page lives in the staging flops and uses no page, and a
page is returned to the free list in the cycle it is read, its slots then being in the slot
queue.

Ingress pipeline
----------------

1. **Input register** (``in_*_r``): the entry from the lane-to-core FIFO. An entry offered
   while the link reset is applied is taken and dropped.
2. **Router** (stage 1, ``gys_rx_buf_route``, registered at its end): for each position its VC
   and its rank among the entry's slots of that VC; per VC the slot count and whether the tail
   page fills (``fill + count >= SPR``). An entry has at most SPR slots and the fill is below
   SPR, so a VC fills at most one page per entry. *Grant check*: per VC the remaining grant
   ``room`` is the grant less the slots of the VC stored since the link reset (modulo 2048).
   The slot of rank *k* passes when ``room - k`` is in 1..1023, so the first
   ``min(room, SPR)`` slots of the VC pass (none when ``room`` is above 1023); its later slots
   are dropped and ``o_evt_overrun[v]`` pulses (one pulse per entry and VC). The decision reads
   only a register, the count ``min(room, SPR)`` (0 above the window), compared with the rank
   in 3 bits. That count is worked out one cycle ahead: from the registers and the grant only,
   the router forms ``i_grant_cum - received - stored_last`` (``received`` lags by the last
   entry's stored count ``stored_last``, which it takes a cycle later) and the count for each
   possible stored count 0..SPR of the entry now deciding; the entry's decision then only
   selects one of them. So no wide add or subtract follows the decision, and the loop from one
   entry's decision to the next one's check is the classification, the page commit and a
   select (``make synth``, SOCKET, slow corner: +371.5 ps at worst from the slot tags,
   integration page). An entry's stored slots are counted against the grant of the next entry,
   and the room of an entry holds the grant of the cycle the entry was taken in (newer ones
   while it waits), so a sender may count on a grant from the cycle it is on
   ``i_grant_cum``. *Page commit*: each filling
   page of the admitted slots is committed against the count of uncommitted free pages, in VC
   order; a VC whose page fails has all its admitted slots of the entry dropped and counted as
   an overrun. The uncommitted count is a register updated one cycle late (commits and frees
   are registered counts, so the add is off the decision path); the check therefore keeps a
   margin of ``min(SPR, NUM_VCS)`` pages, the most one entry can commit. With grants that keep
   the buffer's capacity (see the gys_credit unit page) the commit check never fails; it keeps
   the free list and page lists consistent whatever the grants are. The router keeps a mirror
   of every VC's fill. ``o_rcvd_slots[v]``, the slots of the VC stored (admitted and
   committed), is a registered pulse of the edge where the router decides: one cycle after
   that edge the slots are counted in gys_credit's resident slots, whether stage 2 holds or
   not.
3. **Staging** (stage 2, ``gys_rx_buf_stage`` per VC): the slot of rank *k* goes to staging
   position ``(fill + k) mod SPR``. If the page fills, the full page (old staged slots below the
   old fill, new slots from the fill up) is pushed into the pending queue and the slots beyond
   it start the new tail page. Both rows come from one set of SPR-to-1 selects: a new slot at or
   above the old fill always belongs to the filling page, one below it to the next page, because
   at most SPR slots arrive. Message framing walks the VC's slots in position order with the
   open-message length: a slot ends its message on EOM or when it is the fifth slot; a fifth
   slot without EOM is marked poisoned and ``o_evt_len_err[v]`` pulses in the next cycle (a
   tentative one at its commit, section "Cut-through"; several length errors of one commit
   pulse in consecutive cycles). The count of message ends stored is a registered pulse of this
   stage.
4. **Bank writer** (``gys_rx_buf_bank``): one full page per cycle, see the bank schedule.
5. **Page list append**: the written page is appended to its VC's chain in the same edge.

Pipeline control: the pipeline holds (``o_slot_ready`` low) only in a cycle where a VC that
fills a page in stage 2 has a full pending queue, and from the end of a link reset until its
cut is done (section "Link-reset cut"). ``o_slot_ready`` is driven from the stage-2
registers and the pending-queue counts through a few gates, not from the writer's choice.

Why the sustained rate is one entry per cycle: at SPR slots per entry at most one page per
cycle fills on average, and the writer takes one page per cycle whenever a bank is free for it.
Over any interval the pages filled exceed the interval length by at most the sum of the fills
at its start (below ``NUM_VCS * (SPR-1)`` slots, so fewer than NUM_VCS pages), so the pending
pages stay below NUM_VCS in total; with two pages of queue per VC and the writer serving full
queues first, a stall needs two VCs that both fill a page in the same entry while both queues
are full. The smoke bench measured 1.000 entries per cycle with 2 stall cycles in 4,000
(SOCKET, 80-byte messages on all VCs, all positions valid), 0 in the other patterns.

Bank schedule
-------------

Each bank does one access per cycle (single port). Per cycle:

* **Reads first.** Each VC's fetcher asks for at most one page (its head page). Each bank grants
  one of the VCs that ask for one of its pages, round robin (``gys_rr_arb`` per bank). Up to four
  reads per cycle, one per bank.
* **Write to a bank nobody reads.** The writer picks a VC with a pending page (round robin, VCs
  whose pending queue is full first; a VC whose fetcher copies its pending page in this cycle is
  skipped, section "Egress") and a bank that has a free page and that no VC asks to read this
  cycle (round robin over banks, which also spreads the pages over the banks). The page comes
  from that bank's free list, so the write never collides with a read.
* **How a conflict queues.** If every bank with a free page is being read, the write waits. The
  cycle after a write waited, the writer takes a bank with a free page whatever the readers
  want, and the reads of that bank wait one cycle (their requests are held). So a write waits at
  most one cycle in a row (assertion ``a_wr_progress``), and a read waits at most one cycle per
  write that takes its bank; with four banks and at most one write per cycle, reads of three
  banks always proceed.
* **Frees.** A page read is freed into its bank's queue in the cycle of the read (at most one
  per bank per cycle, so the free list takes every free at once). The RAM output holds the read
  word until that bank's next read, so the fetcher takes it in the next cycle; the page cannot be
  reallocated and rewritten before that cycle.

Egress
------

Per VC (``gys_rx_buf_egress``):

* **Fetcher.** While the head queue holds a page, it asks for a page read when the slot queue has
  room for the page's slots, counting the read still in flight (at most one: a read granted in
  cycle *t* returns in *t+1*, so one read per cycle is possible). The head page is read less the
  ``foff`` slots already taken from staging. When the VC has no written page left (list empty,
  no read in flight) and a full page is pending, it copies the pending queue's head page, less
  the ``foff`` slots, straight from the stage's flops when the queue has room for it, and pops it
  (``o_pend_take``); the bank writer skips the VC in that cycle, so the page is never written.
  With the pending queue empty too, it copies the slots of the partial tail page from the
  staging flops that it has not taken yet; ``foff`` then records how many slots of that page it
  holds, and the page, once full, is read or copied with those slots skipped. The copies wait
  for the read in flight so that slots enter the queue in order.
* **Realigner.** A beat is formed at the queue head from up to SPR slots, ending at the first
  slot that ends a message; so every message starts at byte 0 of a beat. A beat is formed only
  while the count of whole messages stored is not zero (a message is eligible once its end slot
  is in staging or a page) and only with all its slots present. TDATA of slots beyond the
  message end is zero; TKEEP covers the kept 16-byte groups from byte 0; TLAST on the beat with
  the end slot; TUSER the end slot's poison, on the TLAST beat only.
* **Beat register**, loaded when empty or when the current beat transfers: one beat per cycle
  under TREADY, independent of every other VC. ``o_freed_slots[v]`` counts the slots of a beat
  one cycle after its transfer (the space is released when the slot leaves the unit).

Link-reset cut
--------------

A link reset loses the flits on their way (*Protocol* page, link initialization), so the slots
after each VC's last message end, the VC's *open message* (at most four slots: the fifth slot
always ends a message), never get their EOM: kept, they would be appended to the VC's next
message and delivered as one with it. ``gys_rx_buf_cut`` ends them, in both modes, once after
every link reset:

* *When.* A link reset sets the cut due. The entries taken before it still move on while it is
  applied (section "Choices", Link reset); from its first cycle after, the input and stage 1
  hold (``o_slot_ready`` low). The cut starts (cycle *S*) when stage 2 is empty and no rollback
  is due or runs and no flit is open: in cut-through the open flit is rolled back first (the
  router asks for it while the cut is due, as during the link reset). Cycle *S* has no entry,
  so the cut point registers of the stages are current at *S + 1*.
* *Cut point.* Per VC the slot count and fill at the last message end (``seq - len``, the fill
  being the slot count modulo SPR), the open message's length ``len`` and ``np``, the pushed
  pages that hold its slots (``ceil((len - fill) / SPR)`` when ``len > fill``, at most NPM), the
  youngest pushed pages of the VC. Those still pending are the pending queue's youngest entries;
  the others were written (then they are the youngest pages of the VC's list, unless egress has
  read them) or copied by egress.
* *S + 1, truncation* (writer, fetchers and page-list moves stopped from this cycle to the end).
  Each stage sets fill, count and length to the cut point and drops its pending open pages; the
  router sets its fill mirror; each page list drops ``d = min(np - pending ones, pages held)``
  youngest pages (chain first, its tail going back to the history entry ``d - 1``, then the head
  queue), the open pages that egress has not read or copied; each egress cuts its slot queue at
  the cut point as a rollback does (the read returning in this cycle included), sets its fetch
  offset to the slots of the restored tail page it holds, and reports the open message's
  ``len`` slots in ``o_freed_slots`` the next cycle (all of them: egress never frees slots of an
  incomplete message); the dropped pages (pending and listed) go to the router's free count.
* *Boundary page.* When the cut fill is not zero, the oldest open page also holds slots before
  the cut point (of whole messages); they go back into the staging row: from the pending queue
  at the truncation, or, when that page was written and is dropped from the list, by a read of
  it in the walk (the banks are idle), the row loaded the cycle after. When egress had read or
  copied it, egress holds those slots already and the fetch offset skips them.
* *Walk*, from *S + 2*: one dropped page per cycle, VC by VC (the lowest VC with pages left,
  youngest page first), returned to its bank's free list, and the read-back with a VC's last
  (oldest) page; one more cycle for the last read-back's load, or, with no page to walk, one
  cycle after the truncation (the router's free count is two registers behind the pages
  returned). At most ``NUM_VCS x NPM`` pages (8 in both configurations).
* *Cut-through.* A VC whose message being delivered has begun (a beat loaded, no whole message
  before it, so it is the open message) takes the abort beat after the beat in the register, as
  at a rollback, but its kept slots are cut too: the message is not sent again (the link reset
  lost its rest). A message that had not begun is dropped silently. The abort beat pulses
  ``o_evt_abort[v]`` (RXB_ABORT).
* *Counts.* The dropped messages are counted by no event but the abort beat's (none of the
  events page fits a silent drop). gys_credit sees the open message's slots leave its resident
  count the cycle after the truncation, when their pages are in the router's free count, and
  the pages are back in the free lists before stage 1 moves again; the first grant after a link
  reset comes 8 cycles after it and the cut's input hold keeps any slot sent on it out until the
  walk is done, so no grant counts space the cut has not returned.

``o_slot_ready`` is low from the first cycle after the link reset to the cut's last cycle: 3
cycles with no listed page to drop (stage 2 empty at once), at most ``NUM_VCS x NPM + 3`` (11 in
both configurations) plus the cycles stage 2 waits for its pending queue, or the rollback before
it. No loop or search over the pages: the history names the last pages appended.

Cut-through
-----------

Receive rules of the *Cut-through receive with late poison* page, section "Receive buffer in
cut-through"; the mode is ``i_cut_thru`` (stable while the link is up). In store-and-forward
every entry control is forced to zero at the input register and all of the state below stays
idle, so the unit behaves as described above.

*Terms.* The *open flit* is the flit whose tentative entries have passed and whose verdict entry
has not. Tentative slots are always the youngest of each VC, so every structure holds a VC's
tentative slots at its young end, and a rollback only cuts each one back to the VC's *commit
point*, the VC's slot count at the open flit's first entry (per VC the stages count the slots
staged, the egress the slots pushed into its slot queue, both modulo ``2^SEQ_W``,
``SEQ_W = log2(NUM_PAGES x SPR) + 2``).

**Tentative state.**

* Router: the open-flit flag and its ``flit_tgl``; per VC the tentative count (slots of the open
  flit admitted, at most ``SLOTS_PER_FLIT``) and a checkpoint of the fill. ``received`` counts
  the admitted slots, tentative ones included, so the grant check counts the open flit's slots
  against the room (a flit never exceeds the grants); ``o_rcvd_slots[v]`` reports nothing for a
  tentative entry and, at the good verdict entry's decision, the tentative count plus the
  verdict entry's own slots (one cycle, ``RX_CNT_W`` bits).
* Stage 2, per VC: the checkpoint (staging row, fill, open-message length, slot count), which
  follows the live state in every cycle in which no flit is open in stage 2, so that at the open
  flit's first entry it holds the state before it; a flag "tentative slots staged"; the count of
  tentative pages in the two-page pending queue (its youngest entries: the queue is a small flop
  queue of the stage, which can drop them).
* Page lists, per VC: a tail checkpoint, following the tail while the VC has no tentative page
  written, so it holds the last page written before the open flit's first tentative one. The
  head queues are flop queues of the module that can drop their youngest entries.
* Egress, per VC: the counts of committed and of tentative message ends, the slot count of the
  queue, the *kept* slots (slots of the message being delivered below the read pointer), a flag
  "a beat of the message being delivered is loaded" and the abort flag.

**The open flit's page log** (``gys_rx_buf_rb``): every page the bank writer writes from a
pending page marked tentative is logged with its VC and its rank among the VC's tentative pages,
and counted per VC. One flit fills at most ``NUM_PAGES_FLIT = ceil((SLOTS_PER_FLIT + NUM_VCS x
(SPR - 1)) / SPR)`` pages (10 at SOCKET, 15 at TESTCHIP), the log depth. A page the egress copies
from the pending queue is never written and never logged.

**Commit.** The good verdict entry passes the router (report to gys_credit, counts cleared) and,
when it leaves stage 2, commits everything: the stages' flags and tentative page counts clear,
the log clears, the egress counts its tentative ends as committed in that same cycle (a TLAST
beat waiting for them is loaded at that edge), and the checkpoints follow again from the next
cycle. The verdict entry's own slots are staged as committed.

**Rollback sequence.** The router asks for a rollback when its entry is a bad verdict entry, a
tentative entry of the other ``flit_tgl`` (the verdict was lost) or when a link reset is applied,
each with the flit open (a good verdict entry of the open flit in the router during a link reset
passes and commits instead). The entry holds in the router and ``o_slot_ready`` is low from that
cycle on. In the cycle stage 2 can empty (it holds at most the open flit's last entry) the
rollback starts (cycle *A*); then:

1. *A + 1*, truncation. The fetchers, the bank writer and the page-list moves are stopped from
   this cycle to the end, so the pages a VC holds in its list and head queue (``o_total``) are
   stable. At its edge every unit cuts back at once: the router restores the fills and gives
   the tentative count back to the remaining grant (not after a link reset in the flit, which
   cleared the counts); each stage restores its checkpoint and drops its tentative pending
   pages; each VC drops ``min(logged pages, pages held)`` youngest pages from its list (from the
   chain, whose tail goes back to the tail checkpoint, then from the head queue: a logged page
   the list no longer holds was read, and freed, by egress); each egress cuts its queue at the
   commit point (the read returning in this cycle included) and sets its fetch offset to the
   slots of the restored tail page that its queue holds. No read is granted and no copy made
   in this cycle, so the read returning is the only push, and its registered count is the
   one the truncation's arithmetic takes (not the room check's). The pages returned (pending
   ones and dropped ones) go to the router's free count in this cycle.
2. *A + 2* on, the log walk: one log entry per cycle, and the entries each VC dropped (rank at
   or above ``logged - dropped``) go back to their bank's free list (no read is made meanwhile,
   so each bank takes the free). The walk takes ``max(n, 1)`` cycles for ``n`` logged pages.
3. The cycle after the walk the router decides again: a bad verdict entry leaves with nothing
   admitted, a lost verdict's entry opens the next flit; a tentative entry in the router during
   a link reset is dropped. After a link reset the cut follows (section "Link-reset cut").

``o_slot_ready`` is low from *A* to the walk's last cycle, ``2 + max(n, 1)`` cycles: at most
``NUM_PAGES_FLIT + 2`` (12 at SOCKET, 17 at TESTCHIP), plus the cycles stage 2 waits for its
pending queue before *A* (none unless the writer is behind). No loop or search over the pages:
the walk reads the log only. The walk's minimum of one cycle lets the returned pages reach the
router's free count (registered, two cycles) before the next decision.

*Free count.* The rollback returns exactly the open flit's pages that egress has not freed, so
the free count after it is the free count at the flit's first entry plus the pages egress freed
since less those of them that the flit had taken (the page of the open flit that egress read
before the rollback is not returned twice); assertion ``a_rb_free_count``, which counts the
frees per VC in order, and ``a_rb_um`` on the router's count.

**Egress hold.** A beat without an end slot is formed as soon as its slots are in the slot queue,
tentative or not; the beat with the end slot only while a committed end waits (committed ends are
older than tentative ones, so the oldest end in the queue is then committed). The slots of the
message being delivered stay in the queue (kept) until its TLAST beat is loaded; the slot queue
(``max(4 x SPR, 8)``) holds them and at least one page beside them. Its slots are reported in
``o_freed_slots`` the cycle after the good TLAST beat transfers (at most five). Pages are still
freed when read.

**Length errors.** A fifth slot without EOM among tentative slots is counted per VC in the
stage; the commit moves the count to the committed length errors, which pulse
``o_evt_len_err[v]`` one per cycle, and a rollback forgets it, so no event is counted for slots
that a rollback removes (a damaged header gives slot codes without EOM).

**Abort and redelivery.** At the truncation, a VC whose message being delivered has a beat
loaded, whose end is not committed and which has tentative slots staged (so the rollback removes
slots of that message) rewinds its read pointer to the message's first kept slot and sets the
abort flag. A beat in the beat register is not withdrawn: when it transfers (or at once if the
register is empty), the abort beat is loaded: TLAST 1, TUSER 1, TKEEP and TDATA zero; it frees
nothing, is not a message out, and pulses ``o_evt_abort[v]`` the cycle after its transfer. The
message then leaves again from its first slot: its committed part is in the queue, the rest comes
with the replay. A message whose first beat is presented but has not transferred at the rollback
takes the abort beat after that beat too. A VC with nothing removed, or whose message had not
begun, sees no abort.


Page lists
----------

Per VC a chain of written pages in write order: head register, tail register, count, and the
link RAM entry ``link[p]`` = the page after *p*. An append writes ``link[tail]`` (unless the
chain is empty, then the page becomes the head). Moving the head to the head queue: a chain of
one page moves without a link read, on any number of VCs in a cycle; a longer chain needs the
head's link, one link read per cycle over all VCs (round robin). The link read data is the new
head in the next cycle and may move at once, so one VC alone moves a page per cycle and the
fetcher, which only reads the head queue, never waits for a link read. The read and write of
the link RAM never address the same page in one cycle (a read addresses the head of a chain of
two or more pages, a write the tail).

Timing note: the link RAM's read data reaches its read address through the head select and the
VC select (two levels of multiplexing); all other paths start and end at flops or at RAM ports
with at most a few levels of selects and small adders (slot counts, 3-bit fills, the 12-bit
uncommitted-page update, the 11-bit remaining-grant update, which follows the commit decision).

Latency
-------

From the edge that accepts an entry to TVALID (idle buffer, measured): 5 cycles for a message
whose end stays in the partial tail page (staging copy), 9 cycles at SOCKET and 8 at TESTCHIP
for one read from a page. A page read granted in cycle *t* is in the slot queue at *t+2* and on
the port at *t+3*.

Cut-through: a TLAST beat whose slots are in the slot queue and whose end waits for the good
verdict entry is loaded at the edge where that entry leaves stage 2: TVALID 2 cycles after the
edge that accepts the verdict entry, the transfer (TREADY high) 3 cycles after the cycle in which
it is accepted (rx_path ``ct_latency``, both configurations: 3 core cycles).

Rates (smoke bench, SOCKET unless noted)
----------------------------------------

==================================================  ============
Pattern                                             Measured
==================================================  ============
input, all patterns                                 1.000 entry per cycle (0.999 min)
egress, 80-byte messages on all VCs, TREADY 1       1.59 beats per cycle
egress, random lengths, TREADY 70 %                 1.43 beats per cycle
egress, one VC, 64-byte messages, TREADY 1          0.998 beats per cycle
egress, VC 0 blocked, the others TREADY 1           1.56 beats per cycle
egress, VC 0 released with a full backlog           2.5 beats per cycle
TESTCHIP, one slot per entry                        1.000 entry, 0.998 beat per cycle
==================================================  ============

The smoke-bench figures above are of the buffer without the grant check. The rx_path bench
(gys_rx_buf with gys_credit, reference model and scoreboard) measures at SOCKET: input 1.000
entry and 3.75 slots per cycle with ``o_slot_ready`` high in 100 % of the offered cycles; egress
1.50 beats per cycle on all VCs, 8.0 beats per cycle at the release of a 384-message backlog,
1.00 beat per cycle for one VC; 5 cycles from the accepting edge to TVALID for a message ending
in the tail page and for one read from a page. At TESTCHIP: 1.000 entry per cycle in, 1.00 beat
per cycle out, 5 cycles. In the ``overrun`` test at TESTCHIP the rule-breaking VC sent 455 slots
on 29 granted: 29 stored, 426 overrun events; the other VC was never dropped.

Cut-through figures (rx_path bench, the ``ct_*`` runs of ``RUN_SET=regress dv/bin/run_tests
rx_path``, seeds 1 to 3; SOCKET / TESTCHIP):

==================================================  ==================  ==================
Figure                                              SOCKET              TESTCHIP
==================================================  ==================  ==================
verdict entry accepted to TLAST transfer            3 core cycles       3 core cycles
first beat out before the verdict (24 cycles lag)   18 cycles at least  19 cycles at least
input, every verdict good                           1.000 entry, 3.750  1.000 entry, 0.938
                                                    slots per cycle     slot per cycle
``o_slot_ready`` high, offered cycles               100 %               100 %
egress, 80-byte messages on all VCs                 1.500 beats/cycle   0.938 beats/cycle
egress, one VC                                      1.000 beat/cycle    0.923 beat/cycle
``o_slot_ready`` low in a row (``ct_abort``)        3 cycles            12 cycles
longest rollback, start cycle included (bound)      5 cycles (12)       17 cycles (17)
most pages in the page log at a rollback            3                   15
rollbacks in the runs                               11,763              2,959
==================================================  ==================  ==================

At TESTCHIP the input carries at most 15 slots in 16 entries in cut-through (the verdict entry of
each flit), which bounds the egress there. The last three rows come from a count in
``gys_rx_buf_rb`` that is not in the source: the runs do not report them; ``a_rb_len`` checks
the bound in every run. No run at SOCKET filled more than 3 pages in one flit, so the 12-cycle bound
was not approached there.

Choices where the specification is silent
-----------------------------------------

* **Overrun.** A VC with no space is a VC whose slot is beyond its grant (the rule of the
  *Unit interfaces* page), or, should the grants ever exceed the buffer, whose filling page
  finds no free page. Slots beyond the grant are dropped from the first such slot of the entry
  on (the earlier slots of the entry are stored); a failed page commit drops all the VC's
  slots of the entry. Either way ``o_evt_overrun[v]`` pulses once per entry and nothing stored
  for any VC is changed. Since the check is per VC, a rule breaker takes at most its own
  grants, and those are part of what gys_credit shares out: no other VC's slot is dropped, and
  no per-VC page guarantee is needed. Dropped slots are not counted in ``o_rcvd_slots`` nor in
  ``received``. A dropped message end merges the rest of its message with the next one; the
  length rule bounds the result at five slots.
* **Link reset.** ``received`` and the room clear with it. The entry in the router in the first
  cycle of the link reset is decided against the room of the grants before it. An entry that
  the pipeline holds in the router in a cycle of the link reset is marked old: when it moves on
  during the link reset it passes without the grant check and is not counted in ``received``,
  since its slots were granted before the reset. An old entry still in the router in the first
  cycle after the link reset (the pipeline held through all of it) is dropped there: no page is
  committed, no fill moves, nothing is reported, no event. The hazard it closes: gys_credit
  counts a slot from its report on, clears the outstanding credit at the link reset and sizes a
  round's grant from a sample taken three cycles before the grant; a slot of before the reset
  reported after the sample raises the committed slots beyond that sample, so the grant could
  exceed the VC's entitlement by those slots. With the report at the router's decision and the
  old entry dropped, the last slots of before the reset are reported at the latest in the first
  cycle after the link reset, which gys_credit's first round after the reset (it grants
  nothing) counts before its first grant; stage 2, which may still hold an entry decided before
  the reset, has reported it already. An entry offered while the link reset is applied is taken
  and dropped (it would meet a zero grant). The top level's link reset lasts 16 lane cycles or
  more and a stall at most a few cycles, so the drop is rare there; the rx_path test
  ``reset_entry`` reaches it with link resets of one to three cycles at SOCKET.
* **Free list.** Kept as one queue per bank (together one free list of all pages) so that the
  writer can choose a bank without readers and every bank can return the page it read in the
  same cycle.
* **Freed-slot timing.** ``o_freed_slots`` counts slots when their beat transfers; pages are
  returned earlier (when read), so the buffer always has at least the space gys_credit counts.
* **Cut-through, a bad verdict with no flit open** (the flit's only entry is its verdict entry):
  the entry's slots are dropped in the router without a rollback sequence (nothing is
  tentative).
* **Cut-through, link reset.** A tentative entry in the router while the link reset is applied
  is dropped (its flit can no longer get a verdict); a good verdict entry of the open flit there
  passes and commits (it was taken before the reset); with the flit open otherwise, the rollback
  runs while the reset is applied, or after it, before the cut. The cut then ends the committed
  part of each VC's open message (section "Link-reset cut"). If a link reset cleared
  ``received`` since the open flit's first entry, the truncation gives nothing back to it.
* **Cut-through, a first beat presented but not transferred at its message's rollback** is not
  withdrawn and takes the abort beat after its transfer (the page leaves open whether it may go
  on as the redelivery's first beat instead; this unit does not do that).
* **Cut-through events.** ``o_evt_msg_out`` counts good TLAST beats only (not abort beats);
  ``o_evt_len_err`` counts a fifth slot without EOM once it is committed (events page: a
  received message), none for slots a rollback removes.
* **Link-reset cut, the boundary page.** A written boundary page is dropped and read back into
  the staging row rather than kept with its open slots marked: a page holding slots no message
  may deliver would need a record until egress reaches it, one per cut and VC, however many
  link resets come while a VC's egress waits for TREADY.
* **Cut-through, fetches during a rollback.** Every fetcher, the bank writer and the page-list
  moves stop for the rollback (at most ``NUM_PAGES_FLIT + 1`` cycles); beats already in the slot
  queues keep leaving, but for the truncation cycle.
* **Slot tags of VC at or above NUM_VCS** are not expected (gys_rx_check drops such flits); such
  a slot matches no VC and is ignored (assertion ``a_vc_range``).

Assertions
----------

* ``gys_rx_buf``: input entry held until taken (but in a link reset, which clears the
  lane-to-core FIFO); a stall only with a page waiting; one pending page popped per cycle; no
  rollback state in store-and-forward; after a rollback the free count equals the free count at
  the open flit's first entry plus the pages egress freed since that the flit had not taken
  (``a_rb_free_count``, from a shadow count of pages per VC), and the router's count of
  uncommitted pages agrees with it (``a_rb_um``), as after a cut (``a_cut_um``); never a cut and
  a rollback at once.
* ``gys_rx_buf_cut``: a walk only with pages left; per VC the open pages within NPM; the cut,
  its start cycle included, at most ``NUM_VCS x NPM + 3`` cycles.
* ``gys_rx_buf_route``: slot VC in range; uncommitted pages never above the reset value; at most
  ``min(SPR, NUM_VCS)`` pages fill per entry; an old entry stays until it advances or is
  dropped, and is stored only while the link reset is applied; per VC the
  room within 0..1023, the current grant less ``received`` within 0..1023 outside the link
  reset (no slot stored beyond the grant), and the slots stored in an entry within the room;
  cut-through: only good verdict entries pass, a rollback is asked for only with the flit open,
  no entry passes while one is due, the tentative count within one flit's slots, no tentative
  state in store-and-forward.
* ``gys_rx_buf_stage``: no push into a full pending queue; router fill equals the staging fill;
  page completion matches the slot count; open message below five slots; pending pop only when
  valid; level in range; tentative pending pages within the level and only with tentative slots
  staged; no entry or pop at a truncation, a cut or a read-back load; the fill equals the slot
  count modulo SPR; a cut only after a cycle without an entry and with no tentative slot; open
  pages within NPM; the waiting length errors within their count.
* ``gys_rx_buf_bank``: one write per cycle; pop only of a valid pending page; read grants only to
  requests; never a read and a write of one bank in a cycle; the writer waits at most one cycle
  in a row while a page is free; no write or read while a rollback or cut runs; a page-walk free
  never with a read of its bank; a read-back only while frozen.
* ``gys_rx_buf_free``: allocation only from a bank with a free page; no free into a full queue;
  free pages never above the bank size; a shadow map of pages in use: no double allocation, no
  double free (which also covers the page walk's frees).
* ``gys_rx_buf_plist``: moves only into a head queue with room; pops only when valid; one link
  read per cycle; chain never longer than the buffer; a head not held in its register is coming
  back from the link RAM; head-queue level in range; no append, move or pop at a truncation or
  cut, and no VC truncated by more pages than it holds (at a cut, nor by more than NPM).
* ``gys_rx_buf_rb``: the log never holds more than ``NUM_PAGES_FLIT`` pages; a rollback starts
  only when none runs; no page written while one runs; the rollback, its start cycle included,
  lasts at most ``NUM_PAGES_FLIT + 2`` cycles (``a_rb_len``); the walk frees exactly the pages
  the truncation dropped.
* ``gys_rx_buf_egress``: AXI payload held until the transfer; slot queue (kept slots included)
  never over- or under-flows; read grant only on a request and the request held until granted
  (but for a rollback); staging copy never with a read; message end only with a stored
  (committed) message; full TKEEP on beats before the last; TUSER only with TLAST; cut-through:
  no TLAST beat but the abort beat transfers while its end slot is at or above the commit point
  of an open flit holding tentative slots of the VC (``a_ct_tlast_committed``); the abort beat
  only after a beat of its message has transferred (``a_ct_abort_sent``) and in its fixed form;
  nothing freed but at a good TLAST transfer (``a_ct_freed_tlast``: the slots of an incomplete
  message are never released, but by a cut); a truncation removes popped slots only of a begun
  message and never sets the fetch offset beyond the restored fill; a cut removes at most the
  open message's slots and comes with no rollback, and a begun message it finds is the open one;
  no fetch during a rollback or cut, and a truncation or cut only with the fetch stopped
  (``a_trunc_frozen``); the queue never ahead of the slots staged.

Reset
-----

Block reset, synchronous, active low. Every control register is reset: the input valid and slot
tags, ``received`` and the room of the grant check (both also cleared by the link reset), the
old-entry flag, the received-slot report, the stage-2 registers, fills, open-message lengths, counts
and events, the pending queues, free-list counters and queues, page-list counts and head flags, the
fetcher's offset and read-return state, the slot-queue pointers and occupancy, the stored-message
count, TVALID, TKEEP, TLAST, TUSER and the beat length; in cut-through also the input entry control,
the open-flit flags, the tentative counts, the fill, length and slot-count checkpoints, the
tentative pending and page counts, the log count, the rollback state, the egress slot count, kept
slots, tentative ends, begun and abort flags and the abort-beat flag; in both modes the cut's due
flag, state, work mask, page counts and read-back flags, the cut point registers and the
length-error counts. ``o_m_tvalid`` is also masked by ``i_rst_n`` itself, so it is low in every
cycle the reset is asserted, including those before the first reset edge. Left without reset
(datapath, read only where a reset counter marks it valid): slot data and the framing bits stored
beside it (staging rows, pending pages, slot queues, RAM banks), page numbers in the head and tail
registers, head queues, the tail checkpoints and histories, the page log, the cut's page latch and
the link RAM, the staging-row checkpoints, the input data register and TDATA. All assertions are
disabled while ``i_rst_n`` is low and read no datapath state that a reset counter does not qualify,
so none fires from the random state before the first reset.
