Protocol
========

Messages and framing
--------------------

A fabric message is 16 to 80 bytes, carried in 1 to 5 slots of 16 bytes. On an ingress
AXI4-Stream slave, beat *b* of a message holds message bytes ``ROW_BYTES*b`` onward (64 bytes per
beat at SOCKET, 16 at TESTCHIP), byte *n* of a beat in TDATA bits ``8n+7:8n``. Message slot *s*
is message bytes ``16s`` to ``16s+15``.

* TKEEP is all ones on every beat but the last. On the last beat (TLAST) it is a nonzero,
  contiguous run of whole 16-byte groups starting at byte 0.
* The message length, ``16 x`` the number of kept groups, is 16 to 80 bytes.
* Any other TKEEP, or a length outside 16..80 (a sixth slot before TLAST), is a framing error:
  the whole message is dropped, counted for its VC, sets the VC's sticky framing-error flag and
  raises an event. Nothing of it is queued.
* TUSER is the poison bit; its value on the TLAST beat is the message's poison, other beats'
  TUSER is ignored.
* Order is kept per VC; VCs are independent.

On egress the same rules hold: every beat but the last is full, the last has TKEEP in whole
16-byte groups from byte 0, TUSER is the poison bit on the TLAST beat and zero on other beats.

Credits
-------

Credits count slots, per VC, as cumulative values modulo 2048 (``credit_t``).

* The receiver keeps ``G[v]``, the slots it has granted to VC *v* since the link reset. It sends
  ``G[v]`` in the CREDIT field of data flits whose ``SEQ mod NUM_VCS = v`` and all ``G`` in the
  slot area of every non-null control flit, always the value current when the flit goes on the
  wire (first sending and replay alike).
* The sender keeps ``R[v]``, the last accepted value, and ``C[v]``, the slots it has consumed
  since the link reset. A received value *x* is accepted when it equals ``R[v]`` or is a forward
  move, ``1 <= (x - R[v]) mod 2048 <= 1023`` (``credit_fwd``); any other value is ignored. Values
  are taken from every CRC-good flit once this end is initialized, including data flits
  discarded as duplicates or during an error episode, and never from the null idle flit; before
  that no flit gives credit (flits of the far end's old link may still arrive after a link reset
  here).
* Available credit is ``(R[v] - C[v]) mod 2048``. The arbiter grants a message of *n* slots only
  when the available credit is at least *n*, and consumes *n* at the grant. A VC without credit
  never blocks another VC.
* The receiver never grants more than its buffer can hold for that VC, counting page rounding,
  and keeps ``G[v]`` less the slots of VC *v* received at most the VC's cap (at most 1023 slots).
  Each VC has a reserved share of the buffer; a shared pool lends more to VCs that are
  consuming, up to the cap.
