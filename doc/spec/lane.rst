Lane format
===========

Blocks
------

Each lane carries one 66-bit block per lane cycle: a 2-bit sync header and a 64-bit payload.
Bit 0 of the sync header is sent first, then header bit 1, then payload bits 0 to 63. The
PCS interface carries the header as ``hdr[1:0]`` and the payload as ``data[63:0]``.

===========  ==========  ==================================================================
Header       Constant    Block
===========  ==========  ==================================================================
``2'b01``    SH_DATA     data block: 64 bits of a flit
``2'b10``    SH_CTRL     control block: payload bits 7:0 give the block type
``00, 11``   --          invalid: a sync-header error
===========  ==========  ==================================================================

Scrambler
---------

Every payload, data and control alike, is scrambled by the self-synchronizing scrambler
x^58 + x^39 + 1; the header is not. Serially, payload bit *d* in sending order becomes
``s = d XOR s[-39] XOR s[-58]``, where ``s[-n]`` is the scrambled bit sent *n* payload bits
earlier; the descrambler applies the same relation to received bits, so it locks by itself 58
bits after any start. Over 64 bits per cycle the state is the last 58 scrambled bits. Headers
are sent as they are. The PRBS test modes replace the whole 66-bit stream (below).

Control blocks
--------------

============  =====  ==========================================================================
Type          Code   Payload
============  =====  ==========================================================================
LIDLE         0x1E   15:8 lane-off code, 63:16 zero. Sent during training and on lanes not in
                     use, code 0x00 (``LOFF_NONE``); on a lane that the sender has failed for
                     a reason that waits on the receiving end (not trained, or that end's
                     repair request: gys_train unit page, Return to full width), code 0xA5
                     (``LOFF_WAIT``, the *wait LIDLE*). A receiver takes any code as a LIDLE.
SKIP          0x2D   bits 63:8 zero. Clock compensation; never reaches the deskew FIFOs.
AM            0x4B   ``am_blk_t``: 11:8 logical lane, 13:12 zero, 15:14 width code, 23:16 BIP-8,
                     31:24 complement of BIP-8, 63:32 0xC3A50F96
TS1           0x55   ``ts_blk_t``: 11:8 logical lane (TS2), 15:12 physical transmit lane,
                     17:16 width code (TS2), 25:18 lane-state generation of the sender
                     (modulo 256: its software clears, link resets and lanes it takes
                     back, one step at most between two TS it sends; gys_train unit page),
                     36:26 AM interval of the sender's transmit side in units of 32 data
                     blocks (``am_interval`` bits 15:5), 45:37 good receive lanes (bit *p*:
                     far-end physical lane *p* is received well), 53:46 configuration
                     identity, 63:54 0x25B (pattern, ten bits)
TS2           0x66   as TS1
TS1F          0x33   as TS1, from an end that offers FEC (FEC page, FEC mode in the block)
TS2F          0x78   as TS2, from an end that offers FEC
============  =====  ==========================================================================

Type 0xFF is reserved for the end-of-transmission block (EOT) of the Low-power link state page
(specified, not built; until then it is an unknown type): with it the types and their
complements fill all sixteen words of a code of distance four, so no further type can keep the
rule below.

An end sends TS1F and TS2F in place of TS1 and TS2, on every lane, while it offers FEC (its
``FEC_CTRL.REQ`` at its last link reset); a receiver takes TS1F as a TS1 and TS2F as a TS2 and
notes the offer. Every TS code is at least four bits from every other control block type and
from each one's complement, so neither a bit error in the type nor an inverted lane turns one
TS kind into the other or into another block.

Width codes: 0 x1, 1 x2, 2 x4, 3 x8 (``width_e``). A control block with an unknown type, or a
TS whose pattern field is wrong, is counted as a bad control block and dropped. An AM is *good*
when its header is the control header and its type (bits 7:0) and pattern (bits 63:32) are
exact. A block is a *damaged AM* when it is not a good AM, its header is not the data header
(a control header, or an invalid 00 or 11), and its type and pattern together differ from
``BT_AM`` and ``AM_PATTERN`` in at most ``AM_TOL_BITS`` = 6 of those 40 bits. Good and damaged AMs
go on to the deskew FIFOs, marked as such; a damaged AM is not a bad control block. Any other
block with a control header whose type reads as ``BT_AM`` is a bad control block.

