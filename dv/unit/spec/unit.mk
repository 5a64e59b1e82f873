# Speculation control unit test, run from the repository root

SPEC_BUILD ?= $(BUILD)/spec
SPEC_JOBS ?= 2
SPEC_SEEDS ?= 1 2 3
SPEC_VERILATOR := verilator --binary --assert --timing -j $(SPEC_JOBS) -Irtl/common rtl/lint/verilator.vlt \
  dv/unit/spec/mln_spec_tb.vlt

SPEC_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/common/mln_ram_1r1w.sv \
  rtl/priv/mln_priv_pkg.sv \
  $(shell cat rtl/spec/mln_spec.f)

SPEC_TB := \
  dv/unit/spec/mln_spec_tb_if.sv \
  dv/unit/spec/mln_spec_tb_pkg.sv \
  dv/unit/spec/mln_spec_tb.sv

.PHONY: unit-spec unit-spec-large unit-spec-small

UNIT_TESTS += unit-spec

unit-spec: unit-spec-large unit-spec-small

unit-spec-large: $(SPEC_BUILD)/large/mln_spec_tb
	for seed in $(SPEC_SEEDS); do $< +seed=$$seed || exit 1; done

unit-spec-small: $(SPEC_BUILD)/small/mln_spec_tb
	for seed in $(SPEC_SEEDS); do $< +seed=$$seed || exit 1; done

$(SPEC_BUILD)/%/mln_spec_tb: $(SPEC_RTL) rtl/spec/mln_spec.f $(SPEC_TB) dv/unit/spec/mln_spec_tb.vlt
	@mkdir -p $(@D)
	$(SPEC_VERILATOR) $(SPEC_RTL) $(SPEC_TB) --top-module mln_spec_tb \
	  -GSmall=$(if $(filter small,$*),1,0) -Mdir $(@D) -o mln_spec_tb
