# FPU unit tests, run from the repository root

FPU_BUILD ?= $(BUILD)/fpu
FPU_JOBS ?= 2
FPU_SEED ?= 1
FPU_RANDOM ?= 2000
FPU_LONG_RANDOM ?= 100000
FPU_PYTHON ?= python3
FPU_DIR := dv/unit/fpu
FPU_VERILATOR := verilator --binary --assert --timing -j $(FPU_JOBS) $(VERILATOR_CXX) --x-assign unique --x-initial unique \
                 -Irtl/common rtl/lint/verilator.vlt
FPU_RUN_ARGS := +verilator+seed+$(FPU_SEED) +verilator+rand+reset+2

FPU_TB_FILELIST := rtl/fpu/mln_fpu.f
FPU_TB_RTL := $(shell test -f $(FPU_TB_FILELIST) && sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(FPU_TB_FILELIST))
FPU_TB := $(FPU_DIR)/mln_fpu_tb_pkg.sv $(FPU_DIR)/mln_fpu_tb_if.sv $(FPU_DIR)/mln_fpu_tb.sv
FPU_REFERENCE := $(FPU_DIR)/fpu_reference.py

# Planted faults of the stand-in FPU and the error each must raise
FPU_FAULTS := 1 2 3 4 5 6 7 8 9 10 11 12
fpu_fault_error_1 := pipe: mismatch FpuMul
fpu_fault_error_2 := pipe: mismatch FpuCvtIF
fpu_fault_error_3 := pipe result with no operation
fpu_fault_error_4 := pipe result
fpu_fault_error_5 := no divide response|divider ready with an operation outstanding
fpu_fault_error_6 := divide response dropped or changed
fpu_fault_error_7 := divider not ready while idle|divide response with no operation|div: mismatch|div: tag
fpu_fault_error_8 := valid or ready output high in reset
fpu_fault_error_9 := pipe result with no operation
fpu_fault_error_10 := divider ready with an operation outstanding|no divide response
fpu_fault_error_11 := pipe result missing
fpu_fault_error_12 := divider ready in the first cycle after reset

.PHONY: unit-fpu fpu-test fpu-test-long fpu-reference fpu-selftest fpu-selftest-clean fpu-rtl

UNIT_TESTS += unit-fpu

unit-fpu: fpu-test

fpu-test: fpu-reference fpu-selftest fpu-rtl

fpu-reference: $(FPU_BUILD)/vectors_$(FPU_SEED)_$(FPU_RANDOM).txt

$(FPU_BUILD)/vectors_%.txt: $(FPU_REFERENCE)
	@mkdir -p $(@D)
	$(FPU_PYTHON) $(FPU_REFERENCE) --seed $(word 1,$(subst _, ,$*)) --random $(word 2,$(subst _, ,$*)) \
	  --out $@.tmp > $(FPU_BUILD)/reference_$*.log || { cat $(FPU_BUILD)/reference_$*.log; exit 1; }
	@cat $(FPU_BUILD)/reference_$*.log
	@mv $@.tmp $@

# The testbench against the stand-in: one clean run, then each planted fault,
# which must fail with its own error
FPU_VECTORS = $(FPU_BUILD)/vectors_$(FPU_SEED)_$(FPU_RANDOM).txt

fpu-selftest: $(FPU_FAULTS:%=fpu-selftest-fault%)
	@echo "PASS fpu-selftest: clean run and $(words $(FPU_FAULTS)) planted faults caught"

fpu-selftest-clean: $(FPU_BUILD)/mock/mln_fpu_tb fpu-reference
	@log=$(FPU_BUILD)/selftest_clean.log; \
	$(FPU_BUILD)/mock/mln_fpu_tb +name=selftest +limit=40000 +vectors=$(FPU_VECTORS) $(FPU_RUN_ARGS) > $$log 2>&1 || true; \
	grep -E '^mln_fpu_tb: ' $$log | tail -35; \
	grep -q '^mln_fpu_tb: PASS' $$log || { echo "FAIL fpu-selftest clean, see $$log"; exit 1; }

define fpu_fault_run
.PHONY: fpu-selftest-fault$(1)
fpu-selftest-fault$(1): fpu-selftest-clean
	@log=$(FPU_BUILD)/selftest_fault$(1).log; \
	if $(FPU_BUILD)/mock/mln_fpu_tb +name=fault$(1) +fault=$(1) +limit=20000 +vectors=$(FPU_VECTORS) \
	  $(FPU_RUN_ARGS) > $$$$log 2>&1; then echo "FAIL fpu-selftest fault $(1): the run passed"; exit 1; fi; \
	if grep -q -E '$(fpu_fault_error_$(1))' $$$$log; then echo "PASS fpu-selftest fault $(1) caught"; \
	else echo "FAIL fpu-selftest fault $(1): no error matching '$(fpu_fault_error_$(1))', see $$$$log"; exit 1; fi
endef

$(foreach fault,$(FPU_FAULTS),$(eval $(call fpu_fault_run,$(fault))))

