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
read_slang -DFORMAL -DSYNTHESIS -I . mln_pkg.sv mln_lsu_pkg.sv mln_lsu_sq.sv mln_lsu_sq_data.sv mln_formal_sq.sv --top mln_formal_sq
prep -top mln_formal_sq
async2sync

[files]
rtl/common/mln_assert.svh
rtl/pkg/mln_pkg.sv
rtl/lsu/mln_lsu_pkg.sv
rtl/lsu/mln_lsu_sq.sv
rtl/lsu/mln_lsu_sq_data.sv
dv/formal/mln_formal_sq.sv
