# Mullion-CPU make targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DELETE_ON_ERROR:

ROOT := $(abspath .)
BUILD := $(ROOT)/build
JOBS ?= 4

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Verilator's run-time library, compiled once and linked into every model. Each model folder would
# otherwise compile the same six files again, about 20 s of CPU per model.
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
VERILATED_DIR := $(BUILD)/verilated
VERILATED_LIBRARY := $(VERILATED_DIR)/libverilated.a
VERILATED_UNITS := verilated verilated_threads verilated_timing verilated_random verilated_cov verilated_covergroup

VERILATOR_RUNTIME := -MAKEFLAGS VM_GLOBAL_FAST= -MAKEFLAGS VM_GLOBAL_SLOW= -LDFLAGS $(VERILATED_LIBRARY)

# Models are compiled with OPT_FAST=-O1. Verilator's own -Os took about a third more CPU time to
# compile the core model, and that model ran about a tenth slower. A testbench whose CI runs take a
# few seconds is compiled at -O0, which saves more CPU in its build than it costs in its runs.
VERILATOR_CXX := -MAKEFLAGS OPT_FAST=-O1 $(VERILATOR_RUNTIME)
VERILATOR_CXX_UNOPTIMIZED := -MAKEFLAGS OPT_FAST=-O0 $(VERILATOR_RUNTIME)

BUILDS := large small
build_index_large := 0
build_index_small := 1
build_enum_large := mln_pkg::BuildLarge
build_enum_small := mln_pkg::BuildSmall

RTL_FILELIST := rtl/mln_core.f
RTL_SOURCES := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_FILELIST))

.PHONY: all ci lint test elab model synth gls clean

all: ci

# The library is built with the flags of verilated.mk and the defines that every --binary model shares.
# verilated.mk wants the model's own makefile as a prerequisite, so an empty one stands in.
$(VERILATED_LIBRARY): $(VERILATOR_ROOT_DIR)/include/verilated.mk
	mkdir -p $(VERILATED_DIR)
	touch $(VERILATED_DIR)/Vmln_runtime.mk
	$(MAKE) --no-print-directory -s -C $(VERILATED_DIR) -f $< VERILATOR_ROOT=$(VERILATOR_ROOT_DIR) \
	  VM_PREFIX=Vmln_runtime VM_SC=0 VM_TIMING=1 VM_COVERAGE=0 VM_TRACE=0 VM_TRACE_FST=0 VM_TRACE_VCD=0 \
	  VM_TRACE_SAIF=0 VM_VPI=0 VM_USER_CFLAGS=-DVL_TIME_CONTEXT "VM_GLOBAL_FAST=$(VERILATED_UNITS)" \
	  $(VERILATED_UNITS:%=%.o)
	rm -f $@
	ar rcs $@ $(VERILATED_UNITS:%=$(VERILATED_DIR)/%.o)

# ---------------------------------------------------------------------------
# lint: Verilator -Wall and slang on each build
# ---------------------------------------------------------------------------

LINT_TARGETS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b)) \
  lint-verilator-fpu lint-slang-fpu

lint: $(LINT_TARGETS)

lint-verilator-%: $(RTL_SOURCES) rtl/lint/verilator.vlt
	$(VERILATOR) --lint-only -Wall --assert --top-module mln_core \
	  -GBuild=$(build_index_$*) rtl/lint/verilator.vlt -f $(RTL_FILELIST)

lint-slang-%: $(RTL_SOURCES)
	$(SLANG) --top mln_core -G "Build=$(build_enum_$*)" -f $(RTL_FILELIST) \
	  --error-limit=0 -Werror

# ---------------------------------------------------------------------------
# elab: Yosys reads the whole design and checks the netlist
# ---------------------------------------------------------------------------

elab: $(foreach b,$(BUILDS),elab-$(b)) elab-fpu

elab-%: $(RTL_SOURCES) syn/elab.tcl
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp MLN_BUILD="$(build_enum_$*)" MLN_FILELIST=$(RTL_FILELIST) \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# The FPU is also linted and elaborated as its own top
include rtl/fpu/fpu.mk

# ---------------------------------------------------------------------------
# test: unit smoke tests, top-level programs and target measurements
# ---------------------------------------------------------------------------

UNIT_TESTS :=
include dv/cov/cov.mk
include $(wildcard dv/unit/*/unit.mk)
include dv/sw/sw.mk
include dv/gen/gen.mk
include dv/tb/tb.mk
include dv/tb/regress.mk
include dv/mutants/mutants.mk
include dv/mc/mc.mk

test: $(UNIT_TESTS)
test: mc-suite

# make -j starts prerequisites in the order given. The models that the most
# runs wait for go first, then the mutant rows (longest first), and the many
# short top-level runs fill the slots at the end.
CI_FIRST := $(TB_BUILD)/large/Vmln_tb_top $(TB_BUILD)/small/Vmln_tb_top mc-suite-inputs \
            $(MUTANT_IDS:%=$(MUTANT_RESULTS)/%.result)

ci: $(CI_FIRST) formal lint test elab mutants

# ---------------------------------------------------------------------------
# model: Murphi protocol models, outside CI
# ---------------------------------------------------------------------------

include dv/model/model.mk
include dv/formal/formal.mk

# ---------------------------------------------------------------------------
# synth: full-size synthesis on ASAP7, outside CI
# ---------------------------------------------------------------------------

include syn/syn.mk

# ---------------------------------------------------------------------------
# gls: the synthesized netlist in Icarus, outside CI
# ---------------------------------------------------------------------------

include dv/gls/gls.mk

clean:
	rm -rf $(BUILD)
