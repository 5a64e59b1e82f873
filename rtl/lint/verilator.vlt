`verilator_config

// Assertions use the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET

// The package holds constants for every unit and both builds; a unit that
// reads only some of them must not make the package fail lint.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mln_pkg.sv"

