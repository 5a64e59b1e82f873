# Mutant runs: the rows of mutants.tsv planted in one copy of the tree per model and run against their tests

MUTANT_UNITS ?= fetch,icache,decode,issue,exu,regstate,spec,lsu,mmu,priv,biu,fpu,common
MUTANT_DIR := $(BUILD)/mutants
MUTANT_RESULTS := $(MUTANT_DIR)/results
# Wall-clock limit of a copy's build and of each run of its test. On a machine
# with a load average of about 30, a core build took more than 900 s, so the
# limit leaves room for a loaded CI machine.
MUTANT_TIMEOUT ?= 1800
# The copies link the tree's build of Verilator's run-time library
MUTANT_RUN := python3 dv/mutants/run.py --units $(MUTANT_UNITS) --root $(MUTANT_DIR) --results $(MUTANT_RESULTS) \
              --timeout $(MUTANT_TIMEOUT) --make-var VERILATED_DIR=$(VERILATED_DIR)

.PHONY: mutants mutant-draw mutant-inputs
.PHONY: unit-decode-build unit-fetch-build unit-lsu-build unit-mmu-build unit-pipe-build
.PHONY: unit-priv-build unit-spec-build mutant-top mutant-top-build mutant-spec mutant-spec-build
.PHONY: mutant-fp mutant-fp-build
.PHONY: mutant-debug mutant-debug-build mutant-irq mutant-irq-build mutant-mlp mutant-mlp-build

# One make target per job of run.py, longest first, so that make -j runs them
# in its own job slots next to the other CI targets: a copy per model (its
# result file is RESULTS/COPY.result, where the top-level tests share the copy
# core), a row that needs a copy of its own and
# an equivalence proof (RESULTS/ID.result). The programs and vectors that the
# copies share are made by the first job to start, under a lock, and not as a
# prerequisite, because the suite makes the same files from a sub-make of its
# own.
MUTANT_IDS := $(shell python3 dv/mutants/run.py --units $(MUTANT_UNITS) --list)

mutants: $(MUTANT_IDS:%=$(MUTANT_RESULTS)/%.result)
	@$(MUTANT_RUN) --summary

$(MUTANT_RESULTS)/%.result: $(VERILATED_LIBRARY) FORCE
	@mkdir -p $(MUTANT_RESULTS)
	@flock $(MUTANT_DIR)/inputs.lock $(MAKE) --no-print-directory -s mutant-inputs
	@$(MUTANT_RUN) --job $* $(MUTANT_SEEDS)

.PHONY: FORCE
FORCE:

# The programs of the top-level rows and the FPU vectors do not depend on the
# RTL, so they are made once and copied into every copy of the tree. They get
# a folder of their own, because the suite and the FPU test make the same
# files at the same time.
MUTANT_SW = $(MUTANT_DIR)/sw
MUTANT_PROGRAMS = $(sort $(MUTANT_TOP_CASES) $(MUTANT_SPEC_CASES))
MUTANT_PROGRAM_FILES = $(foreach suffix,elf bin hex commits,$(MUTANT_PROGRAMS:%=$(MUTANT_SW)/%.$(suffix)) \
                         $(MUTANT_FP_CASES:%=$(MUTANT_SW)/fp/%.$(suffix)))
MUTANT_VECTORS = $(MUTANT_DIR)/fpu/$(notdir $(FPU_VECTORS))
MUTANT_DEBUG = $(MUTANT_DIR)/tb/debug
MUTANT_SELFCHECK = $(MUTANT_DIR)/tb/selfcheck
MUTANT_SEEDS = $(foreach file,$(MUTANT_PROGRAM_FILES),--seed $(file)=$(patsubst $(MUTANT_SW)/%,build/sw/%,$(file))) \
               --seed $(MUTANT_VECTORS)=build/fpu/$(notdir $(FPU_VECTORS)) --seed $(MUTANT_DEBUG)=$(TB_DEBUG_BUILD) \
               --seed $(MUTANT_SELFCHECK)=$(TB_SELFCHECK_BUILD)

