# Elaboration check of the whole core for one build

yosys read_slang -D SYNTHESIS --top mln_core -G "Build=$::env(MLN_BUILD)" -f $::env(MLN_FILELIST)
yosys hierarchy -check -top mln_core
yosys proc
yosys opt_clean

# No latch anywhere: the core uses no clock gate yet
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven and multiply driven nets, combinational loops
yosys check -assert
yosys flatten
yosys check -assert
yosys stat
