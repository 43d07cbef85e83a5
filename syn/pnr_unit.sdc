# Timing constraints of one Geyser-C2C unit laid out on its own (make pnr, TESTCHIP), ASAP7,
# units of picoseconds. The unit is the flow's DESIGN_NAME (syn/pnr.mk, GYS_UNIT). The clocks,
# the crossings and the drive and load are those of the block's SDC (syn/gys_c2c.sdc); what is
# particular to a unit is which clock each of its clock ports carries and which clock each of
# its other ports is timed against.

set unit $::env(DESIGN_NAME)
set core_period 2000.0
set lane_period 2560.0
set apb_period 10000.0

proc gys_ports {pat} {
  set ports [get_ports $pat]
  if {[llength $ports] == 0} {
    error "pnr_unit.sdc: no port matches $pat in $::env(DESIGN_NAME)"
  }
  return $ports
}

# ---------------------------------------------------------------------------------------------
# Clocks. A unit's i_clk is the core clock in the fabric-side units and the management units
# (gys_sb, gys_dbg), the transmit lane clock in the link and physical-side units. gys_pcs
# also has its lane's receive clock; gys_dbg the lane clock; gys_regs the APB, core and lane
# clocks.
# ---------------------------------------------------------------------------------------------
set core_units {gys_tx_qos gys_flit_pack gys_credit gys_rx_buf gys_sb gys_dbg}
set lane_units {gys_replay gys_rx_check gys_mlane gys_train gys_pcs}
if {[lsearch -exact $core_units $unit] >= 0} {
  create_clock -name clk_core -period $core_period [gys_ports i_clk]
  set main_clk clk_core
} elseif {[lsearch -exact $lane_units $unit] >= 0} {
  create_clock -name clk_lane -period $lane_period [gys_ports i_clk]
  set main_clk clk_lane
} elseif {$unit == "gys_regs"} {
  create_clock -name clk_core -period $core_period [gys_ports i_clk_core]
  set main_clk clk_core
} else {
  error "pnr_unit.sdc: unit $unit has no clock assignment"
}
if {$unit == "gys_pcs"} {
  create_clock -name clk_rx -period $lane_period [gys_ports i_phy_rx_clk]
}
if {$unit == "gys_dbg" || $unit == "gys_regs"} {
  create_clock -name clk_lane -period $lane_period [gys_ports i_clk_lane]
}
if {$unit == "gys_regs"} {
  create_clock -name clk_apb -period $apb_period [gys_ports i_clk_apb]
}

# Clock uncertainty: jitter and, before clock tree synthesis, an allowance for the tree's skew.
set_clock_uncertainty 50.0 [all_clocks]

# Every clock its own asynchronous group with its paths kept (-allow_paths), so that the
# crossings below are checked against their bounds, as in the block's SDC. In gys_pcs the
# receive logic runs on the receive clock or, in near-end loopback, on the lane clock through
# gys_clk_mux; STA sees both clocks on it.
set groups {}
foreach clk [all_clocks] {
  lappend groups -group [get_name $clk]
}
if {[llength $groups] > 2} {
  set_clock_groups -asynchronous -allow_paths -name gys_async {*}$groups
}

# ---------------------------------------------------------------------------------------------
# Crossings through the common cells, with the bounds and reasons of the block's SDC: one core
# period (the shortest period of the block) from the source to the first synchronizer stage,
# from a bus synchronizer's held source register, from an asynchronous FIFO's or the elastic
# buffer's storage, and to the first flops of the clock mux; the hold checks of these paths
# are false (the destination samples asynchronously). A multi-clock unit must have its
# crossings: an empty match there is an error.
# ---------------------------------------------------------------------------------------------
set xing_max $core_period
set multi_clock [expr {[llength [all_clocks]] > 1}]

proc gys_xing {re must} {
  set cells [get_cells -quiet -hierarchical -regexp $re]
  if {[llength $cells] == 0 && $must} {
    error "pnr_unit.sdc: no cells match $re in $::env(DESIGN_NAME)"
  }
  return $cells
}

