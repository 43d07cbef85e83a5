Forward error correction
========================

This page fixes the Reed-Solomon code that protects each flit when FEC is on, the flit layout in
that mode, the error patterns the code corrects at every width, the decoder's outputs and their
timing, and the ports, events and register fields of the unit ``gys_fec``. The constants and
functions of ``gys_fec_pkg`` follow it name for name. A flit, a row, a block, the lane mapping
and the scrambler are those of the flit format and lane format pages.

Placement and mode
------------------

* Transmit: ``gys_fec`` takes the rows of gys_replay (after the framer has written ACK, CREDIT
  and the CRC-32) and gives them to gys_mlane's striper. Receive: it takes the destriped rows
  of gys_mlane and gives them to gys_rx_check. CRC-32 thus stays the last check of every flit:
  a flit the decoder cannot correct, or corrects wrongly, fails in gys_rx_check or is marked
  bad, and goes to NACK and replay like any CRC failure.
* FEC is a mode of the link, the same in both directions, agreed in training (both ends must
  offer it) and changed only while the link is down. When it is off the unit passes rows
  unchanged in both directions with no register on the path (no added latency) and gives no
  verdict.
* In FEC mode a data flit holds at most 14 slots (TYPE 1 to 14): slot 14 is never used and its
  slot code (header bits 92 to 95) is zero, as for any unused slot. Control flits are unchanged
  (they use slots 0 and 1 only).

Flit layout in FEC mode
-----------------------

The framer builds the flit exactly as the flit format page says, with slot 14 (bytes 236 to
251) zero and the CRC-32 at bytes 252 to 255, computed over bytes 0 to 251. Since bytes 236 to
251 are zero, this CRC covers the header and the 14 slots. The encoder turns this *framer form*
into the *line form* below; the decoder turns the line form back into the framer form, so
gys_rx_check checks the CRC as always.

======================  ==============================================================
Bytes (line form)       Content
======================  ==============================================================
0 to 11                 header, as in the framer form
12 to 235               slots 0 to 13, as in the framer form
236 to 239              CRC-32: byte 236+k holds framer-form byte 252+k (k = 0..3)
240 to 255              parity, 16 bytes (below)
======================  ==============================================================

Decoder output (framer form again): bytes 0 to 235 as corrected, bytes 236 to 251 zero, bytes
252 to 255 the corrected bytes 236 to 239.

The code
--------

* Field GF(2^8) with primitive polynomial ``p(x) = x^8 + x^4 + x^3 + x^2 + 1`` (0x11D); the
  primitive element alpha is the class of *x* (the byte 0x02). A byte is a field element in the
  polynomial basis: bit *b* of the byte (flit bit ``8n+b`` of byte *n*) is the coefficient of
  ``alpha^b``.
* Two codewords per flit, each a Reed-Solomon code RS(128, 120) shortened from RS(255, 247):
  128 symbols of 8 bits, 120 data symbols and 8 parity symbols, minimum distance 9, corrects
  any 4 symbol errors per codeword (``t = 4``).
* Interleave: codeword *w* (0 or 1) is made of the bytes ``n`` with ``n mod 2 = w``. Symbol *i*
  of codeword *w* (``i = 0..127``) is byte ``2i + w`` of the line form.
* Polynomial order: codeword *w* is ``c(x) = sum over i of c_i x^(127-i)``, with ``c_i`` its
  symbol *i*; the first byte of the flit is the highest-degree coefficient. Data symbols are
  ``i = 0..119`` (bytes 0 to 239, the CRC included); parity symbols ``i = 120..127`` (bytes 240
  to 255).
* First consecutive root 0: the generator is ``g(x) = (x - 1)(x - alpha)...(x - alpha^7)``,
  coefficients from ``x^0`` to ``x^8``, in hexadecimal::

      g(x) = 18 + C8 x + AD x^2 + EF x^3 + 36 x^4 + 51 x^5 + 0B x^6 + FF x^7 + x^8

