`verilator_config

// The harnesses size their reference counters apart from the RTL's pointers
lint_off -rule WIDTHEXPAND -file "*dv/formal/*"
lint_off -rule WIDTHTRUNC -file "*dv/formal/*"