* A standalone credit flit is requested when a VC's unreturned credit (``G[v]`` minus the value
  carried by the last control flit sent) reaches its threshold, or any credit is unreturned when
  the credit timer expires; it is sent only at a flit boundary where no data flit is ready ("when
  data stops"), since data flits carry the counts anyway.
* Because the values are cumulative and written at send time, a replayed flit cannot return
  credit twice, and a credit field in a replayed flit after sequence-number wrap is current.

Sequence numbers, ACK and replay
--------------------------------

* SEQ is 10 bits. After a link reset the first data flit has SEQ 0 and the receiver's last
  accepted SEQ, ``L``, is ``ACK_NONE`` (1023). At most ``REPLAY_DEPTH`` data flits are
  unacknowledged at any time.
* Every flit but the null idle flit carries ``ACK = L`` at send time.
* The sender keeps ``A``, the last acknowledged SEQ. A received ACK *a* is taken when it is a
  forward move within the flits outstanding, ``1 <= (a - A) mod 1024 <= outstanding``
  (``seq_fwd``); the flits up to *a* are released. Other values are ignored.
* ACK coalescing: a standalone ACK flit is sent when the number of data flits accepted since the
  last ACK sent reaches ``ack_coal_count``, or an ACK is pending when ``ack_coal_timer`` (lane
  cycles since the first unsent acceptance) expires, and no data flit is ready to carry it at
  that flit boundary.
* Replay timer: runs while flits are outstanding; restarts on ACK progress and when a replay
  starts. Expiry starts a go-back-N replay.
* Go-back-N: on a NACK (after taking its ACK) or a timer expiry, at the next flit boundary the
  framer resends every outstanding flit from the oldest, then goes on with new flits. A NACK
  that arrives during a replay restarts the replay at the next flit boundary from the oldest
  flit still outstanding. New flits waiting in the core-to-lane FIFO have no SEQ yet, so a
  replay discards none of them.
* Replay count: consecutive replays without ACK progress are counted; ACK progress clears the
  count. When it reaches ``replay_limit`` a retrain is requested, the count clears, the replay
  buffer is kept, and the replay resumes after the retrain; the flits of the replay that
  reaches the limit may leave before the retrain or only after it.

Framer order at each flit boundary: NACK, then replay or new data, then a standalone ACK or
credit flit (or the link-init flit during the handshake), then the null idle flit.

Receiver
--------

The receiver expects ``E = L + 1``.

* A CRC-good data flit with ``SEQ = E`` is accepted: its slots go to the receive buffer,
  ``L = E``, and an open error episode closes.
* A CRC failure, or a CRC-good data flit with a SEQ ahead of E (a gap: ``(SEQ - E) mod 1024`` in
  ``1..511``), is an error. Outside an episode it opens one and sends exactly one NACK; inside
  one it sends nothing. The flit is discarded.
* A CRC-good data flit with an older SEQ (``(E - SEQ) mod 1024`` in ``1..512``) is a duplicate:
  discarded and counted, no NACK, no episode.
* During an episode every data flit but ``SEQ = E`` CRC-good is discarded. A lost NACK is
  covered by the far end's replay timer.
* Nothing of a discarded flit reaches the receive buffer: a flit is forwarded only after its CRC
  is checked.
* ACK and CREDIT are taken from every CRC-good flit (null idle excepted) under the forward rules
  above; before this end is initialized only CK_INIT gives its fields, and no credit.

Link initialization, link reset, retrain
-----------------------------------------

Link reset clears the link layer: the packer, both row FIFOs, the replay unit (buffer, SEQ, ACK
state), the receive check, and the cumulative counts of the credit unit. It does not clear the
ingress queues, the receive buffer, the registers or the debug unit. Flits held in the packer,
the FIFOs and the replay buffer are lost and counted. The receive buffer keeps its whole
messages, and after every link reset it ends each VC's open message (the VC's slots after its
last message end, whose rest the link reset lost): those slots are dropped and their space is
released, silently in store-and-forward (no beat of a message leaves before its end is stored),
and in cut-through with the abort beat when a beat of the message has already been presented
(that beat transfers first; cut-through page, "Link reset"). The open message is never
delivered, and the VC's next slot starts a new message. A link reset follows the block reset, the
PHY's transmit ready low on an enabled lane (and a later drop sets a sticky flag), repeated
retrain failure, and a far-end link reset seen in the handshake.

Link-init handshake, after every link reset once the lanes are up. Each end sends CK_INIT flits
with these fields (flit format page, slot 1):

* ``EPOCH``: the end's count of its link resets, modulo 256: 0 after the block reset, one more at
  every later link reset. It is kept through link resets (only the block reset clears it).
* ``ECHO`` and ``ECHO_VALID``: the EPOCH of the last CK_INIT this end received (CRC-good, CFG_ID
  good) since its last link reset or since its lanes last left data mode (retrain or link
  reset); ``ECHO_VALID = 1`` when one was received in that time. Both are cleared when the lanes
  leave data mode. A CK_INIT received after this end is initialized that tells of a far-end link
  reset (below) is not echoed.
