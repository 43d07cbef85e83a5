Test plan
=========

How tests run
-------------

``make test`` runs ``dv/bin/run_tests``: every bench folder under ``dv/unit`` and ``dv/top`` with
a ``runs`` file is built once per configuration with Verilator (assertions on, random initial
values of every register, line and branch coverage instrumentation) and run once per listed
seed. A run passes when it prints ``TEST PASSED`` and exits cleanly; assertion failures,
``$fatal``, the bench's cycle watchdog and the runner's limits (CPU time per run, and a
wall-clock guard) fail it. Runs listed in ``dv/known_failures`` are reported but do not fail the
suite; each is also in the README's known issues with its reason. A line names the bench, the
configuration, the seed and the test; a bench's default run (a runs line without ``+test=``)
matches only a line without a test name, its reason two spaces after the seed. Measured figures
are printed as ``MEASURED`` lines at the end of the runner's output.

Run sets
~~~~~~~~

Each ``runs`` line belongs to one of two sets; no test is in neither.

- The per-landing set (``make test``, and so ``make ci``): the lines without a prefix. At the top
  level every test runs once at each configuration, seed 1 (178 runs: 89 tests, the FEC,
  AM bit-error and cut-through tests included). Each unit bench keeps every test at least once
  at each configuration where it ran before the split: the first seed of each test and
  configuration, and the seeds that a bench page singles out for a behaviour of their own
  (``lane``: ``bip`` at SOCKET seeds 4, 7 and 8, ``deskew_max`` at SOCKET seed 5, ``eb_overflow``
  seed 2 at both configurations; the ``lane`` run with the largest AM interval and its own
  ``+cycles``). The ``fec`` bench runs its SOCKET and TESTCHIP widths (512 and 128 bits, the
  widths the top level reaches); its 1024-bit build is in the regression. The ``sb`` bench keeps
  all of its runs (one seed per test and configuration already), and the common-cell benches
  every seed (a run takes under a second of CPU beside the build). 493 runs in all.
- The regression (``make regress``, outside ``make ci``): every line, the per-landing ones and those
  that start with the word ``regress``: the other seeds of the unit benches, the ``fec`` bench's
  1024-bit build, the top-level tests on seeds 2 and 3 at both configurations (TESTCHIP seeds 2
  and 3 were per-landing runs before; they moved here to bring the two-core ``make ci`` time
  down, the same tests and checks staying per landing on seed 1), every top-level test on seeds
  7 and 8 at both configurations, and the
  ``+counters`` lines of ``random``, ``crc_error`` and ``reg_inject`` (seeds 4 to 6, both
  configurations; the counter check now runs in every top-level test but four, so the plusarg
  changes nothing and these lines are more seeds of the same runs), the FEC tests on seeds 2
  and 3 at both configurations, and ``crc_loss`` at SOCKET at two other phases of the error in
  the flit grid (seeds 4 and 5, ``+crc_loss_wait``). 1,219 runs in all.

Each per-landing run is the same run, with the same plusargs and checks, as the line it came
from; four top-level tests were then shortened in both sets (below). Figures that the README gives
as a range over seeds were measured over the seeds that are now in the regression.

Shorter sideband-bound runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The longest top-level runs spend their time on the sideband or on register accesses, whose rate
is fixed: at the shortest half period of the forwarded clock (H = 4 core cycles, the floor of
``SB_CTRL``) one 64-bit packet takes about 1.2 us, a remote access about 2.4 us, and each packet
lost waits for the retransmit timer. Three of the four tests already ran the sideband at H = 4,
so the divider gives nothing more; their runs were cut where a wait outlasted its case or a
repetition added no case the others do not make. Every check of each test is kept, and no
tuning value the test's intent rests on changed (divider, retransmit timer, error rate,
injection spacing).

The waits for the resends to end are a poll of both ends' ``SB_STATUS`` until no sequenced packet
is outstanding at either end in the same poll (``wait_sb_quiet`` of ``c2c_test_reg_base``, every
100 lane cycles, failing after 20,000): once every packet sent has been acknowledged, no resend
is still to come and every counter has its final value, which a fixed wait only assumed.

=================  ===============================  ===============================================
Test               What it checks                   What the shorter run still checks
=================  ===============================  ===============================================
``sb_errors``      remote accesses of both ends at  the same checks on 3 rounds of GO, SCRATCH
                   once under 3,000 bit errors per  write and read per end instead of 6 (11
                   million both ways: none lost or  accesses of each end; at TESTCHIP seeds 1 to 3,
                   done twice (INJ_COUNT exact,     71 to 82 packets on the wires each way and 10
                   each read the last value         to 18 CRC errors and 9 to 22 retries at each
                   written), CRC errors and         end, against 128, 17 to 21 and 20 to 22 at seed
                   retries seen, packet counters    1 before); the settle of 5,000 lane cycles
                   against the wires                after the errors is the poll for no packet
                                                    outstanding
``sb_crc_inject``  per injection one failed frame,  the same injections (2 single at each end, 4
                   one far-end CRC error            repeated) and checks, with the same packets hit
                   (register, event, interrupt,     at TESTCHIP seed 1 as before; each of the eight
                   sticky), one resend per          fixed waits (2,000 lane cycles before each part
                   sequenced packet lost, accesses  and after each single injection, 4,000 after
                   exact, INJ_COUNT equal to the    the repeat run) is the poll for no packet
                   requests                         outstanding
``sb_remote``      remote accesses of each          2 SCRATCH write and read pairs per end instead
                   register class from both ends    of 4 (the second write still replaces the
                   at once, the far end's           first); every other access and check as before
                   LAST_ACCESS unchanged, the far
                   end's link interrupt
``reg_access``     the register map of both ends    every access as before (about 1,600 APB
                   through their APB ports (reset   transfers per end, which set its length: the
                   values, RW, RO, W1C, WC, WO,     test makes no remote access); the fixed 5,000
                   W1S, interrupts, APPLY, holes),  lane cycles after the link returns from the
                   a block reset, traffic           LINK_DISABLE writes are gone: the per-end
                                                    checks that follow compare no register that
                                                    follows the link, and the interrupt checks,
                                                    which need a quiet link, come after them
=================  ===============================  ===============================================

CPU seconds (user and system) and simulated time of seed 1, before and after, as the runner
prints them (``JOBS=2 dv/bin/run_tests '^c2c$'`` with only these runs in ``dv/top/c2c/runs``),
on the shared machine: load average 19 to 36 on its eight cores, and beside the runs the flow's
synthesis of TESTCHIP (``nice``), so the CPU seconds are up to twice those of a quiet machine
(TESTCHIP ``sb_errors`` took 46 s of CPU before on a quieter machine, as ``dv/top/c2c/cflags``
records) and vary with the load; the simulated time does not. Two SOCKET figures before are of
the same command line run outside the runner on the binary built before the change, two runs
side by side: ``sb_errors`` reached the runner's CPU limit of 400 s in the runner (394.7 s, not
finished) and took 331.0 s without the limit; ``sb_crc_inject`` had not run in the runner.

=================  ===============  ===============  ===============  ===============
Test               SOCKET CPU s     TESTCHIP CPU s   SOCKET us        TESTCHIP us
                   before / after   before / after   before / after   before / after
