Test plan
=========

How tests run
-------------

``make test`` runs ``dv/bin/run_tests``: every bench folder under ``dv/unit`` and ``dv/top`` with
a ``runs`` file is built once per configuration with Verilator (assertions on, random initial
values of every register) and run once per listed seed. A run passes when it prints
``TEST PASSED`` and exits cleanly; assertion failures, ``$fatal`` and the bench's cycle
watchdog fail it. Runs listed in ``dv/known_failures`` are reported but do not fail the suite;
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
   tests/regs
   tests/dbg
   tests/sb
   tests/top

Not run yet
-----------

Coverage (line and branch with the test plan's cover points), formal proofs of the small
control blocks, the mutant campaign, synthesis and layout are not part of the checks yet.
