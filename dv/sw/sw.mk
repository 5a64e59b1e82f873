# Test programs: ELF, RAM image and QEMU reference commit log for each case

SW_DIR       := dv/sw
SW_REF_DIR   := dv/ref
SW_CASES_DIR := dv/tests/cases
SW_BUILD     ?= build/sw

RISCV_PREFIX ?= riscv64-unknown-elf-
RISCV_CC     := $(RISCV_PREFIX)gcc
RISCV_OBJCOPY := $(RISCV_PREFIX)objcopy
RISCV_OBJDUMP := $(RISCV_PREFIX)objdump

# SW_FP=1 builds a folder of FP programs for RV64GC and runs their reference with F and D
SW_FP ?= 0
ifeq ($(SW_FP),1)
SW_ARCH_FLAGS := -march=rv64gc_zicsr_zifencei -mabi=lp64 -mcmodel=medany
SW_REF_OPTIONS := --fp
else
SW_ARCH_FLAGS := -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany
SW_REF_OPTIONS :=
endif
SW_DEFINES    ?=
SW_CFLAGS     := $(SW_ARCH_FLAGS) -O2 -g -Wall -ffreestanding -fno-builtin -I$(SW_DIR) $(SW_DEFINES)
SW_LDFLAGS    := -nostdlib -nostartfiles -static -T $(SW_DIR)/link.ld -Wl,--no-warn-rwx-segments
SW_KIT        := $(SW_DIR)/crt0.S $(SW_DIR)/link.ld $(SW_DIR)/mln_test.h

# The per-run scripts use only the standard library, so they start on the interpreter itself and without
# the site imports. A version-manager wrapper and the site packages cost about 0.25 s of CPU per start,
# more than many short top-level runs take to simulate. Sub-makes inherit the path.
ifndef MLN_PYTHON
MLN_PYTHON := $(or $(shell python3 -c 'import sys; print(sys.executable)' 2>/dev/null),python3) -S
endif
export MLN_PYTHON

SW_NAMES := $(sort $(basename $(notdir $(wildcard $(SW_CASES_DIR)/*.S $(SW_CASES_DIR)/*.c))))
SW_ELFS    := $(SW_NAMES:%=$(SW_BUILD)/%.elf)
SW_IMAGES  := $(SW_NAMES:%=$(SW_BUILD)/%.bin) $(SW_NAMES:%=$(SW_BUILD)/%.hex)
SW_COMMITS := $(SW_NAMES:%=$(SW_BUILD)/%.commits)

.PHONY: sw refcheck
.SECONDARY: $(SW_ELFS) $(SW_IMAGES)

sw: $(SW_ELFS) $(SW_IMAGES) $(SW_NAMES:%=$(SW_BUILD)/%.dis)

$(SW_BUILD):
	mkdir -p $@

$(SW_BUILD)/%.elf: $(SW_CASES_DIR)/%.S $(SW_KIT) | $(SW_BUILD)
	$(RISCV_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@ $(SW_DIR)/crt0.S $<

$(SW_BUILD)/%.elf: $(SW_CASES_DIR)/%.c $(SW_KIT) | $(SW_BUILD)
	$(RISCV_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@ $(SW_DIR)/crt0.S $<

$(SW_BUILD)/%.dis: $(SW_BUILD)/%.elf
	$(RISCV_OBJDUMP) -d $< > $@

# Flat little-endian image of RAM from 0x8000_0000
$(SW_BUILD)/%.bin: $(SW_BUILD)/%.elf
	$(RISCV_OBJCOPY) -O binary $< $@

# The same image as 64-bit words for $$readmemh, word n at byte offset 8n
$(SW_BUILD)/%.hex: $(SW_BUILD)/%.bin
	$(MLN_PYTHON) $(SW_REF_DIR)/bin2hex.py $< $@

# Wall-clock limit of one QEMU reference, which takes a few seconds of CPU. Under a load average of
# about 35, c_checksum and spec_take_replay_store ran past the script's own limit of 60 s.
export QEMU_TIMEOUT ?= 300

$(SW_BUILD)/%.commits: $(SW_BUILD)/%.elf $(SW_REF_DIR)/qemu2commits.py $(SW_REF_DIR)/run_qemu.sh
	$(SW_REF_DIR)/run_qemu.sh $(SW_REF_OPTIONS) $< $@

# Every case must pass in QEMU and convert without an unparsed line
refcheck: | $(SW_BUILD)
	@passed=0; failed=0; \
	for name in $(SW_NAMES); do \
	    if $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $(SW_BUILD)/$$name.commits $(SW_BUILD)/$$name.hex > $(SW_BUILD)/$$name.refcheck.txt 2>&1; then \
	        passed=$$((passed + 1)); echo "PASS $$name"; \
	    else \
	        failed=$$((failed + 1)); echo "FAIL $$name"; sed 's/^/    /' $(SW_BUILD)/$$name.refcheck.txt; \
	    fi; \
	done; \
	echo "refcheck: $$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -gt 0
