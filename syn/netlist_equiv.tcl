yosys -import

# The sequential cells are read as black boxes and matched by instance name, so the proof is
# combinational. Each flop is named after its register with the Yosys flop type as a suffix
# ($_SDFFE_PP0P_), which is dropped because it changes with the reset or enable logic.
set sequential {}
foreach lib $::env(VDF_LIBS) {
  if {[string match *SEQ* [file tail $lib]]} {
    set handle [open $lib]
    foreach {match name} [regexp -all -inline {\ycell\s*\(\s*"?(\w+)"?\s*\)} [read $handle]] {
      lappend sequential t:$name
    }
    close $handle
  }
}
if {$sequential eq {}} {
  error "no sequential cells in $::env(VDF_LIBS)"
}

proc selected {args} {
  select -write $::env(VDF_WORK)/selection {*}$args
  set handle [open $::env(VDF_WORK)/selection]
  set objects [split [string trim [read $handle]] "\n"]
  close $handle
  return $objects
}

# The map renames registers and ports of the gate netlist to those of the gold one, one line each
# (register <gate> <gold> or port <gate> <gold>), for the names that Yosys numbers. Every register line
# must name a register of both netlists or of neither, so a stale map fails, and the port lines must
# permute the ports they name.
array set renamed {}
set targets {}
set ports {}
if {[info exists ::env(VDF_MAP)] && $::env(VDF_MAP) ne ""} {
  set handle [open $::env(VDF_MAP)]
  foreach line [split [read $handle] "\n"] {
    regsub {#.*} $line {} line
    if {[string trim $line] eq ""} {
      continue
    }
    if {![regexp {^\s*(register|port)\s+(\S+)\s+(\S+)\s*$} $line match kind gate gold]} {
      error "$::env(VDF_MAP): cannot parse \"$line\""
    }
    if {$kind eq "port"} {
      lappend ports $gate $gold
      continue
    }
    if {[info exists renamed($gate)] || $gold in $targets} {
      error "$::env(VDF_MAP): $gate or $gold is named twice"
    }
    set renamed($gate) $gold
    lappend targets $gold
  }
  close $handle
  if {[array size renamed] == 0 && $ports eq {}} {
    error "$::env(VDF_MAP): no register or port"
  }
  set from [lsort [dict keys $ports]]
  if {[llength $from] * 2 != [llength $ports] || $from ne [lsort [dict values $ports]]} {
    error "$::env(VDF_MAP): the port lines are no permutation"
  }
}
array set used {}

foreach side {gold gate} {
  design -reset
  foreach lib $::env(VDF_LIBS) {
    if {[string match *SEQ* [file tail $lib]]} {
      read_liberty -lib $lib
    } else {
      read_liberty -ignore_miss_func $lib
    }
  }
  read_verilog $::env(VDF_[string toupper $side])
  hierarchy -check -top $::env(VDF_DESIGN)
  setattr -mod -unset keep_hierarchy *
  flatten -noscopeinfo
  hierarchy -top $::env(VDF_DESIGN)
  opt_clean

  yosys cd $::env(VDF_DESIGN)

  # the ports go through temporary names, because the pairs may form cycles
  foreach {gate gold} $ports {
    select -assert-count 1 x:[expr {$side eq "gate" ? $gate : $gold}]
  }
  if {$side eq "gate"} {
    set index 0
    foreach {gate gold} $ports {
      yosys rename $gate vdf_map_$index
      incr index
    }
    set index 0
    foreach {gate gold} $ports {
      yosys rename vdf_map_$index $gold
      incr index
    }
  }

  # every flop becomes an input for each output pin and an output for each input pin
  set registers($side) {}
  foreach flop [selected {*}$sequential] {
    set name [lindex [split $flop /] 1]
    regsub {\$_[A-Z0-9_]+_$} $name {} register
    if {$side eq "gate" && [regexp {^(.*?)(\[\d+\])?$} $register match base bit]
        && [info exists renamed($base)]} {
      set register $renamed($base)$bit
      set used($base) 1
    }
    set register [string map {[ ( ] )} $register]
    if {[info exists taken($side,$register)]} {
      error "$::env(VDF_DESIGN): two flops of the $side netlist are named $register"
    }
    set taken($side,$register) 1
    lappend registers($side) $register
    yosys rename $name flop:$register
  }
  yosys cd ..
  expose -evert {*}$sequential
  opt_clean
  select -assert-none {*}$sequential

  yosys rename $::env(VDF_DESIGN) $side
  design -stash $side
}

# a register that synthesis removed must be missing from both netlists
foreach {gate gold} [array get renamed] {
  set pattern [string map {[ ( ] )} $gold]
  set found [expr {[lsearch -exact $registers(gold) $pattern] >= 0
                   || [lsearch -glob $registers(gold) "${pattern}(*)"] >= 0}]
  if {[info exists used($gate)] != $found} {
    error "$::env(VDF_MAP): $gate or $gold is no register of its netlist"
  }
}
if {[array size renamed] > 0 && [array size used] == 0} {
  error "$::env(VDF_MAP): no register of the gate netlist is renamed"
}

# A flop of one side alone has its inputs dropped and its outputs left free on both sides, which can
# only pass when no port or other flop depends on it (a register bit that one synthesis run removed).
design -reset
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
foreach {side other} {gold gate gate gold} {
  set inputs [selected $side/i:flop:*]
  set outputs [selected $side/o:flop:*]
  foreach register $registers($side) {
    if {$register in $registers($other)} {
      continue
    }
    puts "$side alone: $register"
    set prefix flop:$register.
    foreach port [concat $inputs $outputs] {
      set wire [lindex [split $port /] 1]
      if {[string equal -length [string length $prefix] $prefix $wire]
          && [string first . $wire [string length $prefix]] < 0} {
        if {$port in $inputs} {
          add -input $wire 1 $other
        } else {
          delete -port $side/w:$wire
        }
      }
    }
  }
}

# miter of both sides
miter -equiv -flatten gold gate miter
hierarchy -top miter
techmap
aigmap
delete {t:$scopeinfo}
select -assert-none {t:*} {t:$_AND_} %d {t:$_NOT_} %d

# the AIGER writer warns of every miter input as an undriven bit, and makes it an input all the same
tee -q -o $::env(VDF_WORK)/aiger.log write_aiger $::env(VDF_WORK)/miter.aig

# the miter output must be proved constant, and a counterexample or an undecided run fails
set result [exec yosys-abc -c "read_aiger $::env(VDF_WORK)/miter.aig; print_stats; strash; iprove" 2>@1]
puts $result
if {![regexp -line {i/o =\s*\d+/\s*1\s} $result]} {
  error "the miter has not exactly one output"
}
if {![regexp -line {^UNSATISFIABLE } $result]} {
  error "$::env(VDF_DESIGN): the netlists are not proved equivalent"
}
