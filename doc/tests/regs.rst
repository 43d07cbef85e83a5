Register unit
=============

Bench ``dv/unit/regs`` (``tb_regs``): gys_regs alone with three unrelated clocks (APB 100 MHz,
core 500 MHz, lane 390.625 MHz), both configurations, one test per run (``+test=``). Expected
values come from a register model written from :doc:`../registers` (address, access type, reset
value, field bits; the credit reserves and caps from the specification's reset values), not from
the design. Bench targets stand in for gys_dbg and gys_sb on the register bus: reads answer a
tag and the address after a random latency, the last word of each answers an error, the window
target can hold its answer.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Test
     - Stimulus
     - Checks
   * - ``map``
     - Every register read after reset, written with random and complemented data, all-ones
       commands; random byte enables; writes with no byte enabled; holes in every block;
       DBG, SB and window accesses; accesses with PPROT values.
     - Reset values; RW read-back within the field bits; RO writes answer PSLVERR and change
       nothing; WO, W1C, W1S, WC read zero; no wait state in GEN, TUNE, TSTAB, INJ, wait states
       in STATUS and IRQ; PSTRB merge; PSLVERR and zero data on holes; forwarded address, data,
       strobes and errors; LAST_ACCESS.
   * - ``apply``
     - Random shadows, GO twice back to back, link resets of each domain, tables with the
       table disabled and enabled, a table wrap pulse.
     - Nothing moves before GO; second GO IGNORED; apply count; each domain's apply fields change
       in one cycle; every unit field equals its register field; link-reset fields only after the
       link reset of their domain; the table at once while disabled, at the wrap otherwise.
   * - ``irq``
     - Random lane causes in every lane cycle with lanes-up toggling; each lane cause as a single
       pulse; one cause every lane cycle across a W1C; every core cause; SET; EN with byte
       enables.
     - RAW holds exactly the causes fired (cause table of the register page); the bit stays set
       across a W1C while its cause goes on; STATUS = RAW & EN; outputs and raw-cause vector.
   * - ``remote``
     - Remote accesses to every kind of register while a local window read is held by the
       window target; then local and remote traffic concurrently, with window reads.
     - Every remote access completes while the window access waits (no deadlock), with the
       map's access rules and errors for holes and addresses at or above 0x8000; the window read
       completes afterwards; each side reads back its own writes.
   * - ``inj``
     - Every injection kind one-shot with random lane, bit and VC; REPEAT at spacing 100 and 10;
       STOP; clearing REPEAT; a kind above 7.
     - Exactly one pulse on the right hook and none elsewhere; 10 to 12 injections per ten
       spacings (64 for values below 64); INJ_COUNT equals the requests.
   * - ``status``
     - Random lane and core status; PRBS error bursts per lane; FRAME_ERR flags and W1C; CMD,
       FORCE_FAIL, CONTROL writes.
     - Every STATUS field; PRBS counts, cleared by a write with a byte enabled, kept by one
       without; clear pulses per VC; one retrain and one clear pulse per command bit, the failed
       set, the link-disable level in the lane domain.
   * - ``wr_rd``
     - Every PRBS_ERR_CNT word (absent lanes included): a burst of errors, then a clearing write
       with random data and byte enables and a read in the next transfer, on the APB and on the
       remote port; then an error in every lane cycle across the write and its read.
     - The count before the write; zero right after it (register model: WC, the configuration's
       field bits); under errors, the read right after and the settled count hold no more than
       the errors driven since the write began, and the settled count every error driven after
       the write completed (bench's count of the errors it drove). On the remote port the read
       follows the write's answer within a few core cycles, inside one snapshot round trip, so a
       snapshot from before the clear would be read back there.
