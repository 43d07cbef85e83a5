Registers
=========

The register map of one Geyser-C2C instance. Constants: ``rtl/pkg/gys_reg_pkg.sv``; C header:
``sw/``. Registers are 32 bits, word aligned, at byte addresses of the 16-bit APB space.
Fields not listed read as zero and ignore writes. ``NUM_PHY = NUM_LANES + 1`` physical lanes
(lane ``NUM_LANES`` is the spare); per-VC and per-lane fields above the configuration's count
read as zero and ignore writes.

Access types
------------

=======  ===================================================================================
RW       read and write; PSTRB byte enables honoured
RO       read only; a write with a byte enabled completes with PSLVERR and changes nothing
W1C      read; writing 1 to a bit clears it (a bit set by its cause in the same cycle stays set)
W1S      write 1 to set a bit of the matching raw register (interrupt test); reads zero
WO       write only, the write is a command; reads return zero without error
WC       read; any write (any data, at least one byte enabled) clears the value; the write
         completes once the value is cleared, and a read after it returns the cleared value
=======  ===================================================================================

APB4 protocol: PREADY is high in the first access cycle (no wait state) for the GEN, TUNE,
TSTAB and INJ blocks (storage in the APB domain). The STATUS, IRQ, DBG and SB blocks live in
the core domain: an access waits while it crosses (typically 8 to 12 APB cycles); a write to
``PRBS_ERR_CNT`` also waits until the count is cleared where it is counted, in the lane's
receive clock, and the cleared count has come back to the core domain (about six APB cycles
more). An access to the remote window waits for the far end's answer or for the remote timeout.
PSLVERR on an unmapped address, on a write to a RO register and on a remote access that fails
(timeout, retry exhaustion, the far end's PSLVERR, sideband down). PPROT is recorded
(``LAST_ACCESS``) and does not restrict access. A write with PSTRB all zero to a mapped word
does nothing and completes without error.

Remote accesses from the far end (carried by the sideband) share the register file with the
local APB: they are served between local accesses, one at a time, in arrival order. A remote
access never waits behind a local access to the remote window, so both dies may access each
other's window at the same time.

Blocks
------

===============  =============  ===========================================================
0x0000-0x00FF    GEN            identity, apply, controls (APB domain)
0x0100-0x01FF    TUNE           shadowed tuning values (APB domain)
0x0200-0x02FF    TSTAB          QoS time-slot table, shadowed (APB domain)
0x0400-0x04FF    STATUS         live status (core domain)
0x0500-0x05FF    IRQ            interrupts (core domain)
0x0600-0x06FF    INJ            error injection (APB domain)
0x1000-0x1FFF    DBG            counters, histogram, trace, drain (gys_dbg, core domain)
0x2000-0x20FF    SB             sideband (gys_sb, core domain)
0x8000-0xFFFF    REMOTE         window: offset X reaches the far end's register X (0..0x7FFF)
===============  =============  ===========================================================

Everything else is unmapped.

Shadowed tuning and APPLY
-------------------------

Software writes the TUNE and TSTAB registers (the shadows); reading one returns the shadow.
Writing ``APPLY.GO`` copies every shadow at once into the applied set, which crosses into the
core and lane domains (one bus crossing per domain); each domain switches to the whole new set
in one cycle. ``APPLY_STATUS.BUSY`` is high from the write until both domains have the set.
Writing APPLY while BUSY is a no-op (the write completes; ``APPLY_STATUS.IGNORED`` is set).
Each field says when the unit acts on a change:

* *apply*: from the cycle the domain switches (a timer that is running keeps its current
  count and compares with the new limit; a new limit below the count expires it at once);
* *refill*: token buckets use the new rate at their next refill and clip to a new depth then;
* *wrap*: the time-slot table is double-buffered: the applied table becomes active at the next
  wrap of the table (entry 63 to entry 0), or at once while ``TS_CTRL.EN`` is 0;
* *link reset*: the value is latched by its unit at the next link reset (a retrain does not
  latch it). Used where a change under traffic would break an invariant (credit reserves and
  caps, lane enable, loopback, AM interval, the FEC offer, the receive mode).

GEN block
---------

===========  ============  ======  ============  =========================================
offset       name          access  reset         fields
===========  ============  ======  ============  =========================================
0x0000       ID            RO      see fields    [31:16] 0x6C2C, [15:8] version 0x01,
                                                 [7:0] configuration identity
                                                 (``gys_pkg::cfg_id``)
0x0004       CONFIG0       RO      see fields    [7:0] NUM_LANES, [15:8] NUM_VCS,
                                                 [23:16] log2 REPLAY_DEPTH,
                                                 [31:24] log2 TRACE_DEPTH
0x0008       CONFIG1       RO      see fields    [7:0] log2 RXBUF_BYTES, [15:8] NUM_COUNTERS,
                                                 [23:16] DESKEW_DEPTH
0x000C       SCRATCH       RW      0             [31:0] no effect
0x0010       APPLY         WO      --            [0] GO: apply the shadows
0x0014       APPLY_STATUS  RO      0             [0] BUSY, [1] IGNORED (sticky, cleared by the
                                                 next accepted GO), [15:8] applies completed
                                                 (wraps)
0x0018       LAST_ACCESS   RO      0             [2:0] PPROT of the last local APB access,
                                                 [8] it was a write, [9] it ended in PSLVERR
0x0020       CONTROL       RW      0             [0] LINK_DISABLE: the link is held down
                                                 (lanes not driven) while set
0x0024       CMD           WO      --            [0] SW_RETRAIN, [1] CLEAR_FAILED (clear the
                                                 failed-lane set and retrain at the widest
                                                 width), [2] LP_ENTER (ask for the low-power
                                                 state), [3] LP_EXIT (leave it); [3:2] are
                                                 planned (low-power page, not built)
0x0028       FORCE_FAIL    WO      --            [NUM_PHY-1:0] fail physical lane p (software
                                                 lane repair: the spare substitutes)
0x002C       LP_CTRL       RW      0             planned (low-power page, not built): [0] EN
                                                 (this end may request the low-power state
                                                 and accepts the far end's requests; cleared
                                                 in the state: exit), [1] IDLE_EN (the idle
                                                 timer may request it; needs EN); immediate
===========  ============  ======  ============  =========================================

TUNE block
----------

Reset values are the specification's (``gys_pkg::*_cfg_default``).

======  =================  ==========  ============  ============================================
offset  name               effect      reset         fields
======  =================  ==========  ============  ============================================
0x100   REPLAY_TIMER       apply       1024          [15:0] lane cycles without ACK progress
                                                     before go-back-N
0x104   REPLAY_LIMIT       apply       4             [3:0] replays without progress before a
                                                     retrain
0x108   ACK_COAL           apply       4, 32         [5:0] count, [31:16] timer (lane cycles)
0x10C   CREDIT_TIMER       apply       64            [15:0] core cycles before pending credit
                                                     is sent
0x110   PACK_FLUSH         apply       0             [15:0] packer flush timeout, core cycles
0x114   AM_INTERVAL        link reset  1024          [15:0] data blocks per lane, multiple of 32
                                                     (bits 4:0 are ignored); sent to the far
                                                     end in every TS, whose deskew uses it:
                                                     the two ends may differ
0x118   SKIP_INTERVAL      apply       1024          [15:0] blocks per lane between SKIPs
0x11C   INIT_TIMEOUT       apply       200000        [19:0] lane cycles
0x120   JOIN_HOLD          apply       4096          [15:0] lane cycles
0x124   WATCHDOG           apply       65536         [19:0] alignment watchdog, lane cycles
0x128   BIP_THRESH         apply       4             [7:0] errored BIP bits per AM interval
0x12C   LANE_ENABLE        link reset  all lanes     [NUM_PHY-1:0]; taken at a link reset that
                                                     keeps the lanes up (the far end's link
                                                     reset), a change retrains the lanes on
                                                     the new set (cause LANE_ENABLE)
0x130   TX_INVERT          apply       0             [NUM_PHY-1:0] transmit polarity inversion
0x134   LOOPBACK           link reset  0             [NUM_PHY-1:0] near-end loopback: the
                                                     lane receives its own transmit stream and
                                                     sends all zeros to the PHY, so the far end
                                                     sees the lane lose lock. Taken at a link
                                                     reset (LINK_DISABLE), so that entering and
                                                     leaving it start a new link
0x138   PRBS               apply       0             [1:0] mode (0 off, 1 PRBS-7, 2 PRBS-31),
                                                     [24:16] lanes in PRBS mode
0x13C   TS_CTRL            apply       64, 0         [15:0] core cycles per time slot,
                                                     [16] EN
0x140   QOS_PRIO           apply       0x88888888    [4v+3:4v] priority of VC v (15 highest)
0x160   QOS_RATE[v]        refill      96, 64        [15:0] tokens per core cycle in 1/256
                                                     slot, [27:16] bucket depth in slots
0x180   CREDIT_RESERVE[v]  link reset  per config    [9:0] receive pages reserved for VC v
0x1A0   CREDIT_CAP[v]      see fields  per config    [10:0] cap: most credit outstanding
                                                     (link reset); [26:16] threshold of
                                                     unreturned credit for a credit flit (apply)
0x1C0   FEC_CTRL           see fields  0, 20, 0      [0] REQ: offer FEC in training (link
                                                     reset); [12:8] UNC_WIN: window of
                                                     2^UNC_WIN lane cycles (apply); [31:16]
                                                     UNC_THRESH: uncorrectable flits per window
                                                     that set the error cause FEC_UNC, 0 off
                                                     (apply). FEC page, registers
0x1C4   RX_CTRL            link reset  0             [0] CUT_THROUGH: receive mode of this end,
                                                     0 store-and-forward, 1 cut-through (a
                                                     message may leave before its flit's CRC;
                                                     late poison). The two ends may differ.
                                                     LINK_STATUS[16] reports the mode in
                                                     effect. Cut-through page, registers
0x1C8   LP_IDLE_TIMER      apply       65536         planned (low-power page, not built):
                                                     [23:0] core cycles with no traffic queued
                                                     and nothing unacknowledged before the idle
                                                     timer requests the low-power state
                                                     (LP_CTRL.IDLE_EN); below 64 acts as 64
======  =================  ==========  ============  ============================================

TSTAB block: ``TS_TABLE[t]`` at 0x200 + 4t, t = 0..63, effect *wrap*, reset 0xFF:
[NUM_VCS-1:0] the VCs allowed in time slot t.

STATUS block
------------

Live values; lane-domain values are a snapshot at most a few hundred nanoseconds old.

======  ================  ======  ===================================================
offset  name              access  fields
======  ================  ======  ===================================================
0x400   LINK_STATUS       RO      [3:0] training state, [4] lanes up, [5] link-init done,
                                  [7:6] transmit width, [9:8] receive width
                                  (``width_e``), [15:12] cause of the last retrain
                                  (``retrain_cause_e``), [16] CUT_THROUGH: the receive
                                  mode in effect since the last link reset (RX_CTRL
                                  as latched then; 0 after the block reset)
0x404   LANE_STATUS       RO      [8:0] block lock per physical lane, [24:16] PRBS lock
0x408   LANE_FAILED       RO      [8:0] failed-lane set
0x40C   LINK_STICKY       RO      [0] transmit ready dropped after link up, [1] link taken
                                  down (both since the block reset)
0x410   TX_MAP            RO      [4l+3:4l] physical lane of logical lane l (transmit)
0x414   RX_MAP            RO      the same, receive
0x418   FAIL_REASON0      RO      [4p+3:4p] failure reason of physical lane p = 0..7
                                  (``lane_fail_e``)
0x41C   FAIL_REASON1      RO      [3:0] failure reason of physical lane 8
0x420   REPLAY_STATUS     RO      [15:0] unacknowledged flits, [31:16] last ACK round
                                  trip in lane cycles
0x424   FRAME_ERR         W1C     [v] VC v dropped a message on a framing error
0x428   FEC_STATUS        RO      [0] ACTIVE: FEC on in the current link, [1] OFFER: this
                                  end's offer latched at the last link reset, [2]
                                  FAR_OFFER: the far end's offer on the lanes in use (0
                                  before the first link up)
