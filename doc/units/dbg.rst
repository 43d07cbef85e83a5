gys_dbg: counters, histogram, trace and drain master
====================================================

One instance per block, core clock, reset by the block reset only (a link reset or retrain
leaves the counters, the trace and a drain alone). Ports are those of the unit interfaces page,
section gys_dbg; the registers are the DBG block of the register map; the event codes and
trace groups are the specification's event table. This page gives the microarchitecture and
the trace entry format.

Structure
---------

=====================  ====================================================================
Module                 Function
=====================  ====================================================================
``gys_dbg``            lane-to-core crossing, E0 event registers, trace RAM
                       (``gys_ram_sp``, ``TRACE_DEPTH`` x 128), interrupt causes
``gys_dbg_regs``       DBG block decode, RW/W1C/WO registers, command pulses, response
                       pipeline; a write with no byte enabled acts on nothing and answers
                       no error on a mapped word
``gys_dbg_cnt``        counter select pipeline, split-carry counters, snapshot, overflow,
                       counter-threshold compare
``gys_dbg_hist``       16-bin histogram and statistics of the ACK round-trip samples
``gys_dbg_trace``      timestamp, capture mask, trigger, capture FIFO, serializer, ring
                       accounting (pre- and post-trigger)
``gys_dbg_drain``      AXI4 write master: burst sequencer, W data FIFO, B checks, stop,
                       resume, abort
``gys_dbg_pkg``        flat event vector, trace groups, configuration and status structs,
                       trace entry struct
=====================  ====================================================================

Event crossing
--------------

Every lane cycle that has a lane event or an ACK round-trip sample writes one word into a
16-deep ``gys_async_fifo``: the whole ``evt_lane_t``, the ``trace_ctx_lane_t`` of that cycle and
the sample. The core side pops one word per core cycle whenever one is there. The core clock is
the faster one (500 MHz against 390.625 MHz), so the FIFO drains faster than it fills and the
write side never sees it full (assertion ``a_lane_no_loss``): no lane event is lost or merged
with another, several events of one lane cycle arrive together, and so do their context and the
sample. This is one crossing for all about 140 lane events (the FEC symbol counts included)
instead of one small gray-coded count per event; its width is ``$bits(lane_word_t)``, so a new
field of ``evt_lane_t`` crosses with no change here: 229 bits at SOCKET (``evt_lane_t`` 170
bits, of which 36 are the nine 4-bit FEC symbol counts and 8 the histogram bins), 16 words,
3,664 flops, within the 4,096 bits of a flop array; it keeps the events of a lane cycle
together for the snapshot and the trace.

E0 registers the core events, the core context and the popped lane word in the same core cycle.
The flat event vector (512 bits, one per code; codes that never fire are constant zero) is built
from E0 by wiring only, and feeds the counters, the trace and, for the samples, the histogram.

Counters
--------

=========  ================================================================================
Stage      Registers (per counter)
=========  ================================================================================
S0         E0: the event vector (shared)
S1         the 16 codes of the selected chunk (``code[8:4]``): a 32:1 mux of 16 bits;
           beside it the count of a weighted code (SLOTS_IN of the VC ``code[2:0]``, an 8:1
           mux of 3 bits, or FEC_SYM of the physical lane ``code[3:0]``, a 16:1 mux of 4 bits,
           then a 2:1 select), whether the code is weighted, ``code[3:0]``
S2         the increment (0..8, 4 bits: ``CNT_INC_W``): the code's bit from S1
           (``code[3:0]``) or the weighted count, gated by the counter's enable, the global
           enable and FREEZE
S3         low half += increment (24 bits), carry out registered
S4         high half += carry (24 bits)
=========  ================================================================================