mutant-inputs: $(MUTANT_DIR)/fpu/$(notdir $(FPU_VECTORS))
	@$(MAKE) --no-print-directory -s -f dv/sw/sw.mk SW_BUILD=$(MUTANT_SW) \
	  $(MUTANT_PROGRAMS:%=$(MUTANT_SW)/%.hex) $(MUTANT_PROGRAMS:%=$(MUTANT_SW)/%.commits)
	@$(MAKE) --no-print-directory -s -f dv/sw/sw.mk SW_BUILD=$(MUTANT_SW)/fp SW_CASES_DIR=$(TB_FP_DIR) SW_FP=1 \
	  $(MUTANT_FP_CASES:%=$(MUTANT_SW)/fp/%.hex) $(MUTANT_FP_CASES:%=$(MUTANT_SW)/fp/%.commits)
	@$(MAKE) --no-print-directory -s TB_BUILD=$(MUTANT_DIR)/tb $(MUTANT_DEBUG)/rom/debug_rom.hex \
	  $(MUTANT_DEBUG_CASES:%=$(MUTANT_DEBUG)/%.hex) $(MUTANT_IRQ_CASES:%=$(MUTANT_SELFCHECK)/%.hex)

$(MUTANT_DIR)/fpu/$(notdir $(FPU_VECTORS)): $(FPU_REFERENCE)
	@mkdir -p $(@D)
	$(FPU_PYTHON) $(FPU_REFERENCE) --seed $(FPU_SEED) --random $(FPU_RANDOM) --out $@.tmp > $(@D)/reference.log \
	  || { cat $(@D)/reference.log; exit 1; }
	@mv $@.tmp $@

# Adds rows for the units given as unit=test pairs until the table holds MUTANT_DRAW_COUNT rows
MUTANT_DRAW_UNITS ?=
MUTANT_DRAW_COUNT ?=

mutant-draw:
	@if [ -z "$(MUTANT_DRAW_UNITS)" ] || [ -z "$(MUTANT_DRAW_COUNT)" ]; then \
	  echo "mutant-draw: give MUTANT_DRAW_UNITS (unit=test pairs) and MUTANT_DRAW_COUNT (rows afterwards)"; exit 1; fi
	python3 dv/mutants/draw.py --units $(MUTANT_DRAW_UNITS) --count $(MUTANT_DRAW_COUNT)

# Builds alone, so that a mutant that does not compile is told apart from one that is killed
unit-decode-build: $(DECODE_BUILD)/mln_decode_tb
unit-fetch-build: $(FETCH_BUILD)/large/mln_fetch_tb $(FETCH_BUILD)/small/mln_fetch_tb
unit-lsu-build: $(LSU_BUILD)/large/mln_lsu_tb $(LSU_BUILD)/small/mln_lsu_tb $(LSU_BUILD)/late/mln_lsu_late_tb \
                $(LSU_BUILD)/fail/mln_lsu_fail_merge_tb $(LSU_BUILD)/sq/mln_lsu_sq_tb
unit-mmu-build: $(MMU_BUILD)/pmp/mln_pmp_tb $(MMU_BUILD)/mmu/mln_mmu_tb
unit-pipe-build: $(PIPE_BUILD)/tb/mln_pipe_tb
unit-priv-build: $(PRIV_BUILD)/tb/mln_priv_tb
unit-spec-build: $(SPEC_BUILD)/large/mln_spec_tb $(SPEC_BUILD)/small/mln_spec_tb

# The top-level tests run only the runs named in MUTANT_ONLY when it is set.
# The runner uses it to repeat a failing run unmutated.
MUTANT_ONLY ?=
mutant_wanted = $(if $(MUTANT_ONLY),$(filter $(1),$(MUTANT_ONLY)),yes)

# Top-level check for units without a smoke test of their own: bus traffic with
# random latency, reordering and snoops
MUTANT_TOP_CASES := ldst_forward lrsc_amo io_uncached vm_sv39 c_checksum

