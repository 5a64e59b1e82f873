# Boundary points of the layout units' port bits from the timing of the
# whole-core netlist. constraints.sdc turns a point into the port budgets.

foreach lib $::env(MLN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MLN_NETLIST)
link_design mln_core
read_sdc $::env(MLN_SDC)

set period [get_property [get_clocks clk_i] period]
set floor [expr {$period / 10.0}]
# Grid of the points
set grid 25

# Tcl reads the INF of OpenSTA as a number
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e9}]
}

# Latest arrival and earliest required time at a leaf pin or core port, over
# rise and fall. Either is empty where no timed path reaches or leaves the pin.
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
    if {![finite $edge_arrival]} {
      continue
    }
    if {$arrival eq "" || $edge_arrival > $arrival} {
      set arrival $edge_arrival
    }
    set edge_slack [get_property $pin slack_max_$edge]
    if {![finite $edge_slack]} {
      continue
    }
    set edge_required [expr {$edge_arrival + $edge_slack}]
    if {$required eq "" || $edge_required < $required} {
      set required $edge_required
    }
  }
  set timing_cache($name) [list $arrival $required]
  return $timing_cache($name)
}

# Boundary point of one pin bit and the net's driver. The cycle is split in
# proportion to the delay on each side of the pin. A side with no timed path
# in the core gets what the other side leaves, because the unit alone may
# still have a path there.
proc boundary {pin path direction} {
  global period floor
  set arrival ""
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
      set arrival [lindex [pin_timing $other] 0]
      if {$is_port && $direction eq "input" && $arrival ne ""} {
        set fixed $arrival
      }
      continue
    }
    set inside [expr {[string first "$path/" $name] == 0}]
    if {!($is_port || [$other is_load]) || $inside != ($direction eq "input")} {
      continue
    }
    set required [lindex [pin_timing $other] 1]
    if {$required eq ""} {
      continue
    }
    if {$is_port} {
      set fixed $required
      continue
    }
    if {$earliest eq "" || $required < $earliest} {
      set earliest $required
    }
  }
  $pins finish
  set timed [expr {$arrival ne "" || $earliest ne ""}]
  if {$arrival ne "" && $earliest ne ""} {
    set upstream [expr {max($arrival, 0.0)}]
    set downstream [expr {max($period - $earliest, 0.0)}]
    set point [expr {$upstream + $downstream > 0 ? $upstream * $period / ($upstream + $downstream) : $period / 2.0}]
  } elseif {$arrival ne ""} {
    set point [expr {$direction eq "output" ? $period : $arrival}]
  } elseif {$timed} {
    set point [expr {min($earliest, $period / 2.0)}]
  }
  if {$timed} {
    set point [expr {min(max($point, $floor), $period - $floor)}]
  }
  if {$fixed ne ""} {
    set point [expr {$direction eq "input" || !$timed ? $fixed : min($point, $fixed)}]
  } elseif {!$timed} {
    set point [expr {$period / 2.0}]
  }
  set loose [expr {$direction eq "input" && $fixed eq "" && $earliest eq ""}]
  return [list $point $driver [expr {$timed || $fixed ne ""}] $loose]
}

# Inputs round up and outputs down
proc on_grid {point direction} {
  global grid
  set steps [expr {$point / $grid}]
  return [expr {$grid * int($direction eq "input" ? ceil($steps) : floor($steps))}]
}

# Points per unit and bit (a scalar port is bit -1). Over several instances
# an input takes the latest point and an output the earliest.
set hierarchy [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    dict set hierarchy [get_full_name $cell] $cell
  }
}
set points [dict create]
set boundaries [dict create]
set loose [dict create]
foreach pair $::env(MLN_BUDGET_UNITS) {
  lassign [split $pair =] unit path
  if {![dict exists $hierarchy $path]} {
    error "no hierarchical instance $path of $unit in the netlist"
  }
  foreach pin [get_pins -of_objects [dict get $hierarchy $path]] {
    set name [string range [get_full_name $pin] [string length "$path/"] end]
    if {![regexp {^(.*)\[([0-9]+)\]$} $name - port bit]} {
      set port $name
      set bit -1
    }
    if {$port eq "clk_i"} {
      continue
    }
    set direction [get_property $pin direction]
    lassign [boundary $pin $path $direction] point driver timed is_loose
    set key [list $unit $port $direction $bit]
    if {$is_loose} {
      dict set loose $key 1
    }
    if {$driver ne ""} {
      dict lappend boundaries $driver [list $unit $path $port $direction $bit]
    }
    if {!$timed} {
      if {![dict exists $points $key]} {
        dict set points $key ""
      }
      continue
    }
    set point [on_grid $point $direction]
    if {![dict exists $points $key] || [dict get $points $key] eq ""} {
      dict set points $key $point
    } elseif {$direction eq "input"} {
      dict set points $key [expr {max([dict get $points $key], $point)}]
    } else {
      dict set points $key [expr {min([dict get $points $key], $point)}]
    }
  }
}
dict for {key point} $points {
  if {$point eq ""} {
    dict set points $key [on_grid [expr {$period / 2.0}] [lindex $key 2]]
  }
}

