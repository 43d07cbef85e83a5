Lane-path test (tb_lane)
========================

Test plan of ``dv/unit/lane``: two lane-path ends, A and B, each a ``gys_train``, a
``gys_mlane`` and one ``gys_pcs`` per physical lane (spare included) wired as at the top level
(interfaces page), joined by a block-level lane model per physical lane and direction. The
bench is written from the specification (lane format, protocol: training, interfaces pages,
flit format: null idle flit); it uses only the port lists of the three units. The bench stands
in for ``gys_replay`` on the transmit row input (a flit's rows back to back once its first row
is taken; no new flit while ``o_retrain`` is high; the offered flit dropped at link reset) and
for ``gys_rx_check`` on the receive row output.

Structure
---------

=======================  ==================================================================
File                     Content
=======================  ==================================================================
tb_lane.sv               top: the two ends for ``CONFIG``, lane clocks of A and B (B's period
                         set by the test for a ppm offset), one receive clock per lane and
                         end following the sender's clock with a random phase, sampling of
                         every output at each rising edge, test selection, cycle watchdog,
                         lane-map and row-handshake assertions
lane_tb_pkg.sv           types, block types and patterns typed in from the lane format page
                         (TS1F and TS2F included), lane failure reason codes typed in from
                         the interfaces page, ``NULL_FLIT_CRC``, the line form of the null
                         idle flit typed in from the FEC page's example, BIP fold, the BIP-8
                         mask of one line bit error, the class files below
lane_log.svh             cycle count, failure report, one xorshift generator seeded from +seed
lane_scr_ref.svh         bit-serial x^58 + x^39 + 1 descrambler
lane_prbs_ref.svh        bit-serial self-seeding PRBS-7 / PRBS-31 checker over 66-bit words
lane_chan.svh            lane model: whole-block plus bit skew (unaligned 66-bit words),
                         inverted pair, one-shot or random bit errors, dead lane, a delay
                         grown while running with the block lock kept
lane_ts2_edit.svh        re-encoder of one lane model: descramble, alter TS2 or spoil the
                         pattern of every TS, scramble again
lane_flit_src.svh        row source in place of ``gys_replay``: off, full, random, single
lane_tx_tap.svh          transmit checks of one end (scrambler, PRBS generator, AM, SKIP,
                         striping), flit log for the far end
lane_rx_sb.svh           receive scoreboard: rows into flits against the far end's log
lane_env.svh             the two ends, event totals, TS field checks, SKIP/AM race watch,
                         failure reason and BIP errored-bit checks, BIP event log
lane_test*.svh           base test and one file per test
runs                     the fixed-seed runs of the suite
=======================  ==================================================================

Checks common to every test
---------------------------

* Scrambler: every PHY word of every lane, transmit inversion undone, descrambled by the
  bit-serial reference, equals the block given to ``gys_pcs`` one lane cycle earlier. The
  reference restarts at each block reset and is exact again one word after the reset's first
  sampled cycle, whatever the stream before the reset. In the block reset, from its fourth
  cycle, the scrambler state is the reset state of the ``gys_pcs`` unit page (all ones): every
  PHY word of a lane neither in PRBS mode nor looped, descrambled from a history of all ones,
  equals the block given one lane cycle earlier.
* Data mode on the expected lane map (logical lane *i* on the *i*-th enabled physical lane):
  AM, SKIP and data in the same block time on every active lane; AM fields (logical lane,
  width code, BIP-8 of the data blocks since the previous AM before scrambling, its
  complement, pattern) at every AM; exactly ``am_interval`` data blocks between AMs; AM only at
  flit boundaries; SKIP spacing of ``skip_interval`` block times (up to two more when an AM
  comes first).
* Striping: each flit is rebuilt from the lanes (block *j* from logical lane ``j mod W`` at
  block time ``j / W`` after the AM grid) and must be the next flit the source handed over, or
  the null idle flit: its framer form (flit format page), or in FEC mode its line form (FEC
  page: bytes 0 to 235 zero, bytes 236 to 255 as in its example), the form a test expects
  from the two ends' FEC requests (off in every test but the ``fec_*`` ones). A null flit of
  the other form fails.
* TS on the wire: on every lane in TS1 or TS2 mode each block but SKIP is a TS of that number
  with the TS pattern, plain or of the FEC kind; each kind is counted.
* Receive: rows from ``gys_mlane`` are gathered into flits starting at ``o_row_first``; each must
  equal the next entry of the far end's transmit log bit for bit, data and null flits alike, so
  a flit lost, repeated, reordered or altered fails (lossy mode, in the error tests only, counts
  lost and corrupted flits instead). After the drain every flit sent must have arrived.
* Training sequences at each receiver: pattern, type (TS1, TS2, TS1F or TS2F), configuration
  identity, physical lane number, zero reserved fields; TS2 logical lane number and width on
  the expected map; TS of each kind counted. A TS reported inverted on a pair that is not
  inverted and carries data while the receiver is not aligned is a data block whose
  complement matches a TS (the mlane unit page: inverted decode stays on there; about one in
  65,000 blocks per lane): counted apart, not checked.
* Lane failure reasons (``o_lane_fail_reason``) at every cycle of both ends: nonzero exactly on
  the lanes of ``o_lane_failed``, a defined code (1 to 5), unchanged while the lane stays failed.
  Tests without a lane failure require every reason to be zero (``check_clean`` and
  ``tx_ready``).
