# The block's tree is taken to balance the partitions, so each partition's flops see the clock at the latency
# that the port budgets assume. The port clocks are moved by the difference between that latency and the
# midpoint of the partition's own tree at each corner. A port clock's early latency times the hold of its
# inputs and the setup of its outputs, and the late one the other two checks.
set ::vdf_constraints [file join [file dirname [file normalize [info script]]] constraint.sdc]

proc tree_midpoint {scene} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks core_clock] -scenes $scene -digits 3
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$} $text -> early late]} {
    error "no latency of core_clock at $scene"
  }
  return [expr {($early + $late) / 2.0}]
}

proc move_port_clocks {} {
  # the latencies that the SDC assumes, which its written copies no longer carry as variables
  set sdc [open $::vdf_constraints]
  set text [read $sdc]
  close $sdc
  foreach name {tree_latency_max tree_latency_min} {
    if {![regexp -line "^set $name (\\S+)$" $text -> latency($name)]} {
      error "no $name in $::vdf_constraints"
    }
  }

  if {![llength [all_registers -clock core_clock]]} {
    return
  }
  set setup_shift [expr {[tree_midpoint WC] - $latency(tree_latency_max)}]
  set hold_shift [expr {[tree_midpoint BC] - $latency(tree_latency_min)}]
  set_clock_latency -source -max $setup_shift [get_clocks port_in]
  set_clock_latency -source -min $hold_shift [get_clocks port_in]
  set_clock_latency -source -min $setup_shift [get_clocks port_out]
  set_clock_latency -source -max $hold_shift [get_clocks port_out]
  puts [format "port clocks moved by %.1f ps for setup and %.1f ps for hold" $setup_shift $hold_shift]
}
