# make synth: full-size synthesis of mln_core with the OpenROAD flow

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_DIR ?= $(SYN_ROOT)/build/syn
SYN_JOBS ?= 2
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta

SYN_RESULTS := $(SYN_DIR)/results/asap7/mln_core/base
SYN_REPORT := $(SYN_DIR)/mln_core_synth.txt
SYN_DETAIL := $(SYN_DIR)/mln_core_paths.txt
SYN_UNITS := u_fetch u_icache u_decode u_issue u_exu u_regstate_int u_regstate_fp u_fpu u_spec u_lsu u_mmu u_priv u_biu

# Yosys's abc hangs when TMPDIR is long, so the flow runs with /tmp.
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk WORK_HOME=$(SYN_DIR) NUM_CORES=$(SYN_JOBS)

SYN_SECTIONS := "Cells and area per unit" "Cells per sub-unit" "Macros" "Setup summary per unit" \
  $(foreach unit,$(SYN_UNITS) mln_core,"Worst setup paths: $(unit)") "Worst setup paths from inputs"

include $(SYN_ROOT)/syn/pnr.mk

.PHONY: synth budgets

synth:
	mkdir -p $(SYN_DIR)
	$(SYN_FLOW) clean_synth
	$(SYN_FLOW) synth
	MLN_LIBS="$$($(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  MLN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v MLN_SDC=$(SYN_ROOT)/syn/constraints.sdc \
	  MLN_REPORT=$(SYN_REPORT) MLN_DETAIL=$(SYN_DETAIL) \
	  $(STA) -no_init -no_splash -threads $(SYN_JOBS) -exit $(SYN_ROOT)/syn/report.tcl \
	  > $(SYN_DIR)/sta.log 2>&1 || (tail -20 $(SYN_DIR)/sta.log; exit 1)
	for section in $(SYN_SECTIONS); do \
	  grep -qx "== $$section" $(SYN_REPORT) || { echo "missing report section: $$section"; exit 1; }; \
	done
	cat $(SYN_REPORT)

# Port budgets of the layout units from the whole-core netlist in SYN_DIR.
# The file names the revision of the tree that holds SYN_DIR.
BUDGETS := $(SYN_ROOT)/syn/unit_budgets.tcl

budgets:
	test -s $(SYN_RESULTS)/1_2_yosys.v || { echo "no netlist in $(SYN_DIR): run make synth first"; exit 1; }
	MLN_LIBS="$$($(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  MLN_BUDGET_UNITS="$$($(SYN_FLOW) print-MLN_BUDGET_UNITS | sed -n 's/^MLN_BUDGET_UNITS: //p')" \
	  MLN_REVISION=$$(git -C $(SYN_DIR) describe --always --dirty --abbrev=7) \
	  MLN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v MLN_SDC=$(SYN_ROOT)/syn/constraints.sdc MLN_BUDGETS=$(BUDGETS) \
	  $(STA) -no_init -no_splash -threads $(SYN_JOBS) -exit $(SYN_ROOT)/syn/budgets.tcl \
	  > $(SYN_DIR)/budgets.log 2>&1 || (tail -20 $(SYN_DIR)/budgets.log; exit 1)
	grep "^boundaries checked" $(SYN_DIR)/budgets.log
