# Geyser-C2C: lint, elaboration and tests. Run from the project root.
#   make lint   Verilator -Wall and slang on both configurations, Verible format check, and the
#               C header and driver of sw/ compiled with gcc -Werror
#   make elab   Yosys reads the whole design for both configurations and checks it
#   make test   the per-landing runs of every self-checking test (dv/unit/*, dv/top/*), fixed
#               seeds, assertions on; then the deliberate test bugs of dv/planted (each must be
#               caught) and the top-level covergroup report
#   make coverage  line and branch coverage of the RTL from the coverage files of the test runs
#               (dv/bin/cov_report), per unit, against the 90 % thresholds
#   make formal SymbiYosys proofs of the small control blocks (dv/formal/run_formal)
#   make mutants one-line RTL faults applied to copies, each caught by its test (dv/mutants)
#   make ci     lint, elab, test, coverage, formal and mutants in one job pool (.ci/run)
#   make regress every line of every runs file: the per-landing runs of make test and the
#               runs marked `regress` (more seeds, the +counters variants; outside make ci)
#   make gl     gate-level checks of the synthesized TESTCHIP netlist (dv/gl, outside make ci)
#   make pnr    layout of TESTCHIP with the OpenROAD flow (syn/pnr.sh, outside make ci)
#   make synth  synthesis of SOCKET on ASAP7 with the OpenROAD flow (FLOW_HOME), static timing
#               of the netlist at the slow corner and the cells and flops per unit (not part of
#               make ci); SYN_CONFIG=TESTCHIP for the other configuration; make synth-netlist
#               stops after the flow's synthesis step
SHELL := /bin/bash
TOP := gys_c2c
FILELIST := rtl/gys_c2c.f
BUILD := build

# Top-level parameter overrides per configuration (values of gys_cfg_pkg's tables).
CFG_SOCKET :=
CFG_TESTCHIP := -GNUM_LANES=2 -GNUM_VCS=2 -GREPLAY_DEPTH=8 -GRXBUF_BYTES=2048 \
                -GTRACE_DEPTH=64 -GNUM_COUNTERS=8 -GDESKEW_DEPTH=4
CONFIGS := SOCKET TESTCHIP

SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
# slang waiver: a unique case with a default is the house pattern (unique states the intent,
# the default keeps illegal encodings safe), so slang's redundant-default note is off.
SLANG_FLAGS := -Wextra -Wno-case-redundant-default --error-limit=0

# Job slots for make ci (lint, elab, builds, C++ compiles and runs share them): the CPUs
# this process may use (taskset limits them).
JOBS ?= $(shell nproc)

# The checks of make ci; each leaves $(BUILD)/ci/<check>.ok when it passed.
CI_CHECKS := test lint elab coverage formal mutants

.PHONY: all ci ci-checks lint lint-verilator lint-slang lint-format lint-sw lint-mutants elab test \
        test-checks test-runs test-planted test-cover test-verdict synth synth-netlist clean \
        regress coverage formal mutants gl pnr $(addprefix ci-,$(CI_CHECKS))

all: ci
# Every check runs (-k) in one job pool of JOBS slots; the test runs are listed first so that
# their largest builds start at once. The runs' verdict is kept apart from their completion
# (test-runs always completes, test-verdict fails on a failed run), so that the checks that read
# their files (planted bugs, covergroup report, coverage) or reuse their objects through ccache
# (planted bugs, mutants) wait for them and still run when one fails. The closing line is the
# runner's count, with each failed check other than the runs counted as one failed test.
ci:
	@t0=$$(date +%s); rc=0; rm -rf $(BUILD)/ci $(BUILD)/sim/summary; mkdir -p $(BUILD)/ci; \
	$(MAKE) --no-print-directory -k -j$(JOBS) ci-checks || rc=$$?; \
	failed=""; for c in $(CI_CHECKS); do [ -f $(BUILD)/ci/$$c.ok ] || failed="$$failed $$c"; done; \
	[ -z "$$failed" ] || rc=1; verdict=passed; [ $$rc -eq 0 ] || verdict="FAILED:$$failed"; \
	echo "make ci: $$(( $$(date +%s) - t0 ))s wall, $(JOBS) jobs, $$verdict"; \
	read -r pass _ fail _ < $(BUILD)/sim/summary 2>/dev/null || { pass=0; fail=1; }; \
	extra=$$(echo $$failed | wc -w); \
	case " $$failed " in *" test "*) [ "$$fail" -gt 0 ] && extra=$$((extra - 1)) ;; esac; \
	echo "$$pass passed, $$((fail + extra)) failed"; exit $$rc
