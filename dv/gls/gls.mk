# make gls: the synthesized netlist of mln_core in Icarus, outside CI
#
#   make gls                          reset from X and one program on the netlist of make synth
#   make gls GLS_NETLIST=<file>       the same on another netlist of mln_core
#   make gls-rtl                      the same testbench and program on the RTL in Verilator

GLS_NETLIST  ?= $(SYN_RESULTS)/1_2_yosys.v
GLS_BUILD    ?= $(BUILD)/gls
GLS_PROGRAM  ?= io_uncached
GLS_POLICY   ?= 1
GLS_MAX_CYCLES ?= 20000
IVERILOG     ?= iverilog
VVP          ?= vvp

GLS_DIR      := dv/gls
GLS_CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_RAM_DIR  := dv/unit/ram
GLS_REPORT   := $(GLS_BUILD)/gls.txt

# The combinational cell models are read where they lie. The sequential ones
# go through their timing section into a copy: without specify support Icarus
# leaves the delayed copies of D and CLK undriven, and with it the flops run
# about three times slower. The copy takes the timing section out and drives
# each delayed signal from its pin.
GLS_CELL_MODELS := $(addprefix $(GLS_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GLS_SEQ_MODEL := $(GLS_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v

# The platform's fakeram models OR each write into the old word, four of them
# are black boxes only, and its fakeregfile models have one-port pins, so the
# macros take the project's own models.
# Icarus cannot call a method of a package queue, so the copies drop the line
# that enters each model in the RAM test's list.
GLS_RAM_MODELS := $(GLS_BUILD)/mln_fakeram_model.sv $(GLS_BUILD)/mln_fakeregfile_model.sv \
  $(wildcard $(GLS_RAM_DIR)/macros/*.sv)

GLS_SOURCES := $(GLS_DIR)/mln_gls_pkg.sv $(GLS_DIR)/mln_gls_tb.sv

# Icarus's constant propagation had not finished on the whole core after ten
# minutes of CPU, and it only saves simulation events. The compile therefore
# runs from a copy of Icarus's base folder whose vvp target leaves it out.
GLS_IVL_LIB ?= $(abspath $(dir $(realpath $(shell command -v $(IVERILOG))))/../lib/ivl)
GLS_IVL_BASE := $(GLS_BUILD)/ivl

.PHONY: gls gls-reset gls-program gls-report gls-rtl

# The two runs go one after the other, because each holds the whole netlist in memory
gls: $(GLS_BUILD)/mln_gls_tb.vvp
	status=0; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	$(MAKE) --no-print-directory gls-program || status=1; \
	$(MAKE) --no-print-directory gls-report > /dev/null || status=1; \
	echo "report in $(GLS_REPORT)"; \
	exit $$status

$(GLS_BUILD):
	mkdir -p $@

$(GLS_BUILD)/types.ok: $(GLS_DIR)/mln_gls_pkg.sv $(GLS_DIR)/mln_gls_pkg_check.sv rtl/pkg/mln_pkg.sv | $(GLS_BUILD)
	$(SLANG) --top mln_gls_pkg_check rtl/pkg/mln_pkg.sv $(GLS_DIR)/mln_gls_pkg.sv $(GLS_DIR)/mln_gls_pkg_check.sv \
	  > $(GLS_BUILD)/types.log 2>&1 || (cat $(GLS_BUILD)/types.log; exit 1)
	touch $@

$(GLS_BUILD)/asap7_seq.v: $(GLS_SEQ_MODEL) | $(GLS_BUILD)
	awk '/^\t\/\/ Timing$$/ { skip = 1 } /^endmodule/ { skip = 0 } skip { next } { print } \
	  /^\twire delayed_.*;$$/ { names = $$0; sub(/^\twire /, "", names); sub(/;$$/, "", names); \
	  pins = names; gsub(/delayed_/, "", pins); print "\tassign {" names "} = {" pins "};" }' $< > $@
	test "$$(grep -c '^module' $@)" = "$$(grep -c '^module' $<)"
	! grep -q specify $@

$(GLS_IVL_BASE)/vvp.conf: | $(GLS_BUILD)
	test -f $(GLS_IVL_LIB)/vvp.conf || { echo "no vvp.conf in $(GLS_IVL_LIB); set GLS_IVL_LIB"; exit 1; }
	rm -rf $(GLS_IVL_BASE)
	mkdir -p $(GLS_IVL_BASE)
	for file in $(GLS_IVL_LIB)/*; do ln -s $$file $(GLS_IVL_BASE)/; done
	for conf in vvp.conf vvp-s.conf; do \
	  rm $(GLS_IVL_BASE)/$$conf; grep -v '^functor:cprop$$' $(GLS_IVL_LIB)/$$conf > $(GLS_IVL_BASE)/$$conf; \
	done

$(GLS_BUILD)/mln_%_model.sv: $(GLS_RAM_DIR)/mln_%_model.sv | $(GLS_BUILD)
	sed '/mln_ram_tb_pkg::macro_paths/d' $< > $@
	test "$$(diff $< $@ | grep -c '^<')" = 1

# One compile serves both runs
$(GLS_BUILD)/mln_gls_tb.vvp: $(GLS_NETLIST) $(GLS_SOURCES) $(GLS_BUILD)/asap7_seq.v $(GLS_RAM_MODELS) \
                             $(GLS_BUILD)/types.ok $(GLS_IVL_BASE)/vvp.conf
	@test -s $(GLS_NETLIST) || { echo "no netlist at $(GLS_NETLIST); run make synth or set GLS_NETLIST"; exit 1; }
	@$(IVERILOG) -V 2>/dev/null | grep -Eq 'version (1[3-9]|[2-9][0-9])' || \
	  { echo "make gls needs Icarus Verilog 13 or later as $(IVERILOG)"; exit 1; }
	/usr/bin/time -v -o $(GLS_BUILD)/compile.time $(IVERILOG) -B $(GLS_IVL_BASE) -g2012 -o $@ -s mln_gls_tb \
	  $(GLS_SOURCES) $(GLS_NETLIST) $(GLS_CELL_MODELS) $(GLS_BUILD)/asap7_seq.v $(GLS_RAM_MODELS) \
	  > $(GLS_BUILD)/compile.log 2>&1 || (tail -20 $(GLS_BUILD)/compile.log; exit 1)

# Wall time, CPU time and peak memory of a timed step, as one line of the report
GLS_TIMES = awk -F': ' '/Elapsed/ { wall = $$2 } /User time/ { user = $$2 } /System time/ { kernel = $$2 } \
  /Maximum resident/ { memory = $$2 } END { printf "wall %s, CPU %.0f s, peak memory %.1f GB\n", wall, user + kernel, memory / 1048576 }'

# The report of each run, which make gls-report writes again from the logs
GLS_RESET_REPORT = ( echo "netlist $(GLS_NETLIST)"; \
  echo "compile: $$($(GLS_TIMES) $(GLS_BUILD)/compile.time)"; \
  grep '^mln_gls: ' $(GLS_BUILD)/reset.log; \
  echo "reset run: $$($(GLS_TIMES) $(GLS_BUILD)/reset.time)" ) > $(GLS_BUILD)/reset.txt

GLS_PROGRAM_REPORT = ( echo "program $(GLS_PROGRAM), policy $(GLS_POLICY)"; \
  grep '^mln_gls: ' $(GLS_BUILD)/program.log; \
  cat $(GLS_BUILD)/check.log; \
  echo "program run: $$($(GLS_TIMES) $(GLS_BUILD)/program.time)" ) > $(GLS_BUILD)/program.txt

gls-reset: $(GLS_BUILD)/mln_gls_tb.vvp
	/usr/bin/time -v -o $(GLS_BUILD)/reset.time $(VVP) -n $< > $(GLS_BUILD)/reset.log 2>&1 || true
	$(GLS_RESET_REPORT)
	cat $(GLS_BUILD)/reset.txt
	grep -q '^mln_gls: reset PASS' $(GLS_BUILD)/reset.log

gls-program: $(GLS_BUILD)/mln_gls_tb.vvp $(SW_BUILD)/$(GLS_PROGRAM).hex $(SW_BUILD)/$(GLS_PROGRAM).commits
	/usr/bin/time -v -o $(GLS_BUILD)/program.time $(VVP) -n $< +image=$(SW_BUILD)/$(GLS_PROGRAM).hex \
	  +trace=$(GLS_BUILD)/$(GLS_PROGRAM).trace +policy=$(GLS_POLICY) +max_cycles=$(GLS_MAX_CYCLES) \
	  > $(GLS_BUILD)/program.log 2>&1 || true
	python3 $(GLS_DIR)/mln_gls_check.py $(GLS_BUILD)/$(GLS_PROGRAM).trace $(SW_BUILD)/$(GLS_PROGRAM).commits \
	  --policy $(GLS_POLICY) --data-fills "$$(sed -n 's/^mln_gls: cycles=.* data_fills=\([0-9]*\) .*/\1/p' $(GLS_BUILD)/program.log)" \
	  > $(GLS_BUILD)/check.log 2>&1 || true
	$(GLS_PROGRAM_REPORT)
	cat $(GLS_BUILD)/program.txt
	grep -q '^mln_gls: program finished with the pass code' $(GLS_BUILD)/program.log
	grep -q '^mln_gls_check: PASS' $(GLS_BUILD)/check.log

gls-report:
	$(GLS_RESET_REPORT)
	$(GLS_PROGRAM_REPORT)
	cat $(GLS_BUILD)/reset.txt $(GLS_BUILD)/program.txt > $(GLS_REPORT)
	cat $(GLS_REPORT)

# The testbench and the check script on the RTL, which is quick and needs no netlist
GLS_RTL_MODEL := $(GLS_BUILD)/rtl/Vmln_gls_tb

$(GLS_RTL_MODEL): $(GLS_SOURCES) $(TB_RTL_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j $(TB_JOBS) $(VERILATOR_CXX) -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique -Irtl/common -f $(RTL_FILELIST) $(GLS_SOURCES) \
	  --top-module mln_gls_tb -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 || (tail -20 $(@D)/build.log; exit 1)

gls-rtl: $(GLS_RTL_MODEL) $(SW_BUILD)/$(GLS_PROGRAM).hex $(SW_BUILD)/$(GLS_PROGRAM).commits
	$(GLS_RTL_MODEL) > $(GLS_BUILD)/rtl/reset.log 2>&1 || true
	$(GLS_RTL_MODEL) +image=$(SW_BUILD)/$(GLS_PROGRAM).hex +trace=$(GLS_BUILD)/rtl/$(GLS_PROGRAM).trace \
	  +policy=$(GLS_POLICY) +max_cycles=$(GLS_MAX_CYCLES) > $(GLS_BUILD)/rtl/program.log 2>&1 || true
	grep '^mln_gls: ' $(GLS_BUILD)/rtl/reset.log $(GLS_BUILD)/rtl/program.log
	grep -q '^mln_gls: reset PASS' $(GLS_BUILD)/rtl/reset.log
	grep -q '^mln_gls: program finished with the pass code' $(GLS_BUILD)/rtl/program.log
	python3 $(GLS_DIR)/mln_gls_check.py $(GLS_BUILD)/rtl/$(GLS_PROGRAM).trace $(SW_BUILD)/$(GLS_PROGRAM).commits \
	  --policy $(GLS_POLICY) --data-fills "$$(sed -n 's/^mln_gls: cycles=.* data_fills=\([0-9]*\) .*/\1/p' $(GLS_BUILD)/rtl/program.log)"
