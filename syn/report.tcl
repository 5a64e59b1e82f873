# Per-unit cells, macros and setup paths of the synthesized netlist

set units {u_fetch u_icache u_decode u_issue u_exu u_regstate_int u_regstate_fp u_fpu u_spec u_lsu u_mmu u_priv u_biu}
set subunits {u_mmu/u_dtlb u_mmu/u_l2tlb u_mmu/u_walker u_mmu/u_walk_cache
  u_lsu/u_pipe u_lsu/u_pmp u_lsu/u_sq_data u_lsu/u_sq u_lsu/u_mshr u_lsu/u_dcache u_lsu/u_marks
  u_lsu/u_seq
  u_icache/u_pmp
  u_fpu/u_fma_front u_fpu/u_fma_back u_fpu/u_divsqrt u_fpu/u_to_int
  u_issue/u_fp u_issue/u_retire u_issue/u_operands
  u_exu/u_multiplier u_exu/u_divider}
foreach unit {u_regstate_int u_regstate_fp} {
  lappend subunits $unit/u_regstate.u_control
  foreach slice {0 1 2 3} {
    lappend subunits "$unit/u_regstate.gen_slice\[$slice\].u_slice"
  }
}
set top_bucket mln_core
set paths_per_unit 10

foreach lib $::env(MLN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MLN_NETLIST)
link_design mln_core
read_sdc $::env(MLN_SDC)

set report [open $::env(MLN_REPORT) w]

proc unit_of {name} {
  global units top_bucket
  set first [lindex [split $name /] 0]
  if {[lsearch -exact $units $first] >= 0} {
    return $first
  }
  return $top_bucket
}

# Register and macro names from Yosys, without escapes and cell suffixes
proc clean_name {name} {
  regsub -all {\\} $name {} name
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  return $name
}

proc section {title} {
  global report
  puts $report ""
  puts $report "== $title"
}

# Cells and area
foreach unit [concat $units $top_bucket] {
  set cells($unit) 0
  set flops($unit) 0
  set macros($unit) 0
  set cell_area($unit) 0.0
  set macro_area($unit) 0.0
}

set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}

set macro_rows {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set unit [unit_of $name]
  set area [get_property [get_property $cell liberty_cell] area]
  if {[get_property $cell is_memory]} {
    incr macros($unit)
    set macro_area($unit) [expr {$macro_area($unit) + $area}]
    lappend macro_rows [list $unit [get_property $cell ref_name] [clean_name $name]]
    continue
  }
  incr cells($unit)
  set cell_area($unit) [expr {$cell_area($unit) + $area}]
  if {[dict exists $registers $name]} {
    incr flops($unit)
  }
}

puts $report "Netlist: $::env(MLN_NETLIST)"
puts $report "Corner: slow (WC) Liberty, synthesized netlist before placement, no wire load"

section "Cells and area per unit"
puts $report [format "%-16s %9s %8s %7s %14s %14s" unit cells flops macros cell_um2 macro_um2]
set total_cells 0
set total_flops 0
set total_macros 0
set total_cell_area 0.0
set total_macro_area 0.0
foreach unit [concat $units $top_bucket] {
  if {$unit ne $top_bucket && $cells($unit) == 0} {
    error "unit $unit has no cells in the netlist"
  }
  puts $report [format "%-16s %9d %8d %7d %14.1f %14.1f" $unit $cells($unit) $flops($unit) \
    $macros($unit) $cell_area($unit) $macro_area($unit)]
  incr total_cells $cells($unit)
  incr total_flops $flops($unit)
  incr total_macros $macros($unit)
  set total_cell_area [expr {$total_cell_area + $cell_area($unit)}]
  set total_macro_area [expr {$total_macro_area + $macro_area($unit)}]
}
puts $report [format "%-16s %9d %8d %7d %14.1f %14.1f" total $total_cells $total_flops \
  $total_macros $total_cell_area $total_macro_area]

# Sub-units are laid out alone, so they get their own count
proc subunit_of {name} {
  global subunits
  set name [clean_name $name]
  foreach subunit $subunits {
    if {[string first "$subunit/" $name] == 0} {
      return $subunit
    }
  }
  return ""
}

