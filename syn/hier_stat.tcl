# Per-unit cells and flops of the block: a quick second Yosys pass that keeps the hierarchy at
# the units. Run by `make synth` after the flow's synthesis; inputs from the environment:
#   GYS_RTLIL  the flow's elaborated design (1_1_yosys_canonicalize.rtlil of the same run:
#              the same sources, parameters and RAM macros as the synthesized netlist)
#   GYS_OUT    folder for the reports
# The units' modules keep their hierarchy, everything else is flattened into them or into the
# top level; then the coarse and fine steps of Yosys's synth without abc. Cells are therefore
# Yosys's generic gates (one per gate or flop bit, before abc maps them to ASAP7 cells), not the
# flow's cell count; flops are single-bit flops, comparable with the flow's.
# Reports: $GYS_OUT/hier_stat.txt (Yosys stat per module), hier_mems.txt (every inferred array
# before it is mapped: module, cell, words, bits, read and write ports, synchronous reads) and
# hier_flops.txt (flop bits per register: module and register name).
yosys -import

set units {gys_tx_qos gys_flit_pack gys_credit gys_rx_buf gys_replay gys_rx_check gys_train
  gys_mlane gys_pcs gys_regs gys_dbg gys_sb gys_async_fifo}

read_rtlil $::env(GYS_RTLIL)
hierarchy -check -top gys_c2c
foreach u $units {
  setattr -mod -set keep_hierarchy 1 "${u}\$*"
}
synth -flatten -run :fine -noabc

# Inferred arrays before memory_map turns them into flops.
set out [open $::env(GYS_OUT)/hier_mems.txt w]
puts $out "# module cell words bits read_ports write_ports sync_read_ports"
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set i [string first "/" $path]
  set mod [string range $path 0 [expr {$i - 1}]]
  set cell [string range $path [expr {$i + 1}] end]
  set width [rtlil::get_param -uint $mod $cell WIDTH]
  set size [rtlil::get_param -uint $mod $cell SIZE]
  set rd [rtlil::get_param -uint $mod $cell RD_PORTS]
  set wr [rtlil::get_param -uint $mod $cell WR_PORTS]
  set rd_clk [rtlil::get_param -uint $mod $cell RD_CLK_ENABLE]
  set sync 0
  for {set b 0} {$b < $rd} {incr b} {
    incr sync [expr {($rd_clk >> $b) & 1}]
  }
  puts $out "$mod $cell $size [expr {$width * $size}] $rd $wr $sync"
}
close $out

synth -run fine: -noabc
yosys rename -wire t:\$_*DFF*_ t:\$_*DLATCH*_
tee -q -o $::env(GYS_OUT)/hier_stat.txt stat

# Flop bits per register: the flop's name is that of the wire it drives (rename -wire above),
# stripped of its cell type and bit indices; flops that drive no named wire are "(unnamed)".
set out [open $::env(GYS_OUT)/hier_flops.txt w]
puts $out "# module register flop_bits"
set count [dict create]
foreach path [split [string trim [tee -q -s result.string select -list t:\$_*DFF*_]] "\n"] {
  set i [string first "/" $path]
  set reg [regsub {\$_[A-Z0-9_]*$} [string range $path [expr {$i + 1}] end] {}]
  set reg [regsub {(\[[0-9]+\])+$} $reg {}]
  if {[string index $reg 0] eq "\$"} {
    set reg (unnamed)
  }
  dict incr count "[string range $path 0 [expr {$i - 1}]] $reg"
}
dict for {k n} $count {
  puts $out "$k $n"
}
close $out
