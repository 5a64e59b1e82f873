+incdir+rtl/common
rtl/pkg/mln_pkg.sv
rtl/decode/mln_isa_pkg.sv
rtl/fetch/mln_fetch_pkg.sv
rtl/issue/mln_pipe_pkg.sv
rtl/spec/mln_spec_pkg.sv
rtl/lsu/mln_lsu_pkg.sv
rtl/mmu/mln_mmu_pkg.sv
rtl/priv/mln_priv_pkg.sv
rtl/fpu/mln_fpu_pkg.sv
rtl/common/mln_clock_gate.sv
rtl/common/mln_ram_1p.sv
rtl/common/mln_ram_1r1w.sv
rtl/common/mln_reset_sync.sv
rtl/common/mln_trigger_match.sv
rtl/priv/mln_priv_status.sv
rtl/priv/mln_priv_irq.sv
rtl/priv/mln_priv_control.sv
rtl/priv/mln_priv_counters.sv
rtl/priv/mln_priv_pmp.sv
rtl/priv/mln_priv_fp.sv
rtl/priv/mln_priv_debug.sv
rtl/priv/mln_priv_trigger.sv
rtl/priv/mln_priv.sv
rtl/decode/mln_rvc_expander.sv
rtl/decode/mln_insn_decoder.sv
rtl/decode/mln_decode.sv
rtl/fetch/mln_btb.sv
rtl/fetch/mln_bimode.sv
rtl/fetch/mln_branch_predictor.sv
rtl/fetch/mln_ras.sv
rtl/fetch/mln_fetch_queue.sv
rtl/fetch/mln_fetch.sv
rtl/icache/mln_itlb.sv
rtl/icache/mln_icache_mshr.sv
rtl/icache/mln_icache_snoop.sv
rtl/icache/mln_icache_lookup.sv
rtl/icache/mln_icache.sv
rtl/exu/mln_alu.sv
rtl/exu/mln_branch_unit.sv
rtl/exu/mln_divider.sv
rtl/exu/mln_exu.sv
rtl/exu/mln_multiplier.sv
rtl/issue/mln_issue_fp.sv
rtl/issue/mln_issue.sv
rtl/issue/mln_issue_bypass.sv
rtl/issue/mln_issue_operands.sv
rtl/issue/mln_issue_pairing.sv
rtl/issue/mln_issue_retire.sv
rtl/issue/mln_issue_restart.sv
rtl/issue/mln_issue_stages.sv
rtl/issue/mln_issue_flush.sv
rtl/issue/mln_issue_entry.sv
rtl/issue/mln_issue_writeback.sv
rtl/issue/mln_issue_select.sv
rtl/issue/mln_issue_scoreboard.sv
rtl/issue/mln_issue_trace.sv
rtl/regstate/mln_regstate_control.sv
rtl/regstate/mln_regstate_slice.sv
rtl/regstate/mln_regstate.sv
rtl/regstate/mln_regstate_int.sv
rtl/regstate/mln_regstate_fp.sv
rtl/spec/mln_spec_dq.sv
rtl/spec/mln_spec.sv
rtl/lsu/mln_lsu.sv
rtl/lsu/mln_lsu_dcache.sv
rtl/lsu/mln_lsu_marks.sv
rtl/lsu/mln_lsu_late.sv
rtl/lsu/mln_lsu_drain.sv
rtl/lsu/mln_lsu_e3_queue.sv
rtl/lsu/mln_lsu_e3_route.sv
rtl/lsu/mln_lsu_e3_control.sv
rtl/lsu/mln_lsu_fail_merge.sv
rtl/lsu/mln_lsu_front.sv
rtl/lsu/mln_lsu_mshr.sv
rtl/lsu/mln_lsu_pipe.sv
rtl/lsu/mln_lsu_park.sv
rtl/lsu/mln_lsu_ptw.sv
rtl/lsu/mln_lsu_reservation.sv
rtl/lsu/mln_lsu_seq.sv
rtl/lsu/mln_lsu_sq.sv
rtl/lsu/mln_lsu_sq_data.sv
rtl/lsu/mln_lsu_uncached.sv
rtl/fpu/mln_fpu_lzc_tree.sv
rtl/fpu/mln_fpu_lzc.sv
rtl/fpu/mln_fpu_round.sv
rtl/fpu/mln_fpu_misc.sv
rtl/fpu/mln_fpu_fma_front.sv
rtl/fpu/mln_fpu_fma_back.sv
rtl/fpu/mln_fpu_to_int.sv
rtl/fpu/mln_fpu_divsqrt.sv
rtl/fpu/mln_fpu.sv
rtl/biu/mln_biu_fill_buffer.sv
rtl/biu/mln_biu.sv
rtl/biu/mln_biu_read.sv
rtl/biu/mln_biu_snoop.sv
rtl/biu/mln_biu_write.sv
rtl/mmu/mln_mmu.sv
rtl/mmu/mln_mmu_dtlb.sv
rtl/mmu/mln_mmu_l2tlb.sv
rtl/mmu/mln_mmu_walk_cache.sv
rtl/mmu/mln_mmu_walker.sv
rtl/mmu/mln_pmp.sv
rtl/mln_core.sv
