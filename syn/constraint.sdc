set clk_period 2604

# ports of the block, as the interface manual gives them
set block_input_max [expr {$clk_period * 0.30}]
set block_input_min [expr {$clk_period * 0.05}]
set block_output_max [expr {$clk_period * 0.30}]
set block_output_min [expr {$clk_period * 0.05}]

# Every partition's clock tree is assumed to add this insertion delay at the slow and fast corner. Before
# CTS the clock carries the slow one as ideal latency, and port delays count from the clock edge without it.
set tree_latency_max 150
set tree_latency_min 60

# A path between partitions runs over a wire of the block outside both layouts, between clock pins that the
# block's own tree drives at the same time. The receiving side allows for that wire and for the skew of the
# block's tree.
set boundary_wire_max 30
set boundary_skew_min 10

# vdf_glue has no flops and no clock port, so its port delays refer to a virtual clock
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
  # A partition port takes the arrival times of its net in the joined netlists, which the driving side must
  # meet and the receiving side may assume. A port without an entry stops the run.
  proc vdf_budget {cell port setup hold} {
    set ::budget($cell,$port) [list $setup $hold]
  }
  source $::env(VDF_BUDGETS)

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
      set_input_delay -max [expr {$setup + $boundary_wire_max}] -clock core_clock -network_latency_included $port
      set_input_delay -min [expr {$hold - $boundary_skew_min}] -clock core_clock -network_latency_included $port
    } else {
      set_output_delay -max [expr {$clk_period - $setup}] -clock core_clock -network_latency_included $port
      set_output_delay -min [expr {-$hold}] -clock core_clock -network_latency_included $port
    }
  }
}
