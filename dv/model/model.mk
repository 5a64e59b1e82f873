# Murphi protocol models, checked with rumur

BUILD ?= build
MODEL_SRC := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_OUT := $(BUILD)/model
MODEL_NAMES := snoop spec

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 4
MODEL_TIMEOUT ?= 300

.PHONY: model
.SECONDARY: $(MODEL_NAMES:%=$(MODEL_OUT)/%.c) $(MODEL_NAMES:%=$(MODEL_OUT)/%.bin)
model: $(MODEL_NAMES:%=$(MODEL_OUT)/%.log)

$(MODEL_OUT)/%.c: $(MODEL_SRC)/%.m
	@mkdir -p $(MODEL_OUT)
	$(RUMUR) --deadlock-detection stuck --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

# A run passes only when the checker exits cleanly and reports no error.
$(MODEL_OUT)/%.log: $(MODEL_OUT)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(abspath $<) > $@.tmp 2>&1; status=$$?; \
	end=$$(date +%s); \
	echo "run time: $$((end - start)) s" >> $@.tmp; \
	grep -E 'states, .* rules fired|cover "' $@.tmp; \
	echo "$*: exit $$status, $$((end - start)) s"; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $@.tmp; then \
	  tail -40 $@.tmp; echo "$*: model check FAILED (log in $@.tmp)"; exit 1; \
	fi; \
	mv $@.tmp $@
