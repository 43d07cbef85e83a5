Flit format
===========

This page fixes every bit of a flit. The constants and structs of ``gys_pkg`` follow it
name for name.

Geometry
--------

A flit is 256 bytes; byte 0 is sent first. Bit *b* of byte *n* is flit bit ``8n+b``.

======================  =========================  ==========================================
Bytes                   Flit bits                  Content
======================  =========================  ==========================================
0 to 11                 0 to 95                    header (``HDR_W`` = 96 bits)
12+16k to 27+16k        96+128k to 223+128k        slot *k*, k = 0..14 (``slot_lsb(k)``)
252 to 255              2016 to 2047               CRC-32 (``CRC_LSB``)
======================  =========================  ==========================================

A row is ``ROW_W`` bits: 512 (64 bytes) at SOCKET, 128 (16 bytes) at TESTCHIP. Row *r* of a
flit holds flit bits ``ROW_W*r`` to ``ROW_W*r+ROW_W-1`` with flit bit ``ROW_W*r+i`` at row bit
*i*; a flit has ``2048/ROW_W`` rows (4 at SOCKET, 16 at TESTCHIP). Slots do not align to rows:
at SOCKET row 0 completes slots 0 to 2, rows 1, 2 and 3 complete four slots each.

The 64-bit block *j* of a flit is flit bits ``64j`` to ``64j+63``. At width *W* it travels on
logical lane ``j mod W`` in block time ``floor(j/W)`` of the flit (the lane format page gives the
table for every width).

Data-flit header (TYPE 1 to 15)
-------------------------------

==============  ===========  ==============================================================
Field           Flit bits    Meaning
==============  ===========  ==============================================================
TYPE            3:0          number of slots used; slots 0..TYPE-1 carry data
POISON          4            the message that ends in slot TYPE-1 is poisoned
SEQ             14:5         sequence number
ACK             24:15        SEQ of the last data flit the sender accepted in order
CREDIT          35:25        cumulative slots granted, modulo 2048, for VC = SEQ mod NUM_VCS
SLOT_CODE[k]    39+4k:36+4k  slot *k*: bit 3 EOM, bits 2:0 VC
==============  ===========  ==============================================================

Rules:

* Slot codes of unused slots (k >= TYPE) are zero; unused slots are zero.
* A message is 1 to 5 contiguous slots of one VC; its last slot has EOM set. A message may
  start in one data flit and end in a later one; the slots of one VC keep their order across
  flits. Slots of different VCs may interleave only at message boundaries: between a message's
  first and its EOM slot no slot of another VC appears in the VC's stream order, but other VCs'
  whole messages may sit between flits.
* POISON may be set only when slot TYPE-1 has EOM set; the packer closes a flit right after a
  poisoned message, so a poisoned message always ends a flit.
* When the flit leaves the replay unit, SEQ is assigned and ACK and CREDIT are written with the
  current values; the same holds when it is replayed. The replay buffer holds the flit with SEQ
  but with ACK, CREDIT and CRC still open.

Control-flit header (TYPE 0)
----------------------------

==============  ===========  ==============================================================
Field           Flit bits    Meaning
==============  ===========  ==============================================================
TYPE            3:0          0
KIND            7:4          ``ckind_e``: 0 null idle, 1 ACK, 2 NACK, 3 credit, 4 link init,
                             5 resync; other codes make a bad control flit (6 to 8
                             are reserved for the low-power flits of the Low-power
                             link state page, specified, not built)
reserved        14:8         zero
ACK             24:15        as in a data flit (zero in the null idle flit)
reserved        95:25        zero
==============  ===========  ==============================================================

Control-flit body:

* Slot 0 (flit bits 96 to 223): the cumulative credit count of every VC, VC *v* in bits
  ``96+16v`` to ``96+16v+10``; bits ``96+16v+11`` to ``96+16v+15`` and counts of VCs at or
  above NUM_VCS are zero. Present in every control flit except the null idle flit.
* Slot 1 (flit bits 224 to 351), ``init_fields_t``: bit 224 SEEN, bits 232:225 EPOCH,
  bits 240:233 CFG_ID, bit 241 ECHO_VALID, bits 249:242 ECHO, the rest zero (protocol page,
  link-init handshake). Meaningful in link-init flits; zero otherwise.
* Slots 2 to 14 are zero.

The null idle flit is all zeros except its CRC, the package constant ``NULL_FLIT_CRC``. A
receiver takes no ACK and no credit from it. Control flits carry no SEQ and are never replayed.

CRC-32
------

* Polynomial 0x04C11DB7, processed in reflected form (0xEDB88320): the register shifts right and
  flit bit 0 is taken first, then bit 1, and so on, so row bit *i* of a row is taken before row
  bit *i+1*.
* Register preset to 0xFFFFFFFF at the first bit of each flit; result complemented
  (XOR 0xFFFFFFFF).
* Covers bytes 0 to 251. CRC bit *i* is stored in flit bit ``2016+i`` (byte 252 bit 0 holds
  CRC bit 0).
* Parallel form: after *n* bits the register is ``S_n(state) XOR D_n(data)``; the package
  functions ``crc32_smask`` and ``crc32_dmask`` give the XOR masks, and the common cell
  ``gys_crc32_row`` applies them over one row per cycle in two pipeline stages. The last row of
  a flit covers only its low ``ROW_W-32`` bits.

Worked examples, computed by an independent bit-serial implementation of the definition above:

=================================================  ============
Input                                              CRC-32
=================================================  ============
the nine ASCII bytes ``123456789``                 0xCBF43926
252 zero bytes (the null idle flit)                0xA66359F1
bytes 0, 1, 2, ..., 251 (byte *n* holds *n*)       0x0E845022
=================================================  ============

Receiver checks
---------------

A flit is CRC-good when the CRC computed over bytes 0 to 251 equals bytes 252 to 255. Of a
CRC-good flit:

* TYPE 0 with KIND outside 0..5, a nonzero reserved field, or a link-init flit whose CFG_ID
  differs from this end's, is a bad control flit: counted, ignored.
* TYPE 1 to 15: a slot code with VC >= NUM_VCS, POISON without EOM in slot TYPE-1, a nonzero
  slot code at or beyond TYPE, or a VC change inside a message, is a bad slot code. The flit
  still counts for sequencing (it is accepted and acknowledged, so it is never replayed in a
  loop), its slots are dropped, the protocol-error count and the error interrupt are raised. A
  message left open by the dropped slots is ended by the receive buffer's length rule (a message
  is at most five slots; a fifth slot without EOM ends it, delivered with TUSER poison).
