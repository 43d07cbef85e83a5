Common cells
============

The common cells are the only place where Geyser-C2C crosses a clock or reset domain, stores
more than 4,096 bits, gates or multiplexes a clock, or arbitrates round-robin. Every other unit
instantiates them by name; the file list ``rtl/common/common.f`` lists them in compile order.

General rules
-------------

* All flops use a synchronous active-low reset, except the chain inside ``gys_rst_sync`` (whose
  data input is the reset) and the cells without a reset port (RAMs, clock gate).
* Every clock or reset crossing goes through ``gys_sync``, ``gys_rst_sync``,
  ``gys_pulse_sync``, ``gys_bus_sync`` or ``gys_async_fifo``. ``gys_sync`` carries levels and
  gray codes only; a multi-bit value that is not a gray code crosses with ``gys_bus_sync`` or
  ``gys_async_fifo``.
* The technology wrappers (``gys_sync``, ``gys_clk_mux``, ``gys_clk_gate``, ``gys_ram_sp``,
  ``gys_ram_1r1w``) hold behavioural models. A chip build replaces each body with the library
  cell or macro of the same function; the ports and the timing seen at the ports stay as
  described here.
* Each clock domain of a block takes its reset from the block reset through its own
  ``gys_rst_sync``. Domains therefore enter and leave reset a few cycles apart. The crossing
  cells are safe when a side leaves reset early (described per cell). While a block reset is
  entered, the side still running may see the other side return to its reset state for a few
  cycles before its own reset arrives; the users on both sides are under the same block reset.
* Power-up in simulation: the chain of ``gys_rst_sync`` powers up with random contents, so its
  output is undefined until the low block reset has passed through it (``STAGES`` edges). Logic
  in the domain runs on its power-up state meanwhile, which is harmless in silicon but trips
  assertions in a simulation that starts from random values. Testbenches hold the domain's
  reset low until then (the unit testbenches of the crossing cells AND the synchronized reset
  with a power-on term that is low for the first ``STAGES + 1`` edges of each clock).
