gys_sb: sideband
================

``gys_sb`` runs in the core clock. It is the sideband of the requirements: one data bit and a
forwarded clock each way, 64-bit packets with CRC-16-CCITT and their own retry, carrying
training parameters, repair requests, events and remote register reads and writes. The ports
are those of the interfaces page (gys_sb); this page gives the line format, the protocol and
the microarchitecture.

Files and hierarchy
-------------------

===========================  ===============================================================
File (rtl/sb/)               Content
===========================  ===============================================================
``gys_sb_pkg.sv``            packet fields, types, payload positions, flag, CRC step, events
``gys_sb.sv``                top: the units below, message arbitration, interrupt causes
``gys_sb_phy_tx.sv``         forwarded clock, framing, bit stuffing, bit-serial CRC
``gys_sb_phy_rx.sv``         synchronizers, edge detection, deframing, CRC check
``gys_sb_link.sv``           sequence numbers, acknowledge, window, retransmit timer, resync
``gys_sb_rmt.sv``            remote register access, requester and responder
``gys_sb_msg.sv``            training parameters, events, repair requests
``gys_sb_regs.sv``           SB register block (0x2000-0x20FF)
``sb.f``                     file list in compile order
===========================  ===============================================================

Parameters: ``NUM_LANES`` (2 to ``MAX_LANES``, checked at elaboration) and ``CFG_ID`` (the
configuration identity sent in the training parameters; it replaces the ``cfg_id`` field of
``i_local_param``). No RAM; about 1,400 flops (97 of them the event latches).

Line and timing
---------------

* Transmit: ``o_sb_clk`` is the core clock divided by 2H, H = ``SB_CTRL[7:0]`` (reset 8; values
  below 4 act as 4), from a flop. A bit starts at each falling edge of ``o_sb_clk``:
  ``o_sb_data`` (also a flop) changes in the same core cycle as the falling edge, H core cycles
  before the rising edge at which the receiver takes the bit. One bit lasts 2H core cycles
  (32 ns at the reset value, 16 ns at H = 4).
* Receive: ``i_sb_clk`` and ``i_sb_data`` pass one two-stage ``gys_sync`` (two bits); a rising
  edge of the synchronized clock (synchronized clock high, its previous value low) samples the
  synchronized data.
* Crossing argument: the two pins are asynchronous to this end's clock, but they are treated as
  levels that hold still for many cycles. Data changes only at the far end's falling clock
  edge, H far-end core cycles (at least 4, 8 ns) before and after the rising edge. Through the
  same two-stage synchronizer, the clock's rising edge and the data it qualifies are each seen
  with one cycle of uncertainty, so the sampled data bit was stable for at least H - 2 cycles
  on both sides of the sample. A metastable first stage resolves within the second; a clock
  edge resolved one cycle late only moves the sample, never onto a data change. The condition
  is that a half period of the forwarded clock covers at least 3 core cycles of the receiver:
  with H >= 4 and core clocks of the two dies within a few percent this always holds. No
  signal of the far end's clock domain is used other than through the synchronizer, and all
  flops run on ``i_clk``: the sideband adds no clock domain.
* Clock-line glitches or a missed edge add or drop a bit; the frame then fails its CRC or
  aborts, and the packet is resent.
* ``SB_CTRL.ENABLE`` low holds ``o_sb_clk`` low and ``o_sb_data`` high, ignores the receive
  pins and holds the protocol in resync (window emptied). The two ends may run different H.

Framing
-------

* Idle: the line is 1.
* Frame: the flag ``0x7E`` (0111 1110), then the 64 packet bits most significant first. Inside
  the packet a 0 is inserted after every five consecutive 1s (packet bits only, the last ones
  included); the flag and the inserted 0s are not packet bits. A packet therefore takes 8 + 64
  + s bit periods, s = 0 to 12 stuffed bits (about 75 bit periods, 1,200 core cycles at the
  reset value).
* A packet follows the previous one directly (its flag starts at the next bit) or after at least
  7 idle 1s. A run of 1 to 6 idle 1s could join the 1s at the end of the previous packet and
  the flag's leading 0 into a false flag; the transmitter never sends one.
