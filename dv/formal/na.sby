[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I . mln_pkg.sv mln_ram_1r1w.sv mln_spec_dq.sv mln_regstate_control.sv mln_regstate_slice.sv mln_regstate.sv mln_formal_na.sv --top mln_formal_na
prep -top mln_formal_na
async2sync
# Bit-level flops, so that the unused fields of the DQ entries drop out
flatten
memory_map
opt -full
# The start flag stays a word-level flop, because yosys-smtbmc declares an
# initialized bit-level flop as a Boolean and then fails writing its witness
techmap * w:started_q %ci1:+[Q] %d
opt -fast

[files]
rtl/common/mln_assert.svh
rtl/pkg/mln_pkg.sv
rtl/common/mln_ram_1r1w.sv
rtl/spec/mln_spec_dq.sv
rtl/regstate/mln_regstate_control.sv
rtl/regstate/mln_regstate_slice.sv
rtl/regstate/mln_regstate.sv
dv/formal/mln_formal_na.sv