set sync_first [gys_xing {.*meta_r.*} $multi_clock]
if {[llength $sync_first] > 0} {
  set_max_delay -ignore_clock_latency $xing_max -to $sync_first
  set_false_path -hold -to $sync_first
}
set bus_src [gys_xing {.*_sync\.src_data_r.*} 0]
if {[llength $bus_src] > 0} {
  set_max_delay -ignore_clock_latency $xing_max -from $bus_src
  set_false_path -hold -from $bus_src
}
set fifo_mem [gys_xing {.*(u_lane_fifo|u_fail_rep_fifo|u_far_fail_fifo|u_eb)\.mem_r.*} 0]
if {[llength $fifo_mem] > 0} {
  set_max_delay -ignore_clock_latency $xing_max -from $fifo_mem
  set_false_path -hold -from $fifo_mem
}
if {$unit == "gys_pcs"} {
  set cmux_first [gys_xing {.*u_rx_clk_mux\.sync[01]_r\[0\].*} 1]
  set_max_delay -ignore_clock_latency $xing_max -to $cmux_first
  set_false_path -hold -to $cmux_first
}

# ---------------------------------------------------------------------------------------------
# Ports. Each port is timed against the clock of its interface (below). The share of the
# period given to the other side:
# - between two units (io_unit, 50 %): the neighbour's logic between its register and the
#   port is not known to this run, so each side gets half of the period and a path across the
#   boundary that meets both halves meets the period;
# - at a port of the block (io_block, 40 %): the share of the block's SDC (a registered
#   interface on the other side with some logic and wire).
# - at a reset input (io_reset, 25 %): the output of a reset synchronizer of the top level
#   (gys_rst_sync, a register in the reset's domain; the core link reset adds one AND gate)
#   and the reset's buffer tree across the block; no other logic.
# ---------------------------------------------------------------------------------------------
set io_unit 0.5
set io_block 0.4
set io_reset 0.25

proc gys_period {clk} {
  return [get_property [get_clocks $clk] period]
}
# Input and output delays of the ports matching the patterns, against clock clk, fraction frac.
proc gys_io {clk frac pats} {
  set d [expr {$frac * [gys_period $clk]}]
  foreach p $pats {
    set ports [gys_ports $p]
    set ins {}
    set outs {}
    foreach port $ports {
      if {[get_property $port direction] == "input"} {
        lappend ins $port
      } else {
        lappend outs $port
      }
    }
    if {[llength $ins] > 0} {
      set_input_delay $d -clock $clk $ins
    }
    if {[llength $outs] > 0} {
      set_output_delay $d -clock $clk $outs
    }
  }
}

set clk_ports [list]
foreach p {i_clk i_clk_core i_clk_lane i_clk_apb i_phy_rx_clk} {
  set q [get_ports -quiet $p]
  if {[llength $q] > 0} {
    lappend clk_ports [get_full_name $q]
  }
}
# The ports of the main clock: all others but the resets and those listed per unit below.
set other_ports {}

# Resets: i_rst_n and i_link_rst_n in the main clock, the others in the domain they name.
foreach {p clk} {i_rst_n main i_link_rst_n main i_rst_core_n clk_core i_link_rst_core_n clk_core
                 i_rst_lane_n clk_lane i_link_rst_lane_n clk_lane i_rst_apb_n clk_apb} {
  set q [get_ports -quiet $p]
  if {[llength $q] > 0} {
    if {$clk == "main"} {
      set clk $main_clk
    }
    gys_io $clk $io_reset [list $p]
    lappend other_ports {*}$q
  }
}