* Systematic encoding: with ``d(x) = sum over i = 0..119 of c_i x^(119-i)``, the parity is
  ``r(x) = x^8 d(x) mod g(x) = r_0 + r_1 x + ... + r_7 x^7``, and ``c_(120+k) = r_(7-k)``: the
  parity byte of codeword *w* at byte ``240 + 2k + w`` is ``r_(7-k)`` (the highest-degree parity
  coefficient first). Every codeword then has ``c(alpha^j) = 0`` for ``j = 0..7``.
* Syndromes of a received codeword ``v``: ``S_j = v(alpha^j)``, ``j = 0..7``; all zero for a
  codeword. The error locator of symbol *i* is ``X = alpha^(127-i)``.

Worked examples (from an independent bit-serial model of the definitions above; CRC of the
framer form as on the flit format page):

* The null idle flit (bytes 0 to 251 zero, CRC 0xA66359F1): line-form bytes 236 to 255 are
  ``F1 59 63 A6 7D D0 6A D2 27 80 F1 78 26 07 39 BB E1 E5 AD 5C``.
* Bytes 0 to 235 hold *n* (byte *n* = *n*), bytes 236 to 251 zero, CRC 0x8F30E38A: line-form
  bytes 236 to 255 are ``8A E3 30 8F 23 EA DE 36 04 F2 AE C4 76 8C A4 33 50 FE 6D C5``.

Bytes 0 to 235 of the line form equal those of the framer form. The null idle flit's line form
is a constant (``gys_fec_pkg::FEC_NULL_TAIL``): gys_mlane sends it when no flit is offered at a
flit boundary in FEC mode.

Which errors are corrected
--------------------------

Error multiplication. The receive descrambler computes ``d = s XOR s[-39] XOR s[-58]`` over the
lane's payload bits (sync headers are not scrambled and not counted). One wrong bit at payload
position *q* of a lane's stream therefore gives wrong bits at *q*, *q* + 39 and *q* + 58 of the
same lane's descrambled stream; a wire burst *e(x)* of length *L* becomes
``e(x)(1 + x^39 + x^58)``: three copies of the burst, 39 and 58 bits after it. The copies do not
overlap for *L* up to 19.

Lane to flit bytes. At width *W*, lane *l* carries blocks ``j = l, l + W, l + 2W, ...`` of a
flit, in that order, each as 8 bytes: byte *m* of the lane's part of a flit (``m = 0..255/W``)
is flit byte ``8(l + W floor(m/8)) + (m mod 8)``. Between two blocks of a flit on a lane there
may be a SKIP block; between flits there may be an AM, a SKIP or nothing, and the next flit's
first block. Every block is 64 payload bits, so the byte offset of a payload bit within its
block, ``(q mod 64) div 8``, and therefore ``m mod 8``, is the same counted in the descrambled
stream or in the flit; in particular ``n mod 2 = m mod 2``: consecutive bytes of a lane's
stream alternate between the two codewords at every width, whatever blocks lie between.

Counting. Let *q* be the payload position of the first wrong wire bit in the lane's stream,
``a = q div 8`` its byte and ``r = q mod 8`` its bit in that byte. A wrong payload bit at
stream position *p* lies in stream byte ``p div 8``, and the codeword of that byte is the
parity of ``p div 8`` (above). SKIP and AM blocks and the other flit's blocks are whole blocks
of 8 bytes: they remove wrong bytes from the flit, never change a remaining byte's codeword.
So it suffices to count, for each codeword, the wrong stream bytes of each parity.

* One wire bit error: wrong bits at *q*, *q* + 39 and *q* + 58 lie in three different bytes (39,
  19 and 58 are at least 8 apart): at most 3 wrong symbols in the flit, at most 3 in one
  codeword: **always corrected**, at every width (x8, x4, x2, x1 at SOCKET; x2, x1 at
  TESTCHIP), also when an echo falls into the lane's next block of the same flit, into a SKIP
  or AM block, across sync headers, or into the next flit (each flit then has at most 3 wrong
  symbols from it, also corrected).
