gys_regs: registers, tuning values, interrupts, injection and remote accesses
=============================================================================

Ports and handshakes are those of the *Unit interfaces* page, section gys_regs; the register
map is the *Registers* page. Three clock domains: the APB slave and the register storage in
``i_clk_apb``, the request path of the core-domain blocks, the STATUS and IRQ registers and the
remote port in ``i_clk_core``, the PRBS error counts' copy and clear and the lane causes in
``i_clk_lane``.
Each domain has its synchronized block reset; every crossing is a common cell (``gys_bus_sync``,
``gys_pulse_sync``, ``gys_sync``).

Files
-----

=====================  ========================================================================
Module                 Function
=====================  ========================================================================
``gys_regs``           top: the parts below
``gys_regs_pkg``       decoded address, word indexes, TUNE masks and reset values, applied sets
``gys_regs_apb``       APB4 slave; arbiter of the register file between local and remote
``gys_regs_store``     GEN, TUNE, TSTAB, INJ storage (APB domain)
``gys_regs_apply``     APPLY: the applied set into the core and lane domains, the receive mode
``gys_regs_core``      core-domain request path: local path, remote path, executor
``gys_regs_stat``      STATUS and IRQ registers (core domain)
``gys_regs_irq``       interrupt block, lane causes crossing without loss
``gys_regs_inj``       injection generator and its crossings
``gys_regs_ctrl``      CMD, FORCE_FAIL, LINK_DISABLE into the lane domain
``gys_regs_lsnap``     PRBS error counts of gys_pcs and their clear, lane-status snapshot
=====================  ========================================================================

APB slave and register file
---------------------------

The address is decoded in the setup cycle and registered (block, word, whether the word is a
register, and the route: store, core, or error), so the access cycle only selects a word. For
the GEN, TUNE, TSTAB and INJ blocks the access completes in its first access cycle (no wait
state): read data and error come combinationally from the registered decode, writes take
effect at the end of that cycle. An address outside every block completes there with PSLVERR.
An access to STATUS, IRQ, DBG, SB or REMOTE is handed to the core domain through a
``gys_bus_sync`` after the setup cycle; PREADY stays low until the answer has crossed back
(one ``gys_bus_sync`` each way, 8 to 12 APB cycles for STATUS and IRQ). ``LAST_ACCESS``
records every completed local access; a read of it returns the access before.

