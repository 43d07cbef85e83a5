Architecture
============

Block
-----

::

      fabric (core clock)                      lane clock                       per-lane rx clock
   AXI4-S slaves --> gys_tx_qos --> gys_flit_pack --> [core-to-lane FIFO] --> gys_replay --+
   (one per VC)      queues, QoS    slot packing       rows, gray pointers     SEQ, SRAM,   |
                     arbiter                                                  framer, CRC  |
                         ^                                                                 v
                         | credit avail          gys_train (init, repair, retrain)   gys_mlane --> gys_pcs x9 --> PHY
                     gys_credit <-- snapshot --+       |  lane maps, modes           stripe, AM,    scrambler,
                         |                     |       v                             SKIP, deskew   PRBS, lock,
                         v credit counts       |                                         |          elastic buf
   AXI4-S masters <-- gys_rx_buf <-- [lane-to-core FIFO] <-- gys_rx_check <-------------+  <-- PHY
   (one per VC)      pages, free list,          slot entries   CRC, SEQ check,
                     reassembly, egress                        episodes, ACK/credit in

   gys_sb (sideband), gys_dbg (counters, histogram, trace to AXI4), gys_regs (APB4) beside them.

Hierarchy
---------

The top level ``gys_c2c`` holds the reset synchronizers, the link reset's crossing into the core
domain and the two row FIFOs between the core and lane domains, and four sub-blocks by domain
and function (the top-level page gives their files, instances and interfaces):

=====================  ==================================================================
Sub-block              Units
=====================  ==================================================================
``gys_c2c_fabric``     core domain: gys_tx_qos, gys_flit_pack, gys_credit, gys_rx_buf and
                       the credit crossings to and from the lane domain
``gys_c2c_link``       lane domain, link reset: gys_replay, gys_rx_check
``gys_c2c_phy``        lane domain: gys_train, gys_mlane, gys_pcs per physical lane
``gys_c2c_mgmt``       gys_regs, gys_dbg, gys_sb with the sideband's crossings, the lane
                       status and the event structs of both domains
=====================  ==================================================================

Configurations
--------------

Set by top-level parameters; the values are tables in ``gys_cfg_pkg`` and are checked at
elaboration (``params_ok``).

=================================  ============  ==========
Parameter                          SOCKET        TESTCHIP
=================================  ============  ==========
``NUM_LANES`` (+ one spare)        8             2
``NUM_VCS``                        8             2
``ROW_W`` = fabric TDATA width     512           128
``REPLAY_DEPTH`` (flits)           64            8
``RXBUF_BYTES``                    32768         2048
``TRACE_DEPTH``                    2048          64
``NUM_COUNTERS``                   64            8
``DESKEW_DEPTH`` (blocks)          16            4
widths                             x8 x4 x2 x1   x2 x1
=================================  ============  ==========

``ROW_W = 64 * NUM_LANES``: at full width one row crosses the lanes per lane cycle, and a
256-byte flit takes ``2048 / ROW_W`` rows (4 at SOCKET, 16 at TESTCHIP).

Rates at SOCKET: the lane clock is 390.625 MHz (25.78125 Gbaud / 66). A flit every four lane
cycles carries 15 slots: 3.75 slots or 0.75 80-byte messages per lane cycle. The core clock
(500 MHz) is 1.28 times the lane clock, so every core-side stage moves at least 2.93 slots per
core cycle.

Clock domains
-------------

=================  ======================  ==================================================
Domain             Clock                   Units
=================  ======================  ==================================================
core               ``i_clk_core`` 500 MHz  gys_tx_qos, gys_flit_pack, gys_credit, gys_rx_buf,
                                           gys_dbg, gys_sb, core side of gys_regs
lane               ``i_clk_lane``          gys_replay, gys_rx_check, gys_mlane, gys_train,
                   390.625 MHz             transmit half and elastic-buffer read side of gys_pcs
receive lane *n*   ``i_phy_rx_clk[n]``     receive front end of gys_pcs up to the elastic-buffer
                                           write side
APB                ``i_clk_apb`` 100 MHz   APB4 slave and register storage of gys_regs
=================  ======================  ==================================================

The whole link-layer protocol loop (sequence numbers, replay, CRC on both sides, ACK, NACK) runs
in the lane domain, so the error-recovery loop crosses no clock boundary. The core domain holds
the fabric-facing transaction layer.

Crossings
---------

All crossings use the common cells of ``rtl/common``:

=================================  ======================  ====================================
What                               Cell                    Notes
=================================  ======================  ====================================
flit-body rows, core to lane       ``gys_async_fifo``      ``ROW_W+1`` bits (row, last mark);
                                                           two flits deep at least; unsequenced
