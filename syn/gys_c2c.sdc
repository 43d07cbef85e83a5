# Timing constraints of the Geyser-C2C block (gys_c2c), ASAP7, units of picoseconds.
# Clocks: core 500 MHz, transmit lane 390.625 MHz, one receive clock per physical lane
# (i_phy_rx_clk[p], 390.625 MHz each, recovered by the PHY), APB 100 MHz.

set core_period 2000.0
set lane_period 2560.0
set apb_period 10000.0
set num_phy [llength [get_ports {i_phy_rx_clk[*]}]]

create_clock -name clk_core -period $core_period [get_ports i_clk_core]
create_clock -name clk_lane -period $lane_period [get_ports i_clk_lane]
create_clock -name clk_apb -period $apb_period [get_ports i_clk_apb]
set rx_clks {}
for {set p 0} {$p < $num_phy} {incr p} {
  create_clock -name clk_rx_$p -period $lane_period [get_ports "i_phy_rx_clk\[$p\]"]
  lappend rx_clks clk_rx_$p
}

# Clock uncertainty before clock tree synthesis: jitter and an allowance for the tree's skew.
set_clock_uncertainty 50.0 [all_clocks]

# ---------------------------------------------------------------------------------------------
# Asynchronous domains. Every clock is its own group: core, transmit lane, APB and each lane's
# receive clock (recovered from its own serial lane, so no two are related). -allow_paths keeps
# the paths between groups timed, so that the crossings through the common cells below are
# checked against their maximum delays, and a crossing that misses the common cells shows up
# as a failing path instead of disappearing. In near-end loopback a lane's receive logic runs
# on the transmit lane clock through gys_clk_mux; STA sees both clocks on that logic.
# ---------------------------------------------------------------------------------------------
set groups [list -group clk_core -group clk_lane -group clk_apb]
foreach c $rx_clks {
  lappend groups -group $c
}
set_clock_groups -asynchronous -allow_paths -name gys_async {*}$groups

# ---------------------------------------------------------------------------------------------
# Crossings through the common cells. OpenSTA spells SDC's -datapath_only as
# -ignore_clock_latency; the hold check of each crossing is false (the destination samples
# asynchronously). The bound is the core period, 2,000 ps, the shortest period of the block,
# so it is at most one period of either clock of every pair.
# ---------------------------------------------------------------------------------------------
set xing_max $core_period

proc gys_cells {re} {
  set cells [get_cells -regexp $re]
  if {[llength $cells] == 0} {
    error "gys_c2c.sdc: no cells match $re"
  }
  return $cells
}

# gys_sync first stage (meta_r): samples a level or a gray-coded value from another domain.
# A gray-coded value (async FIFO and elastic-buffer pointers, event counters) must arrive with
# its bits less than one source period apart, or the destination can see a code that was never
# there: the bound of one period of the faster clock keeps the skew below that. For a level
# (resets, signal detect, credit request) any bound works; the same one is used.
set sync_first [gys_cells {.*meta_r.*}]
set_max_delay -ignore_clock_latency $xing_max -to $sync_first
set_false_path -hold -to $sync_first

# gys_bus_sync data register to destination: the source register is stable for at least
# STAGES destination cycles when the destination loads it (its header's timing note), so one
# destination period is enough. The source register's only load is the destination register,
# so the bound is set from the source alone: the destination's name in the netlist is that of
# whichever alias of its output net synthesis keeps (o_dst_data, or a net of the parent), and
# changes with the hierarchy around the cell.
set bus_src [gys_cells {.*_sync\.src_data_r.*}]
set_max_delay -ignore_clock_latency $xing_max -from $bus_src
set_false_path -hold -from $bus_src

# gys_async_fifo (the two row FIFOs, the debug unit's lane-event FIFO, gys_c2c_mgmt's two
# failed-lane FIFOs between gys_train and the sideband) and the elastic buffer (gys_pcs_eb)
# storage to the read side: the entry read was written at least STAGES read cycles before its
# pointer arrived (the FIFO's timing note), so one read period bounds the storage-to-read-register
# path.
set fifo_re {.*(u_c2l_fifo|u_l2c_fifo|u_lane_fifo|u_fail_rep_fifo|u_far_fail_fifo|u_eb)\.mem_r.*}
set fifo_mem [gys_cells $fifo_re]
set_max_delay -ignore_clock_latency $xing_max -from $fifo_mem
set_false_path -hold -from $fifo_mem

# gys_pulse_sync: its toggles cross through gys_sync (above); nothing else crosses.
# gys_clk_mux (behavioural stand-in for the library glitch-free clock mux): the first flop of
# each side samples the other side's enable and the select; the same bound as gys_sync. The
# select is the loopback bit of the applied lane tuning values (a register), so every lane's
# mux has these flops and an empty match is an error like the patterns above.
set cmux_first [gys_cells {.*u_rx_clk_mux\.sync[01]_r\[0\].*}]
set_max_delay -ignore_clock_latency $xing_max -to $cmux_first
set_false_path -hold -to $cmux_first