0x42C   LP_STATUS         RO      planned (low-power page, not built): [2:0] STATE
                                  (``lp_state_e``: 0 ACTIVE, 1 QUIESCE, 2 REQUEST,
                                  3 RESPOND, 4 ENTER, 5 IDLE, 6 EXIT), [6:4] LAST_EXIT
                                  (``lp_exit_e``: 0 NONE, 1 MSG, 2 SW, 3 FAR_SIG,
                                  4 SB_WAKE, 5 LINK_RESET), [10:8] LAST_REFUSAL
                                  (``lp_ref_e``: 0 none, 1 DISABLED, 2 TRAFFIC,
                                  3 NO_ANSWER, 4 RETRAIN, 5 SW), [11] REFUSAL_FAR (the
                                  far end's refusal), [13:12] LAST_ENTRY (0 none, 1 SW,
                                  2 IDLE, 3 FAR), [23:16] EPOCH
0x440   CREDIT_STATUS[v]  RO      [10:0] transmit credit available, [26:16] receive
                                  slots committed: the VC's slots in the receive
                                  buffer plus the credit granted and not yet
                                  received (saturating at 2047); the cap bounds only
                                  the second part
0x480   PRBS_ERR_CNT[p]   WC      [15:0] PRBS errors (wrong bits) of physical lane p,
                                  saturating; zero again after the lane's receive reset
                                  (block reset, a LOOPBACK change)
