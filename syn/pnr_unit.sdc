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
set lane_units {gys_replay gys_fec gys_rx_check gys_mlane gys_train gys_pcs}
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

# The first-stage bound is stated from the registers only: a first stage's D input also takes
# the reset of its own domain, which at a unit's port is an input with its own delay (below)
# and is timed as the synchronous path it is. An asynchronous input port that enters a first
# stage directly has its own bound below (gys_sb, gys_pcs).
set sync_first [gys_xing {.*meta_r.*} $multi_clock]
if {[llength $sync_first] > 0} {
  set_max_delay -ignore_clock_latency $xing_max -from [all_registers] -to $sync_first
  set_false_path -hold -from [all_registers] -to $sync_first
}
set bus_src [gys_xing {.*_sync\.src_data_r.*} 0]
if {[llength $bus_src] > 0} {
  set_max_delay -ignore_clock_latency $xing_max -from $bus_src
  set_false_path -hold -from $bus_src
}
set fifo_mem [gys_xing {.*(u_lane_fifo|u_eb)\.mem_r.*} 0]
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
#   interface on the other side with some logic and wire);
# - from a port that is a register of its unit to a load that goes on through logic to a
#   port (o_ts_wrap is gys_tx_qos's ts_wrap_r, and gys_regs gives the pending time-slot
#   table through to gys_tx_qos in the wrap cycle; o_lanes_up and o_retrain are gys_train's
#   lanes_up_r and retrain_r, which gate gys_replay's body ready and row valid and
#   gys_rx_check's slot path in the same cycle; o_rx_ack_valid and o_rx_ack are
#   gys_rx_check's registers, which address gys_replay's buffer in the same cycle; the lane
#   transmit modes, widths and maps are gys_train's registers, which gys_mlane's striping,
#   row ready and watchdog outputs use in the same cycle; o_msg_ready is gys_flit_pack's
#   ready_r, stage 1 of the packer empty, which gates gys_tx_qos's hand-over and through it
#   its output-stage, grant-stage and pick enables in the same cycle): 15 % at the load's input
#   (clock-to-output, the fanout's buffers and wire, io_reg_in) and 85 % at the register's
#   output (io_reg_out), so that the two shares add up to the period;
# - on the register bus from gys_regs to its targets (gys_dbg, gys_sb): the request is a
#   register of gys_regs through a 2:1 select and the buffers of its fanout to the targets,
#   and the targets decode it into their register enables: 35 % at the targets' request
#   inputs (io_req_in), 65 % at gys_regs' request outputs (io_req_out);
# - on the event outputs (o_evt*, single-cycle pulses to the counters and interrupt causes):
#   gys_dbg registers every event as it enters (e0_core_r, the lane FIFO's input register)
#   and gys_regs ORs a few into its interrupt cause registers, so the loads get 30 % at the
#   sources' outputs (io_evt_out) and the sources, some of which form an event from a
#   handshake in the same cycle, 70 % at gys_dbg's and gys_regs' event inputs (io_evt_in);
# - the QoS tuning values from gys_regs to gys_tx_qos: registers of gys_regs, the time-slot
#   table through the 2:1 select of the wrap (above), into gys_tx_qos' token buckets and
#   time-slot mask: 35 % at gys_tx_qos' input, 65 % at gys_regs' output;
# - between gys_credit and gys_tx_qos, the credit loop: the available credit o_avail is a
#   register of gys_credit (gys_credit_tx's avail_r) that gys_tx_qos compares into its
#   registered credit flags and the credit-stall events, so it is a registered driver (15 % at
#   gys_tx_qos' input, 85 % at gys_credit's output); a consumption is gys_tx_qos' hand-over,
#   the packer's ready (gys_flit_pack's ready_r, a registered driver: 15 % at gys_tx_qos'
#   input, above) through an AND with registered flags, the per-VC select and the buffers of
#   the hand-over's fanout (the queue commits), into gys_credit's subtract of at most five
#   slots from the available-credit register, whose abc mapping puts the consumption through
#   the carry chain: the remaining 85 % of the period is split 57.5 % in gys_tx_qos, 27.5 % in
#   gys_credit (27.5 % at gys_tx_qos' outputs, 72.5 % at gys_credit's inputs);
# - at a reset input (io_reset, 25 %): the output of a reset synchronizer of the top level
#   (gys_rst_sync, a register in the reset's domain; the core link reset adds one AND gate)
#   and the reset's buffer tree across the block; no other logic.
# ---------------------------------------------------------------------------------------------
set io_unit 0.5
set io_block 0.4
set io_reset 0.25
set io_reg_in 0.15
set io_fec_tx_in 0.35
set io_fec_rdy 0.4
set io_reg_out 0.85
set io_req_in 0.35
set io_req_out 0.65
set io_evt_out 0.3
set io_evt_in 0.7

