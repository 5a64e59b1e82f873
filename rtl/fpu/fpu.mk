# Lint and elaboration of the FPU as its own top, run from the repository root

FPU_FILELIST := rtl/fpu/mln_fpu.f
FPU_SOURCES := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(FPU_FILELIST))

.PHONY: lint-verilator-fpu lint-slang-fpu elab-fpu

lint-verilator-fpu: $(FPU_SOURCES) rtl/lint/verilator.vlt
	$(VERILATOR) --lint-only -Wall --assert --top-module mln_fpu rtl/lint/verilator.vlt \
	  -f $(FPU_FILELIST)

lint-slang-fpu: $(FPU_SOURCES)
	$(SLANG) --top mln_fpu -f $(FPU_FILELIST) --error-limit=0 -Werror

elab-fpu: $(FPU_SOURCES) rtl/fpu/elab.tcl
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp MLN_FILELIST=$(FPU_FILELIST) $(YOSYS) -q -l $(BUILD)/elab/fpu.log -c rtl/fpu/elab.tcl