======  ================  ======  ===================================================

LINK_STATUS[15:12], the cause of the last retrain or link restart (``gys_pkg::retrain_cause_e``):
0 NONE (none since the block reset), 1 REPLAY (replay count reached), 2 LOCK_LOST (block lock
lost on a lane in use), 3 BIP (BIP errors over the threshold), 4 ALIGN_LOST, 5 WATCHDOG
(alignment watchdog), 6 FAR_TS1 (the far end sent TS1: it restarted), 7 SW (software retrain),
8 FORCE_FAIL (software failed a lane in use), 9 FAR_REQ (the far end asked to fail a lane in
use), 10 LINK_DISABLE, 11 CLEAR_FAILED, 12 RETURN (a failed lane came back: return to full
width), 13 FAR_FEC (the far end changed its FEC offer: link reset here, FEC page), 15
LANE_ENABLE (the enabled lanes changed at a link reset that kept the lanes up: LANE_ENABLE);
14 is not used. Planned (low-power page, not built): 14 LP_EXIT (the lanes train again to leave
the low-power state), and the training states 10 S_LP_EOT, 11 S_LP_IDLE and 12 S_LP_WAKE in
LINK_STATUS[3:0].

IRQ block
---------

Three level interrupts, each with four registers: RAW (W1C: a cause sets its bit and the bit
stays set until written 1), EN (RW, reset 0), STATUS (RO: RAW & EN) and SET (W1S). The output
``o_irq_err``, ``o_irq_link`` or ``o_irq_dbg`` is high while its STATUS is not zero. Causes from
the lane domain cross without loss.

