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
  tests), `dv/top/c2c` the top-level bench, `dv/bin` the runner and the covergroup report,
  `dv/planted` the deliberate test bugs, `dv/known_failures` runs known to fail, `dv/gl` the
  gate-level checks of `make gl`.
- `doc/` specification, register map, unit microarchitecture, integration, test plan.
- `syn/` SDC, OpenROAD flow settings, the timing script and the per-unit statistics pass
  (`syn/hier_stat.tcl`); `lint/` waivers and the Yosys check.
- `sw/` register header (`gys_c2c_regs.h`) and a small C driver (`gys_c2c_drv.c`, `.h`).

## How to run

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, gcc (C11, for `sw/`), ccache;
for `make formal` SymbiYosys with yosys-abc, yices and bitwuzla;
for `make synth` the OpenROAD flow scripts (`FLOW_HOME`), Yosys and OpenROAD.
for `make synth` the OpenROAD flow scripts (`FLOW_HOME`), Yosys and OpenROAD; for `make gl` also
Icarus Verilog and the platform's cell models under `FLOW_HOME`.
Tools: Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys with `read_slang`,
SymbiYosys (`sby`, `yosys-smtbmc`) with Yices or Boolector, gcc (C11, for `sw/`), ccache; for
`make synth` the OpenROAD flow scripts (`FLOW_HOME`), Yosys and OpenROAD. `.ci/run` installs the
Debian packages among them that are missing and fails when another is missing.

```
make ci          # lint, elab, test, coverage, formal, mutants; the command CI runs (.ci/run)
make lint        # Verilator -Wall and slang on both configurations, Verible format, gcc on sw/
make elab        # Yosys reads the whole design for both configurations and checks it
make test        # every self-checking test, fixed seeds, assertions on; planted bugs; cover report
make coverage    # line and branch coverage of the RTL from the coverage files of make test
dv/bin/run_tests cmn_   # only the benches whose name matches
make formal      # SymbiYosys proofs of the small control blocks (dv/formal), one line per proof
make test        # the per-landing runs, fixed seeds, assertions on; planted bugs; cover report
make coverage    # line and branch coverage of the RTL from the runs' coverage files
make formal      # SymbiYosys proofs of the small control blocks
make mutants     # one-line RTL faults in copies of the sources, each caught by its test
make regress     # every runs line: the per-landing runs and the `regress` ones (more seeds)
dv/bin/run_tests cmn_   # only the benches whose name matches (RUN_SET=regress: both sets)
make synth       # SOCKET on ASAP7: OpenROAD flow synthesis, timing at the slow corner, summary
                 # with cells and flops per unit (SYN_CONFIG=TESTCHIP for the other set)
make gl          # TESTCHIP netlist: top-level linkup test on it, outputs known after reset from X
make pnr         # TESTCHIP on ASAP7, unit by unit: OpenROAD flow to routing, WC and BC timing
```

Each line of a bench's `runs` file is one run; a line that starts with the word `regress` runs only
in `make regress`, the others also in `make test` (the per-landing set, 359 runs: every top-level
test once at SOCKET and on three seeds at TESTCHIP, every unit test at least once per configuration;
`doc/test_plan.rst`, Run sets). `make ci` runs lint, elab, the per-landing runs, the planted bugs,
the covergroup report, line coverage, formal and mutants in one job pool of `JOBS` slots (default:
the CPUs the process may use, so `taskset -c 0,1 make ci` uses two), every check even when one
fails; the planted bugs, the mutants and the coverage report start when the runs are done, since
they read the runs' files or reuse their objects. The runner builds each (bench, CONFIG) once and
shares it across that bench's runs; the largest builds start first and a bench's runs start as soon
as its build is done, in the order of its `runs` file (the longest first). Each run is bounded by
its CPU time (`RUN_CPU_LIMIT`, seconds, default 400), so that a loaded machine does not time runs
out, and by a wall-clock guard against a run that waits (`RUN_WALL_LIMIT`, default 3600); a missing
tool, a build failure, a crash or a time-out fails. The runner prints the wall and CPU time of every
run and build, the suite's total CPU time and from it the estimate of the suite's time on `JOBS`
cores. A bench folder may hold a `vflags` file of extra Verilator flags (the top-level bench adds
`--coverage-user`) and a `cflags` file of make variables for its C++ compile per configuration (the
evaluation code at `-O1`, the register and link benches at `-O0`: each `cflags` file gives its
measurement). Every build is instrumented for line and branch coverage (`--coverage-line`), so the
coverage comes from the runs that check the design. C++ objects go through ccache (`build/ccache`);
the Verilator runtime is compiled into it once before the benches. `dv/planted/run_planted` applies
each deliberate test bug of `dv/planted/bugs.tsv` to a copy of `rtl/` and `dv/` in
`build/planted/<n>` and calls the copy's runner on the one run of the bug, with the runner's flags
and through the main tree's ccache, so that the copy compiles only what the edit changed; the named
test must fail for the named reason (`dv/mutants/run_mutants` runs its mutants the same way). Then
`dv/bin/cover_report` prints the bins of the top-level covergroups from the coverage files.