* A wire burst of 16 bits with all 16 bits wrong (the widest pattern; any other pattern in the
  same 16 bits hits a subset of its bytes). The wrong stream bytes, as offsets from *a*:

  =======  ================================  ======  ===========================
  *r*      wrong bytes (offset from *a*)     bytes   per parity (same as *a* /
                                                     other)
  =======  ================================  ======  ===========================
  0        0, 1, 4, 5, 6, 7, 8, 9            8       4 / 4
  1 to 6   0, 1, 2, 5, 6, 7, 8, 9            8       4 / 4
  7        0, 1, 2, 5, 6, 7, 8, 9, 10        9       5 / 4
  =======  ================================  ======  ===========================

  For *r* in 0..6 no codeword has more than 4 wrong symbols: **corrected**, at every width,
  with any SKIP, AM or flit boundary inside the pattern. For *r* = 7 (the burst starts at bit 7
  of a payload byte of the lane and ends at bit 6 of the byte two on, both ends wrong) the
  codeword of byte *a* has 5 wrong bytes (*a*, *a+2*, *a+6*, *a+8*, *a+10*) when all five lie
  in the flit: **not corrected** (uncorrectable or miscorrected, below). It is corrected when
  at least one of the five lies outside the flit (in another flit or in a SKIP or AM block).
* A wire burst of at most 15 bits: it lies inside a 16-bit window that starts at a bit *r*
  other than 7 (the window starting at its first bit, or, when that bit is bit 7 of its byte,
  the window starting one bit earlier, in the same byte), so its wrong bytes
  are a subset of a corrected row of the table: **always corrected**, at every width, with any
  SKIP, AM or flit boundary inside the pattern.
* Wire errors on two lanes, or two separate errors on one lane, are corrected when each
  codeword has at most 4 wrong symbols in all; nothing more is guaranteed.
* No code with 8-bit symbols and 16 parity bytes can do better on that case: by the Singleton
  bound 16 parity symbols correct at most 8 symbol errors in all, and 9 bytes are wrong.
  Larger symbols do worse (16-bit symbols: 8 parity symbols correct 4, and the three copies of a
  16-bit burst cover up to 6 symbols).

Beyond the corrected patterns. A codeword with more than 4 wrong symbols is either found
uncorrectable by the decoder (the flit goes out marked uncorrectable, so it is NACKed) or
miscorrected to another codeword within distance 4. For a random pattern of 5 or more wrong
symbols the decoder miscorrects a codeword with probability at most ``V / 256^8 = 2.45e-3``,
``V = sum over i = 0..4 of C(128, i) 255^i`` (the share of all words that lie within distance 4
of some codeword); a miscorrected flit still fails CRC-32 unless the residual error is a
multiple of the CRC polynomial (2^-32 for a random residual), so a flit with more errors than
the code corrects reaches the fabric with probability below 2 x 2.45e-3 x 2^-32 = 1.2e-12.

Decoder results
---------------

For each flit the decoder computes the two codewords' syndromes. A codeword with all syndromes
zero is taken as it is. Otherwise the decoder is a bounded-distance decoder: when a codeword
lies within 4 symbols of the received word, it is corrected to that codeword (it is unique);
otherwise the codeword is *uncorrectable*. A flit is:

* *good*: both codewords have zero syndromes;
* *corrected*: not good, and both codewords are corrected (or have zero syndromes); the number
  of corrected symbols (1 to 8) and, for each logical lane at the receive width, the number of
  them carried by that lane, are reported;
* *uncorrectable*: a codeword is uncorrectable.

Stream and verdicts. Every flit the decoder sends out is followed, one lane cycle after its last
row, by one verdict (``o_vrd_valid``):