======  ==============  ===========================================================
offset  name            causes (bit: cause)
======  ==============  ===========================================================
0x500   IRQ_ERR_*       0 CRC error, 1 sequence gap, 2 bad control flit, 3 bad slot
        (RAW, +4 EN,    code, 4 credit overrun at the receive check, 5 receive-buffer
        +8 STATUS,      overrun, 6 framing error, 7 received message too long,
        +0xC SET)       8 elastic-buffer error, 9 deskew overflow, 10 BIP error,
                        11 trace master SLVERR or DECERR, 12 sideband CRC error,
                        13 sideband down, 14 remote access failed, 15 replay timer
                        expiry, 16 link taken down, 17 far end's error interrupt,
                        18 FEC_UNC: uncorrectable FEC flits reached FEC_CTRL.UNC_THRESH
                        in a window (lane cause, ``fec_unc_irq``)
0x510   IRQ_LINK_*      0 link up, 1 link down (lanes up fell), 2 retrain, 3 lane
                        failure, 4 transmit ready dropped, 5 link taken down,
                        6 training-parameter mismatch, 7 far end's link interrupt,
                        8 LP (planned, low-power page, not built): the low-power
                        state was entered, or an exit from it completed
0x520   IRQ_DBG_*       0 trace trigger, 1 trace done, 2 drain done, 3 counter
                        overflow, 4 far end's debug interrupt