* ``SEEN``: this end has received a current CK_INIT since its link reset. A received CK_INIT is
  *current* (belongs to this end's present link) when its ``SEEN = 0``, or when its
  ``ECHO_VALID = 1`` and its ``ECHO`` equals this end's EPOCH.
* ``CFG_ID``: the configuration identity. A CFG_ID that differs from this end's makes the flit a
  bad control flit; the handshake then cannot complete and the error is reported.

An end is initialized when, since its link reset, it has received a current CK_INIT with
``SEEN = 1`` and has sent a CK_INIT with ``SEEN = 1``; only then does it send data flits. It
records the far end's EPOCH from the current CK_INIT with ``SEEN = 1`` that it received. Until it
receives any CRC-good non-null flit other than CK_INIT and CK_RESYNC it sends CK_INIT wherever
it would send a null idle flit: an end not yet initialized sends CK_RESYNC after a retrain too,
so only the other kinds tell that the far end is initialized. After initialization, a CK_INIT
with ``SEEN = 0``, or with an EPOCH other than the recorded one, means the far end took a link
reset: this end takes a link reset too.

Why a CK_INIT of an older link never completes the handshake: the far end sends SEEN = 1 with
the EPOCH of this end's old link as its ECHO until it learns of this end's link reset, and after
a block reset of this end (EPOCH restarts at 0 and may equal that old ECHO) the far end's lanes
leave data mode, which clears its ECHO, so it sends ``ECHO_VALID = 0`` until it receives a
CK_INIT of the new link. Neither is current. The far end's own link reset, which follows the
first CK_INIT of the new link when the far end was initialized, is not preceded by a CK_INIT
that echoes the new EPOCH, since a CK_INIT that tells of a far-end reset is not echoed. The
channel keeps order, so no CK_INIT of an older link arrives after one that initialized an end:
once both ends are initialized, with no new cause, neither takes another link reset.

Retrain keeps the link layer: the framer stops at a flit boundary (the lanes may stop inside a
null idle flit, which the receiver discards as a partial flit), training runs again on the
enabled lanes that have not failed, and when the lanes are up the first control flit sent is
CK_RESYNC (all credit counts and ACK), then the framer replays every outstanding flit
(go-back-N) and continues. The receiver discards a partial flit at the retrain and keeps ``L``.

Training
--------

``gys_train`` runs per direction pair; the transmit width of one end is set by the far end's
receive lanes.

1. Reset: while the PHY's transmit ready is low on an enabled lane, the link is held in link
   reset and the lanes send LIDLE.
2. Lock: lanes send TS1 with their physical lane number and the set of far-end lanes received
   well (locked and decoding TS). Each enabled lane must gain block lock within
   ``init_timeout``; a lane that does not is failed with reason "no lock". An inverted TS sets the
   lane's receive inversion. Join hold: after the first lane is ready, the link waits up to
   ``join_hold`` for the other enabled lanes before it settles the width, so a late lane joins.
3. Width: the transmit lanes usable are those the far end reports good; the width is the widest
   of x8, x4, x2, x1 (x2, x1 at TESTCHIP) that they allow. Logical lane *i* is the *i*-th usable
   physical lane in physical order, the spare being the last physical lane, so the spare
   replaces a failed lane.
4. Numbering: lanes send TS2 with their logical lane number (``LANE_UNUSED`` if unused) and the
   width. The receiver maps each logical lane to the physical lane where it sees that number.
   After 16 consistent TS2 received and 16 sent, the lanes go to data mode (AM at once, then
   null flits), and deskew starts.
5. Up: when the receiver is aligned on AMs, the lanes are up and the link layer runs.

Retrain causes: replay count reached, lane failure (lock lost, deskew lost, BIP errors over
``bip_thresh`` in one AM interval), the alignment watchdog (not aligned for ``watchdog`` lane
cycles, or alignment lost again within twice that), a far-end request (TS1 received while up),
and software. Three retrains in a row that do not bring the lanes up take the link down: link
reset, sticky flag and error interrupt. A lane dying under load must have traffic on the spare
within 8192 lane cycles, with nothing lost or duplicated.
