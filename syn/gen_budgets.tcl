# Writes the port budgets of every partition, and of every unit that is laid out as partitions, from the
# joined netlists of make synth-<partition> under the SDC of vdf_top. A boundary net gets one arrival time for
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

# delay that layout adds to each side of a boundary path whatever its logic, in proportion to which the
# slack is shared as well (ps)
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

# driver and loads of the flat net of a boundary pin, leaf pins and block outputs, and whether every load is a
# block output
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
  return [list $driver $outputs_only $loads]
}

# the wire between partitions is given its allowance on every load behind a partition input that another
# partition drives, so that the arrival times below include one wire per crossing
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
            foreach scene [sta::scenes] {
              sta::set_arc_delay $edge $arc $scene max [expr {$boundary_wire_max * 1e-12}]
            }
          }
        }
      }
    }
  }
}

proc worst_arrival {driver min_max} {
  set path [sta::vertex_worst_arrival_path [lindex [$driver vertices] 0] $min_max]
  if {$path eq "NULL"} {
    return ""
  }
  return [expr {[$path arrival] * 1e12}]
}

# setup: latest arrival and worst slack of each driver, with the insertion delay that the SDC assumes at the
# slow corner on every flop
sta::find_timing_cmd 1
set pins {}
foreach inst $boundary {
  set cell [get_property $inst ref_name]
  foreach pin [get_pins -of_objects $inst] {
    if {[$pin port_name] eq "i_clk"} {
      continue
    }
    if {[get_property $pin direction] ni {input output}} {
      error "[get_full_name $pin] is neither input nor output"
    }
    lassign [net_driver $pin] driver outputs_only loads
    set arrival ""
    if {$driver ne ""} {
      set arrival [worst_arrival $driver max]
    }
    if {$arrival eq ""} {
      # a constant or undriven net has no path to budget
      lappend pins [list $cell [$pin port_name] [get_property $pin direction] - - -]
      continue
    }
    # the worst slack of the paths that leave the driving partition through this net
    set driver_name [get_full_name $driver]
    if {![info exists net_slack($driver_name)]} {
      set home [partition_of $driver]
      set worst 1e30
      foreach load $loads {
        if {$home eq "" || [partition_of $load] ne $home} {
          set worst [expr {min($worst, [get_property $load slack_max])}]
        }
      }
      set net_slack($driver_name) $worst
    }
    set slack $net_slack($driver_name)
    # A net that only joins block ports keeps the delays of the interface. On any other net the slack of the
    # worst path through the driver is shared in proportion to the delay on each side, counted from the
    # tree's latency, plus a fixed share for each side. The fixed share covers what layout adds to a side
    # whatever its logic depth: the wire to the pin, the buffers of a wide fan-out and the tree's own skew.
    if {[$driver is_top_level_port]} {
      set kind port
      set budget $arrival
    } elseif {$outputs_only} {
      set kind output
      set budget [expr {$arrival + $slack}]
    } elseif {$slack >= $period} {
      # no timed path leaves the partition through this net
      set kind net
      set budget $period
    } else {
      set kind net
      set launch [expr {$arrival - $tree_latency_max + $side_share}]
      set budget [expr {$arrival + $slack * $launch / ($period - $slack + 2 * $side_share)}]
    }
    lappend pins [list $cell [$pin port_name] [get_property $pin direction] $budget $driver $kind]
  }
}

# hold: earliest arrival of each driver with the insertion delay assumed at the fast corner
set_clock_latency $tree_latency_min [get_clocks core_clock]
sta::find_timing_cmd 1
array set setup_budget {}
array set hold_budget {}
foreach entry $pins {
  lassign $entry cell port direction budget driver kind
  set key [list $cell $port]
  if {$budget eq "-"} {
    if {![info exists setup_budget($key)]} {
      set setup_budget($key) -
      set hold_budget($key) -
    }
    continue
  }
  set hold [worst_arrival $driver min]
  if {$hold eq ""} {
    set hold 0
  }
  if {$kind eq "output"} {
    set hold [expr {-$block_output_min}]
  }

  # a module laid out once for several instances takes the tightest budget of each side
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
