# Multi-core testbench, run from the repository root
#
#   make mc-build                                  large and small tops with three cores each
#   make mc-suite                                  every program under every policy of each build, fixed seeds
#   make mc-run MC_NAME=mc_lock MC_POLICY=off      one run (MC_CORE, MC_SEED, MC_LATENCY, MC_ARGS optional)
#   make mc-selftest                               faults injected at core 1's port, each caught by its check (also in mc-suite)

ifndef SW_CASES_DIR
include dv/sw/sw.mk
endif

BUILD           ?= build
MC_DIR          := dv/mc
MC_BUILD        := $(BUILD)/mc
MC_SUITE        := $(MC_BUILD)/suite
MC_SW_BUILD     := $(MC_BUILD)/sw
MC_CASES_DIR    := $(SW_CASES_DIR)/mc
MC_VERILATOR    ?= verilator
MC_JOBS         ?= 2
MC_CORES        := 3
MC_RUN_SECONDS  ?= 600
MC_TB_DIR       := dv/tb
MC_RTL_FILELIST := rtl/mln_core.f
MC_RTL_DEPS     := $(MC_RTL_FILELIST) $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(MC_RTL_FILELIST) 2>/dev/null) \
                   $(wildcard rtl/common/*.svh)
MC_SOURCES      := $(MC_TB_DIR)/mln_tb_core_if.sv $(MC_TB_DIR)/mln_tb_pkg.sv $(MC_TB_DIR)/mln_tb_axi_assert.sv \
                   $(MC_DIR)/mln_mc_pkg.sv $(MC_DIR)/mln_mc_top.sv
MC_HEADERS      := $(wildcard $(MC_TB_DIR)/*.svh $(MC_DIR)/*.svh)
MC_FLAGS        := --binary --assert --timing -O2 -j $(MC_JOBS) $(VERILATOR_CXX) --x-initial unique --x-assign unique \
                   --timescale 1ns/10ps -I$(MC_TB_DIR) -I$(MC_DIR) -Irtl/common
MC_KNOWN_FAILURES := dv/tb/known_failures.txt

mc_build_index_large := 0
mc_build_index_small := 1
mc_policy_index_off := 0
mc_policy_index_exclusive := 1
mc_policy_index_simultaneous := 2
MC_POLICIES := off exclusive simultaneous

MC_NAMES := $(sort $(basename $(notdir $(wildcard $(MC_CASES_DIR)/*.S))))
MC_KIT   := $(SW_KIT) $(wildcard $(MC_CASES_DIR)/*.h) sw/include/mln_csr.h

# -----------------------------------------------------------------------------
# Programs: hart count, sizes given to the assembler, and the words RAM holds at the end
# -----------------------------------------------------------------------------

mc_hex = $(shell printf '%x' $$(( $(1) )))

# Pair i loads 0x1000 + i from X and 0x2000 + i from Y
MC_DEADLOCK_PAIRS := 32
mc_cores_mc_deadlock   := 2
mc_defines_mc_deadlock := -DPAIRS=$(MC_DEADLOCK_PAIRS)
mc_deadlock_sum        := $(call mc_hex,$(MC_DEADLOCK_PAIRS) * 0x3000 + $(MC_DEADLOCK_PAIRS) * ($(MC_DEADLOCK_PAIRS) - 1))
mc_expect_mc_deadlock  := 80100080:$(mc_deadlock_sum),801000c0:$(mc_deadlock_sum)

MC_LOCK_ROUNDS := 40
mc_cores_mc_lock   := 3
mc_defines_mc_lock := -DROUNDS=$(MC_LOCK_ROUNDS) -DHARTS=3
mc_lock_count      := $(call mc_hex,3 * $(MC_LOCK_ROUNDS))
mc_expect_mc_lock  := 80100200:0,80100208:$(mc_lock_count),80100240:$(mc_lock_count),80100280:$(mc_lock_count)

# Round r writes (r << 16) + w into words 0 to 31 of the block
MC_HANDOFF_ROUNDS := 24
mc_cores_mc_handoff   := 2
mc_defines_mc_handoff := -DROUNDS=$(MC_HANDOFF_ROUNDS)
mc_handoff_sum        := $(call mc_hex,32 * ($(MC_HANDOFF_ROUNDS) * ($(MC_HANDOFF_ROUNDS) + 1) / 2) * 65536 \
                           + $(MC_HANDOFF_ROUNDS) * 496)
mc_expect_mc_handoff  := 80100200:$(call mc_hex,$(MC_HANDOFF_ROUNDS)),80100240:$(call mc_hex,$(MC_HANDOFF_ROUNDS)),801000c0:$(mc_handoff_sum)

.PHONY: mc-build mc-programs mc-run mc-selftest mc-suite mc-suite-inputs
.SECONDARY: $(foreach name,$(MC_NAMES),$(foreach policy,$(MC_POLICIES),$(MC_SW_BUILD)/$(name).$(policy).elf \
              $(MC_SW_BUILD)/$(name).$(policy).bin))

$(MC_SW_BUILD):
	mkdir -p $@

# One image per program and policy: the program writes mlnspec itself
define mc_program
$(MC_SW_BUILD)/$(1).$(2).elf: $(MC_CASES_DIR)/$(1).S $(MC_KIT) | $(MC_SW_BUILD)
	$(RISCV_CC) $(SW_CFLAGS) -Isw/include -I$(MC_CASES_DIR) -DMC_POLICY=$(mc_policy_index_$(2)) $(mc_defines_$(1)) \
	  $(SW_LDFLAGS) -o $$@ $(SW_DIR)/crt0.S $$<
endef
$(foreach name,$(MC_NAMES),$(foreach policy,$(MC_POLICIES),$(eval $(call mc_program,$(name),$(policy)))))

$(MC_SW_BUILD)/%.bin: $(MC_SW_BUILD)/%.elf
	$(RISCV_OBJCOPY) -O binary $< $@

$(MC_SW_BUILD)/%.hex: $(MC_SW_BUILD)/%.bin
	$(MLN_PYTHON) $(SW_REF_DIR)/bin2hex.py $< $@

mc-programs: $(foreach name,$(MC_NAMES),$(foreach policy,$(MC_POLICIES),$(MC_SW_BUILD)/$(name).$(policy).hex))

# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------

mc-build: $(MC_BUILD)/large/Vmln_mc_top $(MC_BUILD)/small/Vmln_mc_top

$(MC_BUILD)/%/Vmln_mc_top: $(MC_SOURCES) $(MC_HEADERS) $(MC_RTL_DEPS) | $(VERILATED_LIBRARY)
	mkdir -p $(MC_BUILD)/$*
	rm -f $@
	$(MC_VERILATOR) $(MC_FLAGS) -GBuild=$(mc_build_index_$*) -GNumCores=$(MC_CORES) -f $(MC_RTL_FILELIST) \
	  $(MC_SOURCES) --top-module mln_mc_top -Mdir $(MC_BUILD)/$* -o Vmln_mc_top > $(MC_BUILD)/$*.build.log 2>&1 \
	  || { tail -20 $(MC_BUILD)/$*.build.log; exit 1; }

# -----------------------------------------------------------------------------
# Runs: label, core, program, policy, seed, latency, plusargs. A run prints one PASS or FAIL line.
# -----------------------------------------------------------------------------

MC_RUN_CASE = mc_run_case() { \
	  label=$$1; core=$$2; name=$$3; policy=$$4; seed=$$5; latency=$$6; cores=$$7; expect=$$8; shift 8; \
	  log=$(MC_SUITE)/$$label.log; model=$(MC_BUILD)/$$core/Vmln_mc_top; image=$(MC_SW_BUILD)/$$name.$$policy.hex; \
	  mkdir -p $(MC_SUITE); \
	  if [ ! -x $$model ]; then echo "FAIL $$label: model $$model could not be built, see $(MC_BUILD)/$$core.build.log"; return 1; fi; \
	  if [ ! -f $$image ]; then echo "FAIL $$label: program $$image could not be built, see $(MC_SUITE)/inputs.log"; return 1; fi; \
	  status=0; \
	  ( ulimit -c 0; timeout $(MC_RUN_SECONDS) $$model +name=$$name +image=$$image +policy=$$policy +seed=$$seed \
	    +latency=$$latency +cores=$$cores +expect=$$expect +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" ) \
	    > $$log 2>&1 || status=$$?; \
	  if grep -q '^mln_mc: PASS' $$log; then echo "PASS $$label"; return 0; fi; \
	  reason=$$(grep -m1 -E '^mln_mc: first error|%Error' $$log | sed 's/^mln_mc: first error //'); \
	  if [ $$status -eq 124 ]; then reason="no verdict within $(MC_RUN_SECONDS) s"; fi; \
	  echo "FAIL $$label: $${reason:-no verdict (exit $$status)}, see $$log"; return 1; }

MC_NAME    ?= mc_lock
MC_POLICY  ?= off
MC_CORE    ?= large
MC_SEED    ?= 1
MC_LATENCY ?= random
MC_ARGS    ?=

mc-run: $(MC_BUILD)/$(MC_CORE)/Vmln_mc_top $(MC_SW_BUILD)/$(MC_NAME).$(MC_POLICY).hex
	@$(MC_RUN_CASE); mc_run_case $(MC_NAME).$(MC_CORE).$(MC_POLICY).$(MC_LATENCY).s$(MC_SEED) $(MC_CORE) $(MC_NAME) \
	  $(MC_POLICY) $(MC_SEED) $(MC_LATENCY) $(mc_cores_$(MC_NAME)) $(mc_expect_$(MC_NAME)) $(MC_ARGS)

# -----------------------------------------------------------------------------
# Suite of make test
# -----------------------------------------------------------------------------

MC_SUITE_RUNS :=

define mc_suite_run
MC_SUITE_RUNS += $(1)
$(MC_SUITE)/$(1).result: mc-suite-inputs
	@$$(MC_RUN_CASE); mc_run_case $(1) $(2) $(3) $(4) $(5) $(6) $(mc_cores_$(3)) $(mc_expect_$(3)) $(7) \
	  | tee $$@ || true
endef

# Large build under each policy, small build under the two it has; fixed latency once per program
$(foreach name,$(MC_NAMES),\
  $(eval $(call mc_suite_run,$(name).large.off.fixed.s1,large,$(name),off,1,fixed,))\
  $(eval $(call mc_suite_run,$(name).large.exclusive.random.s2,large,$(name),exclusive,2,random,))\
  $(eval $(call mc_suite_run,$(name).large.simultaneous.random.s3,large,$(name),simultaneous,3,random,))\
  $(eval $(call mc_suite_run,$(name).small.off.random.s4,small,$(name),off,4,random,))\
  $(eval $(call mc_suite_run,$(name).small.exclusive.random.s5,small,$(name),exclusive,5,random,)))

# The lock at fixed latency, where a younger epoch kept losing the lock line to the other cores' spins
$(eval $(call mc_suite_run,mc_lock.large.exclusive.fixed.s2,large,mc_lock,exclusive,2,fixed,))

# Snoops on behalf of another agent, to lines the cores hold
$(eval $(call mc_suite_run,mc_lock.large.off.snoops.s6,large,mc_lock,off,6,random,+snoop_rate=20))
$(eval $(call mc_suite_run,mc_handoff.large.exclusive.snoops.s7,large,mc_handoff,exclusive,7,random,+snoop_rate=20))

# -----------------------------------------------------------------------------
# Self-test: each injected fault must fail the run with the check named
# -----------------------------------------------------------------------------

MC_SELFTEST_RUNS :=

MC_SELFTEST_RUN = mc_selftest_run() { \
	  fault=$$1; expect=$$2; label=selftest.$$fault; log=$(MC_SUITE)/$$label.log; \
	  model=$(MC_BUILD)/large/Vmln_mc_top; image=$(MC_SW_BUILD)/mc_handoff.off.hex; \
	  mkdir -p $(MC_SUITE); \
	  if [ ! -x $$model ]; then echo "FAIL $$label: model $$model could not be built, see $(MC_BUILD)/large.build.log"; return 1; fi; \
	  if [ ! -f $$image ]; then echo "FAIL $$label: program $$image could not be built, see $(MC_SUITE)/inputs.log"; return 1; fi; \
	  ( ulimit -c 0; timeout $(MC_RUN_SECONDS) $$model +name=mc_handoff +image=$$image +policy=off +seed=1 \
	    +latency=random +cores=2 +timeout=200000 +inject=$$fault +verilator+seed+1 +verilator+rand+reset+2 ) \
	    > $$log 2>&1 || true; \
	  if ! grep -q '^mln_mc: PASS' $$log && grep '^mln_mc: first error' $$log | grep -Eq "$$expect"; then \
	    echo "PASS $$label"; return 0; fi; \
	  echo "FAIL $$label: not caught by the check '$$expect', see $$log"; return 1; }

define mc_selftest_case
MC_SUITE_RUNS += selftest.$(1)
MC_SELFTEST_RUNS += selftest.$(1)
$(MC_SUITE)/selftest.$(1).result: mc-suite-inputs
	@$$(MC_SELFTEST_RUN); mc_selftest_run $(1) '$(2)' | tee $$@ || true
endef

$(eval $(call mc_selftest_case,writeback_data,where the committed value is))
$(eval $(call mc_selftest_case,double_ack,acknowledge with no snoop outstanding))
$(eval $(call mc_selftest_case,lost_ack,not acknowledged after))
$(eval $(call mc_selftest_case,stale_drain,is not the oldest committed store))
$(eval $(call mc_selftest_case,no_snoop,granted while))

mc-selftest: $(MC_SELFTEST_RUNS:%=$(MC_SUITE)/%.result)
	@passed=$$(cat $^ | grep -c '^PASS' || true); failed=$$(cat $^ | grep -vc '^PASS' || true); \
	echo "mc-selftest: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Models and programs are made once; a run whose input is missing fails with that reason
mc-suite-inputs:
	@mkdir -p $(MC_SUITE)
	@rm -f $(MC_SUITE)/*.result
	@$(MAKE) --no-print-directory -k -s -f $(firstword $(MAKEFILE_LIST)) BUILD=$(BUILD) mc-build mc-programs \
	  > $(MC_SUITE)/inputs.log 2>&1 || echo "some models or programs could not be made, see $(MC_SUITE)/inputs.log"

mc-suite: $(MC_SUITE_RUNS:%=$(MC_SUITE)/%.result)
	@$(MLN_PYTHON) $(MC_TB_DIR)/mln_tb_known.py $(MC_KNOWN_FAILURES) $(MC_SUITE) mc-suite $(MC_SUITE_RUNS)
