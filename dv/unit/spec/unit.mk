# Speculation control unit test, run from the repository root

SPEC_BUILD ?= $(BUILD)/spec
SPEC_JOBS ?= 2
SPEC_SEEDS ?= 1 2 3
SPEC_KNOWN_FAILURES := dv/tb/known_failures.txt
SPEC_WAIVERS := +no_squash_after_resolve
# Seeds of the full runs, which reach the known failure in both builds
SPEC_FULL_SEEDS := 1 2 4
# Long fills and many deferrals keep the DQs full, for scout entries and CPF takes at three quarters
SPEC_DEEP := +fill_max=200 +defer_rate=60
SPEC_VERILATOR := verilator --binary --assert --timing -j $(SPEC_JOBS) $(VERILATOR_CXX) -Irtl/common rtl/lint/verilator.vlt \
  dv/unit/spec/mln_spec_tb.vlt $(COV_FLAGS)

SPEC_RTL := \
  rtl/pkg/mln_pkg.sv \
  rtl/common/mln_ram_1r1w.sv \
  rtl/priv/mln_priv_pkg.sv \
  $(shell cat rtl/spec/mln_spec.f)

SPEC_TB := \
  dv/unit/spec/mln_spec_tb_if.sv \
  dv/unit/spec/mln_spec_tb_pkg.sv \
  dv/unit/spec/mln_spec_tb.sv

.PHONY: unit-spec unit-spec-large unit-spec-small

UNIT_TESTS += unit-spec

unit-spec: unit-spec-large unit-spec-small

# Every seed runs with the cases of the known failures left out and must
# pass; the full runs of each build are then judged against the known-failures list
define spec_unit
unit-spec-$(1): $$(SPEC_BUILD)/$(1)/mln_spec_tb
	for seed in $$(SPEC_SEEDS); do $$< +seed=$$$$seed $$(SPEC_WAIVERS) $$(call cov_unit,spec_$(1)_$$$$seed) || exit 1; done
	$$< +seed=1 $$(SPEC_WAIVERS) $$(SPEC_DEEP) $$(call cov_unit,spec_$(1)_deep)
	@listed() { grep -v '^#' $$(SPEC_KNOWN_FAILURES) | awk '{print $$$$1}' | grep -qxF "$$$$1"; }; \
	if (status=0; for seed in $$(SPEC_FULL_SEEDS); do $$< +seed=$$$$seed || status=1; done; exit $$$$status) \
	  > $$(SPEC_BUILD)/$(1)/full.log 2>&1; then \
	  if listed unit-spec-full-$(1); then echo "PASS unit-spec-full-$(1) is listed in $$(SPEC_KNOWN_FAILURES) and can be removed"; fi; \
	elif listed unit-spec-full-$(1); then \
	  echo "KNOWN unit-spec-full-$(1) fails as listed in $$(SPEC_KNOWN_FAILURES) ($$(SPEC_BUILD)/$(1)/full.log)"; \
	else \
	  cat $$(SPEC_BUILD)/$(1)/full.log; echo "UNEXPECTED unit-spec-full-$(1) failed"; exit 1; \
	fi
endef

$(eval $(call spec_unit,large))
$(eval $(call spec_unit,small))

$(SPEC_BUILD)/%/mln_spec_tb: $(SPEC_RTL) rtl/spec/mln_spec.f $(SPEC_TB) dv/unit/spec/mln_spec_tb.vlt \
                             | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(SPEC_VERILATOR) $(SPEC_RTL) $(SPEC_TB) --top-module mln_spec_tb \
	  -GSmall=$(if $(filter small,$*),1,0) -Mdir $(@D) -o mln_spec_tb

# Cover points of mln_spec: a coverage build of the large unit test, seeds 1 to 3.
# Every cover property must be hit at least once. Outside CI.
SPEC_COVER_BUILD := $(SPEC_BUILD)/cover

.PHONY: unit-spec-cover

unit-spec-cover: $(SPEC_COVER_BUILD)/mln_spec_tb
	rm -f $(SPEC_COVER_BUILD)/*.dat
	for seed in $(SPEC_SEEDS); do $< +seed=$$seed $(SPEC_WAIVERS) \
	  +verilator+coverage+file+$(SPEC_COVER_BUILD)/seed$$seed.dat || exit 1; done
	@cat $(SPEC_COVER_BUILD)/seed*.dat | grep -a "u_dut\.cover_" | \
	  sed -E "s/.*u_dut\.(cover_[a-z_]*)' ([0-9]+)$$/\1 \2/" | \
	  awk '{hits[$$1] += $$2} END {missed = 0; for (name in hits) { \
	    printf "%-40s %d\n", name, hits[name]; if (hits[name] == 0) missed++ } \
	    if (length(hits) == 0) { print "no cover points found"; exit 1 } \
	    if (missed) { print missed " cover points not hit"; exit 1 } }'

$(SPEC_COVER_BUILD)/mln_spec_tb: $(SPEC_RTL) rtl/spec/mln_spec.f $(SPEC_TB) dv/unit/spec/mln_spec_tb.vlt \
                                 | $(VERILATED_LIBRARY)
	@mkdir -p $(@D)
	$(SPEC_VERILATOR) --coverage-user $(SPEC_RTL) $(SPEC_TB) --top-module mln_spec_tb -GSmall=0 \
	  -Mdir $(@D) -o mln_spec_tb