=================  ===============  ===============  ===============  ===============
``sb_errors``      331.0 / 203.7    94.6 / 44.7      318 / 205        303 / 165
``sb_crc_inject``  178.4 / 124.9    50.7 / 38.2      161 / 143        161 / 141
``sb_remote``      151.2 / 108.5    36.8 / 28.1      118 / 105        121 / 107
``reg_access``     167.0 / 118.7    43.7 / 33.7      140 / 128        140 / 128
=================  ===============  ===============  ===============  ===============

In simulated time the four runs are 21 % shorter at SOCKET (737 to 581 us) and 25 % at
TESTCHIP (725 to 541 us); ``sb_errors`` most (36 % and 46 %), the others 9 to 12 %. At
TESTCHIP the after runs of seeds 2 and 3 took ``sb_errors`` 39.0 and 58.4 s (155 and 206 us),
``sb_crc_inject`` 37.0 and 33.0 s, ``sb_remote`` 27.7 and 29.9 s, ``reg_access`` 33.7 and
30.0 s. The per-landing runs of the four tests (SOCKET seed 1, TESTCHIP seeds 1 to 3) took
989 s of CPU after; before, with the TESTCHIP seeds 2 and 3 taken as long as seed 1 (not
measured), about 1,500 s: some 500 s of CPU, about four minutes of a two-core ``make ci``,
against the 15.6 minutes ``make ci`` is over its aim. ``reg_access`` is bound by its APB
transfers, not by the sideband, and the sideband tests by packets that each carry a check; a
shorter CI needs the other measures of the README (a kept ccache, fewer TESTCHIP seeds).

Expected values come from reference models and independent implementations written from the
specification (bit-serial CRC, scrambler and PRBS references, the go-back-N model, the QoS and
packing model, the receive-buffer and credit model, the top-level transaction model with its
loopback variant, the credit-flit rule, and the sideband injection model read from the frames on
the wires), never from the design.

Benches
-------

.. toctree::
   :maxdepth: 1

   tests/common
   tests/tx_path
   tests/link
   tests/lane
   tests/rx_path
   tests/fec
   tests/sb
   tests/dbg
   tests/regs
   tests/top

Deliberate test bugs
--------------------

``make test`` then runs ``dv/planted/run_planted``: each deliberate test bug of
``dv/planted/bugs.tsv`` is applied to a copy of ``rtl`` and ``dv`` under ``build/planted/<n>``
whose top-level ``runs`` file is the one run of the bug, and the copy's own runner builds and
runs it, with the runner's flags and through the main tree's ccache, so that the files the edit
leaves unchanged are not compiled again. The run must fail, for the reason given. The script
fails when a planted bug is not caught, is caught for another reason, or does not build.

========================  ============================  ============================  ============
File                      Old text                      New text                      Test
========================  ============================  ============================  ============
rtl/replay/gys_replay.sv  ``replay_req_nxt    =         ``replay_req_nxt    =         top
                          replay_want;``                replay_want || start_new;``   ``linkup``,
                                                                                      TESTCHIP
========================  ============================  ============================  ============

The bug replays after every new data flit, so every flit is sent at least twice; the data
delivered stays right, and only the scoreboard's replay and duplicate counts catch it: the log
must show "sender replayed N times, the model predicts 0" or "duplicate flits in a run without
errors".

Top-level debug checks shown to fail
------------------------------------

The debug-unit checks against the bench's own observation were each shown to fail once, by
hand, with the expected value perturbed in a copy of the bench (not committed, not part of
``make test``); TESTCHIP, seed 1:

=========================  ==================================  ====================================
Check                      Perturbation                        Failure
=========================  ==================================  ====================================
``c2c_hist_check``         each measured round trip one lane   ``dbg_hist_near``: "end A HIST_MIN
                           cycle longer (``c2c_rtt_watch``)    66, want 67"
``c2c_trace_check``        REPLAY_FLIT not recorded            ``dbg_trace``: "entry 41 (code
                           (``c2c_evt_watch``)                 0x023 ...) is not the bench's event
                                                               3: code 0x026 ..."
RX_DATA count              every data flit sent counted, not   ``dbg_trace``: "end 1 corrupted
                           only new SEQs                       flit 0 of direction 0: 1 RX_DATA
                                                               entries, the far end sent 2 new
                                                               data flits"
``c2c_cnt_check``          one more message predicted out      ``random`` (no ``+counters``): "end
                           per VC (P_MSG_OUT)                  0 counter 1 (P_MSG_OUT, code
                                                               0x070): 473, the model predicts 474"
=========================  ==================================  ====================================

The checks against the lane models' link-layer view failed for real while they were written
(TESTCHIP, seed 1), each on a behaviour the bench first predicted wrong and now handles as the
bench page says: ``lane_death`` "end 0 counter 1 (P_TX_DATA, code 0x020): 288, the bench
predicts 287" (the framer counts a flit the retrain drops in the transmit pipeline: a lower
bound after a retrain), ``reg_inject`` "end 0 counter 4 (P_REPLAY, code 0x022): 4, the bench
predicts 6" (an injected SEQ error looks like two replay runs on the wire), ``degrade``
"P_RETRAIN ...: 2, the bench predicts 3" and ``clear_race`` "4, ... 3" (training phases are not
retrain starts), ``dbg_trace`` "entry 0 code 0x02d ts 2956, -311 core cycles after the bench's
observation 0 of the code" (the link-init handshake's CK_INIT flits in place of null flits
while the traces were armed; the test now ends the handshake first and fails if a flit passes
during the arming).

Top-level FEC tests
-------------------