accepted slot entries, lane to     ``gys_async_fifo``      ``SLOTS_PER_ROW * (128+6)`` bits;
core                                                       sized so it never fills at line rate
this end's credit counts, core to  ``gys_bus_sync``        a snapshot per round trip; values are
lane                                                       cumulative, so sampling is safe
far-end credit grants, lane to     ``gys_bus_sync``        same
core
credit-flit request, core to lane  ``gys_sync`` (level)
credit flit sent, lane to core     ``gys_bus_sync``        with the counts the flit carried;
                                                           the framer spaces credit flits
link reset, lane to core           ``gys_rst_sync``
receive events, rx to lane clock   inside gys_pcs          exact event counts
received blocks, rx to lane clock  elastic buffer          inside gys_pcs, SKIP insert/delete
loopback clock switch              ``gys_clk_mux``         receive reset held across the switch
=================================  ======================  ====================================

Reset
-----

One input ``i_rst_n``, active low, is synchronized into each domain by ``gys_rst_sync``; every
flop has a synchronous active-low reset. The clocks run during reset, and ``i_rst_n`` is held
low for at least 16 cycles of the slowest clock (APB). The link reset (protocol page) comes from
``gys_train`` in the lane domain and is crossed into the core domain by ``gys_rst_sync``; it lasts
at least 16 lane cycles so that each row FIFO's two sides are both in reset together for long
enough that the side released first sees the other's reset pointers.

Latency budget
--------------

One message on an idle link over a zero-delay channel, first beat accepted at the slave to first
beat valid at the far master, at most 60 core cycles (target of the requirements), at every
arrival phase of the message against the flit grid, the AMs, the SKIPs and the crossings: the
worst case counts. The stages as built, at SOCKET (x8, a flit is 4 lane cycles; a lane cycle
is 1.28 core cycles), for an 80-byte message (two fabric beats, the longest). Figures: the
``c2c`` latency test (``make test``, SOCKET, seed 1, ``+lat_stages``), from the first cycle of
each stage to the first cycle of the next, over every message of its sweep (see the test page):

====================================  ============================================  ==============
Stage (from, to)                      What sets it                                  Core cycles
====================================  ============================================  ==============
core transmit: first beat accepted    the TLAST beat one cycle after the first;     7.00
to first row out of the packer        queue head, request, grant, output stage
                                      (gys_tx_qos, 4 cycles from TLAST); packer
                                      placement and close (stage 1 bypassed),
                                      row out (2 cycles)
core-to-lane crossing: to the row at  gray pointer, two synchronizer stages and     2.58 to 3.82
the lane side                         the sampling edge: 2 to 3 lane cycles
lane transmit: to row 0 of the flit   prep input register and two CRC stages into   7.68 to 12.80
taken by the striper                  the stage (4 lane cycles; the flit is
                                      offered once its last row is taken), framer
                                      issue and send stage (2), then the wait for
                                      the flit boundary: 0 to 3 lane cycles behind
                                      a null flit already started, one more when
                                      an AM or a SKIP takes the boundary
lanes to the far receive check: to    striper and PCS transmit registers (2),       17.31 to 18.79
row 0 at gys_rx_check                 channel word and recovered clock, PCS
                                      receive (2 receive cycles), elastic buffer
                                      (crossing, 3 entries held, output: about 6),
                                      receive classification register (1),
                                      deskew FIFO bypass, destripe (1); the
                                      elastic buffer's phase drifts with the 200
                                      ppm between the ends
receive check: to the first slot      the rest of the flit (3 lane cycles), CRC in  7.68 to 8.96
entry                                 two stages and the classification, hold
                                      output register: 6 lane cycles, 7 when a
                                      SKIP or an AM falls inside the flit at the
                                      receiver
lane-to-core crossing: to the entry   as the core-to-lane crossing                  2.01 to 3.00
at the core side
receive buffer and egress: to the     input register, router, staging; the message  6.00 to 7.00
first beat valid                      is complete with its second entry; pending
                                      or staging copy into the slot queue,
                                      realigner, beat register (5 for a one-entry
                                      message)
total                                 minimum, mean, maximum of the sweep (175      51.0/54.4/57.7
                                      messages)
====================================  ============================================  ==============

The stage ranges do not add up to the total's range: the phases are not independent (the
boundary wait and the crossings share the two clocks). What the worst case depends on, from the
sweep: the flit boundary (up to 3 lane cycles behind a null flit that has started, the spread
of the lane transmit stage), an AM or a SKIP at the boundary or inside the flit (one lane cycle
each, at the transmitter or the receiver), the two crossings' phases (up to one cycle of the
destination clock each) and the elastic buffer's phase (about one lane cycle over the drift).
The packer's flush timeout is 0 at reset (a partial flit closes as soon as nothing is pending);
a non-zero PACK_FLUSH adds its cycles (``c2c`` reg_flush). The deskew adds nothing without skew
(the FIFO bypass); with skew between the lanes the latest lane sets the time. The worst
message of the sweep before the receive classification register (one lane cycle, 1.28 core
cycles, in the stage to the far receive check) had its flit meet an AM at the flit boundary:
57.1 core cycles, 2.9 under the target; with it the worst of the sweep is 57.7, 2.3 under.
