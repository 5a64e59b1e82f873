# Integer functional unit tests, run from the repository root

FU_BUILD := build/decode/fu
FU_VERILATOR := verilator --binary --assert --timing -j 4 $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt $(COV_FLAGS)
FU_SEED ?= 1

FU_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/exu/mln_alu.sv \
  rtl/exu/mln_branch_unit.sv \
  rtl/exu/mln_multiplier.sv \
  rtl/exu/mln_divider.sv

.PHONY: unit-fu

UNIT_TESTS += unit-fu

unit-fu: $(FU_BUILD)/mln_fu_tb
	$(FU_BUILD)/mln_fu_tb +verilator+seed+$(FU_SEED) $(call cov_unit,fu)

$(FU_BUILD)/mln_fu_tb: $(FU_RTL) dv/unit/fu/mln_fu_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(FU_VERILATOR) $(FU_RTL) dv/unit/fu/mln_fu_tb.sv --top-module mln_fu_tb \
	  -Mdir $(FU_BUILD) -o mln_fu_tb
