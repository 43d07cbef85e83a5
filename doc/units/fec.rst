gys_fec: Reed-Solomon FEC per flit
==================================

One instance per end, lane clock, reset by the link reset: the transmit encoder and the receive
decoder of one end in one top (``gys_fec``), each usable alone (``gys_fec_enc``,
``gys_fec_dec``). The code, the line form, the verdicts and their timing, the ports, events and
register proposal are those of the FEC page (``doc/spec/fec.rst``); this page gives the
microarchitecture, the wiring it expects and what is not built. ``ROW_W`` is 128, 512 or 1024
(``R = 2048 / ROW_W`` rows per flit, ``m = ROW_W / 16`` symbols of each codeword per row).

Structure
---------

======================  ==========================================================================
Module                  Function
======================  ==========================================================================
``gys_fec_pkg``         GF(2^8) product, power (square and multiply) and inverse table, generator,
                        ``x^e mod g(x)``, the null idle flit's line-form tail, buffer depth and
                        latency bound; all constant functions, no generated table
``gys_fec``             top: encoder, decoder, events, uncorrectable-rate interrupt
``gys_fec_enc``         parity per row (Horner's rule), CRC move, row buffer, test injection
``gys_fec_dec``         flit framing, pass and held modes, ring of rows (``gys_ram_1r1w``), flit
                        and result queues (``gys_fifo``), reader, output in framer form, verdicts
``gys_fec_syn``         syndromes of both codewords, row by row; null idle flit detection
``gys_fec_bm``          inversionless Berlekamp-Massey, 8 stages, and the evaluator ``Omega``
``gys_fec_chien``       Chien search and Forney correction of the rows read back, 3 stages;
                        root and lane counts; held-mode verdict
======================  ==========================================================================

Encoder
-------

* FEC off: ``o_tx_*`` are ``i_tx_*`` and ``o_tx_ready`` is ``i_tx_ready`` (a multiplexer, no
  register); the buffer is empty.
* FEC on, per row taken: the parity state of each codeword (8 symbols) becomes
  ``(P x^m + row(x) x^8) mod g(x)``; at the last row ``(P x^(m-8) + row'(x)) mod g(x)`` plus
  the CRC bytes' share (symbols 118 and 119, degrees 9 and 8). Each output bit is a constant
  XOR over at most ``8 m + 64`` inputs (576 at ROW_W = 1024: ten levels of XOR2).
* Rows wait in a buffer of 2 entries (3 at ROW_W = 128) of flops with the injection byte mask
  of each and a complete flag; ``o_tx_ready`` depends on the level only. At ROW_W = 512 and
  1024 a row is complete when taken. At ROW_W = 128 one row is kept in hand: a row becomes
  complete when the next row of its flit is taken (the entry before the write pointer), the
  last row when taken, and taking row 15 also writes the CRC into row 14, the row in hand. At
  full pull the buffer holds two rows (the one offered and the one in hand); the third entry
  keeps ``o_tx_ready`` high while a row leaves and the next is taken, so flits leave back to
  back, also from one flit to the next. The row in hand is always the newest entry, so a full
  buffer has a complete row at its head.
* ``i_tx_up`` low (the transmit lanes leave data mode, and the framer drops the flit it was
  sending) empties the buffer and closes the open flit as the mode-off pass does, so no row of
  a cut flit, nor the row in hand, is left for the next data session; ``o_tx_valid`` and
  ``o_tx_ready`` are low meanwhile in FEC mode.
* Injection: the request latches lane, first lane byte, count and value; the next flit whose
  first row is taken is marked and gets the byte mask ``lane(n) = lane and (lane byte(n) -
  pos) mod 256 < count`` per byte as it is taken; the value is XORed in at the output.
  ``o_inj_pend`` is high from the request until gys_mlane takes the marked flit's last row,
  and ``o_inj_done`` pulses in that cycle (the output side: ``o_tx_valid`` and ``i_tx_ready``
  on the entry of the marked flit's last row).

Decoder
-------

Pipeline (*t*: cycle of a flit's last row at the input):

==============  ==========================================================================
Cycle           Registers
==============  ==========================================================================
each row        ring write (every row of a flit, also in the pass mode); syndrome registers;
                pass mode: output register (framer form)
t+1             syndromes final: zero test (``o_zero`` of ``gys_fec_syn``, combinational), pass
                decision of a flit starting now, queue entry (flit start, not good, null), the
                verdict register (out at t+2), first Berlekamp-Massey stage input
t+2 .. t+9      Berlekamp-Massey iterations 0 to 7 (one per stage); ``Omega`` formed
                combinationally after stage 7 and written into the result queue at t+9
t+10            result at the queue head: the reader starts the flit (ring read address,
                coefficients scaled to row 0: ``lambda_k alpha^(-127 k)``)
t+11            E0: ring data of row 0 with its coefficients
t+12            E1: even and odd part of Lambda and Omega at each position of the row
t+13            E2: inverse of the odd part (table), root and lane counts of the row
t+14            output register: ``e = Omega / Lambda_odd`` XORed at the roots, framer form
t+13+R+1        verdict register (corrected or uncorrectable), one cycle after the last row
==============  ==========================================================================

* Pass and held modes as on the FEC page. The pass decision is taken at a flit's first row:
  pass when not held (or held and drained: no flit queued for its read-out, none being read or
  in E0 to E2, no held flit completing at that cycle that is to be sent), and not when the flit
  completed at that very cycle is found bad in the pass mode (that flit sets the held mode).
  "Queued for its read-out" is a counter beside the flit queue (``snd_cnt_r``: up at a queue
  entry that is not a null idle flit, down at a read-out start), so neither a null flit's
  entry nor a null flit completing at that cycle keeps the decoder held. Drained is thus the
  cycle in which the last held row is at the output: after the last flit sent in the held mode
  (last row in at *t*, out at ``t + 13 + R`` at the latest), the first flit arriving from
  ``t + 13 + R`` on with only null idle flits before it is passed. Under back-to-back null idle
  flits at most ``1 + ceil(12 / R)`` are removed (7, 4 and 2 at ROW_W = 1024, 512 and 128):
  the pass mode is back by ``t + 12 + 2R`` (the ``perf`` test's directed case checks the count).
* The reader takes the queue head when free: a good flit is read at once, a flit that is not
  good when its result is at the result queue's head; a flit's rows are read one per cycle and
  the next flit can start the cycle after its last row (no bubble). A good null idle flit at
  the head is popped in any cycle, also while a flit is being read, so a removed null flit
  takes no read cycle: each frees *R* cycles of the backlog.
* Ring: ``buf_rows(ROW_W)`` rows (16, 32 and 64 at ROW_W = 1024, 512 and 128), pointers with a
  wrap bit; rows are released when a pass-mode flit is found good, when a flit's last row is
  read, or when a null flit is skipped. A null flit skipped while a flit is read lies after
  that flit in the ring: its end is kept (``rd_rel_r``) and released when the read-out ends, so
  the release pointer never passes a row still to be read. Null flits queued behind a read-out
  leave one per cycle, so a few may leave after the decoder is back in the pass mode and has
  released a newer pass-mode flit; such a skip lies behind the release pointer (a modulo
  compare of the two addresses) and leaves it unchanged, so the pointer only moves forward. A
  read never meets the row written in the same cycle (a flit is read only once complete). The
  flit and result queues hold ``buf_rows / R + 2`` entries.
* A first row inside an open flit abandons it: the write address goes back to its first row.
  Rows outside a flit are dropped. ``i_lanes_up`` low or FEC off flush the ring, both queues,
  the solver and the read stages, and return to the pass mode. The verdict register is not
  flushed: its two sources (the pass-mode syndromes and the Chien unit's verdict) belong to a
  last row that is at the output in that cycle, so a copy whose last row left gets its verdict
  even when ``i_lanes_up`` falls in that cycle; only the mode and the reset clear it. A reset
  in the cycle of a last row at the output thus drops that copy's verdict, as the FEC page
  fixes: gys_rx_check, in the same link reset, takes neither the row nor a verdict.
* Output framer form: the CRC row's bytes 236..239 zeroed, the last row's bytes 240..251
  zeroed and the CRC written at 252..255 (from the same row at ROW_W = 512 and 1024, from a
  register of the CRC row at 128; the pass path and the read-out path each have theirs).
* Verdict: pass path at t+1 registered (good or drop); read-out path: from the Chien unit's
  counts, the cycle after the last row; ``o_vrd_nsym`` and ``o_vrd_lane_sym`` are the sums of
  roots per codeword and per logical lane (saturating 4-bit counts).

Latency and throughput
----------------------

* Pass mode: 1 lane cycle; verdict 1 cycle after the last row.
* Corrected flit (from the pass mode): last row out at ``t + 13 + R`` (15, 17 and 29 lane
  cycles), within ``DEC_MAX_LAT = R + 16``. Held mode: each flit's last row out at most at
  ``t + 13 + R``.
* One row per cycle in and out, flits back to back, in both modes; the solver takes a flit
  every cycle.
* Encoder: 1 lane cycle at ROW_W = 512 and 1024; 2 lane cycles at ROW_W = 128 (a row is offered
  from the cycle after the next row of its flit is taken; the CRC row and the last row one
  after the other from the cycle after the last row is taken); one row per cycle at full pull,
  back to back within and across flits.

Resources
---------

Flops, counted from the register declarations (not from a synthesis run):

=====================================  ===========  ===========  ===========
Part                                   ROW_W 128    ROW_W 512    ROW_W 1024
=====================================  ===========  ===========  ===========
encoder buffer, masks, parity state    about 610    about 1,330  about 2,480
syndromes                              about 140    about 140    about 140
Berlekamp-Massey, 8 stages             2,504        2,504        2,504
result and flit queues                 about 980    about 1,620  about 1,610
E0 to E2 (coefficients, rows, values)  about 990    about 3,410  about 6,620
output, CRC and verdict registers      about 230    about 620    about 1,150
total                                  about 5,500  about 9,600  about 14,500
ring (``gys_ram_1r1w``)                64 x 128     32 x 512     16 x 1,024
=====================================  ===========  ===========  ===========

Logic grows with ``ROW_W``: the syndrome and parity matrices (each bit an XOR over up to
``8 m + 64`` inputs), and per row position of the read-out 7 constant products (E1), an
inverse table (E2) and a product (E3). No synthesis of the unit has been run, so there is no
cell count or timing figure; the deepest stages by construction are a Berlekamp-Massey
iteration (two general products in series after the discrepancy sum) and E2's inverse table.

Wiring (not done yet)
---------------------

===============  ==============================================================================
Unit             What it needs
===============  ==============================================================================
gys_flit_pack    at most 14 slots per data flit in FEC mode (a link-reset-stable mode input):
                 close a flit after 14 slots; slot 14 stays zero
gys_replay       none for the format: the framer's CRC over bytes 0..251 with slot 14 zero is
                 the FEC page's CRC; its row output goes to ``i_tx_*`` (``i_tx_last`` from its
                 row count, or a new ``o_row_last``)
gys_mlane        transmit rows from ``o_tx_*``; in FEC mode its own null idle flit must be the
                 line form (zeros, ``FEC_NULL_TAIL`` in bytes 236..255); receive rows to
                 ``i_rx_*`` with a last flag (from its row count) and ``i_rx_lanes_up``
gys_rx_check     rows from ``o_rx_*``; the verdict one cycle after a flit's last row (in its
                 C1 stage): *drop* discards the flit (no CRC check, count, NACK or episode),
                 *uncorrectable* counts as a CRC failure; a new verdict-valid input
gys_train        a FEC offer bit in TS1 and TS2, the mode (``i_mode``) from both ends' bits,
                 latched with the receive map, stable while the link is up; the receive map
                 to turn ``o_evt_lane_sym`` into per-physical-lane counts (in gys_c2c_link)
gys_regs         FEC_CTRL (REQ, UNC_THRESH, UNC_WIN), FEC_STATUS (ACTIVE, INJ_PEND), FEC_INJ
                 (fields and a GO pulse into the lane domain), interrupt cause FEC_UNC
gys_dbg          events: corrected, uncorrectable, eight histogram bins, and weighted events
                 (an increment of 0 to 8) for the corrected symbols per physical lane
gys_c2c_link     the instance between gys_replay, gys_mlane and gys_rx_check
===============  ==============================================================================

The 14-slot flit carries 2.8 messages of 80 bytes, 0.70 per lane cycle at SOCKET x8 (the
architecture's figure; not measured).

Not built, and known limits
---------------------------

* The wiring above, the unit bench and reference model (written from the FEC page by a
  colleague), and any top-level test with FEC on.
* No synthesis, timing or formal proof of the unit; the figures above are by construction.
* Held mode lasts until the input leaves a gap of about ``13 + R`` cycles at a flit boundary or
  null idle flits are removed (at most ``1 + ceil(12 / R)`` back-to-back ones, above); under
  full load without null flits every flit keeps the held latency (``t + 13 + R``) until then.
* A flit marked uncorrectable may carry symbols changed by the attempted correction (the FEC
  page allows it; gys_rx_check discards it).
* Per-lane counts are per logical lane at ``i_rx_width``; the mapping to physical lanes is left
  to the integration.

Assertions
----------

Encoder: last and first flags against the row count, an offered row held until taken, the mode
changing only with the encoder empty, a full buffer with a complete row at its head, the CRC row in
hand when the last row is taken (ROW_W = 128), rows known. Syndromes: last flag against the row
count, syndromes known. Solver: results known, result latency. Decoder: ring never overwrites a row
still needed, ring releases only forward (a null flit skipped during a read-out lies ahead of the
release pointer) and never a pass-mode release during a read-out, queues never refuse an entry,
results only for queued flits, the counter of flits to read within the queue level and above zero at
a read-out start, a read-out always has its result, pass rows and read-out rows never meet at the
output nor their verdicts, one verdict one cycle after every last row (also when the lanes go down)
and only then, at most one outcome per verdict, rows known. Chien stage: rows of a flit back to
back, corrected count in 1..8, verdict not both outcomes. Top: events only with a verdict, histogram
one-hot, lane counts adding up to the flit's count.
