rtl/lsu/mln_lsu_pkg.sv
rtl/lsu/mln_lsu_dcache.sv
rtl/lsu/mln_lsu_marks.sv
rtl/lsu/mln_lsu_late.sv
rtl/lsu/mln_lsu_sq_data.sv
rtl/lsu/mln_lsu_sq.sv
rtl/lsu/mln_lsu_mshr.sv
rtl/lsu/mln_lsu_seq.sv
rtl/lsu/mln_lsu_uncached.sv
rtl/common/mln_trigger_match.sv
rtl/lsu/mln_lsu_front.sv
rtl/lsu/mln_lsu_e3_queue.sv
rtl/lsu/mln_lsu_e3_route.sv
rtl/lsu/mln_lsu_e3_control.sv
rtl/lsu/mln_lsu_pipe.sv
rtl/lsu/mln_lsu_reservation.sv
rtl/lsu/mln_lsu_fail_merge.sv
rtl/lsu/mln_lsu_park.sv
rtl/lsu/mln_lsu_drain.sv
rtl/lsu/mln_lsu_ptw.sv
rtl/lsu/mln_lsu.sv
