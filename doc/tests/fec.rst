FEC unit test (tb_fec)
======================

Test plan of ``dv/unit/fec``: the Reed-Solomon FEC unit ``gys_fec`` alone, its transmit side
(encoder, between gys_replay and gys_mlane) and its receive side (decoder, between gys_mlane and
gys_rx_check) driven and checked by one environment. Expected values come from a reference codec
written from the Forward error correction page alone (``fec_ref_pkg``), which depends on no
design file and is meant for the top-level reference model as well. The bench uses only the
port list of that page.

Configurations
--------------

``CONFIG`` is the bench's own table in ``tb_fec.sv``, passed by the runner as for every bench:

======  ===========  ======  ===================================================
CONFIG  Row width    Lanes   Widths tested
======  ===========  ======  ===================================================
0       512 bits     8       x8, x4, x2, x1 (SOCKET)
1       128 bits     2       x2, x1 (TESTCHIP)
2       1024 bits    8       x8, x4, x2, x1 (the word of the high-rate link layer)
======  ===========  ======  ===================================================

Structure
---------

=======================  ====================================================================
File                     Content
=======================  ====================================================================
fec_ref_pkg.sv           reference codec: GF(2^8) by shift and add from the primitive
                         polynomial, the generator from its roots, framer form to line form
                         and back, the two interleaved codewords, syndromes, a
                         bounded-distance decoder (Berlekamp-Massey, Chien search over the
                         128 positions, Forney), the flit verdict with the corrected symbols
                         per logical lane, the lane byte mapping, a bit-serial CRC-32, and
                         its self-test
tb_fec.sv                top: ``gys_fec`` for ``CONFIG``, lane clock, sampling of every output
                         at each rising edge, the test chosen by ``+test``, assertions
fec_tb_pkg.sv            port structs, geometry, row helpers, the class files below
fec_log.svh              cycle count, failure report, MEASURED lines, one xorshift generator
fec_flit_gen.svh         framer-form flits: data flits of TYPE 1 to 14, control flits, null idle
fec_lane_err.svh         wire errors on one lane through the descrambler (+39, +58), with SKIP
                         or AM blocks between blocks and flits
fec_enc_driver.svh       gys_replay's rows under valid/ready, gys_mlane's pull
fec_enc_scoreboard.svh   encoder monitor and scoreboard: prediction, handshake rules, injection
fec_dec_driver.svh       gys_mlane's rows, gaps before flits and between rows, flits cut short
fec_dec_monitor.svh      copies out of the decoder, verdict and event rules
fec_dec_scoreboard.svh   expected stream: pass and held copies, verdicts, bytes, bounds, counts
fec_env.svh              both directions, the mode-off pass-through, outputs during reset
fec_test_*.svh           one test per file (below), on the base ``fec_test_base.svh``
=======================  ====================================================================

Reference self-test
-------------------

Every run starts with ``fec_ref_pkg::self_test`` and fails if any check fails: alpha of order
255, every inverse, the generator built from its roots equal to the coefficients the page
prints, both worked examples of the page (the null idle flit and the byte-count flit, CRC and
line-form bytes 236 to 255), framer form back from line form; for random flits every codeword's
syndromes zero, computed twice (Horner and direct powers); 1 to 4 random symbol errors in each
codeword corrected exactly with the counts; 5 to 8 errors either found uncorrectable or decoded
to a codeword within 4 symbols of the received word (never anything else); the closed form of a
single error (``S_1 / S_0`` is the locator, ``S_0`` the value); the per-lane count at x4. The
decoder also checks each correction it makes (zero syndromes after it); a failure of that check
fails the run.

Tests
-----

=======  ==========================================================================
Test     Content
=======  ==========================================================================
enc      every transmit width: flits back to back at full pull, then random gaps
         between flits and a pull 60 % of the cycles; every line-form flit against
         the reference encoder