Writes: RW words merge the enabled bytes and keep only their field bits (``tune_mask``: per-VC
and per-lane bits above the configuration's count are not stored and read zero); a write with
no byte enabled does nothing and is no error, on any mapped word; a write to a RO word answers
PSLVERR. WO words give registered single-cycle pulses (APPLY.GO, CMD, FORCE_FAIL, INJ_CMD).

APPLY and the effect of each tuning value
-----------------------------------------

The TUNE and TSTAB words are the shadows. An accepted GO loads the shadows, built into two
sets (``core_set_t`` with the time-slot table beside it, ``lane_set_t``), into one
``gys_bus_sync`` per domain in the same APB cycle. Each destination loads its whole set into
one register in one cycle, so every unit of a domain switches to the new set together.
``APPLY_STATUS.BUSY`` is high while either crossing has not returned its acknowledge (each
acknowledge leaves the destination in the cycle it takes the set); a GO while BUSY is ignored
and sets IGNORED, which the next accepted GO clears; the count of applies completes when both
acknowledges are back. The crossing's destination register is reset by the destination domain's
block reset to zero (``RESET_VAL`` of ``gys_bus_sync``, 0 in both crossings), not to the reset
values, so each domain keeps its own applied register with the reset values
(``gys_pkg::*_cfg_default``, through the same word format, so reset and applied values agree on
the absent VCs and lanes).

The effect column of the map, from how each unit uses the field:

===================  ==========  ===========================================================
field                effect      unit and reason
===================  ==========  ===========================================================
REPLAY_TIMER         apply       gys_replay compares its running timer with the value every
                                 cycle; a lower value expires a running timer at once (one
                                 go-back-N replay, harmless). The map said *next start*; the
                                 unit does not latch the value, so the map now says *apply*
REPLAY_LIMIT         apply       compared with the replay count at each replay
ACK_COAL             apply       accepted-flit count and timer compared every cycle
CREDIT_TIMER         apply       gys_credit_req timer compared every cycle
PACK_FLUSH           apply       gys_flit_pack idle count compared every cycle
AM_INTERVAL          link reset  gys_mlane AM spacing; the far end checks BIP over the same
                                 interval and the sideband reports it, so it changes only
                                 while the lane domain's link reset is low
SKIP_INTERVAL        apply       gys_mlane SKIP counter compared (greater or equal)
INIT_TIMEOUT,        apply       gys_train_tmr timers compared (greater or equal) every cycle
JOIN_HOLD, WATCHDOG
BIP_THRESH           apply       compared at each AM check
LANE_ENABLE          link reset  gys_train's enabled set gates training and the transmit-ready
                                 check; a change in data mode would drop lanes in use
TX_INVERT, PRBS      apply       gys_pcs per lane; a change under traffic breaks the lane on
                                 purpose (the far end loses lock and the link retrains)
LOOPBACK             link reset  gys_pcs per lane: switches the receive clock through the clock
                                 mux and mutes the PHY word; a change outside a link reset
                                 would let this end go on with the link of before the switch
                                 (its ACK and credit counts) towards a far end, or its own
                                 loopback, that never had it
TS_CTRL              apply       gys_tx_qos period compared every cycle; EN low holds the index
QOS_PRIO             apply       read by the arbiter's request every cycle
QOS_RATE             refill      the bucket adds the rate and clips to the depth every cycle
CREDIT_RESERVE       link reset  gys_credit_rx reserves: a change under traffic could take
                                 back pages already granted
CREDIT_CAP [10:0]    link reset  the same for the cap of outstanding credit
CREDIT_CAP [26:16]   apply       credit-flit threshold, compared every cycle
FEC_CTRL.REQ         link reset  gys_train's FEC offer: the TS type it sends and the mode it
                                 agrees at the next link up; a change while the link is up
                                 would let the two ends disagree on the mode
FEC_CTRL.UNC_WIN,    apply       gys_fec's uncorrectable-flit window and threshold, compared
UNC_THRESH                       every lane cycle
RX_CTRL.CUT_THROUGH  link reset  gys_rx_check's ``i_rx_mode`` (lane) and gys_rx_buf's
                                 ``i_cut_thru`` (core): the form of the slot stream and the
                                 buffer's commit and egress rules; a change with a flit open in
                                 either unit would split it between the two modes, and the two
                                 units must run the same mode (below)
TS_TABLE             wrap        double-buffered here, see below
===================  ==========  ===========================================================

*Link reset* fields: the domain's copy (``core_lr_r``: reserves and caps; ``lane_lr_r``: AM
interval, lane enable, loopback, the FEC offer and the receive mode) loads from the applied register
in every cycle in which that domain's link reset (``i_link_rst_core_n``, ``i_link_rst_lane_n``) is
low, and holds otherwise (assertions ``a_core_lr_hold``, ``a_lane_lr_hold``). The block reset holds
the link reset low, so the reset values load. An apply that arrives in the last cycle of a link
reset waits for the next one.

Receive mode. RX_CTRL.CUT_THROUGH goes with the lane set and is latched in ``lane_lr_r`` as
above; ``o_rx_mode`` (``gys_pkg::rx_mode_e``, lane domain) is that copy. The core domain does
not latch its own applied copy: the two sets cross at different times, so an apply landing at
the end of a link reset could be taken by one domain's link reset and not by the other's, and
gys_rx_check would send tentative entries to a buffer that commits them, or the reverse.
Instead the lane copy crosses through a ``gys_sync`` (``u_mode_sync``) and ``cut_thru_r``
(``o_cut_thru``, core domain) loads it in every core cycle of the core link reset and of the
``MODE_HOLD`` = 2 cycles after it (``lr_core_dly_r``, the core link reset delayed by one and two
cycles). The hold covers the crossing: the lane copy changes at the latest in the lane edge that
releases the lane link reset; in the block the core link reset is that release crossed by a
``gys_rst_sync`` of the same depth as the ``gys_sync``, and either may take one cycle more to
sample, so the mode arrives at most one core cycle after the core release and is taken in the
next. No entry reaches gys_rx_buf in those two cycles: after the link reset the lanes still
train (assertion ``a_core_mode_hold``: the core copy changes only in those cycles; top level
``a_rx_mode_agree``: both units run one mode whenever an entry reaches the buffer). So the core
domain runs the mode the lane domain latched at the link reset that ended last, and
``LINK_STATUS[16]`` reads the core copy.

