# Timing constraints of mln_core (ASAP7 Liberty units: ps, fF)

# Clock, 400 MHz for core and bus
create_clock -name clk_i -period 2500 [get_ports clk_i]

# Port budgets
# The core's ports get 1000 ps on each side from the AXI slave, the L2 snoop
# source and the interrupt sources, which are registered on clk_i. A layout
# unit gets the budgets that make budgets wrote into unit_budgets.tcl from the
# whole-core netlist. There a boundary between two units is placed along the
# path through it in proportion to the delay on each side, so the driver's
# output delay and the receiver's input delay add up to at least the period.
# Every port of either gets one hold budget, so a boundary meets hold when
# the units on both sides meet theirs.
set hold_budget 50
set data_inputs [all_inputs -no_clocks]
set unit [expr {[info exists ::env(MLN_UNIT)] ? $::env(MLN_UNIT) : ""}]

if {$unit eq ""} {
  if {[current_design] ne "mln_core"} {
    error "[current_design] is not the core: set MLN_UNIT to pick its port budgets"
  }
  set_input_delay -clock clk_i -max 1000 $data_inputs
  set_output_delay -clock clk_i -max 1000 [all_outputs]
} else {
  # The flow reads a copy of this file in its results folder, so it names the
  # budget file in MLN_BUDGETS
  if {[info exists ::env(MLN_BUDGETS)]} {
    source $::env(MLN_BUDGETS)
  } else {
    source [file join [file dirname [info script]] unit_budgets.tcl]
  }
  set budget_unit [regsub {_top$} $unit {}]
  if {![dict exists $mln_port_budgets $budget_unit]} {
    error "no port budgets for $budget_unit in unit_budgets.tcl: run make budgets"
  }
  set budgets [dict get $mln_port_budgets $budget_unit]
  foreach port [concat $data_inputs [all_outputs]] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {![dict exists $budgets $name]} {
      error "no port budget for $budget_unit $name in unit_budgets.tcl: run make budgets"
    }
  }
  dict for {name delay} $budgets {
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      set ports [get_ports -quiet "$name\[*\]"]
    }
    if {[llength $ports] == 0} {
      error "unit_budgets.tcl names port $name, which $budget_unit does not have"
    }
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set_input_delay -clock clk_i -max $delay $ports
    } else {
      set_output_delay -clock clk_i -max $delay $ports
    }
  }
}
set_input_delay -clock clk_i -min $hold_budget $data_inputs
set_output_delay -clock clk_i -min [expr {-$hold_budget}] [all_outputs]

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
