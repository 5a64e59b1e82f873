# make pnr: layout of one unit with the OpenROAD flow

PNR_UNITS := fetch icache decode issue exu regstate_int regstate_fp spec lsu priv biu pmp \
  lsu_top lsu_pipe lsu_sq lsu_sq_data lsu_mshr lsu_dcache lsu_marks lsu_seq icache_top \
  mmu_top mmu_dtlb mmu_l2tlb mmu_walker mmu_walk_cache \
  fpu_top fpu_fma_front fpu_fma_back fpu_divsqrt fpu_to_int \
  issue_top issue_fp issue_retire issue_operands \
  exu_top exu_multiplier exu_divider \
  regstate_int_control regstate_int_slice regstate_fp_control regstate_fp_slice
PNR_DIR ?= $(SYN_ROOT)/build/pnr
PNR_JOBS ?= $(or $(NUM_CORES),2)

PNR_NAME = mln_$(PNR_UNIT)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_NAME)/base
PNR_REPORT = $(PNR_DIR)/$(PNR_NAME)_pnr.txt

# The reset pins are timed in layout, where the reset net gets its buffer tree.
PNR_FLOW = TMPDIR=/tmp MLN_TIME_RESET=1 $(MAKE) --no-print-directory -C $(PNR_DIR) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk WORK_HOME=$(PNR_DIR) \
  NUM_CORES=$(PNR_JOBS) MLN_UNIT=$(PNR_UNIT) MLN_ABSTRACT_MACROS=1

PNR_SECTIONS := "Routing" "Timing per corner" "Clock latency" "Worst setup path: WC" \
  "Worst hold path: BC"

# Synthesis of the unit alone, timed before placement like make synth
SYNTH_UNIT_DIR = $(PNR_DIR)/synth
SYNTH_UNIT_REPORT = $(SYNTH_UNIT_DIR)/$(PNR_NAME)_synth.txt
# Only the netlist is made: the flow's database of a split unit's top level
# would need the sub-units' abstracts.
SYNTH_UNIT_NETLIST = $(SYNTH_UNIT_DIR)/results/asap7/$(PNR_NAME)/base/1_2_yosys.v
SYNTH_UNIT_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYNTH_UNIT_DIR) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk WORK_HOME=$(SYNTH_UNIT_DIR) \
  NUM_CORES=$(PNR_JOBS) MLN_UNIT=$(PNR_UNIT)
SYNTH_UNIT_SECTIONS := "Cells" "Cells per sub-unit" "Worst setup paths from a flop or macro to a flop or macro" \
  "Worst setup paths from the inputs" "Worst setup paths to the outputs"

.PHONY: pnr synth-unit abstract pnr-table

# One row per laid-out unit from the flow's reports; fails on a unit without a
# routed report or with a figure it cannot read
PNR_TABLE_UNITS ?= $(PNR_UNITS)
pnr-table:
	python3 $(SYN_ROOT)/syn/pnr_table.py $(PNR_DIR) $(PNR_TABLE_UNITS)

synth-unit:
	@test -n "$(filter $(PNR_UNIT),$(PNR_UNITS))" || \
	  { echo "pick a unit with PNR_UNIT, one of: $(PNR_UNITS)"; exit 1; }
	mkdir -p $(SYNTH_UNIT_DIR)
	$(SYNTH_UNIT_FLOW) clean_synth
	$(SYNTH_UNIT_FLOW) $(SYNTH_UNIT_NETLIST)
	MLN_LIBS="$$($(SYNTH_UNIT_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  MLN_TOP="$$($(SYNTH_UNIT_FLOW) print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')" MLN_NETLIST=$(SYNTH_UNIT_NETLIST) \
	  MLN_UNIT=$(PNR_UNIT) MLN_SDC=$(SYN_ROOT)/syn/constraints.sdc MLN_REPORT=$(SYNTH_UNIT_REPORT) \
	  $(STA) -no_init -no_splash -threads $(PNR_JOBS) -exit $(SYN_ROOT)/syn/unit_report.tcl \
	  > $(SYNTH_UNIT_DIR)/$(PNR_NAME)_sta.log 2>&1 || (tail -20 $(SYNTH_UNIT_DIR)/$(PNR_NAME)_sta.log; exit 1)
	for section in $(SYNTH_UNIT_SECTIONS); do \
	  grep -qx "== $$section" $(SYNTH_UNIT_REPORT) || { echo "missing report section: $$section"; exit 1; }; \
	done
	cat $(SYNTH_UNIT_REPORT)

pnr:
	@test -n "$(filter $(PNR_UNIT),$(PNR_UNITS))" || \
	  { echo "pick a unit with PNR_UNIT, one of: $(PNR_UNITS)"; exit 1; }
	mkdir -p $(PNR_DIR)
	for abstract in $$($(PNR_FLOW) print-MLN_ABSTRACTS | sed -n 's/^MLN_ABSTRACTS: //p'); do \
	  for view in .lef _WC.lib _BC.lib; do \
	    test -s $$abstract$$view || { echo "missing abstract $$abstract$$view: run make pnr and make abstract on that sub-unit first"; exit 1; }; \
	  done; \
	done
	$(PNR_FLOW) route
	MLN_PNR_REPORT=$(PNR_REPORT) $(PNR_FLOW) run RUN_SCRIPT=$(SYN_ROOT)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=5_4_mln_report > /dev/null
	for section in $(PNR_SECTIONS); do \
	  grep -qx "== $$section" $(PNR_REPORT) || { echo "missing report section: $$section"; exit 1; }; \
	done
	$(PNR_FLOW) elapsed
	cat $(PNR_REPORT)
	grep -qx "result: pass" $(PNR_REPORT)

# Abstract of a routed unit, which the top level of its split unit places as a macro
abstract:
	@test -n "$(filter $(PNR_UNIT),$(PNR_UNITS))" || \
	  { echo "pick a unit with PNR_UNIT, one of: $(PNR_UNITS)"; exit 1; }
	test -s $(PNR_RESULTS)/5_route.odb || { echo "no routed layout of $(PNR_UNIT) in $(PNR_DIR)"; exit 1; }
	$(PNR_FLOW) do-generate_abstract ABSTRACT_SOURCE=5_route > $(PNR_DIR)/$(PNR_NAME)_abstract.log 2>&1 || \
	  (tail -20 $(PNR_DIR)/$(PNR_NAME)_abstract.log; exit 1)
	design=$$($(PNR_FLOW) print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p'); \
	for view in .lef _WC.lib _BC.lib; do \
	  test -s $(PNR_RESULTS)/$$design$$view || { echo "abstract view missing: $$design$$view"; exit 1; }; \
	  echo "$(PNR_RESULTS)/$$design$$view"; \
	done
