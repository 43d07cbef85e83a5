# The synthesized netlist as plain Verilog for Verilator (dv/gl/run_gl): every ASAP7 standard
# cell replaced by its Liberty function and the whole block flattened into one module. Inputs
# from the environment:
#   GYS_LIBS     the platform's standard-cell Liberty files (space-separated)
#   GYS_NETLIST  the netlist, its top module renamed gys_c2c_netlist
#   GYS_OUT      the flat netlist to write
# Combinational cells become their functions, flops (ff groups) clocked registers: the output
# pin of a flop instance <name> becomes the wire <name>.QN (or <name>.Q), the name that
# dv/gl/gl_probes gives it. The fake RAM macros have no function in their Liberty files and
# stay instances, of the project's models (rtl/common/tech). Fails when a standard cell is left
# unmapped (a cell without a function, such as a clock gate from a statetable): it would be an
# undefined module.
yosys -import

foreach lib [split [string trim $::env(GYS_LIBS)]] {
  read_liberty -ignore_miss_func $lib
}
read_verilog $::env(GYS_NETLIST)
hierarchy -top gys_c2c_netlist
flatten
select -assert-none t:*_ASAP7_75t_*
# The flops' output pins keep their names (the probes read them); every other name of a net
# goes, and with it the cells' pin wires and the second register of each flop's complementary
# output, which nothing reads.
setattr -set keep 1 w:*.QN w:*.Q
opt_clean -purge
write_verilog -noattr $::env(GYS_OUT)
