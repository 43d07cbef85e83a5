# Geyser-C2C

Socket-to-socket link controller IP in SystemVerilog: eight data lanes plus one spare per
direction of 64B/66B at 25.78125 Gbaud (200 Gb/s each way), 256-byte flits with CRC-32 and
go-back-N replay, eight credited virtual channels on AXI4-Stream, lane repair, event counters,
trace and remote debug over a sideband.

```
 fabric, core clock                         lane clock                   rx clock per lane
 AXI4-S in  -> gys_tx_qos -> gys_flit_pack -> [FIFO] -> gys_replay -> gys_mlane -> gys_pcs x9 -> PHY
 (per VC)      queues, QoS   slot packing              SEQ, SRAM,     stripe, AM,   scrambler,
                  ^                                    framer, CRC    SKIP, deskew  PRBS, lock,
                  | credit      gys_credit                  ^            ^          elastic buf
                  |                 ^                       |       gys_train
 AXI4-S out <- gys_rx_buf <------ [FIFO] <---------- gys_rx_check <- gys_mlane <- gys_pcs x9 <- PHY
 (per VC)      pages, egress                          CRC, SEQ, NACK

 gys_sb (sideband), gys_dbg (counters, histogram, trace), gys_regs (APB4)
```

Specification and unit pages: `doc/` (reStructuredText, start at `doc/index.rst`).

## Configurations

| parameter | SOCKET | TESTCHIP |
|---|---|---|
| data lanes + spare | 8 + 1 | 2 + 1 |
| VCs | 8 | 2 |
| fabric TDATA = row width | 512 | 128 |
| replay buffer | 64 flits | 8 flits |
| receive buffer | 32 KB | 2 KB |
| trace entries / event counters | 2048 / 64 | 64 / 8 |
| deskew FIFO per lane | 16 blocks | 4 blocks |

Top-level parameters of `gys_c2c`; the values are tables in `rtl/pkg/gys_cfg_pkg.sv`, checked
at elaboration. SOCKET is the default; TESTCHIP is selected with the overrides in the Makefile
(`CFG_TESTCHIP`).

## Repository

- `rtl/pkg` shared packages, `rtl/common` common cells, `rtl/<unit>` one folder per unit,
  `rtl/top` the top level, `rtl/gys_c2c.f` the file list (each unit has its own `.f`).
- `dv/unit/<bench>` unit and cell testbenches, `dv/env` the top-level environment (agents,
  lane model, reference model, tests), `dv/top/c2c` the top-level bench, `dv/bin/run_tests`
  the runner, `dv/known_failures` runs that are known to fail (none at present).
- `doc/` specification, unit microarchitecture, test plan. `lint/` waivers and scripts.
- `sw/` register header (`gys_c2c_regs.h`) and a small C driver (`gys_c2c_drv.c`, `.h`).

## How to run

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, gcc (C11, for `sw/`).

```
make ci          # lint, elab and test; this is the command CI runs (.ci/run)
make lint        # Verilator -Wall and slang on both configurations, Verible format check
make elab        # Yosys reads the whole design for both configurations and checks it
make test        # every self-checking test, fixed seeds, assertions on
dv/bin/run_tests cmn_   # only the benches whose name matches
make synth       # SOCKET on ASAP7: OpenROAD flow synthesis, timing at the slow corner, summary
```

`make ci` runs lint, elab and the tests in one job pool of `JOBS` slots (default: the CPUs the
process may use, so `taskset -c 0,1 make ci` uses two). The runner builds each (bench, CONFIG)
once and shares it across that bench's runs; the largest builds start first, each build's C++
compile takes slots from the same pool, and a bench's runs start as soon as its build is done.
It uses ccache where installed (the cache is in `build/ccache`). `RUN_TIMEOUT` (seconds,
default 300) bounds each run; a missing tool, a build failure, a crash or a time-out fails.
A bench folder may hold a `vflags` file of extra Verilator flags (one flag, or a flag and its
argument, per line; `#` starts a comment), for example `--coverage-user`.

`make synth` needs the OpenROAD flow scripts (`FLOW_HOME`), Yosys and OpenROAD; it is not
part of `make ci` (about an hour on a loaded machine). See `doc/integration.rst` (synthesis).

## Features that work

Each with its own bench and in the top-level tests, both configurations:

- Core transmit: per-VC AXI4-Stream slaves with the framing check (bad message dropped whole,
  counted, sticky flag), queues of whole messages, QoS arbiter (16 priority levels, token-bucket
  reservation, 64-entry time-slot table, round-robin, two grants per cycle, exact credit and
  token accounting), the packer (two messages per cycle into the 15 slots, poison close, flush
  timeout).
