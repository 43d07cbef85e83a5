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

Gate level
----------

``make gl`` (``dv/gl/run_gl``, outside ``make ci``; the integration page gives the details)
synthesizes TESTCHIP with the OpenROAD flow, or reuses its netlist when no source is newer, and
runs two checks on the netlist with the platform's cell models:

* ``c2c`` ``linkup``, seed 1: the top-level bench with the netlist at both ends in place of the
  RTL (Verilator, random initial state), link up and traffic both ways checked by the reference
  model, as at RTL; the probes read the netlist's flops (``dv/gl/gl_probes``);
* ``gl_reset`` (``dv/gl/tb_gl_reset.sv``, Icarus, every flop and RAM word X at start): every
  control output known from at most 10 cycles of its domain's clock after the reset release to
  the end of the run.

Either failing, or a missing tool, netlist or probe flop, fails ``make gl``. Run so far:
``gl_reset`` passed (every group known from the first cycle after the release); ``c2c``
``linkup`` on the netlist has not completed yet (its build was still running).

Not run yet
-----------

Line and branch coverage, formal proofs of the small control blocks, the mutant campaign,
synthesis and layout are not part of the checks yet.