* Receiver: the last 8 bits equal to the flag start a frame, in any state (after a reset, an
  error or a glitch, the next flag finds the next packet). In a frame, a 0 after five 1s is
  dropped; a sixth 1 aborts the frame (six 1s never occur inside a stuffed packet). After 64
  kept bits the frame ends and the CRC is checked. An aborted frame and a bad CRC both count as
  a CRC error (``SB_CRC_ERRS``, ``SB_STICKY.CRC``, the ``crc_err`` event and interrupt cause); a
  line stuck at 1 aborts at most one frame, a line stuck at 0 fails at most one CRC, then
  nothing starts.

Packet format and CRC
---------------------

=========  ======  ==============================================================
bits       field   meaning
=========  ======  ==============================================================
[63:60]    TYPE    packet type (table below)
[59:57]    SEQ     sequence number, modulo 8 (sequenced types only, else 0)
[56:54]    ACK     next sequence number expected from the far end (cumulative)
[53:16]    PAY     payload, 38 bits, by type
[15:0]     CRC     CRC-16-CCITT over bits [63:16]
=========  ======  ==============================================================

CRC: polynomial x^16 + x^12 + x^5 + 1 (0x1021), register preset 0xFFFF, bits [63:16] shifted
in most significant first (the order they are sent), no reflection, no final XOR (the
parameters known as CRC-16/CCITT-FALSE; over the ASCII bytes "123456789" it gives 0x29B1). The
register after the 48 bits is sent most significant bit first as [15:0]. The receiver runs the
same register over all 64 bits and accepts a remainder of zero. Examples (bits [63:16] ->
CRC): 0x123456789ABC -> 0xA840; 0x000000000000 -> 0x0E10; a SYNC with R = 1, 0x100000000001
-> 0x04B5. Injection (``i_inj_crc``) inverts bit 0 of the CRC of the next packet sent.

============  ======  ====  ===============================================================
type          value   seq   payload
============  ======  ====  ===============================================================
ACK           0       no    none (acknowledge only)
SYNC          1       no    [0] R: the far end restarts its own sequence too
SYNC_ACK      2       no    none (answer to SYNC)
(reserved)    3       no    ignored
KEEPALIVE     4       yes   none
PARAM0        5       yes   [8:0] good lanes, [9] spare available, [11:10] width, [19:12]
                            configuration identity, [20] ready, [21] request (send yours)
PARAM1        6       yes   [15:0] AM interval, [31:16] SKIP interval; completes the set
REPAIR        7       yes   [3:0] the receiver's transmit physical lane that failed here,
                            [11:4] the sender's lane-state generation (gys_train)
REPAIR_ACK    8       yes   [3:0] lane of the repair request delivered
EVENT         9       yes   [30:0] ``irq_vec_t`` of the sender ([17:0] err, [25:18] link,
                            [30:26] dbg): its raw causes ORed with its latched rises
RD_REQ        10      yes   [3:0] tag, [16:4] word address (byte address bits 14:2)
WR_REQ        11      yes   [3:0] tag, [16:4] word address, [20:17] byte enables
WR_DATA       12      yes   [3:0] tag, [35:4] write data; follows its WR_REQ
RD_RSP        13      yes   [3:0] tag, [4] err, [36:5] read data (zero with err)
WR_ACK        14      yes   [3:0] tag, [4] err
(reserved)    15      yes   acknowledged, otherwise ignored (planned: LP_WAKE, [7:0] LP
                            epoch; Low-power link state page, not built)
============  ======  ====  ===============================================================

Unused payload bits are sent as zero and ignored. A write takes two packets because address,
byte enables and data (49 bits) exceed the payload; the two are sent back to back and the
receiver joins them by tag (a WR_DATA whose tag does not match the held WR_REQ is dropped).

Retry protocol (gys_sb_link)
----------------------------

* Window: at most ``WIN`` = 4 sequenced packets outstanding (half the sequence space, so that
  every received number is either inside the receive window or a duplicate). Remote accesses,
  their answers, events, parameters and repair requests share the window, so none waits for
  another's round trip.
* Every packet but SYNC and SYNC_ACK carries ACK; a received ACK field between the oldest
  outstanding and the next unsent number moves the window. An acknowledge with no packet to
  carry it waits ``SB_TIMEOUT``/16 core cycles for one (typically the answer to a remote access
  just received), then goes as an ACK packet. ACK packets are not sequenced and not
  acknowledged.