The FEC mode of the block (Forward error correction page, "FEC mode in the block") at the top
level: six tests in ``dv/env/tests`` (``c2c_test_fec_*``), each once per configuration in
``make test`` (seed 1) and on seeds 2 and 3 of each configuration in ``make regress`` (12 and 24
runs). Expected values come from the specification, the reference codec ``fec_ref_pkg``
(``dv/unit/fec``, written from the same page by another hand, used as it is; it runs its own
self-test against the page's generator and worked examples at every bring-up of a FEC run) and
the reference model, never from the design.

Environment:

* Mode selection: ``+fec=<0|1>`` sets both ends' offer (``FEC_CTRL.REQ``), ``+fec_a`` and
  ``+fec_b`` one end each; without them FEC stays off, the reset value, and every other test
  runs as before. ``REQ`` is a link-reset field: after the block reset, while the PHYs' transmit
  ready still holds the link reset, the environment writes ``FEC_CTRL`` (``REQ``, ``UNC_WIN`` at
  its reset value) at each end that offers and applies it, and the link reset latches the offer
  (``c2c_env::fec_write``); ``fec_neg`` changes an offer the same way and takes a link reset with
  ``LINK_DISABLE``. An earlier version forced the applied value instead; the force made Verilator
  evaluate the lane-domain logic of both ends in its active region and nearly doubled the CPU of
  every top-level run (SOCKET ``random`` seed 1: 50.4 s without it, 89.8 s with it, 42.9 s with
  the register write).
* Reference model: the packing limit, 15 slots a data flit, 14 in FEC mode; every test's final
  checks fail on a data flit above the limit seen on the wire, and ``peak_msg_rate`` gives the
  most messages a direction can carry (0.70 of 80 bytes per lane cycle at SOCKET's x8 in FEC
  mode).
* Lane model at the channel entrance (``c2c_lane_channel``, ``c2c_lane_if``): in FEC mode it
  takes every flit whole from all active lanes (the transmit lanes are aligned, so each carries
  its blocks of a flit in the same block times) and checks that bytes 236 to 255 are those of
  the reference encoder over the framer form (null idle flits against its constant line form),
  that the CRC-32 of the framer form is right and that a data flit has at most 14 slots with a
  zero slot-14 code. Its receiver view (the protocol page's receiver, feeding the counter and
  trace predictions of flit counts) then follows the flit once it is complete, with the time of
  its first block: a flit the far end's decoder restores is received good. The lane model
  counts the TS blocks of each kind (TS1/TS2, TS1F/TS2F); a run with a ``+fec`` plusarg requires
  the kind of each end's offer only.
* Wire errors placed by the lane model: a burst of 1 to 64 scrambled payload bits on one lane,
  all flipped, decided one block late (when the next block on the lane is known to be a flit
  block too, so that the descrambler's copies 39 and 58 bits later stay in flit blocks and no AM
  or SKIP is hit; this needs a channel delay of a word, which the error tests set). A
  descrambler of the error stream gives the wrong bits of each block; they are put into the
  bytes of the flits they land in, and the reference decoder predicts the far end's verdict
  (good, corrected with its symbols per logical lane, uncorrectable, or corrected to another
  codeword, which CRC-32 decides), so the flits hit and the verdicts are known exactly.
* An ``INJ_FEC_SYM`` request the test makes is given to the lane model with its effective fields:
  the next flit that is not in line form must be, once the injection's pattern is taken off
  (lane, first lane byte, count and value checked on the wire).
* Counters: ``fec_ber``, ``fec_burst`` and ``fec_inj`` program a plan of their own at both ends
  through the register agents once the link is up and before the first error (the bench's
  counter check ``c2c_cnt_check`` uses every counter and is off in these runs), then compare the
  snapshot, taken on the quiet link after the final checks, exactly: ``EVT_FEC_CORR``,
  ``EVT_FEC_UNCORR``, the histogram ``EVG_FEC_HIST`` and the per-physical-lane symbols
  ``EVG_FEC_SYM`` against the reference decoder's verdicts of the far channel; ``CRC_ERR``
  against its receiver model; ``NACK_SENT`` and ``REPLAY`` against the NACK flits and replay runs
  entering the end's channel; ``EVT_INJ_FEC`` against the injected flits seen; ``FEC_UNC_IRQ``
  zero (``UNC_THRESH`` at its reset value). At TESTCHIP the first eight of the plan are counted.
  ``fec_tput``, ``fec_latency`` and ``fec_neg`` keep the bench's counter check.

====================  ===========================================  ================================
Test                  What it checks                               Derivation of the expected
                                                                   values
====================  ===========================================  ================================
``fec_tput``          FEC at both ends (``FEC_STATUS`` 1, 1, 1),   14 slots a flit, 2.8 messages
                      both directions, all VCs, 80-byte messages,  of five slots, a flit every
                      no errors; messages per lane cycle each way  32 / W lane cycles: at most
                      over 6,000 lane cycles (MEASURED); at least  0.70 at x8, 0.175 at x2 (the
                      0.68 at SOCKET, never above the peak; flits  model's peak, with two flits
                      of 14 slots seen, none above                 of margin for the window)
``fec_latency``       the latency test's idle sweep (offsets       none beyond printing: the
                      against the grid, AM and SKIP) in FEC mode,  error-free decoder adds one
                      A to B (the latency test's SOCKET run of     lane cycle (pass mode), printed
                      both directions is near the runner's CPU     with the figures
                      limit); minimum, mean and worst printed
``fec_ber``           single wire bit errors at random bits of     spacing from the page's
                      random flit blocks on random lanes in use,   analysis: 3 wrong symbols at
                      both ways under full load (40 per direction  most per error, in at most two
                      at SOCKET, 16 at TESTCHIP): no NACK, no      flits; errors 32 / W + 2 lane
                      replay, no CRC error, nothing lost or        cycles apart never share a
                      duplicated; the far end's ``EVT_FEC_CORR``   flit; on one lane two AM
                      equal to the flits the lane model found      intervals apart (3 errored BIP
                      hit, within [E, 2E] for E errors;            bits each, threshold 4); the
                      ``EVT_FEC_UNCORR`` zero; histogram (1 to 3   flits hit and their symbols
                      symbols) and symbols per lane                from the error stream and the
                                                                   reference decoder
``fec_burst``         bursts on one lane inside one data flit:     the wrong bytes of an all-wrong
                      41 to 64 bits, 16 bits from bit 7 of a       burst of L bits after the
                      byte, 1 to 15 bits, in a random order per    descrambler, counted for every
                      direction; one NACK and one replay run per   start bit: more than 4 in a
                      burst not restored, none for the others,     codeword for 22 <= L <= 64,
                      nothing lost or duplicated;                  never for L <= 15; the page's
                      ``EVT_FEC_UNCORR`` at least 1 and as         row r = 7 for 16 bits; each
                      predicted, ``EVT_FEC_CORR``, ``CRC_ERR``,    burst's verdict from the
                      ``NACK_SENT``, ``REPLAY`` exact              reference decoder must be the
                                                                   one its kind stands for
``fec_neg``           one end offers, the other not: both          the page: the mode is on only
                      ``ACTIVE`` 0, ``OFFER`` the end's own,       when both offer, ``FAR_OFFER``
                      ``FAR_OFFER`` the other's, TS kinds by       the far end's offer on the
                      offer, full load with 15-slot flits; then    lanes in use, 15 slots a flit
                      ``FEC_CTRL.REQ`` written and applied at the  without FEC, 14 with it
                      other end and a link reset of both ends
                      (``LINK_DISABLE``): FEC on, ``FEC_STATUS``
                      1, 1, 1 at both, full load with 14-slot
                      flits in line form
``fec_inj``           ``INJ_FEC_SYM`` at both ends at once under   consecutive lane bytes
                      full load: 2 bytes, 8 bytes, count 0 with    alternate codewords: n bytes
                      value 0 (one byte, 0x01), 4 bytes from the   are n / 2 symbols per codeword,
                      lane's last byte (one byte): corrected, no   corrected up to 4; the
                      replay; 16 bytes and count 31: NACK and      register's rules for count and
                      replay; the injected flit on the wire is     value; the verdict of each
                      the encoder's line form with exactly that    case from the reference
                      pattern; ``EVT_INJ_FEC``, ``INJ_COUNT``,     decoder must be the case's
                      the far end's FEC events, ``CRC_ERR``,
                      ``NACK_SENT``, ``REPLAY`` exact
``fec_lane_fail``     full load, six rounds each ended by          the FEC page: a copy's verdict
                      CLEAR_FAILED: single wire bit errors 150     comes one lane cycle after its
                      lane cycles apart per direction until a      last row whatever the lanes do;
                      lane fails by BIP (reset threshold) and the  the assertions hold for legal
                      link retrains; no assertion, every message   input
                      once; the bench's counter check
``fec_lane_death``    as fec_lane_fail, each round a lane in use   as fec_lane_fail
                      dying (no bit error), alive again before
                      the clear
====================  ===========================================  ================================

