`verilator_config

// The testbench models mix 32-bit loop counters, enum constants and 64-bit
// addresses in plain integer arithmetic; the RTL is linted with -Wall apart.
lint_off -rule WIDTHEXPAND -file "*dv/unit/lsu/mln_lsu_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/lsu/mln_lsu_tb.sv"