- Link layer in the lane domain: SEQ, replay buffer in single-port RAM, framer (NACK, replay,
  new data, link-init, ACK/credit, null idle), CRC-32 in two stages, ACK coalescing, go-back-N on
  NACK or timer, replay count to retrain, CK_RESYNC; receive CRC, header and sequence checks,
  error episodes with one NACK, duplicates, protocol-error counts.
- Lane path: scrambler, PRBS-7/31 generators and checker, polarity inversion, block lock,
  elastic buffer (SKIP insert/delete), near-end loopback through the clock mux; striping at
  every width, AM with BIP-8, SKIP, deskew, destripe; training (TS1/TS2, lane numbering,
  polarity detection, lane failure with its reason, BIP threshold on the errored bits of an
  AM, the spare lane replacing a failed lane, degraded width, return to full width when a
  failed lane comes back, the cause of the last retrain); software and sideband lane controls
  in gys_train (force fail, clear failed, link disable, far-end repair request, fail report).
- Error-injection hooks, one-shot pulses with a done event each: flit CRC, SEQ, dropped ACK
  and dropped NACK (gys_replay), a bit of a lane's transmit word (gys_pcs), poisoned message
  (gys_tx_qos). They are tied off at the top level until the register unit drives them.
- Receive: shared buffer of one-row pages on single-port RAM banks, per-VC page lists and
  reassembly, per-VC AXI4-Stream masters, per-VC overrun drop against the grants; credit unit
  (grants with page rounding, reserves, shared pool and caps, standalone credit flits by
  threshold and timer, forward-only acceptance, link-init zeroing).
- Sideband `gys_sb` (its own bench `sb`): forwarded-clock serial link each way (clock divided
  from the core clock, oversampled through synchronizers), flag and bit stuffing, 64-bit
  packets with CRC-16-CCITT, a window of four with selective-repeat retry, retry limit, sticky
  down flag and recovery by SYNC; remote register reads and writes both ways at once, training
  parameters with the mismatch check, repair requests, interrupt causes of the far end, CRC
  injection, the SB registers. At the top level it is wired to the register unit, the
  lane-domain parameters and gys_train's repair ports.
- Debug unit `gys_dbg` (bench `dbg`, wired at the top level on the DBG block and the AXI4
  trace port): 64 / 8 selectable 48-bit counters on any event of either domain (several per
  cycle, lane events crossed whole through one async FIFO), consistent snapshot, overflow
  stickies; 16-bin ACK round-trip histogram (uniform or thresholds, min, max, last, sum);
  2048 / 64-entry timestamped trace with capture mask, pre/post-trigger, trigger by code, counter
  threshold or software, dropped count; AXI4 128-bit drain in INCR bursts split at 4 KB, up to 4
  writes outstanding, SLVERR/DECERR logged with address, stop, resume, abort.