======  ==============  ===========================================================

INJ block
---------

======  ============  ======  ========  ======================================================
offset  name          access  reset     fields
======  ============  ======  ========  ======================================================
0x600   INJ_CTRL      RW      0         [3:0] kind (``inj_kind_e``: 0 flit CRC, 1 SEQ,
                                        2 drop a standalone ACK, 3 drop a NACK, 4 lane bit
                                        flip, 5 poison a message, 6 sideband CRC, 7 PRBS
                                        error, 8 FEC symbol errors; 9 to 15 inject nothing),
                                        [11:8] physical lane (kinds 4, 7), [22:16] bit of the
                                        66-bit word (kind 4), [26:24] VC (kind 5), [31] REPEAT
0x604   INJ_SPACING   RW      1024      [23:0] APB cycles between injections when REPEAT
                                        (values below 64 act as 64)
0x608   INJ_CMD       WO      --        [0] GO (one injection, or start repeating),
                                        [1] STOP
0x60C   INJ_COUNT     RO      0         [31:0] injections requested since reset
0x610   INJ_FEC       RW      0         kind 8 (``INJ_FEC_SYM``): [2:0] logical lane, [15:8]
                                        first lane byte, [20:16] number of bytes (0 acts as 1,
                                        above 16 as 16), [31:24] XOR value (0 acts as 0x01);
                                        sampled with each request (one-shot or every
                                        INJ_SPACING) and carried with it to gys_fec
======  ============  ======  ========  ======================================================

An injection acts on the next eligible item of its unit (the next data flit, standalone ACK,
NACK, transmitted block, message, sideband packet, flit in FEC mode); requests made while one is
pending merge. Kind 8 XORs the value into the bytes of the logical lane's part of the next flit
the FEC encoder takes (FEC page, encoder).
Each unit reports the injection done as an event (``EVT_INJ_*``), which the counters count.

DBG block (gys_dbg)
-------------------

======  ==================  ======  ========  ================================================
offset  name                access  reset     fields
======  ==================  ======  ========  ================================================
0x1000  DBG_CTRL            RW      1         [0] counters globally enabled, [1] FREEZE (the
                                              counters hold; events in the meantime are lost)
0x1004  DBG_CMD             WO      --        [0] clear all counters, [1] snapshot all
                                              counters, [2] clear the histogram, [3] arm the
                                              trace, [4] software trigger, [5] stop the trace
                                              (to idle), [6] start the drain, [7] resume the
                                              drain after an error, [8] abort the drain
0x1008  CNT_OVF0            W1C     0         [c] counter c (0..31) wrapped
0x100C  CNT_OVF1            W1C     0         [c-32] counter c (32..63) wrapped
0x1100  CNT_SEL[c]          RW      0         [8:0] event code, [16] enable; c = 0 ..
                                              NUM_COUNTERS-1 at 0x1100 + 4c
0x1200  CNT_VAL[c]          RO      0         at 0x1200 + 8c: [31:0] low word of the
                                              snapshot; at +4: [15:0] high 16 bits
0x1400  HIST_CFG            RW      0, 2      [15:0] base, [19:16] log2 bin width, [24] use
                                              the thresholds instead
0x1404  HIST_COUNT          RO      0         [31:0] samples (saturating)
0x1408  HIST_MIN            RO      0xFFFF    [15:0]
0x140C  HIST_MAX            RO      0         [15:0]
0x1410  HIST_LAST           RO      0         [15:0]
0x1414  HIST_SUM_LO/HI      RO      0         48-bit sum of samples: [31:0] at 0x1414,
                                              [15:0] at 0x1418
