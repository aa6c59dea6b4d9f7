suppress_msg 1111 1212

set corner $::env(VDF_CORNER)
define_corners $corner
foreach lib $::env(VDF_LIBS_$corner) {
  read_liberty $lib
}
foreach netlist $::env(VDF_NETLIST) {
  read_verilog $netlist
}
link_design vdf_top
read_sdc $::env(VDF_SDC)
set_propagated_clock [all_clocks]

set scene [sta::find_scene $corner]
set target [set [dict get {WC tree_latency_max BC tree_latency_min} $corner]]
set partitions $::env(VDF_PARTITIONS)
array set spef $::env(VDF_SPEFS)
set top [sta::top_instance]

# partition instances
set instances {}
foreach inst [get_cells *] {
  set module [get_property $inst ref_name]
  if {$module ni $partitions} {
    error "[get_full_name $inst] ($module) is not a partition"
  }
  lappend instances $inst
  set instance_module([get_full_name $inst]) $module
  set linked($module) 1
}
foreach module $partitions {
  if {![info exists linked($module)]} {
    error "no instance of $module in vdf_top"
  }
}
foreach module [array names spef] {
  if {![file readable $spef($module)]} {
    error "no parasitics of $module ($spef($module))"
  }
}

proc partition_of {pin} {
  set inst [$pin instance]
  if {$inst eq $::top} {
    return ""
  }
  while {[set parent [$inst parent]] ne $::top} {
    set inst $parent
  }
  return [get_full_name $inst]
}

proc is_routed {name} {
  return [info exists ::spef($::instance_module($name))]
}

proc ps {seconds} {
  return [expr {$seconds * 1e12}]
}

# stitch parasitics
# Each partition's SPEF ends at a node on its own port, and OpenSTA leaves the ports of two partitions on one
# net unconnected, so the far side of every boundary net would lose its wire and pin loads. A top-level SPEF
# joins the port nodes of every net with a negligible resistor and is read first, because a top-level D_NET
# replaces whatever the net already holds.
proc spef_escape {name} {
  regsub -all {[^A-Za-z0-9_]} $name {\\&} name
  return $name
}

proc spef_bit {name} {
  if {[regexp {^(.*)\[(\d+)\]$} $name -> base index]} {
    return "[spef_escape $base]\[$index\]"
  }
  return [spef_escape $name]
}

proc write_stitch {file} {
  set out [open $file w]
  puts $out "*SPEF \"IEEE 1481-1998\"\n*DESIGN \"vdf_top\"\n*DATE \"\"\n*VENDOR \"\"\n*PROGRAM \"\"\n*VERSION \"\"\
    \n*DESIGN_FLOW \"\"\n*DIVIDER /\n*DELIMITER :\n*BUS_DELIMITER \[ \]\n*T_UNIT 1 PS\n*C_UNIT 1 FF\n*R_UNIT 1 OHM\
    \n*L_UNIT 1 HENRY\n"
  set count 0
  foreach net [get_nets *] {
    set nodes {}
    set driven 0
    set routed 0
    foreach port [get_ports -quiet -of_objects $net] {
      set direction [get_property $port direction]
      lappend nodes [list *P [spef_bit [get_full_name $port]] [expr {$direction eq "input" ? "I" : "O"}]]
      incr driven [expr {$direction eq "input"}]
    }
    foreach pin [get_pins -quiet -of_objects $net] {
      set inst [get_full_name [$pin instance]]
      set direction [get_property $pin direction]
      set node "[spef_escape $inst]:[spef_bit [$pin port_name]]"
      lappend nodes [list *I $node [expr {$direction eq "input" ? "I" : "O"}]]
      incr driven [expr {$direction eq "output"}]
      incr routed [is_routed $inst]
    }
    if {[llength $nodes] < 2 || !$driven || !$routed} {
      continue
    }
    puts $out "*D_NET [spef_bit [get_full_name $net]] 0\n*CONN"
    foreach node $nodes {
      puts $out [join $node]
    }
    puts $out "*RES"
    set hub [lindex $nodes 0 1]
    set index 0
    foreach node [lrange $nodes 1 end] {
      puts $out "[incr index] $hub [lindex $node 1] 0.001"
    }
    puts $out "*END\n"
    incr count
  }
  close $out
  return $count
}

