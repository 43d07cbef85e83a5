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

Not run yet
-----------

Formal proofs of the small control blocks, the mutant campaign, synthesis and layout are not
part of the checks yet.
