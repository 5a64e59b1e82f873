[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I . mln_pkg.sv mln_ram_1r1w.sv mln_spec_dq.sv mln_regstate_control.sv mln_regstate_slice.sv mln_regstate.sv mln_formal_na.sv --top mln_formal_na
prep -top mln_formal_na
async2sync

[files]
rtl/common/mln_assert.svh
rtl/pkg/mln_pkg.sv
rtl/common/mln_ram_1r1w.sv
rtl/spec/mln_spec_dq.sv
rtl/regstate/mln_regstate_control.sv
rtl/regstate/mln_regstate_slice.sv
rtl/regstate/mln_regstate.sv
dv/formal/mln_formal_na.sv