# A name that the reader cannot resolve drops that piece of the parasitics with only a warning.
proc read_parasitics {args} {
  sta::redirect_string_begin
  set failed [catch {read_spef {*}$args} message]
  set log [sta::redirect_string_end]
  puts -nonewline $log
  if {$failed} {
    error $message
  }
  if {[regexp -line {^.*not found.*$} $log line]} {
    error "read_spef $args: $line"
  }
}

set stitched 0
if {[array size spef]} {
  set stitched [write_stitch $::env(VDF_STITCH)]
  read_parasitics $::env(VDF_STITCH)
  foreach inst $instances {
    set name [get_full_name $inst]
    if {[is_routed $name]} {
      read_parasitics -path $name $spef($instance_module($name))
    }
  }
}

# Drivers in routed partitions without parasitics, and loads in routed partitions that the parasitics of a
# routed driver or a block input miss. A driver in a synthesized partition has no parasitics to join, so its
# loads are left out, and so is an output without loads (the dummy loads of CTS).
proc routed_pin {pin} {
  set path [split $pin /]
  if {[llength $path] == 1} {
    return 1
  }
  set name [string map {\\ ""} [lindex $path 0]]
  return [expr {[info exists ::instance_module($name)] && [is_routed $name]}]
}

proc has_loads {pin} {
  if {[$pin net] eq "NULL"} {
    return 0
  }
  set iterator [$pin connected_pin_iterator]
  set loads 0
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {![$other is_hierarchical] && [$other is_load]} {
      set loads 1
    }
  }
  $iterator finish
  return $loads
}

proc unannotated_pins {} {
  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set text [sta::redirect_string_end]
  set pins {}
  set section ""
  set driver ""
  foreach row [split $text \n] {
    if {[regexp {^Found \d+ (\w+)} $row -> section]} {
      continue
    }
    if {[regexp {^ (\S+)$} $row -> driver]} {
      if {$section eq "unannotated" && [llength [split $driver /]] > 1 && [routed_pin $driver]
          && [has_loads [get_pins $driver]]} {
        lappend pins $driver
      }
    } elseif {[regexp {^  (\S+)$} $row -> load] && [routed_pin $driver] && [routed_pin $load]} {
      lappend pins $load
    }
  }
  return $pins
}

if {[array size spef]} {
  set unannotated [unannotated_pins]
  if {[llength $unannotated]} {
    error "[llength $unannotated] pins of routed partitions lack parasitics, for example [lrange $unannotated 0 9]"
  }
}

# clock entry of each partition
set clock_port [get_property [get_clocks core_clock] sources]
set clock_sources [lmap port $clock_port {get_full_name $port}]
foreach edge [get_timing_edges -from $clock_port] {
  set name [partition_of [$edge to_pin]]
  if {$name eq ""} {
    error "clock port drives [get_full_name [$edge to_pin]] outside the partitions"
  }
  lappend clock_edges($name) $edge
}

proc set_edge_delay {edge min_max delay} {
  foreach arc [$edge timing_arcs] {
    sta::set_arc_delay $edge $arc $::scene $min_max [expr {$delay * 1e-12}]
  }
}

# boundary nets
# Every wire arc from a driver in one partition, or a block input, to a load in another partition or a block
# output crosses a boundary. The clock net is left to the tree model below.
set crossing_loads {}
set crossing_edges {}
array set seen {}
foreach inst $instances {
  set name [get_full_name $inst]
  foreach pin [get_pins -of_objects $inst] {
    set driver ""
    set loads {}
    set iterator [$pin connected_pin_iterator]
    while {[$iterator has_next]} {
      set other [$iterator next]
      if {[$other is_hierarchical]} {
        continue
      }
      if {[$other is_driver]} {
        set driver $other
      } elseif {[$other is_top_level_port] || [partition_of $other] eq $name} {
        lappend loads $other
      }
    }
    $iterator finish
    if {$driver eq "" || [get_full_name $driver] in $clock_sources} {
      continue
    }
    foreach load $loads {
      set key "[get_full_name $driver] [get_full_name $load]"
      if {[info exists seen($key)]} {
        continue
      }
      set seen($key) 1
      if {![$load is_top_level_port]} {
        lappend crossing_loads $load
      }
      lappend crossing_edges {*}[get_timing_edges -from $driver -to $load]
    }
  }
}
array unset seen
if {![llength $crossing_edges]} {
  error "no net crosses a partition boundary"
}

