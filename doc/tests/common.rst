Common cells
============

Each common cell of ``rtl/common`` has a self-checking bench of its own under
``dv/unit/cmn_*``. They are run by ``make test`` (``dv/bin/run_tests cmn_`` runs only these):
40 runs on fixed seeds, CONFIG 0 and, where the cell's width follows the configuration, CONFIG 1.
Reference models are written from :doc:`../units/common`, never from the cells.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Bench
     - Stimulus
     - Checks
   * - ``cmn_sync``
     - ``gys_sync`` and ``gys_rst_sync`` between two unrelated clocks; a gray counter and random
       levels cross; reset assertion and release at random phases.
     - Output equals a synchronizer chain model; the reset output asserts at once and releases
       after the stages; latency printed.
   * - ``cmn_pulse_sync``
     - ``gys_pulse_sync`` both ways at clock ratios 1:4 to 4:1, STAGES 2 and 3, sparse and dense
       pulses, block resets with skewed per-side copies.
     - Every pulse arrives once, within the latency bound; the busy window is respected.
   * - ``cmn_bus_sync``
     - ``gys_bus_sync`` both ways, widths 8 and 37, sparse, dense and snapshot traffic, resets.
     - Every word arrives whole and in order, no word invented; latency bound; after every
       destination reset the destination data is the reset value (zero) until the first strobe.
   * - ``cmn_async_fifo``
     - ``gys_async_fifo`` at DEPTH 8, 4 and 16, STAGES 2 and 3, random clock ratio 1:4 to 4:1;
       random push/pop rates, fill, drain and saturated phases; resets between phases.
     - Order, no loss, no duplicate; full exactly at DEPTH, empty when drained; the saturated
       rate equals one word per cycle of the slower clock.
   * - ``cmn_fifo``
     - ``gys_fifo`` at depths 1, 2, 5 and 8; random, filling and draining traffic; flushes and
       resets.
     - Cycle-exact against a reference model: data, full, empty and count.
   * - ``cmn_ram``
     - ``gys_ram_sp`` and ``gys_ram_1r1w`` at a power-of-two size, at another size, and a
       4096-word single-port RAM; same-address read and write on the 1R1W RAM.
     - Read data against a reference array with the synchronous read latency.
   * - ``cmn_ram_macro``
     - Both wrappers in their macro form (``+define+GYS_ASAP7_MACROS`` in its ``files.f``) on the
       macro models of ``rtl/common/tech`` (``gys_fakeram_model``, ``gys_fakeregfile_model``
       behind the macro-named modules): the design's sizes, sizes that tile in width and
       depth, a depth that is not a power of two, each macro of the tables once, one array
       under the threshold.
     - Read data against a reference array; the same-address read of the 1R1W form is not
       checked (undefined for the macro).
   * - ``cmn_crc32``
     - ``gys_crc32_row`` at 512 bits (CONFIG 0) and 128 bits (CONFIG 1); random rows and
       flits, back-to-back and with gaps.
     - Against a bit-serial CRC-32; the reference itself on ``"123456789"`` (0xCBF43926); the
       null idle flit's value from the specification; two-cycle latency.
   * - ``cmn_rr_arb``
     - ``gys_rr_arb`` with N = 1, 3 and 8, light and heavy request load, resets.
     - Grant against a reference round-robin model, one-hot, worst wait N-1 grants.
   * - ``cmn_clk``
     - ``gys_clk_mux`` with two unrelated clocks and random select changes; ``gys_clk_gate``
       with random enables and test enable.
     - Every output phase measured with ``$realtime``: no phase shorter than the shorter input
       phase (no glitch); the gate never cuts or starts a high phase.

Not checked here: gate-level behaviour, metastability (a simulator cannot show it), and the
technology mapping of the wrappers.
