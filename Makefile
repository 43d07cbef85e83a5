# Geyser-C2C: lint, elaboration and tests. Run from the project root.
#   make lint   Verilator -Wall and slang on both configurations, Verible format check
#   make elab   Yosys reads the whole design for both configurations and checks it
#   make test   every self-checking test (dv/unit/*, dv/top/*), fixed seeds, assertions on; then
#               the deliberate test bugs of dv/planted (each must be caught) and the top-level
#               covergroup report
#   make ci     all three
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

.PHONY: all ci lint lint-verilator lint-slang lint-format elab test clean

all: ci
ci: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for c in $(CONFIGS); do \
	  echo "verilator -Wall: $$c"; \
	  verilator --lint-only -Wall -Wno-fatal lint/verilator.vlt -f $(FILELIST) \
	    --top-module $(TOP) $(CFG_$$c) > $(BUILD)/lint_verilator_$$c.log 2>&1 \
	    || { cat $(BUILD)/lint_verilator_$$c.log; exit 1; }; \
	  if grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_verilator_$$c.log; then \
	    cat $(BUILD)/lint_verilator_$$c.log; exit 1; fi; \
	done

lint-slang:
	@set -e; for c in $(CONFIGS); do \
	  echo "slang: $$c"; \
	  slang -f $(FILELIST) --top $(TOP) $(CFG_$$c) $(SLANG_FLAGS) \
	    > $(BUILD)/lint_slang_$$c.log 2>&1 || { cat $(BUILD)/lint_slang_$$c.log; exit 1; }; \
	  if grep -q 'warning:' $(BUILD)/lint_slang_$$c.log; then \
	    cat $(BUILD)/lint_slang_$$c.log; exit 1; fi; \
	done

lint-format:
	@echo "verible format check: $(words $(SV_SOURCES)) files"; bad=0; \
	for f in $(SV_SOURCES); do \
	  verible-verilog-format --verify --flagfile=lint/verible.flags $$f >/dev/null 2>&1 \
	    || { echo "  not formatted: $$f"; bad=1; }; \
	done; exit $$bad

elab:
	@set -e; for c in $(CONFIGS); do \
	  echo "yosys elaboration: $$c"; \
	  TMPDIR=/tmp CFG_ARGS="$(CFG_$$c)" yosys -q -l $(BUILD)/elab_$$c.log \
	    -c lint/elab.tcl > /dev/null 2>&1 || { tail -40 $(BUILD)/elab_$$c.log; exit 1; }; \
	  grep -q 'ELAB PASSED' $(BUILD)/elab_$$c.log || { tail -40 $(BUILD)/elab_$$c.log; exit 1; }; \
	done

test:
	@dv/bin/run_tests
	@dv/planted/run_planted
	@dv/bin/cover_report

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))