* *good*: the flit is as received.
* *drop*: this copy was sent before its syndromes were known and is not good; gys_rx_check must
  discard it (no CRC check, no count, no NACK): a second copy of the same flit follows. A drop
  copy carries the received bytes in framer form (the pass-mode conversion: bytes 0 to 235 as
  received, bytes 236 to 251 zero, bytes 252 to 255 the received bytes 236 to 239).
* *corrected*: the copy carries the corrected bytes.
* *uncorrectable*: the copy carries the received bytes, possibly with some symbols changed by
  the attempted correction; gys_rx_check treats it as a CRC failure.

The decoder works in two modes:

* *Pass*: a row is sent one lane cycle after it arrives (registered), before its flit's
  syndromes are known. A good flit gets the verdict *good*. A flit that is not good gets
  *drop*, and the decoder enters the held mode from the next row on.
* *Held*: rows are sent from the decoder's buffer, flit by flit in arrival order, each flit
  only when its result is known, so each copy sent is final (*good*, *corrected* or
  *uncorrectable*; never *drop*); the flit that caused the change is sent first, as its second
  copy. In the held mode an error-free null idle flit (good, bytes 0 to 235 zero, CRC field
  0xA66359F1) is removed from the stream: no rows, no verdict (gys_rx_check takes nothing from
  it anyway). The decoder returns to the pass mode at the first row of a flit that arrives when
  no earlier flit remains to be sent: every earlier flit to be sent has left whole (its last
  row leaving in that lane cycle at the latest), and the null idle flits among them count as
  sent once they are known to be removed (from one lane cycle after their last row). A removed
  null idle flit takes no time of the held read-out, so each frees *R* lane cycles of the
  backlog.

Order and bounds:

* Flits leave in the order they arrived; each flit that arrives whole leaves as one copy with a
  final verdict, preceded by one *drop* copy when it was not good in the pass mode.
* Pass mode: each row leaves exactly one lane cycle after it arrives; an error-free flit loses
  one lane cycle.
* Any flit's final copy (the corrected copy of a flit that needed correction included) leaves
  with its last row at most ``ROWS_PER_FLIT + 16`` lane cycles after its last row arrived
  (``gys_fec_pkg::dec_max_lat(ROW_W)``); the unit page gives the exact pipeline.
* Return to the pass mode: let *t* be the lane cycle in which the last row of the last flit
  sent in the held mode arrived. Every flit whose first row arrives at ``t + 13 + R`` or later,
  with only null idle flits (or nothing) arriving between, is passed. Under back-to-back null
  idle flits after it (first rows at ``t + 1 + kR``) at most ``1 + ceil(12 / R)`` of them are
  removed (7, 4 and 2 for ROW_W = 1024, 512 and 128), and the decoder is in the pass mode by
  ``t + 12 + 2R`` at the latest.
* Throughput: one row per lane cycle in and out, flits back to back with no bubble, in both
  modes; every row is taken (no backpressure). The held mode's buffer never overflows.
* A flit cut short (a first row inside an open flit) is abandoned: no verdict; in the held mode
  its rows are not sent. A row without the first flag outside a flit is dropped.
  ``i_rx_lanes_up`` low discards every flit not yet sent and returns to the pass mode. The
  verdict of a copy whose last row has already left still comes out one lane cycle after that
  row, whatever ``i_rx_lanes_up`` does in that cycle; a copy whose last row has not left gets
  no verdict.
* A reset (``i_rst_n`` low) in the lane cycle in which a copy's last row is at the output
  clears that copy's verdict with the rest of the unit's state: no verdict comes out in the
  next lane cycle (gys_rx_check, reset by the same link reset in that cycle, does not take the
  copy either).

Decoder pipeline
----------------

Let *t* be the lane cycle in which a flit's last row arrives, and ``R = ROWS_PER_FLIT``.