switch $unit {
  gys_tx_qos {
    # Fabric ingress AXI4-Stream: ports of the block.
    gys_io clk_core $io_block {i_s_*}
    lappend other_ports {*}[get_ports i_s_*]
    gys_io clk_core $io_block {o_s_tready*}
    lappend other_ports {*}[get_ports o_s_tready*]
  }
  gys_rx_buf {
    # Fabric egress AXI4-Stream: ports of the block.
    gys_io clk_core $io_block {o_m_* i_m_*}
    lappend other_ports {*}[get_ports o_m_*] {*}[get_ports i_m_*]
  }
  gys_pcs {
    # PHY transmit (lane clock) and receive (receive clock): ports of the block. The signal
    # detect is an asynchronous level through gys_sync (bounded above); it is given the
    # receive clock like the other receive inputs.
    gys_io clk_lane $io_block {o_phy_tx_*}
    gys_io clk_rx $io_block {i_phy_rx_valid i_phy_rx_data* i_phy_rx_hdr* i_phy_sig_det}
    foreach p {o_phy_tx_* i_phy_rx_valid i_phy_rx_data* i_phy_rx_hdr* i_phy_sig_det} {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_train {
    # PHY transmit ready: a port of the block.
    gys_io clk_lane $io_block {i_phy_tx_ready*}
    lappend other_ports {*}[get_ports i_phy_tx_ready*]
  }
  gys_sb {
    # Sideband pins, as in the block's SDC: the inputs are asynchronous and oversampled
    # through gys_sync, timed as that crossing (input delay zero for a start, a quarter of a
    # core period from the pin to the first stage, hold false); the outputs are registered in
    # the core domain and get the block's output share.
    set sb_in [gys_ports {i_sb_clk i_sb_data}]
    set_input_delay 0.0 -clock clk_core $sb_in
    set sb_max [expr {0.25 * $core_period}]
    set_max_delay -ignore_clock_latency $sb_max -from $sb_in -to $sync_first
    set_false_path -hold -from $sb_in
    gys_io clk_core $io_block {o_sb_clk o_sb_data}
    foreach p {i_sb_clk i_sb_data o_sb_clk o_sb_data} {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_dbg {
    # Lane-domain events, trace context and round-trip samples; the
    # trace AXI4 master is a port of the block.
    gys_io clk_lane $io_unit {i_evt_lane* i_ctx_lane* i_rtt_valid i_rtt*}
    foreach p {i_evt_lane* i_ctx_lane* i_rtt_valid i_rtt*} {
      lappend other_ports {*}[get_ports $p]
    }
    set axi {o_aw* o_w* i_awready i_wready i_bvalid o_bready i_bid* i_bresp*}
    gys_io clk_core $io_block $axi
    foreach p $axi {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_regs {
    # APB slave (a port of the block); the lane-domain tuning values,
    # controls, status, events and injection hooks; the interrupts are ports of the block.
    set apb {i_apb_* o_apb_*}
    gys_io clk_apb $io_block $apb
    set lane {o_replay_cfg* o_lane_cfg* i_lane_status*
              o_sw_retrain o_clear_failed o_force_fail* o_link_disable i_evt_lane* o_inj_flit_crc
              o_inj_seq o_inj_ack_drop o_inj_nack_drop o_inj_bit_flip* o_inj_bit* o_inj_prbs_err*}
    gys_io clk_lane $io_unit $lane
    set irq {o_irq_err o_irq_link o_irq_dbg}
    gys_io clk_core $io_block $irq
    foreach p [concat $apb $lane $irq] {
      lappend other_ports {*}[get_ports $p]
    }
  }
}

# Every other port: between two units, in the main clock.
set done [concat $clk_ports]
foreach port $other_ports {
  lappend done [get_full_name $port]
}
set rest {}
foreach port [concat [all_inputs] [all_outputs]] {
  if {[lsearch -exact $done [get_full_name $port]] < 0} {
    lappend rest $port
  }
}
set rest_in {}
set rest_out {}
foreach port $rest {
  if {[get_property $port direction] == "input"} {
    lappend rest_in $port
  } else {
    lappend rest_out $port
  }
}
set d [expr {$io_unit * [gys_period $main_clk]}]
if {[llength $rest_in] > 0} {
  set_input_delay $d -clock $main_clk $rest_in
}
if {[llength $rest_out] > 0} {
  set_output_delay $d -clock $main_clk $rest_out
}

# Drive and load at the ports: a mid-size buffer in, the input of a few gates out.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
set_load 3.0 [all_outputs]
