# OpenROAD flow configuration of mln_core on ASAP7

MLN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MLN_FILELIST ?= $(MLN_ROOT)/rtl/mln_core.f

# MLN_UNIT picks one layout unit (for example biu). Without it the whole core
# is the design, which is what make synth reads. A unit is module mln_<unit>
# unless listed below, and <unit>_top is the top level of a unit whose
# sub-units are laid out alone (see SYNTH_BLACKBOXES below).
mln_design_exu_multiplier = mln_multiplier
mln_design_exu_divider = mln_divider
mln_design_regstate_int_control = mln_regstate_control
mln_design_regstate_int_slice = mln_regstate_slice
mln_design_regstate_fp_control = mln_regstate_control
mln_design_regstate_fp_slice = mln_regstate_slice
MLN_SPLIT_UNIT = $(patsubst %_top,%,$(filter %_top,$(MLN_UNIT)))

export DESIGN_NAME = $(if $(MLN_UNIT),$(or $(mln_design_$(MLN_UNIT)),mln_$(patsubst %_top,%,$(MLN_UNIT))),mln_core)
export DESIGN_NICKNAME = $(if $(MLN_UNIT),mln_$(MLN_UNIT),mln_core)
export PLATFORM = asap7

# Sources
export VERILOG_FILES = $(addprefix $(MLN_ROOT)/,$(filter %.sv,$(shell cat $(MLN_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(addprefix $(MLN_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(shell cat $(MLN_FILELIST)))))
export VERILOG_DEFINES = -D SYNTHESIS -D MLN_ASAP7_MACROS
# A unit takes its default configuration, which is the large build, and the
# parameters listed here where the core gives it others than its module's
# defaults. The four slices of a register state are alike, so one layout of
# regstate_int_slice or regstate_fp_slice serves all four.
mln_params_exu_divider = TagWidth 5
mln_params_regstate_fp = NumReadPorts 3 NumWritePorts 1
mln_params_regstate_fp_control = HasZero 0 NumReadPorts 3 NumWritePorts 1
mln_params_regstate_fp_slice = HasZero 0 NumReadPorts 3 NumWritePorts 1
ifeq ($(MLN_UNIT),)
export VERILOG_TOP_PARAMS = Build $(or $(MLN_BUILD),mln_pkg::BuildLarge)
else
export VERILOG_TOP_PARAMS = $(mln_params_$(MLN_UNIT))
endif
export SDC_FILE = $(MLN_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# ABC maps with its area script and the clock as delay target. The speed
# script had not finished mapping the LSU after 35 minutes.
export ABC_AREA = 1

# The units keep their own hierarchy so that cells, area and paths can be
# reported per unit and each unit can later be laid out alone.
MLN_UNITS = fetch icache decode issue exu regstate_int regstate_fp fpu spec lsu mmu priv biu
# The MMU, the LSU, the I-cache, the FPU, the issue stage and the integer
# execution unit are laid out as sub-units, each placed and routed alone, and
# each register state as its control part and four bit slices.
MLN_REGSTATE_PARTS = control slice0 slice1 slice2 slice3
MLN_SUBUNITS = mmu/dtlb mmu/l2tlb mmu/walker mmu/walk_cache \
  lsu/pipe lsu/pmp lsu/sq lsu/sq_data lsu/mshr lsu/dcache lsu/marks lsu/seq \
  icache/pmp fpu/fma_front fpu/fma_back fpu/divsqrt fpu/to_int \
  issue/fp issue/retire issue/operands \
  exu/multiplier exu/divider \
  $(foreach unit,regstate_int regstate_fp,$(addprefix $(unit)/,$(MLN_REGSTATE_PARTS)))

# Module of a sub-unit as the slang frontend names it. mmu/dtlb is mln_mmu_dtlb
# at u_mmu.u_dtlb, lsu/pmp is mln_pmp at u_lsu.u_pmp, and regstate_int/slice0 is
# mln_regstate_slice at u_regstate_int.u_regstate.gen_slice[0].u_slice. The
# second argument is set when the unit is synthesized alone, which drops the
# mln_core level.
mln_module_lsu/pmp = mln_pmp
mln_module_icache/pmp = mln_pmp
mln_module_exu/multiplier = mln_multiplier
mln_module_exu/divider = mln_divider
mln_subunit_unit = $(firstword $(subst /, ,$(1)))
mln_subunit_part = $(lastword $(subst /, ,$(1)))
mln_regstate_path = u_regstate.$(if $(filter control,$(1)),u_control,gen_slice[$(patsubst slice%,%,$(1))].u_slice)
mln_subunit_name = $(or $(mln_module_$(1)),$(if $(filter regstate_%,$(1)),mln_regstate_$(if $(filter control,$(call mln_subunit_part,$(1))),control,slice),mln_$(subst /,_,$(1))))
mln_subunit_path = $(if $(filter regstate_%,$(1)),$(call mln_regstate_path,$(call mln_subunit_part,$(1))),u_$(call mln_subunit_part,$(1)))
mln_subunit_top = $(if $(2),mln_$(call mln_subunit_unit,$(1)),mln_core.u_$(call mln_subunit_unit,$(1)))
mln_subunit_module = $(call mln_subunit_name,$(1))$$$(call mln_subunit_top,$(1),$(2)).$(call mln_subunit_path,$(1))

# Layout units as <unit>=<instance> for make budgets. The PMP checkers share
# one layout, and so do the four slices of a register state.
mln_subunit_budget = $(if $(filter %/pmp,$(1)),pmp,$(call mln_subunit_unit,$(1))_$(patsubst slice%,slice,$(call mln_subunit_part,$(1))))
MLN_BUDGET_UNITS = $(foreach unit,$(MLN_UNITS),$(unit)=u_$(unit)) \
  $(foreach subunit,$(MLN_SUBUNITS),$(call mln_subunit_budget,$(subunit))=u_$(call mln_subunit_unit,$(subunit))/$(call mln_subunit_path,$(subunit)))

# The SDC reads the port budgets of unit MLN_UNIT from MLN_BUDGETS
export MLN_UNIT
export MLN_BUDGETS = $(MLN_ROOT)/syn/unit_budgets.tcl

ifeq ($(MLN_UNIT),)
export SYNTH_KEEP_MODULES = $(foreach unit,$(MLN_UNITS),mln_$(unit)$$mln_core.u_$(unit)) \
  $(foreach subunit,$(MLN_SUBUNITS),$(call mln_subunit_module,$(subunit)))
else ifeq ($(MLN_SPLIT_UNIT),)
# A unit synthesized alone keeps its sub-units too, so that they can be counted
export SYNTH_KEEP_MODULES = $(foreach subunit,$(filter $(MLN_UNIT)/%,$(MLN_SUBUNITS)), \
  $(call mln_subunit_module,$(subunit),alone))
else
# The top level of a split unit leaves its sub-units as black boxes
export SYNTH_BLACKBOXES = $(sort $(foreach subunit,$(filter $(MLN_SPLIT_UNIT)/%,$(MLN_SUBUNITS)), \
  $(call mln_subunit_name,$(subunit))))
export SYNTH_CANONICALIZE_TCL = $(MLN_ROOT)/syn/blackbox.tcl
endif

# An empty map keeps the parallel-prefix adders from synthesis instead of
# rebuilding them from the platform's full-adder cells.
export ADDER_MAP_FILE =

# RAM macros
MLN_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
  fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MLN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MLN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macros have one Liberty view, which is used at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Top level of a split unit in layout
# make pnr places the sub-units as macros from the abstracts (LEF, and Liberty
# per corner) that make abstract wrote from their routed layouts in the same
# PNR_DIR. Synthesis leaves them as black boxes and needs no abstract.
ifneq ($(MLN_SPLIT_UNIT),)
mln_subunit_layout = $(if $(filter %/pmp,$(1)),pmp,$(subst /,_,$(1)))
MLN_ABSTRACTS = $(foreach subunit,$(filter $(MLN_SPLIT_UNIT)/%,$(MLN_SUBUNITS)), \
  $(WORK_HOME)/results/$(PLATFORM)/mln_$(call mln_subunit_layout,$(subunit))/base/$(call mln_subunit_name,$(subunit)))
ifeq ($(MLN_ABSTRACT_MACROS),1)
export ADDITIONAL_LEFS += $(addsuffix .lef,$(MLN_ABSTRACTS))
export WC_LIB_FILES += $(addsuffix _WC.lib,$(MLN_ABSTRACTS))
export BC_LIB_FILES += $(addsuffix _BC.lib,$(MLN_ABSTRACTS))
endif
endif