==============  ==============================================================================
Lane cycle      Work
==============  ==============================================================================
each row        the row is written into the flit buffer (a ring of rows in ``gys_ram_1r1w``),
                and each codeword's eight syndromes are updated by Horner's rule over the
                row's ``ROW_W/16`` symbols of that codeword: ``S_j <- S_j alpha^(j ROW_W/16)``
                plus the row's symbols weighted by the powers of ``alpha^j`` (a constant XOR
                matrix: at most 8 x ``ROW_W/16`` + 8 inputs per syndrome bit); pass mode: the
                row goes out at the next cycle
t+1             syndromes complete: zero test; the pass-mode verdict is registered (out at
                *t+2*); a flit that is not good enters the solver
t+2 to t+9      inversionless Berlekamp-Massey, one of the 2t = 8 iterations per stage, both
                codewords in parallel: discrepancy (5 products), locator and correction
                polynomial update (2 products per coefficient); error locator of degree at most
                4 and its length *L*
t+10            error evaluator ``Omega(x) = S(x) Lambda(x) mod x^4`` (the part of degree 0 to
                3); *L* above 4 marks the codeword uncorrectable; result queued
t+10 onward     read-out of the flit from the buffer, one row per cycle (the buffer's read
                takes one cycle), then per row, in parallel for the row's ``ROW_W/16`` positions
                of each codeword: Chien evaluation of ``Lambda`` (even and odd parts) and of
                ``Omega`` at ``X^-1`` (one stage), inverse of the odd part (one stage),
                Forney's error value ``e = Omega(X^-1) / Lambda_odd(X^-1)`` (first root 0),
                XORed into the symbol where ``Lambda(X^-1) = 0``, into the output register
                (one stage); roots and corrected symbols counted per codeword and per lane
after the row   verdict one cycle after the last row: *corrected* when each codeword that was
                not zero has exactly *L* roots among its 128 positions, *uncorrectable*
                otherwise
==============  ==============================================================================

Each stage is a few levels of constant XOR matrices or at most two general GF(2^8) products in
series (a product is an AND level and a tree of at most 15 XOR inputs), so each fits the
2.56 ns lane cycle at the slow corner; no stage loops over the buffer or searches it: the Chien
search evaluates every position of a row at once as the row passes. Resulting figures:

* error-free flit, pass mode: 1 lane cycle;
* the corrected copy of a flit (pass mode before it): its first row leaves at *t+14*, its last
  at ``t + 13 + R`` (15, 17 and 29 lane cycles for ROW_W = 1024, 512 and 128), its verdict one
  cycle later; every flit in the held mode leaves its last row by ``t + 13 + R`` as well, within
  the bound ``dec_max_lat(ROW_W) = R + 16``; a flit whose first row arrives in the cycle that
  the last held row leaves, or later, with no other flit to send, is passed (hence the return
  to the pass mode at ``t + 13 + R`` under null idle flits, Order and bounds);
* throughput: a flit may enter every *R* cycles (every cycle a row); the solver takes a new flit
  every cycle, so back-to-back flits that all need correction keep the rate;
* buffer: at most ``2R + 12`` rows are held at any time (a flit is read out at the latest 10
  cycles after its last row, so the oldest row kept is at most ``2R + 11`` cycles old); the ring
  has ``gys_fec_pkg::buf_rows(ROW_W)`` rows, the power of two at or above that (16, 32 and 64
  rows for ROW_W = 1024, 512 and 128).

Encoder
-------

* The encoder computes each codeword's parity as the rows pass, taking framer-form bytes 236 to
  251 as the zeros they are and the CRC at bytes 252 to 255 as symbols 118 and 119 of the two
  codewords (line-form bytes 236 to 239), and writes the line form.
