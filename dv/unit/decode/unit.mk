# Decode unit test, run from the repository root

DECODE_BUILD := $(BUILD)/decode/decode
DECODE_VERILATOR := verilator --binary --assert --timing -j 2 $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt $(COV_FLAGS)
DECODE_SEED ?= 1

DECODE_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/decode/mln_isa_pkg.sv \
  rtl/decode/mln_rvc_expander.sv \
  rtl/decode/mln_insn_decoder.sv \
  rtl/decode/mln_decode.sv

.PHONY: unit-decode

UNIT_TESTS += unit-decode

unit-decode: $(DECODE_BUILD)/mln_decode_tb
	$(DECODE_BUILD)/mln_decode_tb +verilator+seed+$(DECODE_SEED) $(call cov_unit,decode)

$(DECODE_BUILD)/mln_decode_tb: $(DECODE_RTL) dv/unit/decode/mln_decode_tb.sv | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(DECODE_VERILATOR) $(DECODE_RTL) dv/unit/decode/mln_decode_tb.sv --top-module mln_decode_tb \
	  -Mdir $(DECODE_BUILD) -o mln_decode_tb
