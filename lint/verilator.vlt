`verilator_config
// Package constants: each is used by some unit or configuration, not by every one, and a
// package cannot know which. The rule stays on for module parameters.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The CRC mask functions take an int bit index of which only the low bits select a bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gys_pkg.sv" -match "*out_bit*"
// Status and injection-done outputs of the units that only the register and debug units read:
// left open at the top level until those units are connected.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gys_c2c.sv" -match "*'o_evt_inj_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gys_c2c.sv" -match "*'o_retrain_cause'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gys_c2c.sv" -match "*'o_fail_report_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gys_c2c.sv" -match "*'o_align_*"
