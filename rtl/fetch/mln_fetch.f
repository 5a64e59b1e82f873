rtl/fetch/mln_fetch_pkg.sv
rtl/fetch/mln_btb.sv
rtl/fetch/mln_bimode.sv
rtl/fetch/mln_branch_predictor.sv
rtl/fetch/mln_ras.sv
rtl/fetch/mln_fetch_queue.sv
rtl/common/mln_trigger_match.sv
rtl/fetch/mln_fetch.sv
