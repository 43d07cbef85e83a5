`verilator_config
// Package constants: each is used by some unit or configuration, not by every one, and a
// package cannot know which. The rule stays on for module parameters.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The CRC mask functions take an int bit index of which only the low bits select a bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gys_pkg.sv" -match "*out_bit*"
// gys_regs_pkg decode and build functions take whole addresses and structs of which they use
// only some bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/gys_regs_pkg.sv"
// The lane-failure report of gys_train goes to the sideband, not yet in the block: left open
// at the top level until gys_sb is connected.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gys_c2c.sv" -match "*'o_fail_report_*"
