# Port budgets of the layout units from the timing of the whole-core netlist

foreach lib $::env(MLN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MLN_NETLIST)
link_design mln_core
read_sdc $::env(MLN_SDC)

set period [get_property [get_clocks clk_i] period]
set floor [expr {$period / 10.0}]

# Tcl reads the INF of OpenSTA as a number
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e9}]
}

# Latest arrival and earliest required time at a leaf pin or core port, over
# rise and fall, or nothing when no timed path passes
proc pin_timing {pin} {
  global timing_cache
  set name [get_full_name $pin]
  if {[info exists timing_cache($name)]} {
    return $timing_cache($name)
  }
  set arrival ""
  set required ""
  foreach edge {rise fall} {
    set edge_arrival [get_property $pin arrival_max_$edge]
    set edge_slack [get_property $pin slack_max_$edge]
    if {![finite $edge_arrival] || ![finite $edge_slack]} {
      continue
    }
    set edge_required [expr {$edge_arrival + $edge_slack}]
    if {$arrival eq "" || $edge_arrival > $arrival} {
      set arrival $edge_arrival
    }
    if {$required eq "" || $edge_required < $required} {
      set required $edge_required
    }
  }
  set timing_cache($name) [expr {$arrival eq "" ? {} : [list $arrival $required]}]
  return $timing_cache($name)
}

# Boundary point of one pin bit, the time at which the driving side hands the
# signal over, and the net's driver. Only the loads on the far side of the
# pin count. The paths through the pin split the cycle in proportion to the
# delay on each side, so every unit on a path gets the same scale of its own
# delay. A core port is a fixed point at its own budget.
proc boundary {pin path direction} {
  global period floor
  set latest ""
  set earliest ""
  set fixed ""
  set driver ""
  set pins [$pin connected_pin_iterator]
  while {[$pins has_next]} {
    set other [$pins next]
    set is_port [$other is_top_level_port]
    if {!$is_port && ![$other is_leaf]} {
      continue
    }
    set name [get_full_name $other]
    set is_driver [expr {$is_port ? [get_property $other direction] eq "input" : [$other is_driver]}]
    if {$is_driver} {
      set driver $name
      if {$is_port && $direction eq "input"} {
        set fixed [lindex [pin_timing $other] 0]
      }
      continue
    }
    set inside [expr {[string first "$path/" $name] == 0}]
    if {!($is_port || [$other is_load]) || $inside != ($direction eq "input")} {
      continue
    }
    set timing [pin_timing $other]
    if {[llength $timing] == 0} {
      continue
    }
    lassign $timing arrival required
    if {$is_port} {
      set fixed $required
      continue
    }
    if {$latest eq "" || $arrival > $latest} {
      set latest $arrival
    }
    if {$earliest eq "" || $required < $earliest} {
      set earliest $required
    }
  }
  $pins finish
  if {$latest ne ""} {
    set downstream [expr {max($period - $earliest, 0.0)}]
    set point [expr {$latest + $downstream > 0 ? $latest * $period / ($latest + $downstream) : $period / 2.0}]
    set point [expr {min(max($point, $floor), $period - $floor)}]
  }
  if {$fixed ne ""} {
    set point [expr {$direction eq "input" || $latest eq "" ? $fixed : min($point, $fixed)}]
  } elseif {$latest eq ""} {
    set point [expr {$period / 2.0}]
  }
  return [list $point $driver [expr {$latest ne "" || $fixed ne ""}]]
}

# Worst timed bit of every port over the instances of a unit. An input takes
# the latest point and an output the earliest. A port with no timed bit gets
# half the cycle.
set hierarchy [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    dict set hierarchy [get_full_name $cell] $cell
  }
}
set points [dict create]
set untimed [dict create]
set boundaries [dict create]
foreach pair $::env(MLN_BUDGET_UNITS) {
  lassign [split $pair =] unit path
  if {![dict exists $hierarchy $path]} {
    error "no hierarchical instance $path of $unit in the netlist"
  }
  foreach pin [get_pins -of_objects [dict get $hierarchy $path]] {
    set port [regsub {\[[0-9]+\]$} [string range [get_full_name $pin] [string length "$path/"] end] {}]
    if {$port eq "clk_i"} {
      continue
    }
    set direction [get_property $pin direction]
    lassign [boundary $pin $path $direction] point driver timed
    set key [list $unit $port $direction]
    if {!$timed} {
      if {![dict exists $points $key]} {
        dict set untimed $key 1
      }
      continue
    }
    if {![dict exists $points $key]} {
      dict set points $key $point
    } elseif {$direction eq "input"} {
      dict set points $key [expr {max([dict get $points $key], $point)}]
    } else {
      dict set points $key [expr {min([dict get $points $key], $point)}]
    }
    if {$driver ne ""} {
      dict lappend boundaries $driver [list $unit $path $port $direction]
    }
  }
}

dict for {key -} $untimed {
  if {![dict exists $points $key]} {
    dict set points $key [expr {$period / 2.0}]
  }
}

# Input delay is the point and output delay the rest of the cycle, both
# rounded up, so the two shares of a boundary never exceed the period
proc delay {points unit port direction} {
  global period
  set point [dict get $points [list $unit $port $direction]]
  return [expr {int(ceil($direction eq "input" ? $point : $period - $point))}]
}

# Every timed boundary between two units that do not contain each other must
# leave the receiver an input delay of at least the period minus the driver's
# share
set checked 0
dict for {driver ends} $boundaries {
  foreach from $ends {
    lassign $from from_unit from_path from_port from_direction
    if {$from_direction ne "output"} {
      continue
    }
    foreach to $ends {
      lassign $to to_unit to_path to_port to_direction
      if {$to_direction ne "input" || [string first "$from_path/" "$to_path/"] == 0
          || [string first "$to_path/" "$from_path/"] == 0} {
        continue
      }
      set sum [expr {[delay $points $from_unit $from_port output] + [delay $points $to_unit $to_port input]}]
      if {$sum < $period} {
        error "$from_unit $from_port and $to_unit $to_port share more than the period ($sum ps of delays)"
      }
      incr checked
    }
  }
}
puts "boundaries checked: $checked"

# One line per port, in the order of the units given
set output [open $::env(MLN_BUDGETS) w]
puts $output "# Port budgets of the layout units in ps, written by make budgets"
puts $output "# (syn/budgets.tcl) from the whole-core netlist of revision $::env(MLN_REVISION)."
puts $output "# Generated: do not edit. Inputs get the input delay, outputs the output delay."
puts $output ""
puts $output "set mln_budget_revision $::env(MLN_REVISION)"
puts $output "set mln_port_budgets \{"
set units {}
foreach pair $::env(MLN_BUDGET_UNITS) {
  set unit [lindex [split $pair =] 0]
  if {$unit in $units} {
    continue
  }
  lappend units $unit
  puts $output "  $unit \{"
  foreach key [lsort -index 1 [dict keys $points [list $unit *]]] {
    lassign $key - port direction
    puts $output [format "    %-32s %5d" $port [delay $points $unit $port $direction]]
  }
  puts $output "  \}"
}
puts $output "\}"
close $output
