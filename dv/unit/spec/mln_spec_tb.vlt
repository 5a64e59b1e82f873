`verilator_config

// The reference model counts in plain integers next to narrow port fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/spec/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/spec/*"
