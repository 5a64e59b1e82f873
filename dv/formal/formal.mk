# SymbiYosys proofs and the random simulation of their harnesses, run from the repository root

SBY ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS ?= 2
FORMAL_SIM_SEEDS ?= 1 2 3

# Proof and cover tasks, as <sby file>-<task>
FORMAL_RUNS := sq-prove sq-cover na-prove na-cover spec_na-prove spec_na-cover

FORMAL_SIM_SOURCES := \
  rtl/pkg/mln_pkg.sv \
  rtl/priv/mln_priv_pkg.sv \
  rtl/spec/mln_spec_pkg.sv \
  rtl/lsu/mln_lsu_pkg.sv \
  rtl/lsu/mln_lsu_sq.sv \
  rtl/lsu/mln_lsu_sq_data.sv \
  rtl/common/mln_ram_1r1w.sv \
  rtl/spec/mln_spec_dq.sv \
  rtl/spec/mln_spec.sv \
  rtl/regstate/mln_regstate_control.sv \
  rtl/regstate/mln_regstate_slice.sv \
  rtl/regstate/mln_regstate.sv \
  dv/formal/mln_formal_sq.sv \
  dv/formal/mln_formal_na.sv \
  dv/formal/mln_formal_spec_na.sv \
  dv/formal/mln_formal_sim.sv

.PHONY: formal formal-all formal-sim $(addprefix formal-,$(FORMAL_RUNS))

# At most FORMAL_JOBS solvers run at once, whatever -j the caller gave
formal:
	$(MAKE) -j$(FORMAL_JOBS) formal-all

formal-all: $(addprefix formal-,$(FORMAL_RUNS)) formal-sim

# sby exits non-zero on FAIL, ERROR, UNKNOWN and TIMEOUT; the status file
# must also say PASS, so a run that stops early never counts as a proof
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	$(SBY) -f dv/formal/$(word 1,$(subst -, ,$*)).sby -d $(FORMAL_BUILD)/$* $(word 2,$(subst -, ,$*))
	grep -q '^PASS' $(FORMAL_BUILD)/$*/status

formal-sim: $(FORMAL_BUILD)/sim/mln_formal_sim
	for seed in $(FORMAL_SIM_SEEDS); do $< +seed=$$seed || exit 1; done

$(FORMAL_BUILD)/sim/mln_formal_sim: $(FORMAL_SIM_SOURCES) dv/formal/mln_formal_sim.vlt
	@mkdir -p $(@D)
	verilator --binary --assert --timing -j $(FORMAL_JOBS) -Irtl/common rtl/lint/verilator.vlt \
	  dv/formal/mln_formal_sim.vlt $(FORMAL_SIM_SOURCES) --top-module mln_formal_sim -Mdir $(@D) \
	  -o mln_formal_sim