* Ready and valid on both sides (the rows of gys_replay, pulled by gys_mlane). At ROW_W = 512
  and 1024 (the CRC field in the last row) every row taken is offered from the next lane cycle:
  latency one lane cycle. When the CRC field lies in the row before the last (ROW_W = 128: bytes
  236 to 239 are in row 14, the CRC arrives in row 15), the encoder keeps one row in hand: every
  row of a flit is offered from the lane cycle after the *next* row of the same flit has been
  taken, and the last two rows one after the other once the last row has been taken: latency
  two lane cycles. gys_replay offers a flit's rows back to back once its first row is offered,
  so holding one row never stalls the flow. In both cases, once a flit's first row is offered its
  rows are offered back to back at the pull rate: one row per lane cycle at full pull, with no
  bubble inside a flit nor between back-to-back flits.
* Injection, for the tests: on a request the encoder adds errors to the next flit whose first
  row it takes in FEC mode, after the parity: the byte value ``i_inj_val`` is XORed into
  ``i_inj_count`` (1 to 16) consecutive bytes of logical lane ``i_inj_lane``'s part of the flit
  at the transmit width, starting at lane byte ``i_inj_pos`` (the numbering *m* above; bytes
  past the lane's last byte of the flit are not injected). ``o_inj_done`` pulses, on the
  output side of the encoder, in the lane cycle in which gys_mlane takes that flit's last row
  (``o_tx_valid`` and ``i_tx_ready`` on the last row); ``o_inj_pend`` is high from the lane
  cycle after the request up to that cycle, included. A request while one is pending is
  ignored.

Ports of gys_fec
----------------

One instance per end, lane clock, synchronous active-low link reset. ``ROW_W`` is 128, 512 or
1024 (a flit is ``ROWS_PER_FLIT = 2048 / ROW_W`` rows); ``NUM_LANES`` is the number of data
lanes at full width.

=======================  ===========  ============================================================
Port                     Width        Meaning
=======================  ===========  ============================================================
``i_clk``, ``i_rst_n``   1            lane clock, link reset
``i_mode``               1            FEC on; stable while the link is up
``i_tx_up``              1            transmit lanes carry flits (gys_train's ``o_tx_up``);
                                      low empties the encoder (a cut flit)
``i_tx_width``           2            transmit width code (``width_e``), for injection
``i_rx_width``           2            receive width code, for the per-lane counts
``i_tx_valid``           1            row from gys_replay (framer form)
``o_tx_ready``           1            the row is taken
``i_tx_row``             ROW_W        row data
``i_tx_first``           1            first row of a flit
``i_tx_last``            1            last row of a flit
``o_tx_valid``           1            row to gys_mlane (line form)
``i_tx_ready``           1            gys_mlane takes the row
``o_tx_row``             ROW_W        row data
``o_tx_first``           1            first row of a flit
``o_tx_last``            1            last row of a flit
``i_rx_lanes_up``        1            receive lanes up (low: flush)
``i_rx_valid``           1            row from gys_mlane (line form); no backpressure
``i_rx_row``             ROW_W        row data
``i_rx_first``           1            first row of a flit
``i_rx_last``            1            last row of a flit
``o_rx_valid``           1            row to gys_rx_check (framer form)
``o_rx_row``             ROW_W        row data
``o_rx_first``           1            first row of a flit
``o_rx_last``            1            last row of a flit
``o_vrd_valid``          1            verdict of the flit whose last row left one cycle before
``o_vrd_drop``           1            drop this copy
``o_vrd_corr``           1            corrected copy
``o_vrd_uncorr``         1            uncorrectable copy
``o_vrd_nsym``           4            corrected symbols of the flit, 0 to 8
``o_vrd_lane_sym``       32 (8 x 4)   per logical lane (index < width): its corrected symbols;
                                      8 fields of 4 bits, field *l* at bits ``4l+3:4l``
``i_inj_req``            1            injection request (pulse)
``i_inj_lane``           3            logical lane
``i_inj_pos``            8            first lane byte
``i_inj_count``          5            number of bytes, 1 to 16
``i_inj_val``            8            XOR value, nonzero
``o_inj_pend``           1            a request is pending
``o_inj_done``           1            gys_mlane took the injected flit's last row (pulse)
``i_unc_thresh``         16           uncorrectable flits per window that raise ``o_irq_unc``
``i_unc_win``            5            window of ``2^i_unc_win`` lane cycles
``o_irq_unc``            1            threshold reached in the current window (pulse)
``o_evt_*``              below        events, one-cycle pulses with the verdict
=======================  ===========  ============================================================

Verdict outputs other than ``o_vrd_valid`` are zero when it is low; ``o_vrd_nsym`` and
``o_vrd_lane_sym`` are zero unless ``o_vrd_corr``. ``o_irq_unc`` pulses once per window, when
the count of uncorrectable verdicts in the window reaches ``i_unc_thresh`` (0: never); the
window counter is free-running from the reset.

Events and counters
-------------------

The unit gives gys_dbg these lane-domain events, each with its final verdict (a *drop* copy
gives none):

==========================  ===================================================================
Event                       Meaning
==========================  ===================================================================
``o_evt_corr``              a corrected flit was delivered
``o_evt_uncorr``            an uncorrectable flit was delivered
``o_evt_hist[k-1]``         a corrected flit with *k* corrected symbols, ``k = 1..8`` (one-hot)
``o_evt_lane_sym[l]``       weight: corrected symbols on logical lane *l* (``o_vrd_lane_sym``)
==========================  ===================================================================

The top level gives gys_dbg these as the lane events of ``gys_evt_pkg::evt_lane_t``:
``fec_corr`` (``EVT_FEC_CORR``), ``fec_uncorr`` (``EVT_FEC_UNCORR``), ``inj_fec``
(``EVT_INJ_FEC``, from ``o_inj_done``), ``fec_unc_irq`` (``EVT_FEC_UNC_IRQ``, from
``o_irq_unc``), the histogram ``fec_hist`` (lane group ``EVG_FEC_HIST``, index *k - 1*) and the
corrected symbols per physical lane ``fec_sym`` (lane group ``EVG_FEC_SYM``): the logical
lane counts of ``o_evt_lane_sym`` mapped to physical lanes with gys_train's receive map, each a
count of 0 to 8 added to the counter that selects it in the cycle of ``fec_corr``. The trace
takes the four singletons in capture group ``TRG_FEC``.

FEC mode in the block
---------------------

Negotiation (gys_train and gys_mlane):

* ``FEC_CTRL.REQ`` is a link-reset field: gys_train latches it (``lane_cfg_t.fec_req``) at the
  link reset, as its *offer*.
* Every TS1 and TS2 an end sends says whether it offers FEC by its block type: ``BT_TS1F`` and
  ``BT_TS2F`` in place of ``BT_TS1`` and ``BT_TS2`` (codes in ``gys_pkg``; every TS code is at
  least four bits from every other control block type and from each one's complement). The
  receive side takes both kinds as a TS of its number (``gys_pkg::is_ts1``, ``is_ts2``) and
  records per lane the offer of the last good TS (``ts_fec_offer``).
* The link's mode (``o_fec_mode`` of gys_train) is set one cycle after the receive map is
  latched at the end of the TS2 exchange, before data mode, so each end has its mode before it
  sends its first data block or receives its first row: FEC on when this end's offer is set and
  every lane of the receive map received the far end's offer in its last TS2. It is decided
  only in the training after a link reset (at each of its receive-map latches until the lanes
  are up) and held until the next link reset, which clears it: a retrain keeps it (both ends
  keep the offers they latched). Both ends reach the same mode: each uses both offers.
* A far end that changed its offer went through a link reset, which resets this end's link as
  well: when a training that is not the first after a link reset latches its receive map and
  the far end's offer on the lanes of the map differs from the one this end's mode was decided
  with, this end takes a link reset of its own (gys_train, one cycle after that latch, before
  data mode; ``o_retrain_cause`` FAR_FEC, the far end changed its FEC offer). Its next
  training then decides the mode again, and so does the far end's, which is still its first
  after the far end's link reset: both ends decide with the same offers. A retrain with the
  far end's offer unchanged keeps the mode and the link layer's state, and its cause is that of
  any retrain (FAR_TS1 when the far end's TS1 starts it).
* ``FEC_STATUS``: ``ACTIVE`` (the mode), ``OFFER`` (this end's latched offer) and
  ``FAR_OFFER`` (the far end's offer seen on the lanes in use; 0 before the first link up).

Transmit in FEC mode:

* gys_flit_pack puts at most 14 slots in a data flit (``SLOTS_PER_FLIT_FEC``): TYPE 1 to 14,
  slot 14 and its code zero. Its input ``i_fec_mode`` is the mode crossed into the core domain
  (a level synchronizer); the mode changes only while the lanes are down after a link reset,
  before the link-init handshake lets any credit in, so the packer holds no message when it
  changes.
* gys_replay frames the flit as always (CRC over bytes 0 to 251, slot 14 zero); gys_fec
  turns it into the line form between gys_replay and gys_mlane.
* gys_mlane sends the line form of the null idle flit (``gys_fec_pkg::FEC_NULL_TAIL`` in bytes
  236 to 255, zeros before) at a flit boundary where no row is offered (its input
  ``i_fec_mode``).

Receive in FEC mode:

* gys_fec sits between gys_mlane's destriped rows and gys_rx_check and gives gys_rx_check the
  framer form and one verdict per copy (``i_vrd_valid``, ``i_vrd_drop``, ``i_vrd_uncorr`` of
  gys_rx_check, one lane cycle after the copy's last row).
* gys_rx_check, with ``i_fec_mode`` set: a *drop* copy is discarded whole as if it had never
  arrived (no CRC check, no ACK, credit or link-init field taken, no event, no NACK, no
  sequence or duplicate decision); an *uncorrectable* copy is a CRC failure (``crc_err``, the
  error episode and its NACK); a *good* or *corrected* copy is checked as any flit (its CRC
  still decides). A data flit with TYPE 15, or a nonzero code for slot 14, is a bad slot code
  (``bad_slot``, the flit's data dropped as for any bad slot code). With ``i_fec_mode`` low the
  verdict inputs are ignored and TYPE 15 is legal.
* gys_rx_buf and gys_credit are unchanged (slot 14 never carries a slot).

Registers (``doc/registers.rst``):

=================  ===========  =================================================================
Register           Field        Meaning
=================  ===========  =================================================================
FEC_CTRL (0x1C0)   [0] REQ      offer FEC in training (link reset), reset 0
FEC_CTRL           [12:8]       ``UNC_WIN``: window of ``2^UNC_WIN`` lane cycles (apply),
                                reset 20
FEC_CTRL           [31:16]      ``UNC_THRESH``: uncorrectable flits per window that set the
                                error interrupt cause ``FEC_UNC`` (apply), reset 0 (off)
FEC_STATUS         [0] ACTIVE   FEC on in the current link
(0x428)            [1] OFFER    this end's offer, latched at the last link reset
                   [2]          ``FAR_OFFER``: the far end's offer on the lanes in use
INJ_FEC (0x610)    [2:0] lane   logical lane of the injection (INJ_CTRL kind 8, ``INJ_FEC_SYM``;
                   [15:8] pos   one-shot or REPEAT every INJ_SPACING, as the other kinds);
                   [20:16]      first lane byte, number of bytes (0 acts as 1, above 16 as 16),
                   count        XOR value (0 acts as 0x01). The fields are sampled with each
                   [31:24] val  request and cross with it into the lane domain.
=================  ===========  =================================================================

Interrupt: ``IRQ_ERR`` cause 18, ``FEC_UNC``, from ``fec_unc_irq``.
