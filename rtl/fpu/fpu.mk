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

# Mutant hook: both design runs of fpu-test on its vectors. The known-failures
# list is not read here, so a listed failure still kills a mutant.
.PHONY: mutant-fpu mutant-fpu-build

mutant-fpu-build:
	@$(MAKE) --no-print-directory $(FPU_BUILD)/rtl/mln_fpu_tb fpu-reference

mutant-fpu: mutant-fpu-build
	@for run in "vectors +resets=0" "reset +resets=8 +limit=30000"; do \
	  set -- $$run; log=$(FPU_BUILD)/mutant_$$1.log; shift; \
	  $(FPU_BUILD)/rtl/mln_fpu_tb +name=mutant +vectors=$(FPU_VECTORS) $(FPU_RUN_ARGS) "$$@" > $$log 2>&1 || true; \
	  grep -q '^mln_fpu_tb: PASS' $$log || { echo "FAIL mutant-fpu, see $$log"; exit 1; }; \
	done; \
	echo "PASS mutant-fpu"