- Register unit `gys_regs` (own bench, both configurations): APB4 slave with no wait state for
  the APB-domain blocks, the whole map of `doc/registers.rst` but the DBG and SB blocks (their
  units answer them over the internal register bus); shadowed tuning values applied together
  into the core and lane domains (one crossing per domain, each switching in one cycle;
  link-reset fields latched only during the link reset, the time-slot table double-buffered and
  swapped at the table wrap); three level interrupts with lane causes crossing without loss;
  error injection (one-shot or every N APB cycles) to the hooks of gys_replay, gys_pcs and
  gys_tx_qos; software retrain, clear-failed, forced lane failure and link disable; PRBS error
  counters; remote accesses from the far end served beside the local APB, with the window path
  and the remote path independent (no deadlock when both dies use each other's window).
- Software: `sw/gys_c2c_regs.h` (every offset and field) and a small C driver
  `sw/gys_c2c_drv.c` on an integrator's register access hook, compiled by `make lint`.
- Debug unit `gys_dbg` (bench `dbg`, wired at the top level on the DBG block and the AXI4
  trace port): 64 / 8 selectable 48-bit counters on any event of either domain (several per
  cycle, lane events crossed whole through one async FIFO), consistent snapshot, overflow
  stickies; 16-bin ACK round-trip histogram (uniform or thresholds, min, max, last, sum);
  2048 / 64-entry timestamped trace with capture mask, pre/post-trigger, trigger by code, counter
  threshold or software, dropped count; AXI4 128-bit drain in INCR bursts split at 4 KB, up to 4
  writes outstanding, SLVERR/DECERR logged with address, stop, resume, abort.
- Sideband `gys_sb` (its own bench `sb`): forwarded-clock serial link each way (clock divided
  from the core clock, oversampled through synchronizers), flag and bit stuffing, 64-bit
  packets with CRC-16-CCITT, a window of four with selective-repeat retry, retry limit, sticky
  down flag and recovery by SYNC; remote register reads and writes both ways at once, training
  parameters with the mismatch check, repair requests, interrupt causes of the far end, CRC
  injection, the SB registers. At the top level it is wired to the register unit, the
  lane-domain parameters and gys_train's repair ports.
- Top level `gys_c2c` with all of the above, its crossings through the common cells, and the
  block and link resets.

## Measured results

All figures from `make test` (`dv/bin/run_tests`, fixed seeds, assertions on, random initial
state) except the two `make synth` rows; the bench that measures each is named. Targets are those of the requirements.

| figure (SOCKET) | measured | target | bench |
|---|---|---|---|
| both directions, all VCs, 80-byte messages | 0.749 msg/lane cycle each way | >= 0.68 | `c2c` throughput |
| one message, idle link, zero-delay channel | 56 core cycles | <= 60 | `c2c` latency |
| one VC, 160-cycle round trip, 64-byte messages | 0.936 msg/lane cycle | >= 0.68 | `c2c` one_vc |
| one VC, 160-cycle round trip, 80-byte messages | 0.640 msg/lane cycle | port bound 0.64 | `c2c` one_vc |
| one corrupted flit, full load, 100-cycle round trip | 120 to 122 lane cycles lost | <= 140 | `link` |
| packer, two VCs or more, 32 to 80 bytes | 3.75 slots/core cycle | >= 2.93 | `tx_path` |
| packer, one VC, 80-byte messages | 2.50 slots/core cycle | >= 2.93 (not met) | `tx_path` |
| receive buffer in / out | 3.75 slots, 1.50 beats per core cycle | 15 slots per flit time, >= 1.06 | `rx_path` |
| lane path latency, row in to row out | 14 lane cycles | budget 15 | `lane` latency |
| a lane dies under load: link up again on the spare | 405 lane cycles, nothing lost or duplicated | <= 8192 | `c2c` lane_death |
| link up from reset, skew and 200 ppm | 295 lane cycles | -- | `c2c` linkup |
| sideband remote read, reset half period (H = 8) | 2,366 core cycles average, 211 reads/ms | -- | `sb` tput8 |
| sideband remote read, H = 4 | 1,197 core cycles average, 417 reads/ms | -- | `sb` tput |
| sideband stuck line released to both ends up (H = 4) | 1,479 to 2,015 core cycles | -- | `sb` stuck |
| trace drain, bursts of 16, no back-pressure | 1.00 beats/core cycle | -- | `dbg` drain_split |
| counter pipeline, core event to counter value | 5 core cycles | -- | `doc/units/dbg.rst` |
| `make synth` worst setup slack, slow corner, before placement | core 191.8 ps, lane 863.9 ps, receive 1164.9 to 1248.9 ps, crossings 1177.0 ps; no failing path | >= 0 at 500 / 390.625 MHz | `make synth` |
| `make synth` size (SOCKET) | 925,793 cells (1,007,823 with fanout buffers), 130,749 flops, 42 RAM macros, 139,257 um2 | -- | `make synth` |
| trace drain, bursts of 16, no back-pressure | 1.00 beats/core cycle | -- | `dbg` drain_split |
| counter pipeline, core event to counter value | 5 core cycles | -- | `doc/units/dbg.rst` |
| sideband remote read, reset half period (H = 8) | 2,366 core cycles average, 211 reads/ms | -- | `sb` tput8 |
| sideband remote read, H = 4 | 1,197 core cycles average, 417 reads/ms | -- | `sb` tput |
| sideband stuck line released to both ends up (H = 4) | 1,479 to 2,015 core cycles | -- | `sb` stuck |

The top-level tests also inject CRC errors (one NACK and one replay per error, checked
exactly), random bit errors, a lane death under traffic (retrain onto the spare, 405 lane
cycles to link up again at SOCKET, 403 at TESTCHIP) and a block reset under traffic; every message is checked
delivered exactly once and in order, and the credit balance at the end. The common cells'
figures are on their page (`doc/units/common.rst`).

## Known issues

- One VC with 80-byte messages: the packer's target of 2.93 slots per core cycle is not met;
  best figure 2.50 (SOCKET, `tx_path`), 0.640 messages per lane cycle at the top level. The
  fabric port takes one 512-bit beat per core cycle and an 80-byte message is two beats, so the
  VC port itself bounds the rate at 2.5 slots per core cycle (0.64 messages per lane cycle).
- The REMOTE window is a separate register bus port of gys_regs (`win_*`), apart from the SB
  block's port, so that gys_sb must answer the two ports independently; this is what keeps a
  far-end access to the SB block from waiting behind a local window access.
- Register unit: a PRBS_ERR_CNT read right after its clearing write may return
  the old value (the snapshot is up to one round trip old).
  the old value (the snapshot is up to one round trip old). The top-level tests do not access
  the registers yet (the APB agent and register tests come with their own bench).
- After a link reset that leaves a VC with no credit at all (a reserve of zero and no share of
  the pool, not the reset values) a message granted before the reset waits in gys_tx_qos's
  output stage and holds both message ports.
- Debug unit: the trace capture FIFO holds 4 cycles' vectors, so bursts of events above one
  per cycle drop entries (counted in TRACE_DROPPED); with DRAIN_CTRL = 1 the drain makes one
  beat every 3 cycles; DRAIN_SIZE must be a multiple of 16; the timestamp wrap marker and a lane
  block reset alone are not exercised by the bench; the top-level tests do not drive the DBG
  registers or the trace port.
- Lane failure reason ALIGN (a lane named by two alignment losses in a row fails) needs
  three lanes or more: at x2 and x1 the two heads tie and no lane is named. The watchdog naming
  (a lane that never shows an AM while aligning) has no test.
- Lane failure reason NUM_TIMEOUT (a lane whose far-end numbering is inconsistent when the
  numbering wait expires) is built but has no bench test: the lane bench cannot alter a TS2
  field through the scrambler without breaking the block.
- A far end that turns off every lane this end receives on while this end is up (its link
  disabled, or every used lane failed there) is not seen by the lane path: no AM arrives, so
  alignment is never lost; only the link layer's replay timer and replay count retrain.
- gys_tx_qos: a message returned to its queue at a credit fall (link reset) is granted again
  and pays its token bucket twice.
- Benches: tuning values change only under reset; the lane bench does not check elastic-buffer
  overflow recovery; at TESTCHIP the lane bench's SKIP/AM race is hit only on some seeds (seed 1
- `make synth` timing: the worst core path (gys_flit_pack's prefix write, 191.8 ps of slack)
  is thin for placement and wires; the APB clock has no paths (register unit not built). The
  RAM macros are 42: 2 one-port 256 x 256 (replay buffer), 36 one-port 128 x 64 (four
  receive-buffer banks of 128 x 520), 4 register files 128 x 64 (page links 512 x 9).
- Timing is checked after synthesis only (`make synth`): ideal clocks, no placement
  parasitics, fanout buffered by `repair_design`, slow corner only, no hold check. Placement,
  clock tree and routing have not been run, so wire delay and clock skew are not in the slack.
- The RAM macro wrappers add a hold register per RAM (the fake macros keep no output between
  reads): 512 flops for the replay buffer, 520 per receive-buffer bank, 9 for the page links.
- The SOCKET netlist is large (925,793 cells, 130,749 flops); the synthesis step took
  about 70 minutes on a shared machine, most of it in abc.
- The clock-crossing FIFOs keep flop storage over the flow's 4,096-bit limit (raised in
  `syn/config.mk` to 8,576 bits for them); the lane-to-core FIFO is 16 x 536 bits.
  in the runs file hits it); where the link bench cannot see on the wire whether a NACK came
  before a framer decision, a replay restart is allowed rather than required.