``fec_burst`` sets ``BIP_THRESH`` to 255 at both ends after the bring-up: a burst flips many BIP-8
bits of its lane, which would fail the lane and retrain the link before the FEC path could be
checked (the BIP check is the lane bench's and ``ber``'s). Every FEC test also runs the checks of
every test (messages exactly once and in order, credit balance, NACK and replay counts from the
model's episodes, the credit bound, the RTL assertions).

Alignment-marker bit errors
---------------------------

The damaged AM of the lane format page (Control blocks, Deskew): a few wire bit errors in an AM
no longer cost the alignment. Expected values come from the specification alone: each bench
follows its own wire errors through its own descrambler of the error stream into the AM and the
next block, and predicts from the page's rules (damaged AM within ``AM_TOL_BITS`` = 6 of the 40
type and pattern bits, a failed check and its ``AM_BAD`` event per logical lane, the BIP-8
comparison of the AM's fields, the alignment lost at the fourth failed check in a row or at an
AM lost beyond the tolerance) the failed checks, BIP errors, header errors, bad control blocks,
alignment losses and the flits the copies reach.

* Lane bench (``dv/unit/lane``, bench page): ``am_one``, ``am_row``, ``am_lanes``, ``am_hdr``,
  ``am_over``, ``am_loss``, each once per configuration in ``make test`` (seed 1) and on seeds 2
  and 3 in ``make regress`` (12 and 24 runs). B's events are compared after every AM.
* Top level (``dv/env/tests/c2c_test_am_biterr.sv``, bench page): ``am_biterr`` and
  ``am_biterr_fec`` (``+fec=1``), once per configuration in ``make test`` (seed 1), seeds 2 and
  3 of each configuration in ``make regress`` (4 and 8 runs). The counter check's plan of these
  tests puts ``AM_BAD`` and ``BIP_ERR`` of every logical lane first.

Run with the merged ``gys_mlane`` of the damaged AM (``dv/bin/run_tests``, ``RUN_SET=regress``
with these lines only): every ``lane`` run of ``make test`` at both configurations passed, and
the ``am_*`` runs on seeds 1 to 3 at both configurations (36 runs, 3 to 4 s of CPU each at
CONFIG 0); at the top level TESTCHIP ``am_biterr`` and ``am_biterr_fec`` on seeds 1 to 3 passed
(11 to 17 s of CPU each; seed 1: 21 AM block times, 8 of them reaching the next flit, 8 CRC
errors, NACKs and replays; with FEC 6 reaching it, 6 flits corrected, no CRC error; link up 393
lane cycles after the fourth failed check). The SOCKET top-level runs were not run (the SOCKET
bench's build did not fit the time). Against the design before the damaged AM (TESTCHIP, seed
1), the lane tests fail at their first damaged AM, and the top-level tests fail after the
alignment losses there: ``am_biterr`` on its scoreboard (messages of direction 1 missing),
``am_biterr_fec`` on a flit of B without its FEC parity (the lane model's line-form check).

The lane bench's ``bip`` (phase 2) and ``align_watchdog`` and the top-level ``am_watchdog``
tests spoil an AM so that the receiver sees none: they now invert three scrambled payload bits
among 0 to 5 (nine wrong type and pattern bits, beyond the tolerance), where one bit (three
wrong) was enough before.

Top-level cut-through tests
---------------------------

The cut-through receive mode (Cut-through receive with late poison) at the top level: sixteen
tests in ``dv/env/tests`` (``c2c_test_ct_*``), the bench page's "Cut-through receive" section
(environment, abort check, placed flit errors, cover; ``ct_len`` in the section after it).
Runs: in ``dv/top/c2c/runs``, seed 1 at each configuration per landing (32 runs) and seeds 2
and 3 of each in the regression (64). Each test also runs every test's checks (every
message once and in order, counts and data; credit balance; NACK and replay counts from the
model's episodes; the counter check with the per-VC ``RXB_ABORT`` events; ``LINK_STATUS`` bit 16
of both ends).

======================  =========================================  ==================================
Test                    Intent, stimulus, checks                   Targets and derivation
======================  =========================================  ==================================
``ct_row0``             a bad flit with a message that began in    aborts from the lane model's
``ct_last_row``         the flit before it with a whole beat of    record of the flits each message
``ct_crc_field``        slots there: full load, sizes 1 to 5       spans and of the failed copies;
                        slots, six such flits per direction hit    one episode per flit (one NACK,
                        in the header block (SEQ damaged: the      one replay); ``ct_row0``: the
                        flit streams nothing), the last row's      flit of a damaged SEQ streams no
                        first block, or the last block (CRC        entry, so no abort (cut-through
                        field); ``ct_row0``: no abort, each        page, slot stream)
                        straddling message delivered once and at
                        least one per direction begun before the
                        bad flit's resend; the others: at least
                        one straddling message aborted per
                        direction
``ct_backpressure``     bad flits while every VC master is         a beat already presented is not
                        back-pressured (TREADY low half of the     withdrawn: the monitor counts its
                        cycles): an aborted message that met       transfer, then the abort
                        backpressure per direction