No adder is wider than 24 bits, no mux wider than 32:1 per stage. The weighted counts: SLOTS_IN
adds 1 to 5 per message, FEC_SYM 0 to 8 per lane (a corrected flit's symbols on that physical
lane, all 8 on one lane at most): the increment is 4 bits wide, the low-half adder takes it
unchanged (24 bits plus a 4-bit operand), and the weighted count's muxes (8:1 and 16:1, then
2:1) are shallower than the 32:1 chunk mux beside them in S1, so the stage timing is that of
the chunk mux. The FEC_SYM codes fill one chunk (0x1C0 to 0x1CF, lanes above 8
zero), checked at elaboration. The value of a counter at
any cycle is ``{hi + carry, lo}``. Latency from a core event at the unit's input to the
low half: 4 cycles; to the full value: 5. A lane event adds the crossing (about 4 lane cycles
plus 3 core cycles).

Snapshot consistency: every counter has the same pipeline depth from E0, so in any cycle all
counters hold the events of the same E0 cycles. The snapshot latches ``lo``, ``hi`` and the
pending carry of every counter in one cycle; the CNT_VAL read adds the carry after its mux.
The set read is therefore the counts of all events up to one E0 cycle, core and lane alike
(the lane events of one lane cycle enter E0 together). A clear zeroes all halves and carries in
one cycle. A change of CNT_SEL or of the enables takes effect within 2 cycles; events in those
cycles may be counted under either setting.

Overflow: a carry out of the high half sets ``CNT_OVF[c]`` (set wins over a W1C in the same
cycle) and pulses the counter-overflow cause. The threshold trigger registers the selected
counter's ``{hi, lo}`` (one cycle), compares the halves (one cycle) and combines (one cycle);
``{hi, lo}`` without the pending carry is never above the true value, so the hit may come a
cycle late, never early.

Histogram
---------

H1 registers the sample, ``rtt - base`` and the 15 compares ``rtt < thresh[i]``; H2 the bin:
uniform mode ``(rtt - base) >> log2w`` clamped to 0..15 (a sample below base is bin 0),
threshold mode the first ``i`` with ``rtt < thresh[i]``, else 15; H3 updates the bin and the
count (32-bit saturating), min, max, last and the 48-bit sum (24-bit halves, registered carry).
One sample per core cycle at most: no back-pressure, none lost. HIST_CLEAR restores the reset
values (min 0xFFFF).

Trace
-----

Capture
~~~~~~~

