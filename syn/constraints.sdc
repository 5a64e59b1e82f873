# Timing constraints of mln_core (ASAP7 Liberty units: ps, fF)

# Clock, 400 MHz for core and bus
create_clock -name clk_i -period 2500 [get_ports clk_i]

# Port budgets
# The AXI slave, the L2 snoop source and the interrupt sources are registered
# on clk_i outside the core, so each side of a port gets 1000 ps of the cycle.
# The minimum values are the outside flop's clock-to-output delay on inputs
# and a 50 ps hold requirement on outputs.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_i -max 1000 $data_inputs
set_input_delay -clock clk_i -min 100 $data_inputs
set_output_delay -clock clk_i -max 1000 [all_outputs]
set_output_delay -clock clk_i -min -50 [all_outputs]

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
