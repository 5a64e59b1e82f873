# Timing constraints of mln_core (ASAP7 Liberty units: ps, fF)

# Clock and port budgets
# The flow reads the period from the line that sets clk_period. The core's
# ports get 1000 ps on each side from the AXI slave, the L2 snoop source and
# the interrupt sources, which register them on clk_i.
#
# A layout unit takes a boundary point b per port bit from unit_budgets.tcl
# (make budgets), with an input delay of b and an output delay of the rest of
# the period. Both count from the clock at one of the unit's flops, so after
# clock-tree synthesis they move with the unit's own insertion delay at each
# corner. One hold margin serves both sides of every boundary.
set clk_period 2500
set hold_margin 20
create_clock -name clk_i -period $clk_period [get_ports clk_i]
set data_inputs [all_inputs -no_clocks]
set unit [expr {[info exists ::env(MLN_UNIT)] ? $::env(MLN_UNIT) : ""}]

if {$unit eq ""} {
  if {[current_design] ne "mln_core"} {
    error "[current_design] is not the core: set MLN_UNIT to pick its port budgets"
  }
  set_input_delay -clock clk_i -max 1000 $data_inputs
  set_output_delay -clock clk_i -max 1000 [all_outputs]
  set_input_delay -clock clk_i -min $hold_margin $data_inputs
  set_output_delay -clock clk_i -min [expr {-$hold_margin}] [all_outputs]
} else {
  # The flow reads a copy of this file in its results folder, so it names the
  # budget file in MLN_BUDGETS
  if {[info exists ::env(MLN_BUDGETS)]} {
    source $::env(MLN_BUDGETS)
  } else {
    source [file join [file dirname [info script]] unit_budgets.tcl]
  }
  set budget_unit [regsub {_top$} $unit {}]
  if {![dict exists $mln_port_points $budget_unit]} {
    error "no port budgets for $budget_unit in unit_budgets.tcl: run make budgets"
  }
  # Reference pin, the clock pin of the first flop by name
  set flop_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend flop_clocks [get_full_name $pin]
    }
  }
  set reference {}
  if {[llength $flop_clocks] > 0} {
    set reference [list -reference_pin [get_pins [lindex [lsort $flop_clocks] 0]]]
  }
  # A scalar port has one point, a bus port runs of bits as msb:lsb point
  set budgeted [dict create]
  dict for {name runs} [dict get $mln_port_points $budget_unit] {
    if {[llength $runs] == 1} {
      set bits [list [list $name $runs]]
    } else {
      set bits {}
      foreach {range point} $runs {
        lassign [split $range :] msb lsb
        for {set bit $lsb} {$bit <= $msb} {incr bit} {
          lappend bits [list "$name\[$bit\]" $point]
        }
      }
    }
    foreach pair $bits {
      lassign $pair bit_name point
      set port [get_ports -quiet $bit_name]
      if {[llength $port] != 1} {
        error "unit_budgets.tcl names port bit $bit_name, which $budget_unit does not have: run make budgets"
      }
      dict set budgeted [get_full_name $port] 1
      if {[get_property $port direction] eq "input"} {
        set_input_delay -clock clk_i {*}$reference -max $point $port
        set_input_delay -clock clk_i {*}$reference -min $hold_margin $port
      } else {
        set_output_delay -clock clk_i {*}$reference -max [expr {$clk_period - $point}] $port
        set_output_delay -clock clk_i {*}$reference -min [expr {-$hold_margin}] $port
      }
    }
  }
  foreach port [concat $data_inputs [all_outputs]] {
    if {![dict exists $budgeted [get_full_name $port]]} {
      error "no port budget for $budget_unit [get_full_name $port] in unit_budgets.tcl: run make budgets"
    }
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Static inputs
# The boot address, the two debug module addresses and the hart number are
# tied off by the integrator and must be stable while the core is out of
# reset (interface document, "Ports"), so no path from them is ever exercised
# in a cycle. Fetch and the issue stage see the boot address as boot_pc_i
# when they are laid out alone.
set static_inputs [get_ports -quiet {boot_addr_i* boot_pc_i* dm_halt_addr_i* dm_exception_addr_i* hart_id_i*}]
if {[llength $static_inputs] > 0} {
  set_false_path -from $static_inputs
}

# Reset
# At the core, rst_ni is asserted asynchronously and released through the
# two-flop synchronizer, so the port itself is not timed. A unit laid out alone
# gets the synchronizer's output on rst_ni, so there it keeps the port budget.
if {[current_design] eq "mln_core"} {
  set_false_path -from [get_ports rst_ni]
}

# Before placement the synchronized reset is a single unbuffered net to every
# flop, so its recovery and removal checks would only report that net's slew.
# We time data pins only until the reset tree is built. Set MLN_TIME_RESET to
# time the reset pins.
if {![info exists ::env(MLN_TIME_RESET)]} {
  set_false_path -to [all_registers -async_pins]
}