``ct_two_bad``          two new flits in a row hit, four times     one episode per pair (the second
                        per direction                              fails inside the first's)
``ct_mid_abort``        a bad flit that ends with a message        a beat without the message's end
                        straddling out of it (three or four of     leaves tentatively, the next
                        its five slots in it), the flit's only     flit streams nothing behind the
                        message of its VC: full load on the        bad verdict, so beats are missing
                        other VCs, one five-slot message at a      beyond the TLAST beat at the
                        time on the last VC, six such flits per    rollback (cut-through page,
                        direction; at TESTCHIP at least one        receive buffer); SOCKET: two
                        abort per direction at a middle beat       beats a message, no middle beat,
                        with no backpressure                       the demand skipped
``ct_seq_wrap``         flits up to 1022 and 1023 hit on two       replay runs across the wrap from
                        wraps (SOCKET: a straddled flit among the  the probe, at least two; at
                        48 before, 100 words of channel delay      least one abort per direction
                        each way)
``ct_mixed``            A cut-through, B store-and-forward         aborts only where the receiving
                                                                   end is in cut-through
``ct_lane_death``       a lane of direction 0 dies under load      aborts allowed near the dead
                                                                   lane's faults and the trainings
``ct_mode``             store-and-forward, cut-through and back,   the field takes effect at the
                        each by a link reset (``LINK_DISABLE``),   link reset only; aborts in the
                        load with bad flits in each phase          cut-through phase only
``ct_latency``          idle sweep of the latency test, fabric in  at most 52 core cycles at SOCKET
                        to the far TLAST, A to B                   (x8, zero-delay channel)
``ct_tput``             throughput test in cut-through             at least 0.68 messages per lane
                                                                   cycle each way at SOCKET
``ct_loss``             one bad flit per direction at full load,   at most RT + 40 = 140 lane cycles
                        RT 100; clean, error, clean windows        at SOCKET
``ct_random``           random streams, backpressure, 2 ppm bit    as the ber test: replays at least
                        errors per lane                            one, none without a cause
``ct_clean``            random traffic with backpressure, no       no abort, no replay, no
                        fault                                      duplicate
``ct_len``              messages of 3 to 5 slots, six header-      events page: RXB_LEN_ERR is a
                        block bit errors per direction: every      received message over five
                        message once; RXB_LEN_ERR 0 per VC,        slots; none is sent, and slots
                        IRQ_ERR_RAW bit 7 clear                    a rollback removes are not
                                                                   received
======================  =========================================  ==================================

The planted double-replay bug runs with ``ct_clean`` too: ``dv/planted/bugs.ct.tsv`` holds its
line (TESTCHIP, the same expected messages), to be appended to ``dv/planted/bugs.tsv`` with
the runs (the planted runner's run is "<CONFIG> 1 +test=<test>", so the test sets its modes
itself).

Top-level link-reset, retrain and corrupted-flit tests
------------------------------------------------------

Tests of the link resets that software or a block reset of one end takes, of the transmit
events across retrains, and of the corrupted-flit target through the whole block (both
configurations, ``make test`` seed 1, ``make regress`` seeds 2 and 3; bench page, Top level).
The control flits each end sends are decoded at the channel (SEEN, EPOCH, ACK, credit counts).

======================  =========================================  ==================================
Test                    Intent, stimulus, checks                   Targets and derivation
======================  =========================================  ==================================
``link_disable``        a link reset under traffic: A's            no two messages delivered as one,
                        LINK_DISABLE pulse (1,500 lane cycles),    none twice, order kept; loss only
                        traffic on every VC both ways              of messages accepted before the
                                                                   relink, counted; credit consumed
                                                                   in the new link within the
                                                                   traffic's bounds, then exact;
                                                                   EPOCH differs per handshake
``link_disable_idle``   six link resets of A on an idle link       every message delivered; no
                        (LINK_DISABLE pulses of 100 to 700 lane    CK_INIT with SEEN 0 and no link-
                        cycles), four messages per end once both   init drop after both ends read
                        report done                                done
``block_reset_idle``    as ``link_disable_idle`` with a block      as ``link_disable_idle``
                        reset of A
``init_credit``         500 slots on one VC from B to A, then B's  every control flit from each end's
                        LINK_DISABLE pulse (A takes a link reset   first CK_INIT after the disable:
                        with its lanes up)                         ACK_NONE, counts at most the far
                                                                   buffer's share at first, then
                                                                   forward only
``retrain_counts``      six SW_RETRAINs at A under load            TX_DATA, REPLAY_FLIT, REPLAY,
                                                                   TX_CTRL, NACK_SENT of both ends
                                                                   equal the flits the lanes carried
``crc_loss``            one corrupted data flit at full load from  loss at most RT + 40 = 140 lane
                        A to B, x8, channel 50 lane cycles each    cycles at SOCKET (printed at
                        way                                        TESTCHIP); the first sending to
                                                                   the replay at A's pins printed
======================  =========================================  ==================================

Top-level low-power tests (planned, not run)
--------------------------------------------

The low-power link state (Low-power link state page) is specified and not built; none of these
tests exists yet and none has run. They are planned as twelve tests in ``dv/env/tests``
(``c2c_test_lp_*``), each once per configuration in ``make test`` (seed 1) and on seeds 2 and 3
of each configuration in ``make regress``. Expected values come from the specification and the
reference model, never from the design. Each test also runs every test's checks (every message
once and in order, counts and data; credit balance; NACK and replay counts; the counter check
with the low-power events).

Environment to add:

* Lane model (``c2c_lane_channel``, ``c2c_lane_if``): per physical lane the new
  ``o_phy_tx_elec_idle`` input; a word sent while it is high, and every word for ``+lp_wake``
  lane cycles after it falls (default 512, ``+lp_wake_skew`` spreads it per lane), reaches the
  far receiver as no signal (signal detect and receive valid low; the receive clock keeps
  running). It checks at every entry that each lane of the transmit map carries one good EOT in
  the same block time at a flit boundary, after the end's last flit, and that electrical idle
  follows within ``EOT_TAIL`` plus the PCS latency; that no data flit is sent from the EOT to
  the exit's CK_RESYNC; and that the transmit ready stays high. Options: hold one lane dead
  after a wake (``+lp_dead_lane``), hold signal detect low through a wake so that only the
  sideband wakes the far end (``+lp_no_sig_det``), corrupt the next low-power flit of a given
  kind (``+lp_drop=<req|acc|ref>``), cut the sideband for a window (the sideband agent's line
  cut).
* Reference model: knows the state. From the control flits and EOT blocks the lane model sees,
  and the register writes the test makes, it follows each end's LP state and predicts the
  entries, the refusals by reason, the withdrawals, the exits by cause, the epoch, the
  ``LP_STATUS`` fields after each stay, the IRQ_LINK cause 8, and the message order and credit
  balance across the stays (nothing lost or duplicated; the exit's CK_RESYNC carries the
  cumulative counts). ``LP_CYCLE`` is checked against the lane model's idle intervals, within
  the crossing and pipeline bound the page gives.
* Registers: ``LP_CTRL``, ``LP_IDLE_TIMER`` (small values, 200 to 2,000 core cycles, so that a
  run holds many stays), ``CMD.LP_ENTER`` and ``CMD.LP_EXIT`` through the APB agents.