# An input bit whose loads have no timed path takes its driver's point
# where other loads of the net placed that later. No receiver may then have
# an earlier point than its driver across two units. A raise only moves a
# receiver later, so each pair is checked right after its own raise. A
# unit's output wired back to its own input is counted, not checked.
set checked 0
set looped 0
set raised 0
dict for {driver ends} $boundaries {
  foreach from $ends {
    lassign $from from_unit from_path from_port from_direction from_bit
    if {$from_direction ne "output"} {
      continue
    }
    set from_point [dict get $points [list $from_unit $from_port output $from_bit]]
    foreach to $ends {
      lassign $to to_unit to_path to_port to_direction to_bit
      if {$to_direction ne "input"} {
        continue
      }
      set to_key [list $to_unit $to_port input $to_bit]
      if {[dict exists $loose $to_key] && [dict get $points $to_key] < $from_point} {
        dict set points $to_key $from_point
        incr raised
      }
      if {$to_path eq $from_path} {
        incr looped
        continue
      }
      if {[string first "$from_path/" "$to_path/"] == 0 || [string first "$to_path/" "$from_path/"] == 0} {
        continue
      }
      set to_point [dict get $points $to_key]
      if {$to_point < $from_point} {
        error "$from_unit $from_port\[$from_bit\] at $from_point ps is later than $to_unit $to_port\[$to_bit\] at $to_point ps"
      }
      incr checked
    }
  }
}
puts "input bits raised to their driver's point: $raised"
puts "boundaries checked: $checked"
puts "outputs wired back to their own unit, not checked: $looped"

# One line per port, in the order of the units given: the point of a scalar,
# or runs of bits with one point as msb:lsb point, highest bits first
set output [open $::env(MLN_BUDGETS) w]
puts $output "# Boundary points of the layout units' port bits in ps, written by make"
puts $output "# budgets (syn/budgets.tcl) from the whole-core netlist of revision"
puts $output "# $::env(MLN_REVISION). Generated: do not edit. constraints.sdc turns a"
puts $output "# point into the port's input or output delay."
puts $output ""
puts $output "set mln_budget_revision $::env(MLN_REVISION)"
puts $output "set mln_port_points \{"
set units {}
set lines 0
foreach pair $::env(MLN_BUDGET_UNITS) {
  set unit [lindex [split $pair =] 0]
  if {$unit in $units} {
    continue
  }
  lappend units $unit
  set ports [dict create]
  dict for {key point} $points {
    lassign $key key_unit port - bit
    if {$key_unit eq $unit} {
      dict set ports $port $bit $point
    }
  }
  puts $output "  $unit \{"
  foreach port [lsort [dict keys $ports]] {
    set bits [dict get $ports $port]
    if {[dict exists $bits -1]} {
      set runs [dict get $bits -1]
    } else {
      set runs {}
      set msb ""
      foreach bit [lsort -integer -decreasing [dict keys $bits]] {
        set point [dict get $bits $bit]
        if {$msb ne "" && $point == $run_point && $bit == $lsb - 1} {
          set lsb $bit
          continue
        }
        if {$msb ne ""} {
          lappend runs "$msb:$lsb" $run_point
        }
        set msb $bit
        set lsb $bit
        set run_point $point
      }
      lappend runs "$msb:$lsb" $run_point
    }
    if {[llength $runs] <= 8} {
      puts $output [format "    %-32s \{%s\}" $port $runs]
    } else {
      puts $output "    $port \{"
      for {set index 0} {$index < [llength $runs]} {incr index 12} {
        puts $output "      [lrange $runs $index [expr {$index + 11}]]"
      }
      puts $output "    \}"
    }
    incr lines
  }
  puts $output "  \}"
}
puts $output "\}"
close $output
puts "ports written: $lines"
