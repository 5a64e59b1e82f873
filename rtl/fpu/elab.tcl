# Elaboration check of the FPU alone

yosys read_slang -D SYNTHESIS --top mln_fpu -f $::env(MLN_FILELIST)
yosys hierarchy -check -top mln_fpu
yosys proc
yosys opt_clean

# No latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven and multiply driven nets, combinational loops
yosys check -assert
yosys flatten
yosys check -assert
yosys stat