# Paths through a boundary load or to a block output form their own group, so that they can be reported
# apart and charged the skew of the block's tree.
group_path -name crossing -through $crossing_loads
group_path -name crossing -to [all_outputs]

# block clock tree
# The block's tree is taken to balance the partitions, so the flops of every partition see the clock at the
# target latency on the midpoint of their own tree's range. The wire arcs from the clock port into each
# partition are zeroed, each partition's range is measured from its own tree, and the arcs are then annotated
# with the target less that midpoint, for early and late arrival alike.
foreach name [array names clock_edges] {
  foreach edge $clock_edges($name) {
    set_edge_delay $edge min 0
    set_edge_delay $edge max 0
  }
}
sta::find_timing_cmd 1

set flops [llength [all_registers -rise_clock core_clock]]
set registers [llength [all_registers]]
if {$flops != $registers} {
  error "[expr {$registers - $flops}] registers are not rising-edge flops of core_clock, which the tree model misses"
}

proc tree_range {} {
  array set early {}
  array set late {}
  foreach pin [all_registers -rise_clock core_clock -clock_pins] {
    set name [partition_of $pin]
    set vertex [lindex [$pin vertices] 0]
    set min_path [sta::vertex_worst_arrival_path_rf $vertex rise min]
    set max_path [sta::vertex_worst_arrival_path_rf $vertex rise max]
    if {$min_path eq "NULL" || $max_path eq "NULL"} {
      error "no clock at [get_full_name $pin]"
    }
    set min_arrival [ps [$min_path arrival]]
    set max_arrival [ps [$max_path arrival]]
    if {![info exists early($name)]} {
      set early($name) $min_arrival
      set late($name) $max_arrival
    } else {
      set early($name) [expr {min($early($name), $min_arrival)}]
      set late($name) [expr {max($late($name), $max_arrival)}]
    }
  }
  set range {}
  foreach name [array names early] {
    dict set range $name [list $early($name) $late($name)]
  }
  return $range
}

set own_tree [tree_range]
dict for {name range} $own_tree {
  if {![info exists clock_edges($name)]} {
    error "the flops of $name are clocked without a clock pin from the block"
  }
  lassign $range early late
  set entry_delay($name) [expr {$target - ($early + $late) / 2.0}]
  foreach edge $clock_edges($name) {
    set_edge_delay $edge min $entry_delay($name)
    set_edge_delay $edge max $entry_delay($name)
  }
}

# The wire of the block between partitions is added to the extracted delay of every boundary arc for setup.
foreach edge $crossing_edges {
  foreach arc [$edge timing_arcs] {
    set delay [expr {[$edge arc_delay $arc $scene max] + $boundary_wire_max * 1e-12}]
    sta::set_arc_delay $edge $arc $scene max $delay
  }
}
sta::find_timing_cmd 1

# report
proc line {args} {
  puts [format {*}$args]
}

line "corner %s, clock at %.0f ps on every partition's midpoint" $corner $target
set routed {}
set synthesized {}
foreach module $partitions {
  if {[info exists spef($module)]} {
    lappend routed $module
  } else {
    lappend synthesized $module
  }
}
line "routed partitions (%d): %s" [llength $routed] $routed
line "synthesized partitions without parasitics (%d): %s" [llength $synthesized] $synthesized
line "stitched nets %d, boundary arcs %d" $stitched [llength $crossing_edges]
line "boundary wire %.0f ps for setup, block tree skew %.0f ps on every crossing path" $boundary_wire_max $boundary_skew
report_parasitic_annotation

puts "\nclock tree (ps)"
line "%-44s %-20s %8s %8s %8s %8s" instance module early late entry midpoint
set tree [tree_range]
foreach name [lsort [dict keys $own_tree]] {
  lassign [dict get $own_tree $name] early late
  lassign [dict get $tree $name] new_early new_late
  set midpoint [expr {($new_early + $new_late) / 2.0}]
  line "%-44s %-20s %8.1f %8.1f %8.1f %8.1f" $name $instance_module($name) $early $late $entry_delay($name) $midpoint
  if {abs($midpoint - $target) > 0.5} {
    error "the clock of $name reaches its flops at $midpoint ps, not at $target ps"
  }
}

# slack of every endpoint in the inside and crossing groups, with the skew taken off every crossing path
set inside_groups {}
foreach group [sta::path_group_names] {
  if {$group ni {crossing unconstrained}} {
    lappend inside_groups $group
  }
}

