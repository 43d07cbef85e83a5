# Static timing of the synthesized netlist at the slow corner (WC) with the block's SDC.
# Run by `make synth` with OpenROAD (OpenSTA inside); inputs from the environment:
#   GYS_LEFS     technology, standard-cell and RAM-macro LEFs of the flow
#   GYS_LIBS     Liberty files of the corner (standard cells and RAM macros)
#   GYS_NETLIST  netlist from the flow's synthesis step
#   GYS_SDC      syn/gys_c2c.sdc
# Before placement: clocks ideal, no placement parasitics (the library's wire-load model). The
# synthesized netlist leaves the flop outputs with their full fanout (a 16-entry read mux select
# drives thousands of pins), which the placement steps buffer; repair_design builds those buffer
# trees here (fanout at most 24), so that the figures are the logic depth against the period.
# Not a sign-off.
foreach lef $::env(GYS_LEFS) {
  read_lef $lef
}
foreach lib [lsort -unique $::env(GYS_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(GYS_NETLIST)
link_design gys_c2c
read_sdc $::env(GYS_SDC)

puts "GYS_SECTION summary"
puts "GYS_CELLS [llength [get_cells *]]"
puts "GYS_FLOPS [llength [all_registers -cells -edge_triggered]]"
puts "GYS_MACROS [llength [get_cells * -filter {ref_name =~ fake*}]]"
puts "GYS_WORST_SETUP_UNBUFFERED [format %.1f [worst_slack -max]]"
set_max_fanout 24 [current_design]
repair_design -buffer_gain 4.0
puts "GYS_CELLS_BUFFERED [llength [get_cells *]]"
puts "GYS_WORST_SETUP [format %.1f [worst_slack -max]]"
puts "GYS_TNS [format %.1f [total_negative_slack -max]]"

set clks {}
foreach clk [all_clocks] {
  lappend clks [get_name $clk]
}
set clks [lsort $clks]
puts "GYS_SECTION clocks"
foreach c $clks {
  # One path per path group (the clock's own and the max-delay group): keep the worst.
  set paths [find_timing_paths -path_delay max -to [get_clocks $c] -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "GYS_CLOCK $c none"
  } else {
    set p [lindex $paths 0]
    foreach q $paths {
      if {[get_property $q slack] < [get_property $p slack]} {
        set p $q
      }
    }
    set from [get_full_name [get_property $p startpoint]]
    set to [get_full_name [get_property $p endpoint]]
    puts "GYS_CLOCK $c [format %.1f [get_property $p slack]] $from -> $to"
  }
}

puts "GYS_SECTION paths"
foreach c $clks {
  puts "GYS_PATHS $c"
  report_checks -path_delay max -to [get_clocks $c] -group_path_count 8 -format end
}

puts "GYS_SECTION worst_path"
foreach c $clks {
  report_checks -path_delay max -to [get_clocks $c] -format full -fields {fanout} -digits 1
}

puts "GYS_SECTION unconstrained"
report_checks -unconstrained -path_delay max -format end -group_path_count 5
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
puts "GYS_SECTION end"
