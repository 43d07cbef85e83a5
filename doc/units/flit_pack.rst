gys_flit_pack: message packer
=============================

One instance per link, core clock, reset by the link reset. Ports and handshake rules are those
of the *Unit interfaces* page, section gys_flit_pack; the slot rules, TYPE, POISON and slot
codes are those of the *Flit format* page, section "Data-flit header". The unit turns the
message pairs of gys_tx_qos into data-flit bodies and sends them as rows to the core-to-lane
FIFO; SEQ, ACK, CREDIT and the CRC are left zero for gys_replay. This page gives the
microarchitecture.

Parameters: ``ROW_W`` (128, 256 or 512) and ``NUM_VCS`` (power of two up to 8, used only by the
assertions on the message port), both checked at elaboration. Terms: ``ROWS = 2048 / ROW_W``
rows per flit (4 at SOCKET, 16 at TESTCHIP), ``PRE_SLOTS = 8``.

Files
-----

===========================  ==================================================================
Module                       Function
===========================  ==================================================================
``gys_flit_pack``            top: the registered message ready, stage 1 (skid register of one
                             pair), stage 2 data, stage 3 (prefix and two flit buffers), buffer
                             states, row output, events
``gys_flit_pack_place``      stage 2 control: the pair being placed, the fill of the building
                             flit, per-slot write enables, sources and slot codes, the close
                             decision
===========================  ==================================================================

Interface summary
-----------------

=================================  =====================  ======================================
Port group                         Width (SOCKET)         Handshake
=================================  =====================  ======================================
``i_cfg`` (``pack_cfg_t``)         16-bit flush_timeout   static while traffic runs
``i_fec_mode``                     1 bit                  FEC mode of the link, static while
                                                          the packer holds anything
``i_msg_*``, ``o_msg_ready``       two ports: VC, 3-bit   a pair is taken when ``o_msg_ready``
                                   slot count, poison,    and ``i_msg_valid[0]``; port 1 only
                                   640-bit data           with port 0, different VCs;
                                                          ``o_msg_ready`` is a register
``o_row_*``, ``i_row_ready``       512-bit row, last      valid/ready; a row holds until taken;
                                   flag                   rows of a flit in order, flits in
                                                          closing order
``o_evt_flit``,                    1 bit each             one-cycle pulses
``o_evt_flit_timeout``
=================================  =====================  ======================================

Pipeline
--------

Three stages from message to row; stage 1 is a skid register that a pair passes through only
when stage 2 is busy. For a pair taken in cycle *t*:

=======  ====================================================================================
Cycle    Work and registers
=======  ====================================================================================
t        the pair (valid, VC, slot count, poison, five slots each) is taken. When stage 2
         loads in this cycle (its pair is done, or it has none) and no pair waits in stage 1,
         the taken pair goes straight to stage 2; otherwise it goes into stage 1 and stage 2
         loads it in the first cycle it is done with the pair before.
t+1      placement (the pair went straight to stage 2): ``gys_flit_pack_place`` holds the
         control part (slots still to place, slots placed), ``s2_data_r`` the data; message
         0's remaining slots, then message 1's, are written at the fill of the building flit
         with their slot codes (VC, EOM); the flit closes in this cycle when full, poisoned or
         timed out (stage 3 registers).
t+2      the closed buffer is offered as its first row on ``o_row_*``.
=======  ====================================================================================

Latency from a message taken to the first row of the flit it closes: **2 core cycles** when
stage 2 takes the pair in the cycle it is taken (measured 2, poisoned message on an idle path),
one more for each cycle the pair waits in stage 1 behind a pair that stage 2 is still placing.

Message ready
-------------

``o_msg_ready`` is the register ``ready_r``: high while stage 1 is empty, low in reset and the
first cycle after it. No logic of this unit lies between it and the grant enables of
gys_tx_qos (its hand-over, output-stage, grant-stage and pick enables), so the path from the
placement decision back to the pick is cut; the port's budget in ``syn/pnr_unit.sdc`` is that
of a registered driver (85 % of the period to gys_tx_qos, 15 % to this unit).

The margin the registered ready needs is one pair: gys_tx_qos may hand over a pair in any cycle
the ready is high, before the packer knows whether stage 2 will be free. Stage 1 is that
margin: the ready is high only while stage 1 is empty, so a pair taken always has a place, in
stage 2 when stage 2 loads in the same cycle, else in stage 1. A pair that goes into stage 1
clears the ready from the next cycle; in the cycle stage 2 loads it the ready is still low, and
in the cycle after it is high again, when the next pair goes straight to stage 2 if stage 2 is
done with the one it took. So stage 2 loads one pair per cycle while the flow runs and stalls
only as long as placement stalls (a building buffer still being sent, or a poisoned message 0
that sends message 1 to the next flit); the packer holds at most two pairs (stages 1 and 2),
as a stage 1 that every pair passes through would. The stage 1 data are loaded at every take;
the select of the stage 2 data and descriptor (stage 1 or the message port) is the stage 1
valid register.

