# LSU smoke test, run from the repository root

LSU_BUILD ?= build/lsu
LSU_JOBS ?= 2
LSU_VERILATOR := verilator --binary --assert --timing -j $(LSU_JOBS) $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt \
  dv/unit/lsu/mln_lsu_tb.vlt $(COV_FLAGS)
LSU_SEED ?= 1

LSU_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/common/mln_ram_1p.sv \
  rtl/common/mln_ram_1r1w.sv \
  rtl/mmu/mln_pmp.sv \
  $(shell cat rtl/lsu/mln_lsu.f)

UNIT_TESTS += unit-lsu

.PHONY: unit-lsu unit-lsu-large unit-lsu-small unit-lsu-swap unit-lsu-late unit-lsu-fail unit-lsu-sq

unit-lsu: unit-lsu-large unit-lsu-small unit-lsu-swap unit-lsu-late unit-lsu-fail unit-lsu-sq

unit-lsu-large: $(LSU_BUILD)/large/mln_lsu_tb
	$< +verilator+seed+$(LSU_SEED) $(call cov_unit,lsu_large)

unit-lsu-small: $(LSU_BUILD)/small/mln_lsu_tb
	$< +verilator+seed+$(LSU_SEED) $(call cov_unit,lsu_small)

# A/D swaps that expect a stale PTE, in a run of their own
unit-lsu-swap: $(LSU_BUILD)/large/mln_lsu_tb
	$< +verilator+seed+$(LSU_SEED) +stale_swaps $(call cov_unit,lsu_swap)

$(LSU_BUILD)/large/mln_lsu_tb: $(LSU_RTL) rtl/lsu/mln_lsu.f dv/unit/lsu/mln_lsu_tb.sv dv/unit/lsu/mln_lsu_tb.vlt \
                               | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(LSU_VERILATOR) $(LSU_RTL) dv/unit/lsu/mln_lsu_tb.sv --top-module mln_lsu_tb \
	  -GSmall=0 -Mdir $(LSU_BUILD)/large -o mln_lsu_tb

$(LSU_BUILD)/small/mln_lsu_tb: $(LSU_RTL) rtl/lsu/mln_lsu.f dv/unit/lsu/mln_lsu_tb.sv dv/unit/lsu/mln_lsu_tb.vlt \
                               | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(LSU_VERILATOR) $(LSU_RTL) dv/unit/lsu/mln_lsu_tb.sv --top-module mln_lsu_tb \
	  -GSmall=1 -Mdir $(LSU_BUILD)/small -o mln_lsu_tb

# Directed cases of the late-mark queue alone
unit-lsu-late: $(LSU_BUILD)/late/mln_lsu_late_tb
	$< $(call cov_unit,lsu_late)

$(LSU_BUILD)/late/mln_lsu_late_tb: rtl/pkg/mln_pkg.sv rtl/lsu/mln_lsu_pkg.sv rtl/lsu/mln_lsu_late.sv \
                                   dv/unit/lsu/mln_lsu_late_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(LSU_VERILATOR) $^ --top-module mln_lsu_late_tb -Mdir $(LSU_BUILD)/late -o mln_lsu_late_tb

# Directed cases of the fail merge alone
unit-lsu-fail: $(LSU_BUILD)/fail/mln_lsu_fail_merge_tb
	$< $(call cov_unit,lsu_fail)

$(LSU_BUILD)/fail/mln_lsu_fail_merge_tb: rtl/pkg/mln_pkg.sv rtl/lsu/mln_lsu_fail_merge.sv \
                                         dv/unit/lsu/mln_lsu_fail_merge_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(LSU_VERILATOR) $^ --top-module mln_lsu_fail_merge_tb -Mdir $(LSU_BUILD)/fail -o mln_lsu_fail_merge_tb

# Directed search of a full store queue, both builds
unit-lsu-sq: $(LSU_BUILD)/sq/mln_lsu_sq_tb
	$< $(call cov_unit,lsu_sq)

$(LSU_BUILD)/sq/mln_lsu_sq_tb: rtl/pkg/mln_pkg.sv rtl/lsu/mln_lsu_pkg.sv rtl/lsu/mln_lsu_sq.sv dv/unit/lsu/mln_lsu_sq_tb.sv \
                               | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(LSU_VERILATOR) $^ --top-module mln_lsu_sq_tb -Mdir $(LSU_BUILD)/sq -o mln_lsu_sq_tb
