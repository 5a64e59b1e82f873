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
