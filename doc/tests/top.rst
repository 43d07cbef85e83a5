Top level
=========

Bench ``dv/top/c2c``: two ``gys_c2c`` instances, A and B, back to back through a lane model
(``c2c_lane_channel``) per direction. The two ends' lane clocks are 200 ppm apart, their core
clocks 100 ppm apart; each receive lane runs on the clock recovered from the far end's transmit
lane clock, so each end's elastic buffers see the 200 ppm. The lane model gives each lane a bit
delay (skew), a common channel delay, pair inversion, random bit errors at a rate, one-shot bit
flips (anywhere, or in the payload of the next data block) and lane death (garbage, no signal
detect). The PHY's transmit ready is driven per direction.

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
  samples; cover points of the delivered traffic (VC x size x poison).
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
latency             one message at a time on an idle, zero-delay link, eight  at most 60 core cycles
                    messages, both directions                                 (SOCKET)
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
==================  ========================================================  ======================

The lane model descrambles each lane's stream as it enters (the far end's transmit words are
block-aligned), so it can corrupt every AM of a lane, the data flit of a given SEQ in its
original and in its replays, or a NACK flit, always in a single block (scrambled payload bit 0
or 5: the descrambler's copies fall 39 and 58 bits later in the same block). It also marks the
AM and SKIP blocks as they leave, so the bench counts the SKIPs that leave in another lane's AM
block time and that the receiving elastic buffer then deletes.

The join hold and the alignment watchdog are those of OpenFibre: User Guide (SpaceFibre node
core), section 10, as the training page of the specification restates them.

Tuning values other than the reset values (AM and SKIP intervals 32 in ``skip_at_am``, which
put every SKIP in the block time right after an AM; a watchdog of 8192
at SOCKET in ``am_watchdog``) are forced onto both ends' lane tuning values by the bench
(``c2c_tune_if``) until the register unit can write them. The join hold (4096) and the watchdog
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
SEQ wrap, death in replay, SKIP deleted at an AM). The bench is built with
``--coverage-user`` (``dv/top/c2c/vflags``); each run writes its coverage file
(``+verilator+coverage+file+`` in the ``runs`` lines) and ``dv/bin/cover_report`` merges them
with ``verilator_coverage`` and lists every bin with its count, failing when a file or a
covergroup's bins are missing. The model's own count of VC x size x poison stays as a
cross-check (``cover_bins_vc_size_poison``).

Figures are printed as ``MEASURED c2c_<test> ...`` lines and collected by ``make test``; the
README gives them. Runs: ``dv/top/c2c/runs`` (both configurations, fixed seeds).

Not covered here: tuning values beyond the forced ones above are covered by the register tests;
near-end loopback and PRBS modes at the top level are covered there too, and by the lane bench;
no line or branch coverage is collected.
