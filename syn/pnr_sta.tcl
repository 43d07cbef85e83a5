# Timing of one routed unit of make pnr at the slow (WC) and fast (BC) corners, and its counts.
# Run by syn/pnr.sh inside the flow (make run RUN_SCRIPT=...), after the flow's finish step:
# the final database of the flow, the unit SDC as it stands (SDC_FILE, syn/pnr_unit.sdc, read
# again rather than the flow's copy, so that the figures are against the current constraints),
# the parasitics the flow extracted from the detailed routing (6_final.spef), propagated
# clocks. Prints GYS_PNR lines for syn/pnr_report.sh.
source $::env(SCRIPTS_DIR)/util.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_sta.tcl: no extracted parasitics $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
puts "GYS_PNR_SECTION counts"
# Standard cells and macros, without the physical-only cells (taps, fillers, end caps); the
# area is theirs with the taps (as the flow's report_design_area counts it), the utilisation
# that area over the core area.
set dbu [$block getDbUnitsPerMicron]
set ncells 0
set nmacros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master getType] == "CORE_WELLTAP" || [$master isEndCap]} {
    continue
  }
  if {[$master isBlock]} {
    incr nmacros
  } else {
    incr ncells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts "GYS_PNR cells $ncells"
puts "GYS_PNR macros $nmacros"
puts "GYS_PNR area [format %.1f $area]"
puts "GYS_PNR core_area [format %.1f $core_area]"
puts "GYS_PNR util [format %.1f [expr {100.0 * $area / $core_area}]]"
# Signal nets with two or more pins and no routed wire.
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "GYS_PNR nets $nets"
puts "GYS_PNR unrouted $unrouted"

puts "GYS_PNR_SECTION timing"
foreach corner $::env(CORNERS) {
  foreach {kind minmax} {setup -max hold -min} {
    set wns [worst_slack -corner $corner $minmax]
    set tns [total_negative_slack -corner $corner $minmax]
    puts "GYS_PNR timing $corner $kind [format %.1f $wns] [format %.1f $tns]"
  }
}
# Clock insertion delays after the clock tree, per corner: the unit SDC's hold budget at the
# ports between units takes the insertion at a register of the unit as the neighbour's (gys_ref).
puts "GYS_PNR_SECTION latency"
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1
}
puts "GYS_PNR_SECTION paths"
foreach corner $::env(CORNERS) {
  puts "GYS_PNR_PATHS $corner setup"
  report_checks -scenes $corner -path_delay max -group_path_count 3 -format end
  puts "GYS_PNR_PATHS $corner hold"
  report_checks -scenes $corner -path_delay min -group_path_count 3 -format end
}
puts "GYS_PNR_SECTION worst"
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -format full_clock_expanded -digits 1
  report_checks -scenes $corner -path_delay min -format full_clock_expanded -digits 1
}
puts "GYS_PNR_SECTION unconstrained"
report_checks -unconstrained -path_delay max -format end -group_path_count 5
puts "GYS_PNR_SECTION end"
