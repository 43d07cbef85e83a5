Test plan
=========

How tests run
-------------

``make test`` runs ``dv/bin/run_tests``: every bench folder under ``dv/unit`` and ``dv/top`` with
a ``runs`` file is built once per configuration with Verilator (assertions on, random initial
values of every register) and run once per listed seed. A run passes when it prints
``TEST PASSED`` and exits cleanly; assertion failures, ``$fatal``, the bench's cycle
watchdog and the runner's limits (CPU time per run, and a wall-clock guard) fail it. Every
top-level test runs on three seeds at each configuration. Runs listed in ``dv/known_failures`` are reported but do not fail the suite;
each is also in the README's known issues with its reason. Measured figures are printed as
``MEASURED`` lines and collected in ``build/sim/measured.txt``.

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
   tests/sb
   tests/dbg
   tests/regs
   tests/top

Deliberate test bugs
--------------------

``make test`` then runs ``dv/planted/run_planted``: each deliberate test bug of
``dv/planted/bugs.tsv`` is applied to a copy of the sources under ``build/planted``, the
top-level bench is built against the copy and one test is run; it must fail, for the reason
given. The script fails when a planted bug is not caught or is caught for another reason.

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

Top-level cover points
----------------------

The top-level covergroups (``dv/env/c2c_cov_if.sv``; the bench page lists them) are counted into
each run's coverage file; ``make test`` ends with ``dv/bin/cover_report``, which merges the files
with ``verilator_coverage``, lists every bin with its count and fails when there is no coverage
file or a covergroup has no bins (the bench must be built with ``--coverage-user``, from
``dv/top/c2c/vflags``). Bins not hit are listed, not failed.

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

Not run yet
-----------

Line and branch coverage, formal proofs of the small control blocks, synthesis and layout are
not part of the checks yet.