0x1440  HIST_BIN[i]         RO      0         [31:0] saturating count of bin i = 0..15
0x1480  HIST_THRESH[i]      RW      16(i+1)   [15:0] upper edge of bin i = 0..14
0x1600  TRACE_PRE           RW      depth/2   [15:0] entries kept before the trigger
0x1604  TRACE_POST          RW      depth/2   [15:0] entries captured after the trigger
0x1608  TRACE_MASK          RW      0x7FF     [g] capture events of trace group g, g = 0..10
                                              (10: FEC singletons); planned (low-power
                                              page, not built): g = 11, the low-power
                                              group, reset 0xFFF
0x160C  TRACE_TRIG          RW      0         [8:0] code, [24:16] code mask (1 = compare),
                                              [28] trigger on the code, [29] trigger on a
                                              counter threshold
0x1610  TRACE_TRIG_CNT      RW      0         [5:0] counter index for the threshold trigger
0x1614  TRACE_TRIG_THR_*    RW      0         48-bit threshold: [31:0] at 0x1614, [15:0] at
                                              0x1618
0x161C  TRACE_STATUS        RO      0         [1:0] state (0 idle, 1 armed, 2 triggered,
                                              3 done), [27:16] entries held, [31] ring wrapped
0x1620  TRACE_DROPPED       RO      0         [31:0] events lost at the capture FIFO
0x1624  TRACE_TRIG_IDX      RO      0         RAM index of the trigger entry
0x1628  TRACE_START_IDX     RO      0         RAM index of the oldest entry held
0x1700  DRAIN_BASE_LO/HI    RW      0         48-bit byte address of the ring in memory,
                                              16-byte aligned: [31:4] at 0x1700, [15:0] at
                                              0x1704
0x1708  DRAIN_SIZE          RW      0x1000    [23:4] ring size in bytes, whole 16-byte
                                              beats ([3:0] read as zero, so a written
                                              size is rounded down); 0 acts as 16
0x170C  DRAIN_CTRL          RW      16        [4:0] burst length in beats, 1..16
0x1710  DRAIN_WPTR          RO      0         [23:0] byte offset of the next write in the ring
0x1714  DRAIN_STATUS        RO      0         [0] busy, [1] stopped on an error, [2] done,
                                              [11:8] writes outstanding
0x1718  DRAIN_ERR_ADDR_*    RO      0         address of the first failed burst: [31:0] at
                                              0x1718, [15:0] at 0x171C
0x1720  DRAIN_ERR_RESP      RO      0         [1:0] its BRESP, [31] valid (cleared by start)
0x1724  DRAIN_SLVERR_CNT    RO      0         [31:0] SLVERR responses
0x1728  DRAIN_DECERR_CNT    RO      0         [31:0] DECERR responses
0x172C  DRAIN_BEATS         RO      0         [31:0] beats written with OKAY response
0x1800  LP_EXIT_TIME        RO      0         planned (low-power page, not built): [15:0]
                                              the last exit time, [31:16] the largest since
                                              the last counter clear (DBG_CMD[0]); lane
                                              cycles from the exit cause to lanes up at this
                                              end, saturating
======  ==================  ======  ========  ================================================

Counters are 48 bits; the snapshot latches all counters in one cycle, and CNT_VAL reads the
snapshot, so software reads a consistent set. A counter counts every occurrence of its event,
several in one cycle included; lane-domain events are counted without loss. The trace entry
format and the event groups are on the debug unit's page; the event codes are in the
specification's event table.

SB block (gys_sb)
-----------------

======  =================  ======  ========  ================================================
offset  name               access  reset     fields
======  =================  ======  ========  ================================================
0x2000  SB_CTRL            RW      8, 8, 1   [7:0] half period of the forwarded clock in core
                                             cycles (values below 4 act as 4), [15:8] retry
                                             limit, [16] enable
0x2004  SB_TIMEOUT         RW      4096      [23:0] retransmit timer, core cycles
0x2008  SB_STATUS          RO      0         [0] up (the far end answers), [1] training
                                             parameters mismatch, [2] far parameters valid,
                                             [11:8] packets outstanding
