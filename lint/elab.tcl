# Yosys elaboration check of the whole design (make elab). CFG_ARGS holds the top-level
# parameter overrides of one configuration. ELAB_TOP, when set, names another top (a unit
# built ahead of its place in the top level) and ELAB_FILES its sources. Fails on any
# undriven or multiply driven net, combinational loop or latch; the only intended latch is
# inside the clock-gate cell.
set cfg_args [split [string trim $::env(CFG_ARGS)]]
set top gys_c2c
set files [list -f rtl/gys_c2c.f]
if {[info exists ::env(ELAB_TOP)]} {
  set top $::env(ELAB_TOP)
  set files [split [string trim $::env(ELAB_FILES)]]
}
# Commands go through "yosys" because some names (proc) are also Tcl commands.
yosys read_slang -D SYNTHESIS {*}$files --top $top {*}$cfg_args
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
yosys check -assert
yosys select -assert-none {t:$*latch*} {t:$sr} %u {a:src=*gys_clk_gate.sv*} %d
yosys log "ELAB PASSED"