Striping and the flit grid
--------------------------

At width *W* the active logical lanes are 0 to W-1. Block *j* of a flit goes on logical lane
``j mod W`` at block time ``floor(j/W)`` counted from the flit's first block time:

=====  ===============================  =========================================
Width  Block times per flit             Row of ROW_W bits
=====  ===============================  =========================================
x8     4                                one row per block time (SOCKET)
x4     8                                one row per two block times (SOCKET)
x2     16                               one row per block time (TESTCHIP), per four (SOCKET)
x1     32                               one row per two (TESTCHIP) or eight (SOCKET) block times
=====  ===============================  =========================================

Within a row, the row's blocks are sent lowest first: row bits ``64b`` to ``64b+63`` are block
*b* of the row.

Alignment markers
-----------------

After every ``am_interval`` data blocks on a lane (a multiple of 32, default 1024; the low five
bits of the register are ignored), all active lanes
send an AM in the same block time, always at a flit boundary. The first data block after an AM on a
lane starts a flit: the flit grid needs no other framing. The AM carries the lane's logical number,
the width, and the BIP-8 of the lane: bit *i* of BIP-8 is the XOR of payload bits *i*, *i* + 8, ...,
*i* + 56 of every data block sent on that lane between the previous AM and this one, before
scrambling (AM, SKIP, LIDLE and TS blocks are not counted). The receiver computes the same over the
descrambled blocks it keeps, and compares at each AM. A single line bit error turns into three
payload errors after the descrambler, at positions *i*, *i* + 39 and *i* + 58 of the stream, which
fall in three different BIP lanes, so it is always seen.

The first AM after the lanes enter data mode starts the grid; a receiver aligns on AMs only.

SKIP and the elastic buffer
---------------------------

All lanes send one SKIP in the same block time after every ``skip_interval`` blocks (default
1024). A SKIP due in the block time of an AM follows right after the AM. A SKIP may fall between
any two blocks, also inside a flit. The receive elastic buffer of each lane, written in the
lane's receive clock and read in the lane clock, deletes a received SKIP when it is filled above
its high mark and repeats a SKIP when it is below its low mark; between those marks it passes
blocks unchanged. With reference clocks 200 ppm apart a lane slips one block per 5,000, so one
SKIP per 1,024 blocks keeps the buffer centred. The buffer holds 16 blocks; overflow or underflow
is counted and restarts it (the link layer recovers the flits lost).

``gys_mlane`` drops every SKIP before the deskew FIFOs. A SKIP deleted or repeated on one lane
therefore changes nothing downstream, even in the block time where another lane carries an AM.

Deskew
------

Each active logical lane has a deskew FIFO (16 blocks at SOCKET, 4 at TESTCHIP) written with its
data blocks and AMs (good and damaged). While hunting, a FIFO stops popping with an AM (good or
damaged) at its head until every active lane shows an AM at its head; then all pop together, and
the lanes are aligned when every one of those AMs is good and carries its own logical lane number
and the width (otherwise hunting goes on at the next AMs). The FIFOs absorb up to
``DESKEW_DEPTH`` - 1 blocks (15 at SOCKET, 3 at TESTCHIP) between the earliest and the latest
lane, counted at the FIFO inputs. A FIFO that fills before alignment marks the skew too large
for that lane: a write into a full FIFO flushes every FIFO and hunting starts again, and the
lanes too late are the active lanes that were not waiting with an AM in their FIFO when it
filled (a lane whose AM arrives in that very block time, exactly ``DESKEW_DEPTH`` blocks late,
included), not the early lanes that waited. After the flush the late lane's own AM comes first
and fills its FIFO in turn while the others wait for their next AM; of the two overflows of an
AM period the one that names lanes is therefore the one at least half the far end's
``am_interval`` after the previous flush or the start of hunting (the skew is the shorter of
the two distances); with ``am_interval = 0`` (one AM, on entering data mode) the first overflow
since hunting began. Each lane named fires ``DESKEW_OVF`` on its logical lane (no other
overflow fires it) and stays named while hunting goes on; at the alignment watchdog expiry the
receiver fails the named lanes (reason ALIGN) and retrains without them, so the spare, or a
narrower width, replaces a late lane. A late lane is named within about one AM period of the
first AMs that reach the hunting receiver, well inside the watchdog. While aligned, a FIFO
fills only when a lane stops delivering blocks: the lanes whose FIFO is empty fire
``DESKEW_OVF`` and the alignment is lost (no lane failed by it).

