# Integer pipeline smoke test, run from the repository root

PIPE_BUILD := build/pipe
PIPE_SEED ?= 1
PIPE_SEEDS ?= 6

PIPE_UNIT_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/exu/mln_alu.sv \
  rtl/exu/mln_branch_unit.sv \
  rtl/exu/mln_multiplier.sv \
  rtl/exu/mln_divider.sv \
  $(shell cat rtl/issue/mln_pipe.f)

PIPE_RTL := \
  $(PIPE_UNIT_RTL) \
  rtl/decode/mln_isa_pkg.sv \
  rtl/decode/mln_rvc_expander.sv \
  rtl/decode/mln_insn_decoder.sv \
  rtl/decode/mln_decode.sv \
  $(shell cat rtl/priv/mln_priv.f)

PIPE_TB := dv/unit/pipe/mln_pipe_harness.sv dv/unit/pipe/mln_pipe_tb.sv

PIPE_VERILATOR := verilator --binary --assert --timing -j 2 $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt \
  dv/unit/pipe/mln_pipe_tb.vlt $(COV_FLAGS)

.PHONY: unit-pipe lint-pipe

UNIT_TESTS += unit-pipe

unit-pipe: $(PIPE_BUILD)/tb/mln_pipe_tb
	$(PIPE_BUILD)/tb/mln_pipe_tb +verilator+seed+$(PIPE_SEED) +seeds=$(PIPE_SEEDS) $(call cov_unit,pipe)

$(PIPE_BUILD)/tb/mln_pipe_tb: $(PIPE_RTL) $(PIPE_TB) | $(VERILATED_LIBRARY)
	mkdir -p $(PIPE_BUILD)/tb
	$(PIPE_VERILATOR) $(PIPE_RTL) $(PIPE_TB) --top-module mln_pipe_tb \
	  -Mdir $(PIPE_BUILD)/tb -o mln_pipe_tb

# The three pipeline modules wired as in the core, with every warning on
lint-pipe: $(PIPE_UNIT_RTL) dv/unit/pipe/mln_pipe_harness.sv
	verilator --lint-only -Wall --assert -Irtl/common rtl/lint/verilator.vlt \
	  $(PIPE_UNIT_RTL) dv/unit/pipe/mln_pipe_harness.sv --top-module mln_pipe_harness
	slang -Irtl/common $(PIPE_UNIT_RTL) dv/unit/pipe/mln_pipe_harness.sv --top mln_pipe_harness \
	  -Werror