- Verilator's covergroups report no coverage to the bench, so the top-level cover points
  (VC x size x poison of the delivered messages) are counted by the reference model and printed;
  no line or branch coverage is collected.
- `make ci` (what `.ci/run` calls), from a clean clone pinned to two cores (`taskset -c 0,1`),
  took 14.6 and 15.2 minutes wall in two runs (26 CPU-minutes each; 208 runs, every top-level
  test on three seeds at both configurations), over the ten minutes aimed at. It was measured
  on a shared 8-core machine whose other jobs kept the load average between 6 and 12: builds ran about twice as slow as on
  an idle machine (the SOCKET top-level bench's C++ compile took 210 s against 95 s idle). Of
  the CPU time, the Verilator builds take about three fifths and the runs the rest (the 27
  SOCKET top-level runs 365 s). Not measured on idle cores.
- The idle-message latency at SOCKET depends on where the test's messages fall in the lane
  stream: with 1200 instead of 2000 lane cycles between the latency test's eight messages the
  worst of them took 60.2 core cycles on every seed tried (1 to 3), over the 60 aimed at (not
  investigated further; the test keeps its 2000).
- Sideband: the far end's training parameters are only reported (SB registers, mismatch
  cause); width negotiation stays in-band in gys_train. An access that fails by timeout or
  down may still have been done at the far end. A far-end raw cause that rises and is cleared
  between two EVENT packets is not seen. The top level has no sideband test of its own yet
  (the pins of the two instances are joined in `tb_c2c`). `SB_TIMEOUT` must exceed the round
  trip, about 350 x H of the far end (the reset value fits H up to 10).
- Not run: coverage closure, formal proofs, a mutant campaign, synthesis, layout.
- Top-level register tests (`dv/top/c2c`, listed in `dv/known_failures`): CMD.CLEAR_FAILED
  retrains the link but leaves the lane failed by FORCE_FAIL in LANE_FAILED
  (`reg_clear_failed`): the far end still has the lane failed (it failed it in-band when this
  end took it out) and does not train it, so this end's retrain fails it again.