foreach subunit $subunits {
  set sub_cells($subunit) 0
  set sub_flops($subunit) 0
  set sub_macros($subunit) 0
}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set subunit [subunit_of $name]
  if {$subunit eq ""} {
    continue
  }
  if {[get_property $cell is_memory]} {
    incr sub_macros($subunit)
  } else {
    incr sub_cells($subunit)
    if {[dict exists $registers $name]} {
      incr sub_flops($subunit)
    }
  }
}

section "Cells per sub-unit"
puts $report [format "%-44s %9s %8s %7s" subunit cells flops macros]
foreach subunit $subunits {
  if {$sub_cells($subunit) == 0} {
    error "sub-unit $subunit has no cells in the netlist"
  }
  puts $report [format "%-44s %9d %8d %7d" $subunit $sub_cells($subunit) $sub_flops($subunit) \
    $sub_macros($subunit)]
}

# What a split unit keeps outside its sub-units is laid out as <unit>_top
foreach unit $units {
  set split 0
  set rest_cells $cells($unit)
  set rest_flops $flops($unit)
  set rest_macros $macros($unit)
  foreach subunit $subunits {
    if {[string first "$unit/" $subunit] == 0} {
      set split 1
      incr rest_cells -$sub_cells($subunit)
      incr rest_flops -$sub_flops($subunit)
      incr rest_macros -$sub_macros($subunit)
    }
  }
  if {$split} {
    puts $report [format "%-44s %9d %8d %7d" "$unit (top level)" $rest_cells $rest_flops $rest_macros]
  }
}

section "Macros"
puts $report "count $total_macros"
foreach row [lsort -index 2 $macro_rows] {
  puts $report [format "%-16s %-20s %s" {*}$row]
}

# Setup endpoints per unit: register and macro data pins, and the outputs
foreach unit [concat $units $top_bucket] {
  set endpoints($unit) {}
}
foreach pin [all_registers -data_pins] {
  lappend endpoints([unit_of [get_full_name $pin]]) $pin
}
foreach port [all_outputs] {
  lappend endpoints($top_bucket) $port
}

section "Setup summary per unit"
puts $report [format "%-16s %9s %9s %11s %13s" unit endpoints failing wns_ps tns_ps]
foreach unit [concat $units $top_bucket] {
  set failing 0
  set wns 0.0
  set tns 0.0
  foreach endpoint $endpoints($unit) {
    set slack [get_property $endpoint slack_max]
    if {$slack eq "INF" || $slack >= 0} {
      continue
    }
    incr failing
    set tns [expr {$tns + $slack}]
    if {$slack < $wns} {
      set wns $slack
    }
  }
  puts $report [format "%-16s %9d %9d %11.1f %13.1f" $unit [llength $endpoints($unit)] \
    $failing $wns $tns]
}

# Paths through the bits of one bus are listed once, with their worst slack
proc bus_key {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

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

# Paths that start at a register or macro, by the unit of their endpoint
set register_starts [all_registers -clock_pins]
foreach unit [concat $units $top_bucket] {
  section "Worst setup paths: $unit"
  puts $report [format "%9s %s" slack_ps "startpoint -> endpoint"]
  set path_ends [find_timing_paths -path_delay max -from $register_starts \
    -to $endpoints($unit) -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    error "no constrained path ends in $unit"
  }
  list_paths $path_ends $paths_per_unit
}

# Paths from the input ports, listed once per input bus and endpoint bus
section "Worst setup paths from inputs"
puts $report [format "%9s %s" slack_ps "startpoint -> endpoint"]
list_paths [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
  -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack] 20

close $report

# Full detail of the worst path of every unit and of the worst input path
set detail [open $::env(MLN_DETAIL) w]
close $detail
foreach unit [concat $units $top_bucket] {
  report_checks -path_delay max -from $register_starts -to $endpoints($unit) \
    -group_path_count 1 -fields {fanout cap slew} -digits 1 >> $::env(MLN_DETAIL)
}
report_checks -path_delay max -from [all_inputs -no_clocks] -group_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $::env(MLN_DETAIL)
