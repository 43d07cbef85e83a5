Debug-unit test (tb_dbg)
========================

Test plan of ``dv/unit/dbg``: ``gys_dbg`` alone, both configurations (``CONFIG`` 0 SOCKET, 1
TESTCHIP from the ``gys_cfg_pkg`` tables). The bench is written from the register map (DBG
block), the specification's event table and the debug unit's page (entry format, drain rules);
it uses only the unit's ports. CONFIG 1 runs the counters at 16 bits (``CNT_W``) so that the
overflow test wraps them in a short run; CONFIG 0 runs them at 48 bits.

Structure
---------

=====================  ====================================================================
File                   Content
=====================  ====================================================================
tb_dbg.sv              top: clocks (core 500 MHz; lane near 390.625 MHz with a per-seed
                       period offset and phase, and a stop), the unit, test selection
dbg_core_if.sv         core-domain signals: register bus, core events, AXI4, interrupts
dbg_lane_if.sv         lane-domain signals: lane events and context, round-trip samples
dbg_tb_pkg.sv          event codes and trace groups of the event table, entry fields
dbg_model.svh          reference model: every event and sample recorded; counter values
                       (SLOTS_IN and FEC_SYM by their counts), histogram bins by either
                       edge rule, the event lists of both domains
dbg_evt_driver.svh     random events in both domains at full rate (dense: every code with
                       probability 2^-k each cycle, k = 0 fires every code every cycle) or
                       sparse (one to three codes in some cycles); SLOTS_IN with MSG_IN;
                       with FEC_CORR its histogram bin (k - 1, k = 1..8 symbols) and the
                       k symbols over the physical lanes (FEC_SYM, sum k, sometimes all on
                       one lane); random core context; lane context tagged with the lane
                       cycle
dbg_reg_driver.svh     register-bus master: one request at a time, exactly one response
dbg_axi_mem.svh        AXI4 slave memory: random AWREADY, WREADY and B delay; W before or
                       after AW; SLVERR and DECERR by address range; checks of AWSIZE,
                       INCR, alignment, 4 KB, WLAST on the AWLEN-th beat, WSTRB
dbg_trace_check.svh    drained entries against the model (below)
dbg_env.svh            the parts above and the register-level procedures: counters, trace,
                       drain with the expected burst list of the drain rules
dbg_test.svh           the tests
=====================  ====================================================================

Trace check
-----------

Every entry must be a recorded event of a captured group: a core entry is placed on the model's
core cycle by its timestamp (the offset is found once per run and must then hold for every
entry) and matches by code, slot count and VC credit context; a lane entry is placed on its lane
cycle by the tag in its context and matches by code and the full context. Entries are in
(timestamp, code) order. In the contiguous mode the core entries are exactly the captured core
events between the first and the last one, the same for lane entries: an entry missing, doubled
or out of order fails. The drop test uses the subsequence mode (order and membership).

Tests
-----

===============  ==============================================================================
Test             Checks
===============  ==============================================================================
regs             reset values of the DBG block; RW fields and byte enables; DRAIN_SIZE rounded
                 to whole beats (0xFFFFFFFF reads 0xFFFFF0, 0x109 reads 0x100, 0xF reads 0);
                 RO writes and unmapped offsets answer err; DBG_CMD reads 0
counters         5 rounds of random selects on every counter (round 0: one code of each class:
                 core singleton, sideband, per-VC, SLOTS_IN, lane singleton, per physical lane,
                 per logical lane), some disabled; dense traffic in both domains (one round
                 with every code every cycle); exact values after a quiesce; global enable off
                 and FREEZE count nothing
snapshot         counter pairs on the same code read equal in 6 snapshots taken while
                 counting, never go back, do not change between reads; exact final values
overflow         SLOTS_IN at full rate: exact wrapped value, CNT_OVF bit, the interrupt cause,
                 W1C of another bit keeps it, W1C clears it (CONFIG 0: no wrap, no bit)
hist             both modes, a clear before each: all bins, count, min, max, last, 48-bit sum;
                 uniform with log2 width 15; samples every lane cycle
fec              counters on the FEC singletons, the eight histogram bins and FEC_SYM of the
                 physical lanes, three rounds: a corrected flit every lane cycle with 6 to 8
                 symbols, often all on one lane (counts up to 8 a cycle), then random FEC
                 traffic, then all codes; exact values; the trace with TRACE_MASK bit 10
                 alone (FEC singletons among other lane events: every entry one of them,
                 contiguous, none of the FEC groups), then every group but 10 (no FEC entry);
                 TRACE_MASK holds 11 bits, reset 0x7FF (``regs``)
trace_sw         random PRE and POST, software trigger: held = PRE + 1 + POST, marker at PRE
                 with the software cause, TRACE_TRIG_IDX = START_IDX + PRE, no drop, trigger
                 and done causes once, every entry checked (contiguous)