# ---------------------------------------------------------------------------------------------
# Ports: each is timed against the clock of its interface, with 40% of the period taken
# outside the block on inputs and 40% on outputs (a registered interface on the other side
# with some logic and wire): the block keeps 60% of the period for its own logic at a port.
# ---------------------------------------------------------------------------------------------
set io_frac 0.4
# Hold at the ports: the other side's register is on its own clock tree, given at the pin; its
# clock-to-output and wire, hold_ps, is the minimum input delay, and hold_ps is also the hold
# that the far register needs after the edge at the pin with the skew between the two trees
# (minimum output delay of minus that). Neither scales with the period: one figure, 5 % of the
# core period, for the ports of every clock.
set hold_ps 100.0
proc gys_in {clk period ports} {
  set_input_delay [expr {$::io_frac * $period}] -clock $clk $ports
  set_input_delay -min $::hold_ps -clock $clk $ports
}
proc gys_out {clk period ports} {
  set_output_delay [expr {$::io_frac * $period}] -clock $clk $ports
  set_output_delay -min [expr {-$::hold_ps}] -clock $clk $ports
}

proc gys_ports {pat} {
  set ports [get_ports $pat]
  if {[llength $ports] == 0} {
    error "gys_c2c.sdc: no port matches $pat"
  }
  return $ports
}

# Core domain: fabric AXI4-Stream ports, trace AXI4 master, interrupts, and the sideband
# outputs (the forwarded clock and the data both come from core-clock flops of gys_sb_phy_tx;
# the forwarded clock is a signal, not a clock of this block). The block reset input is
# asynchronous (gys_rst_sync in every domain); it is given the core clock for a bound.
set core_in [list i_rst_n i_s_axis_* i_m_axis_tready i_axi_*]
set core_out [list o_s_axis_tready o_m_axis_* o_axi_* o_irq_* o_sb_clk o_sb_data]
foreach p $core_in {
  gys_in clk_core $core_period [gys_ports $p]
}
foreach p $core_out {
  gys_out clk_core $core_period [gys_ports $p]
}

# Sideband inputs: the far end's forwarded clock and data, asynchronous to the core clock and
# oversampled: each enters the first stage of one gys_sync (meta_r) and nothing else. They are
# timed as that crossing, not as core-clock inputs: an input delay of zero gives the path its
# start, and a maximum delay of a quarter of a core period (500 ps) from the pin to the first
# stage keeps the on-die skew between the two wires within a quarter of a core cycle, small
# against the stable interval of at least H - 2 core cycles around each sample that the
# crossing argument of the sideband's unit page gives. The hold
# check is false: the first stage samples asynchronously. Stated from the pins to the first
# stages, this bound is more specific than the one to every first stage above and replaces it.
set sb_in [gys_ports {i_sb_clk i_sb_data}]
set_input_delay 0.0 -clock clk_core $sb_in
set_max_delay -ignore_clock_latency [expr {0.25 * $core_period}] -from $sb_in -to $sync_first
set_false_path -hold -from $sb_in

# Transmit lane domain: PHY transmit blocks and ready.
gys_in clk_lane $lane_period [gys_ports i_phy_tx_ready*]
gys_out clk_lane $lane_period [gys_ports o_phy_tx_*]

# Receive lane domains: each lane's data, header and valid in its own recovered clock (the
# packed per-lane buses are flat in the netlist: lane p has data bits 64p to 64p+63 and header
# bits 2p and 2p+1). The signal detect is an asynchronous level (gys_sync); it is given its
# lane's clock for a bound.
for {set p 0} {$p < $num_phy} {incr p} {
  set rx_in [list [get_ports "i_phy_rx_valid\[$p\]"] [get_ports "i_phy_sig_det\[$p\]"]]
  for {set b [expr {64 * $p}]} {$b < 64 * ($p + 1)} {incr b} {
    lappend rx_in [get_ports "i_phy_rx_data\[$b\]"]
  }
  for {set b [expr {2 * $p}]} {$b < 2 * ($p + 1)} {incr b} {
    lappend rx_in [get_ports "i_phy_rx_hdr\[$b\]"]
  }
  gys_in clk_rx_$p $lane_period $rx_in
}

# APB domain.
gys_in clk_apb $apb_period [gys_ports i_apb_*]
gys_out clk_apb $apb_period [gys_ports o_apb_*]

# Drive and load at the ports: a mid-size buffer in, the input of a few gates out.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
set_load 3.0 [all_outputs]
