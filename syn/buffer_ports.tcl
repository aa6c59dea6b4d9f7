# the port buffers that the flow adds before placement, so that the joined netlists load and drive each side
# of a boundary as its layout does
foreach lef $::env(VDF_LEFS) {
  read_lef $lef
}
foreach lib $::env(VDF_LIBS_WC) {
  read_liberty $lib
}
read_verilog $::env(VDF_NETLIST)
link_design $::env(VDF_DESIGN)

# the clock port is not buffered, and the cells are those that the platform allows
if {[llength [get_ports -quiet i_clk]]} {
  create_clock -name core_clock -period 2604 [get_ports i_clk]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
buffer_ports
write_verilog $::env(VDF_OUT)
