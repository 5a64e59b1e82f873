# Top-level testbench, run from the repository root
#
#   make tb-build                         both Verilator models of the core with the testbench
#   make tb-selftest                      AXI model and bus checks against a traffic generator
#   make tb-run NAME=smoke SEED=1         one program under every policy of the build (CORE, POLICY, LATENCY,
#                                         SNOOP_RATE, TB_ARGS, TB_PROGRAMS optional)
#   make tb-regress                       the listed programs on fixed seeds
#   make tb-suite, make tb-sweep          the suite of make test and the wider sweep (regress.mk)

ifndef SW_CASES_DIR
include dv/sw/sw.mk
endif

TB_DIR          := dv/tb
TB_BUILD        ?= build/tb
TB_VERILATOR    ?= verilator
TB_JOBS         ?= 2
TB_RTL_FILELIST ?= rtl/mln_core.f
TB_RTL_DEPS     := $(TB_RTL_FILELIST) $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(TB_RTL_FILELIST) 2>/dev/null) \
                   $(wildcard rtl/common/*.svh)
TB_CLASSES      := $(TB_DIR)/mln_tb_core_if.sv $(TB_DIR)/mln_tb_pkg.sv $(TB_DIR)/mln_tb_axi_assert.sv
TB_HEADERS      := $(wildcard $(TB_DIR)/*.svh)
TB_FLAGS        := --binary --assert --timing -O2 -j $(TB_JOBS) --x-initial unique --x-assign unique \
                   --timescale 1ns/10ps -I$(TB_DIR) -Irtl/common
TB_FLAGS        += $(VERILATOR_CXX)
TB_SELFTEST     := $(TB_BUILD)/selftest/Vmln_tb_axi_selftest
TB_COVER        := $(TB_DIR)/mln_tb_cover.py
# Coverage build of the core models: line coverage of rtl/ and the cover points bound in from the testbench
TB_COVER_BINDS  := $(wildcard $(TB_DIR)/mln_tb_cover_*.sv)
TB_COVERAGE     := --coverage-user $(if $(filter 1,$(COVERAGE)),--coverage-line dv/cov/coverage.vlt)

tb_build_index_large := 0
tb_build_index_small := 1

# Speculation policies of each build; the small build has no simultaneous policy
TB_POLICIES_large := off exclusive simultaneous
TB_POLICIES_small := off exclusive

NAME       ?= smoke
SEED       ?= 1
CORE       ?= large
LATENCY    ?= fixed
SNOOP_RATE ?= 0
TB_ARGS    ?=
TB_PROGRAMS ?= $(SW_BUILD)

# Self-checking and debug programs have no reference log
TB_SELFCHECK_BUILD := $(TB_BUILD)/selfcheck
TB_DEBUG_BUILD     := $(TB_BUILD)/debug

tb_run_commits = $(if $(filter $(TB_SELFCHECK_BUILD) $(TB_DEBUG_BUILD),$(1)),none,$(1)/$(2).commits)
tb_run_inputs = $(1)/$(2).hex $(if $(filter $(TB_SELFCHECK_BUILD) $(TB_DEBUG_BUILD),$(1)),,$(1)/$(2).commits)

.PHONY: tb-build tb-selftest tb-run tb-regress

UNIT_TESTS += tb-selftest

tb-build: $(TB_BUILD)/large/Vmln_tb_top $(TB_BUILD)/small/Vmln_tb_top

$(TB_BUILD)/%/Vmln_tb_top: $(TB_CLASSES) $(TB_HEADERS) $(TB_DIR)/mln_tb_top.sv $(TB_RTL_DEPS) $(TB_COVER_BINDS) dv/cov/coverage.vlt \
                           | $(VERILATED_LIBRARY)
	mkdir -p $(TB_BUILD)/$*
	$(TB_VERILATOR) $(TB_FLAGS) $(TB_COVERAGE) -GBuild=$(tb_build_index_$*) -f $(TB_RTL_FILELIST) $(TB_CLASSES) \
	  $(TB_DIR)/mln_tb_top.sv $(TB_COVER_BINDS) --top-module mln_tb_top -Mdir $(TB_BUILD)/$* -o Vmln_tb_top

$(TB_SELFTEST): $(TB_CLASSES) $(TB_HEADERS) $(TB_DIR)/mln_tb_axi_selftest.sv rtl/pkg/mln_pkg.sv \
                | $(VERILATED_LIBRARY)
	mkdir -p $(TB_BUILD)/selftest
	$(TB_VERILATOR) $(TB_FLAGS) rtl/pkg/mln_pkg.sv $(TB_CLASSES) $(TB_DIR)/mln_tb_axi_selftest.sv \
	  --top-module mln_tb_axi_selftest -Mdir $(TB_BUILD)/selftest -o Vmln_tb_axi_selftest

# A run passes only on its PASS line; core dumps are off because a failing run aborts
TB_RUN_CASE = tb_run_case() { \
	  label=$$1; core=$$2; name=$$3; seed=$$4; latency=$$5; snoops=$$6; policy=$$7; shift 7; \
	  log=$(TB_BUILD)/runs/$$label.log; cover=$(TB_BUILD)/runs/$$label.cover; rm -f $$cover; \
	  ( ulimit -c 0; $(TB_BUILD)/$$core/Vmln_tb_top +name=$$name +image=$(TB_PROGRAMS)/$$name.hex \
	    +commits=$(call tb_run_commits,$(TB_PROGRAMS),$$name) +seed=$$seed +latency=$$latency +snoop_rate=$$snoops \
	    +policy=$$policy +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+coverage+file+$$cover \
	    "$$@" ) > $$log 2>&1 || true; \
	  if grep -q '^mln_tb: PASS' $$log; then \
	    if missed=$$($(MLN_PYTHON) $(TB_COVER) $$cover $$log "$$@"); then echo "PASS $$label"; return 0; fi; \
	    echo "FAIL $$label: $$missed"; echo "     see $$log"; return 1; fi; \
	  echo "FAIL $$label: $$(grep -m1 -E '^mln_tb: first error|%Error' $$log | sed 's/^mln_tb: first error: //')"; \
	  echo "     see $$log"; return 1; }

tb-run: $(TB_BUILD)/$(CORE)/Vmln_tb_top $(call tb_run_inputs,$(TB_PROGRAMS),$(NAME))
	@mkdir -p $(TB_BUILD)/runs
	@$(TB_RUN_CASE); failed=0; \
	for policy in $(or $(POLICY),$(TB_POLICIES_$(CORE))); do \
	  tb_run_case $(NAME).$(CORE).$$policy.$(LATENCY).s$(SEED) $(CORE) $(NAME) $(SEED) $(LATENCY) $(SNOOP_RATE) \
	    $$policy $(TB_ARGS) || failed=1; \
	done; \
	test $$failed -eq 0

# Every program: fixed latency, random latency without and with snoops, and the small build; some also
# reset in traffic
TB_REGRESS_CASES       ?= $(SW_NAMES)
TB_REGRESS_RESET_CASES ?= smoke io_uncached ldst_forward lrsc_amo

tb-regress: $(TB_BUILD)/large/Vmln_tb_top $(TB_BUILD)/small/Vmln_tb_top \
            $(TB_REGRESS_CASES:%=$(TB_PROGRAMS)/%.hex) $(TB_REGRESS_CASES:%=$(TB_PROGRAMS)/%.commits)
	@mkdir -p $(TB_BUILD)/runs
	@$(TB_RUN_CASE); passed=0; failed=0; \
	count() { if "$$@"; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; }; \
	for policy in $(TB_POLICIES_large); do \
	  for name in $(TB_REGRESS_CASES); do \
	    count tb_run_case $$name.large.$$policy.fixed.s1 large $$name 1 fixed 0 $$policy; \
	    count tb_run_case $$name.large.$$policy.random.s2 large $$name 2 random 0 $$policy; \
	    count tb_run_case $$name.large.$$policy.snoop.s3 large $$name 3 random 20 $$policy; \
	    case " $(TB_POLICIES_small) " in *" $$policy "*) \
	      count tb_run_case $$name.small.$$policy.fixed.s1 small $$name 1 fixed 0 $$policy;; esac; \
	  done; \
	  for name in $(TB_REGRESS_RESET_CASES); do \
	    count tb_run_case $$name.large.$$policy.reset.s4 large $$name 4 random 20 $$policy +reset_at=700; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Clean runs in each mode, then faults injected into the traffic, each of which must be caught
tb-selftest: $(TB_SELFTEST)
	@mkdir -p $(TB_BUILD)/selftest/runs
	@passed=0; failed=0; \
	check() { \
	  name=$$1; expect=$$2; shift 2; log=$(TB_BUILD)/selftest/runs/$$name.log; \
	  ( ulimit -c 0; $(TB_SELFTEST) "$$@" ) > $$log 2>&1 || true; \
	  if [ "$$expect" = pass ]; then grep -q '^mln_tb: PASS' $$log && ok=1 || ok=0; \
	  else ! grep -q '^mln_tb: PASS' $$log && grep -Eq "$$expect" $$log && ok=1 || ok=0; fi; \
	  if [ $$ok = 1 ]; then passed=$$((passed + 1)); echo "PASS selftest $$name"; \
	  else failed=$$((failed + 1)); echo "FAIL selftest $$name (expected $$expect): see $$log"; fi; }; \
	check fixed pass +seed=1 +latency=fixed; \
	check random_snoops pass +seed=2 +latency=random +snoop_rate=50; \
	check interleave_bad_line pass +seed=3 +latency=random +snoop_rate=100 +interleave=1 +bad_lines=80001000; \
	check fixed_reset pass +seed=4 +latency=fixed +snoop_rate=30 +reset_at=3000; \
	check random_reset pass +seed=5 +latency=random +snoop_rate=200 +snoop_depth=3 +reset_at=7000 \
	  +bad_lines=80100040,80000000; \
	check read_id_reuse 'read ID [0-9]+ reused' +seed=7 +inject=read_id_reuse; \
	check burst_shape 'AR burst shape|ar_shape' +seed=7 +inject=burst_shape; \
	check valid_drop 'ar_channel_held' +seed=7 +latency=random +inject=valid_drop; \
	check lost_store 'not the oldest committed store|never drained' +seed=7 +inject=lost_store; \
	check uncommitted_data 'where the committed value is' +seed=7 +inject=uncommitted_data; \
	check double_ack 'acknowledge with no snoop outstanding' +seed=7 +snoop_rate=100 +inject=double_ack; \
	check ack_before_b 'acknowledged before the B response' +seed=7 +snoop_rate=100 +inject=ack_before_b; \
	check writeback_overflow 'more than 4 write-backs' +seed=7 +inject=writeback_overflow; \
	check reset_valid 'reset_quiet' +seed=7 +reset_at=2000 +inject=reset_valid; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