The pair stage 2 loads next (stage 1's, else the one taken in the cycle) also decides whether
anything is pending for the flush close: a taken pair keeps a partial flit open, as a pair in
stage 1 does. That adds an input path from ``i_msg_valid`` into the close decision and the
buffer state registers (497.2 ps of slack before placement at TESTCHIP, section Timing and
size).

Placement and buffers
---------------------

Stage 3 holds two flit buffers (15 slots, their slot codes, TYPE and POISON) that alternate:
one is built while the other is sent, so a full flit is built in the cycles its predecessor's
rows leave. Placement works on positions 0 to 22: slots 0 to 14 of the building flit, then the
first ``PRE_SLOTS`` slots of the next one.

* Building buffer writable (not holding a closed, unsent flit): the pair's slots go at the fill
  *f* onward; slots past 14 run into the prefix register, so a message that straddles the flit
  boundary costs no cycle. Up to ten slots (two messages of five) are placed per cycle.
* Building buffer still being sent: only the prefix positions *f* to 7 are written, into the
  prefix register; in the first cycle the buffer is writable again the prefix is copied into it
  together with that cycle's new slots (which lie at or above the fill, so the two never meet).
* Message 1 is placed in a cycle only when message 0 completes in that cycle or earlier and did
  not end the flit poisoned; otherwise it waits (after a poisoned message, for the next flit).
* A poisoned message is placed only into a writable buffer and never into the prefix, so the
  flit it ends can close in the same cycle with its EOM in slot TYPE-1. A poisoned message that
  does not fit fills the flit (which closes full) and ends in the next flit, which closes right
  after it.

Slot order in the flits is the hand-over order: port 0, then port 1, per cycle. Slots of one
message are contiguous; a message left open at the end of a flit continues at slot 0 of the next
flit. Each slot's write enable, source (message and slot index) and slot code are computed per
position from the fill and the counts; the data is a 10:1 multiplexer per position.

Per-position writes
-------------------

The numbers placed in a cycle (``n0``, ``n1``: each the smaller of the message's remaining slots
and the free space of its region) and the fill after the cycle (``fnew``) set the close
decision, the TYPE and the next fill, pair and offset registers. The per-position write
enables, sources and slot codes, which drive the selects of the 512-bit slot multiplexers (the
longest paths of the unit), do not wait for them: they are formed from registers alone. With
*f* the fill, *r0*, *r1* the slots still to place, *s0* = *f* + *r0* and *s1* = *s0* + *r1*
(two adds of registers), logical position *p* is written

* by message 0 when *f* <= *p* < *s0* and *p* lies in message 0's region;
* by message 1 when *s0* <= *p* < *s1*, *p* lies in message 1's region, and message 1 is not
  held (message 0 has slots left and is poisoned, or ends past its region: *s0* beyond the
  region's end).

A region ends at a constant: 15 + ``PRE_SLOTS`` (14 + ``PRE_SLOTS`` in FEC mode) with the
building buffer writable, 15 (14) for a poisoned message there (it stays in the flit), 8 (the
prefix) while the buffer is being sent, and nothing for a poisoned message then. So "the
smaller of the count and the free space" becomes "below the region's end", a compare of the
constant *p* with a constant selected by the buffer state and the poison flag, and the slot
index is *p* - *f* + offset (message 0) or *p* - *s0* + offset (message 1). This is the same
placement as ``n0``, ``n1`` and ``fnew`` (positions *f* to *f* + ``n0`` - 1 and *f* + ``n0`` to
``fnew`` - 1); the assertion ``a_place_sums`` checks it in every cycle of every bench run.

FEC mode
--------

``i_fec_mode`` is the link's FEC mode crossed into the core domain (FEC page, "FEC mode in the
block"); it changes only while the lanes are down after a link reset, before any credit lets a
message in, so the packer is empty when it changes. The unit registers it once (``fec_r``,
reset to 0): the placement arithmetic sees a local flop, not the input port, and the one-cycle
delay meets no message (asserted: the mode changes only with stage 1 empty, no pair in stage 2,
no slot in the building flit or the prefix).

In FEC mode a data flit holds at most ``SLOTS_PER_FLIT_FEC`` = 14 slots (TYPE 1 to 14); slot 14
and its slot code stay zero. The mode is a static select of the flit size in stage 2:

* the full-flit size (``flit_slots``, 15 or 14) replaces the constant 15 in the free space, the
  full close, the TYPE of a full flit and the fill carried into the next flit; 15 and 14 differ
  only in bit 0, so the select turns bit 0 of a constant operand of the same subtractions and
  compares into the inverted mode flop;
* placement counts logical positions 0 to 13 for the flit and 14 to 21 for the prefix. Physical
  position *k* holds logical *k* below 14 and *k* - 1 from 15 on; physical position 14 is never
  written (its write enable is forced low). So the prefix stays at physical positions 15 to 22
  in both modes, the prefix register, the buffers and the slot multiplexers are unchanged, and
  the buffer's slot 14 keeps whatever it held: the row output masks every slot and slot code at
  or above TYPE, so slot 14 leaves as zero.
* the per-position logic is built once per logical position *p* (0 to 22), with *p* a
  constant (section Per-position writes); the mode selects after it: physical positions 15 to
  22 take the write enable, source and slot code of logical *k* or *k* - 1 through one 2:1
  multiplexer per signal, position 14's write enable is ANDed with the inverted mode, positions
  0 to 13 are wired straight. In the region ends the mode selects between two constant compares
  of *p* (below 15 or 14, below 23 or 22). So the mode enters the placement path only after the
  compares, one gate level in front of the slot multiplexers' selects, and never as an operand
  of a compare with the fill (section Timing and size).

Poison close, flush timeout, two messages per cycle, the prefix and the registered ready work as
in normal mode. Rate in FEC mode: 14 slots per flit of 16 slot positions, 3.5 slots per core
cycle at SOCKET, 0.875 at TESTCHIP, the row bound (section Measured).

Flit close rules
----------------

The building flit closes in the cycle of the write that

* fills it (15 slots, 14 in FEC mode; any excess is in the prefix and becomes the next flit's
  fill);
* ends a poisoned message (POISON set, TYPE = the slots used, message 1 of the pair waits);
* or, when its buffer is writable, it holds at least one slot, nothing of the pair is left to
  place, no pair waits in stage 1 or is taken in the cycle, and no pair has been taken for
  ``flush_timeout`` cycles (flush timeout). With ``flush_timeout`` 0 a partial flit closes as
  soon as its last message is placed (on an idle path the cycle after the message is taken);
  with *N* of 1 or more it closes *N* + 1 cycles after the last pair was taken.

The idle counter counts cycles since the last take and saturates. A closed flit gets TYPE
(number of slots used) and POISON; its buffer becomes the sent buffer in turn and the other one
the building buffer.

Row output
----------

``o_row_valid`` is high while the sent buffer holds a closed flit. The row is the flit image
(header with TYPE, POISON and the slot codes of slots below TYPE; the slots below TYPE; every
other bit zero, including SEQ, ACK, CREDIT and the CRC field) selected by the row index. The
buffer frees after its last row (``o_row_last``) is taken; close and free never hit the same
buffer in one cycle. At one row per cycle the output carries 15 slots per 16 slot positions:
3.75 slots per core cycle at SOCKET, 0.9375 at TESTCHIP.

Events
------

Registered, one cycle after the close: ``o_evt_flit`` per flit closed, ``o_evt_flit_timeout``
per flit closed by the flush timeout alone (not full, not poisoned).

Assertions
----------

* ``gys_flit_pack``: message port rules (port 1 only with port 0, different VCs, 1 to 5 slots,
  VC below ``NUM_VCS``, pair held until taken once out of reset); a timeout close only after
  ``flush_timeout`` idle cycles with stage 1 empty and no pair taken; the ready high only with
  stage 1 empty (never overwritten) and high again the cycle after stage 1 empties; a pair not
  loaded into stage 2 when taken held in stage 1; message 1 only with message 0 in stage 1;
  row held until taken; close and free never on one buffer; a closed flit
  never closed again; no write beyond the prefix while the buffer is busy; prefix state and fill
  consistent; buffer order (a closed flit is the next to send; both closed only in sending
  order); a sent flit has a data TYPE; POISON only with EOM in slot TYPE-1; not ready in the
  cycle after reset; in FEC mode TYPE at most 14; the mode changes only with the packer empty.
* ``gys_flit_pack_place``: fill below 15; no more slots than flit and prefix; nothing placed
  beyond the prefix and no close while the buffer is busy; slots pending only for a valid
  message; placed plus pending slots equal the message length; a poisoned message ends its
  flit; writes contiguous from the fill (in FEC mode around position 14); only a full flit runs
  into the prefix; no empty flit closed; in FEC mode position 14 never written, and the mode
  changes only with no pair and an empty fill; the per-position writes and sources formed from
  the register sums equal the placement of ``n0`` and ``n1`` (``a_place_sums``).

Measured
--------

By the transmit-path bench (testbench ``tb_tx_path``, gys_tx_qos feeding this unit, built as
the project runner builds a unit bench and run as ``Vtb_tx_path +verilator+rand+reset+2
+verilator+seed+1 +seed=1``, CONFIG 0 and 1). Figures at SOCKET; TESTCHIP in brackets.

=============================================================  ===============================
Figure                                                         Measured
=============================================================  ===============================
message taken to first row, poisoned message, idle path        2 cycles [2]
first beat to first row, flush_timeout 0 (reset value)         6 to 7 cycles [6 to 10]
the same, flush_timeout 1, 2, 9                                7 to 8, 8 to 9, 15 to 16 cycles
                                                               [7 to 11, 8 to 12, 16 to 19]
two or all VCs, 32, 48, 64, 80 bytes and mixed, rows always    3.75 slots/cycle [0.9375], the
taken                                                          row bound; at least 2.93 [0.73]
                                                               is specified
one VC, 64-byte messages                                       3.75 slots/cycle
one VC, 80-byte messages from a full queue (SOCKET: 9 cycles)  3.89 slots/cycle taken [0.95]
FEC mode, two or all VCs, 32, 48, 64, 80 bytes and mixed,      3.5000 slots/cycle [0.8750], the
rows always taken, whole flits (``+test=fec``)                 FEC row bound, in every case
=============================================================  ===============================

The FEC-mode figures are slots over cycles from the end of one flit to the end of another
(about 500 flits at SOCKET, 126 at TESTCHIP), so a single bubble would show below the bound;
``JOBS=2 dv/bin/run_tests tx_path``, lines ``+test=fec`` (test ``fec`` of the tx_path page).

The packer meets the specified 2.93 slots per core cycle and two messages per cycle from
different VCs. One VC of 80-byte messages fed by its fabric port gives 2.5 slots per cycle at
SOCKET: that is the port's bound of one 512-bit beat per core cycle (two beats per message),
below 2.93; see the gys_tx_qos page, section Measured. It cannot be met at this port width and is
a missed target for that message size, not a limit of this unit.

Timing and size
---------------

TESTCHIP (``ROW_W`` 128, ``NUM_VCS`` 2), the flow's synthesis step at the unit's parameters of
``syn/pnr.mk`` (``GYS_UNIT=gys_flit_pack``), timed with OpenROAD against ``syn/pnr_unit.sdc``
before placement: slow corner (WC), ideal clocks, no wires, the high-fanout nets buffered by
``repair_design`` (fanout at most 24), as the pre-placement figures of the *Integration* page,
section Layout. The earlier RTL (ready through the placement arithmetic) beside it, synthesized
and timed the same way:

==========================================  ========================  ========================
Figure                                      ready through placement   ready from a register
==========================================  ========================  ========================
worst setup slack, TNS                      -243.2 ps, -243.2 ps      +107.2 ps, 0
``o_msg_ready`` (50 % / 85 % output delay)  -243.2 ps at 50 %         +143.4 ps at 85 %
worst register to register                  +462.7 ps                 +470.3 ps
``i_msg_valid`` to a register               +617.9 ps                 +497.2 ps
cells (flops), after fanout buffering       61,269 (7,662), 69,756    68,052 (7,662), 76,951
area of the synthesized cells               7,894.7 um2               8,472.0 um2
==========================================  ========================  ========================

The worst path is now the row output (``o_row_data`` at the 50 % share between two units: the
buffer select ``rd_b_r`` through the TYPE mask and the 2:1 and 16:1 multiplexers). The ready's
path is the register's clock to output (106.6 ps) into the 15 % the register's side has. The
``i_msg_valid`` input now also reaches the close decision through the pending check (to
``type_r``, 497.2 ps of slack).

Where the cells are (combinational cells in the fan-in cone of each group of registers or
outputs, each cell counted in the first cone that holds it; register-enable multiplexers
included):

=================================================================  =======  ======
Cone                                                               earlier  now
=================================================================  =======  ======
flit buffers: slot multiplexers of positions 0 to 14, prefix copy  29,889   31,596
prefix register: positions 15 to 22 and the busy-buffer select     10,497   12,847
stage 2 data: hold, and the stage 1 or message port select         2,858    5,848
row output: TYPE mask, buffer select, row multiplexer              5,899    5,693
stage 1 data: hold                                                 2,994    2,992
slot codes                                                         977      866
control (placement state, buffer states, idle counter, ready)      494      549
flops: buffers 3,840, stages 1 and 2 2 x 1,280, prefix 1,024       7,662    7,662
=================================================================  =======  ======

The stage 2 select is the cost of the bypass (about 2.3 cells per data bit); the slot
multiplexers of unchanged RTL came out 4,057 cells larger in the new synthesis. About two
thirds of the unit's cells (44,443 of 68,052) are the per-position slot multiplexing (ten
sources for each of 23 positions of 128 bits); no saving of area falls out of the ready change.

SOCKET (``ROW_W`` 512, ``NUM_VCS`` 8), synthesized and timed the same way (the flow's synthesis
step with ``GYS_UNIT=gys_flit_pack VERILOG_TOP_PARAMS="ROW_W 512 NUM_VCS 8"``, the netlist timed
with the commands of ``syn/sta.tcl`` against ``syn/pnr_unit.sdc``), the RTL with the FEC mode
before and after the per-position writes from the register sums (section Per-position writes):

==========================================  ========================  ========================
Figure                                      placed counts, then the   register sums, FEC map
                                            mode's position select    after the compares
==========================================  ========================  ========================
worst setup slack, TNS                      +120.1 ps, 0              +143.4 ps, 0
worst path                                  ``i_cfg`` (flush          ``o_msg_ready``, the
                                            timeout) to ``type_r``,   register into its 15 %
                                            21 cells                  share, 2 cells
worst register to register                  +317.2 ps, fill to        +657.2 ps, fill to
                                            ``pre_r``, 41 cells       ``pre_r``, 32 cells
fill to the flit buffers                    +322.9 ps                 +692.6 ps
cells, after fanout buffering               71,495, 80,596            88,598, 99,173
area of the synthesized cells               8,728.0 um2               10,266.1 um2
==========================================  ========================  ========================

The cell counts include 7,661 flops in both; the cells of a path count its buffers and the
launching flop. Of the path from the fill to a prefix slot, about
1,100 ps were the placement arithmetic before (the free space, the two minima and the adds of
the placed counts, the compares with the fill), about 500 ps the buffer tree of a slot select
and the 10:1 multiplexer; the register sums leave about 800 ps in front of the same buffer
tree. The unit synthesized alone met before the change as well: the miss of ``make synth``
(the whole block, README section Known issues) was on this path, whose slack in the unit
alone was 317.2 ps; the whole block was not synthesized again with the new RTL. The cost is
area: 17.6 % more cell area in this synthesis, not traced to its cells.

Choices where the specification is silent
-----------------------------------------

* Slot order is the hand-over order (port 0 before port 1); the flit format requires only
  per-VC order.
* ``flush_timeout`` 0 closes a partial flit in the cycle its last message is placed; *N* of 1
  or more counts whole cycles without a taken pair, from the cycle after the take.
* A flush close waits while the building buffer is still being sent; the slots collect in the
  prefix meanwhile.
* The link reset clears the three stages and the ready: messages handed over and not yet sent
  as rows are dropped (gys_tx_qos, on the block reset, keeps its queues). The bench counts them
  as lost at the link reset.

Known limitations
-----------------

* The placement arithmetic still decides in the same cycle whether stage 2 loads (``o_load``):
  it selects between the stage 1 and stage 2 paths of a taken pair, and enables the 1,280 bits
  of ``s2_data_r`` and the stage 2 descriptor. That path stays inside the unit.
* ``i_msg_valid`` enters the flush close through the pending check (a taken pair keeps the flit
  open): gys_tx_qos's output stage and credit check, across the port, into the close decision
  and the buffer state registers.
* The row multiplexer selects one row of the whole flit image from two buffers (a 2:1 and a
  4:1, at TESTCHIP 16:1, multiplexer on each output bit) in front of the core-to-lane FIFO; it
  is the unit's worst path before placement (+107.2 ps at TESTCHIP).
* FEC mode: the mode flop selects the full-flit size (15 or 14) in the placement arithmetic of
  the counts and the close, and the physical position map after the per-position compares;
  it is not an operand of any compare with the fill. Synthesized alone at SOCKET (section
  Timing and size); the whole block's ``make synth`` has not been run again with this RTL.
* The SOCKET unit came out 17.6 % larger in area (88,598 cells, was 71,495) with the
  per-position writes from the register sums; the growth was not traced to its cells.
* Size: 68,052 cells at TESTCHIP, past what routes in an hour. The slot multiplexers (a 10:1
  per bit at each of 23 positions) are most of it; compacting the pair's ten slots once and
  rotating them by the fill would need far fewer multiplexer inputs, but is not built.
