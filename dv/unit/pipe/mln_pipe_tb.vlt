`verilator_config

// The testbench mixes int, longint and field widths in its reference model
lint_off -rule WIDTH -file "*dv/unit/pipe/mln_pipe_tb.sv"
