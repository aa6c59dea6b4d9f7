# Writes the port budgets of every partition, and of every unit that is laid out as partitions, from the
# joined netlists of make synth-<partition>, with the port buffers that the flow adds, under the SDC of vdf_top. A boundary net gets one arrival time for
# setup and one for hold, which the SDC gives the driving side as its output delay and the receiving side as
# its input delay, so that the two sides of every path between partitions share one period.
suppress_msg 1111

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(VDF_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $::env(VDF_NETLIST) {
  read_verilog $netlist
}
link_design vdf_top
read_sdc $::env(VDF_SDC)

# delay that layout adds to each partition on a path whatever its logic, in proportion to which the slack is
# shared as well (ps)
set side_share 200

set partitions $::env(VDF_PARTITIONS)
set split_units $::env(VDF_SPLIT_UNITS)
set period [get_property [get_clocks core_clock] period]

# partition instances, and split units, which are budgeted at their own ports as well
set boundary {}
foreach inst [get_cells *] {
  set cell [get_property $inst ref_name]
  if {$cell in $partitions} {
    lappend boundary $inst
  } elseif {$cell in $split_units} {
    lappend boundary $inst
    foreach child [get_cells [get_full_name $inst]/*] {
      if {[get_property $child ref_name] ni $partitions} {
        error "[get_full_name $child] of $cell is not a partition"
      }
      lappend boundary $child
    }
  } else {
    error "[get_full_name $inst] ($cell) is neither a partition nor a split unit"
  }
}

set partition_prefixes {}
foreach inst $boundary {
  if {[get_property $inst ref_name] in $partitions} {
    lappend partition_prefixes "[get_full_name $inst]/"
  }
}

proc partition_of {pin} {
  set name [get_full_name $pin]
  foreach prefix $::partition_prefixes {
    if {[string first $prefix $name] == 0} {
      return $prefix
    }
  }
  return ""
}

# driver and loads of the flat net of a boundary pin, leaf pins and block outputs, and whether the net has
# loads and every one is a block output
proc net_driver {pin} {
  set driver ""
  set loads {}
  set outputs_only 1
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_hierarchical]} {
      continue
    }
    if {[$other is_driver]} {
      set driver $other
    } else {
      lappend loads $other
      if {![$other is_top_level_port]} {
        set outputs_only 0
      }
    }
  }
  $iterator finish
  if {![llength $loads]} {
    set outputs_only 0
  }
  return [list $driver $outputs_only $loads]
}

# every load behind a partition input that another partition drives, with the arcs from its driver
set crossings {}
foreach inst $boundary {
  if {[get_property $inst ref_name] in $split_units} {
    continue
  }
  set prefix "[get_full_name $inst]/"
  foreach pin [get_pins -of_objects $inst] {
    if {[$pin port_name] eq "i_clk" || [get_property $pin direction] ne "input"} {
      continue
    }
    lassign [net_driver $pin] driver outputs_only loads
    if {$driver eq "" || [$driver is_top_level_port]} {
      continue
    }
    foreach load $loads {
      if {[string first $prefix [get_full_name $load]] == 0} {
        foreach edge [get_timing_edges -from $driver -to $load] {
          foreach arc [$edge timing_arcs] {
            lappend crossings $edge $arc
          }
        }
      }
    }
  }
}

proc set_crossing_delay {delay} {
  foreach {edge arc} $::crossings {
    foreach scene [sta::scenes] {
      sta::set_arc_delay $edge $arc $scene max [expr {$delay * 1e-12}]
    }
  }
  sta::find_timing_cmd 1
}

proc worst_arrival {driver min_max} {
  set path [sta::vertex_worst_arrival_path [lindex [$driver vertices] 0] $min_max]
  if {$path eq "NULL"} {
    return ""
  }
  return [expr {[$path arrival] * 1e12}]
}

# worst slack of the paths that leave the driving partition through a net
proc leaving_slack {driver loads} {
  set home [partition_of $driver]
  set worst 1e30
  foreach load $loads {
    if {$home eq "" || [partition_of $load] ne $home} {
      set worst [expr {min($worst, [get_property $load slack_max])}]
    }
  }
  return $worst
}

# every boundary pin with its driver and loads
set pins {}
foreach inst $boundary {
  foreach pin [get_pins -of_objects $inst] {
    if {[$pin port_name] eq "i_clk"} {
      continue
    }
    if {[get_property $pin direction] ni {input output}} {
      error "[get_full_name $pin] is neither input nor output"
    }
    lappend pins [list [get_property $inst ref_name] [$pin port_name] [get_property $pin direction] \
      {*}[net_driver $pin]]
  }
}

# Setup is timed twice with the insertion delay that the SDC assumes at the slow corner on every flop. The
# first run adds the fixed share to each crossing as well, which weighs every partition that a path passes.
proc time_drivers {key} {
  foreach entry $::pins {
    lassign $entry cell port direction driver outputs_only loads
    if {$driver eq ""} {
      continue
    }
    set name [get_full_name $driver]
    if {![info exists ::timing($key,$name)]} {
      set arrival [worst_arrival $driver max]
      if {$arrival ne ""} {
        set ::timing($key,$name) [list $arrival [leaving_slack $driver $loads]]
      } else {
        set ::timing($key,$name) {}
      }
    }
  }
}
set_crossing_delay [expr {$boundary_wire_max + $boundary_skew + $side_share}]
time_drivers weighted
set_crossing_delay [expr {$boundary_wire_max + $boundary_skew}]
time_drivers real

# A net that only joins block ports keeps the delays of the interface, and one that feeds only block outputs
# leaves them the wire. On any other net the slack of the worst path through the driver is shared among the
# partitions of that path, in proportion to each one's delay, counted from the tree's latency, plus the fixed
# share. The fixed share covers what layout adds to a partition whatever its logic depth: the wire across
# it, the buffers of a wide fan-out and the tree's own skew.
set budgets {}
foreach entry $pins {
  lassign $entry cell port direction driver outputs_only loads
  set real {}
  if {$driver ne ""} {
    set real $timing(real,[get_full_name $driver])
  }
  if {$real eq ""} {
    # a constant or undriven net has no path to budget
    lappend budgets [list $cell $port $direction - "" const]
    continue
  }
  lassign $real arrival slack
  lassign $timing(weighted,[get_full_name $driver]) weighted_arrival weighted_slack
  if {[$driver is_top_level_port]} {
    lappend budgets [list $cell $port $direction $arrival $driver port]
  } elseif {$outputs_only} {
    lappend budgets [list $cell $port $direction [expr {$arrival + $slack - $boundary_wire_max}] $driver output]
  } elseif {$slack >= $period} {
    # no timed path leaves the partition through this net
    lappend budgets [list $cell $port $direction - "" free]
  } else {
    set before [expr {$weighted_arrival - $tree_latency_max + $side_share}]
    set total [expr {$period - $weighted_slack + $side_share}]
    lappend budgets [list $cell $port $direction [expr {$arrival + $slack * $before / $total}] $driver net]
  }
}

# Hold takes the earliest arrival of each driver with the insertion delay assumed at the fast corner and no
# wire. It is moved earlier by half the hold slack, less the skew, of the paths that leave the partition, so
# that the driving side keeps one half of that margin and the receiving side the other.
set_clock_latency $tree_latency_min [get_clocks core_clock]
sta::find_timing_cmd 1
foreach entry $pins {
  lassign $entry cell port direction driver outputs_only loads
  if {$driver eq ""} {
    continue
  }
  set name [get_full_name $driver]
  if {![info exists hold_share($name)]} {
    set home [partition_of $driver]
    set worst 1e30
    foreach load $loads {
      if {$home eq "" || [partition_of $load] ne $home} {
        set worst [expr {min($worst, [get_property $load slack_min])}]
      }
    }
    set hold_share($name) [expr {$worst >= $period ? 0 : max(0, ($worst - $boundary_skew) / 2)}]
  }
}
array set setup_budget {}
array set hold_budget {}
foreach entry $budgets {
  lassign $entry cell port direction budget driver kind
  set key [list $cell $port]
  if {$budget eq "-"} {
    if {![info exists setup_budget($key)]} {
      set setup_budget($key) -
      set hold_budget($key) -
    }
    continue
  }
  if {$kind eq "output"} {
    set hold [expr {-$block_output_min}]
  } else {
    set hold [worst_arrival $driver min]
    if {$hold eq ""} {
      set hold 0
    }
    if {$kind eq "net"} {
      set hold [expr {$hold - $hold_share([get_full_name $driver])}]
    }
  }

  # A module laid out once for several instances takes the tightest budget of each side. An instance whose
  # net is constant or untimed sets no bound.
  if {![info exists setup_budget($key)] || $setup_budget($key) eq "-"} {
    set setup_budget($key) $budget
    set hold_budget($key) $hold
  } elseif {$direction eq "output"} {
    set setup_budget($key) [expr {min($setup_budget($key), $budget)}]
    set hold_budget($key) [expr {max($hold_budget($key), $hold)}]
  } else {
    set setup_budget($key) [expr {max($setup_budget($key), $budget)}]
    set hold_budget($key) [expr {min($hold_budget($key), $hold)}]
  }
}

set out [open $::env(VDF_BUDGETS) w]
puts $out "# Generated by syn/gen_budgets.tcl (make budgets) from the joined netlists of the partitions. Do not edit."
puts $out "# design, port, latest arrival for setup and earliest arrival for hold (ps), or - where no path crosses"
foreach key [lsort [array names setup_budget]] {
  lassign $key cell port
  if {$setup_budget($key) eq "-"} {
    puts $out [list vdf_budget $cell $port - -]
  } else {
    puts $out [list vdf_budget $cell $port [format %.0f $setup_budget($key)] [format %.0f $hold_budget($key)]]
  }
}
close $out
puts "budgets of [array size setup_budget] ports written"