Aligned, the AM positions are known: every lane shows an AM at its head in the same pop. At that
pop each active lane's AM is *checked*: the check passes for a good AM that carries the lane's own
logical lane number and the width; it fails for a damaged AM, and for a good AM that names
another lane or width. Either way the block is taken as that lane's AM: its BIP-8 field is
compared with the lane's BIP as for any AM (a bit error in the field itself counts as a BIP
error), the flit grid restarts, and a failed check fires the lane's ``AM_BAD`` event (per
logical lane). Each lane counts its failed checks in a row; a passed check clears the count.
When a lane's count reaches ``AM_LOSS_CHECKS`` = 4 the alignment is lost at that check (counted,
that lane named; the check itself is complete: the AMs are taken, their BIP-8 compared and
``AM_BAD`` fired; the counts clear), and it is re-acquired at the next AMs; as multi-lane Ethernet
PCS keeps its marker lock until the fourth bad marker in a row, a single bit error in an AM
never costs the alignment. Any other mix at an AM position (some heads AMs, others data blocks: a
lane's AM lost beyond the tolerance, or a block slipped) loses the alignment at once, as does an AM
at a head while another lane's head is data. A single wire bit error in an AM's payload becomes at
most three payload bit errors after the descrambler (positions *i*, *i* + 39, *i* + 58), and one in
its header turns the header invalid: both leave a damaged AM well inside the tolerance, and the
descrambled errors that fall in the neighbouring data blocks reach the flit CRC as usual.

An aligned receiver also loses alignment when the far end goes silent on every lane it uses: no
block popped for 128 lane cycles (nothing but SKIP, LIDLE or TS arrives, or receive valid is
low), or more than twice ``am_interval`` plus 64 data blocks since the last AM (data arrives but
no AM). The ``am_interval`` of that check is the far end's: each end sends its own in every TS
(field 36:26) and the receiver takes it from the TS2 of the lane carrying logical lane 0 when
it latches the receive map, so the two ends may run different intervals, and every value the
register can hold works with every other; ``am_interval = 0`` (the far end's) turns the second
check off. A healthy link pops every lane cycle but for SKIP block times and elastic-buffer
phase steps, and sends an AM exactly every ``am_interval`` data blocks, so neither check fires
on it at any legal interval or clock offset.

Block lock
----------

The PHY delivers 66-bit words that need not be aligned to blocks. The receiver hunts the block
boundary over a 66-position barrel: it takes a candidate position and checks the sync header of
each word (01 or 10 good, 00 or 11 bad); after 64 consecutive good headers it declares lock; one
bad header while hunting moves to the next position. When locked, 16 bad headers within a
window of 64 words drop the lock and hunting restarts. Lock gained and lost are events; each bad
header is counted.

PRBS test mode
--------------

In test mode a lane sends PRBS-7 (x^7 + x^6 + 1) or PRBS-31 (x^31 + x^28 + 1) over all 66 bits
of every word, in sending order. A software pulse inverts one bit of the stream. The receive
checker runs on the raw 66-bit words before block lock: it seeds itself from the received bits,
declares PRBS lock after 64 error-free words, and counts one error per wrong bit while locked.

Polarity
--------

Transmit inversion (register, per physical lane) inverts all 66 bits. On receive, an inverted
lane decodes TS blocks as inverted (header 01 with the complement of the TS payload after the
descrambler, since the descrambler of an inverted stream gives the inverted payload); training
sets the lane's receive inversion when it sees inverted TS blocks, and the lane then decodes
normally.

Training sequences
------------------

TS1 and TS2 (and their FEC kinds TS1F and TS2F) carry the fields above; the training
procedure is in the protocol page, the FEC negotiation in the FEC page.
