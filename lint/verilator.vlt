`verilator_config
// Package constants: each is used by some unit or configuration, not by every one, and a
// package cannot know which. The rule stays on for module parameters.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The CRC mask functions take an int bit index of which only the low bits select a bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gys_pkg.sv" -match "*out_bit*"
// The AM candidate functions take a whole block and read its type and pattern fields only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gys_pkg.sv" -match "*variable are not used: 'blk'?31:8?"
// gys_regs_pkg: the storage decode takes the whole APB address, of which the byte offset is
// not used (the registers are whole words, PSTRB selects the bytes); the route takes it too
// and uses only the block bits; the TUNE reset values come from the QoS defaults, whose
// time-slot table resets in the TSTAB storage instead.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/gys_regs_pkg.sv" -match "*variable are not used: 'a'?1:0?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/gys_regs_pkg.sv" -match "*variable are not used: 'a'?7:0?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/gys_regs_pkg.sv" -match "*variable are not used: 'q'?528:17?"
