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
packing model, the receive-buffer and credit model, and the top-level transaction model), never
from the design.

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
