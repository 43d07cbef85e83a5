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
suite; each is also in the README's known issues with its reason. Measured figures are printed
as ``MEASURED`` lines at the end of the runner's output.

Run sets
~~~~~~~~

Each ``runs`` line belongs to one of two sets; no test is in neither.

- The per-landing set (``make test``, and so ``make ci``): the lines without a prefix. At the top
  level every test runs once at SOCKET (seed 1) and on seeds 1 to 3 at TESTCHIP (160 runs). Each
  unit bench keeps every test at least once at each configuration where it ran before the split:
  the first seed of each test and configuration, and the seeds that a bench page singles out for
  a behaviour of their own (``lane``: ``bip`` at SOCKET seeds 4, 7 and 8, ``deskew_max`` at SOCKET
  seed 5, ``eb_overflow`` seed 2 at both configurations; the ``lane`` run with the largest AM
  interval and its own ``+cycles``). The ``sb`` bench keeps all of its runs (one seed per test
  and configuration already), and the common-cell benches every seed (a run takes under a
  second of CPU beside the build). 359 runs in all.
- The regression (``make regress``, outside ``make ci``): every line, the per-landing ones and those
  that start with the word ``regress``: the other seeds of the unit benches, the top-level tests
  at SOCKET seeds 2 and 3, every top-level test on seeds 7 and 8 at both configurations, and the
  ``+counters`` variants of ``random``, ``crc_error`` and ``reg_inject`` (seeds 4 to 6, both
  configurations; in the per-landing set the counters are still compared with the model by
  ``random`` and the ``dbg_*`` tests, and event counts by ``reg_credit_thresh`` and
  ``sb_crc_inject``). 684 runs in all.

No run was shortened: each per-landing run is the same run, with the same plusargs and checks, as
the line it came from. Figures that the README gives as a range over seeds were measured over the
seeds that are now in the regression.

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

Top-level cover points
----------------------

The top-level covergroups (``dv/env/c2c_cov_if.sv``; the bench page lists them) are counted into
each run's coverage file; ``make test`` ends with ``dv/bin/cover_report``, which merges the files
with ``verilator_coverage``, lists every bin with its count and fails when there is no coverage
file or a covergroup has no bins (the bench must be built with ``--coverage-user``, from
``dv/top/c2c/vflags``). Bins not hit are listed, not failed.

Not run yet
-----------

Line and branch coverage, formal proofs of the small control blocks, the mutant campaign,
synthesis and layout are not part of the checks yet.