mutant-top-build: $(TB_BUILD)/large/Vmln_tb_top $(MUTANT_TOP_CASES:%=$(SW_BUILD)/%.hex) \
                  $(MUTANT_TOP_CASES:%=$(SW_BUILD)/%.commits)

mutant-top: mutant-top-build
	@$(foreach name,$(MUTANT_TOP_CASES),$(if $(call mutant_wanted,$(name).large.off.random.s3), \
	  $(MAKE) -s tb-run NAME=$(name) SEED=3 LATENCY=random SNOOP_RATE=20 POLICY=off &&)) true

# Top-level check of the speculation logic: deferral, replay, commit and fail
# under both speculating policies, with random latency and snoops
MUTANT_SPEC_CASES := kernel_dram_loads spec_branch_second_checkpoint review_l5_merge_restore \
                     review_o2_pair_take spec_page_fault_ahead spec_scout_load_fault ldst_forward \
                     c_checksum

mutant-spec-build: $(TB_BUILD)/large/Vmln_tb_top $(MUTANT_SPEC_CASES:%=$(SW_BUILD)/%.hex) \
                   $(MUTANT_SPEC_CASES:%=$(SW_BUILD)/%.commits)

mutant-spec: mutant-spec-build
	@$(foreach name,$(MUTANT_SPEC_CASES),$(foreach policy,exclusive simultaneous, \
	  $(if $(call mutant_wanted,$(name).large.$(policy).random.s3), \
	    $(MAKE) -s tb-run NAME=$(name) SEED=3 LATENCY=random SNOOP_RATE=20 POLICY=$(policy) &&))) true

# Top-level check of the FP part of the issue stage, which the integer pipeline
# testbench does not reach: FP programs of the suite on the large build, under
# the exclusive policy at fixed latency and under the simultaneous one with
# random latency and snoops, each with the cover points that the suite requires
MUTANT_FP_CASES := $(TB_FP_NAMES)

mutant-fp-build: $(TB_BUILD)/large/Vmln_tb_top $(MUTANT_FP_CASES:%=$(TB_FP_BUILD)/%.hex) \
                 $(MUTANT_FP_CASES:%=$(TB_FP_BUILD)/%.commits)

mutant-fp: mutant-fp-build
	@$(foreach name,$(MUTANT_FP_CASES), \
	  $(if $(call mutant_wanted,$(name).large.exclusive.fixed.s1), \
	    $(MAKE) -s tb-run NAME=$(name) SEED=1 LATENCY=fixed SNOOP_RATE=0 POLICY=exclusive TB_PROGRAMS=$(TB_FP_BUILD) \
	      TB_ARGS="$(TB_FP_COVER_$(name)_exclusive)" &&) \
	  $(if $(call mutant_wanted,$(name).large.simultaneous.random.s3), \
	    $(MAKE) -s tb-run NAME=$(name) SEED=3 LATENCY=random SNOOP_RATE=20 POLICY=simultaneous \
	      TB_PROGRAMS=$(TB_FP_BUILD) TB_ARGS="$(TB_FP_COVER_$(name)_simultaneous)" &&)) true

# Top-level check of debug mode and the triggers: every self-checking debug and
# trigger program with the testbench's debug module and ROM under the exclusive
# policy, and those that must fail an epoch on the way also under the
# simultaneous one
MUTANT_DEBUG_CASES := $(TB_TRIGGER_NAMES) $(TB_DEBUG_NAMES)

mutant-debug-build: $(TB_BUILD)/large/Vmln_tb_top $(TB_DEBUG_ROM) $(MUTANT_DEBUG_CASES:%=$(TB_DEBUG_BUILD)/%.hex)