# Clock insertion and hold at the ports. Between two units both sides' registers sit on one
# clock tree, which the top level balances, so the neighbour's registers are clocked when this
# unit's are: every delay of a port between units, maximum and minimum, is taken from the
# clock's arrival at a register of this unit (-reference_pin, gys_ref: the propagated insertion
# delay at each corner after the clock tree, zero before it). The insertion delay then counts
# once on each side of a joined path, as it does in the block, and the shares above add up to
# the period whatever the insertion. The minimum delays: an input changes no earlier than a
# register's clock-to-output after the clock's arrival (hold_cq, a lower bound at the fast
# corner, where a DFFHQx4 takes about 50 ps), and an output must not change before the
# neighbour's clock has arrived plus the uncertainty (zero); the two add up to the joined path's
# hold check (launch insertion + clock-to-output + both sides' wire and logic against the
# capture insertion + hold), with the uncertainty counted on both sides, less hold_cq. At a
# port of the block the other side is a register of another block on its own tree, given at the
# pin: its clock-to-output and wire, hold_blk, is the minimum input delay, and hold_blk is also
# the hold the far register needs after the edge at the pin with the skew between the two trees
# (minimum output delay of minus that). Neither scales with the period: one figure, 5 % of the
# core period, for the ports of every clock.
set hold_blk 100.0
set hold_cq 30.0