* Assertions are at the end of each cell inside ```ifndef SYNTHESIS``. Cells without a reset
  start their checks at the second clock edge.

gys_sync
--------

Function
   ``STAGES``-flop level synchronizer, one chain per bit, bits independent of each other. The
   first flop samples the asynchronous input and may go metastable; the others give it
   ``STAGES - 1`` cycles to resolve.

Parameters
   ``WIDTH`` (1), ``STAGES`` (2, at least 2, checked), ``RESET_VAL`` (``'0``, width ``WIDTH``).

Ports

   ============ ====== ============ ==========================================
   Port         Dir    Width        Description
   ============ ====== ============ ==========================================
   ``i_clk``    in     1            destination clock
   ``i_rst_n``  in     1            synchronous reset, loads ``RESET_VAL``
   ``i_d``      in     ``WIDTH``    input from any clock domain
   ``o_q``      out    ``WIDTH``    synchronized output
   ============ ====== ============ ==========================================

Latency
   ``o_q`` shows a stable input after ``STAGES`` edges of ``i_clk``, plus up to one edge of
   sampling uncertainty.

Handshakes
   None.

Hazards and usage rules
   Use only for levels that stay stable for several destination cycles, or for gray-coded
   values in which one bit changes between samples. Two bits that change together may arrive one
   cycle apart. The reset input may be tied high where the chain must not be reset.

gys_rst_sync
------------

Function
   Brings the block reset level into one clock domain: ``o_rst_n`` follows ``i_rst_n`` through a
   ``STAGES``-flop ``gys_sync`` chain, so both assertion and release of ``o_rst_n`` are
   synchronous to ``i_clk``. The chain is not reset itself: resetting every stage with the
   asynchronous level would bring that level to the last stage without synchronization.

Parameters
   ``STAGES`` (2, at least 2, checked).

Ports

   ============ ====== ====== ==============================================
   Port         Dir    Width  Description
   ============ ====== ====== ==============================================
   ``i_clk``    in     1      clock of the destination domain
   ``i_rst_n``  in     1      block reset level, any domain, active low
   ``o_rst_n``  out    1      synchronized reset, active low
   ============ ====== ====== ==============================================

Latency
   ``STAGES`` cycles for both edges, plus up to one cycle of sampling uncertainty.

Usage rules
   ``i_clk`` runs while ``i_rst_n`` is low. ``i_rst_n`` is held low for at least ``STAGES``
   cycles of the slowest clock that uses it; this also makes every pair of domains reset by it
   be in reset together for a while. From power-up, ``o_rst_n`` is undefined until ``STAGES``
   edges with a low input have passed (see General rules).

gys_pulse_sync
--------------

Function
   Pulse crossing by a request toggle with a returned acknowledge. An accepted single-cycle
   ``i_src_pulse`` flips the source toggle; the toggle crosses through ``gys_sync`` and each
   change gives one single-cycle ``o_dst_pulse``. The destination copy of the toggle crosses back
   as the acknowledge.

Parameters
   ``STAGES`` (2, at least 2, checked).

Ports

   ================ ====== ====== ==========================================
   Port             Dir    Width  Description
   ================ ====== ====== ==========================================
   ``i_src_clk``    in     1      source clock
   ``i_src_rst_n``  in     1      source reset
   ``i_src_pulse``  in     1      single-cycle pulse
   ``o_src_busy``   out    1      a pulse is in flight
   ``i_dst_clk``    in     1      destination clock
   ``i_dst_rst_n``  in     1      destination reset
   ``o_dst_pulse``  out    1      single-cycle pulse, registered
   ================ ====== ====== ==========================================

Latency
   ``o_dst_pulse`` rises ``STAGES + 1`` destination edges after the source edge that accepted
   the pulse (3 for ``STAGES`` 2), plus up to one edge of sampling. ``o_src_busy`` rises in the
   cycle after the pulse and stays high for ``STAGES + 1`` destination cycles plus ``STAGES``
   source cycles (each plus sampling).

Handshakes
   The source pulses only while ``o_src_busy`` is low. A pulse while busy is dropped and flagged
   by an assertion.

Hazards and usage rules
   Both resets come from one block reset through ``gys_rst_sync``. A pulse accepted after the
   source leaves reset but before the destination does is delivered when the destination leaves
   reset. While a reset is entered with the toggle set, the source toggle returning to zero may
   give one extra ``o_dst_pulse`` before the destination's own reset arrives.

gys_bus_sync
------------

Function
   Request/acknowledge crossing of a ``WIDTH``-bit word with a two-phase (toggle) handshake. A
   source transfer loads the word into a source register and flips the request toggle. When the
   synchronized toggle changes, the destination loads the source register, which has been
   stable since the transfer, and shows ``o_dst_valid`` for one cycle. ``o_dst_data`` holds
   until the next transfer. The destination register is reset by the destination reset to
   ``RESET_VAL``: after a destination reset, ``o_dst_data`` is that value until the first
   transfer after it, so a snapshot user whose destination takes a reset of its own (a link
   reset of the lane domain, which ends before the core domain's and before the first transfer
   after it has crossed) never reads a value from before the reset. The acknowledge toggle
   returns to the source and raises
   ``o_src_ready`` again. A source that offers every cycle gets a fresh value across every round
   trip, which is the snapshot use (counters, status words).

Parameters
   ``WIDTH`` (8), ``STAGES`` (2, at least 2, checked), ``RESET_VAL`` (0: the destination
   data after a destination reset).

Ports

   ================ ====== ========== ==========================================
   Port             Dir    Width      Description
   ================ ====== ========== ==========================================
   ``i_src_clk``    in     1          source clock
   ``i_src_rst_n``  in     1          source reset
   ``i_src_valid``  in     1          source offers a word
   ``o_src_ready``  out    1          no transfer in flight
   ``i_src_data``   in     ``WIDTH``  word
   ``i_dst_clk``    in     1          destination clock
   ``i_dst_rst_n``  in     1          destination reset
   ``o_dst_valid``  out    1          one-cycle strobe, new word
   ``o_dst_data``   out    ``WIDTH``  last word received (``RESET_VAL`` before the
                                       first after a destination reset)
   ================ ====== ========== ==========================================

Latency
   ``o_dst_valid`` ``STAGES + 1`` destination edges after the transfer; ``o_src_ready`` low for
   ``STAGES + 1`` destination cycles plus ``STAGES`` source cycles (each plus sampling).

Handshakes
   Source: valid/ready, a transfer on ``i_src_valid && o_src_ready``. ``o_src_ready`` is low
   from the cycle after ``i_src_rst_n`` is sampled low until the first cycle after its release.
   Destination: strobe only, no back-pressure.

Hazards and usage rules
   The source register to destination register path crosses domains with the data held stable
   for at least ``STAGES`` destination cycles: constrain it with a maximum delay of one
   destination period (not a false path). A transfer made before the destination leaves reset
   is delivered when it does. While a reset is entered, one extra strobe repeating the last word
   may appear before the destination's own reset arrives.

gys_async_fifo
--------------

Function
   Dual-clock FIFO. Binary and gray pointers one bit wider than the address; each side's gray
   pointer crosses to the other side through a ``gys_sync`` of ``$clog2(DEPTH) + 1`` bits.
   Flop storage written in the write domain and read through a multiplexer in the read domain
   (first-word fall-through). Levels are each side's conservative view: ``o_wr_level`` is never
   below and ``o_rd_level`` never above the true occupancy.

Parameters
   ``WIDTH`` (8), ``DEPTH`` (8, power of two, at least 4, checked), ``STAGES`` (2, at least 2).

Ports

   ================ ====== =================== ====================================
   Port             Dir    Width               Description
   ================ ====== =================== ====================================
   ``i_wr_clk``     in     1                   write clock
   ``i_wr_rst_n``   in     1                   write-side reset
   ``i_wr_valid``   in     1                   push request
   ``o_wr_ready``   out    1                   not full
   ``i_wr_data``    in     ``WIDTH``           word
   ``o_wr_level``   out    ``$clog2(DEPTH)+1`` entries, write-side view
   ``i_rd_clk``     in     1                   read clock
   ``i_rd_rst_n``   in     1                   read-side reset
   ``o_rd_valid``   out    1                   not empty, ``o_rd_data`` valid
   ``i_rd_ready``   in     1                   pop
   ``o_rd_data``    out    ``WIDTH``           head entry
   ``o_rd_level``   out    ``$clog2(DEPTH)+1`` entries, read-side view
   ================ ====== =================== ====================================

Latency
   ``o_rd_valid`` shows a push ``STAGES`` read edges after the push edge, and ``o_wr_ready``
   shows a freed entry ``STAGES`` write edges after the pop edge, plus one edge of sampling
   each. At full rate both ways, DEPTH 8 with STAGES 2 sustains one word per cycle of the slower
   clock (measured).

Handshakes
   Push on ``i_wr_valid && o_wr_ready``; pop on ``o_rd_valid && i_rd_ready``. ``o_rd_valid`` and
   ``o_rd_data`` hold until the pop.

Hazards and usage rules
   Both resets come from one block reset through one ``gys_rst_sync`` per clock, so one side may
   leave reset a few cycles before the other. Neither side moves while its own reset is held:
   ``o_wr_ready`` is low (a run flag cleared by reset), and ``o_rd_valid`` is low because the
   read pointer and the read side's copy of the write pointer are zero. Pushes made before the
   read side leaves reset stay in the storage and appear when it does. While a reset is entered
   the side still running may see the other pointer return to zero for a few cycles and show a
   false level; the assertions that compare the two sides are disabled while either side is in
   reset. The storage to ``o_rd_data`` path crosses domains with the entry stable for
   ``STAGES`` read cycles: constrain it with a maximum delay of one read period.

Storage
   Flops at every size, also past the 4,096 bits above which the RAM wrappers use macros: the
   read is first-word fall-through across the crossing, and a RAM's synchronous read would add
   a prefetch cycle to every crossing. The two row FIFOs of the top level are the only arrays
   of the block over 4,096 bits at SOCKET (lane to core 16 x 540 = 8,640 bits, core to lane
   8 x 513 = 4,104 bits); the chip build raises the flow's flop-array limit for them
   (``syn/config.mk``; the integration page lists where the flops are).

gys_fifo
--------

Function
   Synchronous FIFO, flop storage, first-word fall-through, any ``DEPTH`` of at least 1.
   Pointers count 0 to ``DEPTH - 1`` and wrap by compare.

Parameters
   ``WIDTH`` (8), ``DEPTH`` (4, at least 1, checked).

Ports

   ================ ====== ===================== ==================================
   Port             Dir    Width                 Description
   ================ ====== ===================== ==================================
   ``i_clk``        in     1                     clock
   ``i_rst_n``      in     1                     reset
   ``i_flush``      in     1                     empty the FIFO
   ``i_wr_valid``   in     1                     push request
   ``o_wr_ready``   out    1                     not full
   ``i_wr_data``    in     ``WIDTH``             word
   ``o_rd_valid``   out    1                     not empty
   ``i_rd_ready``   in     1                     pop
   ``o_rd_data``    out    ``WIDTH``             head entry
   ``o_level``      out    ``$clog2(DEPTH+1)``   entries held
   ================ ====== ===================== ==================================

Latency
   A push is visible at the read port the next cycle. ``o_wr_ready`` depends on the level only
   (not on ``i_rd_ready``), so a full FIFO accepts a push the cycle after a pop.

Handshakes
   Push on ``i_wr_valid && o_wr_ready``, pop on ``o_rd_valid && i_rd_ready``: a push into a full
   FIFO or a pop from an empty one cannot happen. In a cycle with ``i_flush`` the handshakes
   still complete at the ports but have no effect, and the FIFO is empty the next cycle.

gys_ram_sp
----------

Function
   Single-port synchronous RAM. A read (``i_req && !i_we``) returns the word on ``o_rdata`` the
   next cycle, held until the next read; a write (``i_req && i_we``) stores ``i_wdata``. No
   reset, no byte mask, contents undefined after power-up. Every storage array above 4,096 bits
   in the design is an instance of this cell or of ``gys_ram_1r1w``.

Parameters
   ``WIDTH`` (32), ``DEPTH`` (64, at least 2, checked).

Ports

   ============ ====== ================== ==================================
   Port         Dir    Width              Description
   ============ ====== ================== ==================================
   ``i_clk``    in     1                  clock
   ``i_req``    in     1                  access this cycle
   ``i_we``     in     1                  write (else read)
   ``i_addr``   in     ``$clog2(DEPTH)``  address, below ``DEPTH``
   ``i_wdata``  in     ``WIDTH``          write data
   ``o_rdata``  out    ``WIDTH``          read data, held
   ============ ====== ================== ==================================

Latency
   Read data one cycle after the read request.

Usage rules
   Addresses below ``DEPTH`` (asserted for sizes that are not a power of two). Keep ``i_req``
   low in reset through the user's own reset logic.

gys_ram_1r1w
------------

Function
   RAM with one write port and one synchronous read port on one clock. Read data the cycle after
   ``i_rd_en``, held until the next read; a written word is readable from the next cycle.

Parameters
   ``WIDTH`` (32), ``DEPTH`` (64, at least 2, checked).

Ports

   ============== ====== ================== ==================================
   Port           Dir    Width              Description
   ============== ====== ================== ==================================
   ``i_clk``      in     1                  clock
   ``i_wr_en``    in     1                  write
   ``i_wr_addr``  in     ``$clog2(DEPTH)``  write address
   ``i_wr_data``  in     ``WIDTH``          write data
   ``i_rd_en``    in     1                  read
   ``i_rd_addr``  in     ``$clog2(DEPTH)``  read address
   ``o_rd_data``  out    ``WIDTH``          read data, held
   ============== ====== ================== ==================================

Latency
   Read data one cycle after ``i_rd_en``.

Hazards and usage rules
   A read and a write of the same address in one cycle is undefined for the macro: users avoid
   it (for example by forwarding the write data themselves), an assertion flags it, and the
   model returns the old word.

Macro form of the RAM wrappers
------------------------------

With ``GYS_ASAP7_MACROS`` defined (the chip build, ``syn/config.mk``) an array of either
wrapper over 4,096 bits is tiled in width and depth onto one ASAP7 macro kind: one-port fake
RAMs for ``gys_ram_sp``, 1R1W fake register files for ``gys_ram_1r1w``. Each wrapper keeps the
table of its macros (words, bits, area); the choice is one function of ``gys_ram_pkg``,
``macro_pick``, called by both with their table: the macro of least total area, on a tie
within 0.1 % the fewer macros. No macro fitting is an elaboration error.

The platform has no simulation models of its fake RAMs, so ``rtl/common/tech`` holds the
project's own: ``gys_fakeram_model`` (one port, ``WORDS`` x ``BITS``) and
``gys_fakeregfile_model`` (1R1W with a bit write mask), written from the macros' Liberty and LEF
pin lists, and one thin module per macro (``fakeram7_256x256``, ``fakeram7_2048x39``,
``fakeram_256x128``, ``fakeram_256x64``, ``fakeram7_128x64``, ``fakeregfile_128x64``,
``fakeregfile_64x64``, ``fakeregfile_32x46``) that carries the macro's name and pins and
instantiates the model at its size. Synthesis binds the macros by those names from their LEF
and Liberty and never reads the models: ``rtl/common/tech/tech.f`` is not in
``rtl/gys_c2c.f``, and only the ``cmn_ram_macro`` bench reads it.

gys_clk_mux
-----------

Function
   Glitch-free two-input clock multiplexer. Each input has an enable made of two flops on its
   own falling edge. A side requests its clock only while the other side's enable is off
   (break-before-make), and an enable changes only while its clock is low, so ``o_clk`` has only
   whole high and low phases of the inputs, with a low gap during a switch: no phase of
   ``o_clk`` is shorter than the shorter half period of the two inputs.

Ports

   ============ ====== ====== ==================================================
   Port         Dir    Width  Description
   ============ ====== ====== ==================================================
   ``i_clk0``   in     1      input clock 0, selected after reset
   ``i_clk1``   in     1      input clock 1
   ``i_rst_n``  in     1      reset, a request for ``i_clk0`` (see below)
   ``i_sel``    in     1      0 selects ``i_clk0``, 1 ``i_clk1``; asynchronous
   ``o_clk``    out    1      output clock
   ============ ====== ====== ==================================================

Latency
   A switch takes up to 3 falling edges of the old clock (select sampling and the two enable
   flops) and then up to 3 falling edges of the new clock.

Reset
   ``i_rst_n`` is sampled at the falling edge of each clock and acts as a request for
   ``i_clk0`` through the same break-before-make sequence as the select. It enters only the
   first flop of each side, so it may be synchronous to either clock or to neither, and entering
   reset while ``i_clk1`` is selected switches to ``i_clk0`` without overlap. Both clocks run
   while it is low. Hold it low for 3 cycles of ``i_clk1`` plus 3 cycles of ``i_clk0``: the
   enables power up random and converge to ``i_clk0``. ``o_clk`` is then ``i_clk0`` (it keeps
   running during reset), and stays so after the release while ``i_sel`` is low.

Usage rules
   After ``i_sel`` changes it stays stable until the switch has completed (3 cycles of each
   clock); an earlier change can turn both enables on, which an assertion flags.

gys_clk_gate
------------

Function
   Integrated clock gate. The enable ``i_en || i_test_en`` passes a latch that is open while
   ``i_clk`` is low, and ``o_clk = i_clk && latched enable``. The latch holds through the high
   phase, so a change of the enable never cuts or starts a high phase. ``i_test_en`` forces the
   clock on for scan. The latch is the only intended latch in the design, marked
   ``gys_intended_latch`` in the source for the elaboration check.

Ports

   ============== ====== ====== ==================================
   Port           Dir    Width  Description
   ============== ====== ====== ==================================
   ``i_clk``      in     1      input clock
   ``i_en``       in     1      functional enable, ``i_clk`` domain
   ``i_test_en``  in     1      scan enable
   ``o_clk``      out    1      gated clock
   ============== ====== ====== ==================================

Latency
   An enable set up to a rising edge of ``i_clk`` gates the high phase that starts at that edge.

gys_crc32_row
-------------

Function
   Parallel CRC-32 of a flit, one row of ``ROW_W`` bits per cycle, in two pipeline stages. The
   CRC is the one defined in ``gys_pkg`` and in the specification, flit format section:
   reflected polynomial 0xEDB88320 (0x04C11DB7), register preset to all ones at the row with
   ``i_first``, row bits taken in index order (bit 0 first), result complemented. A row with
   ``i_last`` covers its low ``ROW_W - 32`` bits only (the top 32 bits of the flit are its CRC
   field, so the CRC covers bytes 0 to 251); other rows cover all ``ROW_W`` bits. Rows of one
   flit may have idle cycles between them.

   Stage 1 registers the data contribution ``D(row)``: one XOR tree per CRC bit over the row
   masked by ``gys_pkg::crc32_dmask``. Stage 2 updates the state,
   ``crc <= S(first ? CRC32_INIT : crc) ^ D(row)``, with ``S`` the 32 by 32 matrix of
   ``gys_pkg::crc32_smask``. There is one mask set for full rows and one for the short last row.
   Because bit ``k`` of ``crc32_dmask(n, j)`` depends only on ``n - 1 - k``, the last-row masks
   are the full-row masks moved down by 32 bits, so only ``crc32_dmask(ROW_W, j)`` is evaluated
   (the elaboration time is dominated by these constant functions).

Parameters
   ``ROW_W`` (512; a multiple of 64 from 64 to 512, checked).

Ports

   ============ ====== =========== ==========================================
   Port         Dir    Width       Description
   ============ ====== =========== ==========================================
   ``i_clk``    in     1           clock
   ``i_rst_n``  in     1           reset (pipeline valid bits)
   ``i_valid``  in     1           row present
   ``i_first``  in     1           first row of a flit: preset the register
   ``i_last``   in     1           last row of a flit: top 32 bits excluded
   ``i_data``   in     ``ROW_W``   row, bit 0 first
   ``o_valid``  out    1           ``i_valid`` two cycles later
   ``o_last``   out    1           ``i_last`` two cycles later
   ``o_crc``    out    32          finished CRC when ``o_valid && o_last``
   ============ ====== =========== ==========================================

Latency
   Two cycles.

Handshakes
   None, no back-pressure. A row without ``i_first`` continues the open flit (asserted).

Checked values
   The CRC of "123456789" is 0xCBF43926; of 252 zero bytes (the null idle flit) 0xA66359F1; of
   the bytes 0, 1, 2, ..., 251 0x0E845022.

gys_rr_arb
----------

Function
   Round-robin arbiter over ``N`` requesters. The grant goes to the first requester at or above
   the priority pointer, wrapping to the lowest requester; the pointer is a thermometer mask of
   the positions at or above it. When ``i_take`` is high with a grant, the pointer moves to the
   requester after the granted one. A requester that keeps requesting waits for at most
   ``N - 1`` grants to others.

Parameters
   ``N`` (4, at least 1, checked).

Ports

   ================ ====== ============================ ==============================
   Port             Dir    Width                        Description
   ================ ====== ============================ ==============================
   ``i_clk``        in     1                            clock
   ``i_rst_n``      in     1                            reset, pointer to requester 0
   ``i_req``        in     ``N``                        requests
   ``i_take``       in     1                            the grant is accepted
   ``o_gnt``        out    ``N``                        one-hot grant, zero when idle
   ``o_gnt_idx``    out    ``$clog2(N)`` (1 when N=1)   index of the grant
   ``o_gnt_valid``  out    1                            some requester is granted
   ================ ====== ============================ ==============================

Latency
   The grant is combinational from ``i_req`` and the pointer; the pointer moves at the clock edge
   of the take.

Handshakes
   ``i_take`` accepts the current grant; a take without a request leaves the pointer unchanged.
   The caller holds a request until it is granted and taken for the fairness bound to apply.

Verification
------------

Each cell has a self-checking testbench under ``dv/unit/cmn_*`` (files ``files.f`` and ``runs``
by the project's test convention). Expected values come from reference models written from
this page: a synchronizer chain model, pulse and word scoreboards with latency bounds, reference
FIFOs, a reference array, a bit-serial CRC-32, and a reference round-robin arbiter. The clock
testbench measures every phase of ``o_clk`` with ``$realtime``. Measured figures are printed on
``MEASURED`` lines.
