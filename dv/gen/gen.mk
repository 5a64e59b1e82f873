# Generated test programs: generator, QEMU reference and gen-refcheck, run from the repository root

GEN_DIR   := dv/gen
GEN_BUILD ?= build/gen
GEN_TOOL  := $(GEN_BUILD)/obj/mln_gen_top
GEN_SOURCES := $(GEN_DIR)/mln_gen_pkg.sv $(GEN_DIR)/mln_gen_top.sv

GEN_PROFILES := alu mem branch amo vm priv mix defer serial
GEN_SEEDS    := 1 2 3 4 5
GEN_NAMES    := $(foreach profile,$(GEN_PROFILES),$(foreach seed,$(GEN_SEEDS),$(profile)_$(seed)))

# The program flow is the one of the directed cases, pointed at this folder
GEN_SW_MAKE = $(MAKE) --no-print-directory -f dv/sw/sw.mk SW_BUILD=$(GEN_BUILD) SW_CASES_DIR=$(GEN_BUILD)

# The FP profile is kept apart from the profiles above: its programs are built for RV64GC and their
# reference runs with F and D
GEN_FP_SEEDS := 1 2 3 4 5 6 7 8
GEN_FP_NAMES := $(GEN_FP_SEEDS:%=fp_%)
GEN_FP_SW_MAKE = $(GEN_SW_MAKE) SW_FP=1

.PHONY: gen-tool gen-refcheck gen-fp-gaps
.SECONDARY: $(GEN_NAMES:%=$(GEN_BUILD)/%.S) $(GEN_NAMES:%=$(GEN_BUILD)/%.elf) \
            $(GEN_FP_NAMES:%=$(GEN_BUILD)/%.S) $(GEN_FP_NAMES:%=$(GEN_BUILD)/%.elf)

gen-tool: $(GEN_TOOL)

$(GEN_TOOL): $(GEN_SOURCES) | $(VERILATED_LIBRARY)
	mkdir -p $(GEN_BUILD)
	verilator --binary -j 2 $(VERILATOR_CXX_UNOPTIMIZED) --quiet -Wno-WIDTH --top-module mln_gen_top \
	  -Mdir $(GEN_BUILD)/obj -o mln_gen_top $(GEN_SOURCES)

# build/gen/PROFILE_SEED.S
$(GEN_BUILD)/%.S: $(GEN_TOOL)
	$(GEN_TOOL) +profile=$(firstword $(subst _, ,$*)) +seed=$(lastword $(subst _, ,$*)) +out=$@ +verilator+quiet

$(GEN_BUILD)/%.elf: $(GEN_BUILD)/%.S dv/sw/crt0.S dv/sw/link.ld dv/sw/mln_test.h
	$(GEN_SW_MAKE) $@

$(GEN_BUILD)/fp_%.elf: $(GEN_BUILD)/fp_%.S dv/sw/crt0.S dv/sw/link.ld dv/sw/mln_test.h
	$(GEN_FP_SW_MAKE) $@

$(GEN_BUILD)/fp_%.commits: $(GEN_BUILD)/fp_%.elf
	$(GEN_FP_SW_MAKE) $@

$(GEN_BUILD)/%.hex: $(GEN_BUILD)/%.elf
	$(GEN_SW_MAKE) $@

$(GEN_BUILD)/%.dis: $(GEN_BUILD)/%.elf
	$(GEN_SW_MAKE) $@

$(GEN_BUILD)/%.commits: $(GEN_BUILD)/%.elf
	$(GEN_SW_MAKE) $@

# Every listed program must pass in QEMU and convert without an unparsed line
# A program runs in QEMU in about a second, so a hang is cut short
gen-refcheck: export QEMU_TIMEOUT = 20
gen-refcheck: $(GEN_TOOL)
	@passed=0; failed=0; \
	for name in $(GEN_NAMES) $(GEN_FP_NAMES); do \
	    if $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $(GEN_BUILD)/$$name.commits $(GEN_BUILD)/$$name.hex > $(GEN_BUILD)/$$name.refcheck.txt 2>&1; then \
	        passed=$$((passed + 1)); echo "PASS $$name $$(wc -l < $(GEN_BUILD)/$$name.commits) commits"; \
	    else \
	        failed=$$((failed + 1)); echo "FAIL $$name"; sed 's/^/    /' $(GEN_BUILD)/$$name.refcheck.txt; \
	    fi; \
	done; \
	echo "gen-refcheck: $$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -gt 0

# Every F and D opcode must be drawn at least GEN_FP_MIN_DRAWS times over the fp seeds; the table of draws
# is left in GEN_BUILD/fp_opcodes.txt
GEN_FP_OPCODES := flw fsw fld fsd \
  fadd.s fsub.s fmul.s fdiv.s fsqrt.s fmadd.s fmsub.s fnmadd.s fnmsub.s fsgnj.s fsgnjn.s fsgnjx.s fmin.s fmax.s \
  feq.s flt.s fle.s fclass.s fcvt.w.s fcvt.wu.s fcvt.l.s fcvt.lu.s fcvt.s.w fcvt.s.wu fcvt.s.l fcvt.s.lu \
  fmv.x.w fmv.w.x \
  fadd.d fsub.d fmul.d fdiv.d fsqrt.d fmadd.d fmsub.d fnmadd.d fnmsub.d fsgnj.d fsgnjn.d fsgnjx.d fmin.d fmax.d \
  feq.d flt.d fle.d fclass.d fcvt.w.d fcvt.wu.d fcvt.l.d fcvt.lu.d fcvt.d.w fcvt.d.wu fcvt.d.l fcvt.d.lu \
  fcvt.s.d fcvt.d.s fmv.x.d fmv.d.x
GEN_FP_MIN_DRAWS ?= 4

UNIT_TESTS += gen-fp-gaps

# The suite's inputs are made by a make of their own that also builds the generator, so the programs
# here are drawn only after it, by a second one, and the two never build the generator at once
gen-fp-gaps: | tb-suite-inputs
	@$(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST)) $(GEN_FP_NAMES:%=$(GEN_BUILD)/%.S)
	@awk -v opcodes="$(GEN_FP_OPCODES)" -v minimum=$(GEN_FP_MIN_DRAWS) -v table=$(GEN_BUILD)/fp_opcodes.txt \
	  -f $(GEN_DIR)/fp_opcode_gaps.awk $(GEN_FP_NAMES:%=$(GEN_BUILD)/%.S)
