gys_c2c: top level and its sub-blocks
=====================================

``gys_c2c`` is the block: its ports, parameters and parameter checks are those of the
integration page. It holds the reset synchronizers, the crossing of the link reset into the
core domain and the two row FIFOs between the core and lane domains, and four sub-blocks, one
per domain and function. The sub-blocks are wiring and gathering only: every flop of the block
is in a unit or a common cell, except the few named below, and no sub-block adds a pipeline
stage on any path.

Files and hierarchy
-------------------

=============================  ==============================================================
File (rtl/top/)                Content
=============================  ==============================================================
``gys_c2c.sv``                 top: ports, parameter checks, ``gys_rst_sync`` per domain, link
                               reset into the core domain, ``u_c2l_fifo`` and ``u_l2c_fifo``,
                               the four sub-blocks
``gys_c2c_fabric.sv``          core-domain fabric side: gys_tx_qos, gys_flit_pack,
                               gys_credit, gys_rx_buf and the four credit crossings
``gys_c2c_link.sv``            lane-domain link layer: gys_replay, gys_fec, gys_rx_check,
                               the row counts that give gys_fec its last-row marks
``gys_c2c_phy.sv``             lane-domain physical side: gys_train, gys_mlane, one gys_pcs
                               per physical lane
``gys_c2c_mgmt.sv``            management side: gys_regs, gys_dbg, gys_sb with its parameter
                               and repair crossings, status and event gathering
``gys_c2c_port_chk.sv``        input-protocol check of one AXI4-Stream slave port at the pins
                               (assertions only)
``top.f``                      file list in compile order (sub-blocks, then the top)
=============================  ==============================================================

Instances (the names the constraints and the top-level bench use):

::

   gys_c2c
     u_rst_sync_core, u_rst_sync_lane, u_rst_sync_apb    gys_rst_sync (block reset per domain)
     u_rst_sync_link_core                                 gys_rst_sync (link reset, lane to core)
     u_c2l_fifo                                           gys_async_fifo (flit-body rows)
     u_l2c_fifo                                           gys_async_fifo (slot entries)
     g_port_chk[v].u_port_chk                             gys_c2c_port_chk (simulation only)
     u_fabric   gys_c2c_fabric
       u_tx_qos, u_flit_pack, u_credit, u_rx_buf
       u_grant_sync, u_fe_credit_sync, u_credit_sent_sync gys_bus_sync
       u_credit_req_sync                                  gys_sync
       u_credit_sent_hold                                 gys_credit_sent_hold (report wait)
     u_link     gys_c2c_link
       u_replay, u_fec, u_rx_check
     u_phy      gys_c2c_phy
       u_train, u_mlane, g_pcs[p].u_pcs                   (p = 0 .. NUM_LANES, spare last)
     u_mgmt     gys_c2c_mgmt
       u_regs, u_dbg, u_sb
       u_sb_param_sync                                    gys_bus_sync
       u_fail_rep_fifo, u_far_fail_fifo                   gys_async_fifo

Domains and crossings
---------------------

Each crossing cell is whole in one module, and that module has the clocks and resets of both
of its sides.

======================  =======================================  ==============================
Module                  Clocks                                   Crossings it holds
======================  =======================================  ==============================
``gys_c2c``             core, lane, APB                          the two row FIFOs, the link
                                                                 reset's ``gys_rst_sync``, the
                                                                 block reset per domain
``gys_c2c_fabric``      core; lane for the credit crossings      grants core to lane, far-end
                                                                 grants lane to core,
                                                                 credit-flit request (level)
                                                                 and report
``gys_c2c_link``        lane                                     none
``gys_c2c_phy``         lane; receive clock per lane inside      inside gys_pcs only (elastic
                        gys_pcs                                  buffer, events, lock states,
                                                                 loopback clock switch)
``gys_c2c_mgmt``        APB, core, lane                          this end's sideband
                                                                 parameters lane to core, the
                                                                 failed-lane FIFOs each way;
                                                                 inside gys_regs and gys_dbg
                                                                 their own crossings
======================  =======================================  ==============================

Resets: ``gys_c2c_fabric`` takes the core block reset (gys_tx_qos, gys_credit, gys_rx_buf),
the core link reset (gys_flit_pack, the link part of gys_credit and gys_rx_buf, the core side
of the credit crossings) and the lane link reset (lane side of the credit crossings). The lane
link reset ends two to three core cycles before the core link reset does, and the first grant
snapshot after it crosses a round trip later still: the grant crossing's destination register
is cleared by the lane link reset (``gys_bus_sync`` resets its destination data), so the CK_INIT
the framer sends meanwhile carries zero counts of the new link, never the old link's. The same
holds for every ``gys_bus_sync`` of the block (the far-end grants and reports into the core,
the sideband parameters, the register unit's crossings).
``gys_c2c_link`` runs wholly on the lane link reset; ``gys_c2c_phy`` on the lane block reset
(gys_train makes the link reset from it). ``gys_c2c_mgmt`` takes the block reset of each domain
and the link resets of the core and lane domains for gys_regs.

Interfaces between the sub-blocks
---------------------------------

* Fabric side to the core-to-lane FIFO: flit-body rows with the last-row mark, valid/ready.
  Link layer to the lane-to-core FIFO and on to the fabric side: slot entries, valid/ready,
  each word the entry's slot data, its slot tags and its entry control (``gys_pkg::entry_ctl_t``
  from gys_rx_check's ``o_slot_ctl`` to gys_rx_buf's ``i_slot_ctl``: all zero in
  store-and-forward; tentative entries and the flit's verdict in cut-through, cut-through page).
* Fabric side and link layer, lane side of the credit crossings: this end's cumulative grants
  to the framer, the credit-flit request (a level) to the framer, the credit-flit report and
  the counts it carried from the framer, the far end's grants from the receive check.
* Link layer and physical side: transmit rows (valid/ready, first-row mark), receive rows
  (valid, first-row mark), and the link controls of gys_train (``lanes_up``, ``retrain``) and
  of gys_replay (retrain request, far-end reset, ``init_done``, ACK round-trip samples as
  training progress). gys_train's link reset leaves ``gys_c2c_phy`` and is the lane link reset
  of the whole block. The link's FEC mode (``o_fec_mode`` of gys_train) goes from the physical
  side to the link layer (gys_fec, gys_rx_check), through a ``gys_sync`` of the fabric side to
  gys_flit_pack in the core domain, and with the two offers to the status; gys_mlane takes the
  offer and the mode inside the physical side. Inside the link layer the framer's rows pass
  through gys_fec's encoder to the physical side, the physical side's rows through its
  decoder to gys_rx_check, which also takes the decoder's verdicts; with FEC off both paths
  pass through gys_fec with no register.
* Management side to the others: the applied tuning values (QoS, packer and credit in the core
  domain; replay and lanes in the lane domain), the link controls and the error injections
  (the FEC symbol-error injection, a pulse with its fields, to gys_fec in the link layer). The
  receive mode (RX_CTRL.CUT_THROUGH, a link-reset field) leaves gys_regs twice: ``rx_mode``
  (``gys_pkg::rx_mode_e``, lane domain) to gys_rx_check's ``i_rx_mode`` in the link layer and
  ``cut_thru`` (core domain) to gys_rx_buf's ``i_cut_thru`` in the fabric side. The core value
  is the lane value as latched at the link reset, crossed inside gys_regs (register unit page,
  receive mode), so the two units always run one mode; each changes only during its domain's
  link reset (the core value also in the two core cycles after it, when no entry can arrive).
* Others to the management side: the core status, core trace context and core events from the
  fabric side; outstanding flits, ACK round trip, both ACKs and the link layer's lane events from
  the link layer; training state, widths, maps, failed lanes, lock states, the FEC mode and offers
  and the physical side's lane events from the physical side; the failed-lane reports each way
  between gys_train and the sideband's FIFOs.

Status and event gathering
--------------------------

Each sub-block gathers its own units' events into the domain's event struct of ``gys_evt_pkg`` and
leaves the fields of other sub-blocks zero: the fabric side fills the core struct except the
sideband's fields, the link layer and the physical side each fill their part of the lane struct (the
FEC events come from the link layer, whose ``gys_c2c_link`` moves the decoder's corrected-symbol
counts from logical to physical lanes with the receive map). ``gys_c2c_mgmt`` fills in the
sideband's core events and merges the two lane halves with an OR (an assertion checks that the
halves never overlap); the merged structs go to gys_regs (interrupt causes) and gys_dbg (counters,
trace). The core status and the core trace context come whole from the fabric side; the lane status
and the lane trace context are built in ``gys_c2c_mgmt`` from the link layer's and the physical
side's signals. Fields of absent VCs and lanes stay zero.

Flops outside the units
-----------------------

* ``gys_c2c_link``: ``far_ack_r``, the far end's last cumulative ACK (trace context), link reset.
* ``gys_c2c_mgmt``: ``rtt_last_r``, the last ACK round trip (lane status), and
  ``sb_param_lane_r``, this end's sideband parameters ahead of their crossing; lane block reset.

Assertions
----------

========================  ======================  ================================================
Assertion                 Module                  Checks
========================  ======================  ================================================
``a_c2l_flit_rows``       ``gys_c2c``             a last row every flit into the row FIFO
``a_l2c_never_full``      ``gys_c2c``             the slot FIFO never refuses an entry (sized for
                                                  one fault per round trip: in cut-through at
                                                  TESTCHIP a second fault within a round trip
                                                  can fill it, and the assertion fires then;
                                                  cut-through page, "Sizing of the
                                                  lane-to-core FIFO")
``a_rx_mode_agree``       ``gys_c2c``             an entry reaches gys_rx_buf only with the core
                                                  receive mode equal to the lane one
``a_l2c_sf_ctl``          ``gys_c2c``             store-and-forward entries carry no entry
                                                  control
``a_apb_hold``             ``gys_c2c``             APB4 at the pins: an access phase follows a
                                                  setup phase, the transfer holds until PREADY
``a_src_hold``            ``gys_c2c_port_chk``    per VC slave at the pins: a beat offered and
                                                  not taken holds until taken
``a_credit_sent_wait``    ``gys_c2c_fabric``      a control-flit report waits 8 lane cycles at most
``a_tx_flit_rows``        ``gys_c2c_link``        a flit's rows go to the lanes back to back
``a_fail_report_kept``    ``gys_c2c_mgmt``        no failed-lane report lost at its FIFO
``a_far_fail_kept``       ``gys_c2c_mgmt``        no far-end repair request lost at its FIFO
``a_evt_lane_disjoint``   ``gys_c2c_mgmt``        the two halves of the lane events never overlap
========================  ======================  ================================================

The two input-protocol checks are disabled while the block's reset input ``i_rst_n`` or the
port's synchronized domain reset is low: the AXI4-Stream and APB4 masters may end a beat or a
transfer in the cycle ``i_rst_n`` asserts, two to three cycles before the domain's reset (the
units' own reset) arrives, so a check inside a unit, which sees only the synchronized reset,
would reject legal input. ``gys_c2c_port_chk`` holds assertions only.

Size
----

Lines of each file, all and without comment and blank lines (``wc -l`` and
``grep -v '^\s*//' FILE | grep -vc '^\s*$'``): ``gys_c2c.sv`` 683 and 575 (of them about 120
port lines and 80 declarations of the nets between the sub-blocks), ``gys_c2c_fabric.sv`` 392
and 304, ``gys_c2c_link.sv`` 432 and 349, ``gys_c2c_phy.sv`` 317 and 264, ``gys_c2c_mgmt.sv``
579 and 491. The top level before the split was one file of 1,315 and 1,134 lines.
