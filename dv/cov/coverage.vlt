`verilator_config

// Line coverage of the shipped RTL only
coverage_off -file "dv/*"

// A line-coverage counter inside an always_comb block keeps Verilator from
// splitting the block, so blocks that feed each other are reported as loops.
// The plain build has no such warning, and the block still settles.
lint_off -rule UNOPTFLAT -file "rtl/*"
