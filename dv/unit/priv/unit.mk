# Privilege unit smoke test, run from the repository root

PRIV_BUILD := build/priv
PRIV_SEED ?= 1
PRIV_RTL := rtl/pkg/mln_pkg.sv $(shell cat rtl/priv/mln_priv.f)
# The testbench compares narrow fields through one 64-bit check task
PRIV_VERILATOR := verilator --binary --assert --timing -j 2 $(VERILATOR_CXX_UNOPTIMIZED) -Wno-WIDTHEXPAND -Irtl/common \
  rtl/lint/verilator.vlt $(COV_FLAGS)

.PHONY: unit-priv lint-priv

UNIT_TESTS += unit-priv

unit-priv: $(PRIV_BUILD)/tb/mln_priv_tb
	$(PRIV_BUILD)/tb/mln_priv_tb +verilator+seed+$(PRIV_SEED) $(call cov_unit,priv)

$(PRIV_BUILD)/tb/mln_priv_tb: $(PRIV_RTL) dv/unit/priv/mln_priv_tb.sv | $(VERILATED_LIBRARY)
	mkdir -p $(PRIV_BUILD)/tb
	$(PRIV_VERILATOR) $(PRIV_RTL) dv/unit/priv/mln_priv_tb.sv --top-module mln_priv_tb \
	  -Mdir $(PRIV_BUILD)/tb -o mln_priv_tb

lint-priv: $(PRIV_RTL)
	verilator --lint-only -Wall --assert -Irtl/common rtl/lint/verilator.vlt $(PRIV_RTL) \
	  --top-module mln_priv
	slang --top mln_priv -Irtl/common $(PRIV_RTL) --error-limit=0 -Werror
	slang --top mln_priv -G "Cfg=mln_pkg::CfgSmall" -Irtl/common $(PRIV_RTL) --error-limit=0 -Werror
