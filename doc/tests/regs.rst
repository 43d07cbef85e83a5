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
       commands; random byte enables; writes with no byte enabled (then one to every word of
       the map, all data bits set: no PSLVERR, the word reads the same); holes in every block;
       DBG, SB and window accesses; accesses with PPROT values; FEC_CTRL, INJ_FEC and RX_CTRL
       written with all ones and zeros.
     - Reset values (FEC_CTRL 0x1400: UNC_WIN 20; RX_CTRL 0, LINK_STATUS 0 with the status
       inputs at zero); RW read-back within the field bits (FEC_CTRL 0xFFFF1F01, INJ_FEC
       0xFF1F_FF07, RX_CTRL 0x1, FEC_STATUS [2:0]); LINK_STATUS
       stays 0 after RX_CTRL writes with no apply; RO writes answer PSLVERR and change
       nothing; WO, W1C, W1S, WC read zero; no wait state in GEN, TUNE, TSTAB, INJ, wait states
       in STATUS and IRQ; PSTRB merge; PSLVERR and zero data on holes; forwarded address, data,
       strobes and errors; LAST_ACCESS.
   * - ``apply``
     - Random shadows, GO twice back to back, link resets of each domain (the core's alone, then
       the lane's, then the core's), tables with the table disabled and enabled, a table wrap
       pulse. Then 38 rounds of a changed RX_CTRL applied during a link reset whose end is
       driven as the block drives it (the core link reset released 2 or 3 core cycles after the
       lane's): the end swept from 0 to 15 lane cycles after GO completes (32 rounds), and at
       the 1st, 2nd and 3rd lane edge after the lane domain took the set (6 rounds, seen from
       an apply field changed with it); each round followed by one more link reset.
     - Nothing moves before GO; second GO IGNORED; apply count; each domain's apply fields change
       in one cycle; every unit field equals its register field; link-reset fields only after the
       link reset of their domain (the FEC offer and the receive mode among them, changed by
       every random write; the FEC window and threshold are apply fields); the core domain's
       receive mode (``o_cut_thru`` and LINK_STATUS.CUT_THROUGH) is the lane domain's latched
       mode at the end of the core link reset: unchanged by a core link reset before the lane's,
       taken by the next one (register unit page, receive mode); the lane mode changes only
       after a lane cycle of link reset and the core mode only within the core link reset and
       the two cycles after it, each exactly once in the first part (monitors over the whole
       test); in every race round both domains and LINK_STATUS run one mode, the sweep has
       rounds that took the new mode at once and rounds that took it at the next link reset
       (seed 1, both configurations: 14 and 18), a
       set taken before the last latching lane edge is latched, and the next link reset takes
       it in both domains; the table at once while disabled, at the wrap otherwise. With the
       core copy taken during the core link reset only (no hold), the sweep fails at both
       configurations (seed 1: end 9 lane cycles after GO, core 2 cycles later: lane mode 1,
       core mode 0); run once by hand on a copy, not a kept mutant.
   * - ``irq``
     - Random lane causes in every lane cycle with lanes-up toggling; each lane cause as a single
       pulse (FEC_UNC from ``fec_unc_irq`` included); one cause every lane cycle across a W1C;
       every core cause; SET; EN with byte enables; FEC_UNC alone with its enable.
     - RAW holds exactly the causes fired (cause table of the register page, 19 error causes);
       the bit stays set across a W1C while its cause goes on; STATUS = RAW & EN; outputs and
       raw-cause vector (32 bits, FEC_UNC at error bit 18).
   * - ``remote``
     - Remote accesses to every kind of register while a local window read is held by the
       window target; then local and remote traffic concurrently, with window reads.
     - Every remote access completes while the window access waits (no deadlock), with the
       map's access rules and errors for holes and addresses at or above 0x8000; the window read
       completes afterwards; each side reads back its own writes.
   * - ``inj``
     - Every injection kind one-shot with random lane, bit and VC; FEC symbols (kind 8) one-shot
       with 24 random INJ_FEC words (count 0, 1 to 16, above 16; value 0 and nonzero), each
       followed by a request of another lane kind with a new INJ_FEC word; FEC REPEAT at spacing
       100 with a new word midway; REPEAT at spacing 100 and 10; STOP; clearing REPEAT; kinds 9
       to 15.
     - Exactly one pulse on the right hook and none elsewhere; the FEC fields of each pulse are
       the INJ_FEC fields of its request with the FEC page's mappings (count 0 as 1, above 16 as
       16, value 0 as 0x01), count 1 and value 0x01 before the first request, and they change
       only with an FEC pulse (checked every lane cycle); 10 to 12 injections per ten spacings
       (64 for values below 64); INJ_COUNT equals the requests.
   * - ``status``
     - Random lane and core status; each FEC status bit alone; PRBS error bursts per lane;
       FRAME_ERR flags and W1C; CMD, FORCE_FAIL, CONTROL writes.
     - Every STATUS field (FEC_STATUS: ACTIVE, OFFER, FAR_OFFER); PRBS counts, cleared by a write
       with a byte enabled, kept by one without; clear pulses per VC; one retrain and one clear
       pulse per command bit, the failed set, the link-disable level in the lane domain.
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
