# Top-level suite of make test (fixed seeds, longest runs first) and the wider sweep of make tb-sweep

TB_SUITE            := $(TB_BUILD)/suite
TB_SWEEP            := $(TB_BUILD)/sweep
TB_KNOWN_FAILURES   := $(TB_DIR)/known_failures.txt
TB_SELFCHECK_DIR    := $(SW_CASES_DIR)/selfcheck
TB_SELFCHECK_NAMES  := $(sort $(basename $(notdir $(wildcard $(TB_SELFCHECK_DIR)/*.S))))

# Self-checking programs have no reference, so they are built apart from the QEMU-checked cases
TB_SELFCHECK_MAKE = $(MAKE) --no-print-directory -f dv/sw/sw.mk SW_BUILD=$(TB_SELFCHECK_BUILD) \
                    SW_CASES_DIR=$(TB_SELFCHECK_DIR)

.PHONY: tb-suite tb-sweep target-ipc target-mlp target-redirect measure-fetch measure-store-stream
.SECONDARY: $(TB_SELFCHECK_NAMES:%=$(TB_SELFCHECK_BUILD)/%.elf) $(TB_SELFCHECK_NAMES:%=$(TB_SELFCHECK_BUILD)/%.hex)

$(TB_SELFCHECK_BUILD)/%.hex: $(TB_SELFCHECK_DIR)/%.S $(SW_KIT)
	$(TB_SELFCHECK_MAKE) $@

# FP programs are built for RV64GC, and their reference records FP register writes and FP stores
TB_FP_DIR   := $(SW_CASES_DIR)/fp
TB_FP_BUILD := $(SW_BUILD)/fp
TB_FP_NAMES := $(sort $(basename $(notdir $(wildcard $(TB_FP_DIR)/*.S))))
TB_FP_MAKE   = $(MAKE) --no-print-directory -f dv/sw/sw.mk SW_BUILD=$(TB_FP_BUILD) SW_CASES_DIR=$(TB_FP_DIR) SW_FP=1

.SECONDARY: $(TB_FP_NAMES:%=$(TB_FP_BUILD)/%.elf) $(TB_FP_NAMES:%=$(TB_FP_BUILD)/%.hex) \
            $(TB_FP_NAMES:%=$(TB_FP_BUILD)/%.commits)

# The ELF is made here once, because two sub-makes that each link it under -j can read a half-written file
$(TB_FP_BUILD)/%.elf: $(TB_FP_DIR)/%.S $(SW_KIT)
	$(TB_FP_MAKE) $@

$(TB_FP_BUILD)/%.hex: $(TB_FP_BUILD)/%.elf
	$(TB_FP_MAKE) $@

$(TB_FP_BUILD)/%.commits: $(TB_FP_BUILD)/%.elf $(SW_REF_DIR)/qemu2commits.py $(SW_REF_DIR)/run_qemu.sh
	$(TB_FP_MAKE) $@

# Runs known to take longest go first, so that make -j8 does not end on one of them
TB_LONG_NAMES := mem_writeback_256k kernel_dram_loads c_checksum kernel_mispredict mem_forward \
                 review_o3_alias_spacing review_o1_commit_inflight review_o2_cpf_merge \
                 spec_branch_second_checkpoint pipe_alu_pairs
TB_DIRECTED   := $(foreach name,$(TB_LONG_NAMES),$(filter $(name),$(SW_NAMES))) $(filter-out $(TB_LONG_NAMES),$(SW_NAMES))
TB_GENERATED  := $(filter defer_% serial_%,$(GEN_NAMES)) $(filter-out defer_% serial_%,$(GEN_NAMES))
TB_FLUSH_NAMES := $(filter review_t% flush_%,$(SW_NAMES))

# The line that aimed snoops target in the speculation programs
TB_SNOOP_LINE := +snoop_line=80710000

# -----------------------------------------------------------------------------
# One run: set (suite or sweep), label, core, program folder, name, seed, latency, snoops per 1000 cycles,
# policy, plusargs. The result file holds the one line the run prints. The folder of self-checking
# programs runs without a log.
# -----------------------------------------------------------------------------

TB_suite_RUNS :=
TB_suite_INPUTS :=
TB_sweep_RUNS :=
TB_sweep_INPUTS :=

# Wall-clock limit of one run. A run past it has no verdict and fails.
TB_RUN_SECONDS ?= 600

# A program whose image or reference cannot be made fails its own runs only. A run that passes then
# reports its cover-point hits and fails on a required one it did not reach.
define tb_run
TB_$(1)_RUNS += $(2)
TB_$(1)_INPUTS += $(call tb_run_inputs,$(4),$(5))
$(TB_BUILD)/$(1)/$(2).result: $(TB_BUILD)/$(3)/Vmln_tb_top tb-$(1)-inputs
	@mkdir -p $(TB_BUILD)/$(1)
	@log=$(TB_BUILD)/$(1)/$(2).log; cover=$(TB_BUILD)/$(1)/$(2).cover; rm -f $$$$cover; \
	for input in $(call tb_run_inputs,$(4),$(5)); do \
	  test -f $$$$input || { echo "FAIL $(2): $$$$input could not be made, see $(TB_BUILD)/$(1)/inputs.log" | tee $$@; exit 0; }; \
	done; \
	status=0; ( ulimit -c 0; timeout $$(TB_RUN_SECONDS) $(TB_BUILD)/$(3)/Vmln_tb_top +name=$(5) +image=$(4)/$(5).hex \
	  +commits=$(call tb_run_commits,$(4),$(5)) +seed=$(6) +latency=$(7) +snoop_rate=$(8) +policy=$(9) \
	  +verilator+seed+$(6) +verilator+rand+reset+2 +verilator+coverage+file+$$$$cover $(10) ) > $$$$log 2>&1 || status=$$$$?; \
	if grep -q '^mln_tb: PASS' $$$$log; then \
	  if missed=$$$$($(MLN_PYTHON) $(TB_COVER) $$$$cover $$$$log $(10)); then echo "PASS $(2)"; else echo "FAIL $(2): $$$$missed"; fi; \
	else reason=$$$$(grep -m1 -E '^mln_tb: first error|%Error' $$$$log | sed 's/^mln_tb: first error: //') || true; \
	  if [ $$$$status -eq 124 ]; then reason="no verdict within $$(TB_RUN_SECONDS) s"; fi; \
	  echo "FAIL $(2): $$$${reason:-no verdict, see $$$$log}"; fi | tee $$@
endef

# set, core, folder, name, seed, latency, snoops, policy, mode label, plusargs
tb_add = $(eval $(call tb_run,$(1),$(4).$(2).$(8).$(9).s$(5),$(2),$(3),$(4),$(5),$(6),$(7),$(8),$(10)))

# -----------------------------------------------------------------------------
# Targets, at fixed latency (20-cycle L2 hits, 200-cycle DRAM). Each reads the counter values that the
# scoreboard prints for every counter read of the kernel.
# -----------------------------------------------------------------------------

# Value of the nth read of one counter CSR in a log
TB_COUNTERS = tb_counter() { grep "counter: csr $$2 read" $$1 | sed -n "$$3p" | awk '{print $$6}'; }; \
	tb_delta() { local first second; first=$$(tb_counter $$1 $$2 1); second=$$(tb_counter $$1 $$2 2); \
	  if [ -z "$$first" ] || [ -z "$$second" ]; then echo ""; else echo $$(( 16\#$$second - 16\#$$first )); fi; }

TB_TARGET_ARGS := +snoop_at_release=0

$(call tb_add,suite,large,$(SW_BUILD),kernel_dram_loads,1,fixed,0,off,target,$(TB_TARGET_ARGS))
$(call tb_add,suite,large,$(SW_BUILD),kernel_dram_loads,1,fixed,0,exclusive,target,$(TB_TARGET_ARGS))
$(call tb_add,suite,large,$(SW_BUILD),kernel_mispredict,1,fixed,0,exclusive,target,$(TB_TARGET_ARGS))
$(call tb_add,suite,small,$(SW_BUILD),kernel_mispredict,1,fixed,0,exclusive,target,$(TB_TARGET_ARGS))
$(call tb_add,suite,large,$(SW_BUILD),kernel_dep_add,1,fixed,0,off,target,$(TB_TARGET_ARGS))

TB_MLP_OFF := $(TB_SUITE)/kernel_dram_loads.large.off.target.s1
TB_MLP_ON := $(TB_SUITE)/kernel_dram_loads.large.exclusive.target.s1

$(TB_SUITE)/target-mlp.result: $(TB_MLP_OFF).result $(TB_MLP_ON).result
	@$(TB_COUNTERS); requirement="requirement: cycles at most 0.6 of policy off, at least 6 MSHRs busy on average while misses are outstanding"; \
	off=$$(tb_delta $(TB_MLP_OFF).log b00); on=$$(tb_delta $(TB_MLP_ON).log b00); \
	busy=$$(tb_delta $(TB_MLP_ON).log b03); outstanding=$$(tb_delta $(TB_MLP_ON).log b04); \
	if ! grep -q '^PASS' $(TB_MLP_OFF).result || ! grep -q '^PASS' $(TB_MLP_ON).result; then \
	  echo "FAIL target-mlp: not measured, a kernel run failed (see $(TB_MLP_OFF).log and $(TB_MLP_ON).log), $$requirement"; \
	elif [ -z "$$off" ] || [ -z "$$on" ] || [ -z "$$busy" ] || [ -z "$$outstanding" ]; then \
	  echo "FAIL target-mlp: not measured, a counter read is missing from the logs, $$requirement"; \
	elif [ "$$outstanding" -eq 0 ] || [ "$$off" -eq 0 ]; then \
	  echo "FAIL target-mlp: not measured, no cycle with a miss outstanding was counted (hpm event 18), $$requirement"; \
	else \
	  awk -v off=$$off -v on=$$on -v busy=$$busy -v out=$$outstanding -v req="$$requirement" 'BEGIN { \
	    ratio = on / off; mshrs = busy / out; verdict = (ratio <= 0.6 && mshrs >= 6) ? "PASS" : "FAIL"; \
	    printf "%s target-mlp: cycle ratio %.3f (%d exclusive, %d off), %.2f MSHRs busy on average over %d miss-outstanding cycles, %s\n", \
	      verdict, ratio, on, off, mshrs, out, req }'; \
	fi | tee $@

# Every redirect is held to the limit through the longest that the testbench prints for each restart
# point, because each increment of events 19 and 21 saturates at 15. The mean comes from the counters.
# The small build has no second checkpoint, so only the committed-PC case applies there.
TB_REDIRECT_LARGE := $(TB_SUITE)/kernel_mispredict.large.exclusive.target.s1
TB_REDIRECT_SMALL := $(TB_SUITE)/kernel_mispredict.small.exclusive.target.s1
TB_REDIRECT_LIMIT := 10

TB_REDIRECT = tb_redirect() { \
	  log=$$1.log; cases=$$2; \
	  if ! grep -q '^PASS' $$1.result; then echo "not measured, the kernel run failed (see $$log)"; return 1; fi; \
	  ckpt_sum=$$(tb_delta $$log b03); ckpt_count=$$(tb_delta $$log b04); \
	  committed_sum=$$(tb_delta $$log b05); committed_count=$$(tb_delta $$log b06); \
	  if [ -z "$$ckpt_sum" ] || [ -z "$$ckpt_count" ] || [ -z "$$committed_sum" ] || [ -z "$$committed_count" ]; then \
	    echo "not measured, a counter read is missing from $$log"; return 1; fi; \
	  longest=$$(sed -n 's/^mln_tb: longest replayed-branch redirect \([0-9]*\) cycles to the checkpoint, \([0-9]*\) to the committed PC$$/\1 \2/p' $$log); \
	  if [ -z "$$longest" ]; then echo "not measured, $$log gives no longest redirect"; return 1; fi; \
	  awk -v cs=$$ckpt_sum -v cc=$$ckpt_count -v ms=$$committed_sum -v mc=$$committed_count -v cases=$$cases \
	      -v cl=$${longest% *} -v ml=$${longest\#* } -v limit=$(TB_REDIRECT_LIMIT) 'BEGIN { \
	    ok = 1; text = ""; \
	    if (cases == 2 || cl > 0) { \
	      if (cc == 0) { ok = 0; text = text "no redirect at the checkpoint counted (hpm event 20), "; } \
	      else text = text sprintf("longest %d and mean %.2f cycles at the checkpoint (%d redirects), ", cl, cs / cc, cc); \
	      if (cl > limit) ok = 0; } \
	    if (mc == 0) { ok = 0; text = text "no redirect at the committed PC counted (hpm event 22)"; } \
	    else text = text sprintf("longest %d and mean %.2f cycles at the committed PC (%d redirects)", ml, ms / mc, mc); \
	    if (ml > limit) ok = 0; \
	    print text; exit !ok }'; }

$(TB_SUITE)/target-redirect.result: $(TB_REDIRECT_LARGE).result $(TB_REDIRECT_SMALL).result
	@$(TB_COUNTERS); $(TB_REDIRECT); requirement="requirement: every redirect at most $(TB_REDIRECT_LIMIT) cycles from resolving to the first correct-path fetch"; \
	large=$$(tb_redirect $(TB_REDIRECT_LARGE) 2) && large_ok=1 || large_ok=0; \
	small=$$(tb_redirect $(TB_REDIRECT_SMALL) 1) && small_ok=1 || small_ok=0; \
	verdict=FAIL; if [ $$large_ok = 1 ] && [ $$small_ok = 1 ]; then verdict=PASS; fi; \
	echo "$$verdict target-redirect: large build $$large; small build $$small; $$requirement" | tee $@

TB_IPC_RUN := $(TB_SUITE)/kernel_dep_add.large.off.target.s1

$(TB_SUITE)/target-ipc.result: $(TB_IPC_RUN).result
	@$(TB_COUNTERS); cycles=$$(tb_delta $(TB_IPC_RUN).log b00); insns=$$(tb_delta $(TB_IPC_RUN).log b02); \
	if ! grep -q '^PASS' $(TB_IPC_RUN).result || [ -z "$$cycles" ] || [ -z "$$insns" ] || [ "$$cycles" -eq 0 ]; then \
	  echo "FAIL target-ipc: kernel_dep_add did not run to a pass with four counter reads, see $(TB_IPC_RUN).log"; \
	else \
	  awk -v i=$$insns -v c=$$cycles 'BEGIN { printf "%s target-ipc: IPC %.3f (%d instructions in %d cycles), requirement at least 1.7\n", \
	    (i >= 1.7 * c) ? "PASS" : "FAIL", i / c, i, c }'; \
	fi | tee $@

# Front-end throughput on straight-line and loop code; the requirements set no figure
$(call tb_add,suite,large,$(SW_BUILD),fetch_straight,1,fixed,0,off,target,$(TB_TARGET_ARGS))
$(call tb_add,suite,large,$(SW_BUILD),fetch_loop,1,fixed,0,off,target,$(TB_TARGET_ARGS))

TB_FETCH_IPC = tb_fetch_ipc() { \
	  run=$(TB_SUITE)/$$1.large.off.target.s1; cycles=$$(tb_delta $$run.log b00); insns=$$(tb_delta $$run.log b02); \
	  if ! grep -q '^PASS' $$run.result || [ -z "$$cycles" ] || [ -z "$$insns" ] || [ "$$cycles" -eq 0 ]; then \
	    echo "$$1 failed, see $$run.log"; return 1; fi; \
	  awk -v i=$$insns -v c=$$cycles 'BEGIN { printf "%.3f (%d instructions in %d cycles)", i / c, i, c }'; }

$(TB_SUITE)/measure-fetch.result: $(TB_SUITE)/fetch_straight.large.off.target.s1.result \
                                  $(TB_SUITE)/fetch_loop.large.off.target.s1.result
	@$(TB_COUNTERS); $(TB_FETCH_IPC); \
	if straight=$$(tb_fetch_ipc fetch_straight) && loop=$$(tb_fetch_ipc fetch_loop); then \
	  echo "PASS measure-fetch: IPC $$straight on straight-line code, $$loop on a loop, no figure required"; \
	else \
	  echo "FAIL measure-fetch: $$straight $$loop"; \
	fi | tee $@

# Committed stores to a stream of missing lines, drained behind a fence; the requirements set no figure
$(call tb_add,suite,large,$(SW_BUILD),kernel_store_stream,1,fixed,0,off,target,$(TB_TARGET_ARGS))

TB_STORE_STREAM_RUN := $(TB_SUITE)/kernel_store_stream.large.off.target.s1
TB_STORE_STREAM_LINES := 512

$(TB_SUITE)/measure-store-stream.result: $(TB_STORE_STREAM_RUN).result
	@$(TB_COUNTERS); cycles=$$(tb_delta $(TB_STORE_STREAM_RUN).log b00); \
	busy=$$(tb_delta $(TB_STORE_STREAM_RUN).log b03); outstanding=$$(tb_delta $(TB_STORE_STREAM_RUN).log b04); \
	if ! grep -q '^PASS' $(TB_STORE_STREAM_RUN).result || [ -z "$$cycles" ] || [ -z "$$busy" ] || \
	   [ -z "$$outstanding" ] || [ "$$outstanding" -eq 0 ]; then \
	  echo "FAIL measure-store-stream: kernel_store_stream did not run to a pass with its counter reads, see $(TB_STORE_STREAM_RUN).log"; \
	else \
	  awk -v c=$$cycles -v b=$$busy -v o=$$outstanding -v n=$(TB_STORE_STREAM_LINES) 'BEGIN { \
	    printf "PASS measure-store-stream: %.1f cycles per line (%d cycles for %d lines), %.2f fills in flight on average over %d miss-outstanding cycles, no figure required\n", \
	      c / n, c, n, b / o, o }'; \
	fi | tee $@

TB_suite_RUNS := target-mlp target-redirect target-ipc measure-fetch measure-store-stream $(TB_suite_RUNS)

# Alone, a target fails on FAIL
target-ipc target-mlp target-redirect measure-fetch measure-store-stream: %: $(TB_SUITE)/%.result
	@grep -q '^PASS' $<

# -----------------------------------------------------------------------------
# Suite of make test
# -----------------------------------------------------------------------------

# Directed programs: large build under the exclusive policy at fixed latency and under the simultaneous one
# at random latency with snoops. Their runs with speculation off and on the small build come after the
# debug programs. The two DRAM-bound kernels run at fixed latency for their targets already.
# TB_FIXED_ARGS_<name> adds plusargs to the fixed-latency run, such as the cover points it must reach.
TB_TARGET_KERNELS := kernel_dram_loads kernel_mispredict
TB_FIXED_ARGS_spec_scout_load_fault := +require_cover=cover_overflow_scout_load_fault
$(foreach name,$(filter-out $(TB_FLUSH_NAMES),$(TB_DIRECTED)),\
  $(if $(filter $(name),$(TB_TARGET_KERNELS)),,\
    $(call tb_add,suite,large,$(SW_BUILD),$(name),1,fixed,0,exclusive,fixed,$(TB_FIXED_ARGS_$(name))))\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),3,random,20,simultaneous,snoop))

# The scout load fault on the small build, where one queue overflows
$(call tb_add,suite,small,$(SW_BUILD),spec_scout_load_fault,1,fixed,0,exclusive,fixed,$(TB_FIXED_ARGS_spec_scout_load_fault))

# Generated programs: every seed under the exclusive policy and under the simultaneous one with snoops,
# seed 1 of each profile also with speculation off and on the small build
$(foreach name,$(TB_GENERATED),\
  $(call tb_add,suite,large,$(GEN_BUILD),$(name),1,fixed,0,exclusive,fixed)\
  $(call tb_add,suite,large,$(GEN_BUILD),$(name),3,random,20,simultaneous,snoop))
$(foreach profile,$(GEN_PROFILES),\
  $(call tb_add,suite,large,$(GEN_BUILD),$(profile)_1,1,fixed,0,off,fixed)\
  $(call tb_add,suite,small,$(GEN_BUILD),$(profile)_1,3,random,20,exclusive,snoop))

# Speculation programs at fixed latency under the simultaneous policy, where the spacing they sweep matters
$(foreach name,review_o1_commit_inflight review_o2_cpf_merge review_o3_alias_spacing review_o6_replay_store_load,\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),1,fixed,0,simultaneous,fixed))

# A replayed store and load of one word, which meet the same way with one epoch
$(call tb_add,suite,small,$(SW_BUILD),review_o6_replay_store_load,1,fixed,0,exclusive,fixed)

# Second-checkpoint takes while epoch 0 replays a store and loads of its word, at fixed latency, where the
# swept delay is exact. The run must see the take land on the replayed store in every stage. One run takes
# about three minutes, so the random-latency seeds with snoops run in the sweep.
TB_TAKE_REPLAY_COVER := +require_cover=cover_take_replay_store_e1,cover_take_replay_store_e2,$\
                        cover_take_replay_store_e3,cover_take_replay_store_w
$(call tb_add,suite,large,$(SW_BUILD),spec_take_replay_store,1,fixed,0,simultaneous,take_replay,$(TB_TAKE_REPLAY_COVER))
# The same takes where the behind thread's head has just become ready, behind an ahead thread that waits
# for an I-cache fill
$(call tb_add,suite,large,$(SW_BUILD),spec_take_replay_gap,1,fixed,0,simultaneous,take_replay,$(TB_TAKE_REPLAY_COVER))
$(foreach policy,exclusive simultaneous,$(foreach seed,21 22 23,\
  $(call tb_add,sweep,large,$(SW_BUILD),spec_take_replay_store,$(seed),random,20,$(policy),take_replay,$(TB_TAKE_REPLAY_COVER))))

# Forced fails: snoops aimed at the line each epoch reads, on its speculative records or on replays
TB_FORCED_FAIL_CASES := review_o2_pair_take review_o2_jalr_link review_o2_cpf_merge review_o4_divide_pair \
                        review_l1_amo review_l1_csr review_l1_clean_page
$(foreach name,$(TB_FORCED_FAIL_CASES),\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),12,fixed,0,exclusive,forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=200 +min_fails=1)\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),13,random,0,simultaneous,forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=200 +min_fails=1)\
  $(call tb_add,suite,small,$(SW_BUILD),$(name),12,fixed,0,exclusive,forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=200 +min_fails=1))
# Two hits behind a miss that only the late mark puts in the epoch, with a snoop on every speculative record
$(foreach policy,exclusive simultaneous,\
  $(call tb_add,suite,large,$(SW_BUILD),spec_r13_two_hits,12,fixed,0,$(policy),forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=1000 +min_fails=1))
$(call tb_add,suite,small,$(SW_BUILD),spec_r13_two_hits,12,fixed,0,exclusive,forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=1000 +min_fails=1)
# A deferred store that rewrites a pointer, read ahead, so that the store through it changes page on the
# alias fail
$(foreach policy,exclusive simultaneous,\
  $(call tb_add,suite,large,$(SW_BUILD),spec_alias_pointer_store,1,fixed,0,$(policy),alias_fail,+min_fails=1))
$(call tb_add,suite,small,$(SW_BUILD),spec_alias_pointer_store,1,fixed,0,exclusive,alias_fail,+min_fails=1)
# The late-mark queue filled as far as the pipeline can, with snoops on the first hit's line under the
# speculating policies
$(foreach core,large small,$(foreach policy,$(TB_POLICIES_$(core)),\
  $(call tb_add,suite,$(core),$(SW_BUILD),spec_late_queue_full,12,fixed,0,$(policy),late_full,$\
    +require_cover=cover_late_full $(if $(filter off,$(policy)),,$(TB_SNOOP_LINE) +snoop_speculative=1000))))
# Four hits behind a miss, the first on the snooped line, so that several loads wait for a late mark
$(foreach policy,exclusive simultaneous,\
  $(call tb_add,suite,large,$(SW_BUILD),spec_late_marks_three,12,fixed,0,$(policy),forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=1000 +min_fails=1))
$(call tb_add,suite,small,$(SW_BUILD),spec_late_marks_three,12,fixed,0,exclusive,forced_fail,$(TB_SNOOP_LINE) +snoop_speculative=1000 +min_fails=1)
# A synonym eviction in the first cycle of an epoch, before the late mark, after a flush dropped a queue
# entry whose line a snoop aimed at the flush had taken. The program checks the fail counts itself. The
# small build has no synonyms and must see no fail.
$(foreach policy,exclusive simultaneous,\
  $(call tb_add,suite,large,$(TB_SELFCHECK_BUILD),spec_late_stale_cause,1,fixed,0,$(policy),late_cause,$\
    $(TB_SNOOP_LINE) +snoop_flush=1000 +require_cover=cover_fail_beside_stale_loss))
$(call tb_add,suite,small,$(TB_SELFCHECK_BUILD),spec_late_stale_cause,1,fixed,0,exclusive,late_cause,$\
  $(TB_SNOOP_LINE) +snoop_flush=1000)
$(foreach policy,exclusive simultaneous,\
  $(call tb_add,suite,large,$(SW_BUILD),spec_snoop_replay,14,fixed,0,$(policy),snoop_replay,$(TB_SNOOP_LINE) +snoop_replay=300 +min_fails=1))
$(call tb_add,suite,small,$(SW_BUILD),spec_snoop_replay,14,fixed,0,exclusive,snoop_replay,$(TB_SNOOP_LINE) +snoop_replay=300 +min_fails=1)

# Device reads counted on the bus: exactly one per round of each program
$(foreach policy,off exclusive simultaneous,\
  $(call tb_add,suite,large,$(SW_BUILD),review_l1_io_load,12,fixed,0,$(policy),io_count,$(TB_SNOOP_LINE) +snoop_speculative=200 +io_reads=10000005:24)\
  $(call tb_add,suite,large,$(SW_BUILD),review_l2_io_pointer,12,fixed,0,$(policy),io_count,+io_reads=10000005:24))
$(call tb_add,suite,small,$(SW_BUILD),review_l2_io_pointer,12,fixed,0,exclusive,io_count,+io_reads=10000005:24)

# Reset in traffic, then the whole program again
TB_RESET_CASES := smoke io_uncached ldst_forward lrsc_amo irq_clint vm_sv39
$(foreach name,$(TB_RESET_CASES),\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),4,random,20,simultaneous,reset,+reset_at=700)\
  $(call tb_add,suite,small,$(SW_BUILD),$(name),5,fixed,0,exclusive,reset,+reset_at=400))

# Write responses held back 300 cycles, so a read that overtakes a write-back returns stale data
$(foreach name,dcache_evict_reread dcache_synonym,\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),6,fixed,0,exclusive,slow_writes,+write_delay=300)\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),7,random,0,simultaneous,slow_writes,+write_delay=300))

# Snoops aimed at fills that have no data yet, which the L2 then serves only after the acknowledge
$(foreach name,dcache_set_conflict dcache_evict_reread ldst_forward,\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),8,random,0,simultaneous,snoop_fills,+snoop_fills=500)\
  $(call tb_add,suite,small,$(SW_BUILD),$(name),8,fixed,0,exclusive,snoop_fills,+snoop_fills=500))

# Snoops aimed at lines that retired stores are draining into
$(foreach name,ldst_forward dcache_set_conflict lrsc_amo,\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),9,random,0,simultaneous,snoop_stores,+snoop_stores=300)\
  $(call tb_add,suite,small,$(SW_BUILD),$(name),9,fixed,0,exclusive,snoop_stores,+snoop_stores=300))

# Snoops to the reserved line after every LR, and at random
$(call tb_add,suite,large,$(SW_BUILD),lrsc_snooped,10,fixed,50,exclusive,snoop_lr,+snoop_line=80700000 +snoop_lr=1000)
$(call tb_add,suite,large,$(SW_BUILD),lrsc_snooped,11,random,50,simultaneous,snoop_lr,+snoop_line=80700000 +snoop_lr=1000)
$(call tb_add,suite,small,$(SW_BUILD),lrsc_snooped,10,fixed,50,exclusive,snoop_lr,+snoop_line=80700000 +snoop_lr=1000)

# Self-checking programs: interrupt latency, interrupts during re-execution, FP event counts, and a store
# dropped after its fill erred
$(foreach name,irq_latency spec_irq_reexecute fp_hpm_events,\
  $(call tb_add,suite,large,$(TB_SELFCHECK_BUILD),$(name),1,fixed,0,exclusive,fixed)\
  $(call tb_add,suite,large,$(TB_SELFCHECK_BUILD),$(name),2,random,0,simultaneous,random)\
  $(call tb_add,suite,small,$(TB_SELFCHECK_BUILD),$(name),1,fixed,0,exclusive,fixed))
$(call tb_add,suite,large,$(TB_SELFCHECK_BUILD),fp_hpm_events,1,fixed,0,off,fixed)
$(call tb_add,suite,large,$(TB_SELFCHECK_BUILD),store_fill_error,1,fixed,0,exclusive,fixed,+bad_lines=80a00000)
$(call tb_add,suite,large,$(TB_SELFCHECK_BUILD),store_fill_error,2,random,20,simultaneous,random,+bad_lines=80a00000)
$(call tb_add,suite,small,$(TB_SELFCHECK_BUILD),store_fill_error,1,fixed,0,exclusive,fixed,+bad_lines=80a00000)

# Faults of fetch and decode found by the ahead thread defer poisoned, so every run fails speculation at
# least once before the precise trap
TB_FAULT_AHEAD_CASES := spec_fetch_access_ahead spec_fetch_page_ahead spec_illegal_ahead spec_ecall_ahead \
                        spec_ebreak_ahead
$(foreach name,$(TB_FAULT_AHEAD_CASES),\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),1,fixed,0,exclusive,poison,+min_fails=1)\
  $(call tb_add,suite,large,$(SW_BUILD),$(name),1,fixed,0,simultaneous,poison,+min_fails=1)\
  $(call tb_add,suite,small,$(SW_BUILD),$(name),1,fixed,0,exclusive,poison,+min_fails=1))

# -----------------------------------------------------------------------------
# Registered flush: the programs of review rows T1 to T4 and of the shadow cycle. Each runs at fixed latency,
# where its swept spacing is exact, under every policy of both builds, and must reach the cover points
# listed for the run's policy. A cover point that a policy cannot reach is not required there: the marks,
# deferrals, takes and fails need speculation, and epoch 1 needs the large build.
# -----------------------------------------------------------------------------

$(TB_FLUSH_NAMES:%=$(SW_BUILD)/%.elf): $(SW_CASES_DIR)/flush_test.h

TB_FLUSH_SELFCHECK_NAMES := flush_shadow_irq flush_shadow_csr
TB_FLUSH_DEBUG_NAMES := flush_shadow_halt

TB_FLUSH_ARGS_review_t2_io_behind_trap := +io_reads=10000005:32
TB_FLUSH_ARGS_review_t4_snoop_young := $(TB_SNOOP_LINE) +snoop_replay=1000 +min_fails=1
TB_FLUSH_ARGS_flush_shadow_load := $(TB_SNOOP_LINE) +snoop_speculative=200
TB_FLUSH_ARGS_flush_commit_fail := $(TB_SNOOP_LINE) +snoop_replay=1000 +min_fails=1
TB_FLUSH_ARGS_flush_double_fail := $(TB_SNOOP_LINE) +snoop_pair=300 +min_fails=1
TB_FLUSH_ARGS_flush_shadow_bus := $(TB_SNOOP_LINE) +snoop_flush=500 +fill_flush=500
TB_FLUSH_ARGS_flush_shadow_irq := +irq_flush=1
TB_FLUSH_ARGS_flush_shadow_csr := +irq_flush=1

# Cover points required in every run, under a speculating policy, and in one build and policy
TB_FLUSH_COVER_review_t1_mispredict_slots := cover_kill_younger_store cover_kill_branch_e1
TB_FLUSH_COVER_review_t1_mispredict_slots_large_off := cover_kill_stalled
TB_FLUSH_COVER_review_t1_mispredict_slots_small_off := cover_kill_stalled
TB_FLUSH_COVER_review_t2_io_behind_trap := cover_shadow_io_w
TB_FLUSH_COVER_review_t3_take_replay_large_simultaneous := cover_take_rewinds_replay
TB_FLUSH_COVER_review_t4_snoop_young_large_exclusive := cover_young_fail_head_buffered
TB_FLUSH_COVER_review_t4_snoop_young_large_simultaneous := cover_young_fail_head_buffered
TB_FLUSH_COVER_flush_shadow_store := cover_shadow_store_e3
TB_FLUSH_COVER_flush_shadow_load_speculating := cover_shadow_load_mark_e2
TB_FLUSH_COVER_flush_shadow_branch := cover_shadow_branch_e1
TB_FLUSH_COVER_flush_shadow_csr := cover_shadow_csr_write_w
TB_FLUSH_COVER_flush_shadow_defer_pair_speculating := cover_shadow_defer_pair_w
TB_FLUSH_COVER_flush_commit_fail_speculating := cover_commit_meets_fail
TB_FLUSH_COVER_flush_double_fail_speculating := cover_shadow_lsu_fail
TB_FLUSH_COVER_flush_double_fail_large_exclusive := cover_fail_older_after_younger cover_fail_younger_after_older
TB_FLUSH_COVER_flush_double_fail_large_simultaneous := cover_fail_older_after_younger cover_fail_younger_after_older
TB_FLUSH_COVER_flush_shadow_bus := cover_shadow_snoop cover_shadow_fill
TB_FLUSH_COVER_flush_shadow_irq := cover_shadow_interrupt
TB_FLUSH_COVER_flush_shadow_halt := cover_shadow_halt_request

tb_comma := ,
tb_space := $(subst ,, )

# name, core, policy
tb_flush_covers = $(strip $(TB_FLUSH_COVER_$(1)) $(if $(filter-out off,$(3)),$(TB_FLUSH_COVER_$(1)_speculating)) \
                    $(TB_FLUSH_COVER_$(1)_$(2)_$(3)))
tb_flush_require = $(if $(call tb_flush_covers,$(1),$(2),$(3)),\
                     +require_cover=$(subst $(tb_space),$(tb_comma),$(call tb_flush_covers,$(1),$(2),$(3))))

# Random snoops per 1000 cycles in the fixed-latency runs. The snoops aimed at predicted shadow cycles of
# flush_shadow_bus are never accepted in one, and random snoops to lines in use are.
TB_FLUSH_SNOOPS_flush_shadow_bus := 50

# folder, name, core, policy
tb_flush_add = $(call tb_add,suite,$(3),$(1),$(2),1,fixed,$(or $(TB_FLUSH_SNOOPS_$(2)),0),$(4),flush,\
                 $(TB_FLUSH_ARGS_$(2)) $(call tb_flush_require,$(2),$(3),$(4)))

# folder, name: every policy of both builds, and random latency with snoops with no cover point required
tb_flush_runs = $(foreach core,large small,$(foreach policy,$(TB_POLICIES_$(core)),\
                  $(call tb_flush_add,$(1),$(2),$(core),$(policy))))\
                $(call tb_add,suite,large,$(1),$(2),3,random,20,simultaneous,snoop,$(TB_FLUSH_ARGS_$(2)))

$(foreach name,$(TB_FLUSH_NAMES),$(call tb_flush_runs,$(SW_BUILD),$(name)))
$(foreach name,$(TB_FLUSH_SELFCHECK_NAMES),$(call tb_flush_runs,$(TB_SELFCHECK_BUILD),$(name)))

# Halt during a walk, FP flags at commit, fence trace addresses and interrupts in front of AMOs: every policy
# of both builds at fixed latency, where the swept spacing is exact. The cover points need speculation only
# for the divide. The debug ROM path is spelled out because TB_DEBUG_ARGS is set further down.
TB_CORNER_DEBUG_ARGS := +debug_rom=$(TB_DEBUG_BUILD)/rom/debug_rom.hex +timeout=1000000
$(foreach core,large small,$(foreach policy,$(TB_POLICIES_$(core)),\
  $(call tb_add,suite,$(core),$(TB_DEBUG_BUILD),debug_halt_walk_cancel,1,fixed,0,$(policy),debug,$\
    $(TB_CORNER_DEBUG_ARGS) +require_cover=cover_walk_cancelled)\
  $(call tb_add,suite,$(core),$(TB_FP_BUILD),fp_divide_flags_commit_sweep,1,fixed,0,$(policy),corner,$\
    $(if $(filter off,$(policy)),,+require_cover=cover_fp_divide_retire_at_commit))\
  $(call tb_add,suite,$(core),$(SW_BUILD),trace_fence_paddr,1,fixed,0,$(policy),corner)\
  $(call tb_add,suite,$(core),$(TB_SELFCHECK_BUILD),amo_irq_shadow,1,fixed,0,$(policy),fixed,$\
    +require_cover=cover_serializing_shadow_kill)))

# Interrupts and halts swept across the A/D swap of a store's walk, at fixed latency under every policy of
# both builds
$(foreach core,large small,$(foreach policy,$(TB_POLICIES_$(core)),\
  $(call tb_add,suite,$(core),$(TB_SELFCHECK_BUILD),ad_store_irq_sweep,1,fixed,0,$(policy),fixed,$\
    +require_cover=cover_walk_swap_withdrawn)\
  $(call tb_add,suite,$(core),$(TB_DEBUG_BUILD),debug_halt_store_dirty,1,fixed,0,$(policy),debug,$\
    $(TB_CORNER_DEBUG_ARGS) +require_cover=cover_walk_swap_withdrawn)))

# -----------------------------------------------------------------------------
# Sweep of make tb-sweep, outside CI: every program under every policy of each build, at fixed latency,
# random latency and random latency with snoops (small build: fixed and with snoops), and every bus mode
# of the suite under every policy
# -----------------------------------------------------------------------------

tb_sweep_policies = $(foreach policy,$(TB_POLICIES_$(2)),$(call tb_add,sweep,$(2),$(3),$(4),$(5),$(6),$(7),$(policy),$(1),$(8)))

$(foreach name,$(TB_DIRECTED),\
  $(call tb_sweep_policies,fixed,large,$(SW_BUILD),$(name),1,fixed,0)\
  $(call tb_sweep_policies,random,large,$(SW_BUILD),$(name),2,random,0)\
  $(call tb_sweep_policies,snoop,large,$(SW_BUILD),$(name),3,random,20)\
  $(call tb_sweep_policies,fixed,small,$(SW_BUILD),$(name),1,fixed,0)\
  $(call tb_sweep_policies,snoop,small,$(SW_BUILD),$(name),3,random,20))
$(foreach name,$(TB_GENERATED),\
  $(call tb_sweep_policies,fixed,large,$(GEN_BUILD),$(name),1,fixed,0)\
  $(call tb_sweep_policies,random,large,$(GEN_BUILD),$(name),2,random,0)\
  $(call tb_sweep_policies,snoop,large,$(GEN_BUILD),$(name),3,random,20)\
  $(call tb_sweep_policies,fixed,small,$(GEN_BUILD),$(name),1,fixed,0)\
  $(call tb_sweep_policies,snoop,small,$(GEN_BUILD),$(name),3,random,20))
$(foreach core,large small,\
  $(foreach name,$(TB_FORCED_FAIL_CASES),\
    $(call tb_sweep_policies,forced_fail,$(core),$(SW_BUILD),$(name),12,random,0,$(TB_SNOOP_LINE) +snoop_speculative=200 +min_fails=1))\
  $(call tb_sweep_policies,snoop_replay,$(core),$(SW_BUILD),spec_snoop_replay,14,random,0,$(TB_SNOOP_LINE) +snoop_replay=300 +min_fails=1)\
  $(call tb_sweep_policies,io_count,$(core),$(SW_BUILD),review_l1_io_load,12,random,0,$(TB_SNOOP_LINE) +snoop_speculative=200 +io_reads=10000005:24)\
  $(call tb_sweep_policies,io_count,$(core),$(SW_BUILD),review_l2_io_pointer,12,random,0,+io_reads=10000005:24)\
  $(foreach name,$(TB_RESET_CASES),\
    $(call tb_sweep_policies,reset,$(core),$(SW_BUILD),$(name),4,random,20,+reset_at=700))\
  $(foreach name,dcache_evict_reread dcache_synonym,\
    $(call tb_sweep_policies,slow_writes,$(core),$(SW_BUILD),$(name),7,random,0,+write_delay=300))\
  $(foreach name,dcache_set_conflict dcache_evict_reread ldst_forward,\
    $(call tb_sweep_policies,snoop_fills,$(core),$(SW_BUILD),$(name),8,random,0,+snoop_fills=500))\
  $(foreach name,ldst_forward dcache_set_conflict lrsc_amo,\
    $(call tb_sweep_policies,snoop_stores,$(core),$(SW_BUILD),$(name),9,random,0,+snoop_stores=300))\
  $(call tb_sweep_policies,snoop_lr,$(core),$(SW_BUILD),lrsc_snooped,11,random,50,+snoop_line=80700000 +snoop_lr=1000)\
  $(foreach name,irq_latency spec_irq_reexecute fp_hpm_events,\
    $(call tb_sweep_policies,random,$(core),$(TB_SELFCHECK_BUILD),$(name),2,random,0))\
  $(call tb_sweep_policies,random,$(core),$(TB_SELFCHECK_BUILD),store_fill_error,2,random,20,+bad_lines=80a00000))

# =============================================================================
# FP programs: the directed ones of dv/tests/cases/fp and the generated fp profile. The suite takes a
# fixed-seed subset, and tb-sweep and tb-fp take every program under every policy of both builds.
# =============================================================================

TB_FP_GENERATED := $(GEN_FP_NAMES)
TB_FP_SUITE_GENERATED := fp_1 fp_2
TB_FP_FORCED_FAIL_CASES := fp_epoch_flags fp_divsqrt_fail review_o4_fp_pair
TB_FP_FORCED_FAIL_ARGS := $(TB_SNOOP_LINE) +snoop_speculative=200 +min_fails=1

# Fewest FP records that these suite runs must show replayed, run ahead in an open epoch and dropped at a
# fail. The minimums sit well below the counts of the runs when they were set, so that a change of timing
# alone does not fail them.
TB_FP_COVER_fp_load_miss_fma_exclusive    := +require_fp_replay=1000
TB_FP_COVER_fp_load_miss_fma_simultaneous := +require_fp_replay=500 +require_fp_speculative=150 +require_fp_failed=20
TB_FP_COVER_fp_1_exclusive                := +require_fp_replay=100 +require_fp_speculative=60 +require_fp_failed=10
TB_FP_COVER_fp_1_simultaneous             := +require_fp_replay=100 +require_fp_speculative=100 +require_fp_failed=50
TB_FP_COVER_fp_2_exclusive                := +require_fp_replay=100 +require_fp_speculative=20 +require_fp_failed=1
TB_FP_COVER_fp_2_simultaneous             := +require_fp_replay=80 +require_fp_speculative=40 +require_fp_failed=50

# Suite: directed programs on the large build under the exclusive policy and under the simultaneous one at
# random latency with snoops, forced fails, and two generated seeds. Their runs with speculation off and on
# the small build come after the debug programs.
$(foreach name,$(TB_FP_NAMES),\
  $(call tb_add,suite,large,$(TB_FP_BUILD),$(name),1,fixed,0,exclusive,fixed,$(TB_FP_COVER_$(name)_exclusive))\
  $(call tb_add,suite,large,$(TB_FP_BUILD),$(name),3,random,20,simultaneous,snoop,$(TB_FP_COVER_$(name)_simultaneous)))
$(foreach name,review_o4_fp_pair fp_commit_inflight,\
  $(call tb_add,suite,large,$(TB_FP_BUILD),$(name),1,fixed,0,simultaneous,fixed))
# A divide's speculative retire in its epoch's commit cycle, which the fixed latency puts in a few rounds
$(call tb_add,suite,large,$(TB_FP_BUILD),fp_divide_commit_flags,1,fixed,0,simultaneous,fixed,$\
  +require_cover=cover_fp_divide_retire_at_commit)
$(foreach name,$(TB_FP_FORCED_FAIL_CASES),\
  $(call tb_add,suite,large,$(TB_FP_BUILD),$(name),12,fixed,0,exclusive,forced_fail,$(TB_FP_FORCED_FAIL_ARGS))\
  $(call tb_add,suite,large,$(TB_FP_BUILD),$(name),13,random,0,simultaneous,forced_fail,$(TB_FP_FORCED_FAIL_ARGS)))
$(foreach name,$(TB_FP_SUITE_GENERATED),\
  $(call tb_add,suite,large,$(GEN_BUILD),$(name),1,fixed,0,exclusive,fixed,$(TB_FP_COVER_$(name)_exclusive))\
  $(call tb_add,suite,large,$(GEN_BUILD),$(name),3,random,20,simultaneous,snoop,$(TB_FP_COVER_$(name)_simultaneous)))

# Sweep and tb-fp: every program under every policy of each build, at fixed latency, random latency and
# random latency with snoops (small build: fixed and with snoops), and the forced fails.
# set, mode label, core, folder, name, seed, latency, snoops, plusargs
tb_fp_policies = $(foreach policy,$(TB_POLICIES_$(3)),$(call tb_add,$(1),$(3),$(4),$(5),$(6),$(7),$(8),$(policy),$(2),$(9)))

# set, folder, name
tb_fp_modes = $(call tb_fp_policies,$(1),fixed,large,$(2),$(3),1,fixed,0)\
  $(call tb_fp_policies,$(1),random,large,$(2),$(3),2,random,0)\
  $(call tb_fp_policies,$(1),snoop,large,$(2),$(3),3,random,20)\
  $(call tb_fp_policies,$(1),fixed,small,$(2),$(3),1,fixed,0)\
  $(call tb_fp_policies,$(1),snoop,small,$(2),$(3),3,random,20)

$(foreach set,sweep fp,\
  $(foreach name,$(TB_FP_NAMES),$(call tb_fp_modes,$(set),$(TB_FP_BUILD),$(name)))\
  $(foreach name,$(TB_FP_GENERATED),$(call tb_fp_modes,$(set),$(GEN_BUILD),$(name)))\
  $(foreach core,large small,\
    $(foreach name,$(TB_FP_FORCED_FAIL_CASES),\
      $(call tb_fp_policies,$(set),forced_fail,$(core),$(TB_FP_BUILD),$(name),12,random,0,$(TB_FP_FORCED_FAIL_ARGS)))))

# IPC of the FP and integer pairs of fp_int_pairs with speculation off; the requirements set no figure
$(call tb_add,suite,large,$(TB_FP_BUILD),fp_int_pairs,1,fixed,0,off,target,$(TB_TARGET_ARGS))
TB_FP_PAIRS_RUN := $(TB_SUITE)/fp_int_pairs.large.off.target.s1

$(TB_SUITE)/measure-fp-pairs.result: $(TB_FP_PAIRS_RUN).result | tb-suite-inputs
	@$(TB_COUNTERS); cycles=$$(tb_delta $(TB_FP_PAIRS_RUN).log b00); insns=$$(tb_delta $(TB_FP_PAIRS_RUN).log b02); \
	if ! grep -q '^PASS' $(TB_FP_PAIRS_RUN).result || [ -z "$$cycles" ] || [ -z "$$insns" ] || [ "$$cycles" -eq 0 ]; then \
	  echo "FAIL measure-fp-pairs: fp_int_pairs did not run to a pass with four counter reads, see $(TB_FP_PAIRS_RUN).log"; \
	else \
	  awk -v i=$$insns -v c=$$cycles 'BEGIN { printf "PASS measure-fp-pairs: IPC %.3f (%d instructions in %d cycles) on FP and integer pairs, no figure required\n", \
	    i / c, i, c }'; \
	fi | tee $@

# Cycles per dependent fmadd.d in the timed chain of fp_bypass_chain, with speculation off. Between the
# two minstret reads retire the first of them, the call, the chain, its return and the second mcycle read.
$(call tb_add,suite,large,$(TB_FP_BUILD),fp_bypass_chain,1,fixed,0,off,target,$(TB_TARGET_ARGS))
TB_FP_CHAIN_RUN := $(TB_SUITE)/fp_bypass_chain.large.off.target.s1

$(TB_SUITE)/measure-fp-chain.result: $(TB_FP_CHAIN_RUN).result | tb-suite-inputs
	@$(TB_COUNTERS); cycles=$$(tb_delta $(TB_FP_CHAIN_RUN).log b00); insns=$$(tb_delta $(TB_FP_CHAIN_RUN).log b02); \
	if ! grep -q '^PASS' $(TB_FP_CHAIN_RUN).result || [ -z "$$cycles" ] || [ -z "$$insns" ] || [ "$$insns" -le 4 ]; then \
	  echo "FAIL measure-fp-chain: fp_bypass_chain did not run to a pass with four counter reads, see $(TB_FP_CHAIN_RUN).log"; \
	else \
	  awk -v i=$$insns -v c=$$cycles 'BEGIN { printf "PASS measure-fp-chain: %.2f cycles per dependent fmadd.d (%d cycles for %d), no figure required\n", \
	    c / (i - 4), c, i - 4 }'; \
	fi | tee $@

TB_suite_RUNS += measure-fp-pairs measure-fp-chain

.PHONY: measure-fp-pairs measure-fp-chain tb-fp
measure-fp-pairs measure-fp-chain: %: $(TB_SUITE)/%.result
	@grep -q '^PASS' $<

# Cycles per link of dependent fmadd.d chains with speculation off, through rs1, rs2 and rs3 in turn, each
# from the difference between a long and a short chain so that the counter reads and calls cancel. The
# limit is the issue distance that the design document gives for a multiply-add on the result of the one
# before, and the slowest operand is held to it.
TB_FP_FMA_ISSUE_CYCLES ?= 4
$(call tb_add,suite,large,$(TB_FP_BUILD),fp_dependent_latency,1,fixed,0,off,target,$(TB_TARGET_ARGS))
TB_FP_LATENCY_RUN := $(TB_SUITE)/fp_dependent_latency.large.off.target.s1

# Counter reads n to n + 3 of one CSR bracket the short chain and then the long one, and the function prints
# the long chain's count less the short one's
TB_FP_LATENCY = tb_chain_delta() { \
	  local values; values=($$(for n in 0 1 2 3; do tb_counter $$1 $$2 $$(( $$3 + n )); done)); \
	  if [ $${\#values[@]} -ne 4 ]; then echo ""; return; fi; \
	  echo $$(( (16\#$${values[3]} - 16\#$${values[2]}) - (16\#$${values[1]} - 16\#$${values[0]}) )); }

$(TB_SUITE)/check-fp-latency.result: $(TB_FP_LATENCY_RUN).result | tb-suite-inputs
	@$(TB_COUNTERS); $(TB_FP_LATENCY); log=$(TB_FP_LATENCY_RUN).log; requirement="limit $(TB_FP_FMA_ISSUE_CYCLES) cycles per link"; \
	if ! grep -q '^PASS' $(TB_FP_LATENCY_RUN).result; then \
	  echo "FAIL check-fp-latency: not measured, fp_dependent_latency failed (see $$log), $$requirement"; \
	elif [ $$(grep -c 'counter: csr b00 read' $$log) -ne 12 ] || [ $$(grep -c 'counter: csr b02 read' $$log) -ne 12 ]; then \
	  echo "FAIL check-fp-latency: not measured, $$log does not hold 12 reads each of mcycle and minstret, $$requirement"; \
	else \
	  figures=""; verdict=PASS; \
	  for operand in 1 2 3; do \
	    first=$$(( 4 * operand - 3 )); cycles=$$(tb_chain_delta $$log b00 $$first); links=$$(tb_chain_delta $$log b02 $$first); \
	    if [ -z "$$cycles" ] || [ -z "$$links" ] || [ "$$links" -le 0 ]; then \
	      verdict=FAIL; figures="$$figures rs$$operand not measured (counter reads missing from $$log),"; continue; fi; \
	    figure=$$(awk -v c=$$cycles -v l=$$links -v o=$$operand -v limit=$(TB_FP_FMA_ISSUE_CYCLES) 'BEGIN { \
	      printf "%.2f through rs%d (%d cycles over %d links),", c / l, o, c, l; exit (c > limit * l) }') || verdict=FAIL; \
	    figures="$$figures $$figure"; \
	  done; \
	  echo "$$verdict check-fp-latency: cycles per dependent fmadd.d$$figures $$requirement"; \
	fi | tee $@

TB_suite_RUNS += check-fp-latency

.PHONY: check-fp-latency
check-fp-latency: %: $(TB_SUITE)/%.result
	@grep -q '^PASS' $<

# -----------------------------------------------------------------------------
# Debug mode and triggers. The programs of dv/tests/cases/debug check themselves and run with the
# testbench's debug module and its ROM; those in TB_DEBUG_REF_NAMES enter no debug mode and are compared
# with QEMU instead. The trig_ programs need no debug module but run with it like the others. The suite keeps a small set; the sweep runs every program under every policy.
# -----------------------------------------------------------------------------

TB_DEBUG_DIR       := $(SW_CASES_DIR)/debug
TB_DEBUG_REF_BUILD := $(TB_BUILD)/debug_ref
TB_DEBUG_ROM       := $(TB_DEBUG_BUILD)/rom/debug_rom.hex
TB_DEBUG_ARGS      := +debug_rom=$(TB_DEBUG_ROM) +timeout=1000000
TB_DEBUG_MAKE       = $(MAKE) --no-print-directory -f dv/sw/sw.mk SW_BUILD=$(1) SW_CASES_DIR=$(TB_DEBUG_DIR)

TB_DEBUG_NAMES := debug_halt_miss debug_halt_reexecute debug_halt_walk debug_halt_latency debug_halt_mprv debug_halted_snoop \
                  debug_step debug_step_miss debug_stepie debug_ebreak debug_stopcount debug_dmode \
                  debug_trigger_execute debug_trigger_ahead debug_trigger_deferred_store debug_icount \
                  debug_cause_priority debug_xret
TB_DEBUG_REF_NAMES := debug_trigger_ref
TB_TRIGGER_NAMES := trig_execute trig_loadstore trig_icount trig_hits

# Under a speculative policy these must fail an epoch on the way to their halt or trap
TB_DEBUG_SPECULATIVE := debug_halt_reexecute debug_trigger_ahead debug_trigger_deferred_store
tb_debug_fails = $(if $(filter $(1),$(TB_DEBUG_SPECULATIVE)),+min_fails=1)

tb_debug_args = $(TB_DEBUG_ARGS) $(call tb_debug_fails,$(1))

.SECONDARY: $(TB_DEBUG_NAMES:%=$(TB_DEBUG_BUILD)/%.elf) $(TB_DEBUG_NAMES:%=$(TB_DEBUG_BUILD)/%.hex) \
            $(TB_TRIGGER_NAMES:%=$(TB_DEBUG_BUILD)/%.elf) $(TB_TRIGGER_NAMES:%=$(TB_DEBUG_BUILD)/%.hex) \
            $(TB_DEBUG_REF_NAMES:%=$(TB_DEBUG_REF_BUILD)/%.elf) $(TB_DEBUG_REF_NAMES:%=$(TB_DEBUG_REF_BUILD)/%.hex) \
            $(TB_DEBUG_REF_NAMES:%=$(TB_DEBUG_REF_BUILD)/%.commits)

$(TB_DEBUG_BUILD)/%.hex: $(TB_DEBUG_DIR)/%.S $(TB_DEBUG_DIR)/debug_test.h $(SW_KIT)
	$(call TB_DEBUG_MAKE,$(TB_DEBUG_BUILD)) $@

$(TB_DEBUG_REF_BUILD)/%.hex: $(TB_DEBUG_DIR)/%.S $(TB_DEBUG_DIR)/debug_test.h $(SW_KIT)
	$(call TB_DEBUG_MAKE,$(TB_DEBUG_REF_BUILD)) $@

$(TB_DEBUG_REF_BUILD)/%.commits: $(TB_DEBUG_DIR)/%.S $(TB_DEBUG_DIR)/debug_test.h $(SW_KIT) \
                                 $(SW_REF_DIR)/qemu2commits.py $(SW_REF_DIR)/run_qemu.sh
	$(call TB_DEBUG_MAKE,$(TB_DEBUG_REF_BUILD)) $@

# The ROM is linked alone at dm_halt_addr_i, without the start-up code of the programs
$(TB_DEBUG_ROM): $(TB_DEBUG_DIR)/debug_rom.S
	mkdir -p $(dir $@)
	$(RISCV_CC) -march=rv64imac_zicsr_zifencei -mabi=lp64 -nostdlib -nostartfiles -static -Wl,-Ttext=0x800 \
	  -Wl,--no-warn-rwx-segments -o $(@:.hex=.elf) $<
	$(RISCV_OBJCOPY) -O binary $(@:.hex=.elf) $(@:.hex=.bin)
	$(MLN_PYTHON) $(SW_REF_DIR)/bin2hex.py $(@:.hex=.bin) $@

TB_suite_INPUTS += $(TB_DEBUG_ROM)
TB_sweep_INPUTS += $(TB_DEBUG_ROM)

# Suite: twenty-one short runs, the halt during misses under every policy, the step over misses under both
# speculating policies and the other cases once under the policy where speculation reaches them
TB_DEBUG_SUITE := debug_halt_walk debug_halt_latency debug_halted_snoop debug_step debug_ebreak debug_dmode \
                  debug_trigger_ahead debug_cause_priority debug_xret $(TB_TRIGGER_NAMES)
$(foreach name,$(TB_DEBUG_SUITE),\
  $(call tb_add,suite,large,$(TB_DEBUG_BUILD),$(name),1,fixed,0,exclusive,debug,$(call tb_debug_args,$(name))))
$(foreach policy,off exclusive,\
  $(call tb_add,suite,large,$(TB_DEBUG_BUILD),debug_halt_miss,1,fixed,0,$(policy),debug,$(TB_DEBUG_ARGS)))
$(call tb_add,suite,large,$(TB_DEBUG_BUILD),debug_halt_miss,3,random,20,simultaneous,debug_snoop,$(TB_DEBUG_ARGS))
$(foreach policy,exclusive simultaneous,\
  $(call tb_add,suite,large,$(TB_DEBUG_BUILD),debug_step_miss,1,fixed,0,$(policy),debug,$(TB_DEBUG_ARGS)))
$(foreach name,debug_halt_reexecute debug_trigger_deferred_store,\
  $(call tb_add,suite,large,$(TB_DEBUG_BUILD),$(name),1,fixed,0,simultaneous,debug,$(call tb_debug_args,$(name))))
$(call tb_add,suite,large,$(TB_DEBUG_REF_BUILD),debug_trigger_ref,1,fixed,0,exclusive,fixed)

# Causes of debug entry meeting on one instruction. The program raises its halt requests while the hart
# is halted, and the latency bound counts from the request, so the bound is relaxed for this program alone.
TB_DEBUG_PRIORITY_ARGS := $(TB_DEBUG_ARGS) +halt_latency_max=10000
.SECONDARY: $(TB_DEBUG_BUILD)/debug_priority_spec.elf $(TB_DEBUG_BUILD)/debug_priority_spec.hex
$(call tb_add,suite,large,$(TB_DEBUG_BUILD),debug_priority_spec,1,fixed,0,exclusive,debug,$(TB_DEBUG_PRIORITY_ARGS))
$(call tb_add,suite,large,$(TB_DEBUG_BUILD),debug_priority_spec,3,random,20,simultaneous,debug_snoop,$(TB_DEBUG_PRIORITY_ARGS))
$(foreach core,large small,\
  $(call tb_sweep_policies,debug,$(core),$(TB_DEBUG_BUILD),debug_priority_spec,1,fixed,0,$(TB_DEBUG_PRIORITY_ARGS))\
  $(call tb_sweep_policies,debug_snoop,$(core),$(TB_DEBUG_BUILD),debug_priority_spec,3,random,20,$(TB_DEBUG_PRIORITY_ARGS)))

# Programs of the registered-flush review (S rows), each under every policy of both builds. The suite
# already runs the top-level and FP ones on the large build under the two speculating policies, so
# speculation off, the simultaneous policy at fixed latency (where the swept spacing is exact) and the small
# build are added for them. The aimed snoops need an epoch, so those runs leave speculation off out.
TB_REVIEW_S_CASES     := review_s2_divide_kill review_s3_poison_kill review_s5_commit_snoop \
                         review_s9_kill_flush review_s10_late_fail
TB_REVIEW_S_FP_CASES  := review_s1_fma_trap review_s1_fma_take review_s2_fdiv_kill review_s4_commit_store
TB_REVIEW_S_SELFCHECK := review_s1_fma_irq_sweep review_s4_minstret
TB_REVIEW_S_FAIL_ARGS := $(TB_SNOOP_LINE) +snoop_speculative=1000 +min_fails=1
TB_REVIEW_S_SYNC_ARGS := $(TB_SNOOP_LINE) +snoop_replay=1000

# folder, name, mode label, plusargs; every policy, or the speculating ones
tb_review_s_all = $(foreach core,large small,$(foreach policy,$(TB_POLICIES_$(core)),\
  $(call tb_add,suite,$(core),$(1),$(2),1,fixed,0,$(policy),$(3),$(4))))
tb_review_s_speculating = $(foreach core,large small,$(foreach policy,$(filter-out off,$(TB_POLICIES_$(core))),\
  $(call tb_add,suite,$(core),$(1),$(2),12,fixed,0,$(policy),$(3),$(4))))

$(foreach name,$(TB_REVIEW_S_CASES),\
  $(foreach policy,off simultaneous,$(call tb_add,suite,large,$(SW_BUILD),$(name),1,fixed,0,$(policy),fixed))\
  $(foreach policy,$(TB_POLICIES_small),$(call tb_add,suite,small,$(SW_BUILD),$(name),1,fixed,0,$(policy),fixed)))
$(foreach name,$(TB_REVIEW_S_FP_CASES),\
  $(foreach policy,off simultaneous,$(call tb_add,suite,large,$(TB_FP_BUILD),$(name),1,fixed,0,$(policy),fixed))\
  $(foreach policy,$(TB_POLICIES_small),$(call tb_add,suite,small,$(TB_FP_BUILD),$(name),1,fixed,0,$(policy),fixed)))
$(foreach name,$(TB_REVIEW_S_SELFCHECK),$(call tb_review_s_all,$(TB_SELFCHECK_BUILD),$(name),fixed))
# S6: the speculating runs must see the branch fail from E1 behind the load that missed again
$(foreach core,large small,$(foreach policy,$(TB_POLICIES_$(core)),\
  $(call tb_add,suite,$(core),$(TB_SELFCHECK_BUILD),review_s6_remiss_redirect,1,fixed,0,$(policy),snoop_replay,$\
    $(TB_REVIEW_S_SYNC_ARGS) $(if $(filter off,$(policy)),,+require_cover=cover_mispredict_behind_remiss))))
$(call tb_review_s_all,$(TB_DEBUG_BUILD),review_s7_step_miss,debug,$(TB_DEBUG_ARGS))
$(call tb_review_s_all,$(TB_DEBUG_REF_BUILD),review_s3_trigger_kill,fixed)
$(call tb_review_s_all,$(SW_BUILD),review_s5_commit_snoop,snoop_commit,$(TB_REVIEW_S_SYNC_ARGS) +io_reads=10000005:48)
$(foreach name,review_s9_kill_flush review_s10_late_fail,\
  $(call tb_review_s_speculating,$(SW_BUILD),$(name),forced_fail,$(TB_REVIEW_S_FAIL_ARGS)))
$(foreach name,review_s1_fma_take review_s4_commit_store,\
  $(call tb_review_s_speculating,$(TB_FP_BUILD),$(name),forced_fail,$(TB_REVIEW_S_FAIL_ARGS)))

# Sweep: every program under every policy of both builds at fixed latency and at random latency with snoops
$(foreach core,large small,\
  $(foreach name,$(TB_DEBUG_NAMES) $(TB_TRIGGER_NAMES),\
    $(call tb_sweep_policies,debug,$(core),$(TB_DEBUG_BUILD),$(name),1,fixed,0,$(call tb_debug_args,$(name)))\
    $(call tb_sweep_policies,debug_snoop,$(core),$(TB_DEBUG_BUILD),$(name),3,random,20,$(call tb_debug_args,$(name))))\
  $(foreach name,$(TB_DEBUG_REF_NAMES),\
    $(call tb_sweep_policies,fixed,$(core),$(TB_DEBUG_REF_BUILD),$(name),1,fixed,0)\
    $(call tb_sweep_policies,snoop,$(core),$(TB_DEBUG_REF_BUILD),$(name),3,random,20)))

# Halt requests in the shadow cycle: the runs of the other flush programs, and in the sweep those of a debug
# program
TB_FLUSH_ARGS_flush_shadow_halt := $(TB_DEBUG_ARGS)
.SECONDARY: $(TB_FLUSH_DEBUG_NAMES:%=$(TB_DEBUG_BUILD)/%.elf) $(TB_FLUSH_DEBUG_NAMES:%=$(TB_DEBUG_BUILD)/%.hex)
$(foreach name,$(TB_FLUSH_DEBUG_NAMES),\
  $(call tb_flush_runs,$(TB_DEBUG_BUILD),$(name))\
  $(foreach core,large small,\
    $(call tb_sweep_policies,debug,$(core),$(TB_DEBUG_BUILD),$(name),1,fixed,0,$(TB_DEBUG_ARGS))\
    $(call tb_sweep_policies,debug_snoop,$(core),$(TB_DEBUG_BUILD),$(name),3,random,20,$(TB_DEBUG_ARGS))))

# -----------------------------------------------------------------------------
# Speculation off and the small build in the suite: every directed and FP program with speculation off on
# the large build and under each policy of the small build, at fixed latency with seed 1. A program that
# already has a fixed-latency run of seed 1 there (a target kernel, a flush or review program) keeps it.
# -----------------------------------------------------------------------------

# folder, name, core, policy
tb_suite_once = $(if $(filter $(2).$(3).$(4).%.s1,$(TB_suite_RUNS)),,\
                  $(call tb_add,suite,$(3),$(1),$(2),1,fixed,0,$(4),fixed))

TB_SUITE_EARLIER := $(TB_suite_RUNS)
$(foreach name,$(TB_DIRECTED),\
  $(call tb_suite_once,$(SW_BUILD),$(name),large,off)\
  $(foreach policy,$(TB_POLICIES_small),$(call tb_suite_once,$(SW_BUILD),$(name),small,$(policy))))
$(foreach name,$(TB_FP_NAMES),\
  $(call tb_suite_once,$(TB_FP_BUILD),$(name),large,off)\
  $(foreach policy,$(TB_POLICIES_small),$(call tb_suite_once,$(TB_FP_BUILD),$(name),small,$(policy))))

# The long programs of these runs go first, so that make -j does not end on one of them
TB_SUITE_ADDED := $(filter-out $(TB_SUITE_EARLIER),$(TB_suite_RUNS))
TB_SUITE_ADDED_LONG := $(filter $(TB_LONG_NAMES:%=%.%),$(TB_SUITE_ADDED))
TB_suite_RUNS := $(TB_SUITE_ADDED_LONG) $(TB_SUITE_EARLIER) $(filter-out $(TB_SUITE_ADDED_LONG),$(TB_SUITE_ADDED))

# -----------------------------------------------------------------------------
# policy-ratio, outside CI: every directed program, integer and FP, under each policy of the large build at
# fixed latency, and the cycles of each speculating policy over those of speculation off. The cycles are
# counted from the release of reset to the finisher write. A ratio above TB_RATIO_LIMIT is flagged, and a
# run that fails has no figure, so either fails the target.
# -----------------------------------------------------------------------------

TB_RATIO          := $(TB_BUILD)/ratio
TB_RATIO_LIMIT    ?= 1.25
TB_RATIO_SECONDS  ?= 7200
TB_RATIO_POLICIES := off exclusive simultaneous
# folder, name
tb_ratio_runs = $(foreach policy,$(TB_RATIO_POLICIES),$(call tb_add,ratio,large,$(1),$(2),1,fixed,0,$(policy),ratio,$(TB_TARGET_ARGS)))

$(foreach name,$(TB_DIRECTED),$(call tb_ratio_runs,$(SW_BUILD),$(name)))
$(foreach name,$(TB_FP_NAMES),$(call tb_ratio_runs,$(TB_FP_BUILD),$(name)))

.PHONY: policy-ratio
policy-ratio: TB_RUN_SECONDS = $(TB_RATIO_SECONDS)
policy-ratio: $(TB_ratio_RUNS:%=$(TB_RATIO)/%.result)
	@cycles() { log=$(TB_RATIO)/$$1.large.$$2.ratio.s1.log; grep -q '^mln_tb: PASS' $$log 2>/dev/null || return 0; \
	  sed -n 's/.*harness: finisher written \([0-9]*\) cycles after.*/\1/p' $$log; }; \
	flagged=0; failed=0; \
	printf '%-32s %10s %10s %7s %12s %7s\n' program off exclusive ratio simultaneous ratio; \
	for name in $(TB_DIRECTED) $(TB_FP_NAMES); do \
	  off=$$(cycles $$name off); line=$$(printf '%-32s %10s' $$name "$${off:-FAIL}"); flag=""; \
	  for policy in exclusive simultaneous; do \
	    on=$$(cycles $$name $$policy); \
	    if [ -z "$$off" ] || [ -z "$$on" ]; then ratio="-"; failed=$$((failed + 1)); \
	    else ratio=$$(awk -v on=$$on -v off=$$off 'BEGIN { printf "%.3f", on / off }'); \
	      if awk -v r=$$ratio -v limit=$(TB_RATIO_LIMIT) 'BEGIN { exit !(r > limit) }'; then flag=" FLAGGED"; fi; fi; \
	    width=$$([ $$policy = exclusive ] && echo 10 || echo 12); \
	    line="$$line $$(printf "%$${width}s %7s" "$${on:-FAIL}" $$ratio)"; \
	  done; \
	  if [ -n "$$flag" ]; then flagged=$$((flagged + 1)); fi; \
	  echo "$$line$$flag"; \
	done; \
	echo "policy-ratio: $$flagged programs flagged above $(TB_RATIO_LIMIT) times the cycles of policy off, $$failed ratios without a figure (see $(TB_RATIO))"; \
	test $$flagged -eq 0 && test $$failed -eq 0

# -----------------------------------------------------------------------------
# Planted bugs, outside CI: each row of planted.tsv, a deliberate test bug, is applied alone to a copy of
# the tree by the mutant script, and the row's test must fail there. planted-failed-store runs the snoops
# during replay of spec_snoop_replay and the forced-fail programs, under both speculating policies, and
# passes only if every run passes.
# -----------------------------------------------------------------------------

TB_PLANTED_TABLE := $(TB_DIR)/planted.tsv
TB_PLANTED_DRAIN := spec_alias_pointer_store
TB_PLANTED_CASES := spec_snoop_replay $(TB_FORCED_FAIL_CASES) $(TB_PLANTED_DRAIN)
TB_PLANTED_SEEDS := $(foreach name,$(TB_PLANTED_CASES),$(foreach suffix,hex commits,\
                      --seed $(SW_BUILD)/$(name).$(suffix)=$(SW_BUILD)/$(name).$(suffix)))

.PHONY: planted planted-failed-store planted-failed-store-build

planted: $(TB_PLANTED_CASES:%=$(SW_BUILD)/%.hex) $(TB_PLANTED_CASES:%=$(SW_BUILD)/%.commits)
	python3 dv/mutants/run.py --table $(TB_PLANTED_TABLE) --waivers /dev/null --root $(BUILD)/planted \
	  --results $(BUILD)/planted/results --jobs 1 $(TB_PLANTED_SEEDS)

planted-failed-store-build: $(TB_BUILD)/large/Vmln_tb_top $(TB_PLANTED_CASES:%=$(SW_BUILD)/%.hex) \
                            $(TB_PLANTED_CASES:%=$(SW_BUILD)/%.commits)

planted-failed-store: planted-failed-store-build
	@for policy in exclusive simultaneous; do \
	  $(MAKE) -s tb-run NAME=spec_snoop_replay SEED=14 POLICY=$$policy TB_ARGS="$(TB_SNOOP_LINE) +snoop_replay=300" || exit 1; \
	done
	@for name in $(TB_FORCED_FAIL_CASES); do \
	  $(MAKE) -s tb-run NAME=$$name SEED=12 POLICY=exclusive TB_ARGS="$(TB_SNOOP_LINE) +snoop_speculative=200" || exit 1; \
	  $(MAKE) -s tb-run NAME=$$name SEED=13 LATENCY=random POLICY=simultaneous \
	    TB_ARGS="$(TB_SNOOP_LINE) +snoop_speculative=200" || exit 1; \
	done

# P02 keeps the entries of a failed epoch as committed stores. It runs on a model with the RTL's
# assertions compiled out, because the store queue's own checks would stop the run before a drain reaches
# the bus checker. The program runs first with the earlier page-offset match, whose result is only
# printed, and then with the physical match, which decides.
TB_PLANTED_MODEL := $(TB_BUILD)/planted/Vmln_tb_top

.PHONY: planted-failed-drain planted-failed-drain-build

$(TB_PLANTED_MODEL): $(TB_CLASSES) $(TB_HEADERS) $(TB_DIR)/mln_tb_top.sv $(TB_RTL_DEPS) $(TB_COVER_BINDS)
	mkdir -p $(TB_BUILD)/planted
	$(TB_VERILATOR) $(TB_FLAGS) $(tb_output_large) --coverage-user +define+SYNTHESIS -GBuild=$(tb_build_index_large) \
	  -f $(TB_RTL_FILELIST) $(TB_CLASSES) $(TB_DIR)/mln_tb_top.sv $(TB_COVER_BINDS) --top-module mln_tb_top \
	  -Mdir $(TB_BUILD)/planted -o Vmln_tb_top

planted-failed-drain-build: $(TB_PLANTED_MODEL) $(SW_BUILD)/$(TB_PLANTED_DRAIN).hex $(SW_BUILD)/$(TB_PLANTED_DRAIN).commits

planted-failed-drain: planted-failed-drain-build
	@mkdir -p $(TB_BUILD)/runs
	@$(TB_RUN_CASE); \
	if tb_run_case $(TB_PLANTED_DRAIN).planted.page_offset planted $(TB_PLANTED_DRAIN) 1 fixed 0 exclusive \
	  +min_fails=1 +bus_match=page_offset; then echo "planted-failed-drain: the page-offset match passes"; \
	else echo "planted-failed-drain: the page-offset match fails"; fi; \
	tb_run_case $(TB_PLANTED_DRAIN).planted.physical planted $(TB_PLANTED_DRAIN) 1 fixed 0 exclusive +min_fails=1

# -----------------------------------------------------------------------------
# Summary: a listed run that fails as its line expects is a known failure, any other failure is unexpected,
# and a listed run that passes is reported for removal
# -----------------------------------------------------------------------------

TB_KNOWN = $(MLN_PYTHON) $(TB_DIR)/mln_tb_known.py $(TB_KNOWN_FAILURES)

# Results are always made again, so every make test runs every program
define tb_set
.PHONY: tb-$(1)-inputs
tb-$(1)-inputs:
	@mkdir -p $(TB_BUILD)/$(1)
	@rm -f $(TB_BUILD)/$(1)/*.result
	@$$(MAKE) --no-print-directory -k -s -f $$(firstword $$(MAKEFILE_LIST)) $$(sort $$(TB_$(1)_INPUTS)) \
	  > $(TB_BUILD)/$(1)/inputs.log 2>&1 || echo "some programs could not be made, see $(TB_BUILD)/$(1)/inputs.log"

tb-$(1): $$(TB_$(1)_RUNS:%=$(TB_BUILD)/$(1)/%.result)
	@$$(TB_KNOWN) $(TB_BUILD)/$(1) tb-$(1) $$(TB_$(1)_RUNS)
endef

$(eval $(call tb_set,suite))
$(eval $(call tb_set,sweep))
$(eval $(call tb_set,fp))
$(eval $(call tb_set,ratio))

# The target results are not made through the inputs rule, so they are removed with the runs
$(TB_SUITE)/target-mlp.result $(TB_SUITE)/target-redirect.result $(TB_SUITE)/target-ipc.result \
$(TB_SUITE)/measure-fetch.result $(TB_SUITE)/measure-store-stream.result: | tb-suite-inputs

# Under make test the summary waits for the unit tests, so that its count is the last line printed
ifneq ($(filter test ci all,$(or $(MAKECMDGOALS),all)),)
tb-suite: | $(filter-out tb-suite,$(UNIT_TESTS))
endif

UNIT_TESTS += tb-suite
