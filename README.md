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

 APB4 (APB clock) -> gys_regs -> tuning values, controls, injection, interrupts (every domain)
                        |  register bus (core clock)
                        +-> gys_dbg: counters, ACK round-trip histogram, trace -> AXI4 master
                        +-> gys_sb:  sideband (forwarded clock + data each way) <-> far end
```

Specification and unit pages: `doc/` (reStructuredText, start at `doc/index.rst`); the register
map is `doc/registers.rst`, the event list `doc/spec/events.rst`.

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

- `rtl/pkg` shared packages (types, flit and lane formats, event list, register map), `rtl/common`
  common cells (synchronizers, crossings, FIFOs, RAM wrappers and the ASAP7 macro models in
  `rtl/common/tech`), `rtl/<unit>` one folder per unit, `rtl/top` the top level (`gys_c2c`: resets,
  the two wide FIFOs and four sub-blocks: fabric side, link layer, physical side, management side),
  `rtl/gys_c2c.f` the file list (each unit has its own `.f`).
- `dv/unit/<bench>` unit and cell benches, `dv/env` the top-level environment (VC, APB, trace
  memory and sideband agents, lane and sideband channel models, reference model, covergroups,
  tests), `dv/top/c2c` the top-level bench, `dv/bin` the runner and the coverage reports,
  `dv/coverage` the coverage exclusions, `dv/formal` the proofs, `dv/mutants` the mutant table and
  its scripts, `dv/planted` the deliberate test bug, `dv/gl` the gate-level checks,
  `dv/known_failures` runs known to fail.
- `doc/` specification, register map, unit microarchitecture, integration, test plan.
- `syn/` SDC, OpenROAD flow settings of `make synth` (whole block) and `make pnr` (unit by unit),
  the timing scripts and reports; `lint/` waivers and the Yosys check.
- `sw/` register header (`gys_c2c_regs.h`) and a small C driver (`gys_c2c_drv.c`, `.h`).

## How to run

Tools: Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys with `read_slang`,
SymbiYosys with yosys-abc, yosys-smtbmc, Yices and Bitwuzla, gcc (C11, for `sw/`), ccache; for
`make synth` and `make pnr` the OpenROAD flow scripts (`FLOW_HOME`), Yosys and OpenROAD; for
`make gl` also Icarus Verilog and the platform's cell models under `FLOW_HOME`. `.ci/run`
installs the Debian packages among them that are missing and fails when another is missing.

```
make ci          # lint, elab, test, coverage, formal, mutants: the command CI runs (.ci/run)
make lint        # Verilator -Wall and slang on both configurations, Verible format, gcc on sw/
make elab        # Yosys reads the whole design for both configurations and checks it
make test        # the per-landing runs, fixed seeds, assertions on; planted bug; cover report
make coverage    # line and branch coverage of the RTL from the runs' coverage files
make formal      # SymbiYosys proofs of the small control blocks, one line per proof
make mutants     # one-line RTL faults in copies of the sources, each caught by its test
make regress     # every runs line: the per-landing runs and the `regress` ones (more seeds)
dv/bin/run_tests cmn_   # only the benches whose name matches (RUN_SET=regress: both sets)
make synth       # SOCKET on ASAP7: flow synthesis, slow-corner timing, cells and flops per unit
                 # (SYN_CONFIG=TESTCHIP for the other configuration)
