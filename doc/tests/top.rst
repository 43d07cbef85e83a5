Top level
=========

Bench ``dv/top/c2c``: two ``gys_c2c`` instances, A and B, back to back through a lane model
(``c2c_lane_channel``) per direction. The two ends' lane clocks are 200 ppm apart, their core
clocks 100 ppm apart; each receive lane runs on the clock recovered from the far end's transmit
lane clock, so each end's elastic buffers see the 200 ppm. The lane model gives each lane a bit
delay (skew), a common channel delay, pair inversion, random bit errors at a rate, one-shot bit
flips (anywhere, or in the payload of the next data block) and lane death (garbage, no signal
detect). The PHY's transmit ready is driven per direction. On request it records every non-null
control flit entering it (KIND, ACK, the credit counts, SEEN and EPOCH, decoded from the flit's
first four blocks) and the lane cycles at which the copies of one data flit (by SEQ) enter.

Environment (``dv/env``, plain classes):

* ``c2c_vc_driver`` per end: ingress, one process per VC, random valid gaps, sizes 16 to 80
  bytes, poison; a message is handed to the model when its last beat is accepted. Messages come
  from the plain random feeder or from constrained-random streams (``c2c_msg_stream``).
* ``c2c_vc_monitor`` per end: egress with random TREADY per VC; checks the beat rules (full
  beats but the last, TKEEP in whole 16-byte groups from byte 0, TUSER only with TLAST) and
  rebuilds each message.
* ``c2c_ref_model``: written from the specification. Per direction and VC the messages that
  must come out, in order and each exactly once; the slots each VC consumed (so the credit
  balance at quiescence); the NACK and replay counts of the errors a test injects; latency
  samples; cover points of the delivered traffic (VC x size x poison). In its lossy mode (the
  link-reset tests) a message accepted before a given time may be lost whole, or ended by an
  abort beat or delivered poisoned with its first slots only; a delivered message must still be
  one message of its VC, whole and in order, and the lost ones are counted.
* ``c2c_env``: block reset of both ends (monitors stop at once, drivers keep their handshakes
  until the reset has reached the design), bring-up, traffic, drain, final checks.

Checks in every test:

* every message delivered exactly once, in order per VC, bytes, length and poison exact; sent
  and delivered counts equal per VC and direction;
* at quiescence, per VC and direction, the sender's available credit equals the receiver's
  cumulative grant minus the slots the model counted;
* replays: with no error injected no NACK, no replay and no duplicate (a design that replays
  every flit fails although it delivers the right data); with CRC errors injected one NACK and
  one replay run per error, exactly; with random bit errors or a lane death at least one
  replay (bit errors), some CRC errors (bit errors), and no replay run without a NACK, a timer
  expiry or a retrain to answer;
* all RTL assertions (enabled once every domain's reset synchronizer holds its reset);
* a cycle watchdog.

==================  ========================================================  ======================
Test                What                                                      Figure
==================  ========================================================  ======================
linkup              link up from reset, random skew, one inverted pair per    lane cycles to link up
                    direction, 200 ppm; traffic both ways
latency             one 80-byte message at a time on an idle, zero-delay      worst of each sweep
                    link, A to B: 128 core-cycle offsets against the flit     at most 60 core
                    grid and the two clocks (100 lane cycles), then 9 around  cycles (SOCKET);
                    an AM and 9 around a SKIP (one core cycle apart); then    minimum, mean,
                    at SOCKET the same sweep B to A (B's clocks set the       maximum of each
                    grid); with ``+lat_stages`` the bench's stage monitor     direction
                    splits each A-to-B message into seven stages              (``_b_to_a``) and
                    (architecture, latency budget)                            the stage ranges
throughput          both directions, all VCs, 80-byte messages, saturated     at least 0.68 msg per
                                                                              lane cycle (SOCKET)
one_vc              one VC, 160-lane-cycle round trip, 64-byte then 80-byte   0.68 (SOCKET), and
                    messages                                                  against 0.64
random              constrained-random streams (sizes, VC mix, poison, gaps)  --
                    and random backpressure
reset               block reset of both ends under traffic, then exact        --
                    traffic
crc_error           full load, four payload bit flips per direction, spaced   exact NACK and replay
                    so each opens its own episode                             counts
ber                 full load, random bit errors on every active lane         bits flipped
lane_death          full load, one active lane of one direction dies          lane cycles to link up
                                                                              again
degrade             full load; lanes of one direction die step by step:       lane cycles from each
                    SOCKET x8 on the spare, x4, x2, x1; TESTCHIP x2 on the    death to link up,
                    spare, x1; both ends' width checked at each step          against 8192
degrade_status      as degrade, and after each step both ends' LINK_STATUS    as degrade (TESTCHIP,
                    must give the new width in TX_WIDTH and RX_WIDTH          seed 1 only)
width_return        two lanes die (spare, then a narrower width), then heal:  lane cycles from the
                    the link must return to full width by itself              heal to full width
join_late_within    a lane's signal and lock arrive 1500 lane cycles after    lane cycles to link up
                    reset, within the join hold: full width, no lane failed
join_late_beyond    the same at 6500 lane cycles, beyond the join hold: link  lane cycles to link up
                    up on the spare, the late lane failed at the receiver
am_watchdog         every AM of one lane corrupted until the alignment        lane cycles to link up
                    watchdog restarts the lanes, then good: full width
am_watchdog_stuck   every AM of one lane corrupted for good: link up without  lane cycles to link up
                    that lane, on the spare, the lane failed at the receiver
                    with reason ALIGN (named by the watchdog)
am_biterr           full load both ways, AM interval 256 (forced), a word of  lane cycles from the
                    channel delay; wire bit errors in chosen AMs from A to    fourth failed check
                    B, each AM block time followed by two clean AMs: one      to link up; AM block
                    pattern bit (both descrambled copies in the next flit),   times whose copies
                    one BIP-8 bit, two and three failed checks in a row on    reach the next flit
                    one lane, every lane in one check, one header bit (00 or
                    11): no retrain, no training on the wire, B's CRC errors,
                    NACKs and A's replay runs exactly as the receiver view
                    predicts from the flits the copies hit (one CRC error and
                    one episode each, also counted by the test from the
                    masks); then four failed checks in a row on one lane
                    (errors inside the AM): the link goes down, one retrain
                    at each end, back at full width with no lane failed,
                    traffic resumes; nothing lost or duplicated; AM_BAD and
                    BIP_ERR of every logical lane and B's ALIGN_LOST as the
                    lane model predicts (counter check)
am_biterr_fec       the same with ``+fec=1``: in the several-lanes check one  as am_biterr
                    lane's copies reach the next flit, the others' stay in
                    their AMs; every flit hit corrected by the reference
                    decoder, no CRC error, NACK or replay in the first phase
nack_in_replay      per direction: SEQ S lost twice (replay timer), then the  NACKs received during
                    replayed S+1 corrupted: its NACK arrives during the       a replay run
                    timer's replay; exact NACK, expiry and replay counts
death_in_replay     a data flit corrupted, then a lane in use dies inside     lane cycles to link up
                    the replay run that answers it
seq_wrap            over 2048 data flits per direction, flits corrupted mid-  data flits, replay
                    period and just before each SEQ wrap; exact NACK and      runs across a wrap
                    replay counts and credit balance
skip_at_am          AM and SKIP intervals 32 (forced), whole-block skews;     SKIPs in another
                    SKIPs deleted by the elastic buffer in another lane's AM  lane's AM block,
                    block time are counted, at least one                      deleted
am_far              AM_INTERVAL 256 at A, 2048 at B (APB, link reset by       lane cycles to link
                    LINK_DISABLE at both ends), then full load for 30,000     up, retrains under
                    lane cycles: no retrain at either end, nothing lost       load (none)
clear_race          full load, sideband up, a lane of A failed by FORCE_FAIL  lane cycles until
                    each time: (1) A's CLEAR_FAILED with B's SW_RETRAIN at    both ends have no
                    once, (2) CLEAR_FAILED 150 lane cycles after the          failed lane at full
                    failure, A's repair request delivered to B after it       width; delivery of
                    (polled, required): both ends end with no failed lane,    the stale request
                    at full width, nothing lost or duplicated
far_reset           sideband up; B's traffic drained, then a block reset of   relink lane cycles;
                    end A alone under A's traffic: B's lanes all lose lock;   repair requests
                    no repair request sent by B nor received by A, both ends  sent by B, received
                    up at full width with no failed lane; traffic after the   by A (none)
                    relink delivered exactly (what the reset clears as in
                    ``reset``, both monitors muted 3,000 lane cycles)
far_reset_stagger   as far_reset, A's transmit lanes going down one by one,   as far_reset
                    6 lane cycles apart in a random order, A's reset 4,000
                    lane cycles after the last (lanes back while A is in
                    reset): B's lanes lose lock apart, still no repair
                    request (the lost-link hold)
link_disable        traffic on every VC both ways, 1 to 5 slots; A's          messages sent,
                    LINK_DISABLE set, 1,500 lane cycles later cleared (A,     delivered, lost per
                    then B, take a link reset): every delivered message is    direction; EPOCHs
                    exactly one message sent on its VC, whole and in order,
                    none twice (two messages delivered as one fail); a
                    message accepted before the relink may be lost whole, or
                    ended by an abort beat or a poisoned part of it; every
                    message accepted after the relink arrives; at the first
                    quiet point the slots each sender consumed in the new
                    link lie between those accepted since the relink and
                    those not delivered before the disable, then the credit
                    balance is exact; the EPOCH of each end's handshakes
                    differs from the one before
