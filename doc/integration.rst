Integration
===========

Files
-----

``rtl/gys_c2c.f`` lists every source in compile order (packages, common cells, units, top).
Each unit folder has its own list (``rtl/<unit>/<unit>.f``) of the unit's files only. The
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
* ``i_rst_n`` is asynchronous to all clocks; hold it low for at least 16 cycles of the slowest
  clock with every clock running. It is synchronized into each domain inside the block.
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
block boundaries. Bit 0 of the header is sent first.

Sideband pins
-------------

``o_sb_clk`` and ``o_sb_data`` of one die go to ``i_sb_clk`` and ``i_sb_data`` of the other, and
back the same way: four single-ended wires, no termination or phase relation required. Both
outputs come from core-clock flops; the forwarded clock runs at the core clock divided by
2 x ``SB_CTRL[7:0]`` (31.25 MHz at the reset value) and is data, not a clock: it needs no clock
tree and no clock constraint. Both inputs are asynchronous and enter one ``gys_sync`` each:
constrain them as false paths to the first synchronizer stage. The two wires of a direction
may differ in delay by up to a quarter of a sideband period (a half period is at least 8 ns).
The die-to-die core clocks may differ in frequency and phase. The sideband's unit page gives
the line format and the timing argument.

Not yet built
-------------

Every unit is part of the block: gys_regs answers the APB port, gys_dbg the DBG block and the
trace port, gys_sb the SB block and the REMOTE window.