* Receiver (selective repeat): a CRC-good sequenced packet whose number is within four of the
  next expected is kept in its reorder slot (one per window position); a number already held or
  already delivered is a duplicate (``sb_dup`` event), discarded and acknowledged again. Slots
  are delivered to the units in sequence order, one per cycle.
* Retransmit timer: ``SB_TIMEOUT`` core cycles (reset 4096). It runs while sent packets are
  unacknowledged, restarts when the acknowledge advances and when any sequenced packet finishes
  sending. On expiry (``sb_timeout`` event) the oldest outstanding packet is resent
  (``sb_retry`` event, ``SB_RETRIES``); resends without progress are counted. The timer must
  exceed the round trip: two far-end packet times plus the acknowledge hold, about
  2 x 87 x 2H_far + ``SB_TIMEOUT``/16 + 100 core cycles (3,100 at H = 8, the reset value of
  4096 fits H up to 10).
* Down: a timeout after ``SB_CTRL[15:8]`` (reset 8) resends without progress sets
  ``SB_STICKY.DOWN``, the ``down`` interrupt cause and event, empties the window and starts a
  resync. A remote access outstanding then fails with err; new window accesses fail at once
  while the sideband is not up; repair reports are not sent (the in-band retrain repairs).
* Resync: after the block reset, ``SB_CTRL.ENABLE`` rising or down, this end sends SYNC every
  ``SB_TIMEOUT`` cycles until a SYNC_ACK arrives (the keepalive of a dead link); then its
  sequence restarts at 0 and ``SB_STATUS.UP`` is set. A SYNC received resets this end's receive
  sequence and reorder slots and is answered by SYNC_ACK; with R = 1 (sent after a reset or
  enable, when the sender's receive state is new) this end resynchronizes its own direction
  too. Recovery after a stuck line therefore needs no software: the first SYNC that gets
  through restores the sideband. From the block reset (or ``SB_CTRL.ENABLE`` low) until the
  first SYNC arrives the receiver drops every sequenced packet unseen and unacknowledged: its
  numbering is unknown, and a packet sent before a reset of either end is never delivered
  after it.
* Keepalive: in RUN, a window left empty for ``SB_TIMEOUT`` cycles sends a KEEPALIVE, so a far
  end that stops answering is found within (limit + 1) timer periods even without traffic.

Remote register access (gys_sb_rmt)
-----------------------------------

* Requester: a REMOTE-window request (``i_win_*``, 0x8000 + X) gets a new 4-bit tag and is
  sent as RD_REQ, or WR_REQ then WR_DATA. It completes (``o_win_rsp_*``) when the RD_RSP or
  WR_ACK with its tag arrives, with the far end's data and err. It fails with err at once when
  the sideband is not up, when it goes down during the access, and after ``SB_RMT_TIMEOUT``
  core cycles (reset 65535; ``SB_STICKY.RMT_TMO``). Every err answer pulses the ``rmt_err``
  cause. A late answer carries a stale tag and is dropped. One access at a time, so accesses
  complete in order. An access that failed may still have been done at the far end.
* Responder: far-end requests are queued (two entries), given to gys_regs one at a time
  (``o_rmt_req_*``, ``sb_rmt_req`` event) and answered with the request's tag. Answers go
  before this end's own request into the window, and the responder never waits for the
  requester, so both ends may access each other's window at the same time. A request arriving
  at a full queue (only possible when the far end's accesses time out back to back) is dropped
  and its requester times out.

Parameters, events, repair (gys_sb_msg)
---------------------------------------

* Parameters: ``i_local_param`` (the core-domain copy) goes out as PARAM0 then PARAM1 at every
  protocol start (with the request bit), whenever it differs from the set last sent, and when
  the far end's PARAM0 asks. The far end's set is applied whole at PARAM1: ``o_far_param``,
  ``o_far_param_valid`` (one pulse per set), ``SB_STATUS.FAR_VALID``, ``SB_FAR_PARAM``,
  ``SB_FAR_INTERVALS``. Mismatch (``SB_STATUS[1]``): the far set is valid and its configuration
  identity, AM interval or SKIP interval differs from this end's; its rise pulses the
  ``param_mismatch`` cause.
* Events: an EVENT carries ``i_irq_raw`` (this end's interrupt RAW registers) ORed with the
  latched rises. Every rise of a bit of ``i_irq_raw`` (high in a cycle after a cycle low) is
  latched, so a cause that rises and is cleared between two EVENTs is still sent. An EVENT is
  built (entered into the window) at every protocol start, whenever the value to send differs
  from the value last sent, and whenever a rise is latched; one EVENT is in the window at a
  time, so a change made while one is unacknowledged waits one round trip for it.

  Latch and acknowledge. The rises latched when an EVENT is built, and a rise in that very
  cycle (carried through ``i_irq_raw``), move to a second set, the rises in flight; later rises
  gather in the latch again. The EVENT is acknowledged when the link's cumulative acknowledge
  moves the window past its sequence number (gys_sb_link's ``o_base`` passing the number it
  was given, checked every cycle; the number cannot be given again before four more messages
  enter the window). The acknowledge clears the rises in flight only. Race: a cause that rises
  again after its EVENT was built is in the latch, not in flight, so the acknowledge of that
  EVENT does not clear it, and it forces the next EVENT even when that carries the same value.
  Retry: the EVENT is resent by the window like every sequenced packet (timeout, selective
  repeat; ``SB_TIMEOUT``). When the window is emptied (down, resync, disable) the rises in
  flight return to the latch, and the EVENT of the next protocol start carries them, with the
  rises latched while the sideband was down.

  So every rising edge is carried by at least one EVENT built in or after its rise cycle and
  acknowledged by the far end, however short the cause and however many resends it takes; a
  cause that stays high is sent once and not again, and a latched rise of a cause already low is
  followed by an EVENT with it low once the first is acknowledged. Two rises of one cause within
  one round trip reach the far end as one high level (its value shows no low between them), as
  RAW itself records several causes of one bit as one interrupt.
* Far end's events: the far end's value is ``o_far_irq_raw`` and ``SB_FAR_IRQ_*``; a rise of
  any of its err, link or dbg bits other than its own far-end bits (err 17, link 7, dbg 4, so
  that the ends do not echo each other) pulses ``far_err``, ``far_link`` or ``far_dbg``.
* Repair: an ``i_fail_report_*`` while up is queued (four entries) and sent as REPAIR
  (``sb_repair_tx``, ``SB_REPAIR_CNT[15:0]``) with the lane and the generation of the
  requesting end's gys_train; a REPAIR received gives ``o_far_fail_*`` (lane and generation,
  gys_train ignores a request older than the far end's last TS) one cycle later
  (``sb_repair_rx``, ``SB_REPAIR_CNT[31:16]``) and is answered by REPAIR_ACK (two answers close
  together may merge into one; the REPAIR_ACK is informational, the sequence
  acknowledge already confirms delivery). A report while the sideband is down is dropped: the
  in-band retrain of gys_train repairs the lane. A REPAIR shares the window and the line with
  the other messages, in order: at the reset divider (H = 8) a packet takes about 2.7 us on
  the line, so a request queued behind a full window reaches the far end up to about 14 us
  after the report, normally after the in-band retrain (about 1 us) has already taken the
  lane out at both ends; the far end then finds the lane failed and nothing changes.

Figures
-------

From the unit bench (``dv/unit/sb``, SOCKET, 300 ppm between the two core clocks):

==========================================================  ==================================
figure                                                      measured
==========================================================  ==================================
remote read latency, H = 4 (min / avg / max)                1,175 / 1,197 / 1,407 core cycles
remote read latency, H = 8, reset value                     2,320 / 2,366 / 3,303 core cycles
remote reads, one way, H = 4 / H = 8                        417 / 211 per ms (500 MHz core)
remote reads, both ways at once, H = 4 / H = 8              401 / 204 per ms each way
access met by an injected CRC error (H = 4, timer 4096)     up to 15,840 core cycles
stuck line released to both ends up (H = 4)                 1,479 to 2,015 core cycles
far end out of reset to this end up                         about 4,100 core cycles
==========================================================  ==================================

A read costs two packet times (request, answer) plus the far end's register access; the
window does not speed up one requester, whose accesses are one at a time, but keeps the two
directions and the other messages from waiting on each other.