mutant-debug: mutant-debug-build
	@mkdir -p $(TB_BUILD)/runs
	@debug_run() { \
	  name=$$1; policy=$$2; shift 2; log=$(TB_BUILD)/runs/$$name.large.$$policy.debug.s1.log; \
	  ( ulimit -c 0; $(TB_BUILD)/large/Vmln_tb_top +name=$$name +image=$(TB_DEBUG_BUILD)/$$name.hex \
	    +commits=none +seed=1 +latency=fixed +snoop_rate=0 +policy=$$policy +verilator+seed+1 \
	    +verilator+rand+reset+2 +verilator+coverage+file+$${log%.log}.cover "$$@" ) > $$log 2>&1 || true; \
	  grep -q '^mln_tb: PASS' $$log || { echo "FAIL $$name.large.$$policy.debug.s1: see $$log"; exit 1; }; \
	  echo "PASS $$name.large.$$policy.debug.s1"; }; \
	$(foreach name,$(MUTANT_DEBUG_CASES),$(if $(call mutant_wanted,$(name).large.exclusive.debug.s1), \
	  debug_run $(name) exclusive $(call tb_debug_args,$(name)); )) \
	$(foreach name,$(TB_DEBUG_SPECULATIVE),$(if $(call mutant_wanted,$(name).large.simultaneous.debug.s1), \
	  debug_run $(name) simultaneous $(call tb_debug_args,$(name)); )) \
	echo "PASS mutant-debug"

# Top-level check of the interrupt gate at W around a walker's A/D swap: the
# interrupt swept across the swap of a store's cold walk, on the large build
# under the exclusive policy at fixed latency, with the cover point that the
# suite requires of the run
MUTANT_IRQ_CASES := ad_store_irq_sweep
MUTANT_IRQ_ARGS := +require_cover=cover_walk_swap_withdrawn

mutant-irq-build: $(TB_BUILD)/large/Vmln_tb_top $(MUTANT_IRQ_CASES:%=$(TB_SELFCHECK_BUILD)/%.hex)

mutant-irq: mutant-irq-build
	@$(foreach name,$(MUTANT_IRQ_CASES),$(if $(call mutant_wanted,$(name).large.exclusive.fixed.s1), \
	  $(MAKE) -s tb-run NAME=$(name) SEED=1 LATENCY=fixed SNOOP_RATE=0 POLICY=exclusive \
	    TB_PROGRAMS=$(TB_SELFCHECK_BUILD) TB_ARGS="$(MUTANT_IRQ_ARGS)" &&)) true

# Speculation must still pay off: the four-loads kernel under the exclusive
# policy and with speculation off, held to the limits of target-mlp. A fault
# that fails every epoch leaves the results right but loses the speedup.
MUTANT_MLP_LOG = $(TB_BUILD)/runs/kernel_dram_loads.large.$(1).fixed.s1.log

mutant-mlp-build: $(TB_BUILD)/large/Vmln_tb_top $(SW_BUILD)/kernel_dram_loads.hex $(SW_BUILD)/kernel_dram_loads.commits

mutant-mlp: mutant-mlp-build
	@for policy in off exclusive; do \
	  $(MAKE) -s tb-run NAME=kernel_dram_loads SEED=1 POLICY=$$policy TB_ARGS=$(TB_TARGET_ARGS) || exit 1; \
	done
	@$(TB_COUNTERS); off=$$(tb_delta $(call MUTANT_MLP_LOG,off) b00); on=$$(tb_delta $(call MUTANT_MLP_LOG,exclusive) b00); \
	busy=$$(tb_delta $(call MUTANT_MLP_LOG,exclusive) b03); outstanding=$$(tb_delta $(call MUTANT_MLP_LOG,exclusive) b04); \
	if [ -z "$$off" ] || [ -z "$$on" ] || [ -z "$$busy" ] || [ -z "$$outstanding" ] || [ "$$off" -eq 0 ] || [ "$$outstanding" -eq 0 ]; then \
	  echo "FAIL mutant-mlp: a counter read is missing or zero"; exit 1; fi; \
	awk -v off=$$off -v on=$$on -v busy=$$busy -v out=$$outstanding 'BEGIN { \
	  ratio = on / off; mshrs = busy / out; \
	  printf "%s mutant-mlp: cycle ratio %.3f, %.2f MSHRs busy on average\n", (ratio <= 0.6 && mshrs >= 6) ? "PASS" : "FAIL", ratio, mshrs; \
	  exit !(ratio <= 0.6 && mshrs >= 6) }'
