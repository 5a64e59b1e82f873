# Top-level suite of make test: programs on fixed seeds, aimed bus scenarios, self-checking runs and targets

TB_SUITE            := $(TB_BUILD)/suite
TB_KNOWN_FAILURES   := $(TB_DIR)/known_failures.txt
TB_SELFCHECK_DIR    := $(SW_CASES_DIR)/selfcheck
TB_SELFCHECK_BUILD  := $(TB_BUILD)/selfcheck
TB_SELFCHECK_NAMES  := $(sort $(basename $(notdir $(wildcard $(TB_SELFCHECK_DIR)/*.S))))

# Self-checking programs have no reference, so they are built apart from the QEMU-checked cases
TB_SELFCHECK_MAKE = $(MAKE) --no-print-directory -f dv/sw/sw.mk SW_BUILD=$(TB_SELFCHECK_BUILD) \
                    SW_CASES_DIR=$(TB_SELFCHECK_DIR)

.PHONY: tb-suite target-ipc target-mlp target-redirect measure-fetch
.SECONDARY: $(TB_SELFCHECK_NAMES:%=$(TB_SELFCHECK_BUILD)/%.elf) $(TB_SELFCHECK_NAMES:%=$(TB_SELFCHECK_BUILD)/%.hex)

$(TB_SELFCHECK_BUILD)/%.hex: $(TB_SELFCHECK_DIR)/%.S $(SW_KIT)
	$(TB_SELFCHECK_MAKE) $@

# -----------------------------------------------------------------------------
# One run: label, core, program folder, name, seed, latency, snoops per 1000 cycles, plusargs.
# The result file holds the one line the run prints. A folder of "selfcheck" runs without a log.
# -----------------------------------------------------------------------------

TB_SUITE_RUNS :=
TB_SUITE_INPUTS :=

tb_suite_commits = $(if $(filter $(TB_SELFCHECK_BUILD),$(1)),none,$(1)/$(2).commits)
tb_suite_inputs = $(1)/$(2).hex $(if $(filter $(TB_SELFCHECK_BUILD),$(1)),,$(1)/$(2).commits)

# A program whose image or reference cannot be made fails its own runs only
define tb_suite_run
TB_SUITE_RUNS += $(1)
TB_SUITE_INPUTS += $(call tb_suite_inputs,$(3),$(4))
$(TB_SUITE)/$(1).result: $(TB_BUILD)/$(2)/Vmln_tb_top tb-suite-inputs
	@mkdir -p $(TB_SUITE)
	@log=$(TB_SUITE)/$(1).log; \
	for input in $(call tb_suite_inputs,$(3),$(4)); do \
	  test -f $$$$input || { echo "FAIL $(1): $$$$input could not be made, see $(TB_SUITE)/inputs.log" | tee $$@; exit 0; }; \
	done; \
	( ulimit -c 0; timeout 600 $(TB_BUILD)/$(2)/Vmln_tb_top +name=$(4) +image=$(3)/$(4).hex \
	  +commits=$(call tb_suite_commits,$(3),$(4)) +seed=$(5) +latency=$(6) +snoop_rate=$(7) +policy=off \
	  +verilator+seed+$(5) +verilator+rand+reset+2 $(8) ) > $$$$log 2>&1 || true; \
	if grep -q '^mln_tb: PASS' $$$$log; then echo "PASS $(1)"; \
	else reason=$$$$(grep -m1 -E '^mln_tb: first error|%Error' $$$$log | sed 's/^mln_tb: first error: //'); \
	  echo "FAIL $(1): $$$${reason:-no verdict, see $$$$log}"; fi | tee $$@
endef

# Directed programs: large build at fixed latency and at random latency with snoops, small build at fixed
# latency
$(foreach name,$(SW_NAMES),\
  $(eval $(call tb_suite_run,$(name).large.fixed.s1,large,$(SW_BUILD),$(name),1,fixed,0,))\
  $(eval $(call tb_suite_run,$(name).large.snoop.s3,large,$(SW_BUILD),$(name),3,random,20,))\
  $(eval $(call tb_suite_run,$(name).small.fixed.s1,small,$(SW_BUILD),$(name),1,fixed,0,)))

# Generated programs: every fixed seed on the large build, seed 1 of each profile on the small build
$(foreach name,$(GEN_NAMES),\
  $(eval $(call tb_suite_run,$(name).large.fixed.s1,large,$(GEN_BUILD),$(name),1,fixed,0,))\
  $(eval $(call tb_suite_run,$(name).large.snoop.s3,large,$(GEN_BUILD),$(name),3,random,20,)))
$(foreach profile,$(GEN_PROFILES),\
  $(eval $(call tb_suite_run,$(profile)_1.small.snoop.s3,small,$(GEN_BUILD),$(profile)_1,3,random,20,)))

# Reset in traffic, then the whole program again
TB_SUITE_RESET_CASES := smoke io_uncached ldst_forward lrsc_amo irq_clint vm_sv39
$(foreach name,$(TB_SUITE_RESET_CASES),\
  $(eval $(call tb_suite_run,$(name).large.reset.s4,large,$(SW_BUILD),$(name),4,random,20,+reset_at=700))\
  $(eval $(call tb_suite_run,$(name).small.reset.s5,small,$(SW_BUILD),$(name),5,fixed,0,+reset_at=400)))

# Write responses held back 300 cycles, so a read that overtakes a write-back returns stale data
$(foreach name,dcache_evict_reread dcache_synonym,\
  $(eval $(call tb_suite_run,$(name).large.slow_writes.s6,large,$(SW_BUILD),$(name),6,fixed,0,+write_delay=300))\
  $(eval $(call tb_suite_run,$(name).large.slow_writes.s7,large,$(SW_BUILD),$(name),7,random,0,+write_delay=300)))

# Snoops aimed at fills that have no data yet, which the L2 then serves only after the acknowledge
$(foreach name,dcache_set_conflict dcache_evict_reread ldst_forward,\
  $(eval $(call tb_suite_run,$(name).large.snoop_fills.s8,large,$(SW_BUILD),$(name),8,random,0,+snoop_fills=500))\
  $(eval $(call tb_suite_run,$(name).small.snoop_fills.s8,small,$(SW_BUILD),$(name),8,fixed,0,+snoop_fills=500)))

# Snoops aimed at lines that retired stores are draining into
$(foreach name,ldst_forward dcache_set_conflict lrsc_amo,\
  $(eval $(call tb_suite_run,$(name).large.snoop_stores.s9,large,$(SW_BUILD),$(name),9,random,0,+snoop_stores=300))\
  $(eval $(call tb_suite_run,$(name).small.snoop_stores.s9,small,$(SW_BUILD),$(name),9,fixed,0,+snoop_stores=300)))

# Snoops to the reserved line after every LR, and at random
$(eval $(call tb_suite_run,lrsc_snooped.large.snoop_lr.s10,large,$(SW_BUILD),lrsc_snooped,10,fixed,50,+snoop_line=80700000 +snoop_lr=1000))
$(eval $(call tb_suite_run,lrsc_snooped.large.snoop_lr.s11,large,$(SW_BUILD),lrsc_snooped,11,random,50,+snoop_line=80700000 +snoop_lr=1000))
$(eval $(call tb_suite_run,lrsc_snooped.small.snoop_lr.s10,small,$(SW_BUILD),lrsc_snooped,10,fixed,50,+snoop_line=80700000 +snoop_lr=1000))

# Self-checking programs: interrupt latency and a store dropped after its fill erred
$(foreach core,large small,\
  $(eval $(call tb_suite_run,irq_latency.$(core).fixed.s1,$(core),$(TB_SELFCHECK_BUILD),irq_latency,1,fixed,0,))\
  $(eval $(call tb_suite_run,irq_latency.$(core).random.s2,$(core),$(TB_SELFCHECK_BUILD),irq_latency,2,random,0,))\
  $(eval $(call tb_suite_run,store_fill_error.$(core).fixed.s1,$(core),$(TB_SELFCHECK_BUILD),store_fill_error,1,fixed,0,+bad_lines=80a00000))\
  $(eval $(call tb_suite_run,store_fill_error.$(core).random.s2,$(core),$(TB_SELFCHECK_BUILD),store_fill_error,2,random,20,+bad_lines=80a00000)))

# -----------------------------------------------------------------------------
# Targets, at fixed latency (20-cycle L2 hits, 200-cycle DRAM)
# -----------------------------------------------------------------------------

# Counter values come from the trace: the register written by each csrr of mcycle (b00) and minstret (b02)
TB_COUNTERS = tb_counter() { grep "counter: csr $$2 read" $$1 | sed -n "$$3p" | awk '{print $$6}'; }

TB_IPC_LOG := $(TB_SUITE)/target-ipc.log

$(TB_SUITE)/target-ipc.result: $(TB_BUILD)/large/Vmln_tb_top tb-suite-inputs
	@mkdir -p $(TB_SUITE)
	@$(TB_COUNTERS); log=$(TB_IPC_LOG); \
	( ulimit -c 0; $(TB_BUILD)/large/Vmln_tb_top +name=kernel_dep_add +image=$(SW_BUILD)/kernel_dep_add.hex \
	  +commits=$(SW_BUILD)/kernel_dep_add.commits +seed=1 +latency=fixed +snoop_rate=0 +snoop_at_release=0 \
	  +policy=off +verilator+seed+1 +verilator+rand+reset+2 ) > $$log 2>&1 || true; \
	c0=$$(tb_counter $$log b00 1); i0=$$(tb_counter $$log b02 1); c1=$$(tb_counter $$log b00 2); \
	i1=$$(tb_counter $$log b02 2); \
	if ! grep -q '^mln_tb: PASS' $$log || [ -z "$$c0" ] || [ -z "$$i0" ] || [ -z "$$c1" ] || [ -z "$$i1" ]; then \
	  echo "FAIL target-ipc: kernel_dep_add did not run to a pass with four counter reads, see $$log"; \
	else \
	  cycles=$$(( 16#$$c1 - 16#$$c0 )); insns=$$(( 16#$$i1 - 16#$$i0 )); \
	  ipc=$$(awk -v i=$$insns -v c=$$cycles 'BEGIN { printf "%.3f", i / c }'); \
	  verdict=$$(awk -v i=$$insns -v c=$$cycles 'BEGIN { print (i >= 1.7 * c) ? "PASS" : "FAIL" }'); \
	  echo "$$verdict target-ipc: IPC $$ipc ($$insns instructions in $$cycles cycles), requirement at least 1.7"; \
	fi | tee $@

# Both need speculation control: the testbench refuses a policy the core has not built, and the target
# fails with its reason
TB_SPEC_TARGET = tb_spec_target() { \
	  label=$$1; name=$$2; requirement=$$3; log=$(TB_SUITE)/$$label.log; \
	  ( ulimit -c 0; $(TB_BUILD)/large/Vmln_tb_top +name=$$name +image=$(SW_BUILD)/$$name.hex \
	    +commits=$(SW_BUILD)/$$name.commits +seed=1 +latency=fixed +snoop_rate=0 +policy=exclusive \
	    +verilator+seed+1 +verilator+rand+reset+2 ) > $$log 2>&1 || true; \
	  if grep -q '^mln_tb: PASS' $$log; then \
	    echo "FAIL $$label: $$name ran under the exclusive policy but the hpm events are not read yet, $$requirement"; \
	  else \
	    echo "FAIL $$label: not measured, speculation control is not built ($$(grep -m1 '^mln_tb: first error' $$log | sed 's/^mln_tb: first error: //')), $$requirement"; \
	  fi; }

$(TB_SUITE)/target-mlp.result: $(TB_BUILD)/large/Vmln_tb_top tb-suite-inputs
	@mkdir -p $(TB_SUITE)
	@$(TB_SPEC_TARGET); \
	tb_spec_target target-mlp kernel_dram_loads \
	  "requirement: cycles at most 0.6 of policy off, and at least 6 MSHRs busy on average while misses are outstanding" \
	  | tee $@

$(TB_SUITE)/target-redirect.result: $(TB_BUILD)/large/Vmln_tb_top tb-suite-inputs
	@mkdir -p $(TB_SUITE)
	@$(TB_SPEC_TARGET); \
	tb_spec_target target-redirect kernel_mispredict \
	  "requirement: deferred mispredict to first correct-path fetch within 10 cycles" | tee $@

# Front-end throughput on straight-line and loop code; the requirements set no figure
TB_FETCH_IPC = tb_fetch_ipc() { \
	  name=$$1; log=$(TB_SUITE)/measure-fetch.$$name.log; \
	  ( ulimit -c 0; $(TB_BUILD)/large/Vmln_tb_top +name=$$name +image=$(SW_BUILD)/$$name.hex \
	    +commits=$(SW_BUILD)/$$name.commits +seed=1 +latency=fixed +snoop_rate=0 +snoop_at_release=0 \
	    +policy=off +verilator+seed+1 +verilator+rand+reset+2 ) > $$log 2>&1 || true; \
	  c0=$$(tb_counter $$log b00 1); i0=$$(tb_counter $$log b02 1); c1=$$(tb_counter $$log b00 2); \
	  i1=$$(tb_counter $$log b02 2); \
	  if ! grep -q '^mln_tb: PASS' $$log || [ -z "$$c0" ] || [ -z "$$i0" ] || [ -z "$$c1" ] || [ -z "$$i1" ]; then \
	    echo "$$name failed, see $$log"; return 1; \
	  fi; \
	  awk -v i=$$(( 0x$$i1 - 0x$$i0 )) -v c=$$(( 0x$$c1 - 0x$$c0 )) \
	    'BEGIN { printf "%.3f (%d instructions in %d cycles)", i / c, i, c }'; }

$(TB_SUITE)/measure-fetch.result: $(TB_BUILD)/large/Vmln_tb_top tb-suite-inputs
	@mkdir -p $(TB_SUITE)
	@$(TB_COUNTERS); $(TB_FETCH_IPC); \
	if straight=$$(tb_fetch_ipc fetch_straight) && loop=$$(tb_fetch_ipc fetch_loop); then \
	  echo "PASS measure-fetch: IPC $$straight on straight-line code, $$loop on a loop, no figure required"; \
	else \
	  echo "FAIL measure-fetch: $$straight $$loop"; \
	fi | tee $@

measure-fetch: $(TB_SUITE)/measure-fetch.result
	@grep -q '^PASS' $<

TB_SUITE_RUNS += measure-fetch
TB_SUITE_INPUTS += $(foreach name,fetch_straight fetch_loop,$(SW_BUILD)/$(name).hex $(SW_BUILD)/$(name).commits)

TB_SUITE_RUNS += target-ipc target-mlp target-redirect
TB_SUITE_INPUTS += $(foreach name,kernel_dep_add kernel_dram_loads kernel_mispredict,$(SW_BUILD)/$(name).hex \
                   $(SW_BUILD)/$(name).commits)

# Alone, a target fails on FAIL
target-ipc target-mlp target-redirect: target-%: $(TB_SUITE)/target-%.result
	@grep -q '^PASS' $<

# -----------------------------------------------------------------------------
# Summary: a listed run that fails is a known failure, a listed run that passes is reported for removal
# -----------------------------------------------------------------------------

TB_SUITE_RESULTS := $(TB_SUITE_RUNS:%=$(TB_SUITE)/%.result)

# Results are always made again, so every make test runs every program
.PHONY: tb-suite-inputs
tb-suite-inputs:
	@mkdir -p $(TB_SUITE)
	@rm -f $(TB_SUITE)/*.result
	@$(MAKE) --no-print-directory -k -s -f $(firstword $(MAKEFILE_LIST)) $(sort $(TB_SUITE_INPUTS)) \
	  > $(TB_SUITE)/inputs.log 2>&1 || echo "some programs could not be made, see $(TB_SUITE)/inputs.log"

tb-suite: $(TB_SUITE_RESULTS)
	@passed=0; failed=0; known=0; \
	listed() { grep -v '^#' $(TB_KNOWN_FAILURES) 2>/dev/null | awk '{print $$1}' | grep -qxF "$$1"; }; \
	for run in $(TB_SUITE_RUNS); do \
	  line=$$(cat $(TB_SUITE)/$$run.result); \
	  case "$$line" in \
	    PASS*) passed=$$((passed + 1)); \
	      if listed $$run; then echo "PASS $$run is listed in $(TB_KNOWN_FAILURES) and can be removed"; fi ;; \
	    *) if listed $$run; then known=$$((known + 1)); else failed=$$((failed + 1)); echo "UNEXPECTED $$line"; fi ;; \
	  esac; \
	done; \
	for run in $$(grep -v '^#' $(TB_KNOWN_FAILURES) 2>/dev/null | awk 'NF {print $$1}'); do \
	  case " $(TB_SUITE_RUNS) " in *" $$run "*) ;; *) echo "listed run $$run is not in the suite";; esac; \
	done; \
	echo "known failures: $$known, listed with their reasons in $(TB_KNOWN_FAILURES)"; \
	echo "tb-suite: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Under make test the summary waits for the unit tests, so that its count is the last line printed
ifneq ($(filter test ci all,$(or $(MAKECMDGOALS),all)),)
tb-suite: | $(filter-out tb-suite,$(UNIT_TESTS))
endif

UNIT_TESTS += tb-suite