Time-slot table: the active table ``ts_act_r`` is the one gys_tx_qos reads. The applied table
stays in the core crossing's destination register (held until the next apply). When the set
arrives and the old or the new set has the table disabled, the active table loads in the same
cycle as the rest of the set; otherwise the table is pending and loads at the next
``i_ts_wrap`` (gys_tx_qos ``o_ts_wrap``, high in the cycle whose slot advance moves the index
from entry 63 to entry 0). Hazard: gys_tx_qos computes the permission mask of a cycle one cycle
ahead, so in the wrap cycle it already reads entry 0 for the first cycle of the new round; the
pending table is therefore given through combinationally in the wrap cycle (a 2:1 select on the
table, its select from the registered ``o_ts_wrap`` and the pending flag) and the active register
takes it at the end of that cycle: the new table governs from the first cycle of entry 0. A
period or enable change in the cycle before a wrap may move the pulse by one wrap (the pending
table then waits one more wrap).

Core-domain request path and remote accesses
--------------------------------------------

gys_regs_core has two request paths that meet only at the executor.

* Local path: one APB request at a time arrives across a ``gys_bus_sync`` and is decoded
  (registered). A REMOTE window address goes out on the window port (``o_win_*``) and waits
  there for gys_sb's answer (the far end's answer, its error, or the remote timeout); it holds
  nothing else. STATUS, IRQ, DBG and SB requests go to the executor.
* Remote path: the far end's requests (``i_rmt_*``, from gys_sb) are taken one at a time and
  answered in order (``o_rmt_req_ready`` is low from acceptance to the answer strobe). GEN,
  TUNE, TSTAB and INJ requests cross to the APB domain through a ``gys_bus_sync``; there
  gys_regs_apb serves them on the register file's port in any cycle that is not the access
  cycle of a local store access (a local access uses the port for one cycle, so a remote access
  waits at most one cycle, and not at all while the local APB waits for the core domain). STATUS,
  IRQ, DBG and SB requests go to the executor. Addresses at or above 0x8000 (a window through
  the window) and holes answer an error.
* Executor: serves the STATUS and IRQ registers (gys_regs_stat, answer two cycles after the
  request), gys_dbg and gys_sb's SB block, one request at a time, alternating between the two
  paths when both wait. Each of these targets answers in bounded time without any far-end
  exchange.