$(FPU_BUILD)/mock/mln_fpu_tb: rtl/pkg/mln_pkg.sv $(FPU_TB) $(FPU_DIR)/mln_fpu_tb_mock.sv \
                              | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(FPU_VERILATOR) -DMLN_FPU_TB_MOCK rtl/pkg/mln_pkg.sv $(FPU_TB) $(FPU_DIR)/mln_fpu_tb_mock.sv \
	  --top-module mln_fpu_tb -Mdir $(@D) -o mln_fpu_tb > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# The design: every vector with hold, kill, flush and backpressure, then a
# shorter run with eight resets in traffic. A failing run that is listed in
# the known failures of the suite is reported and does not fail the target.
FPU_KNOWN_FAILURES := dv/tb/known_failures.txt

fpu-rtl: fpu-rtl-vectors fpu-rtl-reset

define fpu_rtl_run
.PHONY: $(1)
$(1): $(FPU_BUILD)/rtl/mln_fpu_tb fpu-reference
	@log=$(FPU_BUILD)/$(1).log; \
	$(FPU_BUILD)/rtl/mln_fpu_tb +name=$(1) +vectors=$(FPU_VECTORS) +report=$(FPU_BUILD)/$(1).errors \
	  $(FPU_RUN_ARGS) $(2) $(call cov_unit,$(3)) > $$$$log 2>&1 || true; \
	grep -E '^mln_fpu_tb: ' $$$$log | tail -70; \
	known=$$$$(awk -F'\t' '$$$$1 == "$(1)" { print $$$$3 }' $(FPU_KNOWN_FAILURES)); \
	if grep -q '^mln_fpu_tb: PASS' $$$$log; then \
	  echo "PASS $(1)$$$${known:+ (listed as a known failure: remove its line)}"; \
	elif [ -n "$$$$known" ]; then echo "KNOWN FAIL $(1): $$$$known"; \
	else echo "FAIL $(1), see $$$$log"; exit 1; fi
endef

$(eval $(call fpu_rtl_run,fpu-rtl-vectors,+resets=0,fpu_vectors))
$(eval $(call fpu_rtl_run,fpu-rtl-reset,+resets=8 +limit=30000,fpu_reset))

$(FPU_BUILD)/rtl/mln_fpu_tb: $(FPU_TB_RTL) $(FPU_TB_FILELIST) $(FPU_TB) | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(FPU_VERILATOR) $(COV_FLAGS) -f $(FPU_TB_FILELIST) $(FPU_TB) --top-module mln_fpu_tb -Mdir $(@D) -o mln_fpu_tb \
	  > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

# Outside CI: FPU_LONG_RANDOM random vectors per operation and format on a second seed
fpu-test-long:
	$(MAKE) --no-print-directory FPU_SEED=2 FPU_RANDOM=$(FPU_LONG_RANDOM) fpu-rtl-vectors

# Outside CI: line and branch coverage of rtl/fpu over the CI vectors
.PHONY: fpu-coverage

fpu-coverage: $(FPU_BUILD)/coverage/mln_fpu_tb fpu-reference
	$(FPU_BUILD)/coverage/mln_fpu_tb +name=coverage +vectors=$(FPU_VECTORS) +resets=8 $(FPU_RUN_ARGS) \
	  +verilator+coverage+file+$(FPU_BUILD)/coverage/coverage.dat > $(FPU_BUILD)/coverage/run.log 2>&1 || \
	  { tail -20 $(FPU_BUILD)/coverage/run.log; exit 1; }
	verilator_coverage --write-info $(FPU_BUILD)/coverage/coverage.info $(FPU_BUILD)/coverage/coverage.dat
	@awk -F'[:,]' '/^SF:/ {file = $$2} /^DA:/ && file ~ /rtl\/fpu\// {lines[file]++; if ($$3 > 0) hit[file]++} \
	  /^BRDA:/ && file ~ /rtl\/fpu\// {branches[file]++; if ($$5 != "-" && $$5 > 0) taken[file]++} \
	  END {for (f in lines) {total += lines[f]; covered += hit[f]; btotal += branches[f]; bcovered += taken[f]; \
	    printf "fpu-coverage: %-32s lines %5.1f%% of %d\n", f, 100 * hit[f] / lines[f], lines[f]}; \
	    printf "fpu-coverage: rtl/fpu lines %.1f%% of %d, branches %.1f%% of %d\n", 100 * covered / total, total, \
	      btotal ? 100 * bcovered / btotal : 0, btotal}' $(FPU_BUILD)/coverage/coverage.info

$(FPU_BUILD)/coverage/mln_fpu_tb: $(FPU_TB_RTL) $(FPU_TB_FILELIST) $(FPU_TB) | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(FPU_VERILATOR) --coverage-line -f $(FPU_TB_FILELIST) $(FPU_TB) --top-module mln_fpu_tb -Mdir $(@D) \
	  -o mln_fpu_tb > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }
