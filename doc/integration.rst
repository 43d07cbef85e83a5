Integration
===========

Files
-----

``rtl/gys_c2c.f`` lists every source in compile order (packages, common cells, units, top).
Each unit folder has its own list (``rtl/<unit>/<unit>.f``) of the unit's files only;
``rtl/top/top.f`` lists the top level and its four sub-blocks (``gys_c2c_fabric``,
``gys_c2c_link``, ``gys_c2c_phy``, ``gys_c2c_mgmt``; top-level page). The
technology wrappers in ``rtl/common`` (``gys_sync``, ``gys_rst_sync``, ``gys_clk_mux``,
``gys_clk_gate``, ``gys_ram_sp``, ``gys_ram_1r1w``) hold behavioural models; a chip build
replaces their bodies with the library's synchronizer, clock-mux and clock-gate cells and the
memory macros.

Parameters
----------

Set ``NUM_LANES``, ``NUM_VCS``, ``REPLAY_DEPTH``, ``RXBUF_BYTES``, ``TRACE_DEPTH``,
``NUM_COUNTERS`` and ``DESKEW_DEPTH`` to one of the two shipped sets (``gys_cfg_pkg``); the
defaults are SOCKET. ``ROW_W`` and ``NUM_PHY`` are derived and must not be overridden. A set
that breaks the rules fails elaboration.

Clocks and resets
-----------------

* ``i_clk_core`` 500 MHz, ``i_clk_lane`` 390.625 MHz (the PHY's transmit block clock: one
  66-bit block per lane per cycle, no gaps), ``i_phy_rx_clk[n]`` the recovered clock of lane
  *n*, ``i_clk_apb`` 100 MHz. All are asynchronous to each other.
* Function holds with the core clock at 390.625 to 625 MHz and the APB clock at 50 to 200 MHz at
  each end independently, and the two ends' lane clocks up to 200 ppm apart; the targets and
  figures are at 500, 390.625 and 100 MHz.
* ``i_rst_n`` is asynchronous to all clocks; hold it low for at least 16 cycles of the slowest
  clock with every clock running. It is synchronized into each domain inside the block. Wait 16
  APB cycles after ``i_rst_n`` rises before the first register access; an access to the STATUS,
  IRQ, DBG, SB or REMOTE block before the core domain has left its reset may end in PSLVERR.
* The PHY's transmit ready holds the link in reset while it is low on an enabled lane.

Fabric ports
------------

One AXI4-Stream slave and one master per VC, ``ROW_W`` bits of TDATA, TKEEP per byte, TLAST
and a one-bit TUSER that carries poison on the TLAST beat. Messages are 16 to 80 bytes in whole
16-byte groups (protocol page); a malformed message is dropped and counted. Order is kept per
VC.

PHY ports
---------

Per physical lane (``NUM_LANES`` data lanes and one spare, the spare being the highest index):
transmit data and sync header in ``i_clk_lane``; receive data and sync header with receive
valid and signal detect in the lane's recovered clock. The receive words need not be aligned to
block boundaries. Bit 0 of the header is sent first. The PHY keeps each lane's recovered clock
running (on its reference when no signal arrives) while the block is out of reset: a
``PRBS_ERR_CNT`` clearing write completes only once the lane's receive clock has taken the
clear (README, known issues).

Planned with the low-power link state (Low-power link state page; specified, not built):

* ``o_phy_tx_elec_idle[p]`` per physical lane, in ``i_clk_lane``, registered in the same stage
  as ``o_phy_tx_data[p]`` and ``o_phy_tx_hdr[p]``: high asks the PHY to put lane *p*'s
  transmitter into electrical idle from the word of that cycle on; the words given while it is
  high are ignored. It is low outside the low-power state (and in every link reset).
* While electrical idle the PHY keeps ``i_phy_tx_ready[p]`` high (a drop is a transmit-ready
  drop: link reset and sticky flag, as in any state), keeps ``i_phy_rx_clk[p]`` running on its
  reference, and reports ``i_phy_sig_det[p]`` low while no signal arrives; the far end's wake
  is seen as signal detect rising.
* After ``o_phy_tx_elec_idle[p]`` falls the PHY drives a signal again after its wake time; the
  block needs no report of it (the training waits for block lock). The exit time the block
  reaches depends on it (about twice the wake time plus the retrain, Low-power link state page,
  targets).
* ``i_test_en`` (planned top-level input, asynchronous, static in functional use): scan enable
  of the lane-domain transmit clock gates (``gys_clk_gate``, ``i_test_en``); tie low in
  functional use. The chip build's clock-gate cell replaces the behavioural model as for the
  other wrappers; the gated clocks are generated clocks of ``i_clk_lane`` for the SDC.

Sideband pins
-------------

``o_sb_clk`` and ``o_sb_data`` of one die go to ``i_sb_clk`` and ``i_sb_data`` of the other, and
back the same way: four single-ended wires, no termination or phase relation required. Both
outputs come from core-clock flops; the forwarded clock runs at the core clock divided by
2 x ``SB_CTRL[7:0]`` (31.25 MHz at the reset value) and is data, not a clock: it needs no clock
tree and no clock constraint. Both inputs are asynchronous and enter one ``gys_sync`` each:
constrain them as that crossing, with a maximum delay from the pin to the first synchronizer
stage and no hold check (``syn/gys_c2c.sdc``: 500 ps, a quarter of a core period, so that the
two wires' on-die skew stays small against the sampling argument); the outputs are timed as
core-clock outputs. The two wires of a direction
may differ in delay by up to a quarter of a sideband period (a half period is at least 8 ns).
The die-to-die core clocks may differ in frequency and phase. The sideband's unit page gives
the line format and the timing argument.

Synthesis
---------

``make synth`` (outside ``make ci``) synthesizes SOCKET, the default parameters, with the
OpenROAD flow scripts on ASAP7 (``FLOW_HOME``; configuration ``syn/config.mk``: slang front
end, Yosys ``synth -noabc`` then the flow's abc mapping) and stops after the synthesis step. The
RAM wrappers are built with ``GYS_ASAP7_MACROS``: every array over 4,096 bits is tiled onto the
platform's fake RAMs (one-port RAMs for ``gys_ram_sp``, 1R1W register files for
``gys_ram_1r1w``), choosing the macro of least total area; a hold register keeps the read data
between reads, which the macros do not. The macros' simulation models are in
``rtl/common/tech`` and the ``cmn_ram_macro`` bench runs the wrappers in that form. The two
clock-crossing FIFOs keep flop storage (their read is combinational across the crossing), so the
flow's flop-array limit is raised to their size (8,640 bits: the lane-to-core FIFO, 16 words of
540 bits since its words carry the 4-bit entry control of the cut-through slot stream; 8,576
bits in the synthesis runs below, which predate it).

``syn/sta.tcl`` then times the netlist with OpenROAD at the slow corner (WC) against
``syn/gys_c2c.sdc``: the four clock kinds at their frequencies, every domain asynchronous to the
others, the crossings through the common cells bounded by ``set_max_delay
-ignore_clock_latency`` (OpenSTA's form of ``-datapath_only``; first synchronizer stage
``meta_r`` of ``gys_sync``, ``gys_bus_sync`` data register, FIFO and elastic-buffer storage, the
clock mux's enable synchronizers), and 40% of the period outside the block on every port. The
crossing patterns name the cells by instance and register name with any hierarchy in front
(``.*u_c2l_fifo\.mem_r.*``), so they hold whichever sub-block a cell sits in (the instance
tree is on the top-level page); each pattern stops the SDC with an error when it matches no
cell.
Before timing, ``repair_design`` builds the buffer trees of the high-fanout nets (the synthesis
netlist leaves flop outputs with their whole fanout, which placement would buffer); clocks are
ideal and there are no wires, so the slack is the logic depth against the period, not a
sign-off. ``syn/report.sh`` prints the worst slack per clock, the worst endpoints, and the cell,
flop and macro counts.

Measured (SOCKET, the whole block, WC, before placement, ``make synth``, on the RTL before the
FEC mode: the FEC unit and its wiring are not in this run): worst setup slack 201.3 ps in the
core domain (a register-to-register path inside gys_dbg's trace capture), 577.7 ps in the lane
domain (the far-end failure FIFO into gys_train's lane-state generation), 926.3 ps in the receive
domains, 1080.8 ps in the APB domain, no negative slack (280.7 ps before the fanout buffers);
1,206,351 cells (1,319,502 with the fanout buffers), 172,903 flops, 50 RAM macros. The flow's
synthesis step took 1 h 48 min wall (5,482 s of CPU) on the shared machine, most of it in abc;
the timing and the per-unit pass then ran side by side.

Measured on this release's RTL (SOCKET, the FEC mode and cut-through in, ``make synth``, WC,
before placement): worst setup slack 118.9 ps in the core domain (a register-to-register path
inside gys_dbg's trace capture; 212.3 ps before the fanout buffers), TNS 0; 496.6 ps in the lane
domain (the far-end failure FIFO into ``gys_train``'s lane-state generation), 926.3 ps in the
receive domains, 1018.4 ps in the APB domain; 1,476,213 cells (1,618,125 with the fanout
buffers), 191,854 flops, 62 RAM macros, 221,203.0 um2. The flow's synthesis step took 48 min
wall (2,923 s of CPU, 5.1 GB), on the shared machine beside a layout and the test suite. The
receive buffer's router (``gys_rx_buf_route``), whose grant check was the failing path of an
earlier RTL (a registered slot tag to the remaining grant, about 50 cell levels, -91.8 ps), has
on the same netlist (a timing run of it with the steps of ``syn/sta.tcl``, its worst path to each
register group) +371.5 ps from the slot tags at worst (to the tentative counts), +406.1 ps to the
grant check's register, +551.6 ps to the stored counts and +836.5 ps to the received counts: the
check of the next entry is chosen from counts worked out a cycle ahead (unit page, Ingress
pipeline), so no wide add follows the entry's decision.

Not run at SOCKET: floorplan, placement, clock tree, routing, hold analysis (the fast corner BC
is configured but not timed); the layout of TESTCHIP, unit by unit, is below.

Where the flops are
~~~~~~~~~~~~~~~~~~~

``syn/report.sh`` ends with a table per unit. Its cells and flops come from a second, quick
Yosys pass (``syn/hier_stat.tcl``) on the flow's elaborated design of the same run: the units'
modules keep their hierarchy, everything else is flattened into them, and Yosys's coarse and
fine synthesis runs without abc, so the cells are Yosys's generic gates (one per gate or flop
bit), not ASAP7 cells. The pass also lists every flop register with its bits
(``hier_flops.txt``) and every inferred array with its ports (``hier_mems.txt``). The last
column counts the flow's own netlist flops by instance name (each flop keeps its register's
hierarchical name).

SOCKET, measured with ``make synth`` on the RTL before the FEC mode (the run above): 173,239 flop
bits in the hierarchical pass, 172,853 flops of the flow's netlist found by instance name and
172,903 in the flow's own count; the flow flattens the whole block first and so removes a few
more constant and duplicate flops across unit boundaries (most in gys_dbg and gys_rx_check). Per
unit, hierarchical pass and netlist: gys_rx_buf 41,604 / 41,552, gys_tx_qos 32,008 / 31,984,
gys_dbg 21,517 / 21,410, gys_pcs (9 instances) 18,252 / 18,252, the row and failure FIFOs
(``gys_async_fifo``, 4 instances) 12,892 / 12,881, gys_mlane 11,040 / 11,008, gys_replay
10,253 / 10,248, gys_flit_pack 7,660 / 7,660, gys_regs 7,124 / 7,096, gys_rx_check 5,472 /
5,217, gys_credit 1,633 / 1,633, gys_sb 1,554 / 1,549, gys_train 1,502 / 1,502, top level 728
/ 861. The table below gives where they are (bits of the hierarchical pass; with the FEC mode the
lane-event FIFO of gys_dbg grows to 3,664 bits and its capture FIFO shrinks to 4,020, as the
debug unit page says).

SOCKET with the FEC mode (``make synth``, the RTL before the cut-through ports; the core clock
misses, README known issues): 184,163 flop bits in the hierarchical pass, 183,774 netlist flops
found by instance name, 183,836 in the flow's count, 62 RAM macros. The units that changed:
gys_dbg 22,475 / 22,368, gys_regs 7,346 / 7,318, gys_rx_check 5,474 / 5,219, gys_train 1,518 /
1,518, gys_sb 1,559 / 1,554, gys_flit_pack 7,661 / 7,661, and the top level 10,448 / 10,579:
``gys_fec`` sits inside the lane-domain link layer, which the pass flattens into the top
level (its decoder buffer and syndrome pipeline on the 512-bit row are most of the 9,720 bits
added there, and its buffer's RAM is the twelve new macros). The table below is of the run
before the FEC mode.

==================  =========  ===========  ========  ==============================================
Unit                Instances  Cells        Flops     Where the flops are (bits)
==================  =========  ===========  ========  ==============================================
gys_rx_buf          1          208,450      41,604    per-VC reassembly buffers 8 x 2,080 (16
                                                      records of 130 bits), staging FIFOs 8 x 1,040
                                                      and staging registers 8 x 520, egress beats
                                                      8 x 512, free-page lists 4 x 896, bank read
                                                      holds 4 x 520
gys_tx_qos          1          98,941       31,998    per-VC message queues 8 x 3,205 (5 messages of
                                                      641 bits), beat assembly 8 x 512, message
                                                      output 1,280
gys_dbg             1          88,305       21,517    trace capture FIFO 4,060, lane-event crossing
                                                      FIFO 2,896, 64 counters of 48 bits and their
                                                      snapshot 2 x 3,072, counter pipeline 1,024,
                                                      drain FIFOs 1,504, histogram 512
gys_pcs             9          65,556       18,252    per lane 2,028: elastic buffer 1,072, transmit
                                                      and receive 66-bit words, scrambler,
                                                      descrambler and PRBS states
gys_async_fifo      4          24,867       12,828    lane-to-core FIFO 8,576 (16 x 536),
                                                      core-to-lane FIFO 4,104 (8 x 513), two small
                                                      lane-failure FIFOs
gys_mlane           1          48,137       11,076    deskew FIFOs 8 x 1,040 (16 blocks of 65 bits),
                                                      block and row registers
gys_replay          1          33,812       10,253    staging FIFO 4,096 (8 x 512), output FIFO
                                                      2,048, first-send times 1,024 (64 x 16), row
                                                      pipeline 5 x 512, replay-RAM read hold 512
gys_flit_pack       1          50,281       7,660     two flit buffers 3,840 (2 x 15 slots of 128
                                                      bits), placement stages 2 x 1,280, 1,024
gys_regs            1          16,361       7,111     tuning values, shadow and applied (the
                                                      time-slot table twice 512), their core-domain
                                                      crossing 2 x 1,073
gys_rx_check        1          22,005       5,472     two flit hold buffers 3,904 (2 x 2,048 less
                                                      constant bits), slot output 512
gys_credit          1          18,985       1,632     per-VC counters
gys_sb              1          6,410        1,417     window and retry buffers, packet registers
gys_train           1          11,028       1,203     per-lane trackers and timers
(top level)         --         862          728       credit and parameter crossings
==================  =========  ===========  ========  ==============================================

About two thirds of the flops are storage arrays (FIFOs, queues, buffers), the rest pipeline
and control registers, most of them 512 bits wide (one row of eight lanes). Only two arrays are
over 4,096 bits, and both stay in flops by design:

* ``u_l2c_fifo`` (8,576 bits) and ``u_c2l_fifo`` (4,104 bits), the ``gys_async_fifo`` row
  crossings between the lane and core domains. Their read is first-word fall-through across the
  crossing (the head word is on ``o_rd_data`` as soon as the synchronized write pointer shows
  it). The platform's 1R1W register files have separate read and write clocks, but their read is
  synchronous: a RAM form needs a prefetch register and adds a read cycle on both directions of
  the message path, whose idle latency is 56 of at most 60 core cycles (README, Measured
  results). ``SYNTH_MEMORY_MAX_BITS`` (``syn/asap7.mk``) is raised to 8,640 for these two (the
  lane-to-core FIFO's words now carry the 4-bit entry control: 16 x 540 bits; 8,576 in the
  measured run).

Every other array is at most 4,096 bits, which the RAM wrappers keep in flops as well (their
macro threshold); moving any of them to a macro would also change its access pattern:

* read combinationally, first-word fall-through, with the head used in the cycle it appears:
  the ``gys_fifo`` instances (deskew, staging, free lists, trace capture, drain, replay staging
  and output), the per-VC message queues of ``gys_tx_qos`` and the elastic buffers of
  ``gys_pcs`` (written in the lane's receive clock, read in the lane clock);
* several ports: each reassembly buffer of ``gys_rx_buf`` takes a page of up to four records in
  one cycle and reads a window of them at once; the hold buffers of ``gys_rx_check`` have two
  read ports; the packer's flit buffers are written slot by slot and read whole;
* every entry at once: the event counters of ``gys_dbg`` (each may count in every cycle; the
  snapshot copies them all in one cycle) and the tuning tables of ``gys_regs`` (applied
  together).

No array was moved to a RAM wrapper: none over 4,096 bits has an access pattern that fits one.

``make synth SYN_CONFIG=TESTCHIP`` runs the same steps at the TESTCHIP parameters: the
Makefile passes the overrides of ``CFG_TESTCHIP`` to the flow as ``VERILOG_TOP_PARAMS`` ("NAME
VALUE" pairs, applied by the slang front end) in the flow variant ``testchip``, beside SOCKET's
``base``. ``make synth-netlist`` stops after the flow's synthesis step (the netlist of the
gate-level checks). Measured (``make synth SYN_CONFIG=TESTCHIP``, WC, before placement):
357,274 cells (394,533 with the fanout buffers), 60,893 flops, 16 RAM macros; worst setup slack
320.8 ps in the core domain (the packer's placement stage), 786.4 ps in the lane domain, 926.3 ps
in the receive domains, 1115.5 ps in the APB domain, no negative slack (495.7 ps before the
fanout buffers). The hierarchical pass counts 63,409 flop bits (60,877 flops in the flow's
netlist).

Gate level
----------

``make gl`` (``dv/gl/run_gl``, outside ``make ci``) checks the synthesized TESTCHIP netlist:

1. ``make synth-netlist SYN_CONFIG=TESTCHIP``: the flow's synthesis of the whole block at the
   TESTCHIP parameters. The flow's make synthesizes again only when a source is newer than its
   netlist, so an unchanged design reuses it.
2. The top-level bench ``dv/top/c2c`` on the netlist, in Verilator (``--timing --x-initial
   unique``, every flop and RAM word random at start, as in ``make test``), built with
   ``GYS_GL`` defined. Verilator does not read the netlist with the platform's cell models
   (357,000 instances of cells built from primitive tables with timing checks): Yosys first
   writes it flat, every standard cell replaced by the function of its Liberty file
   (``dv/gl/gl_flat.tcl``: ``read_liberty -ignore_miss_func`` of the platform's RVT Liberty
   files, ``flatten``, ``opt_clean -purge``, ``write_verilog``), so that Verilator reads plain
   assignments and one register per flop. The fake RAM macros have no function in their
   Liberty files and stay instances, of the project's models; a standard cell without a
   function (a clock gate, which the flow does not use) would be left as an undefined module,
   and the script fails on it. Each flop's output pin keeps its name (``<flop>.QN`` or
   ``<flop>.Q``) for the probes; every other name of a net goes. The flat netlist is written
   once per netlist. Both ends are ``dv/gl/gys_c2c.sv``: the RTL's parameter and port list
   around the netlist (its module renamed ``gys_c2c_netlist``). Yosys keeps the port names
   and writes a packed array port as one vector of the same bits in the same order, so every
   port connects straight; any parameter set other than TESTCHIP's fails elaboration. The
   bench's probes of internal registers (link up, the credit counters, the replay and CRC
   event pulses, the acknowledged and next SEQ) read the netlist's flops that hold them:
   ``dv/gl/c2c_end_gl_probes.svh`` names each register, and ``dv/gl/gl_probes`` writes one
   assignment per bit from the flops of the netlist, failing when a bit has no flop. The
   lane-repair probes are tied off and the tuning forces are left out, so only tests that need
   neither run at gate level. Test ``linkup``: link up from reset with random skew per lane,
   one inverted pair per direction and the ends 200 ppm apart, then 40 random messages each
   way, checked by the reference model (each delivered once and in order, the credit balance,
   no NACK, replay or duplicate). Each step (flattening, verilating, C++ compile, run) is
   bounded by ``GL_STEP_LIMIT`` seconds of wall time (default 5,400), and the script prints
   the wall and CPU time of each.
3. Reset from X: ``dv/gl/tb_gl_reset.sv`` in Icarus, which starts every flop and RAM word at
   X. The block reset is held 16 APB cycles with every input idle, then released; from then on
   each group of control outputs is sampled at every edge of its clock and must be known from
   at most 10 cycles of that clock after the release of ``i_rst_n`` (the 2 cycles of the reset
   synchronizer and 8 more) to the end of the run (2,000 core cycles). Groups: core domain
   ``o_s_axis_tready``, ``o_m_axis_tvalid``, ``o_axi_awvalid`` with ``o_axi_wvalid``,
   ``o_axi_bready``, the three interrupts, the sideband outputs; lane domain the PHY
   transmit headers and data; APB domain ``PREADY`` and ``PSLVERR``. The bench prints the cycle
   from which each group stayed known.

Cell models: for Verilator the platform's Liberty files (``lib/NLDM``, RVT, typical corner; the
functions are the same at every corner), for Icarus its standard-cell models (``*RVT*.v``) and
``empty.v``, read from ``FLOW_HOME``; the platform has none of its fake RAMs, whose models are
the project's (``rtl/common/tech``). ``make gl`` fails when a tool, the netlist, a probe flop, a
build, a time-out or either check fails.

Why not the cell models in Verilator: the earlier form of the ``c2c`` check read the netlist
with the platform's ``*RVT*.v`` (primitive tables, ``specify`` blocks, one module instance per
cell) and its build did not finish on the loaded machine. The flat form was checked on a small
netlist of the same cells (a NAND, an inverter and a flop named as the flow names them): the
flop became one register, its ``QN`` wire kept its name, a reference from outside the netlist to
that wire in Verilator read the flop's value, and an unmapped cell failed the script.

The bench's latency-stage probes (``c2c_lat_stages`` in ``tb_c2c``) read RTL signals and are
left out when ``GYS_GL`` is defined; the latency test does not run at gate level.

Measured (``make gl``) on this release's RTL, on the shared machine (a layout and the test suite
beside it, the run under ``nice``):

* ``make synth-netlist SYN_CONFIG=TESTCHIP``: the flow's Yosys step 15 min wall, 985 s of CPU,
  1.9 GB. 481,312 cells, 70,043.3 um2 (16 RAM macros, ``fakeram7_128x64``), 69,918 flops
  (``DFFHQx4``; 12 on the falling edge, ``DFFLQx4``, in the select synchronizers of the clock
  muxes).
* Flat netlist (``dv/gl/gl_flat.tcl``): 158 s wall, 177 s of CPU.
* ``gl_reset`` (``dv/gl/run_gl reset``): every group of control outputs known from the first
  edge of its clock after the reset release (already during the reset) to the end: passed.
* ``c2c`` (``dv/gl/run_gl c2c``, ``JOBS=3``): verilating 577 s wall (577 s of CPU), the
  C++ compile 1,117 s wall (2,227 s of CPU), then the ``linkup`` test on seed 1 in 6 s: link up
  after 333 lane cycles, 40 and 40 messages delivered both ways and checked by the reference
  model, the credit balance held: passed. The whole ``make gl`` took 55 minutes.

Layout
------

``make pnr`` (outside ``make ci``; ``syn/pnr.sh``) lays out TESTCHIP, the smallest shipped
configuration, with the stock OpenROAD flow on ASAP7 through its final step. Synthesized whole
with the flow's synthesis step (``syn/pnr.mk`` with ``GYS_UNIT=gys_c2c``, the top parameters
through the flow's ``VERILOG_TOP_PARAMS``), TESTCHIP has 362,034 cells (an RTL before the
registered credit loop and message ready; 357,274 cells, 54,854 um2 and 16 RAM macros for an
earlier one), past the 40,000 cells up to which the block is laid out whole, so it is laid out unit
by unit: one configuration (``syn/pnr.mk``; ``GYS_UNIT`` names the unit, each at the parameters
the TESTCHIP top gives it) and one SDC (``syn/pnr_unit.sdc``). ``gys_pcs`` is laid out once
(one lane); the top level's glue (the two row FIFOs with their first-word fall-through read
across the crossing, the reset synchronizers, the credit and failure crossings of
``gys_c2c_fabric`` and ``gys_c2c_mgmt``) is in no unit and is not laid out or timed with wires.

Settings: core utilisation 40 %, placement density 0.60, RAM macro halo 2 um, hold repair margin 10
ps (30 ps for ``gys_pcs``, 20 ps for ``gys_sb``; the reasons in ``syn/pnr.mk``), the repair's buffer
cap at 30 % of the unit's cells in the clock-tree and global-route steps (``syn/pnr_repair.tcl``;
the tool's own is a fifth, past which ``gys_pcs`` goes), slow corner WC for the flow's optimization
and both WC and BC defined, ``NUM_CORES=2`` per layout and at most two layouts at a time.
``syn/pnr_unit.sdc`` gives each unit the clocks it has (core 2,000 ps; lane and receive 2,560 ps;
APB 10,000 ps), the crossings of the block's SDC, and an input or output delay on every port, with
the share of the period given to the other side and its reason in a comment: 50 % between two units
by default, 40 % at a port of the block, 25 % at a reset input, and shares by connection where one
side is a register and the other goes on through logic (a registered driver 15 % / 85 %, the
register bus 35 % / 65 %, events 30 % / 70 %, the QoS tuning values 35 % / 65 %, the credit loop
between ``gys_credit`` and ``gys_tx_qos``). Every delay of a port between units, maximum and
minimum, is taken from the clock's arrival at a register of the unit (``-reference_pin``): the
neighbour's registers sit on the same balanced core or lane tree, so the clock insertion delay
counts once on each side of a joined path, at each corner, and the two shares add up to the period.
The minimum delays time hold at the ports: 30 ps at a unit input (a register's clock-to-output,
about 50 ps for a DFFHQx4 at BC), zero at a unit output (the neighbour's clock plus the
uncertainty); at a port of the block (and in ``syn/gys_c2c.sdc``) 100 ps at an input (the far
register's clock-to-output and wire) and minus 100 ps at an output (the far register's hold and the
skew between the two blocks' trees), from the pin's clock, one figure (5 % of the core period) for
the ports of every clock, since neither scales with the period. ``syn/pnr_sta.tcl`` reports each
unit's clock insertion delays at both corners.

After the flow, ``syn/pnr_sta.tcl`` times each routed unit again against the unit SDC with the
parasitics the flow extracted from the detailed routing and propagated clocks, at WC and BC,
and counts cells, area, utilisation and unrouted nets; ``syn/pnr_report.sh`` prints per unit
those figures, the setup and hold WNS and TNS at each corner and the router's DRC count, and
fails on a missing report, section or figure, an unparsed line, or a unit that does not pass
(every net routed, no DRC violation, no negative setup or hold slack at either corner).
``PNR_UNITS`` picks units, ``PNR_STEP=report`` prints the summary of earlier runs.

Units at TESTCHIP, synthesized by the flow (cells and area from its synthesis report; the rows
marked * are of an earlier RTL, the others of this release's):

==================  ========  ==========  ======
unit                cells     area um2    macros
==================  ========  ==========  ======
gys_tx_qos          46,273    6,620.1     0
gys_flit_pack *     61,269    7,894.7     0
gys_replay          35,009    5,517.7     2
gys_credit *        4,031     536.4       0
gys_rx_check *      26,674    3,887.1     0
gys_rx_buf          38,918    9,470.5     12
gys_mlane           10,375    1,429.2     0
gys_pcs             13,090    1,820.9     0
gys_train           3,568     497.0       0
gys_sb              8,574     1,230.3     0
gys_dbg             59,192    9,068.3     2
gys_fec             68,478    9,414.5     0
gys_regs            17,826    2,544.3     0
==================  ========  ==========  ======

Layout results (``make pnr``, after detailed route, extracted parasitics), each on the RTL and
unit SDC of this release (hold at every port, the port delays from the clock's arrival at a
register, 100 ps at the block's ports) and the flow settings above:

============  ======  ==========  =====  ==============  ==============  ===  ========  ======
unit          cells   area um2    util   setup WNS ps    hold WNS ps     DRC  unrouted  result
                                         WC / BC         WC / BC
============  ======  ==========  =====  ==============  ==============  ===  ========  ======
gys_credit    4,270   577.4       42.6%  24.4 / 171.7    35.4 / 6.4      0    0         pass
gys_train     4,107   554.0       45.4%  172.9 / 262.0   37.8 / 5.8      0    0         pass
gys_mlane     12,433  1,655.4     45.5%  106.3 / 619.7   48.4 / 9.2      0    0         pass
gys_rx_check  31,779  4,584.8     44.4%  150.5 / 259.4   57.3 / 7.9      0    0         pass
gys_pcs       16,203  2,134.8     47.1%  500.6 / 896.4   87.3 / 26.9     0    0         pass
gys_regs      19,123  2,749.2     43.3%  65.8 / 208.5    33.6 / 5.3      0    0         pass
gys_sb        10,846  1,454.0     47.4%  141.5 / 257.2   52.8 / 10.9     0    0         pass
gys_rx_buf    49,574  10,691.0    44.3%  97.5 / 265.0    68.5 / 9.0      0    0         pass
============  ======  ==========  =====  ==============  ==============  ===  ========  ======

Cells are the standard cells after the flow (buffers and clock tree included, taps and fillers
not); area includes the taps; TNS is 0 wherever WNS is positive. Clock insertion delays
(``syn/pnr_sta.tcl``, section ``latency``): ``gys_credit`` 134 to 158 ps at WC and 67 to 82 ps
at BC; ``gys_train`` 125 to 152 ps and 64 to 76 ps; ``gys_mlane`` 151 to 190 ps and 85 to 103
ps; ``gys_rx_check`` 184 to 237 ps and 110 to 141 ps; ``gys_regs`` 124 to 192 ps and 71 to 107
ps; ``gys_sb`` 148 to 173 ps and 82 to 97 ps; ``gys_rx_buf`` 199 to 342 ps and 132 to 216 ps;
``gys_pcs`` at the rising edges 236 to 280 ps
(lane clock) and 239 to 275 ps (receive clock) at WC, 131 to 154 ps and 127 to 149 ps at BC, at
the falling edges up to 668 ps at WC. Wall time on the shared 8-core machine, two cores a
layout unless said, several layouts, the syntheses and the test suite beside them (load average
4 to 19): ``gys_train`` 23 minutes and ``gys_mlane`` 46 minutes at two threads, ``gys_credit``
39 minutes, ``gys_pcs`` 1 h 43 min, ``gys_regs`` 2 h 12 min; ``gys_rx_check``'s detailed routing
1 h 40 min at three threads (10.7 GB), ``gys_sb``'s 26 minutes at three threads (4.1 GB),
``gys_rx_buf``'s 38 minutes at four threads (16.5 GB; its whole layout about 1 h 30 min, its
clock-tree step inserting 11,174 hold buffers at the unit's 20 ps hold margin, ``syn/pnr.mk``).
An earlier detailed routing of ``gys_rx_buf`` at five threads beside the SOCKET synthesis was
stopped by the machine's memory limit at 14.7 GB.

``gys_sb``'s sideband data output is a register straight to the block's pin, against the pin's
minimum output delay (100 ps after the edge, with the 50 ps uncertainty): its hold repair margin
is 20 ps (``syn/pnr.mk``); at 10 ps its BC hold after routing was -1.7 ps, at 30 ps its
clock-tree step stops at the buffer cap (2,770 hold buffers).

Not signed off, each stopped for the machine's time or memory (a detailed routing of these units
takes 9 to over 14 GB and one to several hours at two threads, beside the other layouts); the
flow's own estimate after global routing (WC, global-route parasitics, after its repair) is
given where the run got there:

==============  ============================================  ======================
unit            furthest step                                 after global routing
==============  ============================================  ======================
gys_replay      detailed routing, pass 2: 316 violations      +214.3 ps, hold met
gys_tx_qos      detailed routing, initial pass (9.5 GB)       +105.9 ps, hold met
gys_dbg         detailed routing, pin access                  +49.8 ps, hold met
gys_fec         global routing (clock tree: +21.6 ps, TNS 0)  --
gys_flit_pack   not started on this release's RTL             --
==============  ============================================  ======================

``gys_replay``'s detailed routing ran 2 h 32 min at two threads to that point (11.1 GB; 7,371
violations after the initial pass, 677 after the first, 316 after the second). ``gys_rx_buf``'s
receive-mode input ``i_cut_thru`` is a register of ``gys_regs_apply`` and has the 15 % share of a
registered driver in the unit SDC (at the default 50 % every path from it failed at placement,
-393 ps). ``gys_fec`` (68,478 cells and 9,414.5 um2
from the flow's synthesis, no macro) meets setup after placement (+45.4 ps) and after the clock
tree (+21.6 ps, hold repaired); its transmit-up input, a register of ``gys_train`` that gates the
transmit valid of the pass, has the registered driver's share (at the default 50 % that path
failed by 297 ps after the clock tree). With a 20 ps hold margin the clock-tree step of
``gys_replay``, ``gys_rx_check`` and ``gys_dbg`` stops at the repair's buffer cap (hold
endpoints above a fifth of the cells); the 10 ps margin of ``syn/pnr.mk`` clears it. Before
placement (the flow's synthesis, WC, fanout buffered, no wires, an earlier unit SDC without hold
at the ports and with the packer's ready at 50 % of the period at ``gys_tx_qos``)
``gys_flit_pack`` has +107.2 ps (68,052 cells) on the credit loop and the registered message
ready.