ci-checks: $(addprefix ci-,$(CI_CHECKS))
ci-lint: lint
	@touch $(BUILD)/ci/lint.ok
ci-elab: elab
	@touch $(BUILD)/ci/elab.ok
ci-formal: formal
	@touch $(BUILD)/ci/formal.ok
ci-test: test-checks
	@touch $(BUILD)/ci/test.ok
ci-coverage: test-runs
	@dv/bin/cov_report && touch $(BUILD)/ci/coverage.ok
ci-mutants: test-runs
	+@dv/mutants/run_mutants && touch $(BUILD)/ci/mutants.ok

# gys_fec (forward error correction) is also checked as its own top at each lane-domain word
# width it supports (the top level reaches 128 and 512 bits only; 1024 is for the wider link).
# Its file list after the shared packages and common cells it uses.
FEC_FILES := rtl/pkg/gys_cfg_pkg.sv rtl/pkg/gys_pkg.sv -f rtl/common/common.f -f rtl/fec/gys_fec.f
FEC_WIDTHS := 128 512 1024

lint: lint-verilator lint-slang lint-format lint-sw lint-mutants
lint-verilator: $(addprefix lint-verilator-,$(CONFIGS)) \
                $(addprefix lint-verilator-fec-,$(FEC_WIDTHS))
lint-slang: $(addprefix lint-slang-,$(CONFIGS)) $(addprefix lint-slang-fec-,$(FEC_WIDTHS))
elab: $(addprefix elab-,$(CONFIGS)) $(addprefix elab-fec-,$(FEC_WIDTHS))

lint-verilator-%:
	@echo "verilator -Wall: $*"; \
	verilator --lint-only -Wall -Wno-fatal lint/verilator.vlt -f $(FILELIST) \
	  --top-module $(TOP) $(CFG_$*) > $(BUILD)/lint_verilator_$*.log 2>&1 \
	  || { cat $(BUILD)/lint_verilator_$*.log; exit 1; }; \
	if grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_verilator_$*.log; then \
	  cat $(BUILD)/lint_verilator_$*.log; exit 1; fi

lint-slang-%:
	@echo "slang: $*"; \
	slang -f $(FILELIST) --top $(TOP) $(CFG_$*) $(SLANG_FLAGS) \
	  > $(BUILD)/lint_slang_$*.log 2>&1 || { cat $(BUILD)/lint_slang_$*.log; exit 1; }; \
	if grep -q 'warning:' $(BUILD)/lint_slang_$*.log; then \
	  cat $(BUILD)/lint_slang_$*.log; exit 1; fi

lint-format:
	@echo "verible format check: $(words $(SV_SOURCES)) files"; bad=0; \
	for f in $(SV_SOURCES); do \
	  verible-verilog-format --verify --flagfile=lint/verible.flags $$f >/dev/null 2>&1 \
	    || { echo "  not formatted: $$f"; bad=1; }; \
	done; exit $$bad