T1 registers the event vector ANDed with the capture mask (the codes of the enabled trace
groups), the code-trigger compare ``|(events & ((code ^ TRIG.code) & TRIG.mask) == 0)``, the
timestamp and the contexts. A vector with a captured event, or with the trigger marker, goes
into the capture FIFO of ``CAP_DEPTH`` vectors, an eighth of the trace ring and at most 9
(9 at SOCKET, 8 at TESTCHIP; checked at elaboration to stay within the 4,096 bits of a flop
array). Bit 0 of the vector (code EVT_NONE, never an event) is the
trigger marker. A FIFO entry keeps only the codes that can fire in the configuration and belong
to a trace group, and the marker (a constant selection of the vector's bits, wiring only); the
SLOTS_IN bits are not stored either, since a SLOTS_IN event is a nonzero slot count: the counts
enter the FIFO zeroed where their code is not captured, and the bit is their OR at the FIFO's
output (a 3-input OR per VC before the serializer's register). That is 221 of the 512 bits at
SOCKET and 95 at TESTCHIP, with the slot counts, both contexts and the timestamp: an entry is
418 bits at SOCKET (3,762 flops for a FIFO of 9; ten entries, the depth before the per-VC abort
group of the cut-through mode joined, would need 4,180, above the flop-array limit) and 292 at
TESTCHIP (2,336 flops). The FEC groups (FEC_HIST, FEC_SYM) are in no trace group: counted, able to
trigger on a code match, never captured; an entry's 3-bit count could not hold a FEC_SYM count
of 8 (checked at elaboration). A vector meeting a full FIFO is dropped: its events are
added to TRACE_DROPPED (per-chunk popcount, sum, add: 3 cycles later). A trigger cause while
armed (software, code match, counter threshold) sets the marker of the next vector that enters
the FIFO; while the FIFO is full the cause waits.

Burst guarantee: the events of one cycle can be many (every enabled trace group may fire in the
same cycle: the per-VC transmit groups alone give up to 48 events a cycle at SOCKET, and a lane
word can carry the per-lane groups of all nine lanes), while the serializer writes one entry per
cycle. Any ``CAP_DEPTH + 1`` consecutive cycles with captured events (10 at SOCKET, 9 at
TESTCHIP), however many events each, are captured without a drop, starting from an empty FIFO
and serializer: the serializer holds the first vector and the FIFO the others. The entries then
leave at one per cycle; the next burst is safe once as many cycles have passed as the first had
events. Beyond that, a cycle that meets a full FIFO loses its whole vector, and its events are
counted in TRACE_DROPPED; one event per cycle on average never drops. A burst the FIFO absorbs
also fits the ring at the largest useful density (``CAP_DEPTH`` is at most an eighth of it).

The serializer holds the head vector and writes one entry per cycle, lowest code first (so the
marker leads its cycle's events). The find is two-level (first nonzero chunk of 16, first bit in
it); the marker, bit 0, is emitted exactly when that bit is set, which the ring accounting takes
from the register rather than from the find. "More than one left" comes from the register
directly (two nonzero chunks, or a chunk with two bits), so the next vector loads in the cycle
the last entry of this one leaves: one entry per cycle with no gap between vectors. The RAM is
written one cycle later.

States and ring
~~~~~~~~~~~~~~~

``pre_eff = min(TRACE_PRE, DEPTH-1)`` and ``post_eff = min(TRACE_POST, DEPTH-1-pre_eff)`` are
taken at the arm, so the held entries never overlap in the ring.

=============  ==============================================================================
State          Behaviour
=============  ==============================================================================
idle           nothing captured; the FIFO is flushed. Reset state; STOP returns here.
armed          ARM (ignored while a drain is busy or stopped) clears held, wrapped and
               TRACE_DROPPED. Every entry is written; held counts up to ``pre_eff``, so the
               ring keeps the newest ``pre_eff`` entries. The marker entry moves to triggered
               (TRACE_TRIG_IDX is its index, the trigger cause pulses).
triggered      every entry counts; after ``post_eff`` entries following the marker: done
               (the trace-done cause pulses). With ``post_eff = 0`` the marker goes to done.
done           nothing captured; the entries stay until the next arm.
=============  ==============================================================================

TRACE_STATUS: held is ``min(pre, pre_eff)`` (+ 1 + post entries after the trigger); wrapped is
set when an entry is written over one written since the arm; TRACE_START_IDX is the write
pointer less held. A re-arm in any state restarts.

Entry format
~~~~~~~~~~~~

Each entry is 128 bits, one event of one code (several events of one code in one cycle exist
only for SLOTS_IN, which carries its count; FEC_SYM, the other weighted code, is not traced).

==========  =======  ===========================================================================
bits        field    content
==========  =======  ===========================================================================
[31:0]      ts       core cycle of the event's E0 register, free-running since the block reset
[32]        wrap     the timestamp wrapped (2^32 cycles) at least once since the previous entry
                     (kept modulo 256 wraps)
[33]        marker   trigger marker entry
[34]        lane     lane-domain event (code 0x020-0x03F or 0x100 and above; the FEC
                     singletons 0x039-0x03C are lane events)
[35]        --       zero
[44:36]     code     the 9-bit event code; 0 for the marker
[47:45]     count    events in the cycle: the slot count for SLOTS_IN, 1 otherwise, 0 for the
                     marker
[51:48]     index    lane for a per-lane code (``code[3:0]``), VC for a per-VC code
                     (``code[2:0]``), 0 for other codes; marker: trigger causes, [48]
                     software, [49] code, [50] counter threshold
[93:52]     context  lane events: ``trace_ctx_lane_t`` of the lane cycle (local ACK, far ACK,
                     outstanding, train state, retrain cause, widths); per-VC events: [62:52]
                     credit available for the VC (``trace_ctx_core_t``); otherwise zero
[127:94]    --       zero
==========  =======  ===========================================================================

A lane event's timestamp is the core cycle it came out of the crossing; lane events of one
lane cycle share it. Entries are in timestamp order, and by code within a timestamp.

Drain
-----

A start (taken while the trace is idle or done) loads the issue position from TRACE_START_IDX,
the held count and DRAIN_WPTR, and clears the error log and counts; a resume loads it from the
failed burst. The burst sequencer then sets up in 3 cycles: the low 24 bits of
``DRAIN_BASE + offset`` and the beats to the ring end; the high half; the number of the 4 KB
page after the address. From then on it issues one burst per cycle while the AW queue (2
deep), the W burst-length FIFO and the outstanding-burst FIFO (at most 8 bursts, each with its
address, ring offsets, RAM index and entries left) have room. The length of a burst is
``min(DRAIN_CTRL, entries left, beats to the 4 KB boundary, beats to the ring end)``
(DRAIN_CTRL 0 acts as 1, above 16 as 16): each term is cut to 16 beats from a register (a few
gates) before three 5-bit compares. The next burst's position follows from the length by
short sums only: the address moves within its page by an 8-bit sum of bits [11:4], or to the
next page from the page-number register (whose own increment runs on registers beside it),
and returns to DRAIN_BASE at the ring end; the beats to the ring end and the entries left
count down; the ring offset adds the length (its 20-bit sum is the longest). No step of the
loop is a one-request-at-a-time wait: neither the issue nor the sequencer waits on AWREADY
(the AW queue's ready is registered). The RAM is read one entry per cycle for beats of issued
bursts only, into a 4-deep W FIFO; W beats go as soon as data and a length are there, before,
with or after their AW. BREADY is always high; B responses are in order (one ID) and are
registered at the port: each is acted on one cycle after its handshake.

* OKAY: DRAIN_BEATS counts the burst's beats; DRAIN_WPTR moves to the burst's end (ring offset,
  wrapping at DRAIN_SIZE) unless an earlier burst of this run failed.
* SLVERR or DECERR: the matching count; the first failure since the start logs its burst address
  and response (DRAIN_ERR_*); the axi_err cause pulses; no more bursts issue; the failed burst is
  the resume point; once the outstanding bursts are answered the drain is stopped (busy falls,
  stopped stays). RESUME restarts at the failed burst (its offset, RAM index and entries left);
  ABORT ends the drain (idle, not done) after the outstanding bursts.

Writing DRAIN_BASE or DRAIN_SIZE (while no drain runs) sets DRAIN_WPTR to 0; otherwise a new
drain continues the memory ring where the last one ended. DRAIN_SIZE holds whole beats: its
bits [3:0] read as zero, so a written size is rounded down to a multiple of 16 bytes, and a
size of zero acts as one beat (a ring of 16 bytes). The ring may have any such size; its end
need not be a 4 KB boundary (both splits apply). Throughput: one beat per cycle at every burst
length while AWREADY and WREADY stay high and each B comes within 3 core cycles of its burst's
last W beat (up to 8 bursts outstanding); measured 1.00 beats per cycle with bursts of 16 and
with DRAIN_CTRL = 1 (``dbg`` drain_split). Start to the first AW: 5 cycles.

Hazards and ordering
--------------------

* Trace RAM, single port: the trace writes only while armed or triggered, a drain starts only
  while the trace is idle or done, and an arm is ignored while a drain is busy or stopped, so a
  write and a read never meet (assertion ``a_ram_one_port``).
* A drain's reads are limited to beats of issued bursts, so a stop leaves no unissued data in
  the W FIFO and a resume restarts cleanly.
* A trigger that meets a full capture FIFO waits; a marker is never lost (assertion).
* A register write acts at the end of its request cycle; a command is a pulse one cycle later;
  a CNT_VAL read after a snapshot command sees the new snapshot (the response takes 2 cycles,
  the next request comes after it).
* Both resets come from one block reset: the lane FIFO is only ever reset with the core side.
* FEC events as gys_fec gives them (assertions on the lane inputs): a histogram bin only with
  a corrected flit and exactly one then (``a_fec_hist``), each lane's symbol count at most 8
  and nonzero only with a corrected flit (``a_fec_sym``).