link_disable_idle   six rounds on an idle link still sending CK_INIT with     per round: the delay,
                    SEEN 1 (after the bring-up, or a LINK_DISABLE pulse of    lane cycles to done,
                    both ends together): A's LINK_DISABLE set, 100 to 700     SEEN 0 flits after it
                    lane cycles later cleared; once both ends read            (none)
                    LINK_STATUS lanes up and link-init done, four messages
                    at each end: all delivered, and after that no CK_INIT
                    with SEEN 0 enters either channel and the link stays up
                    (no further link reset)
block_reset_idle    as link_disable_idle, a block reset of A alone held for   as link_disable_idle
                    the delay in place of the disable
init_credit         500 slots on one VC from B to A, quiet; B's LINK_DISABLE  first counts after the
                    set, 1,500 lane cycles later cleared: A retrains and      link reset
                    takes a link reset with its lanes up; every non-null
                    control flit each end sends from its first CK_INIT after
                    the disable (decoded at the channel) carries ACK_NONE
                    and credit counts of the new link: at most what the far
                    buffer holds at first, then forward only
retrain_counts      traffic on every VC both ways; six SW_RETRAINs at A at    lane cycles to link up
                    random phases: TX_DATA, REPLAY_FLIT, REPLAY, TX_CTRL,     after each retrain;
                    NACK_SENT (planned first) and every other transmit count  wire counts
                    of both ends exactly as the lane models counted the
                    flits on the lanes (no lower bounds)
crc_loss            x8, no skew, channel 50 lane cycles each way between the  loss, lane cycles from
                    pins (round trip 100); 80-byte messages on every VC from  the corrupted flit's
                    A to B at full load; clean, error, clean windows of       first sending to its
                    2,500 lane cycles, one data flit's header corrupted in    replay at A's pins;
                    the second: loss = shortfall against the clean rate; one  the loop's steps from
                    NACK, one replay; at SOCKET at most 140 lane cycles. The  that sending, the far
                    seed does not move the error in the flit grid (the run    grid phase, the AMs
                    is the same but for the VC draws): ``+crc_loss_wait=N``   and SKIPs in the loop
                    (0 by default) starts the windows N lane cycles later,    and in A's windows
                    which moves B's flit grid one lane cycle against A's per
                    5,000 lane cycles (0 to 20,000 cover the grid at x8)
==================  ========================================================  ======================

The lane model descrambles each lane's stream as it enters (the far end's transmit words are
block-aligned), so it can corrupt every AM of a lane, the data flit of a given SEQ in its
original and in its replays, or a NACK flit, always in a single block (a data flit: scrambled
payload bit 0 or 5; an AM: bits 0 to 2, nine wrong type and pattern bits, beyond the damaged-AM
tolerance of six, so the receiver sees no AM: the descrambler's copies fall 39 and 58 bits later
in the same block). It also marks the AM and SKIP blocks as they leave, so the bench counts the
SKIPs that leave in another lane's AM block time and that the receiving elastic buffer then
deletes.