Deadlock argument. Both dies may access each other's window at the same time: die A's local
access waits in its window port for die B, and die B's for die A. Each die's remote request
(the other's window access) needs only the remote path, the executor or the APB-domain
register port. None of these is held by a waiting window access: the window access occupies
the local path and the window port only; the executor is held only by accesses to targets that
answer in bounded time; the APB register port is free in every cycle but the single access
cycle of a local store access. So each die serves the other's request in bounded time, each
window access gets its answer, and there is no cycle of waits. On a port shared by the window
and the SB block, with one request outstanding per port, a remote read of SB_STATUS would wait
behind the local window access: hence the separate window port.

Order: remote requests are served strictly one at a time, so answers are in request order;
local and remote accesses to the same register are ordered by the cycle their write or read
takes effect (the register file port, or the executor's target).

Interrupts
----------

RAW per line: ``raw = (raw & ~w1c) | cause | set``, so a cause in the cycle of a W1C write stays
set. EN is RW with byte enables; STATUS = RAW & EN; the outputs are registered ORs of STATUS.
Core causes (receive buffer, framing, debug and sideband causes) set RAW in the next cycle.
Lane causes (CRC, sequence gap, bad control, bad slot, slot overflow, elastic-buffer, deskew
and BIP errors, replay timer expiry, link dead, FEC_UNC from ``fec_unc_irq``, link up and down
from edges of lanes-up, retrain, lane failure, transmit-ready drop from the edge of its sticky
flag) are ORed into a
lane-side pending set; whenever the set is not empty and the ``gys_bus_sync`` to the core is
free, the set is handed over and cleared in the same cycle, keeping the causes of that cycle.
So no cause is lost at any rate: a cause that fires every lane cycle keeps its bit pending and
delivered on every round trip (several causes of one bit within a round trip are one interrupt,
which is all RAW records). A single pulse is no handshake crossing that a toggle synchronizer
could merge: it sits in the pending set until taken.

Injection
---------

``INJ_CMD.GO`` makes one request, or with ``INJ_CTRL.REPEAT`` starts a request every
``max(INJ_SPACING, 64)`` APB cycles until STOP or REPEAT is cleared. A request carries the kind,
lane, bit and VC of ``INJ_CTRL`` and the fields of ``INJ_FEC`` at that moment to the domain of its
unit through a ``gys_bus_sync`` (lane: flit CRC, SEQ, ACK drop, NACK drop, lane bit flip, PRBS
error, FEC symbols; core: poison, sideband CRC); the destination gives one registered pulse on the
hook (per lane for bit flip and PRBS error, per VC for poison). FEC symbols (kind 8): the request
takes the INJ_FEC count and value already mapped (count 0 as 1 and above 16 as 16, value 0 as 0x01:
a compare and a mux in the APB domain), so the lane domain only registers them. ``o_inj_fec`` pulses
and ``o_inj_fec_lane``, ``_pos``, ``_count`` and ``_val`` load in the same lane cycle from their own
registers, enabled by that pulse only: the crossing register is shared by every lane kind and
changes with a request of another kind, so the FEC fields are copied out of it and hold from their
pulse to the next one (assertion ``a_fec_hold``); they reset to lane 0, byte 0, count 1, value 0x01,
so the count is 1 to 16 and the value nonzero in every cycle (``a_fec_range``). A request while the
previous one of its domain is crossing replaces it (requests merge, as the units merge pending
injections). The crossing is free again after about STAGES + 1 destination and STAGES APB cycles,
well inside the 64-cycle minimum spacing. ``INJ_COUNT`` counts requests; kinds 9 to 15 count and
inject nothing.

Controls and status
-------------------

CMD.SW_RETRAIN and CMD.CLEAR_FAILED cross as pulses (``gys_pulse_sync``; a command while its
crossing is busy waits pending), FORCE_FAIL's lane set through a ``gys_bus_sync`` (sets written
meanwhile are ORed) and becomes one pulse per lane, LINK_DISABLE as a level through
``gys_sync``. FRAME_ERR is read from gys_tx_qos's sticky flags; a W1C write gives
``o_frame_err_clr`` pulses in the core domain directly.

The lane status (``lane_status_t``, with the FEC mode and the two offers that FEC_STATUS reads)
and the PRBS error counts per physical lane cross together through a ``gys_bus_sync`` offered
every lane cycle (its width from ``$bits``): the core domain holds a snapshot at most one round
trip old and reads zero until the first one arrives. The counts are those of gys_pcs (16-bit
saturating wrong-bit counts kept in each lane's receive clock and crossed to the lane clock as
values, unit page of the PCS), registered in gys_regs_lsnap. A write to ``PRBS_ERR_CNT[p]`` with
any byte enabled crosses as a clear set to the lane domain, which pulses the clear of those
lanes' gys_pcs (``o_prbs_cnt_clr``); gys_pcs clears the count in the receive clock.

Read after write. The count lives in the receive clock of its lane and is read through the lane
domain's copy and the core domain's snapshot, while its clear goes the other way, so the hazards
meet: the clear may not yet have reached the count, and the copy or the snapshot may have been
taken before the clear even after the clear has arrived (the crossings run on their own). They
are closed:

* The lane side of gys_regs_lsnap keeps the set's lanes waiting from their clear pulse until
  each gys_pcs is no longer busy (``i_prbs_cnt_busy``: high from the cycle after the pulse until
  the count it shows was taken after the clear reached the receive clock), then sets a flag
  with the first registered counts that show every clear of the set and sends it in the next
  snapshot it takes.
* The write is done when it completes: gys_regs_stat holds the answer of a clearing write until
  ``o_prbs_clr_busy`` of gys_regs_lsnap falls, that is until the flagged snapshot has arrived in
  the core domain. Every error after the write's completion is counted, and no error found
  before the clear reached the receive clock. This is the one STATUS access with a longer wait,
  documented in the register map (register bench, ``wr_rd``, with the bench's stand-in for the
  PCS latency: 12 APB wait states at most for a clearing write, 6 for a read).
* The lanes of a set read zero from the cycle after the write until the flagged snapshot
  arrives. One set is in flight at a time, handed over only once the previous set's flag has
  arrived, so the one flag always belongs to the set in flight; sets written meanwhile merge
  and wait.

So a read after the write returns zero or errors counted after the clear, never the count from
before it. ``PRBS_ERR_CNT`` is the only register of this structure: the GEN, TUNE, TSTAB and INJ
words are read where they are stored; FRAME_ERR, the IRQ registers and the DBG and SB blocks
are read and written in the core domain (the lane causes only set IRQ RAW bits, and the W1C
acts in the core domain, where RAW is held); CMD, FORCE_FAIL and CONTROL's crossings to the lane
domain are read back from their APB-domain store (CMD and FORCE_FAIL read zero).

Timing
------

APB side: the address decode is registered in the setup cycle; the access cycle is a word
select of at most 64 words. Core side: the request route is registered before the executor;
STATUS and IRQ decode and read are each one registered stage. The applied sets are registers
in their destination domain; the time-slot table swap enable fans out to the 512 bits of the
active table from the registered ``o_ts_wrap``. Every crossing's data path is a
``gys_bus_sync`` source register held for the whole round trip (constrain with a maximum delay
of one destination period, as the cell's header says).

Assertions
----------

gys_regs_apb: one-cycle store access, one core request and one remote access at a time, a remote
access waits at most one cycle for the port (the APB4 hold rules of the master are checked at the
block's pins, gys_c2c, where the unsynchronized reset input is seen). gys_regs_store: one block per
decoded address, no write to an unmapped word, TUNE words keep only their field bits.
gys_regs_apply: both crossings loaded together, link-reset fields stable outside the link reset, the
core copy of the receive mode stable outside the core link reset and its hold, the active table
changes only at a swap. gys_regs_store: INJ_FEC keeps only its field bits. gys_regs_core: one grant
at a time, answers only from targets with a request outstanding, one local request at a time, the
remote request held until accepted. gys_regs_irq: core causes in RAW the next cycle, pending lane
causes kept until handed over, outputs follow STATUS. gys_regs_inj: one hook pulse at a time per
domain, the FEC fields in range and held between their pulses. gys_regs_ctrl, gys_regs_lsnap:
single-cycle pulses; absent lanes' counters zero; one clear set in flight and no clear set while the
previous one waits for gys_pcs; a written lane reads zero until its clear is seen. gys_regs_stat:
one request at a time, a clearing write answered only after its clear was seen done.

Verification
------------

Bench ``dv/unit/regs`` (both configurations; tests selected by ``+test=``), with a register
model written from the *Registers* page (address, access type, reset value, field bits):

* ``map``: every register's reset value and access type, wait states (none in the APB-domain
  blocks, some in the core-domain blocks), PSTRB merging, PSTRB zero, PSLVERR on holes and RO
  writes, forwarding of DBG, SB and window accesses to bench targets, LAST_ACCESS; FEC_CTRL,
  INJ_FEC and RX_CTRL written with all ones and zeros (their field bits).
* ``apply``: shadows do not reach the units before GO; GO twice (second IGNORED); each domain's
  apply fields change in exactly one cycle (FEC_CTRL's window and threshold among them);
  link-reset fields only at the link reset of their domain (the FEC offer and the receive mode
  among them); the core domain's receive mode and LINK_STATUS.CUT_THROUGH from the lane's
  latched mode at the core link reset; with link resets driven as the block makes them and an
  apply landing at every point of the reset's end (swept, and at the lane edges right after the
  lane domain takes the set), both domains run the same mode; table at once while disabled,
  otherwise at the wrap; the apply count.
* ``irq``: random lane causes in every lane cycle, each lane cause as a single pulse (FEC_UNC
  included), one cause continuously across a W1C, every core cause, SET, EN with byte enables,
  STATUS, the outputs, FEC_UNC alone on ``o_irq_err`` and the 32-bit raw causes output.
* ``remote``: remote accesses to every kind of register complete while a local window access is
  held by the window target (they would deadlock if the paths were not independent: a bench
  variant where the remote store access waits for the local APB to finish times out), errors
  for holes and window addresses, then concurrent local and remote traffic.
* ``inj``: every kind one-shot on the right hook with its lane, bit or VC; FEC symbols one-shot
  with random INJ_FEC words (count 0, 1 to 16 and above 16, value 0 and nonzero) against the
  page's mappings, the fields unchanged by a later request of another kind and checked every
  lane cycle to change only with their pulse, REPEAT with a new INJ_FEC word midway; kinds 9 to
  15 inject nothing; REPEAT at two spacings (one below the minimum); STOP; clearing REPEAT;
  INJ_COUNT.
* ``status``: every STATUS field from random lane and core status (FEC_STATUS's three bits
  also one at a time; LINK_STATUS.CUT_THROUGH, the unit's own core copy, is read in ``map`` and
  ``apply``), PRBS counts and clear,
  FRAME_ERR clear pulses, CMD, FORCE_FAIL and LINK_DISABLE in the lane domain.
* ``wr_rd``: read after write of every PRBS_ERR_CNT word, on the APB and the remote port:
  counted errors, a clearing write and a read in the next transfer; then with an error in every
  lane cycle across the write (bounds from the bench's count of the errors it drove).
