# Sourced by the flow before its clock-tree and global-route steps (PRE_CTS_TCL and
# PRE_GLOBAL_ROUTE_TCL of syn/pnr.mk): the flow's timing repair, with a cap of 30 % of the
# unit's cells on the buffers it inserts in place of the tool's fifth. The cap only stops a
# repair that has not finished: gys_pcs inserts 3,370 hold buffers for 13,000 cells in its
# clock-tree step at its 30 ps margin (most on the PHY receive words into the receive clock's
# registers, whose insertion delay lies behind the PHY's clock at the pin), past the tool's
# fifth. A repair that ends below the cap does what it does with the tool's own.
if {[info procs gys_flow_repair_timing_helper] == ""} {
  rename repair_timing_helper gys_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    gys_flow_repair_timing_helper {*}$args -max_buffer_percent 30
  }
}