make gl          # TESTCHIP netlist: top-level linkup test on it, outputs known after reset from X
make pnr         # TESTCHIP on ASAP7, unit by unit: the flow to detailed route, WC and BC timing
```

Each line of a bench's `runs` file is one run; a line that starts with the word `regress` runs only
in `make regress`, the others also in `make test` (every top-level test once at each configuration
on seed 1, its other seeds in `make regress`; every unit test at least once per configuration; test
plan, "Run sets"). `make ci` runs every check in one job pool of `JOBS` slots (default: the CPUs the
process may use, so `taskset -c 0,1 make ci` uses two), each even when another fails; the planted
bug, the mutants and the coverage report start once the runs are done, since they read the runs'
files or reuse their objects through ccache. Every build is instrumented for line and branch
coverage (`--coverage-line`), so the coverage comes from the runs that check the design. Each run is
bounded by its CPU time (`RUN_CPU_LIMIT`, default 400 s) and by a wall-clock guard
(`RUN_WALL_LIMIT`, default 3600 s); a missing tool, a build failure, a crash or a time-out fails.
The runner prints the wall and CPU time of every build and run. A bench folder may hold a `vflags`
file of extra Verilator flags and a `cflags` file of compile settings per configuration, each with
its measurement. The test plan (`doc/test_plan.rst`) describes each check: run sets, coverage (what
Verilator counts as a line and a branch, the exclusions), formal proofs, mutants, the planted bug
and the gate-level checks.

## Features that work

Each has its own bench or top-level tests, both configurations:

- Core transmit: per-VC AXI4-Stream slaves with the framing check (bad message dropped whole,
  counted, sticky flag), queues of whole messages, QoS arbiter (16 priority levels, token-bucket
  reservation, 64-entry time-slot table followed from the cycle a slot starts, round-robin, two
  grants per cycle, exact credit and token accounting, the available credit and per-VC credit
  flags in registers so that no path runs subtract, arbitration and add in one cycle; a VC
  without credit never blocks another, also after a link reset that leaves it none), the packer
  (two messages per cycle into the 15 slots, a registered message ready, poison close, flush
  timeout).
- Link layer in the lane domain: SEQ, replay buffer in single-port RAM, framer (NACK, replay,
  new data, link-init, ACK/credit, null idle), CRC-32 in two stages, ACK coalescing, go-back-N on
  NACK or timer, replay count to retrain, CK_RESYNC; the link-init handshake with each end's
  EPOCH (its link resets) and the echo of the far end's, so a CK_INIT sent before the far end's
  link reset never completes the new handshake, and CK_INIT in place of null idle flits until a
  flit other than CK_INIT or CK_RESYNC arrives, so a retrain during the handshake cannot leave
  the far end uninitialized (`link` init_lost_seen1); the flit events (data, replay, control, NACK)
  counted when a flit's last row is taken by the lanes, so a flit that a retrain flushes is not
  counted; receive CRC, header and sequence checks, error episodes with one NACK, duplicates,
  protocol-error counts.
- Lane path: scrambler, PRBS-7/31 generators and checker, polarity inversion, block lock,
  elastic buffer (SKIP insert/delete), near-end loopback through the clock mux; striping at
  every width, AM with BIP-8, SKIP, deskew, destripe; a lane later than its deskew FIFO holds
  named by the overflow (DESKEW_OVF on that lane only) and failed at the watchdog, the link up on
  the spare; an AM with a few wrong bits (at most 6 of
  its 40 type and pattern bits, or a bad sync header) taken as its lane's AM at its position,
  counted per logical lane (AM_BAD) and left to the BIP, the alignment lost only at the fourth
  failed check in a row on a lane; training (TS1/TS2, lane numbering,
  polarity detection, join hold, alignment watchdog, lane failure with its reason, BIP
  threshold, the spare replacing a failed lane, degradation to narrower widths without losing
  a flit (x8 to x4 and x2 at SOCKET, x2 to x1 at TESTCHIP in the tests), return to full width
  when a failed lane comes back (counted by the end whose receive wire failed, the far end taking
  it back on the newer generation of its TS1, of either polarity; counted by both ends when
  each holds it failed waiting on the other, told by the wait LIDLE that a failed lane carries,
  at any width; a lane that keeps
  failing returns at a halving rate), a change of the enabled lanes at a link reset that keeps
  the lanes up trained at once (cause LANE_ENABLE), the cause of the last retrain); each end's
  AM interval sent in
  its TS, so the far end's deskew counts it (the two ends may differ); a lane-state generation in
  every TS and sideband repair request, so a CLEAR_FAILED wins at both ends against a far-end
  retrain and a stale request, however many clears, link resets or returns fall between two
  TS of an end; no repair request for a lost link (every lane losing lock, also a few lane
  cycles apart);
  software and sideband lane controls (force fail, clear failed, link disable, far-end repair).
- Receive: shared buffer of one-row pages on single-port RAM banks, per-VC page lists and
  reassembly, per-VC AXI4-Stream masters, per-VC overrun drop against the grants; at every link
  reset each VC's open message is cut (dropped, or ended by the abort beat in cut-through once
  its egress has begun), so it never merges with the next; credit unit
  (grants with page rounding, reserves, shared pool and caps, standalone credit flits by
  threshold and timer, forward-only acceptance, link-init zeroing).
- Register unit `gys_regs`: APB4 slave with no wait state for the APB-domain blocks, the map of
  `doc/registers.rst`; shadowed tuning values applied together into the core and lane domains
  (each switching in one cycle; link-reset fields latched during the link reset; the time-slot
  table double-buffered and swapped at the table wrap); status, with a PRBS_ERR_CNT read after
  its clearing write returning the cleared count; three level interrupts with
  lane causes crossing without loss; error injection (flit CRC, SEQ, dropped ACK or NACK, lane
  bit flip, poison, PRBS error, sideband CRC; one-shot or every N); software retrain, forced lane
  failure, clear-failed, link disable; remote accesses from the far end served beside the local
  APB, the window path and the remote path independent (no deadlock when both dies use each
  other's window).
- Debug unit `gys_dbg`: 64 / 8 selectable 48-bit counters on any event of either domain
  (several per cycle, lane events crossed whole through one async FIFO), consistent snapshot,
  overflow stickies; 16-bin ACK round-trip histogram (uniform or thresholds, min, max, last,
  sum); 2048 / 64-entry timestamped trace with capture mask, pre/post-trigger, trigger by code,
  counter threshold or software, dropped count; AXI4 128-bit drain in INCR bursts split at 4 KB,
  one burst per cycle, up to 8 bursts outstanding, SLVERR/DECERR logged with address, stop,
  resume, abort.
- Sideband `gys_sb`: forwarded-clock serial link each way (clock divided from the core clock,
  oversampled through synchronizers), flag and bit stuffing, 64-bit packets with CRC-16-CCITT, a
  window of four with selective-repeat retry, retry limit, sticky down flag and recovery; remote
  register reads and writes both ways at once, training parameters with the mismatch check,
  repair requests, interrupt causes of the far end (every rise latched until an EVENT carrying
  it is acknowledged, so a one-cycle cause is reported).
- FEC mode (a feature of the next release; unit benches and top-level tests, known issues): the mode
  offered by FEC_CTRL.REQ and negotiated in the TS block types, held across retrains, a far
  end's changed offer taking a link reset; 14-slot flits in the packer; gys_fec between the
  framer and the striper and between the destriper and the receive check (two interleaved
  RS(128,120) codes per flit, one lane cycle for an error-free flit); drop and uncorrectable
  verdicts in the receive check; FEC_STATUS, the FEC_UNC interrupt cause, symbol-error injection
  (INJ_FEC), corrected and uncorrectable flits, the histogram and corrected symbols per physical
  lane in the counters.
- Cut-through receive with late poison (a feature of the next release; its unit and top-level
  tests pass at both configurations on seed 1 but two target misses at SOCKET, known issues):
  RX_CTRL.CUT_THROUGH (a link-reset field; the core domain takes the lane domain's latched copy,
  so both units run one mode) and LINK_STATUS.CUT_THROUGH; the receive
  check's tentative entries and verdicts through the lane-to-core FIFO; the receive buffer's
  tentative slots, commit at the verdict, rollback from a page log of the open flit (no search
  over pages, at most NUM_PAGES_FLIT + 2 cycles), TLAST held until its slots are committed, the
  abort beat (TLAST, TUSER, TKEEP zero) and the redelivery of the aborted message whole; aborted
  messages per VC in the counters.
- Software: `sw/gys_c2c_regs.h` (every offset and field) and a small C driver on an
  integrator's register access hook, compiled by `make lint`.
- Top level `gys_c2c` with all of the above, its crossings through the common cells, and the
  block and link resets.

## Measured results

Figures from `make test` (`dv/bin/run_tests`: fixed seeds, assertions on, random initial
state; SOCKET seed 1 unless the row says otherwise), or from the make target the bench column
names; targets are those of the requirements.

| figure (SOCKET) | measured | target | bench |
|---|---|---|---|
| both directions, all VCs, 80-byte messages | 0.749 / 0.748 msg/lane cycle (A to B / B to A) | >= 0.68 | `c2c` throughput |
| one message, idle link, zero-delay channel, worst of the arrival-phase sweep (flit grid, clock phase, AM, SKIP; 80-byte messages), A to B (178 messages) / B to A (174) | 57.7 core cycles (minimum 51.0, mean 54.4) / 55.6 (minimum 48.5, mean 51.6), with the receive classification register (A to B 175 messages, B to A 173) | <= 60 | `c2c` latency |
| one VC, 160-cycle round trip, 64-byte messages | 0.936 msg/lane cycle | >= 0.68 | `c2c` one_vc |
| one VC, 160-cycle round trip, 80-byte messages | 0.640 msg/lane cycle | port bound 0.64 | `c2c` one_vc |
| one corrupted flit, full load, 100-cycle round trip, through the whole block (x8, channel 50 lane cycles each way between the PHY pins, 80-byte messages on every VC one way; 161 phases of the error in the far end's flit grid, seed 1 with `+crc_loss_wait` 0 to 20,000) | 141.0 to 151.5 lane cycles lost, mean 145.0 (not met; 143.0 at phase 0); 144, 145, 148 or 149 lane cycles from the flit's first sending to its replay at the sender's pins | <= 140 | `c2c` crc_loss |
| the same figure, link layer alone (its end-to-end delay stands for the channel and the front ends, no lane path) | 120 to 122 lane cycles lost | -- | `link` |
| packer, two VCs or more, 32 to 80 bytes | 3.75 slots/core cycle | >= 2.93 | `tx_path` |
| packer, one VC, 80-byte messages | 2.50 slots/core cycle | >= 2.93 (not met) | `tx_path` |
| receive buffer in / out | 3.75 slots, 1.50 beats per core cycle | 15 slots per flit time, >= 1.06 | `rx_path` |
| lane path latency, row in to row out (with the receive classification register) | 15 lane cycles | budget 15 | `lane` latency |
| a lane dies under load: link up again on the spare | 404 to 405 lane cycles, nothing lost or duplicated | <= 8192 | `c2c` lane_death |
| lane deaths under load: x8 on the spare, then x4, then x2 | 402 to 404 lane cycles each, nothing lost | <= 8192 | `c2c` degrade |
| a lane dies inside a replay run | 404 lane cycles to link up again | <= 8192 | `c2c` death_in_replay |
| AM_INTERVAL 256 at one end, 2048 at the other, 30,000 lane cycles of full load | 0 retrains at either end, nothing lost | -- | `c2c` am_far |
| CLEAR_FAILED with the far end's own retrain 3 to 5 lane cycles before or after it; with the repair request delivered 2,650 to 2,750 lane cycles after the clear | no failed lane, full width at both ends, within 200 / 0 lane cycles of the check | -- | `c2c` clear_race |
| block reset of one end under traffic, sideband up | 0 repair requests sent and received, no failed lane, full width | -- | `c2c` far_reset |
| the same, that end's lanes lost 6 lane cycles apart 4,000 lane cycles before its reset | 0 repair requests sent and received, no failed lane, full width (SOCKET and TESTCHIP); with the lost-link hold removed, 2 requests sent (TESTCHIP) | -- | `c2c` far_reset_stagger |
| one to five software clears at one end between two of its TS, after the far end failed two lanes | both lanes back at both ends, full width, in every round (SOCKET and TESTCHIP); with the earlier 2-bit generation the lanes stay failed after four (TESTCHIP) | -- | `lane` gen_clears |
| a lane dies under load, sideband up / sideband stuck (same seed) | 404 / 404 lane cycles to link up again (TESTCHIP 402 / 402) | <= 8192 | `c2c` sb_repair |
| lanes left out of LANE_ENABLE at one end, then enabled at both, taken at a link reset that keeps the lanes up (the other end's LINK_DISABLE pulse) | full width at both ends with no lane failed, no clear: 871 / 1,008 lane cycles after the release at A / B (TESTCHIP 992 / 1,129); again 171 / 304 (155 / 307) after the link up of a SW_RETRAIN | -- | `c2c` enable_return |
| a lane failed at both ends, each waiting on the other (TS unreadable both ways, block lock kept), then healed | full width with no lane failed 4,476 lane cycles after the heal (TESTCHIP 4,418), the first retrain cause RETURN 4,097 lane cycles after the link came up without the lane; while unreadable, 4 retrains per end in 40,000 lane cycles (hold-off) | -- | `lane` both_wait |
| lanes left out of LANE_ENABLE at one end, the wire into the other end of one of them inverted (one it never trained), then enabled at both as above | full width at both ends with no lane failed, no clear: 957 / 1,109 lane cycles after the release at A / B (TESTCHIP 1,036 / 1,192); again 132 / 320 (143 / 288) after the link up of a SW_RETRAIN; seeds 1 to 3 pass at both configurations | -- | `c2c` enable_invert |
| the same at the lane bench (a far-end reset with the lanes up at B; wire into A inverted) | full width, no lane failed, 453 to 474 lane cycles after B's change (seeds 1 to 10, both configurations) | <= 6,000 | `lane` enable_far_inv |
| a lane failed at both ends, each waiting on the other, at full width on the spare (also with the wire into A inverted and no TS of the lane ever decoded at A), then healed | full width with no lane failed and the spare free 4,398 to 4,483 lane cycles after the heal, the first retrain cause RETURN 4,097 lane cycles after the link came up without the lane (seeds 1 to 10, both configurations) | <= 10,396 | `lane` both_wait_spare, both_wait_inv |
| a lane late by 1500 / 6500 lane cycles (join hold 4096) | joins at 1833 / link up without it at 4414 | -- | `c2c` join_late_* |
| link up from reset, 200 ppm (no lane skew: the random channel is not applied, known issues) | 295 lane cycles | -- | `c2c` linkup |
| near-end loopback of one end: link up on itself, then back to the far end | SOCKET 282 / 0 to 13, TESTCHIP 318 / 0 to 13 lane cycles | -- | `c2c` reg_loopback |
| sideband remote read, reset half period (H = 8) | 2,366 core cycles average, 211 reads/ms | -- | `sb` tput8 |
| sideband remote read, H = 4 | 1,197 core cycles average, 417 reads/ms | -- | `sb` tput |
| one-cycle interrupt-cause pulses at one end, sideband bit errors both ways (2,000 per million bits, H = 4) | 36 of 36 carried to the far end by an acknowledged EVENT sent after the pulse, 5 to 14 resends at the pulsing end (seeds 25 to 30 at both configurations) | -- | `sb` event_pulse |
| PRBS_ERR_CNT clearing write / STATUS read, APB wait states (APB 100 MHz) | 12 / 6 at most (the write waits for the clear's round trip through the lane's receive clock; the bench's stand-in of gys_pcs is busy 11 lane cycles, gys_pcs itself 10 to 11 in `lane` prbs_cnt); the read right after the write returns the cleared count | -- | `regs` wr_rd |
| PRBS errors on one lane, every twelfth 66-bit word inverted (1,320 wrong bits in 240 lane cycles), then a clear 40 lane cycles after the last | the count equals the wrong bits sent 24 lane cycles after the burst; 0 right after the clear and 2,000 lane cycles later; a clear inside a burst counts only bits sent after its pulse | one per wrong bit, no lag | `lane` prbs_cnt |
| trace drain, bursts of 16, no back-pressure | 1.00 beats/core cycle | -- | `dbg` drain_split |
| trace drain, one-beat bursts (DRAIN_CTRL = 1), no back-pressure | 1.00 beats/core cycle | -- | `dbg` drain_split |
| trace capture, cycles in a row taken without a drop | 11, any number of events each (48 tested) | -- | `dbg` trace_burst |
| one VC served on its tokens, a granted message returned at each of 60 link resets | 0.1090 slots/core cycle for 0.1094 reserved | within the bucket depth | `tx_path` token_return |
| counter pipeline, core event to counter value | 5 core cycles | -- | `dbg` (unit page) |
| ACK round trip, short channel / 60 block times longer each way (histogram equal to the bench's measure, every register) | SOCKET 63 to 81 / 183 to 199, TESTCHIP 64 to 96 / 184 to 237 lane cycles | -- | `c2c` dbg_hist_near, dbg_hist_far |
| trace timestamp of a lane event after the end's core-cycle count at the event | 2 to 3 core cycles | -- | `c2c` dbg_trace |
| trace timestamp after the bench's own observation: control and ACK flits entering the channel / flit closed by the packer / received flits (receiver model at the channel entrance) / message accepted / delivered | SOCKET -6 to -1 / -19 to -15 / 21 to 25 / 3 to 4 / -1; TESTCHIP (seeds 1 to 3) -21 to -1 / -50 to -30 / 36 to 40 / 3 to 4 / -1 to 0 core cycles (the RTL before the transmit events moved to a flit's last row); control and ACK flits on the current RTL, seed 1: SOCKET 4 to 5, TESTCHIP 20 to 21 | within -64..48 (-64..8 before that move) / -96..0 / 0..96 / -4..16 / -16..16 | `c2c` dbg_trace |
| worst setup slack, slow corner, before placement | core 118.9 ps, TNS 0 (`gys_dbg` trace capture; 212.3 ps before fanout buffering; the receive buffer's router, the failing path of an earlier RTL, +371.5 ps at worst from the slot tags); lane 496.6 ps, receive 926.3 ps, APB 1018.4 ps | >= 0 at 500 / 390.625 / 100 MHz | `make synth` |
| size | 1,476,213 cells (1,618,125 with fanout buffers), 191,854 flops, 62 RAM macros, 221,203.0 um2 | -- | `make synth` |
| flops per unit (hierarchical pass / netlist) | 192,144 / 191,792 in all: rx_buf 47,135, tx_qos 32,008, dbg 22,390, pcs 9 x 2,090, row and failure FIFOs 12,956, mlane 11,837, replay 10,346 (the table in `doc/integration.rst` is of an earlier RTL) | -- | `make synth` (`syn/hier_stat.tcl`) |
| TESTCHIP: worst setup slack, slow corner, before placement; size | core 320.8 ps (packer), lane 786.4 ps, receive 926.3 ps, APB 1115.5 ps; TNS 0; 357,274 cells, 60,893 flops, 16 RAM macros | >= 0 | `make synth SYN_CONFIG=TESTCHIP` |
| TESTCHIP netlist from X (Icarus): control outputs known after the reset release (this release's RTL, 481,312 cells) | from the first cycle of each domain, to the end | within 10 cycles | `make gl` (`gl_reset`) |
| TESTCHIP netlist in place of the RTL at both ends: link up, traffic both ways, checked by the model (the same netlist, FEC off) | link up after 333 lane cycles, 40 and 40 messages delivered, credit balance held | passes | `make gl` (`c2c` linkup) |
| flop arrays over 4,096 bits | 2: the row FIFOs, 8,576 and 4,104 bits (first-word fall-through across the crossing) | -- | `make synth` (`syn/hier_stat.tcl`) |
| TESTCHIP layout, unit by unit, after detailed route, on this release's RTL, unit SDC and flow settings (units laid out so far) | pass: `gys_credit`, `gys_train`, `gys_mlane`, `gys_rx_check`, `gys_pcs`, `gys_regs`, `gys_sb`, `gys_rx_buf` (WC setup +24.4 / +172.9 / +106.3 / +150.5 / +500.6 / +65.8 / +141.5 / +97.5 ps, BC hold +6.4 / +5.8 / +9.2 / +7.9 / +26.9 / +5.3 / +10.9 / +9.0 ps, 0 DRC, every net routed); `gys_replay`, `gys_tx_qos`, `gys_dbg` stopped in detailed routing, `gys_fec` in global routing (not signed off; the flow's estimates in `doc/integration.rst`, Layout); `gys_flit_pack` not laid out | no negative slack at WC and BC | `make pnr` |
| TESTCHIP unit timing before placement (flow synthesis, WC, fanout buffered, no wires) | `gys_credit` +33.3 ps (was -113.6), `gys_tx_qos` +19.2 ps (was +28.5), `gys_flit_pack` +107.2 ps (was -243.2; 68,052 cells, was 61,269) | >= 0 | flow synthesis of the unit, `syn/pnr_unit.sdc` |
| FEC unit alone: error-free flit through the decoder (pass mode), rows back to back | 1 lane cycle for every row; 1.000 rows/lane cycle | 1 lane cycle (FEC page) | `fec` perf |
| FEC unit alone: corrected copy of an isolated flit with 1 to 4 symbol errors, after its last row in | first row 14, last row 17 lane cycles | <= 20 (R + 16); unit figure 17 | `fec` perf |
| FEC unit alone: every flit corrected, back to back | 0.955 rows/lane cycle over the run (the first flit's drop copy and the pipeline included); worst last row 17 lane cycles | one row per cycle; <= 20 | `fec` perf |
| FEC unit alone: encoder, flits back to back at full pull (ROW_W 512 / 128) | first row 1 / 2 lane cycles after it is taken; 0.992 / 0.997 rows/lane cycle (fill included) | 1 / 2 lane cycles (FEC page), no bubble | `fec` perf |
| FEC unit alone: held decoder under back-to-back null idle flits (ROW_W 512 / 128) | null flits removed before pass mode again: 4 / 2; later flits passed | at most 1 + ceil(12/R): 4 / 2 | `fec` perf |
| packer in FEC mode, two VCs or more | 3.50 slots/core cycle (14-slot flits) | >= 2.93 | `tx_path` fec |
| FEC on: both directions, all VCs, 80-byte messages | 0.699 / 0.699 msg/lane cycle (14-slot flits: 0.700 at most) | >= 0.68 | `c2c` fec_tput |
| FEC on: one message, idle link, worst of the arrival-phase sweep, A to B (181 messages; with the receive classification register) | 60.1 core cycles (minimum 53.7, mean 57.0; 58.9 before that register) | <= 60 (not met) | `c2c` fec_latency |
| FEC on: 40 single wire bit errors each way under full load | 50 / 48 flits corrected, counted as the reference decoder predicts; 0 CRC errors, 0 NACK, 0 replay, nothing lost | corrected with no replay | `c2c` fec_ber |
| FEC on: 5 bursts beyond the code each way | 5 uncorrectable flits, 5 CRC errors, 5 NACKs and 5 replays each way, as predicted; nothing lost | replay, no loss | `c2c` fec_burst |
| FEC offered at one end only, then at both after a link reset | plain 15-slot flits, then 14-slot flits (relink 282 lane cycles) | mode off unless both offer | `c2c` fec_neg |

The top-level tests also inject CRC errors (one NACK and one replay per error, checked
exactly), random bit errors, errors through the injection registers (flit CRC, SEQ, dropped
NACK, lane bit flip, poison; a dropped ACK with a shorter replay timer; NACK, replay and timer
counts predicted by the model), a NACK during a replay, replays across SEQ wraps with the credit
bound checked every lane cycle, SKIP deletion in another lane's AM block, a retrain while the
trace drains into SLVERR, sideband bit errors and a stuck sideband, sideband CRC injections,
near-end loopback of one end with traffic, the credit-flit threshold and timer against the
credit flits sent, a block reset of both ends and of one end under traffic; every message is
checked delivered exactly once and in order, and the credit balance at the end.

## Checks of make ci

Last run, 2026-12-22: `.ci/run` from a clean clone with an empty HOME and a cold compiler cache
(`env -i HOME=<empty> PATH=$PATH`), on the shared 8-core machine (`JOBS=3`) while a layout and the
gate-level run went on beside it at a lower priority, on the RTL and bench of this landing (after
it only documents changed). `make ci` passed in 2,345 s wall: lint (with every mutant row checked
at its line), elab, formal (30 tasks, 97.4 s) passed; the test runner: 493 runs, 1,952 s wall,
5,542 s of CPU (builds 1,870 s, runs 3,672 s), 489 passed, 0 failed, 4 known failures
(`dv/known_failures`: SOCKET `crc_loss`, `ct_loss`, `ct_latency`, `fec_lane_fail`); the planted
double-replay bug was caught; coverage: lines 99.1 %, branches 98.2 % of the RTL, every
covergroup bin hit (97 message, 21 flit-type, 3 replay-cause, 11 lane-event, 5 race, 17 abort
bins); mutants (388 s wall): 28 killed, 2 waived (M04, M27), no survivor. The whole `.ci/run` took
39.1 minutes and 6,683 s of CPU (user and system).

On two cores, 2026-12-21, on the bench and RTL of the landing before (483 runs, 10 fewer than
now: eight `lane` runs and the two `c2c` `enable_invert` runs, about 120 s of CPU at most, were
added since; not run on two cores again): `taskset -c 0,1 bash .ci/run`, clean clone, empty HOME,
cold compiler cache, while the other six cores ran syntheses, layouts and tests: `.ci/run` passed
in 48.3 minutes and 5,689 s of CPU (`make ci` 2,898 s wall; the test runner 483 runs, 2,512 s
wall, 4,724 s of CPU; formal 81.9 s; mutants 367 s).

The earlier runs, for comparison: on two cores (`taskset -c 0,1`, 2026-12-20, 403 runs)
`make ci` took 78.8 minutes and 9,260 s of CPU (the test runner 7,495 s); on the 8-core machine
(`JOBS=8`) `.ci/run` took 55.8 minutes
and 17,900 s of CPU before the changes of the CI time item below; on two cores (45.6 minutes,
5,399 s of CPU) before the FEC top-level tests.

## Known issues

Missed targets, open items and features not built:

- One corrupted flit at full load with a 100-lane-cycle round trip: not met. Through the whole
  block (SOCKET, `c2c` crc_loss: x8, the channel 50 lane cycles each way between the PHY pins)
  the loss is 141.0 to 151.5 lane cycles (mean 145.0) over the phase of the error in the far
  end's flit grid, against at most 140 (the round trip plus 40): seed 1 with `+crc_loss_wait`
  from 0 to 20,000 lane cycles in steps of 125, 161 points (the seed alone does not move the
  phase: seeds 1 to 64 give 143.0 or 143.6). The corrupted flit's replay leaves the sender's
  pins 144, 145, 148 or 149 lane cycles after its first sending (144 at 84 points, 145 at 43,
  148 at 30, 149 at 4): it leaves on the sender's flit grid (4 lane cycles), plus one lane cycle
  per AM or SKIP that the sender sends in the loop, after the far end's wait for its framer
  boundary (0 to 4). Meeting 140 at every phase would take about 6 lane cycles off the loop
  (about 2 at the best phases): of the 40 above the round trip, the two lane paths take 30 (15
  each way, `lane` latency) and two flit times 6, which leaves 4 for the link layer's CRC,
  decision and framing in both ends (replay unit page, Error-loop latency). No RTL change has
  been tried for it. The link-layer bench, without the lane paths of both ends, measures 120 to
  122. The SOCKET runs of crc_loss are listed in `dv/known_failures`.
- One VC with 80-byte messages: the packer's target of 2.93 slots per core cycle is not met;
  best figure 2.50 (SOCKET, `tx_path`), 0.640 messages per lane cycle at the top level. The
  fabric port takes one 512-bit beat per core cycle and an 80-byte message is two beats, so the
  VC port itself bounds the rate at 2.5 slots per core cycle (0.64 messages per lane cycle).
- FEC on, idle latency: 60.1 core cycles at the worst of the sweep (`c2c` fec_latency, SOCKET),
  above the 60 of the plain mode, since the receive classification register of the damaged-AM
  check (58.9 before it); the plain mode keeps 57.7.
- PRBS_ERR_CNT clearing write: 12 APB wait states at most (APB 100 MHz, `regs` wr_rd), where 8
  were given while the count was kept in the lane clock. The count is now kept where the wrong
  bits are found, in the lane's receive clock, and the write completes only once its clear has
  reached that clock and the count shown in the core domain is one taken after it: that round
  trip (a synchronizer into the receive clock, the count's value crossing back to the lane
  clock, then the lane snapshot to the core domain) adds about four APB cycles. Completing the
  write before the clear has reached the count would lose the errors found between the two, so
  the 8 is not met; a STATUS read keeps 6 at most.
- `make pnr` does not pass: TESTCHIP is past 40,000 cells, so it runs unit by unit, and not every
  unit has been signed off on the RTL, unit SDC and flow settings of this release. Pass at both
  corners: `gys_credit`, `gys_train`, `gys_mlane`, `gys_rx_check`, `gys_pcs`, `gys_regs`,
  `gys_sb` and `gys_rx_buf` (WC setup +24.4 / +172.9 / +106.3 / +150.5 / +500.6 / +65.8 / +141.5
  / +97.5 ps, BC hold +6.4 / +5.8 / +9.2 / +7.9 / +26.9 / +5.3 / +10.9 / +9.0 ps, 0 DRC, every
  net routed). Not signed off, each
  stopped in detailed routing for the machine's time or memory (9 to over 14 GB and one to
  several hours per unit at two threads, beside the other layouts), with the flow's estimate
  after global routing (WC setup, hold): `gys_replay` (316 violations left after its second
  pass) +214.3 ps, `gys_tx_qos` +105.9 ps, `gys_dbg` +49.8 ps, hold met in each; `gys_fec` stopped in global routing, +21.6 ps after the clock tree (WC, TNS 0, hold
  repaired). `gys_flit_pack` has not been laid out on this release's RTL. The top level's glue
  (the two row FIFOs with their first-word fall-through read across the crossing, the reset
  synchronizers, the credit and failure crossings of `gys_c2c_fabric` and `gys_c2c_mgmt`) is in
  no unit of the layout: it is never laid out or timed with wires. State per unit:
  `doc/integration.rst`, Layout.
- No gate-level run with FEC on (`make gl` runs the TESTCHIP netlist with FEC off).
- Top-level bench: the lane model's random channel of the bring-up (`random_lanes` of
  `c2c_env`: a skew in bits per lane and one inverted pair per direction) is never applied.
  `c2c_lane_if` clears those controls in an initial block at time 0, the instant the tests set
  them, and the clear comes after: every top-level test that asks for the random channel runs
  with no lane skew and no inverted wire, whatever its log prints. Skew, deskew and polarity
  are tested at the lane-path level by the `lane` bench; `enable_invert` sets its inverted wire
  a lane cycle after time 0. With the controls set 1 ps later (an experiment on a copy, not
  landed), the TESTCHIP per-landing top-level set passed 88 of 89 runs: `reg_flush` fails on a
  counter prediction (end 0's BAD_BLK of lane 2, the lane inverted into it, is 1 where the
  bench predicts 0 on a channel without lane faults). At SOCKET 82 of 89 passed, the 4 known
  failures as listed, and 3 failed on counter or replay predictions: `reg_flush` (end 0's
  BAD_BLK of lane 1, the lane inverted into it, 1 against 0), `crc_error` (end 0's CRC_ERR 7
  against 0 to 4) and `fec_inj` (1 replay-timer expiry in direction 1 against 0). None
  analysed: each may be a gap of the bench's predictions for a skewed or inverted channel or a
  fault of the block. Not mended: the channel set after time 0, and those failures explained.
- Top-level bench, seed 9: every test tried (`linkup`, `enable_return`, `enable_invert`,
  `crc_loss`; both configurations) stops 1.28 ns into the run, before the block reset ends, on
  the reference model's credit bound ("sender holds 1026 slots of credit, beyond the 128" at
  TESTCHIP): probably random power-up values of the bench read as a link up before the reset.
  Seed 9 is in no run set; not analysed.
- CI time: `make ci` on two cores (`taskset -c 0,1 bash .ci/run`, clean clone, empty HOME and
  ccache) took 48.3 minutes on 2026-12-21 (Checks of make ci): within the 60 minutes asked of two
  cores and CI's limit of 120, above the half hour aimed at. It was 78.8 minutes on 2026-12-20 with
  403 runs. Done: the TESTCHIP top-level seeds 2 and 3 and the `fec` bench's 1024-bit build moved to
  the regression (test plan, Run sets; the same tests and checks run per landing on seed 1); the FEC
  reference codec's functions with loops kept out of line, which halved the top-level bench's C++
  (238 MB to 118 MB at SOCKET, C++ CPU 1,508 s to 874 s on the loaded machine); the SOCKET top-level
  bench built without line coverage (C++ 874 s to 578 s on the loaded machine; 525 s of C++ in the
  2026-12-20 two-core run). What is left: in the 2026-12-21 two-core run the 88 SOCKET top-level
  runs took 2,117 s of CPU (66 % of the runs' 3,204 s), `latency` 99 s, `sb_errors` 87 s,
  `reg_access` 61 s, `sb_crc_inject` 60 s, `fec_latency` 56 s. A profile of a SOCKET run (perf,
  `sb_errors` and `crc_error`) puts over half of its time in the bench's scheduling: trigger
  evaluation 16 %, clocking-block sampling 11 %, the per-VC driver and monitor coroutines that wake
  every core cycle (32 of them at SOCKET) 12 %, coroutine resumes 9 %; the design's own evaluation
  is spread thin. The lane model's recovered clocks (a phase step of 13 ps per lane) make every
  lane's receive edges a time step of their own, each paying the trigger evaluation. Next steps,
  each to be measured: one driver and one monitor process per direction in place of one per VC,
  receive clocks of a direction on fewer distinct edges (keeping the per-lane skew in bits and the
  elastic buffers' different phases that the SKIP tests rely on), and the latency sweep's points at
  SOCKET.
- Sideband repair ahead of queued packets: not built. A priority or reserved slot cannot make
  the sideband path faster than the in-band repair: one 64-bit packet alone is about 75 bit
  periods of 2H core cycles (about 940 lane cycles at the reset divider H = 8, 470 at the
  fastest H = 4), more than the whole in-band repair, whose far end sees this end's TS1 about
  65 + L lane cycles after the death. Measured with the same test and seed, sideband up and
  sideband stuck (`c2c` sb_repair, TESTCHIP seed 1): 402 and 402 lane cycles from the death to
  the link up again.
- Reed-Solomon FEC per flit (a feature of the next release): built through the block and checked
  by the unit benches (`fec`, `tx_path` fec, `link` fec, `lane` fec_*, `regs`, `dbg` fec) and by
  six top-level tests at both configurations (`c2c` fec_tput, fec_latency, fec_ber, fec_burst,
  fec_neg, fec_inj; seed 1 per landing, seeds 2 and 3 in the regression, not run yet). The
  top-level tests write FEC_CTRL.REQ and apply it while the PHYs' transmit ready holds the link
  reset, which latches the offer; the FEC counters are checked by those
  tests' own counter plans against the lane model's reference decoder, not by the bench's
  general counter check (which is off in them). Not done: the layout of `gys_fec` to the end
  (stopped in global routing; +21.6 ps after the clock tree, `make pnr` item above); the
  packer's timing with the 14-slot mode is met in `make synth` (above).
- Cut-through receive with late poison (next release): built (features above), with the
  `rx_path` bench's cut-through tests and fifteen top-level `ct_*` tests (with `ct_len`) at both
  configurations. At SOCKET the lane-to-core FIFO does not fill: the receive check streams the
  entries of a data flit only when its SEQ (read from row 0) is E, so the flits discarded in an
  error episode cost the receive buffer no rollback (cut-through page, Sizing of the
  lane-to-core FIFO). All fifteen pass at TESTCHIP, seed 1; at SOCKET two are known failures
  (`dv/known_failures`), both target misses: `ct_loss` (140.9 lane cycles lost for one bad flit
  at full load with a 100-lane-cycle round trip, against 140) and `ct_latency` (54.1 core
  cycles to the far TLAST, worst of the sweep A to B, against 52). The planted double-replay bug
  in cut-through (`dv/planted/bugs.ct.tsv`, kept out of `bugs.tsv`) was not run again. Only the
  `ct_*` tests run in cut-through, not the whole top-level suite; cut-through with FEC on is not
  tested. A residual sizing limit: at TESTCHIP a rollback of 13 to 15 pages followed at once by
  a streamed flit (a second fault within a round trip) would fill the FIFO. The placement of
  `ct_seq_wrap` at SOCKET finds a suitable straddled flit before the wrap with about 92 %
  chance per wrap; otherwise its abort is left to chance (only seed 1 run at SOCKET).
- `fec_lane_fail` at SOCKET (`dv/known_failures`): the test's stimulus (single wire bit errors
  every 150 lane cycles on random lanes) fails no lane by BIP in its second round over nine
  lanes, so its scenario is not reached; it passes at TESTCHIP. Its twin `fec_lane_death` (a lane
  dying in FEC mode, which showed the FEC verdict assertion of the receive check) passes at both.
- Low-power link state with its quiesce handshake (next release): specified
  (`doc/spec/low_power.rst`, with the planned register fields, events, ports and tests), not
  built; nothing of it is in the RTL or the environment, and none of its tests has run.
- Not built, next release: bonding of two links into x16, the 128-bit-per-lane PHY interface.

Design weaknesses:

- Receive latency: the damaged-AM test is a 40-bit mismatch count, so the receive
  classification gained a register stage on every lane (one lane cycle): the lane path is at 15
  lane cycles, its budget with no margin (`lane` latency), and the receive front end through
  deskew at about 13.7 core cycles at the worst phase, above its 12-cycle share of the latency
  budget (architecture page); the idle-latency target still holds (57.7 core cycles worst, A to
  B, SOCKET `c2c` latency, against 60). The counter check's in-flight allowance uses 14 core
  cycles for that stage.
- Lane-state generation: 8 bits, stepping once at most between two TS or repair requests an
  end sends, so no run of clears, link resets or returns between two of its TS can hide a
  change (`gen_clears`). A change still hides after 256 steps (or a multiple) of the far end
  while this end cannot receive on the failed lane: for instance the far end's software
  clearing 256 times while the wire from it is broken; the lane then stays failed until the
  next clear or link reset at either end (unit page train, Far-end return). The TS pattern
  gave six of its sixteen bits to the generation (ten bits now), and the FEC offer doubled the TS
  block types (TS1F, TS2F), so before alignment a data block passes for an inverted TS about once
  in 65,536 instead of once in 8.4 million (the training tracker takes it as a bad TS; the
  aligned lanes have inverted decode off).
- AM interval: each end sends its own in every TS in units of 32 data blocks (the register's bits
  4:0 are ignored) and the deskew uses the far end's; the sideband's training-parameter mismatch
  flag still reports two different AM intervals, although they work together. With the far
  end's `am_interval` 0 the lane behind an alignment loss is found by majority, none at x2.
- Lost link: repair reports wait until no lane has newly failed for 64 lane cycles and are
  dropped while no enabled lane has lock, so every real repair report leaves 64 lane cycles
  later than before (lanes lost a few lane cycles apart need it: `far_reset_stagger` fails
  without it); a lost link whose lanes lose lock more than 64 lane cycles apart, or where
  one enabled lane keeps its lock, is still reported lane by lane (the far end's link reset or
  block reset then makes such requests stale through the generation).
- Elastic-buffer overflow: every lane of a direction shares the two clocks, so several buffers
  overflow together. Lanes that dropped the same number of blocks stay aligned and show BIP
  errors, which over `bip_thresh` fail a good lane. After the retrain the restarted buffer and
  a lane still near full differ by up to 8 blocks until SKIP deletion recentres them: at
  TESTCHIP (4-block deskew) the receiving end took 2,031 lane cycles to come up (`eb_overflow`,
  seed 1; about 600 at SOCKET) while the far end was up and sending.
- Near-end loopback: LOOPBACK is a link-reset field, taken only at a link reset of this end
  (software pulses LINK_DISABLE around the change), so what this end sends after entering or
  leaving the loopback belongs to a new link (CK_INIT with SEEN 0): no ACK or credit count of
  the looped link reaches the far end. A looped lane sends all zeros to the PHY, so the far end
  sees it lose lock and fails its lanes; when no lane is left to train the far end takes the
  link reset at once and relinks at full width when the looped end comes back (`reg_loopback`).
  The specification says nothing about the far end during a loopback, nor about messages in
  flight when LOOPBACK changes (the test drains the link before each switch).
- Link reset in the receive buffer: an entry that a pipeline stall keeps in the router through a
  whole link reset is dropped in the first cycle after it, and an entry offered during a link
  reset is taken and dropped; neither is counted by any event. Without the drop its report could
  come after the first grant that the credit unit sizes from its sample. At the top level the
  link reset lasts 16 lane cycles or more and a stall a few cycles, so the drop is rare there;
  the first grant after a link reset comes 8 core cycles after it (the first round grants
  nothing). After every link reset the buffer cuts each VC's open message (the slots after its
  last message end), with `o_slot_ready` low for 3 to 11 core cycles; a message dropped so is
  counted by no event (an aborted one by RXB_ABORT). A link reset that starts while a cut still
  runs makes the router's entry old, so it is dropped (rare).
- Lane return: a stale repair request that arrives within about 130 + 2L lane cycles of a clear,
  before the far end's TS with its new generation, is still taken, and the far-end return then
  undoes it at once (the clear holds at both ends, one extra retrain); a lane that corrupts TS
  but keeps its lock at both ends is failed NO_TRAIN at both ends, counted by both and returned
  at the hold-off's rate (one retrain after 4,096, 8,192, 16,384, then every 32,768 lane
  cycles) for as long as it corrupts; when both directions of a lane broke and only one heals, the
  end that sees its wire back costs one retrain; a lane's return rate, halved at each return by
  its own count, comes back only with a clear or a link reset.
- Deskew: a lane later than the FIFO is failed only at the alignment watchdog's expiry (the
  reset value 65,536 lane cycles; the tests set 4,096 and 6,000); a skew of half the far end's
  AM interval or more cannot be told from the early lanes' (hundreds of blocks, far beyond any
  FIFO). The naming with an AM interval of 0 and the naming of an overflow while aligned have
  no test.
- Credit flits: the spacing of standalone credit flits (16 lane cycles) and the bound on a
  waiting credit report (8 lane cycles) are set for the 500 MHz core and 390.625 MHz lane clocks:
  with a slower core clock a request may get one unneeded credit flit (harmless). The framer's
  report ports keep their names `o_credit_flit_sent` and `o_credit_sent_cum` although they
  report every control flit.
- Software that fails every enabled lane (FORCE_FAIL) gets a link reset, which clears the
  software failures with the rest; to keep a lane out, it is disabled in LANE_ENABLE.
- Register unit: the REMOTE window is a register-bus port of its own (`win_*`), apart from the SB
  block's. A PRBS_ERR_CNT write waits until the lane's gys_pcs has cleared its count in the
  lane's receive clock and the cleared count is back in the core domain, so a lane domain held
  in reset (or without its clock) while the core domain runs, or a lane whose receive clock has
  stopped outside a receive reset (a PHY that stops its recovered clock), holds that write, and
  the core-domain executor behind it (remote accesses to STATUS, IRQ, DBG, SB), until it runs.
  PRBS_ERR_CNT restarts at zero with the lane's receive reset (every LOOPBACK change). The
  PRBS_ERR event of the debug counters and trace still crosses as one pulse per lane cycle, so
  under a burst of more than one wrong bit per word it lags the wire (exact, never lost while
  fewer than 65,535 bits wait); PRBS_ERR_CNT does not.
- Debug unit: the trace captures any 11 (TESTCHIP 9) consecutive cycles of events without a
  drop, however many per cycle; longer bursts above one event per cycle drop whole cycles
  (counted in TRACE_DROPPED). Lane events are stamped at the core cycle they leave the
  crossing. The drain streams one-beat bursts at one per cycle only while each B comes within
  3 core cycles of its burst's last W beat (8 bursts outstanding).
- Sideband: the far end's training parameters are only reported (width negotiation stays
  in-band); an access that fails by timeout may still have been done at the far end; one EVENT
  is in the window at a time, so a cause change waits for the acknowledge of the EVENT before
  it (one round trip, more with resends), and two rises of one cause within that time reach the
  far end as one high level (one far-end interrupt); `SB_TIMEOUT` must exceed the round trip,
  about 350 x H of the far end (the reset value fits H up to 10).

Verification gaps:

- `fec` bench: the uncorrectable-rate interrupt (`o_irq_unc`) is only checked to stay low during
  reset; the bytes of an uncorrectable copy beyond 236 to 251 are not checked (the FEC page leaves
  them open); the pattern classes are sampled (24 cases per class and width per seed), not
  enumerated.
- `sb` event_pulse: that the EVENT carrying a pulse was built after it is judged from the start
  of its first sending on the wire; an EVENT built just before a pulse and sent after it (a wait
  for the transmitter) would pass for it. In `regs` wr_rd, a read returning the snapshot from
  before the clear is caught on the remote port, where the read follows the write's answer within
  a few core cycles; an APB read arrives later, mostly after the snapshot has caught up.
- `make regress` has not been run whole since the run sets were split: its lines that were in
  the earlier per-landing set passed there, and the top-level runs on seeds 7 and 8 passed at
  TESTCHIP; at SOCKET they and the new tests' regression seeds have not been run. On this
  release's RTL the `rx_path` bench's whole regression set passed (99 runs, both configurations,
  `RUN_SET=regress dv/bin/run_tests '^rx_path$'`).
- The same bench and seed can take a different course with and without `--coverage-line`
  (seen in `tx_path`, whose poison test had a timing hole that this exposed and that is now
  closed); the cause is not known, so a seed's outcome may change with build flags.
- Latency sweep: end A to end B only; at TESTCHIP the offsets are not locked to the flit grid
  (16 lane cycles there) and no target applies.
- Gate level: zero-delay (no SDF, no timing checks), TESTCHIP only, one test on one seed; the
  lane-repair and race probes are tied off there. The per-unit cell counts of `make synth` are
  Yosys generic gates of the hierarchical pass; only the flop column compares with the netlist.
- Formal: the `gys_credit_rx` harness takes reports of slots from before a link reset up to four
  cycles after it; that `gys_rx_buf` makes none later is its assertion `a_old_in_reset` and the
  rx_path test `reset_entry`, checked in simulation only; with that assumption its two proofs took
  146 s of CPU (85.7 and 59.9 s, load average above 20, against 70 s before), so `make formal` is
  about 220 s of CPU, above the three minutes aimed at. The free list (`gys_rx_buf_free`) is proved
  at four pages per bank and only bounded (16 cycles) at eight; the pick is proved to grant only
  VCs whose registered credit flag is set, but that the flag is set only with credit for the head
  message and the slots in flight is an assertion of `gys_tx_qos_vc` (and of `gys_tx_qos`, for the
  grant and the output stage) checked in simulation only; the `gys_sb_link` proof takes its
  keepalive decision from the block.
- Mutants: two of the 30 are waived (M04: the receive buffer's write starvation guard forced on
  costs only read bandwidth, and no TESTCHIP rx_path check has a bandwidth bound it misses;
  M27: a reset value of `gys_dbg` replaced before any consumer can be enabled). The campaign
  relies on the runs' objects in `build/ccache` (in `make ci` it starts after the runs).
- `reg_credit_thresh` predicts one case exactly and bounds the others (the specification fixes
  neither the timing of grants nor the pool's lending). `reg_loopback` changes LOOPBACK only
  while LINK_DISABLE holds the link down and does not predict replay or NACK counts during the
  loopback; the muted PHY word is not checked under transmit polarity inversion.
- Not tested at the top level: the far end's near-end loopback. The event counters are compared
  at the end of every top-level test but `far_reset`, `far_reset_stagger`, `block_reset_idle`,
  `reg_loopback`, `reg_credit_thresh`, `sb_crc_inject`, `link_disable` and `enable_return`
  (reasons on the bench page, Counters); per run the events the bench cannot
  predict are set aside and printed: the receive-side counts under faults the lane model cannot
  place in a flit (random errors, dying lanes, corrupted AMs, payload flips, register
  injections), RETRAIN once a channel trained (the wire shows training phases, not retrain
  starts), ALIGN_LOST, LANE_FAIL and LINK_DOWN with a lane fault, PACK_FLIT and RX_DATA across a
  link reset, TIMER_EXPIRY under random errors; after a retrain the transmit counts are only
  bounded from below, except in `retrain_counts`, which compares them with the flits on the
  wire; every transmit count may lag the lane model by the flits of its own channel between
  their header's entry and their count (a flit time and the counter pipeline).
  Each test's own events (PACK_TIMEOUT, CREDIT_REQ, the sideband events, CREDIT_STALL,
  TOKEN_EMPTY, INJ_POISON, RXB_LEN_ERR, the per-lane groups, AM_BAD, RXB_ABORT) are selected
  in the tests that cause them and predicted exactly or within a stated range (bench page,
  Counters). Never selected: RXB_OVERRUN of VCs 6 and 7; at TESTCHIP (eight counters) HDR_ERR of
  lane 2 and SKIP_INS/SKIP_DEL of lanes 1 and 2; RXB_LEN_ERR is selected but no top-level test
  can make one (the sender's framing check drops a message over five slots, and a damaged flit
  fails its CRC). The trace compares every entry type of groups 0 and 2 to 6 but PACK_TIMEOUT,
  CREDIT_REQ, CREDIT_STALL and TOKEN_EMPTY (counted only), and groups 1, 7, 8 and 9 in
  `dbg_trace` (an injected sync-header flip, the keepalive frames, SKIP corrections, a lane
  death); the timed codes (lane models, reference model) within windows of tens of core
  cycles, not cycle-exact, since the bench does not model the pipelines between the channel and
  the events.
- Line and branch coverage comes from every unit bench at both configurations and the
  top-level bench at TESTCHIP; the SOCKET top-level bench is built without `--coverage-line`
  (its covergroups stay), which takes a third off its C++ and 7 % off its runs
  (`dv/top/c2c/vflags`). A line that only the SOCKET top-level runs reach is therefore not
  counted as covered.
- Coverage: the reachable lines and branches not hit (`build/cov/uncovered`) are the saturation
  of wide counters and timers, a few protocol-error paths and deskew, credit-borrow and
  replay-end corner cases; no test was added for them.
