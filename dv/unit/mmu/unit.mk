# MMU and PMP unit tests, run from the repository root

MMU_BUILD := build/mmu
MMU_VERILATOR := verilator --binary --assert --timing -j 2 $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt $(COV_FLAGS)
MMU_SEED ?= 1

MMU_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/common/mln_ram_1p.sv \
  rtl/mmu/mln_mmu_pkg.sv \
  rtl/mmu/mln_pmp.sv \
  rtl/mmu/mln_mmu_dtlb.sv \
  rtl/mmu/mln_mmu_l2tlb.sv \
  rtl/mmu/mln_mmu_walk_cache.sv \
  rtl/mmu/mln_mmu_walker.sv \
  rtl/mmu/mln_mmu.sv

MMU_TB_PKG := dv/unit/mmu/mln_mmu_tb_pkg.sv

.PHONY: unit-mmu unit-mmu-pmp unit-mmu-mmu

UNIT_TESTS += unit-mmu

unit-mmu: unit-mmu-pmp unit-mmu-mmu

unit-mmu-pmp: $(MMU_BUILD)/pmp/mln_pmp_tb
	$(MMU_BUILD)/pmp/mln_pmp_tb +verilator+seed+$(MMU_SEED) $(call cov_unit,mmu_pmp)

unit-mmu-mmu: $(MMU_BUILD)/mmu/mln_mmu_tb
	$(MMU_BUILD)/mmu/mln_mmu_tb +verilator+seed+$(MMU_SEED) $(call cov_unit,mmu_mmu)

$(MMU_BUILD)/pmp/mln_pmp_tb: $(MMU_RTL) $(MMU_TB_PKG) dv/unit/mmu/mln_pmp_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(MMU_VERILATOR) $(MMU_RTL) $(MMU_TB_PKG) dv/unit/mmu/mln_pmp_tb.sv --top-module mln_pmp_tb \
	  -Mdir $(MMU_BUILD)/pmp -o mln_pmp_tb

$(MMU_BUILD)/mmu/mln_mmu_tb: $(MMU_RTL) $(MMU_TB_PKG) dv/unit/mmu/mln_mmu_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(MMU_VERILATOR) $(MMU_RTL) $(MMU_TB_PKG) dv/unit/mmu/mln_mmu_tb.sv --top-module mln_mmu_tb \
	  -Mdir $(MMU_BUILD)/mmu -o mln_mmu_tb