trace_code       trigger on HDR_ERR of any lane (code 0x100, mask 0x1F0) with one capture group
                 masked off: marker cause, the trigger event in the marker's cycle, none before
trace_cnt        trigger on counter 0 (PACK_TIMEOUT) reaching a random threshold: marker cause;
                 the model's count at the marker reached it, and did not 16 cycles earlier
trace_wrap       PRE = depth-1 for 40 x depth cycles: wrapped bit, held while armed, the newest
                 entries before the marker
trace_clamp      TRACE_PRE 0xFFFF with POST 5, then PRE 0 with POST 0xFFFF: the effective values
                 (depth-1 before and none after; none before and depth-1 after), held = depth
trace_drop       a dense random burst of both domains (SOCKET), then an exact burst of two core
                 events a cycle for three times the guaranteed burst length (both): entries
                 dropped, held + TRACE_DROPPED = events offered exactly, the first guaranteed
                 cycles kept whole (held at least their events), entries an ordered
                 subsequence; an arm clears the count
trace_burst      the unit page's burst guarantee: ``CAP_DEPTH + 1`` cycles in a row (11 at
                 SOCKET, 9 at TESTCHIP; the bench takes the rule, an eighth of the ring and at
                 most 10, from the page), each with k random core codes (48 at SOCKET, 6 at
                 TESTCHIP, as many as the ring holds), from an idle capture: TRACE_DROPPED 0,
                 every event held, entries exactly the model's events (contiguous). With the
                 former 4-vector FIFO it drops 18 events at TESTCHIP
drain_split      a reference drain (no back-pressure: the throughput figure), a drain of
                 one-beat bursts (DRAIN_CTRL 1), no back-pressure: at least 95 beats per 100 cycles
                 (33 with the former sequencer), entries equal; two rings of DRAIN_SIZE
                 written 0x1F8 (a ring of 0x1F0, 31 beats) and 7 (one beat), two drains each
                 against the drain rules at the rounded size; then 8 rings of
                 random size and base near the top of a 4 KB page and of the 47-bit space,
                 burst lengths 0 (acts as 1), 31 (acts as 16) and random, random back-pressure
                 and B delay, two drains per ring (the offset carries on and wraps): bursts
                 equal the drain rules' list, DRAIN_WPTR, DRAIN_BEATS, status, entries equal the
                 reference; at least two writes outstanding
drain_err        SLVERR on the last beat of a random burst: status stopped, DRAIN_ERR_ADDR the
                 burst's start, DRAIN_ERR_RESP, SLVERR count equal to the failed bursts the
                 memory answered, DRAIN_WPTR at the failed burst, axi_err cause; resume
                 restarts at the failed burst and completes, every entry equal; then DECERR on
                 the first beat of a burst, logged the same way, and abort: status idle,
                 DRAIN_WPTR at the failed burst
retrain          dense lane traffic with retrain and link-down events and the lane clock
                 stopped for 400 core cycles, during a slow drain: the drain completes with
                 every entry equal to the reference drain, counters exact
pstrb0           a write with PSTRB 0 and every data bit set to each mapped word of the block
                 (RO, RW, W1C and WO, every CNT_SEL, CNT_VAL, HIST_BIN and HIST_THRESH): no
                 err, the word reads the same before and after, DBG_CMD gives no command
                 (TRACE_STATUS and DRAIN_STATUS unchanged); an unmapped offset still answers
                 err (registers page, APB4 protocol). The RTL before the byte-enable term
                 answered err on every RO word (CNT_VAL_LO, HIST_COUNT, TRACE_STATUS, ...)
===============  ==============================================================================

Runs: every test in one run per configuration with seeds 1 and 2 (seed 2 in ``make regress`` only),
``fec`` also alone with seed 10 at both configurations,
and single tests with other seeds (``dv/unit/dbg/runs``). Figures: ``MEASURED dbg
drain_beats_per_cycle_x100`` (bursts of 16, no back-pressure): 100;
``drain_beats_per_cycle_blen1_x100`` (one-beat bursts): 100; ``trace_burst_cycles`` 11 [9] with 48
[6] events a cycle, none dropped.

Not covered
-----------

* The timestamp wrap marker (2^32 cycles) is not reached.
* A trace trigger on a code of the FEC groups (counted, not captured) is not run; neither are
  FEC events that break the FEC page's rules (the unit's assertions ``a_fec_hist`` and
  ``a_fec_sym`` reject them).
* A lane block reset on its own, with the core side running, is not run: both resets come
  from one block reset, and the lane FIFO assumes it.
* DRAIN_BASE or DRAIN_SIZE written during a drain.
* B responses later than about 8 cycles at full rate with one-beat bursts (the rate then falls
  to 8 bursts per B round trip; the random B delays of drain_split cover correctness only).