* Exit time: the environment measures from the exit cause (the register write, the message's
  first beat, or the far end's wake) to lanes up at both ends and to the first message at the
  far fabric, and prints it as ``MEASURED`` lines with ``LP_EXIT_TIME``.

=======================  ==========================================  ===============================
Test                     Intent, stimulus, checks                    Targets and derivation
=======================  ==========================================  ===============================
``lp_sw``                software entry and exit from each end: A    every stay predicted; exits SW
                         enters and exits, A enters and B exits, B   at the commanding end and
                         enters and a message at A ends it, B        FAR_SIG (or SB_WAKE) at the
                         enters and a message at B ends it; idle     other; LP_STATUS, IRQ_LINK
                         timer off                                   cause 8 at entry and exit
``lp_idle``              idle-timer entry under bursty traffic:      entries only in gaps longer
                         bursts on random VCs with gaps shorter and  than the timer plus the ACK
                         longer than ``LP_IDLE_TIMER``, at both      round trip; exit MSG; at
                         ends                                        least 10 stays per run
``lp_random``            many entries and exits under random         nothing lost or duplicated;
                         traffic, backpressure, random software      every counter exact but
                         commands at both ends, idle timer on, 2     ``LP_CYCLE`` (bounded); at
                         ppm bit errors per lane                     least 50 stays at SOCKET, 20
                                                                     at TESTCHIP
``lp_cross``             both ends request at once: software entry   both enter, no refusal, equal
                         at A and B within 0 to 64 lane cycles       epochs after; the crossing
                         (swept), and once with unequal epochs (a    case (REQ met in REQUEST) hit
                         stay the requester withdrew from, its       at least once per run; the
                         acceptance and EOT lost by ``+lp_drop``)    later epoch wins
``lp_quiesce_msg``       a message arriving during quiesce: at the   withdraw TRAFFIC; exit MSG at
                         requester before its request, at the        once after the entry; REF
                         requester after its request, at the         TRAFFIC; no message lost or
                         responder during its quiesce, at either     reordered
                         end in the EOT phase
``lp_refuse``            refusals: far end disabled (``EN`` 0),      REF DISABLED and TRAFFIC;
                         far end with traffic queued; the            grants resume at once; the
                         requester's idle timer then asks again      next idle request a full
                                                                     period after the refusal
``lp_lost_flit``         a lost request (resent, then answered),     resend after ``replay_timer``;
                         four lost requests (withdraw), a lost       NO_ANSWER after four; the EOT
                         acceptance (the EOT accepts), a lost        taken as acceptance; no
                         refusal (resent, decided again)             deadlock
``lp_lane_fail``         a lane fails during the exit (stays dead    the spare substitutes at
                         after the wake)                             SOCKET x8 and TESTCHIP x2; exit
                                                                     within 2W + 8192 lane cycles
``lp_sb_down``           the sideband down in the state (line cut    no wake packet sent while
                         before the exit, restored after)            down; exit FAR_SIG; the
                                                                     sideband resyncs by itself
``lp_sb_wake``           exit by the sideband wake packet only       exit SB_WAKE at the far end;
                         (``+lp_no_sig_det``), and a stale wake      a stale packet ignored
                         packet (previous epoch) replayed
``lp_retrain``           a retrain request during quiesce:           withdraw RETRAIN, one retrain,
                         ``CMD.SW_RETRAIN``, a replay-limit retrain  grants resume; software retrain
                         and a lane lock loss, in QUIESCE, REQUEST   in the EOT phase exits SW
                         and RESPOND; software retrain in the EOT
                         phase
``lp_exit_time``         idle link, software exit at A, default      at most 2W + 1,024 lane cycles
                         ``lp_wake``, channel L = 25 and 50 lane     at SOCKET x8, L up to 50
                         cycles; exit time to lanes up and to the    (MEASURED, stated in the README
                         first message at the far fabric             and the page once run)
=======================  ==========================================  ===============================

Cover (planned): each LP state at each end; every transition of the page's table; each exit
cause; each refusal and withdrawal reason; the crossing of two requests; an exit cause latched
in the EOT phase; a quiet receive side by EOT and by the backstop.

Top-level cover points
----------------------

The top-level covergroups (``dv/env/c2c_cov_if.sv``; the bench page lists them) are counted into
each run's coverage file; ``make test`` ends with ``dv/bin/cover_report``, which merges the files
with ``verilator_coverage``, lists every bin with its count and fails when there is no coverage
file or a covergroup has no bins (the bench must be built with ``--coverage-user``, from
``dv/top/c2c/vflags``). Bins not hit are listed, not failed.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run_formal``: every task of every ``dv/formal/<block>/<block>.sby``
(SymbiYosys; the RTL read with Yosys's ``read_slang``, ``SYNTHESIS`` defined, so the module's own
assertion section is left out and the harness states the properties). Each folder holds one
harness module (``fv_<block>``) that instantiates the block, builds its reference counts from the
ports, and states the properties as one-expression assertions, the interface rules as
assumptions and cover statements. A prove task must end PASS; a cover task must reach every
cover statement (so no property holds vacuously). The script prints one line per task with its
result, wall and CPU time, and fails on a failed, undecided or timed-out task, an unreached
cover, an unparsed result or a missing tool; each task has a time limit in its ``.sby``.

In every harness the reset is asserted in the first cycle and is free afterwards; the proofs
hold for any reset sequence. Invariants over the block's internal state (named ``a_h_*``) are
proved with the properties; they make the k-induction step close, and state how the block keeps
its properties. Each property is also a concurrent assertion in the assertion section at the end
of the RTL module (with the reference counts it needs), checked in every simulation run of the
benches that contain the module.

.. list-table::
   :header-rows: 1
   :widths: 14 36 26 24

   * - Block, parameters
     - Properties
     - Assumptions
     - Engine, depth, time
   * - ``gys_rr_arb``, N = 2, 3, 8
     - Grant one-hot or zero, only to a requester, present with any request, index matches; a
       held request is granted and taken after at most N-1 takes of grants to others (the bound
       is reached: cover).
     - None beyond the reset (a take without a request is legal).
     - abc pdr, unbounded; covers smtbmc yices, depth 24.
   * - ``gys_fifo``, DEPTH 1, 4, 5, WIDTH 4
     - No push when full, no pop when empty (flags follow the level); level equals pushes less
       pops since the reset or flush, at most DEPTH; one tracked entry (a free choice of the
       solver) reaches the head after exactly the entries ahead of it and is read unchanged.
     - None beyond the reset.
     - abc pdr, unbounded; covers depth 16.
   * - ``gys_rx_buf_free`` with its ``gys_fifo`` queues, 2 banks of 4 pages; 2 banks of 8
     - Against a map of the pages in use: a page offered is never in use (no page handed out
       twice); a page is offered exactly while some page of the bank is free; never-used,
       queued and in-use pages add up to the bank (pages conserved).
     - Allocation only while a page is offered; only a page in use is freed (the unit's
       handshakes).
     - 4 pages: abc pdr, unbounded. 8 pages: abc bmc3 to 16 cycles (pdr does not converge in
       the budget, and the induction invariants would name the queue's storage, a memory the
       frontend cannot reach from the harness). Covers depth 20.
   * - ``gys_tx_qos_pick``, NUM_VCS 2, 4, 8
     - Each port one-hot or zero, ports disjoint, port 1 only with port 0, nothing without
       ``i_en``; a grant only to a requesting VC (a VC requests only with credit: never to a VC
       without credit); port 0 of the highest requesting class (a VC without tokens only when no
       requester of its priority or above has them), port 1 of the highest class of the others,
       to a lower class only with pairing open or a small port 0 message; work conserving.
     - None beyond the reset (the requests are registers with no rule between them).
     - smtbmc bitwuzla, k-induction depth 4 (age matrix a total order as invariant); covers
       depth 8.
   * - ``gys_sb_link`` (WIN 4, sequence numbers modulo 8)
     - Against a reference window built from the ports: at most WIN packets outstanding and
       ``o_outstanding`` equal to its count; no window entry when full; every sequenced packet
       sent is the oldest (resend) or the next new one, inside the window, so an acknowledged
       packet never goes out again; a tracked message goes out unchanged until acknowledged.
     - Messages offered are of a sequenced type; the far end's packets, pulls, controls and
       timeouts are free. The keepalive decision is taken from the block.
     - smtbmc yices, k-induction depth 4; covers depth 20.
   * - ``gys_credit_tx``, NUM_VCS 2, 11-bit counts
     - ``o_avail`` equals R - C of reference counts in which R takes only a far-end value 1 to
       1023 ahead (stale, repeated and out-of-window values ignored); ``o_avail`` never above
       1023.
     - Consumption 1 to 5 slots within ``o_avail``; a far-end value ahead of R is at most 1023
       ahead of the slots consumed (the far end's cap).
     - smtbmc bitwuzla, k-induction depth 4; covers depth 12.
   * - ``gys_credit_rx``, NUM_VCS 2, ROW_W 128 (TESTCHIP: 128 pages of one slot) and 512 (32
       pages of four slots)
     - Committed slots (resident plus outstanding, from the ports) of all VCs fit the usable
       pages with page rounding and one partial page per VC; resident slots fit the buffer;
       outstanding credit never above the cap.
     - Steady tuning values; receipts only within the outstanding credit, and during a link
       reset and in the four cycles after it only of slots outstanding before it; frees only of
       resident slots.
     - smtbmc bitwuzla, k-induction depth 1 (immediate assertions; invariants: the unit's counts
       are the reference counts, committed slots within the entitlement, the sample of the
       round and the room, grant and return flag derived from it, the pool within the pages not
       reserved); covers depth 16.

Each proof was shown to fail once, by hand, on a one-line fault in a copy of the RTL (for
``gys_rr_arb`` a bound one lower in the harness), not committed and not part of ``make formal``;
a k-induction proof reports such a fault as a failed step (UNKNOWN), which the script counts as
a failure:

=====================  =================================================  ====================
Block                  Fault                                              Result
=====================  =================================================  ====================
``gys_rr_arb``         harness bound N-2 instead of N-1                   FAIL at N = 2, 3, 8
``gys_fifo``           storage written at the read pointer                FAIL at DEPTH 4;
                                                                          ERROR at 5 (abc pdr
                                                                          fails, its trace not
                                                                          converted); DEPTH 1
                                                                          not affected
``gys_sb_link``        ``o_tx_ready`` with ``count <= WIN``; resend flag   UNKNOWN
                       not cleared by an acknowledge
``gys_tx_qos_pick``    token bit left out of the class                    FAIL at 2, 4, 8 VCs
``gys_credit_tx``      every far-end value taken, forward or not          FAIL
``gys_credit_rx``      entitlement slots ``E * SPR`` instead of           UNKNOWN
                       ``(E - 1) * SPR``
=====================  =================================================  ====================

The same faults in simulation: the ``gys_rr_arb`` bound and the ``gys_fifo`` storage fault fail
the ``cmn_rr_arb`` and ``cmn_fifo`` benches on the new assertions (``a_wait_bound``,
``a_track_order``).

What the proofs do not cover:

* ``gys_credit_rx``: the harness takes reports of slots from before a link reset up to four
  cycles after it (the unit's first round, which grants nothing); that ``gys_rx_buf`` makes
  none later (it reports at the router's decision and drops an entry held there through the
  whole link reset, *gys_rx_buf* unit page, "Link reset") is its assertion ``a_old_in_reset``,
  checked in simulation, and the rx_path test ``reset_entry``, not proved.
* ``gys_rx_buf_free`` is proved at four pages per bank and bounded at eight; TESTCHIP has 32
  per bank (four banks), SOCKET 128.
* ``gys_tx_qos_pick`` takes its requests as given: that a VC requests only with credit for its
  message and the messages in flight is an assertion of ``gys_tx_qos_vc`` checked in the
  tx_path bench, not proved.
* The wider counters and timers of ``gys_sb_link`` (24-bit timeouts) are free inputs or free
  state in the proof: the window properties hold for any timeout value.

Figures of the last run of ``make formal``: 30 tasks, all PASS, 121.7 s of CPU and 153.2 s wall
in all, on a machine shared with other jobs (so the wall times exceed the CPU times). CPU time is
user plus system time of ``sby`` and its solvers; the aim is three minutes of CPU for all proofs
together. The ``credit_rx`` rows are of a later run of that block alone (``dv/formal/run_formal
credit_rx``, 174.4 s of CPU for its four tasks, load average above 20), after its assumption
took reports after a link reset; with them the whole set is about 220 s of CPU, beyond the aim.

.. list-table::
   :header-rows: 1
   :widths: 18 16 10 12 44

   * - Block
     - Task
     - Result
     - CPU (s)
     - Covers
   * - ``credit_rx``
     - ``prove_tc``
     - PASS
     - 85.7
     - --
   * - ``credit_rx``
     - ``prove_s4``
     - PASS
     - 59.9
     - --
   * - ``credit_rx``
     - ``cover_tc``
     - PASS
     - 14.8
     - 6 covers reached
   * - ``credit_rx``
     - ``cover_s4``
     - PASS
     - 13.9
     - 6 covers reached
   * - ``credit_tx``
     - ``prove``
     - PASS
     - 1.4
     - --
   * - ``credit_tx``
     - ``cover``
     - PASS
     - 0.7
     - 8 covers reached
   * - ``fifo``
     - ``prove_d1``
     - PASS
     - 0.5
     - --
   * - ``fifo``
     - ``prove_d4``
     - PASS
     - 1.3
     - --
   * - ``fifo``
     - ``prove_d5``
     - PASS
     - 3.1
     - --
   * - ``fifo``
     - ``cover_d1``
     - PASS
     - 0.7
     - 5 covers reached
   * - ``fifo``
     - ``cover_d4``
     - PASS
     - 0.7
     - 5 covers reached
   * - ``fifo``
     - ``cover_d5``
     - PASS
     - 0.7
     - 5 covers reached
   * - ``rr_arb``
     - ``prove_n2``
     - PASS
     - 0.6
     - --
   * - ``rr_arb``
     - ``prove_n3``
     - PASS
     - 0.7
     - --
   * - ``rr_arb``
     - ``prove_n8``
     - PASS
     - 1.0
     - --
   * - ``rr_arb``
     - ``cover_n2``
     - PASS
     - 0.6
     - 5 covers reached
   * - ``rr_arb``
     - ``cover_n3``
     - PASS
     - 0.6
     - 7 covers reached
   * - ``rr_arb``
     - ``cover_n8``
     - PASS
     - 1.3
     - 17 covers reached
   * - ``rx_buf_free``
     - ``prove_b4``
     - PASS
     - 7.6
     - --
   * - ``rx_buf_free``
     - ``bmc_b8``
     - PASS
     - 5.3
     - --
   * - ``rx_buf_free``
     - ``cover_b4``
     - PASS
     - 0.8
     - 6 covers reached
   * - ``rx_buf_free``
     - ``cover_b8``
     - PASS
     - 1.2
     - 6 covers reached
   * - ``sb_link``
     - ``prove``
     - PASS
     - 1.6
     - --
   * - ``sb_link``
     - ``cover``
     - PASS
     - 1.6
     - 5 covers reached
   * - ``tx_qos_pick``
     - ``prove_v2``
     - PASS
     - 0.7
     - --
   * - ``tx_qos_pick``
     - ``prove_v4``
     - PASS
     - 1.5
     - --
   * - ``tx_qos_pick``
     - ``prove_v8``
     - PASS
     - 7.9
     - --
   * - ``tx_qos_pick``
     - ``cover_v2``
     - PASS
     - 0.6
     - 6 covers reached
   * - ``tx_qos_pick``
     - ``cover_v4``
     - PASS
     - 0.9
     - 10 covers reached
   * - ``tx_qos_pick``
     - ``cover_v8``
     - PASS
     - 2.4
     - 18 covers reached
Mutants
-------

``make mutants`` (part of ``make ci``) runs ``dv/mutants/run_mutants``: 30 one-line RTL faults,
kept in ``dv/mutants/mutants.tsv`` as file, line, old text, new text, kind, the test that
catches each (bench, CONFIG, seed, test) and the failure its log must show; each is applied to
a copy of the sources and run against that test, in the smallest configuration that has the
line (``dv/mutants/README.rst`` explains the draw, the classification and the runs). The lines
were drawn once with ``shuf`` and a fixed random source over the 5,542 logic lines of the
shipped RTL; the walk kept the first 15 control lines and the first 15 datapath lines.

Figures (``make mutants``; the table gives each row's test and expected message):

=====================================  =======  ====  ==========================================
Outcome                                control  data  mutants
=====================================  =======  ====  ==========================================
killed by an assertion of the design   4        2     M02 M09 M14 M15 M21 M25
killed by a reference-model mismatch   5        6     M01 M03 M05 M07 M11 M17 M18 M20 M22 M26
                                                      M29
killed by a scoreboard check           4        5     M06 M08 M10 M12 M16 M19 M23 M24 M30
killed by a bench cycle bound          1        1     M13 (link-init bound), M28 (training bound)
proved equivalent                      0        0     --
waived                                 1        1     M04, M27
=====================================  =======  ====  ==========================================

Three of the kills needed a new test, each now part of ``make test``: ``reset`` of the lane
bench (M12: ``o_retrain`` high out of the block reset), ``event_once`` of the sideband bench
(M06: a second EVENT packet after the protocol start) and ``degrade_status`` of the top-level
bench at TESTCHIP (M23: LINK_STATUS.RX_WIDTH wrong at x1; no other test reads the register at
a width whose code has bit 0 clear). The two waived mutants, with the reasons in the table:
M04 (``gys_rx_buf_bank``: the write starvation guard held almost always) only costs read
bandwidth where VCs compete for banks; all 20 TESTCHIP runs of the rx_path bench pass with
it, rate checks included. M27 (``gys_dbg``: the reset value of the first lane-event register
set) is replaced at the first clock after reset, before any counter, trace or trigger can be
enabled, so no port sees it; eqy matches registers with their reset values and cannot prove a
changed reset value equivalent.

Campaign time (``JOBS=2 taskset -c 2-7 dv/mutants/run_mutants``, eight cores shared with
other work, load average 21 to 30): 476 s wall, 189 s CPU (user and system of the whole
campaign), all 30 rows as above, with the C++ objects already in ``build/ccache`` (filled by
earlier builds of the same sources, the mutants' own objects included). The first campaign,
with the lane bench's objects not yet cached and the mutant of the lane elastic buffer (M28,
whose change moves the bench's class headers, so that every file of the bench is compiled
again) built for the first time, took 1,330 s wall and 456 s CPU. A cold run (empty cache)
was not measured: the top-level TESTCHIP bench alone is about 550 s of C++ CPU then.
Line and branch coverage
------------------------

Every build of ``dv/bin/run_tests`` is instrumented with Verilator's ``--coverage-line``, and
each run writes its coverage file beside its log (``build/sim/<bench>_c<CONFIG>/``; the
top-level runs name theirs ``cov_s<SEED>_<test>.dat``, which holds the covergroups too).
``make coverage`` runs ``dv/bin/cov_report`` on the files that ``make test`` left:

* It takes the coverage file of every line of every ``runs`` file, unit benches and top level,
  both configurations (a line that starts with ``regress`` only under ``RUN_SET=regress``), and
  fails when one is missing or empty. ``verilator_coverage --write`` merges them.
* Verilator's line coverage (Verilator manual, sections "Coverage Analysis" and
  "verilator_coverage"; the details below were checked on small examples with Verilator
  5.052): a coverage point is a counter on one block of statements that runs as
  a whole: the statements of an ``always``, ``initial`` or continuous assignment, of a function
  or task, of each branch of an ``if`` (the ``else`` too when it is not written), of each
  ``case`` item, and each arm of a ``?:``. Each point names the source lines its statements are
  on. Assertions carry no point, nor do instances and plain continuous assignments (a module
  that holds only those, such as ``gys_credit``, ``gys_mlane``, ``gys_regs`` or
  ``gys_rst_sync``, and a package of types only, has none), nor code removed at elaboration (a
  generate branch not taken, a branch on a constant).
* The points of all instances and parameterizations of a module are summed into one point
  (the report drops the instance hierarchy and the parameter suffix of the module name from
  each point before ``verilator_coverage --write-info`` writes the lcov file): a module is
  covered as a design unit, whatever instance or configuration ran it.
* A line is an lcov ``DA`` record of ``--write-info``: a source line that holds statements of
  at least one point; it is hit when one of its points counted at least once (its count is
  the largest of its points').
* A branch is an lcov ``BRDA`` record of ``--write-info``: each point of a source line that
  holds more than one point. That is the two arms of every ``if`` (Verilator places the
  ``then`` and the ``else`` point on the line of the ``if``) and of every ``?:``, the items of
  a ``case`` written on one line, and the block whose statements share such a line. The
  first ``if`` of an ``if`` / ``else if`` chain (its ``else`` is the next ``if``) and a ``case``
  item on a line of its own count as lines only. The summary records ``BRF`` and ``BRH`` of
  the file are not used.
* Counted: the files under ``rtl/`` less the exclusions; testbench files never count. Each unit
  (``rtl/<folder>``) is printed with its lines and branches hit and in total, then the total
  over the RTL; the report fails when the lines or the branches, each on its own over the whole
  RTL, are under 90 %, or on an lcov line it cannot parse.
* Exclusions (``dv/coverage/exclude``), one a line: a file or folder, the lines (every line,
  the lines matching an extended regular expression, or a range from one expression to
  another, read in the source so that they follow edits), a category and the reason. The
  categories: unreachable by construction, elaboration-time checks, simulation-only model
  code (the models of the platform's fake RAMs and register files in ``rtl/common/tech``,
  which the macros replace in synthesis). An exclusion that matches no point fails the report;
  reachable code that is not hit gets a test, not an exclusion.
* The uncovered lines and branches are listed with their source text in
  ``build/cov/uncovered`` (printed with ``dv/bin/cov_report -v``).
* The test plan's cover points: the report runs ``dv/bin/cover_report`` on the top-level
  coverage files and fails when a covergroup bin is not hit (``make test`` itself lists the
  bins without failing on one not hit).

Gate level
----------

``make gl`` (``dv/gl/run_gl``, outside ``make ci``; the integration page gives the details)
synthesizes TESTCHIP with the OpenROAD flow, or reuses its netlist when no source is newer, and
runs two checks on the netlist with the platform's cell models:

* ``c2c`` ``linkup``, seed 1: the top-level bench with the netlist at both ends in place of the
  RTL (Verilator, random initial state), link up and traffic both ways checked by the reference
  model, as at RTL; the probes read the netlist's flops (``dv/gl/gl_probes``). Verilator reads
  the netlist flattened by Yosys with each standard cell replaced by its Liberty function
  (``dv/gl/gl_flat.tcl``), and each step is bounded in wall time (``GL_STEP_LIMIT``);
* ``gl_reset`` (``dv/gl/tb_gl_reset.sv``, Icarus, every flop and RAM word X at start): every
  control output known from at most 10 cycles of its domain's clock after the reset release to
  the end of the run.

Either failing, or a missing tool, netlist or probe flop, a build failure or a time-out, fails
``make gl``. Run so far, on the netlist of the current RTL: ``gl_reset`` passed (every group
known from the first cycle after the release); ``c2c`` ``linkup`` has not completed: the flat
netlist and its verilating ran through, and the C++ compile of the bench (185 MB in 501 files
on the loaded machine) had not finished when the session's time ran out (integration page,
Gate level).

Not run yet
-----------

The low-power tests above are planned only: the state is specified (Low-power link state page)
and not built, and none of its tests, environment changes or cover points exists.

``make regress`` has not been run whole since the run sets were split (its lines that were in
the earlier per-landing set passed there; the new seeds 7 and 8 passed at TESTCHIP, not yet at
SOCKET). ``make synth`` of SOCKET has not run through on the current RTL, ``make pnr`` does not
pass yet (two of twelve units laid out) and the gate-level ``linkup`` of ``make gl`` has not
completed (its C++ compile was still running): the integration page gives the state of each.
