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

# One compiler cache for every Verilator model of the tree and of the mutant
# copies (empty for none). Paths are hashed relative to the tree, so a copy
# finds the objects of the tree's own build of the same model.
VERILATOR_CCACHE ?= $(BUILD)/ccache
export VERILATOR_CCACHE := $(abspath $(VERILATOR_CCACHE))
ifneq ($(and $(VERILATOR_CCACHE),$(shell command -v ccache)),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(VERILATOR_CCACHE))
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE ?= 8G
endif

# Every model is compiled at -O1. Verilator's own -Os took about a third more
# CPU time to compile the core model, and that model ran about a tenth slower.
VERILATOR_CXX := -MAKEFLAGS OPT_FAST=-O1

# Verilator compiles a model as one C++ unit per build job, and then a one-line
# change recompiles half of it. The models that the mutant rows build keep one
# unit per output file, so that a row recompiles only the files it changes.
VERILATOR_UNGROUPED := --output-groups 0

BUILDS := large small
build_index_large := 0
build_index_small := 1
build_enum_large := mln_pkg::BuildLarge
build_enum_small := mln_pkg::BuildSmall

RTL_FILELIST := rtl/mln_core.f
RTL_SOURCES := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_FILELIST))

.PHONY: all ci lint test elab model synth gls clean

all: ci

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
