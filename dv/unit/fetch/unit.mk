# Fetch and I-cache smoke test, run from the repository root

FETCH_BUILD := build/fetch
# The testbench mixes widths freely; the RTL is linted on its own with -Wall
FETCH_VERILATOR := verilator --binary --assert --timing -j 2 $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt \
  -Wno-lint -Wno-style $(COV_FLAGS)
FETCH_SEEDS ?= 1 2 3

FETCH_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/fetch/mln_fetch_pkg.sv \
  rtl/common/mln_ram_1p.sv \
  rtl/common/mln_ram_1r1w.sv \
  rtl/mmu/mln_pmp.sv \
  rtl/fetch/mln_btb.sv \
  rtl/fetch/mln_bimode.sv \
  rtl/fetch/mln_branch_predictor.sv \
  rtl/fetch/mln_ras.sv \
  rtl/fetch/mln_fetch_queue.sv \
  rtl/common/mln_trigger_match.sv \
  rtl/fetch/mln_fetch.sv \
  rtl/icache/mln_itlb.sv \
  rtl/icache/mln_icache_mshr.sv \
  rtl/icache/mln_icache_snoop.sv \
  rtl/icache/mln_icache_lookup.sv \
  rtl/icache/mln_icache.sv

.PHONY: unit-fetch

UNIT_TESTS += unit-fetch

unit-fetch: $(FETCH_BUILD)/large/mln_fetch_tb $(FETCH_BUILD)/small/mln_fetch_tb
	@for seed in $(FETCH_SEEDS); do \
	  $(FETCH_BUILD)/large/mln_fetch_tb +seed=$$seed $(call cov_unit,fetch_large_$$seed) || exit 1; \
	done
	$(FETCH_BUILD)/small/mln_fetch_tb +seed=1 $(call cov_unit,fetch_small)

$(FETCH_BUILD)/large/mln_fetch_tb: $(FETCH_RTL) dv/unit/fetch/mln_fetch_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(FETCH_VERILATOR) $(FETCH_RTL) dv/unit/fetch/mln_fetch_tb.sv --top-module mln_fetch_tb \
	  -GBuild=0 -Mdir $(FETCH_BUILD)/large -o mln_fetch_tb

$(FETCH_BUILD)/small/mln_fetch_tb: $(FETCH_RTL) dv/unit/fetch/mln_fetch_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(FETCH_VERILATOR) $(FETCH_RTL) dv/unit/fetch/mln_fetch_tb.sv --top-module mln_fetch_tb \
	  -GBuild=1 -Mdir $(FETCH_BUILD)/small -o mln_fetch_tb
