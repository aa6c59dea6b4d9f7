set clk_period 2604

# ports of the block, as the interface manual gives them
set block_input_max [expr {$clk_period * 0.30}]
set block_input_min [expr {$clk_period * 0.05}]
set block_output_max [expr {$clk_period * 0.30}]
set block_output_min [expr {$clk_period * 0.05}]

# The block's clock tree is taken to balance the partitions, so that every flop of the block sees the clock
# this late at the slow and fast corner. Before CTS the clock carries the slow one as ideal latency.
set tree_latency_max 150
set tree_latency_min 60

# A path between partitions runs over a wire of the block outside both layouts, between flops whose clocks
# the block's tree balances only to within the skew. Both are charged once, on the receiving side.
set boundary_wire_max 30
set boundary_skew 10

# the flow buffers every partition port, so a port is driven by a buffer and loads the receiving one and a
# short wire (fF)
set port_buffer BUFx2_ASAP7_75t_R
set port_load 2

# vdf_glue has no flops and no clock port
if {[llength [get_ports -quiet i_clk]]} {
  create_clock -name core_clock -period $clk_period [get_ports i_clk]
} else {
  create_clock -name core_clock -period $clk_period
}
set_clock_latency $tree_latency_max [get_clocks core_clock]

set design [current_design]
if {$design eq "vdf_top"} {
  set_input_delay -max $block_input_max -clock core_clock -network_latency_included [all_inputs -no_clocks]
  set_input_delay -min $block_input_min -clock core_clock -network_latency_included [all_inputs -no_clocks]
  set_output_delay -max $block_output_max -clock core_clock -network_latency_included [all_outputs]
  set_output_delay -min $block_output_min -clock core_clock -network_latency_included [all_outputs]
} else {
  # Port delays count from an edge with no latency, on a clock of their own for each direction. After CTS
  # the flow moves these clocks by the difference between the partition's own tree and the latency above
  # (syn/cts_ports.tcl), which is where the block's tree puts them.
  create_clock -name port_in -period $clk_period
  create_clock -name port_out -period $clk_period
  set_clock_uncertainty -setup $boundary_skew -from [get_clocks port_in] -to [get_clocks core_clock]
  set_clock_uncertainty -hold $boundary_skew -from [get_clocks port_in] -to [get_clocks core_clock]

  # A partition port takes the arrival times of its net in the joined netlists, which the driving side must
  # meet and the receiving side may assume. A port without an entry stops the run.
  proc vdf_budget {cell port setup hold} {
    set ::budget($cell,$port) [list $setup $hold]
  }
  source $::env(VDF_BUDGETS)

  set_driving_cell -lib_cell $port_buffer [all_inputs -no_clocks]
  set_load $port_load [all_outputs]
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    set name [get_full_name $port]
    if {![info exists budget($design,$name)]} {
      error "no budget for port $name of $design"
    }
    lassign $budget($design,$name) setup hold
    if {$setup eq "-"} {
      continue
    }
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max [expr {$setup + $boundary_wire_max}] -clock port_in $port
      set_input_delay -min $hold -clock port_in $port
    } else {
      set_output_delay -max [expr {$clk_period - $setup}] -clock port_out $port
      set_output_delay -min [expr {-$hold}] -clock port_out $port
    }
  }
}