lint-verilator-fec-%:
	@echo "verilator -Wall: gys_fec ROW_W=$*"; \
	verilator --lint-only -Wall -Wno-fatal lint/verilator.vlt $(FEC_FILES) \
	  --top-module gys_fec -GROW_W=$* > $(BUILD)/lint_verilator_fec_$*.log 2>&1 \
	  || { cat $(BUILD)/lint_verilator_fec_$*.log; exit 1; }; \
	if grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_verilator_fec_$*.log; then \
	  cat $(BUILD)/lint_verilator_fec_$*.log; exit 1; fi

lint-slang-fec-%:
	@echo "slang: gys_fec ROW_W=$*"; \
	slang $(FEC_FILES) --top gys_fec -GROW_W=$* $(SLANG_FLAGS) \
	  > $(BUILD)/lint_slang_fec_$*.log 2>&1 || { cat $(BUILD)/lint_slang_fec_$*.log; exit 1; }; \
	if grep -q 'warning:' $(BUILD)/lint_slang_fec_$*.log; then \
	  cat $(BUILD)/lint_slang_fec_$*.log; exit 1; fi

# A mutant row names its line: a change that moves the line is caught here, before the runs.
lint-mutants:
	@dv/mutants/run_mutants --check

SW_CFLAGS := -std=c11 -Wall -Wextra -Werror

lint-sw:
	@echo "gcc: sw/"
	@gcc $(SW_CFLAGS) -x c -fsyntax-only sw/gys_c2c_regs.h
	@gcc $(SW_CFLAGS) -c sw/gys_c2c_drv.c -o $(BUILD)/gys_c2c_drv.o

elab-%:
	@echo "yosys elaboration: $*"; \
	TMPDIR=/tmp CFG_ARGS="$(CFG_$*)" yosys -q -l $(BUILD)/elab_$*.log \
	  -c lint/elab.tcl > /dev/null 2>&1 || { tail -40 $(BUILD)/elab_$*.log; exit 1; }; \
	grep -q 'ELAB PASSED' $(BUILD)/elab_$*.log || { tail -40 $(BUILD)/elab_$*.log; exit 1; }

elab-fec-%:
	@echo "yosys elaboration: gys_fec ROW_W=$*"; \
	TMPDIR=/tmp CFG_ARGS="-GROW_W=$*" ELAB_TOP=gys_fec ELAB_FILES="$(FEC_FILES)" \
	  yosys -q -l $(BUILD)/elab_fec_$*.log -c lint/elab.tcl > /dev/null 2>&1 \
	  || { tail -40 $(BUILD)/elab_fec_$*.log; exit 1; }; \
	grep -q 'ELAB PASSED' $(BUILD)/elab_fec_$*.log || { tail -40 $(BUILD)/elab_fec_$*.log; exit 1; }

# The per-landing runs (dv/bin/run_tests, RUN_SET=test), then in the same job pool (under make
# ci the pool of make ci, else one of JOBS slots) the planted bugs, whose copies reuse the runs'
# objects through ccache, and the covergroup report of the runs. Recursive recipes (+): the
# test scheduler joins the pool.
test:
	+@case "$$MAKEFLAGS" in *jobserver*) j= ;; *) j=-j$(JOBS) ;; esac; \
	$(MAKE) --no-print-directory -k $$j test-checks
test-checks: test-runs test-planted test-cover test-verdict
test-runs:
	+@rm -f $(BUILD)/runs.failed; RUN_SET=test dv/bin/run_tests || touch $(BUILD)/runs.failed
test-planted: test-runs
	+@dv/planted/run_planted
test-cover: test-runs
	@dv/bin/cover_report
test-verdict: test-runs
	@[ ! -f $(BUILD)/runs.failed ] || { echo "test runs: FAILED (see the runner's lines)"; exit 1; }

# Every line of every runs file (both sets), outside make ci.
regress:
	+@RUN_SET=regress dv/bin/run_tests

# Line and branch coverage of the RTL from the coverage files the runs of make test wrote.
coverage:
	@dv/bin/cov_report

formal:
	@dv/formal/run_formal

mutants:
	+@dv/mutants/run_mutants