* Errored BIP bits (``o_bip_err_bits``) at every cycle: at most 8 and nonzero exactly with the
  lane's BIP event; the count of every BIP event is logged per lane.
* A cycle watchdog (2,000,000 cycles of A) ends a hung run as a failure; the last verdict line
  is ``TEST PASSED`` only when every check passed.

Tests
-----

The ``fec_*`` tests also run a monitor at every cycle of A, for both ends: the FEC offer is the
request seen in the end's last link reset; the mode never changes while the lanes are up, nor
after a lanes up until the next link reset; at every lanes up the mode is the AND of both
ends' offers and, from the next cycle, the far-end offer is the other end's offer (zero before
the first lanes up after the block reset); two ends that are both up are in the same mode. It
counts each end's link resets of its own (state 0 entered while the bench does not hold that
end's link disabled), each of which must show retrain cause FAR_FEC from its first cycle, and
FAR_FEC at no other time: ``fec_both``, ``fec_one`` and ``fec_hold`` must end with none at
either end (a retrain, with the far end's offer unchanged, keeps the link layer's state). In
``fec_hold`` the far end of A's forced retrain, its offer kept, must show FAR_TS1; in
``fec_one_reset`` an end whose far end kept its offer must not show FAR_FEC.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks
   * - ``width_full``, ``width_x8``, ``width_x4``, ``width_x2``, ``width_x1``
     - W lanes enabled at both ends (all lanes with the spare at the full width, else a random
       set of W physical lanes, so the map has holes and may use the spare); random inverted
       pairs (at least one per direction); random skew up to 12 blocks plus 0..65 bits (SOCKET),
       1 block plus bits (TESTCHIP); AM every 256, SKIP every 300 blocks; random then full-rate
       traffic both ways, 4,000 cycles each.
     - Link up at x W; widths and both maps as the training rules give them; receive inversion
       set on exactly the inverted pairs, TS reported inverted only there; block lock event on
       every enabled lane; no deskew overflow in training; then all common checks, null flits
       received between offered flits, at least three AMs, and no receive error of any kind
       (buffer, lock, header, bad control, BIP, deskew, alignment, retrain).
   * - ``deskew_max``
     - As ``width_full``, but in each direction one random lane delayed by DESKEW_DEPTH - 2
       blocks (14 at SOCKET, 2 at TESTCHIP) with no bit offset and every other lane by fewer
       blocks plus random bits (``+skew_blocks=N`` overrides the delay).
     - As ``width_full``: the skew is within the deskew FIFOs, so no deskew overflow and no
       alignment loss.
   * - ``latency``
     - Full width, no skew, equal clocks, 24 single flits on an idle link.
     - Every flit once and bit-exact; largest latency from the first row taken at A to that row
       out of B at most 15 lane cycles (the architecture's budget: lane transmit 8 and receive
       front end through deskew 12 core cycles, 15.6 lane cycles).
   * - ``bip``
     - Full width, full-rate traffic A to B, AM every 256 blocks, no SKIP, ``bip_thresh`` random
       1 to 6 at both ends. A line bit flipped at payload bit k adds the BIP-8 mask of bits k,
       k+7 and k+2 (mod 8) (the descrambler's k, k+39, k+58), so the errored bits of an interval
       are the weight of the XOR of its masks; flips on one lane are at least two blocks apart.
       Phase 1: in 12 AM intervals one to five flips on random lanes with a predicted count of 1
       to ``bip_thresh`` (the first exactly ``bip_thresh``). Phase 2: one line bit of an AM's
       type field flipped on one lane (payload bit 2: after the descrambler type bit 2 and
       pattern bits 41 and 60, all inside the AM); then three line bits among scrambled payload
       bits 0 to 5 of another AM on that lane (nine wrong type and pattern bits, none past the
       block: beyond the damaged-AM tolerance of six). Phase 3: in one interval a count of
       ``bip_thresh`` + 1 on one lane and at most ``bip_thresh`` on another.
     - Phase 1: one BIP event per errored lane and interval, each with exactly the predicted
       errored-bit count; three wrong flit bits per flip, none lost; no alignment loss, retrain
       or lane failure, every reason zero. Phase 2: a damaged AM within the tolerance (lane
       format page, control blocks and deskew): no bad control block, no alignment loss, no
       retrain, no BIP event on that lane; no lane failed and data carried. Beyond the
       tolerance: exactly one bad control block on that lane and one alignment loss; the link
       comes back up with no lane failed and carries data.
       Phase 3: the interval's BIP event carries the predicted count; B fails exactly that
       lane's physical lane with reason BIP (3) within 400 cycles; A fails the same lane with
       reason NO_TRAIN (2), since B sends only LIDLE on it; the link comes back up at the full
       width without the lane (TS2 and both maps checked against the new map), carries data,
       and the reasons stay after the drain.
   * - ``lane_dead``, ``sig_lost``
     - All lanes, skew as ``bip``, random traffic both ways; one used lane from A to B starts
       carrying random bits, with B's signal detect of the lane kept high (``lane_dead``) or
       taken low at the same time (``sig_lost``).
     - B fails exactly that lane within 2,000 cycles with reason LOCK_LOST (4), or SIG_LOST (5)
       with signal detect low; A fails it with NO_TRAIN (2); the link comes back up at the
       full width on the new map (spare in use) and carries data both ways; no other lane
       failed, all other reasons zero.
   * - ``no_lock``
     - All lanes, one random lane from A to B (spare included) carrying random bits from reset;
       ``init_timeout`` 2,000 and ``join_hold`` 8,000, so the attempt timer ends the first
       attempt. Then the lane is repaired and B alone takes a link reset (transmit ready low on
       another lane for 100 cycles).
     - B fails the lane with reason NO_LOCK (1), A with NO_TRAIN (2); the link comes up
       without it and carries random traffic without loss, no retrain afterwards. In B's link
       reset every failed bit and reason of B is clear; B's TS1 on the lane reach A while A is
       up, so A takes the lane back (far-end return): the link comes up at full width on every
       lane (TS2 and maps checked against that map) with no failed lane at either end, and
       carries data.
   * - ``num_timeout``
     - All lanes, ``join_hold`` 1,024; from reset the lane model of one lane from A to B that
       A's first map uses re-encodes the lane (descramble, alter, scramble again:
       ``lane_ts2_edit.svh``) and inverts the logical-lane bit 0 of every second TS2, so no
       two TS2 in a row on it are identical.
     - B fails exactly that lane with reason NUM_TIMEOUT (7), no earlier than the 1,024-cycle
       numbering wait after reset; A fails it with NO_TRAIN (2); the link comes up at full
       width without it (spare in use, TS2 and maps checked) and carries random traffic
       without loss; the reasons stay after the drain.
   * - ``clear_one_end``
     - As ``force_fail`` (A's software fails the spare and a used lane, B fails both as not
       trained), then only A's software clears (``i_clear_failed`` at A).
     - A's set clears at once; A retrains with cause CLEAR_FAILED, B with FAR_TS1; B takes
       both lanes back: full width on every lane, no failed lane at either end, no fail report,
       data both ways.
   * - ``clear_sw_held``
     - B's software fails a used lane; then only A's software clears.
     - B retrains with FORCE_FAIL, A fails the lane with NO_TRAIN; after A's clear B keeps it
       with SW_FORCE (never returned), A fails and reports it again with NO_TRAIN; the link
       comes up without it both times and carries data.
   * - ``clear_one_way``
     - As ``clear_one_end``, with the wire of the used lane from B to A dead (random bits)
       before the clear; then A's software clears a second time.
     - After the first clear B takes both lanes back; A fails the used lane with NO_LOCK (1) at
       its hold end, B with NO_TRAIN (2), both report it; the spare is in use. After the
       second clear the same again: B takes the lane back (no hold-off on a far-end return),
       A fails it with NO_LOCK, B with NO_TRAIN, both report it again; data both ways each
       time.
   * - ``gen_clears``
     - All lanes. Five rounds; in round *k* (1 to 5) B's software clears (no lane failed at
       either end), A's software fails the unused spare and a used lane together (B fails both
       as not trained, recording A's generation), then A's software clears *k* times, 8 cycles
       apart: the first while A is up, the others in A's drain, A in data mode throughout
       (checked at each clear), so all *k* changes fall between two of A's TS.
     - Each round: A retrains with cause CLEAR_FAILED, B with FAR_TS1; B takes both lanes back
       on A's TS1: full width on every lane, no failed lane at either end, no fail report,
       data both ways. A generation that steps at every change and wraps at four (two bits)
       brings back B's recorded value in round 4, and B keeps the lanes failed.
   * - ``return_width``
     - All lanes; two lanes from A to B die under traffic (at TESTCHIP a used lane and the
       spare) and are repaired right after the link is up again at the reduced width; then the
       same two lanes die and are repaired a second time.
     - B fails both with LOCK_LOST (4), A with NO_TRAIN (2). B, whose wires they are, retrains
       with cause RETURN 4,096 to 4,396 cycles after the repair (its count from its lock on
       A's lane-off blocks, plus the lock time) and A not before it; A retrains with FAR_TS1
       and takes them back on B's TS1: full width on every lane, no failed lane at either end,
       data both ways. The second time the same 8,192 to 8,492 cycles after the repair (the
       hold-off halves the count's rate after a return).
   * - ``req_after_clear``
     - All lanes; A's software fails a used lane, B fails it as not trained and reports it; the
       bench keeps B's report (with its generation) instead of delivering it. 200 cycles after
       the link is up without the lane, A's software clears; once both ends are up at full
       width again, the kept report reaches A as a repair request with its generation.
     - After the clear B takes the lane back on A's TS1 (full width, no failed lane at either
       end); the late request, made before A's clear by a B that has changed its failed set
       since, is ignored: no failed lane and no retrain at either end for 2,000 cycles, data
       both ways.
   * - ``come_back``
     - All lanes; one used lane from A to B dies, the link comes up on the spare, then a
       second used lane dies (reduced width); both stay dead for 8,192 cycles (twice the return
       time); then the first comes back, the second stays dead.
     - B fails both with LOCK_LOST, A with NO_TRAIN. While they are dead no retrain at either
       end and the failed sets unchanged (A's lock on B's lane-off blocks is no return). After
       the first comes back, B retrains with RETURN 4,096 to 4,396 cycles later and A with
       FAR_TS1 (one retrain each), and the link is at full width without the dead lane (A
       NO_TRAIN, B LOCK_LOST on it), data both ways.
   * - ``clear_twice``
     - All lanes; twice: A's software fails the same used lane (the spare replaces it), 600 to
       1,200 cycles after the link is up again A's software clears.
     - After each clear A retrains with CLEAR_FAILED, B with FAR_TS1 and takes the lane back:
       full width on every lane, no failed lane at either end, data both ways (the second
       return at B is not held off by the first).
   * - ``far_sw_held``
     - All lanes; B's software fails the unused spare and then a used lane: reduced width.
     - A fails both with NO_TRAIN, B keeps SW_FORCE; for 8,192 cycles (twice the return time)
       no retrain at either end and the failed sets unchanged (a lane the far end's software
       keeps failed never returns here), data both ways.
   * - ``enable_far_reset``
     - From the block reset B enables fewer lanes than A (SOCKET 0x1CF against 0x1FF, TESTCHIP
       0x001 against 0x007), transmit ready low at both ends for 2,000 cycles (every lane
       locked before training); random traffic both ways. After 8,192 cycles the sources idle
       and B takes a far-end reset (a one-cycle ``i_far_reset``); in its ``o_link_rst_n`` low
       window, lanes up, B's ``lane_enable`` becomes A's.
     - Up at the width of B's lanes (x4, x1), A fails B's missing lanes with NO_TRAIN, B none;
       no retrain at either end for 8,192 cycles (twice the return time). After the change B
       retrains from S_UP within 40 cycles with cause LANE_ENABLE (15), its generation one step
       on; A retrains after it with FAR_TS1 and takes the lanes back: both ends up at full width
       both ways (x8, x2) with no lane failed within 6,000 cycles, without a clear (printed as
       ``MEASURED ... enable_to_full_width``); then no retrain for 3,000 cycles, data both ways.
   * - ``both_wait``
     - The spare disabled at both ends, full width. The lane model of one used lane re-encodes
       both directions (``lane_ts2_edit.svh``) and inverts TS pattern bit 0 in every TS, block
       lock kept; A's software retrains; then the wires heal. Then both ends clear, the TS are
       spoiled again and A retrains; 40,000 cycles later the wires heal again.
     - Both ends fail the lane with NO_TRAIN or FAR_REQ and come up without it (x4, x1). After
       the heal, without a clear: one retrain at each end, the first with cause RETURN (12)
       after at least 4,096 cycles up, the other RETURN or FAR_TS1 (6); both ends up at full
       width with no lane failed within 12,000 cycles of the heal (one return count and a
       retrain); then no retrain for 3,000 cycles. With the TS spoiled again, in 40,000 cycles
       each end retrains from S_UP two to four times, each with cause RETURN or FAR_TS1 (the
       hold-off: the fastest rounds take 4,096, 4,096, 8,192 and 8,192 cycles of count, five
       40,960), and holds the lane failed again at the end; healed, full width with no lane
       failed within 35,768 cycles (the count at its slowest rate and a retrain). Printed as
       ``MEASURED ... heal_to_full_width``, ``up_to_return``, ``retrains_in_hold_window_A``
       and ``_B``, ``second_heal_to_full_width``, ``up_to_second_return``.
   * - ``disable_failed``
     - The spare disabled at both ends, full width, traffic. B's software fails a used lane;
       then A takes a far-end reset (a one-cycle ``i_far_reset``) and its ``lane_enable`` loses
       that lane in the ``o_link_rst_n`` low window, lanes up; then B clears.
     - A fails the lane with NO_TRAIN, B holds SW_FORCE; at the change A retrains with cause
       LANE_ENABLE (15) and both come up without the lane; after B's clear B fails it with
       NO_TRAIN, and for 11,192 cycles (3,000 plus twice the return time) no retrain at either
       end and B keeps it NO_TRAIN: A, with the lane disabled, sends the plain LIDLE on it, so
       B's return count does not run (every assertion on, among them disabled lanes off).
   * - ``enable_far_inv``
     - As ``enable_far_reset``, with the wire into A of the highest lane B leaves out (SOCKET
       lane 5, TESTCHIP lane 2, the spare), B's transmit to A's receive, inverted in the lane
       model from the start; every other wire plain. A receives no TS on that lane before B's
       change, so it has not learnt the lane's polarity.
     - As ``enable_far_reset``: A fails B's missing lanes with NO_TRAIN, no retrain for 8,192
       cycles; after the change B retrains with LANE_ENABLE, A with FAR_TS1, and both ends are
       up at full width both ways with no lane failed within 6,000 cycles (the lanes added are
       taken back whatever the polarity of their wires); A's receive inversion set on the
       inverted lane and TS reported inverted there; then no retrain for 3,000 cycles, data both
       ways.
   * - ``both_wait_spare``
     - As the first part of ``both_wait``, with the spare enabled at both ends: the TS of a used
       lane spoiled both ways (block lock kept), A's software retrains; then the wires heal.
     - Both ends fail the lane with NO_TRAIN or FAR_REQ and come up at full width on the spare
       (x8, x2). After the heal, without a clear: one retrain at each end, the first with cause
       RETURN (12) after at least 4,096 cycles up, the other RETURN or FAR_TS1 (6); both ends up
       at full width on the lanes of the training rules (the spare unused) with no lane failed
       within 10,396 cycles of the heal (4,096 cycles of return count, the 300-cycle lock
       allowance and one retrain with its training, 6,000; a second round would need 8,192
       more cycles of count); then no retrain for 3,000 cycles, data both ways. Printed as
       ``MEASURED ... heal_to_full_width`` and ``up_to_return``.
   * - ``both_wait_inv``
     - As ``both_wait_spare``, but the wire into A of the used lane, B's transmit to A's
       receive, inverted and the lane's TS spoiled both ways from the block reset, transmit
       ready low at both ends for 2,000 cycles first (every lane locked before training); the
       wires heal once the link is up.
     - The first training fails the lane at both ends with NO_TRAIN or FAR_REQ, full width on
       the spare; A has decoded no TS on the lane (the bench's count), so it receives B's wait
       LIDLE on it only inverted. After the heal, as ``both_wait_spare``: one retrain at each
       end (RETURN first, at least 4,096 cycles up), full width with no lane failed within
       10,396 cycles, A's receive inversion set on the lane and TS reported inverted there;
       no retrain for 3,000 cycles, data both ways.
   * - ``fec_both``
     - All lanes; both ends request FEC (``lane_cfg_t.fec_req``) before the block reset; random
       traffic with gaps both ways for 3,000 cycles, then a drain.
     - At link up both ends offer, see the far end's offer and are in FEC mode; every TS each
       end sent is TS1F or TS2F (both seen), and each end received TS of the FEC kind only;
       every null idle flit on the wire is the line form, and the far end receives them
       bit-exact (null flits sent and received at both ends); every flit once.
   * - ``fec_one``
     - All lanes; A requests FEC, B does not; traffic with gaps; then a link reset of both ends
       (link disabled for 300 cycles) with the requests swapped; traffic again, drain.
     - Both phases: both modes off; each end's offer is its own request and its far-end offer
       the other end's; the requesting end sends only TS1F/TS2F, the other only TS1/TS2, and
       each receiver sees only that kind; null idle flits in the framer form, received
       bit-exact.
   * - ``fec_hold``
     - All lanes; both request; traffic; A's request cleared without a link reset and a lane A
       uses failed by software (a retrain of both ends without link reset); traffic; a link
       reset of both ends; traffic; A's request set again and another link reset of both ends;
       traffic, drain.
     - After the retrain both ends are still in FEC mode, A still offers and sends only TS1F
       and TS2F (the request is taken at the link reset only); after the first link reset both
       modes off, A's offer off, B's far-end offer off, A's TS plain; after the second both on
       again; null flits of the expected form in every phase.
   * - ``fec_one_reset``
     - All lanes; both request; traffic; then four times one end alone takes a link reset (its
       link disabled for 300 cycles), which the other end sees as a retrain: B with its request
       kept, B with it cleared, B with it set again, A with it cleared; traffic after each,
       drain.
     - After each: both ends up on every lane in the same mode, the AND of the offers (on,
       off, on, off), each end's offer its own request and its far-end offer the other end's,
       each end's TS of its own kind, null flits of the mode's form on the wire and received
       bit-exact, data both ways. The FEC page: a far end that changed its offer went through a
       link reset, which resets this end's link as well; so the other end takes at least one
       link reset of its own after each change (retrain cause FAR_FEC) and none when the
       request was kept, and the end that was reset by the bench takes none of its own.
   * - ``reset``
     - All lanes; the block reset of both ends from power-up (random initial state), then
       random traffic both ways; a second block reset of both ends with the lanes up and the
       sources still offering, then random traffic both ways and a drain.
     - At each reset: while it is applied (from its third cycle) neither end has lanes up or a
       retrain; after it neither end shows a retrain before its lanes are up (the first
       training after a reset is not a retrain); the link comes up on the trained map; no
       receive error; every lane of both ends had at least 13 PHY words of the reset checked
       against the scrambler's reset state and at least 2,000 after it against the reference.
       After the second reset every flit once.
   * - ``skip_ppm``
     - All lanes, B's lane clock 200 ppm faster (``+ppm=N``), every receive clock at its
       sender's frequency; default intervals (1,024; ``+am_interval=N``); random traffic both
       ways for 40,000 cycles (``+cycles=N``). One run (CONFIG 1, seed 3) with the largest AM
       interval, 65,504, for 140,000 cycles.
     - Per lane, SKIPs deleted minus repeated equal the predicted slips (cycles x ppm / 10^6)
       within 3: A deletes, B repeats; every flit once and bit-exact; no buffer error, no
       receive error. With the largest AM interval this shows the deskew's alignment timeouts
       quiet on a healthy link at the largest offset (also run once at CONFIG 0, 38 s, not in
       the suite).
   * - ``skip_am_race``
     - AM and SKIP intervals 256 (every SKIP right after an AM); lane p skewed by p blocks
       (p mod 2 at TESTCHIP) plus random bits, so one lane's SKIP arrives in the block time of
       the next lane's AM; 200 ppm apart; full traffic both ways for 150,000 cycles (or until
       four races of each kind are seen).
     - At least one SKIP deleted by A's elastic buffer in the block time where another lane
       shows an AM; nothing lost, repeated or altered; no alignment loss, no BIP error, no
       receive error.
   * - ``prbs``
     - PRBS-7, then PRBS-31, on every lane of A towards B; one lane inverted at A's
       transmitter and again on the pair; then over 300 cycles random error pulses
       (``i_prbs_err_inject``) and random line bit errors.
     - A's words follow the bit-serial PRBS reference from the mode change on; B's checkers
       lock and count nothing on the clean line (from PRBS off: nothing before lock either);
       A's words show exactly the injected bits; B counts exactly one error per pulse and per
       line bit error; PRBS lock kept.
   * - ``prbs_cnt``
     - PRBS-7 on every lane both ways; on one random lane of A towards B bursts of whole
       66-bit words inverted on the wire, one word in twelve (so that the PRBS lock holds):
       20 words, then B's count cleared (``i_prbs_cnt_clr``) 40 lane cycles after the last,
       2,000 quiet lane cycles, 10 words, then 20 words with a clear in their middle.
     - B's count (``o_prbs_cnt``, what PRBS_ERR_CNT reads) equals the wrong bits sent 24 lane
       cycles after a burst (1,320; a count rising by one per lane cycle, as the register's did
       before, would be at most about 265); a clear is busy from the cycle after its pulse and at
       most 64 lane cycles; zero when the clear is done and 2,000 lane cycles later on the clean
       line; the burst after it counted exactly; after the clear inside a burst no more than the
       bits sent since the pulse and no fewer than those sent after busy fell; PRBS lock kept.
   * - ``loopback``
     - Near-end loopback on one random lane of A whose incoming pair is dead (random bits);
       PRBS-31 on that lane, then PRBS off, then loopback off.
     - PRBS lock in loopback and exact counts of the injected pulses; block lock on its own
       blocks, which decode as A's own TS (A's physical lane number, configuration); with
       loopback off the lane loses lock, is failed, and the retrain maps the logical lanes over
       the other lanes (TS2 checked against that map).
   * - ``tx_ready``
     - Transmit ready low on one enabled lane of A for 6,000 cycles, then high; traffic; then
       ready dropped on another lane under traffic and raised again.
     - While low: A in link reset, LIDLE or SKIP on every lane, neither end up, sticky flag
       clear. Up after the rise, sticky still clear, traffic clean. After the drop: link reset
       within 4 cycles, lanes down, sticky set; it stays set after the link comes back up and
       data flows again. At both link-ups no lane failed and every reason zero.

   * - ``far_mute``, ``far_stuck``
     - All lanes, AM every 256 data blocks, SKIP every 1,024, skew as ``bip``, random traffic
       both ways. Then every lane from A to B stops carrying A's blocks for 2,000 cycles: the
       lane model delivers nothing, receive valid low and the words lost (``far_mute``), or
       every word one constant data block with a valid header (``far_stuck``).
     - B loses alignment 128 to 168 cycles after the stop (``far_mute``: the deskew's stall
       bound of 128 plus the blocks in flight) or 312 to 624 (``far_stuck``: the AM timeout of
       2 x 256 + 64 data blocks after the last AM); printed as ``MEASURED ... mute_to_align_lost``
       and ``stuck_to_align_lost``. B retrains with cause ALIGN_LOST; once the lane model
       carries A's blocks again both ends come up at the full width with no lane failed. Flits
       lost or corrupted at B at most those A sent from the stop until A left data mode plus
       16; at A at most 16. Once each end has a new data flit the scoreboards are strict: every
       flit sent afterwards arrives once and bit-exact.
   * - ``eb_overflow``, ``eb_underflow``
     - All lanes, B's lane clock 2,000 ppm faster than A's, AM and SKIP every 256 blocks, skew
       up to 4 blocks (SOCKET) or none (TESTCHIP), random traffic both ways. Then B
       (``eb_overflow``) or A (``eb_underflow``) stops sending SKIPs until the first
       elastic-buffer error at the other end; then SKIPs again.
     - The buffer error (``o_evt_eb_err``) comes at the receiving end (A fills: overflow; B
       drains: underflow) within 20,000 cycles, never at the other end (cycles printed as
       ``MEASURED ... skips_off_to_overflow`` and ``skips_off_to_underflow``). After an overflow
       the receiving end retrains with cause ALIGN_LOST (the lane dropped blocks); after an
       underflow it retrains only if the lane's delay of a few blocks overflows the deskew.
       No lane failed. Flits lost or corrupted at the receiving end at most those sent from
       the error until the sender left data mode plus the blocks in flight; none without a
       retrain. Then strict scoreboards and 8,000 cycles with no receive error of any kind
       (buffer, lock, header, bad control, BIP, deskew, alignment, retrain): the buffers
       restarted and SKIP deletion or repetition holds them.
   * - ``align_fail``
     - All lanes, AM every 256 blocks, traffic both ways; twice, after the link is up again,
       one used lane from A to B loses a word on the line (its blocks move one block earlier).
     - Each time B loses alignment and retrains with cause ALIGN_LOST; the first time no lane
       fails; the second time B fails that lane with reason ALIGN (it showed its AM before the
       AM position both times), A fails it with NO_TRAIN, and the link comes up without it. At
       TESTCHIP (x2) as at SOCKET.
   * - ``skew_beyond``
     - All lanes, AM every 256 blocks, alignment watchdog 4,096 and attempt timeout 16,000
       cycles at both ends, equal receive clock phases, random traffic both ways. From a block
       reset, one used lane from A to B 24 blocks (SOCKET) or 14 (TESTCHIP) later than the
       other lanes of that direction (no bit offset; ``+skew_blocks=N``); then from another
       block reset one used lane from B to A exactly DESKEW_DEPTH blocks late.
     - The skew measured at the receiving end at every AM of the late lane (the kept blocks
       each other used lane took after its own AM up to that block time) at least
       DESKEW_DEPTH, exactly DESKEW_DEPTH in the second case. The receiving end fails the late
       lane, and no other, with reason ALIGN at its first alignment watchdog expiry (4,096 to
       4,104 cycles after it entered S_ALIGN; restart cause WATCHDOG); the sender fails it as
       NO_TRAIN; DESKEW_OVF counts at the receiving end on the late lane's logical lane only
       (at least once), none at the sender. Both ends up at full width on the spare within the
       attempt timeout of the failure, with the map of the training rules; no further deskew
       overflow or alignment loss; flits both ways.
   * - ``skew_late_up``
     - As ``skew_beyond``, but the link comes up on all lanes with no skew from A to B; under
       traffic one used lane from A to B (at SOCKET two, the second DESKEW_DEPTH + 3 blocks
       after the first) takes DESKEW_DEPTH + 2 to DESKEW_DEPTH + 9 blocks more delay with its
       block lock kept.
     - B loses alignment and retrains; in that retrain the skew measured at B is at least
       DESKEW_DEPTH; B fails the late lanes together, and no other, with reason ALIGN at the
       watchdog expiry (4,096 to 4,104 cycles after its last entry to S_ALIGN), A as NO_TRAIN;
       DESKEW_OVF at B only on the late lanes' logical lanes (each at least once), none at A;
       both ends up within the attempt timeout at the width of the lanes left (TESTCHIP x2 on
       the spare, SOCKET x4), no further overflow or alignment loss, flits both ways.
   * - ``am_one``, ``am_row``, ``am_lanes``, ``am_hdr``, ``am_over``, ``am_loss``
     - Line bit errors in chosen AMs from A to B (lane format: control blocks, deskew). All
       lanes, random inverted pairs, skew as ``bip``, AM every 256 data blocks, no SKIP in the
       test time (checked), full-rate traffic both ways. The lane model inverts the chosen wire
       bits of chosen AM words (one mask per AM word and lane, the masks of all lanes given
       between two AMs, so entry *i* is the same AM block time on every lane). ``am_one``: one
       bit in one AM of one lane, each followed by two clean AMs: a pattern bit (both
       descrambled copies in the first block of the next flit), a BIP-8 bit (a BIP error at that
       AM, one copy in the pattern, one in the next flit), a bit whose copies stay in the AM
       (payload bit 0 to 5), three random bits (a bit among 25 to 31 makes a good AM with a
       BIP-8 complement error). ``am_row``: one, two and three failed checks in a row on one
       lane, then three, one clean AM and three. ``am_lanes``: every lane in one check; two
       random sets of two lanes or more; two and three in a row on random sets. ``am_hdr``:
       header bit 0 (header 11), header bit 1 (00), a header bit with a payload bit, three header
       errors in a row on one lane, a header error on every lane in one check. ``am_over``: two
       payload bits among 0 to 5 (exactly six wrong type and pattern bits) in one AM, then three
       (nine) in another. ``am_loss``: three failed checks in a row, two clean AMs, then four in
       a row with errors that stay in the AM (payload bit 0 to 5 or a header bit).
     - The bench's model, from the specification alone: the wrong bits of the error stream
       through the bench's x^58 + x^39 + 1 descrambler give the AM's wrong bits and those of the
       next block; an AM whose header is not the data header and has at most ``AM_TOL_BITS`` = 6
       of its 40 type and pattern bits wrong is a damaged AM, a failed check (as a good AM naming
       another lane or width), one AM_BAD on its logical lane; its BIP-8 fields are compared
       (errored positions where either field disagrees with the BIP-8 of the wrong bits in the
       interval's data blocks); more than six lose the AM (a bad control block on that lane)
       and the alignment at once; the fourth failed check in a row on a lane loses it; a header
       error is one header error on the physical lane. 100 cycles after each AM at A's tap, B's
       failed AM checks and BIP events per logical lane (each event's errored-bit count in
       order), header errors and bad control blocks per lane and alignment losses equal the
       model's; nothing at A. Without a loss: no retrain, lane failure or lock, buffer or deskew
       error at either end; B's lossy scoreboard finds exactly the predicted flits corrupted
       with exactly the predicted wrong bits, none lost; A's scoreboard strict. With a loss
       (``am_over``, ``am_loss``): exactly one, at the predicted AM (none after the third in a
       row); no failed AM check at the lost AM of ``am_over``; one retrain at each end, B's
       cause ALIGN_LOST; full width again, no lane failed, data both ways within 2,000 cycles.
   * - ``link_disable``
     - A's spare failed by software, then A's link disabled for 20,000 cycles, then released.
     - A in link reset with every lane off throughout; B, receiving no block, loses alignment
       and is not up at the end; both come up on all lanes after the release.

Measured figures
----------------

Measured with the runner's build and run commands into a private build folder, for example
``verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1fs
--x-assign unique --x-initial unique -O2 -CFLAGS -O1 -GCONFIG=0 -f dv/unit/lane/files.f
--top-module tb_lane -Mdir <build>/obj`` and ``<build>/obj/Vtb_lane +verilator+rand+reset+2
+verilator+seed+1 +seed=1 +test=latency``.

============================  =========  ========================================================
Figure                        Config     Value
============================  =========  ========================================================
``lane_latency_max``          0 and 1    14 lane cycles (minimum 14), target at most 15; printed
                                         as ``MEASURED latency lane_latency_max``
First training, reset to up   0          about 395 lane cycles (``width_full``, skew up to 12
                                         blocks), 222 without skew (``latency``)
SKIP compensation             0          40,000 cycles at 200 ppm: 7 deletions at A and 7
                                         repetitions at B per lane, 8.0 slips predicted
SKIP/AM race                  0          218 SKIP deletions in the AM block time of another lane
                                         in 150,000 cycles, nothing lost
SKIP/AM race                  1          1,085 deletions and 4 repetitions in the AM block time
                                         of the other lane in 59,900 cycles, nothing lost
``bip_fail_to_up``            0          645 to 662 lane cycles from the start of phase 3's flips
                                         (mid-interval, the AM about 150 cycles later) to both
                                         ends up without the lane (seeds 1, 2, 4, 7, 8)
``bip_fail_to_up``            1          617 to 621 lane cycles (seeds 1, 2, 3, 4, 7)
``lane_death_to_up``          0          from the lane's death to both ends up on the spare:
                                         457 and 484 (``lane_dead``), 438 and 446 (``sig_lost``),
                                         seeds 1 and 2; target 8192
``lane_death_to_up``          1          429 and 432 (``lane_dead``), 414 and 416 (``sig_lost``)
Far end silent                0 and 1    alignment lost 139 cycles after the stop
                                         (``far_mute``, seed 1, both configurations), 428 and
                                         437 (``far_stuck``, CONFIG 0 and 1, seed 1)
Buffer overflow recovery      0          overflow 3,642 to 3,695 cycles after the far end's last
                                         SKIP at 2,000 ppm; error to both ends up 602 and 647
                                         (``eb_overflow``, seeds 1 and 2)
Buffer overflow recovery      1          overflow after 3,771 cycles; error to both ends up 2,031
                                         (seed 1: the 4-block deskew overflows until the lanes'
                                         buffer levels meet); seed 2 stays aligned (BIP errors)
Buffer underflow              0 and 1    underflow 990 and 1,052 cycles after the far end's last
                                         SKIP (seed 1); CONFIG 1 retrains (error to up 386)
Late lane replaced            0 and 1    ``skew_beyond`` and ``skew_late_up`` (seeds 1 and 2): the
                                         late lanes failed 4,098 cycles after the receiving end
                                         entered S_ALIGN (watchdog 4,096), both ends up 338 to
                                         340 cycles after the failure; 15 DESKEW_OVF on the late
                                         lane (skew_beyond), skew measured 14 / 24 and 4 / 16
``reset_to_num_timeout``      0          1,292 and 1,269 lane cycles from reset to B's NUM_TIMEOUT
                                         failure (seeds 1 and 2; numbering wait 1,024)
``reset_to_num_timeout``      1          1,281 and 1,276
Run time                      0 and 1    96 of the runs take about 250 s in all (run times summed,
                                         two at a time on a loaded machine, builds excluded);
                                         the longest (``skip_am_race``, CONFIG 0) 18 s
============================  =========  ========================================================

Known failures
--------------

``deskew_max`` at CONFIG 0, seed 5 was listed as failing: a deskew FIFO overflowed before
alignment (end A, logical lanes 4 and 7) at a lane skew of 14 blocks, which the 16-block deskew
FIFOs must absorb. With the current design the run passes; other seeds and skews of 12 to 14
blocks (``+skew_blocks=N``) were not rerun.

Not checked
-----------

* Block-lock loss by 16 bad headers in a 64-word window, and header-error counts while locked.
* Elastic-buffer overflow and underflow with a lane kept locked but its buffer repeatedly
  failing (a clock offset beyond what SKIP can correct, for long): ``eb_overflow`` and
  ``eb_underflow`` end the fault at the first error.
* Degradation to a narrower width after a lane failure (all lanes are enabled in the failure
  tests, so the spare always takes the failed lane's place), a second lane failure, retrain
  causes other than lock loss, BIP, alignment loss and transmit ready (software, far-end
  request), the retrain count and link down.
* Failure reasons never produced by the tests: LOCK_LOST while a lane is ready in an attempt
  or draining, NO_LOCK at the end of a retrain's hold phase, SIG_LOST of a lane that never
  locked; priority between reasons arising in the same cycle; ``bip_thresh`` 0, 7 and above.
* ``i_retrain_req`` (tied low), and ``i_far_reset`` outside ``enable_far_reset``,
  ``enable_far_inv`` and ``disable_failed``.
* Skew at exactly DESKEW_DEPTH - 1 blocks, the unit page's stated tolerance.
* At CONFIG 1 the SKIP/AM coincidence of ``skip_am_race`` depends on the receive clock phases of
  the seed (three lanes, skews 0/1/0): seed 1 of the suite shows it, some other seeds do not.
* Functional coverage: the bench has no covergroups.