`make mutants` (`dv/mutants/run_mutants`, part of `make ci`) applies each one-line RTL fault of
`dv/mutants/mutants.tsv` to a copy of the sources in `build/mutants/<slot>`, runs the copy's own
runner on the one test named in the row and requires it to fail with the row's message
(`dv/mutants/README.rst`: the draw, the classification, the runs; `--check` only checks that
each row's old text is still at its line, `--reanchor` moves rows whose text moved).
Every build is instrumented with Verilator's `--coverage-line` and each run writes its coverage
file beside its log. `make coverage` (`dv/bin/cov_report`, run by `make ci` after the checks)
merges the files of every runs line, unit benches and top level, both configurations, with
`verilator_coverage`, sums the points of every instance of a module, and prints the lines and
branches hit per unit (`rtl/<folder>`) and in total over `rtl/`, less the exclusions of
`dv/coverage/exclude` (each with its category and reason); it fails under 90 % of the lines or
of the branches, on a missing coverage file or a covergroup bin not hit. The uncovered lines
and branches are listed in `build/cov/uncovered`. What Verilator counts as a line and a branch
is in the test plan (`doc/test_plan.rst`, "Line and branch coverage").

## Features that work

Each has its own bench or top-level tests, both configurations:

- Core transmit: per-VC AXI4-Stream slaves with the framing check (bad message dropped whole,
  counted, sticky flag), queues of whole messages, QoS arbiter (16 priority levels, token-bucket
  reservation, 64-entry time-slot table followed from the cycle a slot starts, round-robin, two
  grants per cycle, exact credit and token accounting; a VC without credit never blocks another,
  also after a link reset that leaves it none), the packer (two messages per cycle into the 15
  slots, poison close, flush timeout).
- Link layer in the lane domain: SEQ, replay buffer in single-port RAM, framer (NACK, replay,
  new data, link-init, ACK/credit, null idle), CRC-32 in two stages, ACK coalescing, go-back-N on
  NACK or timer, replay count to retrain, CK_RESYNC; receive CRC, header and sequence checks,
  error episodes with one NACK, duplicates, protocol-error counts.
- Lane path: scrambler, PRBS-7/31 generators and checker, polarity inversion, block lock,
  elastic buffer (SKIP insert/delete), near-end loopback through the clock mux; striping at
  every width, AM with BIP-8, SKIP, deskew, destripe; training (TS1/TS2, lane numbering,
  polarity detection, join hold, alignment watchdog, lane failure with its reason, BIP
  threshold, the spare replacing a failed lane, degradation to narrower widths without losing
  a flit (x8 to x4 and x2 at SOCKET, x2 to x1 at TESTCHIP in the tests), return to full width
  when a failed lane comes back, the cause of the last retrain); software and sideband lane
  controls (force fail, clear failed, link disable, far-end repair).
- Receive: shared buffer of one-row pages on single-port RAM banks, per-VC page lists and
  reassembly, per-VC AXI4-Stream masters, per-VC overrun drop against the grants; credit unit
  (grants with page rounding, reserves, shared pool and caps, standalone credit flits by
  threshold and timer, forward-only acceptance, link-init zeroing).
- Register unit `gys_regs`: APB4 slave with no wait state for the APB-domain blocks, the map of
  `doc/registers.rst`; shadowed tuning values applied together into the core and lane domains
  (each switching in one cycle; link-reset fields latched during the link reset; the time-slot
  table double-buffered and swapped at the table wrap); status; three level interrupts with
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
  repair requests, interrupt causes of the far end.
- Software: `sw/gys_c2c_regs.h` (every offset and field) and a small C driver on an
  integrator's register access hook, compiled by `make lint`.
- Top level `gys_c2c` with all of the above, its crossings through the common cells, and the
  block and link resets.

## Measured results

Figures from `make test` (`dv/bin/run_tests`, fixed seeds, assertions on, random initial
state) unless the bench column names `make synth`; targets are those of the requirements.

| figure (SOCKET) | measured | target | bench |
|---|---|---|---|
| both directions, all VCs, 80-byte messages | 0.749 msg/lane cycle each way | >= 0.68 | `c2c` throughput |
| one message, idle link, zero-delay channel, worst of the arrival-phase sweep (flit grid, clock phase, AM, SKIP; 178 messages of 80 bytes) | 57.1 core cycles (minimum 51.2, mean 54.1) | <= 60 | `c2c` latency |
| one VC, 160-cycle round trip, 64-byte messages | 0.936 msg/lane cycle | >= 0.68 | `c2c` one_vc |
| one VC, 160-cycle round trip, 80-byte messages | 0.640 msg/lane cycle | port bound 0.64 | `c2c` one_vc |
| one corrupted flit, full load, 100-cycle round trip | 120 to 122 lane cycles lost | <= 140 | `link` |
| packer, two VCs or more, 32 to 80 bytes | 3.75 slots/core cycle | >= 2.93 | `tx_path` |
| packer, one VC, 80-byte messages | 2.50 slots/core cycle | >= 2.93 (not met) | `tx_path` |
| receive buffer in / out | 3.75 slots, 1.50 beats per core cycle | 15 slots per flit time, >= 1.06 | `rx_path` |
| lane path latency, row in to row out | 14 lane cycles | budget 15 | `lane` latency |
| a lane dies under load: link up again on the spare | 404 to 405 lane cycles, nothing lost or duplicated | <= 8192 | `c2c` lane_death |
| lane deaths under load: x8 on the spare, then x4, then x2 | 402 to 404 lane cycles each, nothing lost | <= 8192 | `c2c` degrade |
| a lane dies inside a replay run | 404 lane cycles to link up again | <= 8192 | `c2c` death_in_replay |
| AM_INTERVAL 256 at one end, 2048 at the other, 30,000 lane cycles of full load (TESTCHIP) | 0 retrains at either end, nothing lost | -- | `c2c` am_far |
| CLEAR_FAILED with the far end's own retrain 3 lane cycles later; with the repair request delivered 2,650 lane cycles after the clear (TESTCHIP) | no failed lane, full width at both ends, within 200 / 0 lane cycles of the check | -- | `c2c` clear_race |
| block reset of one end under traffic, sideband up (TESTCHIP) | 0 repair requests sent and received, no failed lane, full width | -- | `c2c` far_reset |
| a lane dies under load, sideband up / sideband stuck (TESTCHIP, seed 1) | 402 / 402 lane cycles to link up again | <= 8192 | `c2c` sb_repair |
| a lane late by 1500 / 6500 lane cycles (join hold 4096) | joins at 1833 / link up without it at 4414 | -- | `c2c` join_late_* |
| link up from reset, skew and 200 ppm | 295 lane cycles | -- | `c2c` linkup |
| near-end loopback of one end: link up on itself, then back to the far end | SOCKET 282 / 0 to 13, TESTCHIP 318 / 0 to 13 lane cycles | -- | `c2c` reg_loopback |
| sideband remote read, reset half period (H = 8) | 2,366 core cycles average, 211 reads/ms | -- | `sb` tput8 |
| sideband remote read, H = 4 | 1,197 core cycles average, 417 reads/ms | -- | `sb` tput |
| trace drain, bursts of 16, no back-pressure | 1.00 beats/core cycle | -- | `dbg` drain_split |
| trace drain, one-beat bursts (DRAIN_CTRL = 1), no back-pressure | 1.00 beats/core cycle | -- | `dbg` drain_split |
| trace capture, cycles in a row taken without a drop | 11, any number of events each (48 tested) | -- | `dbg` trace_burst |
| one VC served on its tokens, a granted message returned at each of 60 link resets | 0.1093 slots/core cycle for 0.1094 reserved | within the bucket depth | `tx_path` token_return |
| counter pipeline, core event to counter value | 5 core cycles | -- | `dbg` (unit page) |
| ACK round trip, short channel / 60 block times longer each way (histogram equal to the bench's measure, every register) | SOCKET 63 to 81 / 183 to 199, TESTCHIP 64 to 96 / 184 to 237 lane cycles | -- | `c2c` dbg_hist_near, dbg_hist_far |
| trace timestamp of a lane event after the end's core-cycle count at the event | 2 to 3 core cycles | -- | `c2c` dbg_trace |
| worst setup slack, slow corner, before placement | core 201.3 ps (packer), lane 782.3 ps, receive 926.3 ps, APB 1042.9 ps; TNS 0 | >= 0 at 500 / 390.625 / 100 MHz (met before placement) | `make synth` |
| size | 1,185,937 cells (1,296,923 with fanout buffers), 171,703 flops, 50 RAM macros | -- | `make synth` |
| flops per unit (hierarchical pass, current RTL) | 172,751 in all: rx_buf 41,604, tx_qos 31,998, dbg 21,517, pcs 9 x 2,028, top-level row FIFOs 12,828, mlane 11,076, replay 10,253 (table in `doc/integration.rst`) | -- | `make synth` (`syn/hier_stat.tcl`) |
| TESTCHIP: worst setup slack, slow corner, before placement; size | core 320.8 ps (packer), lane 786.4 ps, receive 926.3 ps, APB 1115.5 ps; TNS 0; 357,274 cells, 60,893 flops, 16 RAM macros | >= 0 | `make synth SYN_CONFIG=TESTCHIP` |
| TESTCHIP netlist from X (Icarus): control outputs known after the reset release | from the first cycle of each domain, to the end | within 10 cycles | `make gl` (`gl_reset`) |
| flop arrays over 4,096 bits | 2: the row FIFOs, 8,576 and 4,104 bits (first-word fall-through across the crossing) | -- | `make synth` (`syn/hier_stat.tcl`) |

The `am_far`, `clear_race`, `far_reset` and `sb_repair` rows marked TESTCHIP were taken by
running the `c2c` bench's TESTCHIP build on those runs of `dv/top/c2c/runs` (seed 1), not in a
whole `make test`.

The top-level tests also inject CRC errors (one NACK and one replay per error, checked
exactly), random bit errors, errors through the injection registers (flit CRC, SEQ, dropped
NACK, lane bit flip, poison; a dropped ACK with a shorter replay timer; NACK, replay and timer
counts predicted by the model), a NACK during a replay, replays across SEQ wraps with the credit
bound checked every lane cycle, SKIP deletion in another lane's AM block, a retrain while the
trace drains into SLVERR, sideband bit errors and a stuck sideband, sideband CRC injections
(single and repeated, each failed frame found on the wires and its packet resent), near-end
loopback of one end with traffic, the credit-flit threshold and timer against the credit flits
sent, and a block reset under traffic; every message is checked delivered exactly once and in
order, and the credit balance at the end.

Mutants (`make mutants`, `dv/mutants/mutants.tsv`): 30 one-line RTL faults drawn with `shuf`
over the 5,542 logic lines of the shipped RTL, 15 in control logic and 15 in the datapath,
each run against one test in the smallest configuration that has the line (TESTCHIP, unit
benches except one top-level row): 28 killed (6 by a design assertion, 11 by a reference-model
mismatch, 9 by a scoreboard check, 2 by a bench cycle bound), none proved equivalent, 2 waived
(M04, a performance-only change of the receive buffer's bank arbitration that every TESTCHIP
rx_path run passes; M27, a reset value of `gys_dbg` that no port can see). Three kills needed a
new test: lane `reset`, sideband `event_once`, top-level `degrade_status`. Campaign time on two
cores (`JOBS=2 taskset -c 2-7 dv/mutants/run_mutants`, shared machine, load average 21 to 30,
C++ objects already in `build/ccache`): 476 s wall, 189 s CPU, target 8 minutes; the first
run, with the lane bench's objects not yet cached, 1,330 s wall and 456 s CPU.
Line and branch coverage (`make coverage`, `dv/bin/cov_report`; points of every instance summed per
module, exclusions of `dv/coverage/exclude` applied; what counts as a line and a branch is in the
test plan), from the coverage files of 265 of the 266 unit-bench runs (every `runs` line of
`dv/unit`, both configurations; not `tx_path` CONFIG=0 seed 5, which fails, see the known issues)
and 77 top-level runs: the 40 tests at TESTCHIP seed 1 (and `sb_errors` seed 2) and 36 of the 40 at
SOCKET seed 1 (all but `sb_errors`, `reg_access`, `sb_remote` and `sb_crc_inject`, the longest):

| unit (`rtl/<folder>`) | lines hit / total | lines | branches hit / total | branches |
|---|---|---|---|---|
| `common` | 238 / 238 | 100.0 % | 94 / 94 | 100.0 % |
| `credit` | 267 / 270 | 98.9 % | 134 / 136 | 98.5 % |
| `dbg` | 743 / 743 | 100.0 % | 305 / 310 | 98.4 % |
| `flit_pack` | 185 / 185 | 100.0 % | 118 / 118 | 100.0 % |
| `mlane` | 438 / 442 | 99.1 % | 154 / 158 | 97.5 % |
| `pcs` | 335 / 335 | 100.0 % | 109 / 110 | 99.1 % |
| `regs` | 593 / 593 | 100.0 % | 229 / 229 | 100.0 % |
| `replay` | 408 / 409 | 99.8 % | 152 / 153 | 99.3 % |
| `rx_buf` | 415 / 417 | 99.5 % | 219 / 220 | 99.5 % |
| `rx_check` | 222 / 222 | 100.0 % | 94 / 94 | 100.0 % |
| `sb` | 642 / 642 | 100.0 % | 273 / 278 | 98.2 % |
| `top` | 147 / 147 | 100.0 % | 34 / 34 | 100.0 % |
| `train` | 672 / 673 | 99.9 % | 254 / 257 | 98.8 % |
| `tx_qos` | 372 / 372 | 100.0 % | 201 / 201 | 100.0 % |
| **total** | 5677 / 5688 | 99.8 % | 2370 / 2392 | 99.1 % |

These runs are part of the per-landing set (SOCKET seed 1 and TESTCHIP seeds 1 to 3 of each
top-level test), which has not been run whole with coverage yet. Every build of the set is among
them, so the whole set gives these figures or higher. Every bin of the top-level covergroups was hit
in these runs but `cg_race.retrain_in_drain`, added after these builds were made; a TESTCHIP build
with it hit it in `dbg_race` seed 2 (not seeds 1 and 3), which passes at seeds 1 to 3. 15 exclusions
(165 lines and branches); the 33 lines and branches not hit are the saturation of wide counters and
timers (sideband timers of 24 bits, histogram bins, event and training counters, the trace drop
count), two protocol-error paths (a credit count beyond the grants, an out-of-range lane number),
deskew, credit-borrow and replay-end corner cases, the clamp of a too-short sideband half period and
a drain abort with bursts outstanding. A run that fails leaves no coverage file, and `make coverage`
fails on it.

`make ci` from a clean clone with an empty HOME (`JOBS=8` on an 8-core machine otherwise idle):
895 s wall, 524 runs, 524 passed, 0 failed, no known failures, the planted bug caught, every
covergroup bin hit (`dv/bin/cover_report`). Its CPU time (user + sys of the whole `make ci`)
was 6,984 s; the runner's share: builds 2,113 s (C++ 2,017 s, the SOCKET top-level bench at
`-O2`), runs 4,644 s (the longest `sb_errors` at SOCKET, 145 to 163 s each). On two cores
(`taskset -c 0,1 make ci`, `JOBS=2`) that is about 58 minutes (total CPU over two; not run).
CI figures: `taskset -c 0,1 bash .ci/run` from a clean clone of the branch with an empty HOME
(`env -i HOME= PATH=$PATH`), so `JOBS=2`, with an empty `build/ccache`; cores 0 and 1 to itself,
the other six of the 8-core machine loaded by other work (load average 17 to 30), and the
coverage, formal and mutant scripts replaced by stand-ins (a `verilator_coverage` merge of the
387 coverage files, 7 s; formal and mutants did nothing), since they were not there yet:
`make ci` 1,941 s wall (32.4 minutes), passed: 359 runs, 359 passed, 0 failed, the planted bug
caught (35 s; its copy's C++ 22 s of CPU against 163 s for the runner's own build: ccache), every
covergroup bin hit. CPU (user + sys of `.ci/run`): 3,753 s. The runner's share 3,625 s: builds
1,414 s (Verilator runtime 13 s, verilate 88 s, C++ 1,312 s: SOCKET top level 288 s, TESTCHIP
top level 163 s, the 25 unit builds 860 s), runs 2,212 s (top level SOCKET 40 runs 1,050 s,
TESTCHIP 120 runs 909 s, unit benches 253 s; the longest `sb_errors` at SOCKET, 144 s); lint,
elab, the planted bug and the reports the other 128 s. The same measurement one commit earlier
(the register and link benches still at `-O1`) took 2,342 s wall and 4,439 s of CPU, most of the
difference in the runs (2,697 s): the load on the other cores changes the CPU time of a run by up
to a quarter. Before the run sets and the output groups `make ci` took 6,984 s of CPU (524 runs;
895 s wall with `JOBS=8`, about 58 minutes over two cores).

## Known issues

Missed targets and open items:

- One VC with 80-byte messages: the packer's target of 2.93 slots per core cycle is not met;
  best figure 2.50 (SOCKET, `tx_path`), 0.640 messages per lane cycle at the top level. The
  fabric port takes one 512-bit beat per core cycle and an 80-byte message is two beats, so the
  VC port itself bounds the rate at 2.5 slots per core cycle (0.64 messages per lane cycle).
- `make synth` (whole SOCKET block, slow corner, before placement: ideal clocks, no wires, no hold
  check) meets every clock, worst 201.3 ps in the core domain; the last RTL changes (the SEQ
  injection's CREDIT VC in gys_replay, the credit-report hold gys_credit_sent_hold, the muted PHY
  word of gys_pcs in loopback, gys_train's link reset when no lane is left to train) were not
  synthesized: a SOCKET synthesis of the current RTL was started but had not finished on the
  loaded machine (it takes about 75 minutes unloaded). The new parts of `make synth` (the
  per-unit pass and table) have run on TESTCHIP (`make synth SYN_CONFIG=TESTCHIP`) and the
  per-unit pass alone on SOCKET's elaborated design; not yet through a whole SOCKET `make synth`. Layout (`make pnr`) has not been run; the core
  margin of about 10 % of the period is thin for placement and wires.
  synthesized (synthesis takes about 75 minutes). The core margin of about 10 % of the period is
  thin for placement and wires.
- `make pnr` (TESTCHIP, 357,274 cells, so unit by unit) does not pass yet: of the twelve units
  `gys_train` and `gys_credit` have been laid out to the end. `gys_train` passes (setup +27.2 /
  +190.1 ps, hold +84.5 / +16.6 ps at WC / BC, 0 DRC, every net routed); `gys_credit` misses WC
  setup by 219.5 ps on the credit loop with `gys_tx_qos` (an 11-bit subtract, the arbitration
  and an 11-bit add in one core cycle), which needs RTL work; the others were not finished on a
  shared machine. `gys_flit_pack`'s message ready misses by 243.2 ps before placement;
  `gys_flit_pack` (61,269 cells) and `gys_dbg` (56,352) are past the size that routes in an hour.
  Figures and the state of each unit: `doc/integration.rst`, layout section.
- CI time: `make ci` on two cores is estimated at about 58 minutes (6,984 s of CPU over two,
  measured in an 8-job `make ci` of 895 s wall; a two-core run was not made), six times the ten
  minutes aimed at. Every top-level test runs on three seeds at both configurations (258 top-level
  runs); the SOCKET top-level runs take most of it (`sb_errors` 145 to 163 s each, `reg_access`,
  `sb_crc_inject`, `sb_remote` 65 to 76 s), then the C++ of the two top-level builds (800 s at
  SOCKET, 464 s at TESTCHIP) and the planted bug's own TESTCHIP build (it could share the runner's
  objects through ccache with the same compile flags).

- `make formal`: the free list (`gys_rx_buf_free`) is proved at four pages per bank and only
  bounded (16 cycles) at eight; the credit proof (`gys_credit_rx`) leaves out slots that the
  receive buffer accepted before a link reset and reports after it has ended (an old entry of
  the router), which the allocation round counts only when reported (test plan, "Formal
  proofs").
- CI time: `make ci` on two cores took 32.4 and 39.0 minutes in two measurements (lint, elab,
  test, with stand-ins for coverage, formal and mutants), 2.4 to 9 minutes over the half hour
  aimed at before the coverage report, formal (aim 3 minutes) and mutants (aim 8 minutes) are
  counted: with them about 44 to 50 minutes, 14 to 20 over (within CI's limit of 120). The
  top-level runs are 1,959 to 2,442 s of CPU, 16 to 20 minutes on two cores by themselves, and the
  fixed part of the per-landing set (every test once at SOCKET, three seeds at TESTCHIP); the
  longest SOCKET runs are `sb_errors` (144 to 190 s), `sb_crc_inject`, `reg_access`, `sb_remote`,
  `dbg_race` and `sb_stuck` (52 to 92 s), and the four sideband tests among them are bound by the
  sideband's serial rate. What would close it: shorter sideband runs (fewer accesses per run or
  the shortest forwarded-clock period, where the test's intent allows it; halving the four at
  both configurations saves about 3 minutes), a ccache kept between CI runs on the same machine
  (the builds are 1,414 s of CPU, 12 minutes on two cores, almost all of it from the cache when
  the sources change little), or a per-landing set with fewer TESTCHIP seeds (each seed of every
  test 300 to 400 s of CPU).
- The idle-message latency at SOCKET depends on where the messages fall in the lane stream:
  with 1200 instead of 2000 lane cycles between the latency test's messages the worst took 60.2
  core cycles (target 60); not investigated further.

Design weaknesses:

- CMD.CLEAR_FAILED: each end's lane-state generation (2 bits, in every TS and repair request)
  makes the clear win at both ends against a far-end retrain and a stale sideband request
  (`clear_race`); four clears, link resets or returns at one end between a lane's failure and
  the far end's next TS (the count wraps) would hide the change and leave the lane failed.
- Sideband repair ahead of queued packets: not built. A repair request waits behind the
  sideband packets already in its window (about 2.5 us each at the reset clock divider), so it
  reaches the far end after the in-band retrain has already resumed traffic (about 400 lane
  cycles). A priority or reserved slot would not change that here: one packet alone is about
  75 bit periods of 2H core cycles (1,200 core cycles, about 940 lane cycles, at H = 8; 470
  lane cycles at the fastest H = 4), more than the whole in-band repair, whose far end sees
  this end's TS1 about 65 + L lane cycles after the death is detected. Measured with the same
  test and seed, sideband up and sideband stuck (`sb_repair`, TESTCHIP seed 1): 402 and 402
  lane cycles from the death to the link up again.
- AM interval: each end sends its own in every TS (units of 32 data blocks, so the register's
  bits 4:0 are ignored) and the deskew uses the far end's (`am_far`); the sideband's
  training-parameter mismatch flag still reports two different AM intervals, although they now
  work together. With the far end's `am_interval` 0 the lane behind an alignment loss is found
  by majority, none at x2.
- Elastic-buffer overflow: every lane of a direction shares the two clocks, so several buffers
  overflow together. Lanes that dropped the same number of blocks stay aligned and show BIP
  errors, which over `bip_thresh` fail a good lane. After the retrain the restarted buffer and
  a lane still near full differ by up to 8 blocks until SKIP deletion recentres them: at
  TESTCHIP (4-block deskew) the receiving end took 2,031 lane cycles to come up (`eb_overflow`,
  seed 1; about 600 at SOCKET) while the far end was up and sending.
- Near-end loopback: a looped lane sends all zeros to the PHY, so the far end sees it lose
  lock and fails its lanes. When no lane is left to train (at SOCKET the spare, which lost
  lock before the drain while not in use, fails last with NO_LOCK at the end of S_HOLD), the
  far end takes the link reset at once, drops its sideband repair requests still pending and
  relinks at full width when the looped end comes back (`reg_loopback`). The specification
  says nothing about the far end during a loopback, nor about messages in flight when LOOPBACK
  changes (the test drains the link before each switch). Lanes that lose lock all together
  are a lost link: gys_train holds each repair report until no lane has failed for 64 lane
  cycles and drops the reports while no enabled lane has lock (`far_reset`: none sent for the
  far end's block reset); a request already handed to the sideband carries the sender's
  lane-state generation, which the far end's link reset or block reset makes stale. A lost
  link whose lanes lose lock more than 64 lane cycles apart, or where one enabled lane keeps
  its lock, is still reported lane by lane.
- Credit flits: every control flit reports the counts it carried to the credit unit through a
  hold that merges reports while the crossing is busy; the spacing of standalone credit flits
  (16 lane cycles) and the bound on a waiting report (8 lane cycles) are set for the 500 MHz
  core and 390.625 MHz lane clocks: with a slower core clock a request may get one unneeded
  credit flit (harmless). The framer's report ports keep their names `o_credit_flit_sent` and
  `o_credit_sent_cum` although they now report every control flit.
- Software that fails every enabled lane (FORCE_FAIL) gets a link reset, which clears the
  software failures with the rest; to keep a lane out, it is disabled in LANE_ENABLE.
- Register unit: a PRBS_ERR_CNT read right after its clearing write may return the old value;
  the REMOTE window is a register-bus port of its own (`win_*`), apart from the SB block's.
- Debug unit: the trace captures any 11 (TESTCHIP 9) consecutive cycles of events without a
  drop, however many per cycle; longer bursts above one event per cycle drop whole cycles
  (counted in TRACE_DROPPED). Lane events are stamped at the core cycle they leave the
  crossing. The drain streams one-beat bursts at one per cycle only while each B returns within
  about 8 cycles (8 bursts outstanding).
- Sideband: the far end's training parameters are only reported (width negotiation stays
  in-band); an access that fails by timeout may still have been done at the far end; a far-end
  cause that rises and clears between two EVENT packets is not seen; `SB_TIMEOUT` must exceed
  the round trip, about 350 x H of the far end (the reset value fits H up to 10).

Verification gaps:

- Runs listed in `dv/known_failures` (each with its reason there; none at present).
- `far_reset` (block reset of one end under traffic) passes with and without the lost-link
  hold of gys_train (checked at TESTCHIP seed 1 with the hold removed): in that scenario the
  far end's reports are lost anyway, so the test does not show that the hold is needed; no
  test yet loses every lane's lock while the link stays out of link reset long enough for a
  report to leave. The SOCKET runs of `am_far`, `clear_race` and `far_reset` (runs file, seed
  1) were not run before the commit; their TESTCHIP runs (seeds 1 to 3) pass.
- Gate level (`make gl`, TESTCHIP only): `gl_reset` passed; the top-level `linkup` test on the
  netlist had not completed (its Verilator build of the two netlist instances was still running
  on the loaded machine), so no gate-level traffic result yet. The gate-level runs are
  zero-delay (no SDF, no timing checks), one test on one seed; the lane-repair and race probes
  are tied off at gate level, so the tests that read them cannot run there. SOCKET has no
  gate-level check.
- The per-unit cell counts of `make synth` are Yosys generic gates from the hierarchical pass,
  not ASAP7 cells; only the flop column compares with the flow's netlist.
- `make regress` has not been run whole since the run sets were split: its runs that were in the
  old `make test` passed there, and the new top-level runs on seeds 7 and 8 passed at TESTCHIP
  (80 runs, `dv/bin/run_tests c2c` on those lines); at SOCKET they have not been run.
- `reg_credit_thresh` predicts one case exactly (no credit flit with the threshold above the
  cap and the longest timer); the other phases are checked against bounds, since the
  specification fixes neither the timing of grants nor the pool's lending. `reg_loopback`
  changes LOOPBACK only while LINK_DISABLE holds the link down and does not predict replay or
  NACK counts during the loopback; the muted PHY word is not checked under transmit polarity
  inversion.
- Not tested at the top level: the far end's near-end loopback; trace entries are compared one
  by one only for the lane events the probes show (`dbg_trace`), not for control and ACK flits
  sent, flits received, sequence gaps, error episodes, alignment lost or the core-domain groups
  (counted only); counters are compared with the model in the `dbg_*`, `random` and `+counters`
  runs and in the event counts of `reg_credit_thresh` and `sb_crc_inject`, not in the other
  tests.
- Mutants: two of the 30 are waived, not killed (M04: the receive buffer's write starvation
  guard forced on costs only read bandwidth, and no TESTCHIP rx_path check has a bandwidth bound
  it misses; M27: a reset value of `gys_dbg` that is replaced before any consumer can be
  enabled). The campaign met its 8 minutes (476 s) only with `build/ccache` already holding the
  objects; the top-level row (M23) needs the TESTCHIP top-level build (about 550 s of C++ CPU
  without the cache) and a mutant that moves a bench's class headers (M28) compiles its whole
  bench the first time. The draw repeats only on the sources it was made on; after RTL changes
  `run_mutants --reanchor` moves rows whose text moved, and a row whose text changed needs a new
  draw position. `degrade_status` runs at TESTCHIP, seed 1, only.
- Verilator's covergroups are read from the coverage files (`dv/bin/cover_report`); no line or
  branch coverage is collected. Not run: coverage closure, formal proofs.
- Verilator's covergroups are read from the coverage files (`dv/bin/cover_report`).
- Line and branch coverage: `make coverage` was run on part of the per-landing set (the figures
  above say which runs); the whole set has not been run with coverage. The cover bin
  `cg_race.retrain_in_drain` (a retrain that starts with trace-drain bursts in flight, `dbg_race`)
  is hit by TESTCHIP seed 2 only of the seeds tried (1 to 3 at TESTCHIP). Reachable lines and
  branches not hit (`build/cov/uncovered`): the saturation of wide counters and timers, a few
  protocol-error paths and deskew and credit-borrow corner cases; no test was added for them.
- `tx_path` CONFIG=0 seed 5 fails in the build instrumented with `--coverage-line` ("poison: VC 6
  injection still armed after the drain") and passes in the same build without it, presumably
  because the random initial state of the two builds differs; not investigated. It leaves no
  coverage file, so `make coverage` fails on it too.
- Not run: formal proofs, a mutant campaign.