# Gate-level checks of the synthesized TESTCHIP netlist and the layout: outside make ci.
gl:
	@dv/gl/run_gl

pnr:
	@syn/pnr.sh

# Synthesis: the flow's synthesis step only (syn/config.mk), then OpenSTA on its netlist with
# syn/gys_c2c.sdc at the slow corner (syn/sta.tcl, OpenROAD) and the summary (syn/report.sh).
# The flow's make is incremental: it synthesizes again when a source, the SDC or a library is
# newer than its netlist. SYN_CONFIG picks the configuration (SOCKET by default; TESTCHIP for
# the gate-level checks of make gl), whose CFG_ overrides reach the flow as VERILOG_TOP_PARAMS
# ("NAME VALUE" pairs); SYN_VARIANT names the run (the flow's FLOW_VARIANT).
SYN_CONFIG ?= SOCKET
SYN_VARIANT ?= $(if $(filter SOCKET,$(SYN_CONFIG)),base,$(shell echo $(SYN_CONFIG) | tr A-Z a-z))
SYN_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(CFG_$(SYN_CONFIG))))
ORFS_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/orfs \
            FLOW_VARIANT=$(SYN_VARIANT) \
            $(if $(SYN_TOP_PARAMS),VERILOG_TOP_PARAMS="$(SYN_TOP_PARAMS)")
ORFS_OUT = asap7/$(TOP)/$(SYN_VARIANT)
SYN_LOG = $(BUILD)/synth_$(SYN_VARIANT)
SYN_RES = $(BUILD)/orfs/results/$(ORFS_OUT)
# The flow's synthesis step alone (the netlist of make gl).
synth-netlist:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@for t in yosys openroad; do \
	  command -v $$t >/dev/null || { echo "synth: $$t missing"; exit 1; }; done
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) $(ORFS_ARGS) synth > $(SYN_LOG)_flow.log 2>&1 || \
	  { tail -30 $(SYN_LOG)_flow.log; exit 1; }
# Then, side by side, the timing and the per-unit statistics (syn/hier_stat.tcl, a second quick
# Yosys pass on the flow's elaborated design that keeps the units' hierarchy), and the summary.
synth: synth-netlist
	@mkdir -p $(SYN_LOG)_hier; \
	TMPDIR=/tmp GYS_RTLIL=$(SYN_RES)/1_1_yosys_canonicalize.rtlil GYS_OUT=$(SYN_LOG)_hier \
	  yosys -q -l $(SYN_LOG)_hier/yosys.log -c syn/hier_stat.tcl > /dev/null 2>&1 & hier=$$!; \
	GYS_LIBS="$$($(MAKE) -s -C $(FLOW_HOME) $(ORFS_ARGS) print-LIB_FILES | \
	  sed -n 's/^LIB_FILES: //p')" \
	GYS_LEFS="$$($(MAKE) -s -C $(FLOW_HOME) $(ORFS_ARGS) print-TECH_LEF print-SC_LEF \
	  print-ADDITIONAL_LEFS | sed -n 's/^[A-Z_]*: //p' | tr '\n' ' ')" \
	GYS_NETLIST=$(SYN_RES)/1_2_yosys.v GYS_SDC=syn/gys_c2c.sdc \
	  openroad -no_init -exit syn/sta.tcl > $(SYN_LOG)_sta.log 2>&1 || \
	  { tail -30 $(SYN_LOG)_sta.log; wait $$hier; exit 1; }; \
	wait $$hier || { echo "synth: syn/hier_stat.tcl failed"; tail -20 $(SYN_LOG)_hier/yosys.log; \
	  exit 1; }
	syn/report.sh $(SYN_LOG)_sta.log $(BUILD)/orfs/reports/$(ORFS_OUT)/synth_stat.txt \
	  $(SYN_RES)/1_2_yosys.v $(SYN_LOG)_hier/hier_stat.txt $(SYN_CONFIG)

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