proc group_slacks {groups min_max skew count} {
  set slacks {}
  set ends [find_timing_paths -path_delay $min_max -path_group $groups -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack]
  foreach end $ends {
    set endpoint [get_property $end endpoint]
    lappend slacks [list [expr {[get_property $end slack] - $skew}] [get_full_name [get_property $end startpoint]] \
      [get_full_name $endpoint] [partition_of $endpoint]]
  }
  return $slacks
}

proc slack_figures {slacks} {
  set worst ""
  set total 0.0
  set failing 0
  foreach entry $slacks {
    set slack [lindex $entry 0]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  return [list $worst $total $failing]
}

set checks {}
foreach check {setup hold} {
  set min_max [expr {$check eq "setup" ? "max" : "min"}]
  foreach {class groups skew} [list inside $inside_groups 0 crossing crossing $boundary_skew] {
    lappend checks "$check $class"
    set slacks($check,$class) [group_slacks $groups $min_max $skew 10000000]
  }
}

set summary {}
puts ""
line "%-6s %-9s %10s %12s %10s %10s" check paths worst total failing endpoints
foreach key $checks {
  lassign $key check class
  lassign [slack_figures $slacks($check,$class)] worst total failing
  set worst [expr {$worst eq "" ? "none" : [format %.1f $worst]}]
  line "%-6s %-9s %10s %12.1f %10d %10d" $check $class $worst $total $failing [llength $slacks($check,$class)]
  lappend summary [format "%s %s %s worst %s total %.0f" $corner $check $class $worst $total]
}

# by the partition of the endpoint
puts "\nworst and total negative slack by endpoint partition (ps)"
line "%-44s %-20s %16s %16s %16s %16s" instance module {*}$checks
foreach inst $instances {
  lappend names [get_full_name $inst]
}
foreach name [concat [lsort $names] [list ""]] {
  set row {}
  foreach key $checks {
    lassign $key check class
    set own {}
    foreach entry $slacks($check,$class) {
      if {[lindex $entry 3] eq $name} {
        lappend own $entry
      }
    }
    lassign [slack_figures $own] worst total
    lappend row [expr {$worst eq "" ? "-" : [format "%.0f/%.0f" $worst $total]}]
  }
  if {$name eq ""} {
    line "%-44s %-20s %16s %16s %16s %16s" "block outputs" "" {*}$row
  } else {
    line "%-44s %-20s %16s %16s %16s %16s" $name $instance_module($name) {*}$row
  }
}

foreach check {setup hold} {
  puts "\nworst crossing paths, $check (ps)"
  line "%8s  %-60s %s" slack startpoint endpoint
  foreach entry [lrange $slacks($check,crossing) 0 19] {
    lassign $entry slack start end
    line "%8.1f  %-60s %s" $slack $start $end
  }
}

# When some partitions are synthesized, the paths that start and end in routed partitions or at block ports
# are listed as well, taken from the worst path to each endpoint.
if {[llength $synthesized] && [llength $routed]} {
  foreach check {setup hold} {
    puts "\nworst crossing paths between routed partitions, $check (ps)"
    line "%8s  %-60s %s" slack startpoint endpoint
    set count 0
    foreach entry $slacks($check,crossing) {
      lassign $entry slack start end
      if {[routed_pin $start] && [routed_pin $end] && [incr count] <= 20} {
        line "%8.1f  %-60s %s" $slack $start $end
      }
    }
  }
}

# The worst crossing setup path into a routed partition, with its clock paths, shows the annotated wire into
# each partition's tree at the input pin of the tree's first cell.
set check_pins {}
foreach pin [all_registers -data_pins] {
  if {[routed_pin [get_full_name $pin]]} {
    lappend check_pins $pin
  }
}
puts "\nworst crossing setup path[expr {[llength $check_pins] ? " into a routed partition" : ""}],\
  before the skew is taken off"
if {[llength $check_pins]} {
  report_checks -path_delay max -path_group crossing -to $check_pins -format full_clock_expanded \
    -fields {input_pin slew} -digits 1
} else {
  report_checks -path_delay max -path_group crossing -format full_clock_expanded -fields {input_pin slew} -digits 1
}

puts ""
foreach entry $summary {
  puts "summary $entry"
}
