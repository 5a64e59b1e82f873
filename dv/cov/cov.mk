# Coverage of make test, run from the repository root
#
#   make coverage    merge the databases that the unit and top-level runs of make test wrote, and check line
#                    and branch coverage of rtl/ and the cover points of the test plan

COV_DIR        := dv/cov
COV_BUILD      := $(BUILD)/coverage
COV_UNIT       := $(COV_BUILD)/unit
COV_EXCLUSIONS := $(COV_DIR)/exclusions.tsv
COV_POINTS     := $(COV_DIR)/cover_points.tsv

# Coverage options of every model that make test builds from rtl/. Line coverage is off unless COVERAGE=1,
# because it doubles the model builds and slows the runs by about a third.
COVERAGE  ?= 0
COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(COV_DIR)/coverage.vlt)

# Database of one unit-test run
cov_unit = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_UNIT)/$(1).dat)

COV_UNIT_RUNS = decode fu priv pipe mmu_pmp mmu_mmu ram_1 ram_2 lsu_large lsu_small lsu_late \
                $(FETCH_SEEDS:%=fetch_large_%) fetch_small fpu_vectors fpu_reset \
                $(foreach build,large small,$(SPEC_SEEDS:%=spec_$(build)_%) spec_$(build)_deep)

# Runs of the suite, without the target and measurement results, which only read logs
COV_SUITE_RUNS = $(foreach run,$(TB_suite_RUNS),$(if $(findstring .,$(run)),$(run)))

COV_DATABASES = $(COV_UNIT_RUNS:%=$(COV_UNIT)/%.dat) $(COV_SUITE_RUNS:%=$(TB_SUITE)/%.cover)

$(COV_UNIT):
	mkdir -p $@

unit-decode unit-fu unit-priv unit-pipe unit-mmu-pmp unit-mmu-mmu unit-ram unit-lsu-large unit-lsu-small \
unit-lsu-late unit-fetch fpu-rtl-vectors fpu-rtl-reset unit-spec-large unit-spec-small: | $(COV_UNIT)

.PHONY: coverage

# A listed run that stopped at its expected failure wrote no database, and is reported and not counted
coverage:
	@newest=$$(ls -t $(RTL_SOURCES) $(COV_DIR)/coverage.vlt $(TB_COVER_BINDS) | sed -n 1p); \
	python3 $(COV_DIR)/coverage.py --out $(COV_BUILD)/report --exclusions $(COV_EXCLUSIONS) \
	  --points $(COV_POINTS) --newer-than $$newest --known $(TB_KNOWN_FAILURES) $(COV_DATABASES)