proc gys_period {clk} {
  return [get_property [get_clocks $clk] period]
}
# A clock pin of a register of this unit on clock clk: the reference of the hold budget.
proc gys_ref {clk} {
  set pins [all_registers -clock [get_clocks $clk] -clock_pins]
  if {[llength $pins] == 0} {
    error "pnr_unit.sdc: no register on $clk in $::env(DESIGN_NAME)"
  }
  return [lindex $pins 0]
}
# Delays of ports between units against clock clk: maximum d, minimum hold_cq at inputs and
# zero at outputs, all from the clock's arrival at the reference register (above).
proc gys_delay_unit {clk d ports} {
  set ins {}
  set outs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend ins $port
    } else {
      lappend outs $port
    }
  }
  set ref [gys_ref $clk]
  if {[llength $ins] > 0} {
    set_input_delay -max $d -clock $clk -reference_pin $ref $ins
    set_input_delay -min $::hold_cq -clock $clk -reference_pin $ref $ins
  }
  if {[llength $outs] > 0} {
    set_output_delay -max $d -clock $clk -reference_pin $ref $outs
    set_output_delay -min 0.0 -clock $clk -reference_pin $ref $outs
  }
}
# Input and output delays of the ports matching the patterns, against clock clk, fraction frac.
proc gys_io {clk frac pats} {
  set d [expr {$frac * [gys_period $clk]}]
  foreach p $pats {
    gys_delay_unit $clk $d [gys_ports $p]
  }
}
# The same for the ports of the block: the block's share (io_block), its hold (hold_blk).
proc gys_io_blk {clk pats} {
  set d [expr {$::io_block * [gys_period $clk]}]
  set h $::hold_blk
  foreach p $pats {
    foreach port [gys_ports $p] {
      if {[get_property $port direction] == "input"} {
        set_input_delay $d -clock $clk $port
        set_input_delay -min $h -clock $clk $port
      } else {
        set_output_delay $d -clock $clk $port
        set_output_delay -min [expr {-$h}] -clock $clk $port
      }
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
    gys_io_blk clk_core {i_s_*}
    lappend other_ports {*}[get_ports i_s_*]
    gys_io_blk clk_core {o_s_tready*}
    lappend other_ports {*}[get_ports o_s_tready*]
    # Time-slot wrap to gys_regs, straight from a register (above).
    gys_io clk_core $io_reg_out {o_ts_wrap}
    lappend other_ports {*}[get_ports o_ts_wrap]
    # QoS tuning values from gys_regs (above).
    gys_io clk_core 0.35 {i_cfg*}
    lappend other_ports {*}[get_ports i_cfg*]
    # Credit loop with gys_credit (above): the available credit from its register, the
    # consumption from the hand-over.
    gys_io clk_core $io_reg_in {i_credit_avail*}
    gys_io clk_core 0.275 {o_credit_consume*}
    lappend other_ports {*}[get_ports i_credit_avail*] {*}[get_ports o_credit_consume*]
    # The packer's message ready, straight from its register (above).
    gys_io clk_core $io_reg_in {i_msg_ready}
    lappend other_ports {*}[get_ports i_msg_ready]
  }
  gys_flit_pack {
    # Message ready to gys_tx_qos, straight from a register (above).
    gys_io clk_core $io_reg_out {o_msg_ready}
    lappend other_ports {*}[get_ports o_msg_ready]
  }
  gys_rx_buf {
    # Fabric egress AXI4-Stream: ports of the block.
    gys_io_blk clk_core {o_m_* i_m_*}
    lappend other_ports {*}[get_ports o_m_*] {*}[get_ports i_m_*]
    # The receive mode from gys_regs_apply's register (a registered driver, above); it reaches
    # the slot ready and the stages', page lists' and router's next-state logic.
    gys_io clk_core $io_reg_in {i_cut_thru}
    lappend other_ports {*}[get_ports i_cut_thru]
  }
  gys_pcs {
    # PHY transmit (lane clock) and receive (receive clock): ports of the block. The signal
    # detect is an asynchronous level into a gys_sync first stage: it is given the receive
    # clock like the other receive inputs, and the crossing's bound from the pin to the first
    # stage with a false hold check.
    gys_io_blk clk_lane {o_phy_tx_*}
    gys_io_blk clk_rx {i_phy_rx_valid i_phy_rx_data* i_phy_rx_hdr* i_phy_sig_det}
    set_max_delay -ignore_clock_latency $xing_max -from [gys_ports i_phy_sig_det] \
      -to $sync_first
    set_false_path -hold -from [gys_ports i_phy_sig_det]
    foreach p {o_phy_tx_* i_phy_rx_valid i_phy_rx_data* i_phy_rx_hdr* i_phy_sig_det} {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_credit {
    # Credit loop with gys_tx_qos (above): the available credit straight from its register
    # (15 % here, 85 % in gys_tx_qos), the consumption into the carry-select subtract.
    gys_io clk_core $io_reg_out {o_avail*}
    gys_io clk_core 0.725 {i_consume*}
    lappend other_ports {*}[get_ports o_avail*] {*}[get_ports i_consume*]
  }
  gys_train {
    # PHY transmit ready: a port of the block.
    gys_io_blk clk_lane {i_phy_tx_ready*}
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
    gys_io_blk clk_core {o_sb_clk o_sb_data}
    # Register bus requests from gys_regs (above): the SB block and the REMOTE window.
    gys_io clk_core $io_req_in {i_req_valid i_req* i_win_valid i_win*}
    lappend other_ports {*}[get_ports i_req*] {*}[get_ports i_win*]
    foreach p {i_sb_clk i_sb_data o_sb_clk o_sb_data} {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_dbg {
    # Lane-domain events, trace context and round-trip samples; the
    # trace AXI4 master is a port of the block.
    gys_io clk_lane $io_unit {i_ctx_lane* i_rtt_valid i_rtt*}
    gys_io clk_lane $io_evt_in {i_evt_lane*}
    foreach p {i_evt_lane* i_ctx_lane* i_rtt_valid i_rtt*} {
      lappend other_ports {*}[get_ports $p]
    }
    # Register bus request from gys_regs, core events (above).
    gys_io clk_core $io_req_in {i_req_valid i_req*}
    gys_io clk_core $io_evt_in {i_evt_core*}
    lappend other_ports {*}[get_ports i_req*] {*}[get_ports i_evt_core*]
    set axi {o_aw* o_w* i_awready i_wready i_bvalid o_bready i_bid* i_bresp*}
    gys_io_blk clk_core $axi
    foreach p $axi {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_regs {
    # APB slave (a port of the block); the lane-domain tuning values and receive mode,
    # controls, status, PRBS counts and their clear, events and injection hooks; the interrupts
    # are ports of the block.
    set apb {i_apb_* o_apb_*}
    gys_io_blk clk_apb $apb
    set lane {o_replay_cfg* o_lane_cfg* o_rx_mode i_lane_status*
              o_sw_retrain o_clear_failed o_force_fail* o_link_disable o_prbs_cnt_clr*
              i_prbs_cnt* o_inj_flit_crc o_inj_seq o_inj_ack_drop o_inj_nack_drop
              o_inj_bit_flip* o_inj_bit* o_inj_prbs_err* o_inj_fec*}
    gys_io clk_lane $io_unit $lane
    set irq {o_irq_err o_irq_link o_irq_dbg}
    gys_io_blk clk_core $irq
    # QoS tuning values to gys_tx_qos (above).
    gys_io clk_core 0.65 {o_qos_cfg*}
    lappend other_ports {*}[get_ports o_qos_cfg*]
    # Events (above).
    gys_io clk_lane $io_evt_in {i_evt_lane*}
    gys_io clk_core $io_evt_in {i_evt_core*}
    lappend other_ports {*}[get_ports i_evt_lane*] {*}[get_ports i_evt_core*]
    # Register bus requests to gys_dbg and gys_sb (above).
    set req {o_dbg_req* o_sb_req* o_win_req*}
    gys_io clk_core $io_req_out $req
    foreach p $req {
      lappend other_ports {*}[get_ports $p]
    }
    # Time-slot wrap from gys_tx_qos's register (above).
    gys_io clk_core $io_reg_in {i_ts_wrap}
    lappend other_ports {*}[get_ports i_ts_wrap]
    foreach p [concat $apb $lane $irq] {
      lappend other_ports {*}[get_ports $p]
    }
  }
}

# Registered neighbours' ports (above), in the lane domain.
switch $unit {
  gys_train {
    set regs_out {o_lanes_up o_retrain o_tx_mode* o_tx_width* o_tx_map* o_rx_width* o_rx_map*}
    gys_io clk_lane $io_reg_out $regs_out
    foreach p $regs_out {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_mlane {
    set regs_in {i_tx_mode* i_tx_width* i_tx_map* i_rx_width* i_rx_map*}
    gys_io clk_lane $io_reg_in $regs_in
    foreach p $regs_in {
      lappend other_ports {*}[get_ports $p]
    }
  }
  gys_replay {
    gys_io clk_lane $io_reg_in {i_lanes_up i_retrain i_rx_ack_valid i_rx_ack*}
    lappend other_ports {*}[get_ports {i_lanes_up i_retrain i_rx_ack_valid i_rx_ack*}]
  }
  gys_rx_check {
    gys_io clk_lane $io_reg_in {i_lanes_up}
    gys_io clk_lane $io_reg_out {o_rx_ack_valid o_rx_ack*}
    lappend other_ports {*}[get_ports {i_lanes_up o_rx_ack_valid o_rx_ack*}]
  }
  gys_fec {
    # With FEC off the unit passes rows through a 2:1 select in both directions, so its row
    # ports carry paths from one neighbour through it to the other. Receive: the rows come
    # from gys_mlane's destripe registers (a registered driver, io_reg_in) and go on to
    # gys_rx_check's CRC stage (io_unit), which leaves 35 % for the select. Transmit: the rows
    # come from gys_replay's output FIFO, flops through its read select and the row-last
    # compare of the top level (io_fec_tx_in, 35 %), and go on to gys_mlane's striper
    # (io_unit), 15 % left for the select; the ready goes back from gys_mlane's row ready to
    # gys_replay's FIFO pop through the same select: 40 % at each side (io_fec_rdy), 20 % left.
    # The mode, the widths and the lanes-up levels are gys_train's registers (o_fec_mode,
    # o_tx_width, o_rx_width, o_lanes_up, o_tx_up), which select the pass in the same cycle;
    # the transmit-up level gates the transmit valid on its way to gys_mlane.
    gys_io clk_lane $io_reg_in {i_mode i_tx_up i_tx_width* i_rx_width* i_rx_lanes_up}
    lappend other_ports {*}[get_ports {i_mode i_tx_up i_tx_width* i_rx_width* i_rx_lanes_up}]
    gys_io clk_lane $io_reg_in {i_rx_valid i_rx_row* i_rx_first i_rx_last}
    gys_io clk_lane $io_fec_tx_in {i_tx_valid i_tx_row* i_tx_first i_tx_last}
    gys_io clk_lane $io_fec_rdy {i_tx_ready o_tx_ready}
    lappend other_ports {*}[get_ports {i_rx_valid i_rx_row* i_rx_first i_rx_last}]
    lappend other_ports {*}[get_ports {i_tx_valid i_tx_row* i_tx_first i_tx_last}]
    lappend other_ports {*}[get_ports {i_tx_ready o_tx_ready}]
  }
}

# Every other port: between two units, in the main clock; the event outputs with their share.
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
set rest_evt {}
set rest_other {}
foreach port $rest_out {
  if {[string match o_evt* [get_full_name $port]]} {
    lappend rest_evt $port
  } else {
    lappend rest_other $port
  }
}
set d [expr {$io_unit * [gys_period $main_clk]}]
if {[llength $rest_in] > 0} {
  gys_delay_unit $main_clk $d $rest_in
}
if {[llength $rest_other] > 0} {
  gys_delay_unit $main_clk $d $rest_other
}
if {[llength $rest_evt] > 0} {
  gys_delay_unit $main_clk [expr {$io_evt_out * [gys_period $main_clk]}] $rest_evt
}

# Drive and load at the ports: a mid-size buffer in, the input of a few gates out.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
set_load 3.0 [all_outputs]