inj      every transmit width: 24 injection requests (random lane, first lane byte
         also past the lane's end, count 1 to 16, nonzero value) issued inside a flit,
         some repeated while pending; the encoder's output with the injection
         XORed in, one ``o_inj_done`` per accepted request; the injected flits looped
         into the decoder, which must correct every injection of 1 to 8 bytes
dec      every receive width: per codeword no error, 1 to 4 symbol errors or 5 to 8,
         null idle flits among the flits; back to back, then with gaps before flits
         and between rows
lane     every width: the pattern classes of the page's analysis (below)
off      mode off: random rows both ways, flits cut short, random pull: outputs
         equal inputs in the same cycle, no verdict, no event; then the mode on
reset    reset in the middle of traffic both ways (decoder in the held mode), lanes
         down in the held mode and the pass mode after it, flits cut short in the
         pass and the held mode; phase reset_at_last: six one-cycle resets in the
         cycle a copy's last row is at the output, each with no verdict after it
perf     the measured figures (below)
=======  ==========================================================================

Pattern classes (``lane``). Each case takes two consecutive flits on one logical lane at the
width under test, with or without SKIP or AM blocks (20 % of the block boundaries in half the
cases), puts a wire error at payload bit *q* of the lane and its two descrambler echoes into the
line forms, and sends both flits to the decoder; 24 cases per class and width. Positions: random
in the lane's part of the first flit, across a block boundary of the lane (a row boundary at full
width), or in the lane's last 80 bits of the first flit so that the echoes fall into the next
flit. Classes: one wire bit; a full 16-bit burst starting at bit 0 to 6 of a byte; the full
16-bit burst starting at bit 7; a burst of 2 to 15 bits with both ends wrong. Before the design
is checked, the reference's result is checked against the analysis: every flit of a corrected
class comes back equal to its original, and the bit-7 burst whose five same-codeword bytes lie
in one flit does not (the other flit is restored); the test fails unless both kinds of bit-7
case (five bytes in one flit, and split by a flit or a SKIP or AM block) occurred.

Checks
------

Encoder:

* Every flit taken (first to last row) is predicted with the reference encoder, with the
  injection of a pending request applied to the first flit whose first row is taken after the
  request; output flits equal the predictions byte for byte and in order; flit counts at the
  end of each phase (flits lost in a reset counted apart).
* Output handshake: a row offered and not taken stays offered with the same data and flags;
  once a flit's first row is offered every cycle until its last row has a row offered;
  ``o_tx_first`` and ``o_tx_last`` on the first and last row only.
* Injection: ``o_inj_pend`` high from the cycle after an accepted request up to and including
  its done cycle, low otherwise (requests in those cycles are ignored); ``o_inj_done`` high
  exactly in the cycle gys_mlane takes the injected flit's last row (``o_tx_valid`` and
  ``i_tx_ready``), low in every other cycle (FEC page, Encoder). A new request in exactly the
  done cycle is not tested.

Decoder (the scoreboard matches each copy to the oldest flit not yet delivered):

* A *pass* copy (first row one cycle after the flit's first row) leaves every row exactly one
  cycle after it arrived and carries the received flit in framer form; its verdict is *good*
  for a flit the reference finds good, *drop* for any other, and then a final copy must follow.
* A *held* copy has a final verdict: *good*, *corrected* with the reference's bytes, symbol
  count and per-lane counts at the receive width, or *uncorrectable* (bytes 236 to 251 zero;
  its other bytes are not defined); rows back to back; last row at most ``ROWS_PER_FLIT + 16``
  cycles after the flit's last row arrived (also checked every cycle for every pending flit).
* An error-free null idle flit in the held mode has no copy; a flit is held only when an earlier
  flit remained to be sent (a flit that arrives with nothing left to send must be passed), and a
  null idle flit that arrived in the pass mode must be passed.
* A copy cut short by a first row is allowed only as the pass copy of a flit cut short at the
  input.
* A row without the first flag outside a flit is dropped (no flit is expected from it).
* Verdict: exactly one cycle after each copy's last row, never otherwise; at most one of drop,
  corrected, uncorrectable; fields zero without ``o_vrd_valid``, counts zero unless corrected,
  per-lane counts zero at lanes beyond the width. Events: ``o_evt_corr`` and ``o_evt_uncorr``
  with their verdicts, ``o_evt_hist`` one-hot at the symbol count, ``o_evt_lane_sym`` equal to
  the per-lane counts; none with a drop copy.
* Counts at the end of each phase: flits arrived equal good, corrected, uncorrectable, removed
  null idle and (reset and lanes-down phases only) discarded flits.

Both sides: with the mode off every output equals its input in the same cycle; during a reset
no output is valid and no event or interrupt pulses.

Measured figures (``perf``, full width)
---------------------------------------

``MEASURED fec`` lines: the encoder's first-row latency and rows per cycle at full load; the
decoder's latency of error-free flits (one cycle, every row checked) and rows per cycle back to
back; the first and last row of the corrected copy of isolated flits with 1 to 4 symbol errors,
in lane cycles after the flit's last row arrived, against the unit figures of the page (first row
at *t+14*, last at ``t + 13 + R``) and the bound ``R + 16``; rows per cycle when every flit needs
correction; the worst held latency; and the flits passed after a corrected flit followed by
error-free and null idle flits (the return to the pass mode).

Not covered
-----------

* The uncorrectable-rate interrupt (``i_unc_thresh``, ``i_unc_win``, ``o_irq_unc``) is driven
  off and only checked not to pulse during reset.
* The data of an uncorrectable copy beyond bytes 236 to 251 (the page leaves it open).
* Exhaustive positions: the pattern classes are sampled (24 cases per class and width per seed),
  not enumerated.