0x200C  SB_STICKY          W1C     0         [0] down (retry limit reached), [1] CRC error,
                                             [2] remote access timeout
0x2010  SB_TX_PKTS         RO      0         [31:0] packets sent (resends included)
0x2014  SB_RX_PKTS         RO      0         [31:0] CRC-good packets received
0x2018  SB_CRC_ERRS        RO      0         [31:0]
0x201C  SB_RETRIES         RO      0         [31:0]
0x2020  SB_LOCAL_PARAM     RO      --        [8:0] good lanes, [9] spare available, [11:10]
                                             width, [19:12] configuration identity, [20]
                                             ready (this end's training parameters)
0x2024  SB_FAR_PARAM       RO      0         the far end's, same fields
0x2028  SB_FAR_INTERVALS   RO      0         [15:0] far AM interval, [31:16] far SKIP interval
0x202C  SB_FAR_IRQ_ERR     RO      0         the far end's IRQ_ERR_RAW as last reported
0x2030  SB_FAR_IRQ_LINK    RO      0         the far end's IRQ_LINK_RAW
0x2034  SB_FAR_IRQ_DBG     RO      0         the far end's IRQ_DBG_RAW
0x2038  SB_REPAIR_CNT      RO      0         [15:0] repair requests sent, [31:16] received
0x203C  SB_RMT_TIMEOUT     RW      65535     [23:0] core cycles before a remote access fails
======  =================  ======  ========  ================================================

Internal register bus
---------------------

Inside the block, gys_regs reaches the registers of the core domain's other units (gys_dbg:
DBG block; gys_sb: SB block and the remote window) over a register bus in the core clock
(``gys_reg_pkg::reg_req_t``, ``reg_rsp_t``). A request is a single-cycle strobe ``req_valid``
with a ``reg_req_t``, given only to a target with no request outstanding; the target answers
with exactly one single-cycle ``rsp_valid`` with a ``reg_rsp_t`` one or more cycles later; it
answers ``err`` for an unmapped offset of its block and for a write to a RO register. The
remote window has its own port on gys_sb (``win_*``, same protocol, address with bit 15 set,
the window offset in bits 14:0), apart from the SB block's port: a window access waits for the
far end for up to the remote timeout, and on a shared port it would hold back a far-end access
to this end's SB block (see the register unit's page, remote accesses). gys_sb answers on
either port whatever the other has outstanding. The far
end's accesses arrive from gys_sb on the remote port of gys_regs (core clock): ``rmt_req_valid``
and ``rmt_req_ready`` (valid/ready, a ``reg_req_t`` with an address of this end in
0x0000-0x7FFF), answered in order by one ``rmt_rsp_valid`` strobe with a ``reg_rsp_t``, at most
one outstanding.

Top-level nets in ``gys_c2c`` between these units: ``evt_core`` (``gys_evt_pkg::evt_core_t``),
``evt_lane`` (``evt_lane_t``), ``ctx_lane`` (``trace_ctx_lane_t``), ``ctx_core``
(``trace_ctx_core_t``); ``dbg_req_valid``, ``dbg_req``, ``dbg_rsp_valid``, ``dbg_rsp`` (gys_regs
to gys_dbg); ``sb_req_valid``, ``sb_req``, ``sb_rsp_valid``, ``sb_rsp`` (gys_regs to gys_sb:
SB block); ``win_req_valid``, ``win_req``, ``win_rsp_valid``, ``win_rsp`` (gys_regs to gys_sb:
the remote window, a second target port of gys_sb); ``rmt_req_valid``, ``rmt_req_ready``,
``rmt_req``,
``rmt_rsp_valid``, ``rmt_rsp`` (gys_sb to gys_regs); ``dbg_irq`` (``dbg_irq_t``), ``sb_irq``
(``sb_irq_t``); ``irq_raw`` (``irq_vec_t``, gys_regs to gys_sb: this end's raw causes, reported
to the far end); ``sb_inj_crc`` (pulse, gys_regs to gys_sb).
