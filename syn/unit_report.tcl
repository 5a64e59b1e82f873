# Cells and setup paths of one synthesized layout unit

foreach lib $::env(MLN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MLN_NETLIST)
link_design $::env(MLN_TOP)
read_sdc $::env(MLN_SDC)

set report [open $::env(MLN_REPORT) w]
set paths_per_section 10

proc clean_name {name} {
  regsub -all {\\} $name {} name
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  return $name
}

proc bus_key {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc section {title} {
  global report
  puts $report ""
  puts $report "== $title"
}

# Paths through the bits of one bus are listed once, with their worst slack
proc list_paths {path_ends count} {
  global report
  set listed [dict create]
  foreach path_end $path_ends {
    set start [clean_name [get_full_name [get_property $path_end startpoint]]]
    set end [clean_name [get_full_name [get_property $path_end endpoint]]]
    set key "[bus_key $start] [bus_key $end]"
    if {[dict exists $listed $key]} {
      continue
    }
    dict set listed $key 1
    puts $report [format "%9.1f %s -> %s" [get_property $path_end slack] $start $end]
    if {[dict size $listed] == $count} {
      break
    }
  }
}

# Cells
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set cells 0
set flops 0
set macros 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  if {[get_property $cell is_memory]} {
    incr macros
  } else {
    incr cells
    if {[dict exists $registers [get_full_name $cell]]} {
      incr flops
    }
  }
}

# Cells per kept sub-module, by the first level of the instance path. Cells
# flattened into the unit itself count under the unit's name.
set sub_cells [dict create]
set sub_flops [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical] || [get_property $cell is_memory]} {
    continue
  }
  set name [get_full_name $cell]
  set parts [split [clean_name $name] /]
  set owner [expr {[llength $parts] > 1 ? [lindex $parts 0] : $::env(MLN_TOP)}]
  dict incr sub_cells $owner
  dict incr sub_flops $owner 0
  if {[dict exists $registers $name]} {
    dict incr sub_flops $owner
  }
}

puts $report "Design: $::env(MLN_TOP)"
puts $report "Corner: slow (WC) Liberty, synthesized netlist before placement, no wire load"
section "Cells"
puts $report "cells $cells"
puts $report "flops $flops"
puts $report "macros $macros"
if {$cells == 0} {
  error "no cells in the netlist"
}

section "Cells per sub-unit"
puts $report [format "%-40s %9s %8s" sub-unit cells flops]
foreach owner [lsort [dict keys $sub_cells]] {
  puts $report [format "%-40s %9d %8d" $owner [dict get $sub_cells $owner] [dict get $sub_flops $owner]]
}

# Setup paths
set register_starts [all_registers -clock_pins]
set register_ends [all_registers -data_pins]

# Sub-units kept in synthesis, each laid out alone: cells and the worst
# setup slack of the paths that end in them. A cell counts towards the
# innermost sub-unit that holds it.
set subunits {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    lappend subunits [get_full_name $cell]
  }
}
set subunits [lsort $subunits]

proc subunit_of {name} {
  global part_cells
  set parts [lrange [split $name /] 0 end-1]
  for {set depth [llength $parts]} {$depth > 0} {incr depth -1} {
    set prefix [join [lrange $parts 0 [expr {$depth - 1}]] /]
    if {[info exists part_cells($prefix)]} {
      return $prefix
    }
  }
  return ""
}
if {[llength $subunits] > 0} {
  foreach subunit $subunits {
    set part_cells($subunit) 0
    set part_flops($subunit) 0
    set part_macros($subunit) 0
    set part_ends($subunit) {}
  }
  set rest_cells 0
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    set name [get_full_name $cell]
    set subunit [subunit_of $name]
    if {$subunit eq ""} {
      incr rest_cells
      continue
    }
    if {[get_property $cell is_memory]} {
      incr part_macros($subunit)
    } else {
      incr part_cells($subunit)
      if {[dict exists $registers $name]} {
        incr part_flops($subunit)
      }
    }
  }
  foreach pin $register_ends {
    set subunit [subunit_of [get_full_name $pin]]
    if {$subunit ne ""} {
      lappend part_ends($subunit) $pin
    }
  }
  section "Cells per sub-unit"
  puts $report [format "%-16s %9s %8s %7s %11s" subunit cells flops macros wns_ps]
  foreach subunit $subunits {
    set worst "-"
    if {[llength $part_ends($subunit)] > 0} {
      set path_ends [find_timing_paths -path_delay max -to $part_ends($subunit) \
        -group_path_count 1 -sort_by_slack]
      if {[llength $path_ends] > 0} {
        set worst [format "%.1f" [get_property [lindex $path_ends 0] slack]]
      }
    }
    puts $report [format "%-16s %9d %8d %7d %11s" $subunit $part_cells($subunit) \
      $part_flops($subunit) $part_macros($subunit) $worst]
  }
  puts $report [format "%-16s %9d" "(top level)" $rest_cells]
}

section "Worst setup paths from a flop or macro to a flop or macro"
set path_ends [find_timing_paths -path_delay max -from $register_starts -to $register_ends \
  -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
if {[llength $path_ends] == 0} {
  error "no constrained path between registers"
}
list_paths $path_ends $paths_per_section

section "Worst setup paths from the inputs"
list_paths [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
  -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack] $paths_per_section

section "Worst setup paths to the outputs"
list_paths [find_timing_paths -path_delay max -to [all_outputs] \
  -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack] $paths_per_section

close $report