For ``am_biterr`` the lane model takes one mask of wire bits per AM entering a lane
(``am_err_q``: header bits and scrambled payload bits) and places it one block late, once the
next block is known to be a flit block, in the word still inside the channel (an AM followed by
a SKIP keeps its mask for the lane's next AM, on every lane alike). From the mask it predicts,
from the lane format page alone: the AM's wrong bits and those of the next block through a
descrambler of the error stream; a damaged AM (header not the data header, at most
``AM_TOL_BITS`` = 6 of the 40 type and pattern bits wrong) or a good AM naming another lane or
width fails the check (one AM_BAD on the AM's logical lane); more wrong bits lose the AM and the
alignment; the fourth failed check in a row on a lane loses the alignment; the BIP-8 fields
against the BIP-8 of the copies in the interval's data blocks (one BIP_ERR when any position
disagrees); the flit that starts after the AM is hit when a copy reaches it (plain mode: a CRC
error in the receiver view; FEC mode: the copies go into the flit's error pattern for the
reference decoder).

The join hold and the alignment watchdog are those of OpenFibre: User Guide (SpaceFibre node
core), section 10, as the training page of the specification restates them.

Tuning values other than the reset values (AM and SKIP intervals 32 in ``skip_at_am``, which
put every SKIP in the block time right after an AM; a watchdog of 8192
at SOCKET in ``am_watchdog``) are forced onto both ends' lane tuning values by the bench
(``c2c_tune_if``), not written through the registers. The join hold (4096) and the watchdog
at TESTCHIP (65536) are the reset values.

Checks added with these tests:

* the model predicts replay-timer expiries where the test causes them (``nack_in_replay``):
  replay runs = NACKs + expiries, each exact;
* every lane cycle, no sender holds more credit for a VC than the far receive buffer holds (in
  slots, at most 1023): ``check_credit_bound`` of the model, in every test;
* each lane step: both ends at the widest width the live lanes allow, link up again within the
  8192-lane-cycle target, and traffic delivered after it;
* the race tests fail when the race did not happen (no NACK received during a replay run, fewer
  than two replay runs across a SEQ wrap, the replay run over before the lane died, no SKIP
  deleted in another lane's AM block time).

Stimulus: ``c2c_msg_stream`` draws a stream's length, size range, VC mix, poison rate and valid
gaps with ``randomize()`` under constraints, and its messages with ``$urandom`` in
``post_randomize`` (one ``randomize()`` per stream). The ``random`` test and the traffic queued
before link up in ``join_late_*`` and ``am_watchdog*`` come from such streams; the long tests
keep the plain random feeder (``keep_fed``), whose cost per message is lower.

Coverage: the covergroups of ``c2c_cov_if`` (sampled by ``c2c_coverage``): delivered messages
(direction, VC, size in slots, poison, and the cross VC x size x poison), flit types on logical
lane 0 (data flits by slots used, each control-flit kind), replay causes (NACK, timer,
retrain), lane events with the width after them (death, spare in use, degrade, return to full
width, late join, late lane missed, watchdog) and the races (NACK in replay, replay across a
SEQ wrap, death in replay, SKIP deleted at an AM, and the retrain of ``dbg_race`` that starts
with bursts of the trace drain in flight while the memory answers SLVERR). The bench is built with
``--coverage-user`` (``dv/top/c2c/vflags``); each run writes its coverage file
(``+verilator+coverage+file+`` in the ``runs`` lines) and ``dv/bin/cover_report`` merges them
with ``verilator_coverage`` and lists every bin with its count, failing when a file or a
covergroup's bins are missing; ``make coverage`` (``dv/bin/cov_report``) also fails on a bin not
hit. The model's own count of VC x size x poison stays as a
cross-check (``cover_bins_vc_size_poison``).

Figures are printed as ``MEASURED c2c_<test> ...`` lines and collected by ``make test``; the README
gives them. Runs: ``dv/top/c2c/runs``: in ``make test`` every test once at SOCKET (seed 1) and on
seeds 1 to 3 at TESTCHIP; in ``make regress`` also SOCKET seeds 2 and 3, both configurations on
seeds 7 and 8, and the ``+counters`` variants on seeds 4 to 6 (:doc:`../test_plan`, Run sets).

Register, debug and sideband verification
-----------------------------------------

Agents (``dv/env/apb``, ``dv/env/axi``, ``dv/env/sb``, ``dv/env/dbg``), written from the register
map (``doc/registers.rst``), the event list (``doc/spec/events.rst``) and the units' pages:

* ``c2c_apb_driver`` per end: APB4 requester with random idle cycles and back-to-back transfers,
  random address and data while PSEL is low; an access that waits too long fails the test.
* ``c2c_apb_monitor`` per end: APB4 protocol checks (PENABLE only after a setup phase, controls
  and write data stable while PREADY is low, PSLVERR only with PREADY, known PREADY, PSLVERR and
  read data at completion, no wait state in the GEN, TUNE, TSTAB and INJ blocks); its transfer
  and error counts are compared with the driver's.
* ``c2c_reg_model`` and ``c2c_reg_agent`` per end: every register of the map with reset value,
  access type and masks for the configuration; predicts every read that is not a live value,
  PSLVERR on unmapped addresses and RO writes, LAST_ACCESS, APPLY_STATUS and INJ_COUNT; the
  remote window is checked against the far end's model.
* ``c2c_axi_mem_slave`` per end: AXI4 write slave with a byte memory on the trace master, random
  AW, W and B backpressure, SLVERR and DECERR by address range, protocol checks (VALID held with
  a stable payload, AWSIZE of the 128-bit bus, INCR, 16-byte aligned bursts within 4 KB, WLAST on
  the AWLEN-th beat, whole-beat WSTRB, data before or after its address) and a log of every
  burst.
* ``c2c_sb_channel`` per direction in the bench: board delay, random or one-shot data bit
  errors (a whole bit, between two falling edges of the forwarded clock), a stuck line.
* ``c2c_sb_monitor`` per direction, on the wires as sent and as received: the receiver rules of
  the sideband's page (flag, bit stuffing, abort on six 1s, 64 bits) and its own bit-serial
  CRC-16-CCITT, checked at start against the page's check values; the sideband tests compare
  SB_TX_PKTS, SB_RX_PKTS and SB_CRC_ERRS with the frames it decoded.
* ``c2c_cnt_check`` in every test but those listed under "Counters" below (``+nocounters``
  turns it off): after each block reset of both ends, with the PHYs' transmit ready still low
  (no flit sent yet), every counter of both ends is programmed (CNT_SEL) and cleared; at the
  end of the test a snapshot (DBG_CMD) is compared with the bench's predictions, taken from the
  reference model, the register agents and the lane models' link-layer view (below), and for
  the test's own events from its stimulus and the sideband monitors. Both ends are programmed
  and read at once, with back-to-back APB transfers. Its parts, one class per file in
  ``dv/env/dbg``: ``c2c_cnt_plan`` (the events of each test and their codes),
  ``c2c_cnt_wire`` (the lane models' view and the flits in flight), ``c2c_cnt_predict`` (the
  link-layer predictions), ``c2c_cnt_expect`` (the tests' own events), ``c2c_cnt_check``
  (programming, readout and compare); ``c2c_cnt_types`` holds their shared types. A test that
  a block reset divides compares its own events before the reset as well
  (``cnt_own_check``).
* Link-layer view of each lane model (``c2c_lane_if``): from the flit headers it sees entering
  the channel it counts, per direction, the control flits by kind, the data flits, those with
  the next new SEQ (the others are resends), the replay runs (a data flit whose SEQ does not
  follow the last one's), and the retrains (the lane carrying logical lane 0 leaving data
  mode), telling a link reset (CK_INIT next, SEQ from 0) from a retrain (CK_RESYNC next). It
  applies the receiver of the specification (protocol page, Receiver) to those flits and to its
  own header corruptions: accepted data flits, CRC errors, sequence gaps, duplicates, error
  episodes, good control flits. That receiver is exact while the direction has no fault the
  lane model cannot place in a flit (random or one-shot word flips, payload flips of a data
  block, dead lanes, corrupted AMs, all counted), no register injection and no retrain.
* ``c2c_rtt_watch`` per end: the ACK round trips measured by the bench, as the replay unit's
  page defines a sample (one per ACK progress, lane cycles from the first sending of the newest
  flit released to the cycle the ACK is taken). Every lane cycle it reads the probes' next SEQ
  (moving past s: the first sending of s; a replay does not move it) and last acknowledged SEQ
  (moving forward to a: the sample of a); both are lane-clock registers read at the same edges,
  so the distance is exact.
* ``c2c_hist_check``: the bin rule of the register map and the debug unit's page (uniform: base
  and a power-of-two width, clamped to 16 bins, below the base in bin 0; thresholds: the first
  i with rtt below threshold i, else bin 15) applied to the measured round trips; HIST_COUNT,
  every HIST_BIN, HIST_MIN, HIST_MAX, HIST_LAST and the 48-bit HIST_SUM compared exactly (no
  tolerance: the samples are the same lane cycles).
* ``c2c_evt_watch`` per end: the lane events the bench sees on the probes, recorded with the
  lane cycle and the end's core-cycle count from its block reset's release: TX_DATA, REPLAY,
  REPLAY_FLIT (a data flit sent without the next SEQ moving), TIMER_EXPIRY, NACK_SENT,
  NACK_RCVD, CRC_ERR, DUP, RETRAIN, LANE_FAIL (a lane newly in the failed set).
* ``c2c_trace_check``: the drained entries one by one against those events. The codes the
  scenario never causes (the INJ events, BAD_CTRL, BAD_SLOT, SLOT_OVERFLOW, LINK_DOWN,
  FRAME_ERR, INJ_POISON, RXB_OVERRUN, RXB_LEN_ERR, and ALIGN_LOST in a capture without a retrain
  or lane fault) are expected to be absent. Every other entry of these codes must be the next
  expected event (code, lane flag, count 1, index 0), the counts equal, events of one lane cycle
  sharing a timestamp, later cycles later ones, and each timestamp 1 to 5 core cycles after the
  end's core-cycle count at the probe's edge (the count starts at the reset's release, the
  timestamp after the core reset synchronizer; measured 2 to 3 at both configurations). The
  same codes are also counted against the lane models (data flits, resends and NACK flits sent,
  exact without a retrain in the capture and a lower bound with one; replay runs; CRC errors
  and duplicates of the receiver model where it holds).
* ``c2c_trace_check``, timed codes: PACK_FLIT, TX_CTRL and ACK_SENT of the end's channel, and
  RX_DATA, RX_CTRL, SEQ_GAP and EPISODE of the far end's (lane models, receiver model), and
  MSG_IN, SLOTS_IN and MSG_OUT (reference model, at the last beat's handshake) are compared per
  code in order: the counts equal, the count field (the slots for SLOTS_IN) and the index (the
  VC), and each timestamp in a window of the end's core-cycle count at the bench's observation.
  The windows (timestamp minus that count, core cycles) are transmit (TX_CTRL, ACK_SENT) -64
  to 8, packer (PACK_FLIT) -96 to 0, receive 0 to 96, ingress -4 to 16, egress -16 to 16. The
  bench sees a flit where it enters the channel, not at the packer, the framer or the receive
  check, and models none of the pipelines between (row FIFO and the wait for a flit boundary,
  lane transmit path; skew, elastic buffer, deskew, CRC stages) cycle by cycle: the windows
  cover those distances, a flit time at x1 and the random skew of each run included, and the
  order and count within a code are exact. The receive codes are set aside (counted, reported) in a
  capture whose far channel had a fault the lane model cannot place, or a retrain; RX_DATA is
  then compared by count with the new SEQs the far end sent. Still set aside and counted:
  PACK_TIMEOUT and CREDIT_REQ (timing of the packer's flush and of the credit unit's requests,
  which the bench does not model), CREDIT_STALL and TOKEN_EMPTY (per-cycle waiting), and
  ALIGN_LOST in a capture with a retrain or lane fault.
* ``c2c_trace_grp_check``: the entries of the sideband group (trace group 1) and the per-lane
  groups (7, 8, 9) against the bench's record of a capture: per code the number of entries
  (exact where the stimulus fixes it, a range with its reason where it does not), the entry
  format (lane flag, count 1, the lane as index), and the timestamp of a timed cause (an
  injection, a lane's death) within a window of the end's core-cycle count at the cause; a
  code of these groups the record does not name must be absent (``dbg_trace``).
* ``c2c_ref_model`` predicts, for the INJ block's injections, suppressed NACKs (each answered by
  one replay-timer expiry), the timer expiries, and the messages an injected poison may reach.

=================  ==========================================================  =====================
Test               What                                                        Figure
=================  ==========================================================  =====================
reg_access         reset value of every register of the GEN, TUNE, TSTAB,      accesses, PSLVERR
                   STATUS, IRQ and INJ blocks; RW with random data and byte
                   strobes (PSTRB zero included); RO writes refused; W1C, WC,
                   WO and W1S; the three interrupt lines bit by bit (SET, EN,
                   STATUS, outputs, W1C); APPLY with BUSY and IGNORED;
                   LAST_ACCESS after random PPROT; a sample of the holes of
                   every block and the first and last word of every block;
                   a block reset restores everything, then traffic
reg_inject         every link-layer INJ kind at each end at full load: flit    exact NACK, replay
                   CRC, SEQ, NACK drop with a flit CRC error, lane bit flip,   and timer counts
                   poison; INJ_COUNT and the error interrupts
reg_repair         SW_RETRAIN, then FORCE_FAIL (the spare substitutes) under   lane cycles to each
                   full load; widths, LANE_FAILED, link interrupts             recovery
reg_clear_failed   reg_repair, then CLEAR_FAILED: LANE_FAILED empties, the     lane cycles to link
                   link retrains at the widest width                           up again
reg_prbs           PRBS-31 on every lane both ways, lock, one injected PRBS    --
                   error counted once in the far end's PRBS_ERR_CNT
reg_flush          one message at a time with PACK_FLUSH 0 and 400: the        latency growth
                   latency grows by the timeout
reg_qos            every VC of end A full; one VC reserved a slot per core     slots per core cycle
                   cycle by QOS_RATE gets at least nine tenths of it and       per VC
                   twice the others' mean (SOCKET, lane-limited); equal
                   shares, whatever the reservations (TESTCHIP, credit-bound,
                   the work-conserving arbiter)
reg_tslot          the time-slot table under traffic on VC0 and VC1: a VC0-    messages per VC in
                   only table takes effect at the wrap (VC1 silent two table   each window
                   periods later), the all-VC table brings VC1 back
reg_timer          a 256-lane-cycle replay timer, the far end's standalone     timer expiries
                   ACKs dropped and its credit flits held back: timer
                   expiries, traffic exact
dbg_drain          trace of the receive-check group triggered by an injected   entries held
                   CRC error: PRE + 1 + POST entries held, none dropped;
                   drain into the memory from just below a 4 KB boundary,
                   one beat per entry; the entries read back in the entry
                   format, group 3 codes only, the marker after PRE entries
                   and the CRC error beside it; SLVERR and DECERR ranges:
                   stop, address and response logged, resume
dbg_race           a retrain while the drain runs into a SLVERR: logged once,  lane cycles to link
                   the link retrains, the drain stays stopped until resumed    up again
dbg_hist_*         full load both ways over a short channel (near) or one 60   samples, min, max
                   block times longer each way (far): uniform bins (base 64,   and bins per end
                   width 16), then 15 thresholds spread over the first
                   phase's range; each phase from HIST_CLEAR on a quiet link
                   to a quiet link; every HIST register of both ends against
                   the bench's round trips, exactly
dbg_trace          groups 2 to 4 captured at both ends, PRE the depth less     entries compared,
                   one, POST 0, software trigger on a quiet link: one          latency, codes set
                   capture per corrupted data flit (two per direction), one    aside per capture
                   for a software retrain, one for a lane death (lane
                   failure, retrain onto the spare; group 8 too: lock lost
                   on the dead lane at B); no wrap, nothing dropped; drain,
                   format, the marker last, then the entries one by one.
                   Groups 1, 7, 8, 9 alone: one injected sync-header bit
                   flip at A on a quiet link (INJ_BIT_FLIP at A, one
                   HDR_ERR at B, each within its window of the cause),
                   keepalives against the wire monitors, SKIP corrections
                   within the clock offset, no other code of those groups
                   (seed 1: 11 and 10 entries at SOCKET, 5 and 5 at
                   TESTCHIP)
sb_remote          remote accesses of each register class from both ends at    --
                   once (forwarded clock at its shortest half period); the
                   far end's link-down in SB_FAR_IRQ_LINK
sb_errors          sideband bit errors both ways under three rounds of remote  bits flipped, CRC
                   accesses per end: no access lost or done twice, retries;    errors, retries,
                   once no packet is outstanding, SB_TX_PKTS, SB_RX_PKTS and   packets
                   SB_CRC_ERRS against the packet monitors
sb_stuck           stuck sideband: remote timeout with PSLVERR, down flag,     time to fail
                   interrupts, recovery (shortest half period, end A's
                   retransmit timer 2048 core cycles, remote timeout 8000)
sb_repair          a lane death repaired through the sideband request (its     lane cycles to resume
                   SB_REPAIR_CNT at both ends within 8192 lane cycles of the   (target 8192)
                   resume), then with the sideband stuck (in-band); each
                   against 8192
reg_loopback       near-end loopback of end A (CONTROL.LINK_DISABLE, LOOPBACK  lane cycles to link
                   on every lane, APPLY, release): A trains on itself and its  up in loopback and
                   messages, queued ones included, come back to its own        back; A's messages
                   masters; B loses its lanes (IRQ_LINK); LOOPBACK cleared:    delivered at B
                   A and B retrain, traffic both ways exact; credit balance
                   from the last link reset; no delivery at B in A's loopback
reg_credit_thresh  B returns A's credit by control flits only; same bursts     credit flits and
                   with credit-flit thresholds 1, reset value, cap + 1 (timer  requests per phase
                   long), then cap + 1 with a short timer: unreturned credit
                   below the threshold at every gap (zero with the timer), no
                   request above the cap, fewer flits for a higher threshold,
                   credit flits <= requests <= control flits; B's control and
                   ACK-flit events against its lanes
sb_crc_inject      sideband CRC injection, single at each end before a remote  failed frames by
                   access, then REPEAT with INJ_SPACING under accesses: one    packet type
                   failed frame, one far-end CRC error (register, event,
                   IRQ, sticky) per injection, a resend per sequenced packet
                   lost (the same packet found on the wires), accesses exact,
                   INJ_COUNT equal to the injections applied; each part
                   counted once no packet is outstanding at either end
=================  ==========================================================  =====================

Counters
~~~~~~~~

Every top-level test compares the debug unit's counters at its end (``c2c_cnt_check``), but:

* ``far_reset``, ``far_reset_stagger`` and ``block_reset_idle``: a block reset of end A alone
  restarts A's counters and not B's, and the tests' own reset path does not reprogram them;
* ``reg_loopback``: in near-end loopback A's flits never cross the lane model, so neither the
  link-layer view nor the model's direction keys describe what A's counters see;
* ``reg_credit_thresh`` and ``sb_crc_inject``: the tests program and clear counters themselves
  (their own event counts are compared there);
* ``link_disable``, ``enable_return`` and ``enable_invert``: the far end takes its link reset
  on A's CK_INIT with its lanes up, without a training, which the lane model does not see, so
  its receive and packer counts go on from the old link.

The transmit events (TX_DATA, TX_CTRL, ACK_SENT, NACK_SENT, REPLAY_FLIT, REPLAY) pulse one lane
cycle after a flit's last row is taken by the lanes, later than the lane model counts the flit
at its header block's entry into the channel: the flits of an end's own channel in that window
(``c2c_cnt_wire::tx_in_flight``) are allowed for below the predicted count.

Plans: SOCKET's 64 counters hold MSG_IN, SLOTS_IN and MSG_OUT of every VC, PACK_FLIT and every
singleton from TX_DATA to LINK_DOWN (0x020 to 0x038), FRAME_ERR of every VC and RXB_OVERRUN of
VCs 0 to 5, in every test without own events (below). TESTCHIP's 8 take the plan of the test
(then in this order):

=======  ====================================================  ===============================
plan     counters                                              tests
=======  ====================================================  ===============================
traffic  MSG_IN, MSG_OUT, SLOTS_IN per VC, TX_DATA, RX_DATA    the others
control  TX_CTRL, RX_CTRL, ACK_SENT, PACK_FLIT, TX_DATA,       latency, linkup, one_vc,
         RX_DATA, MSG_IN per VC                                reg_flush, dbg_hist_*, sb_remote
link     REPLAY, REPLAY_FLIT, NACK_SENT, NACK_RCVD, CRC_ERR,   crc_error, ber, nack_in_replay,
         EPISODE, DUP, SEQ_GAP                                 seq_wrap, dbg_drain
inject   INJ_CRC, INJ_SEQ, INJ_ACK_DROP, INJ_NACK_DROP,        reg_inject, reg_timer
         REPLAY, TIMER_EXPIRY, NACK_SENT, NACK_RCVD
lanes    RETRAIN, TX_DATA, RX_DATA, REPLAY, REPLAY_FLIT,       lane_death, degrade*,
         TX_CTRL, MSG_IN and MSG_OUT of VC 0                   width_return, join_late_*,
                                                               am_watchdog*, death_in_replay,
                                                               clear_race, sb_repair,
                                                               reg_repair, reg_clear_failed,
                                                               dbg_race, dbg_trace, am_far,
                                                               skew_*, repair_stale*,
                                                               lane_return*, clear_twice
=======  ====================================================  ===============================

Predictions (end e; "its channel" carries what e sends, "the far channel" what it receives;
counts since the clear):

==========================  ===================================  ==============================
event                       prediction                           no prediction (set aside) when
==========================  ===================================  ==============================
MSG_IN, SLOTS_IN            messages, slots the model saw        --
                            accepted at e
MSG_OUT                     messages delivered at e              --
FRAME_ERR, RXB_OVERRUN,     zero: the stimulus has no framing    --
BAD_CTRL, BAD_SLOT,         error, no sender exceeds its
SLOT_OVERFLOW               credit, every corrupted flit fails
                            its CRC
TX_DATA, TX_CTRL,           flits of the kind entering its       a lower bound when its channel
ACK_SENT, NACK_SENT         channel                              retrained (flits dropped in
                                                                 the transmit pipeline were
                                                                 counted by the framer)
REPLAY_FLIT                 data flits less new SEQs, its        lower bound as above; SEQ
                            channel                              injection at e
PACK_FLIT                   new SEQs entering its channel        link reset of its channel, SEQ
                                                                 injection at e
RX_DATA                     new SEQs entering the far channel    link reset, SEQ injection at
                            (each accepted once)                 the far end
REPLAY                      replay runs of its channel; with a   a retrain or SEQ injection
                            retrain or SEQ injection the         with random errors
                            model's episodes and timer episodes
TIMER_EXPIRY                the model's timer episodes and       random errors or lane loss
                            suppressed NACKs
NACK_RCVD                   NACK flits of the far channel less   random errors or lane loss
                            those the lane model corrupted;
                            else the model's episodes
RX_CTRL, CRC_ERR, SEQ_GAP,  the receiver model of the far        a fault it cannot place,
DUP, EPISODE                channel (CRC_ERR adds the payload    an injection or a retrain
                            flips, one flit each); EPISODE else  (CRC_ERR, RX_CTRL); random
                            the model's episodes, SEQ_GAP and    errors (the others)
                            DUP else zero in a run without
                            errors
RETRAIN                     zero when its channel did not train  its channel trained: the wire
                            (every retrain trains the end's      shows training phases, not
                            transmit lanes)                      retrain starts (a restart
                                                                 within one phase; the
                                                                 watchdog's restart before
                                                                 the link layer ran counts at
                                                                 one end only)
ALIGN_LOST, LANE_FAIL,      zero without a retrain or lane       a retrain or lane fault in
LINK_DOWN                   fault in either channel              either channel
INJ_CRC, INJ_SEQ,           injections the register agent        INJ_ACK_DROP with repeating
INJ_ACK_DROP,               requested (single ones)              injections
INJ_NACK_DROP
==========================  ===================================  ==============================

The snapshot latches every counter while its DBG_CMD write is served; the lane models' counts
are taken as that write starts and again after the reads. Flits may cross a channel in
between (a standalone credit or ACK flit; at the end of SOCKET ``degrade``, seed 1, a retrain
of end A and one control flit after it; with no data to send the link streams control flits,
about 500 per direction during a SOCKET snapshot), and the reads take about 6.5 us at SOCKET.
The transmit counts lag the wire (an end counts a flit one lane cycle after its last row is
taken by the lanes, after the lane model has counted it at its header block's entry into the
channel, above), so the prediction from the first view of a transmit count is lowered by the
flits of the end's own channel in that window (``c2c_cnt_wire::tx_in_flight``): an exact count
must lie between that lowered prediction and the prediction from the second view, and a lower
bound holds from the lowered first view; an event with no prediction in either view is set
aside.

A receive count follows the wire: the receiving end counts a flit only once it has crossed that
end's pipeline, and the latch comes after the first view by an access time that the
specification does not give. The prediction from the first view of a receive count taken from
the far channel's flits (RX_DATA, RX_CTRL, CRC_ERR, SEQ_GAP, DUP, EPISODE, NACK_RCVD) is
therefore lowered by the most flits that can be between the channel entry and the counters at
that view, N = ceil(L / F); the prediction from the second view stays the upper end, with
nothing added, since every flit counted at the latch entered the channel before it. The range is
one-sided: a receive count can lag the channel, never lead it. No count but these and the
transmit counts gets an allowance (those of the reference model and of the register agents get
none). F is the flit time, 32 blocks over the width (4 lane cycles at x8, 8 at x4, 16 at x2,
32 at x1); flit headers enter the channel at least F apart. L is the latency from the lane
model's view of a flit's header block, as it enters the channel, to its event in the counter
value that a snapshot latches:

=========================================  ==========  ==========  ==========================
Stage                                      lane        core        from
                                           cycles      cycles
=========================================  ==========  ==========  ==========================
rest of the flit after its header block,   F - 1 + 1               lane format page (striping;
and one SKIP inside it                                             a SKIP may fall inside a
                                                                   flit)
channel: the lane model's delay of its     D + 1                   the bench (``delay_words``,
latest lane, and its word register                                 ``skew_bits``)
receive front end through deskew                       12          latency budget (``lane``
                                                                   bench page, latency)
receive check: last row to its events      3                       receive check page
lane events into the debug unit            4           3           debug unit page
(crossing)
event to the counter's low half, which                 4           debug unit page
the snapshot latches
NACK_RCVD only: gys_replay's event after   1                       replay page
the receive check's report
=========================================  ==========  ==========  ==========================

Lane cycles are taken at 390.625 MHz and core cycles at 500 MHz, with 0.05 % added to L and
taken from F for the bench's clock offsets (200 ppm at most). With no channel delay: at SOCKET
x8, L is 12 lane and 19 core cycles (68.7 ns), so N is 7 flits; x4 N = 4, x2 N = 3, x1 N = 2;
TESTCHIP x2 N = 3, x1 N = 2. The random lane skew that some tests set (up to 14 blocks at
SOCKET, 2 at TESTCHIP) raises SOCKET x8's N to 11 at most; with no skew, the 80-word channel of
``one_vc`` gives 27, the 60-word one of ``dbg_hist_far`` 22. The width is the one at which the
lane model saw the direction stream during the snapshot (data mode at both views, no training
between them, at least 8 flit headers, their mean spacing within 25 % of that width's flit
time); otherwise the configuration's full width, which has the most flits in flight. A training
lasts hundreds of lane cycles and sends no flit, so the flits in flight at the first view were
sent at that width too. The bound is not tight: no stage page bounds the elastic buffer's phase,
which drifts with the 200 ppm between the ends, so the front end is taken at its latency budget
(the architecture's as-built table gives at most 17.51 core cycles from row 0 at the striper to
row 0 at the receive check: less the three lane cycles to the channel entry and the channel's
register, 12.4 core cycles, which changes no N above), and the access time from the write to the
latch is not subtracted (the specification gives only the whole access, 8 to 12 APB cycles).
Each run prints the flit time and N of each channel, the largest lag of a receive count behind
the first view, and what the lane models saw during the snapshot, if anything.

The snapshot reads the low word of every counter, and the high words as well only when a
count may have reached 2^32 since the clear (at most 7 per core cycle, the core cycles
bounded by the elapsed time at a 1 ns period, half the core clock's); below that a correct
counter's value is its low word. The high words, the clear of all 48 bits and the wrap are
checked by the debug unit's bench, not here.

Each run prints the events it could not predict, with the reason, the number of values
compared (lower bounds and ranges counted apart) and the words read. By test (``make test``,
TESTCHIP seed 1; the list of a run covers every event, programmed or not):

===================================  ==========================================================
tests                                events set aside
===================================  ==========================================================
linkup, latency, throughput,         none
one_vc, random, reset,
nack_in_replay, seq_wrap,
skip_at_am, reg_access, reg_flush,
reg_qos, reg_tslot, reg_prbs,
sb_remote, sb_errors, sb_stuck,
dbg_hist_near, dbg_hist_far
crc_error, dbg_drain                 RX_CTRL, SEQ_GAP, DUP (payload flips in flits the lane
                                     model does not identify; dbg_drain's injected CRC error)
reg_inject                           CRC_ERR, RX_CTRL, SEQ_GAP, DUP (injections), PACK_FLIT,
                                     REPLAY_FLIT, RX_DATA (SEQ injections)
reg_timer                            CRC_ERR, RX_CTRL, PACK_FLIT, REPLAY_FLIT, RX_DATA,
                                     INJ_ACK_DROP (repeating ACK suppression)
ber, join_late_beyond                CRC_ERR, RX_CTRL, SEQ_GAP, DUP, EPISODE, NACK_RCVD,
                                     TIMER_EXPIRY (random errors, a dead lane), ALIGN_LOST,
                                     LANE_FAIL, LINK_DOWN
join_late_within                     CRC_ERR, RX_CTRL, ALIGN_LOST, LANE_FAIL, LINK_DOWN (a
                                     lane without signal before it joins)
am_watchdog, am_watchdog_stuck,      RETRAIN, CRC_ERR, RX_CTRL, ALIGN_LOST, LANE_FAIL,
am_far                               LINK_DOWN (corrupted AMs, a training; am_far's link
                                     reset before any traffic)
am_biterr, am_biterr_fec             its own plan first (``PLAN_AM``): AM_BAD (0x1D0 + logical
                                     lane) and BIP_ERR (0x190 + logical lane) of every logical
                                     lane, ALIGN_LOST, CRC_ERR, NACK_SENT, REPLAY; AM_BAD,
                                     BIP_ERR and B's ALIGN_LOST from the lane model's
                                     predictions; A's ALIGN_LOST (B's retrain retrains A),
                                     RETRAIN, REPLAY, CRC_ERR, RX_CTRL and the other
                                     retrain-dependent counts set aside after the phase-2
                                     retrain (the test checks phase 1's CRC errors, NACKs and
                                     replays exactly from the probes)
lane_death, degrade,                 RETRAIN, REPLAY, TIMER_EXPIRY, NACK_RCVD, CRC_ERR,
degrade_status, width_return,        RX_CTRL, SEQ_GAP, DUP, EPISODE, ALIGN_LOST, LANE_FAIL,
death_in_replay, clear_race,         LINK_DOWN; TX_DATA, TX_CTRL, ACK_SENT, NACK_SENT and
sb_repair, reg_repair,               REPLAY_FLIT compared as lower bounds (retrains, dying
reg_clear_failed, dbg_race,          lanes)
dbg_trace
far_reset, far_reset_stagger,        every event (no counter check, above)
block_reset_idle, reg_loopback,
reg_credit_thresh, sb_crc_inject
===================================  ==========================================================

``retrain_counts`` plans TX_DATA, REPLAY_FLIT, REPLAY, TX_CTRL and NACK_SENT first and predicts
every transmit count exactly across its retrains (``c2c_cnt_predict.tx_wire_exact``), as the lane
models counted the flits entering the lanes (Events page: a flit sent is a flit on the lanes),
REPLAY as the replay runs there (one starts at a resend after a new flit, or at a resend that
goes back; a resend ahead of the last one continues the run: the replay after a retrain skips
the flits that the far end's ACKs released meanwhile); its other counts as in the lanes row
above. ``link_disable``, ``link_disable_idle`` and
``init_credit`` take link resets: as in the lanes row, with PACK_FLIT and RX_DATA set aside as
well (a link reset loses the flits in the packer, the FIFOs and the replay buffer).

Own events. The tests below select, ahead of their plan, events that only they can predict,
and give each one's prediction per end from their stimulus and the specification
(``c2c_cnt_expect``; never from the design): an exact count, or a range with its reason; a
per-cycle wait at most one count per core cycle since the clear. An own event of the plan
without a prediction fails the check. They take the first counters: at TESTCHIP (8 counters)
the plan's events after them are left out (listed), at SOCKET the zero-predicted FRAME_ERR and
RXB_OVERRUN counters at the end of the plan, and in ``linkup`` every link-layer event after
the first ten of the control plan. ``reg_prbs`` and ``sb_repair`` compare their own events
before their second block reset too (own events only: the link-layer view of a PRBS phase or
of a part a reset ends is not predicted), and again at the end.

==================  ====================================  =====================================
test                events (TESTCHIP: what is left out)   prediction
==================  ====================================  =====================================
reg_flush           PACK_TIMEOUT; BAD_BLK and EB_ERR of   PACK_TIMEOUT exact, from the bench's
                    every lane (the control plan but      packer model: each message is alone
                    TX_CTRL)                              on an idle path (drained, 500 lane
                                                          cycles apart), one slot, not
                                                          poisoned, so its flit closes by the
                                                          flush timeout alone, at 0 as at 400:
                                                          16 at A, 0 at B (sends nothing);
                                                          BAD_BLK and EB_ERR zero (no lane
                                                          fault; an inverted lane before its
                                                          polarity is found shows control
                                                          blocks as data blocks, not bad ones)
reg_inject          INJ_POISON of VC 0, INJ_BIT_FLIP of   exact: one poison per end, one bit
                    the lanes the test picks from         flip per end on the lane it picked,
                    (TIMER_EXPIRY, NACK_SENT, NACK_RCVD;  none on the others
                    the model checks them by probe)
reg_qos             TOKEN_EMPTY, CREDIT_STALL and         B queues nothing: both waits 0. A,
                    RXB_LEN_ERR of every VC (the traffic  bounded (per-cycle waits): at most
                    plan but MSG_IN)                      one per core cycle since the clear;
                                                          TOKEN_EMPTY at least 1 per VC (every
                                                          VC is unreserved, depth 0, with its
                                                          queue kept full in one of the two
                                                          windows), CREDIT_STALL at least 1 at
                                                          TESTCHIP (credit-bound), 0 at SOCKET
                                                          (lane-bound, credit may never run
                                                          out); RXB_LEN_ERR zero
sb_errors           SB_TX_PKT, SB_RX_PKT, SB_CRC_ERR,     TX_PKT, RX_PKT, CRC_ERR: the frames
                    SB_RMT_REQ, SB_DOWN, SB_RETRY,        the packet monitors decoded on the
                    SB_TIMEOUT, SB_DUP (the whole         end's sending wires, and good and
                    traffic plan)                         failed ones on its receiving wires,
                                                          since the clear, one frame either
                                                          side of each view (a frame being
                                                          sent or taken at the view);
                                                          RMT_REQ exact, the far end's remote
                                                          accesses (11: every one completed
                                                          once); DOWN 0; RETRY and TIMEOUT
                                                          bounded, at most one per 2048 core
                                                          cycles since the clear (the errors
                                                          do not say which packets they hit;
                                                          ``sb_crc_inject`` predicts resends
                                                          exactly); DUP at most the good
                                                          frames received
sb_stuck            the same                              frames as above; A: DOWN exactly 1,
                                                          RETRY at least 8 and TIMEOUT at least
                                                          9 (the retry limit, then the down),
                                                          at most one per 2048 core cycles;
                                                          B: DOWN 0 (its limit takes 9 x 4096
                                                          core cycles without progress, twice
                                                          A's, and the line is released once A
                                                          is down), DUP at least 8 (A's
                                                          resends of a packet B holds);
                                                          RMT_REQ: 1 at A, 1 to 2 at B (A's
                                                          read after the release, and its
                                                          failed read if the request entered
                                                          A's window: B's acknowledges are
                                                          lost, so earlier keepalives and
                                                          events may fill it; a failed access
                                                          may or may not have been done at
                                                          the far end)
sb_repair           SB_REPAIR_TX, SB_REPAIR_RX (the       before the second block reset: B
                    lanes plan's last two)                sent exactly 1 (its receiver failed
                                                          one lane), A received exactly 1; A
                                                          sent 0 to 1 and B received 0 to 1
                                                          (A fails the same wire in-band when
                                                          B takes it out, a silent lane, and
                                                          reports it unless B's request came
                                                          first); at the end (both lines
                                                          stuck) RX 0 at both ends, TX 0 to 1
                                                          at each (a request into the stuck
                                                          line)
reg_prbs            PRBS_ERR and LOCK_LOST of every       PRBS part: PRBS_ERR exactly 1 at B on
                    lane, SKIP_INS and SKIP_DEL of lane   the injected lane, 0 elsewhere (a
                    0 (the whole traffic plan)            locked checker counts wrong bits
                                                          only); LOCK_LOST exactly 1 on every
                                                          lane in use at both ends (raw PRBS
                                                          words give bad headers, lock is not
                                                          regained), 0 to 1 on the spare;
                                                          traffic part: PRBS_ERR and LOCK_LOST
                                                          zero
lane_death          LOCK_LOST and LOCK_GAINED of every    LOCK_LOST exactly 1 on the dead lane
                    lane (the lanes plan after TX_DATA)   at B (its signal detect drops and
                                                          holds it unlocked), 0 elsewhere;
                                                          LOCK_GAINED 0 to 1 on every lane
                                                          (the far end sends LIDLE from its
                                                          block reset, so a lane may lock
                                                          while the counters are programmed or
                                                          after the clear)
linkup              LOCK_GAINED, LOCK_LOST, HDR_ERR,      LOCK_GAINED 0 to 1 as above;
                    EB_ERR, SKIP_INS, SKIP_DEL of every   LOCK_LOST, HDR_ERR, EB_ERR zero (no
                    lane (TESTCHIP: HDR_ERR of lane 2,    lane fault; an inverted pair keeps
                    EB_ERR and SKIP left out, and the     valid headers); SKIP_INS and
                    whole control plan)                   SKIP_DEL bounded by the clocks'
                                                          offset: 200 ppm of the lane cycles
                                                          since the clear, rounded up, and 8
                                                          for the buffer settling from its
                                                          start level
==================  ====================================  =====================================

Run (``make test`` lines, seed 1, both configurations): every test above passes but
``sb_repair`` and ``sb_stuck`` at SOCKET and ``sb_repair`` at TESTCHIP, which failed on the
first, exact predictions (A's own repair request: 1, predicted 0; SOCKET ``sb_stuck``: B served
1 remote access, predicted 2); the ranges above replace them and have not been run yet. Seen:
every lane had block lock before the clear (LOCK_GAINED 0 everywhere); ``reg_qos`` end A
TOKEN_EMPTY 12,925 to 25,964 per VC of at most 30,827 core cycles at SOCKET, 12,888 and 12,898
of 28,491 at TESTCHIP, CREDIT_STALL 6 per VC at SOCKET, 23,593 and 23,554 at TESTCHIP;
``sb_errors`` SB_RETRY equal to SB_TIMEOUT at each end (16 and 13 at SOCKET, 9 and 14 at
TESTCHIP); ``reg_prbs`` LOCK_LOST 1 on the spare as well.

Every other test, every configuration: RXB_LEN_ERR is zero wherever programmed (the sender's
framing check drops a message longer than five slots at ingress, so none is packed, and a flit
damaged on the way fails its CRC-32: no top-level stimulus can deliver one, and the receive
buffer's bench covers the event). Selected by a test's own counters rather than this check:
CREDIT_REQ (``reg_credit_thresh``, bounded by the credit-flit rule), SB_INJ_CRC, SB_CRC_ERR,
SB_RETRY and SB_DUP (``sb_crc_inject``, exact). Never programmed: RXB_OVERRUN of VCs 6 and 7
(no counter left at SOCKET; zero at VCs 0 to 5), and at TESTCHIP (eight counters) HDR_ERR of
lane 2 and SKIP_INS and SKIP_DEL of lanes 1 and 2.

Cost: an access to the DBG block waits for the core domain (8 to 12 APB cycles), so the
programming, which holds the PHYs' transmit ready low after each block reset, takes about
6.5 us at SOCKET (64 writes and a clear per end, both ends at once) and 0.9 us at TESTCHIP,
and the snapshot, one word per counter, about 6.5 us and 0.9 us. Measured by hand on the
``make test`` builds, seed 1, the same run without and with the check (``+nocounters``), CPU
time: SOCKET ``linkup`` 6.1 s against 23.6 s; TESTCHIP ``linkup`` 1.8 s against 2.1 s,
``random`` 5.7 and 6.4 s against 7.1 s, ``crc_error`` 7.2 s against 7.2 s. With two words
read per counter the check cost about 17 s of CPU per SOCKET run, about 600 s over the
per-landing set's 40 SOCKET runs, at TESTCHIP under a second per run. Reading the low words
only (runner's CPU, seed 1, on a loaded machine): SOCKET ``linkup`` 26.2 s before, 19.1 s
after (5.6 s with ``+nocounters``), ``random`` 52.3 s before, 39.6 s after. The split into
classes and the tests' own events keep the number of accesses of every test (64 writes, a
clear and 64 reads per end at SOCKET); ``reg_prbs`` and ``sb_repair`` add one snapshot of
their own counters (20 and 2 reads per end at SOCKET), ``dbg_trace`` one capture; the lane
models and the sideband monitors are read twice per check, and nothing runs per cycle. Runner's
CPU after it (seed 1, this bench's ``c2c`` runs on the machine at load average 25 to 30):
SOCKET ``random`` 33.9 s, ``crc_error`` 40.5 s, ``reg_inject`` 122.4 s, ``sb_errors`` 273.0 s,
``reg_qos`` 77.9 s, ``reg_flush`` 41.9 s, ``lane_death`` 28.1 s; TESTCHIP ``random`` 12.2 s,
``crc_error`` 12.5 s, ``reg_inject`` 27.2 s, ``sb_errors`` 73.0 s; SOCKET ``random`` with
``+nocounters`` on the same build, by hand, 26.9 s (the check about 7 s). The commit before
was not run again on that machine (its SOCKET build did not finish in the time), so no figure
of before is given beside these.
Tests that find a design fault are listed in ``dv/known_failures`` with the reason.

Not covered here: the far end's near-end loopback, trace entries of the sideband group (1) and
the per-lane groups (7 to 9) beyond ``dbg_trace``'s capture of them (keepalives, one header
error and its injection, SKIP corrections, one lock loss), the trace's PACK_TIMEOUT,
CREDIT_REQ, CREDIT_STALL and TOKEN_EMPTY entries (counted only), a second lane death, and
line or branch coverage. Tuning values beyond the forced ones above are covered by the
register tests; near-end loopback and PRBS modes at the top level are covered there too, and
by the lane bench.

``reg_loopback``: the specification keeps the ingress queues across a link reset and loses (and
counts) what the packer, the row FIFOs and the replay buffer hold; it says nothing of messages
in flight when LOOPBACK changes, nor of the far end during a loopback. The test therefore drains
the link before each switch and queues messages at A while its link is disabled (they must all
arrive at the new destination), and asks, as a user would expect, that B delivers nothing while
A loops back. The model (``c2c_loopback_model``) predicts A's messages at A's own masters in
loopback and counts what B delivers then (copies of A's looped messages, or fragments).

``reg_credit_thresh``: B's cap is lowered to 64 slots per VC (a link reset latches it) so that
every phase sends more than the cap per VC. Flits cut by that link reset give CRC errors and
NACKs before any traffic; the link's error counts restart 2,000 lane cycles after it. The
credit-flit rule (``c2c_credit_rule``) gives one exact prediction, no request and no credit flit
with a threshold above the cap and the timer at its longest, and bounds otherwise: unreturned
credit below the threshold at each quiet gap, zero after a short timer, no more requests than
timer periods with the short timer, and as many credit flits or more for a lower threshold.

``sb_crc_inject``: a frame log of each direction's wires (``c2c_sb_frame_log``) names the packet
each injection hit; ``c2c_sb_inject_model`` predicts the failed frames, the far end's CRC errors
and the sender's resends from it, and finds each lost sequenced packet resent. A lost packet may
have carried the acknowledge of a far-end packet, whose timer may then expire first: that resend
is allowed (at most one per injection) and must equal the duplicates the sender discarded.


Cut-through receive
-------------------

Tests of the cut-through receive mode (Cut-through receive with late poison) at the top level:
fifteen tests in ``dv/env/tests`` (``c2c_test_ct_*``, one per file), their runs in
``dv/top/c2c/runs`` (seed 1 at both configurations per landing, seeds 2 and 3 in the
regression). Expected values come from the specification page, the reference
model and the lane model's own record of the wire, never from the design's state.

Environment:

* Mode: each test sets its ends' ``RX_CTRL.CUT_THROUGH`` (``c2c_env::set_ct``); the environment
  writes ``RX_CTRL`` (0x1C4) at each end in cut-through and applies it while the PHYs' transmit
  ready holds the link reset, as the FEC offers (``ct_write``). ``+ct=<0|1>``, ``+ct_a``,
  ``+ct_b`` set the modes of any test (and take the place of a ``ct_*`` test's own, a check of the
  bench in the other mode). With a mode set, every final check reads ``LINK_STATUS`` bit 16 of
  both ends against it. The register model has ``RX_CTRL`` (RW, bit 0, reset 0) and
  ``LINK_STATUS`` bit 16.
* Egress monitor: a beat with TLAST, TUSER and TKEEP all zero is the abort beat; its TDATA must be
  zero. The beats before it are dropped from the received record and handed to the abort check with
  the count of beats that transferred, whether TREADY was low while TVALID was high during the
  message, and the time its first beat was presented; the model keeps the message expected, so its
  redelivery goes through the exactly-once, in-order check of every message (data, length, poison,
  counts). A message poisoned at its source must end with TKEEP non-zero (the beat rules of every
  test).
* Lane model record (``c2c_lane_if``, ``ct_*``): every new data flit entering the channel gets a
  number; from the slot codes of its two header blocks (EOM and VC per slot) the record keeps,
  per VC and message, the first and last flit that hold its slots; the receiver view's verdict of
  every copy (CRC error placed by the lane model, sequence gap, duplicate) is kept with the time
  the copy entered and the VCs of its slots.
* Abort check (``c2c_ct_check``): an abort is a failure in a direction received in
  store-and-forward, before any beat of the message transferred, after its last data beat, or when
  no failed copy of a flit holding part of the message entered the channel between shortly before
  its first beat was presented (the rest of a flit at x1, the channel's delay and 80 lane cycles of
  receive path: a copy older than that was rolled back before the first beat; a beat presented at
  the rollback transfers before the abort beat, so the presentation and not the handshake counts)
  and the abort; a duplicate copy with slots of the VC in that window also allows it (a duplicate's
  tentative slots copy messages already taken). The abort's beats are matched against the first
  bytes of the next eight expected messages of the VC (the head may have been rolled back before its
  egress began, and a later message's slots taken from a flit after the failed one); beats that are
  no expected message's first bytes (a duplicate, a damaged header's wrong tags, or a message's
  committed first part continued with a later flit's tentative slots after a rollback) are allowed
  by any failed copy or fault of the direction in the window. A message may be aborted more than
  once: after a rollback its egress may start again on the tentative slots of a flit that fails in
  turn. Faults the lane model cannot place in a flit (random and one-shot word flips, data-block
  flips, dead lanes, trainings) allow aborts on any VC of their direction in the same window. An
  abort whose beats are not the first bytes of the expected message (slots of a duplicate, or taken
  with the wrong tags of a damaged header) needs a failed copy or fault in the window on any VC of
  the direction. Each abort is counted per direction and VC (the prediction of the per-VC
  ``RXB_ABORT`` events, codes 0x088 + VC, in the counter check: the ``ct_*`` tests plan them first,
  with ``MSG_OUT``, ``CRC_ERR``, ``NACK_SENT``, ``REPLAY`` and ``EPISODE``).
* Placed flit errors: the next new data flit (or the next into whose slot 0 a message of the
  flit before it straddles, optionally with at least a given number of its slots there; or the
  flit of a given SEQ, or the first such straddled flit among a given number before it; or
  several new flits in a row), hit in the header block (scrambled payload bit 5, as
  ``corrupt_seq``: SEQ bit 0 and two slot-code bits after the descrambler) or in a block of a
  later block time (one scrambled payload bit of 0 to 5: the descrambler's copies stay in the
  block). Each is one CRC error of the receiver view and one episode of the model. The
  straddled placements of ``ct_row0``, ``ct_last_row``, ``ct_crc_field``, ``ct_backpressure``,
  ``ct_mixed`` and ``ct_mode`` ask for a message with a whole beat of slots (``ROW_W`` / 128:
  four at SOCKET, one at TESTCHIP) in the flit before: its first beat can leave before the bad
  flit's verdict. At SOCKET a tentative entry reaches the receive buffer only about three lane
  cycles before its flit's verdict entry, so a message whose first beat needs slots of the bad
  flit has in practice not begun egress at the rollback and is rolled back silently, which the
  specification allows. A message that straddles into the bad flit keeps only its TLAST beat
  back for the verdict (its other beats, in the bad flit's first slots, have left by then), so
  with no backpressure its abort beat replaces its last beat. The straddling-out
  placement (``ct_mid_abort``) is chosen once both header blocks are in (the receiver view takes
  that flit then, and the error lies in a later block time): the flit's last slot holds a
  message of a given VC that began in the flit with a given range of its slots there, continues
  into the next flit (which streams nothing behind the bad verdict) and is the flit's only
  message of that VC, so that no earlier end of the VC waits for the verdict ahead of it.
  The lane model records, per placed flit, the time its first resend
  entered the channel; the abort check records each delivery of a message that straddles into a
  placed flit and whether its first beat was presented before that resend (it had begun egress
  and waited for the replay).
* Cover: ``cg_abort`` in ``c2c_cov_if``: the beat the abort replaces (after the first, a middle,
  or in place of the last beat), backpressure during the message, the flits the message spans
  (one or two: a message of at most five slots cannot span three flits of 14 or 15 slots),
  crossed as position x backpressure and span x backpressure.
  A middle beat with no backpressure needs a message with beats missing at the rollback beyond
  its TLAST beat: at TESTCHIP ``ct_mid_abort`` reaches it (and demands it); at SOCKET a message
  has at most two beats. ``dv/bin/cover_report`` lists the five groups of the per-landing runs;
  ``cg_abort`` is read from the ``ct_*`` runs' coverage files with ``verilator_coverage``.

==================  ========================================================  =====================
Test                What                                                      Figure
==================  ========================================================  =====================
ct_row0             full load, sizes 1 to 5 slots; per direction six new      straddling messages
                    flits hit in the header block, each one a message with a  begun before the
                    whole beat in the flit before straddles into; SEQ         resend, per direction
                    damaged, so the flit streams nothing: no abort at all,
                    each straddling message delivered once, at least one per
                    direction begun before the bad flit's resend
ct_last_row         the same placement, hit in the first block of the last    straddling aborts
                    row: the flit streams and rolls back; at least one        per direction
                    straddling message aborted per direction, redelivered
                    whole
ct_crc_field        as ct_last_row, hit in the last block (errors at a bit    as ct_last_row
                    of slot 14's last bytes and two bits of the CRC field)
ct_backpressure     as ct_last_row (eight flits), TREADY low half of the      back-pressured
                    cycles at every VC master: at least one aborted message   aborts
                    per direction met backpressure
ct_two_bad          four times per direction two new flits in a row hit       aborts per direction
                    (one episode each pair): at least one abort
ct_mid_abort        full load on every VC but the last (1 to 4 slots), one    middle-beat aborts
                    five-slot message at a time on the last VC; per           without backpressure
                    direction six flits hit in the last row's first block,    per direction
                    each ending with a last-VC message that began in it with
                    three or four slots and is its only message of that VC:
                    at TESTCHIP at least one such message per direction
                    aborted at a middle beat with no backpressure; skipped
                    at SOCKET (four slots a beat: no middle beat)
ct_seq_wrap         two SEQ wraps per direction, flits up to 1022 and 1023    replay runs across
                    hit (at SOCKET, 100 words of channel delay each way: the  the wrap, aborts
                    first of the 48 flits before that SEQ that a message
                    with a whole beat before straddles into, else that SEQ's
                    flit): two replay runs across the wrap, at least one
                    abort
ct_mixed            A in cut-through, B store-and-forward; flit errors both   aborts per direction
                    ways: aborts in direction 1 (at least one), none in 0
ct_lane_death       full load, an active lane of direction 0 dies: retrain    lane cycles to link
                    onto the spare, aborts only near faults, every message    up
                    once and in order
ct_mode             store-and-forward with flit errors (no abort); RX_CTRL 1  relink lane cycles,
                    applied with the link up (status unchanged), link reset:  aborts per phase
                    cut-through with aborts both ways; RX_CTRL 0, link
                    reset: no abort again
ct_latency          the latency test's sweep in cut-through, A to B (as       worst of the sweep,
                    fec_latency: both directions near the CPU limit), first   core cycles
                    beat accepted to the TLAST beat's handshake; at most 52
                    core cycles at SOCKET
ct_tput             the throughput test in cut-through: at least 0.68         msg per lane cycle
                    messages per lane cycle each way at SOCKET, no abort      each way
ct_loss             RT 100 (delay 50 each way), the throughput load; clean,   clean rate, loss in
                    one flit per direction hit, clean windows of 3000 lane    lane cycles
                    cycles: loss at most RT + 40 lane cycles at SOCKET
ct_random           the random test's streams and backpressure with random    --
                    bit errors (2 ppm per lane) in cut-through
ct_clean            random traffic with backpressure, no fault: no abort,     --
                    no replay; the planted bug's cut-through run
==================  ========================================================  =====================

What was run (each test's binary run alone, as ``dv/bin/run_tests`` runs it, seed 1, on the
receive check's streaming rule, the receive buffer's link-reset ending and the replay's
handshake merged): at TESTCHIP the fifteen tests pass (and ``ct_len``); at SOCKET all but two
target misses, ``ct_latency`` (54.1 core cycles to the far TLAST, worst of the sweep, against
52; 47.8 / 51.2 minimum and mean) and ``ct_loss`` (137.6 and 140.9 lane cycles lost against
140). Figures: ``ct_row0`` no abort either way, each direction's six straddling messages
delivered once, all six begun before the bad flit's resend, at both configurations;
``ct_last_row`` and ``ct_crc_field`` six straddling aborts of six placed flits per direction at
both configurations; ``ct_seq_wrap`` two replay runs across the wrap per direction, hit flits
975 to 1009 at SOCKET (1022 and 1023 at TESTCHIP); ``ct_mixed`` eight aborts in direction 1 and
none in direction 0 at both configurations; ``ct_tput`` 0.749 and 0.748 messages per lane cycle
at SOCKET. The same binary, seed and plusargs give the same run (``ct_mixed`` twice at SOCKET:
identical logs but for the wall and CPU times). With the straddled placements asking for any
message that began in the flit before, ``ct_last_row`` and ``ct_crc_field`` had 0 and 3
straddling aborts of six at SOCKET and ``ct_seq_wrap`` no abort in direction 1: there only a
message with its whole first beat in the flit before had begun egress at the rollback.
``ct_mid_abort``: at TESTCHIP each direction's six messages straddling out of the placed flits
aborted, six and four of them at a middle beat with no backpressure (52 us simulated); at
SOCKET no abort (those messages had not begun egress at the rollback), the demand skipped.
``cg_abort`` over the ``ct_*`` runs of both configurations: 17 of 17 bins, ``middle_x_none``
hit 10 times, all in ``ct_mid_abort`` at TESTCHIP.

Lane repair state, deskew, receive length, FEC lane loss, register and reset checks
-----------------------------------------------------------------------------------

Tests in ``dv/env/tests`` written from the lane format page (Deskew, PRBS), the protocol page
(training, retrain causes, lane repair), the gys_train unit page (Return to full width,
Far-end return: the rules a clear, a return and a stale request follow), the events page, the
FEC page and the registers page (APB4 protocol, WC). ``c2c_test_repair_base`` holds their
common steps: the sideband off (``SB_CTRL.EN`` 0), a forced failure, a wait until both ends
read given ``LANE_FAILED`` sets and are up at a given width (registers, polled), and a watch,
lane cycle by lane cycle, that both ends keep them with no retrain. The lane model gains one
fault for ``prbs_clear``: a burst that inverts every n-th 66-bit word of a lane wholly, each
wrong bit counted (``burst_left``, ``burst_every``, ``burst_bits`` of ``c2c_lane_if``).
``reset_both`` can drop every TVALID at the instant the block reset falls (``valid_low``), and
writes each end's LANE_ENABLE while the transmit ready holds the link reset (``lane_enable``,
every lane by default: not written). ``enable_invert`` is ``enable_return`` on another channel:
its ``set_channel`` (the bring-up's channel, ``random_lanes`` in ``enable_return``) leaves no
skew and one wire inverted (``invert`` of ``c2c_lane_if``, set a lane cycle after time 0, when
the interface has cleared its controls), so that a lane one end never trained comes back with a
polarity it must learn from inverted TS (protocol page, training).
Each runs once per configuration (seed 1) in ``make test``, seeds 2 and 3 in ``make regress``.

==================  ========================================================  ======================
Test                Stimulus and checks                                       Figures (MEASURED)
==================  ========================================================  ======================
skew_beyond         from reset, clean channel, spare free, WATCHDOG 6000      lane cycles to link
                    (forced): one lane in use of A to B late by 14 blocks     up; B's DESKEW_OVF
                    (TESTCHIP, deskew FIFO 4) or 24 (SOCKET, 16): within      per logical lane
                    20,000 lane cycles both ends up at full width, B's
                    LANE_FAILED the late lane alone (A's at most it), B's
                    DESKEW_OVF at least 1 on the late logical lane and more
                    than on any other (snapshot at link up, unchanged at the
                    end); traffic after it delivered exactly once
skew_depth          the same with the lane late by exactly DESKEW_DEPTH       as skew_beyond
                    blocks
repair_stale        sideband at its reset settings: A fails its receive       lane cycles until the
                    lane 0 (FORCE_FAIL), back on the spare, CLEAR_FAILED      clear settled; stable
                    200 lane cycles later: both ends at full width with no    windows
                    lane failed, and for 5,000 lane cycles no retrain and no
                    lane failed at either end (LANE_FAILED 0 / 0 read 2,000
                    and 5,000 lane cycles after), whatever B's repair
                    request does after the clear
repair_stale_dead   A fails the spare, a lane in use of A to B dies (the      as repair_stale
                    link narrows), 5,000 lane cycles later it is alive and A
                    clears: full width, no lane failed, stable as above
lane_return         sideband off, traffic: lanes 0 and 1 of A to B die one    lane cycles to the
                    after the other (spare, then narrower): for 9,000 lane    return
                    cycles with lane 0 dead no retrain at either end; lane 0
                    back clean: within 8,000 lane cycles (RETURN_CYCLES 4096
                    and a retrain) full width, LANE_FAILED 0x2 at both ends,
                    stable 2,000 lane cycles
lane_return_sw      sideband off, traffic: B fails two lanes in use by        --
                    software, each after a SW_RETRAIN, the link narrows: for
                    10,000 lane cycles no retrain at either end, the width
                    and both forced lanes stay
clear_twice         sideband off, traffic: twice A fails the same receive     --
                    lane (FORCE_FAIL), back on the spare, CLEAR_FAILED 600
                    to 1,200 lane cycles later: 6,000 lane cycles after each
                    clear both ends read LANE_FAILED 0 and are up at full
                    width in both directions
enable_return       B's LANE_ENABLE leaves two lanes out at the block reset   lane cycles from the
                    (TESTCHIP 0x001, SOCKET 0x1CF), A's every lane: both up   release to link up, to
                    at x1 (SOCKET x4), A with those lanes failed, B with      full width per end,
                    none; traffic 500 lane cycles, drained; every lane        and from the link up
                    enabled at both ends, A's LINK_DISABLE for 300 lane       after SW_RETRAIN to
                    cycles (B takes its link reset in the handshake, lanes    full width
                    up); traffic from the relink on: within 20,000 lane
                    cycles of the release both ends up at full width both
                    ways with LANE_FAILED, FAIL_REASON0 and FAIL_REASON1 0,
                    and so to 20,000 (polled); A's SW_RETRAIN: the same
                    within 1,000 lane cycles of the link up, and so to
                    20,000 after the command; every message delivered
                    exactly once
enable_invert       as enable_return on a clean channel (no skew) with one    as enable_return
                    wire inverted, into A, of the highest lane B leaves out
                    (TESTCHIP lane 2, the spare; SOCKET lane 5), which A
                    never trained and must take back with its receive
                    inversion learnt in the retrain that adds it; the same
                    checks: full width and LANE_FAILED, FAIL_REASON0 and
                    FAIL_REASON1 0 at both ends after the release and after
                    the SW_RETRAIN
ct_len              cut-through at both ends, messages of 3 to 5 slots on     IRQ_ERR_RAW of both
                    every VC, six single wire bit errors per direction in     ends
                    the header block of new data flits (every other one
                    straddled into): every message once, whole and in order
                    (aborts as specified, ``c2c_ct_check``), RXB_LEN_ERR 0
                    on every VC at both ends (counters), IRQ_ERR_RAW bit 7
                    clear at both ends
fec_lane_fail       ``+fec=1``, full load, six rounds each ended by A's       errors placed,
                    CLEAR_FAILED: a single wire bit error every 150 lane      retrains
                    cycles per direction on random lanes at the reset
                    BIP_THRESH until a lane has failed (by BIP; required),
                    and the link retrains: no assertion fires, every
                    message delivered exactly once
fec_lane_death      ``+fec=1``, full load, no bit error: each round a lane    lane cycles to each
                    in use of A to B dies and the link retrains without it;   relink
                    alive again before the clear: as fec_lane_fail
prbs_clear          PRBS-7 on every lane of both ends; bursts on one lane of  B's PRBS_ERR_CNT at
                    A to B, every sixth word inverted for 120 lane cycles     each read
                    (1,320 wrong bits, lock kept): 3,000 lane cycles after
                    the first, B's count of the lane reads the lane model's
                    count, the other lanes 0; after the second, a clearing
                    write 40 lane cycles after its last word: the read right
                    after it and one 2,000 lane cycles later read 0; then
                    PRBS off, block reset, traffic
reg_pstrb           link up and idle: at both ends every RO register of the   RO registers written
                    register model (every block, every CNT_VAL word) read,    per end
                    written with PSTRB 0 and the complement, read again: no
                    PSLVERR, value unchanged (predicted, or for a live one
                    the same read, but SB_TX_PKTS, SB_RX_PKTS and
                    REPLAY_STATUS, which the idle link moves)
reset_valid         both ends LINK_DISABLE: every VC's queue fills (TVALID    lane cycles to link up
                    high, TREADY low on every VC of both ends), then the      after the reset
                    block reset with every TVALID low at the same instant:
                    no assertion fires, the link comes up, traffic delivered
                    exactly once
==================  ========================================================  ======================

Counters: ``skew_beyond`` and ``skew_depth`` select DESKEW_OVF of every logical lane as their
own event (``P_DESKEW_OVF``, code 0x1A0 + lane) and predict at the end the counts they read at
link up; ``ct_len`` selects RXB_LEN_ERR of every VC (predicted zero, as everywhere). The lane
tests above take the lanes plan, but ``enable_return`` and ``enable_invert``, which compare no
counters (section Counters). ``prbs_clear`` checks the counters of its traffic part only (its
block reset clears them).
