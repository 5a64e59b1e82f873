Design review
=============

The plan was reviewed before any RTL by reviewers who had no part in it and
worked only from the requirements and the plan. A second reading of the plan
and the requirements added the R rows. Each row gives the failing case, its
severity, the fix now in the design, and the test or run that covers it. A
row whose test does not exist yet says so.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Simultaneous policy: DQ 0 holds one missing ``ld x5``, which replays
       and empties the DQ while an ahead ``add x7,x5,x1`` that read x5 as NA
       is still in flight. Thread sync fires before the add reaches W, so it
       retires a stale operand or defers into a DQ that nothing replays.
     - high
     - An epoch commits only when no in-flight instruction of that epoch will
       still defer.
     - Speculation model (``make model``) fails with the fix off and passes
       with it. ``review_o1_commit_inflight`` sweeps the consumer's delay
       under the simultaneous policy at fixed latency. The NA-bookkeeping
       proof is not written yet.
   * - O2
     - ``addi a0,a0,8`` in slot 0 pairs with a missing ``ld`` in slot 1. The
       one-cycle ARF copy misses slot 0's write, so after a fail a0 is never
       incremented. The same holds for a deferred ``jalr`` link write and for
       a replay merge in the cycle the CPF is taken.
     - high
     - Every one-cycle copy loads its source's next-state value, including
       that cycle's older writes and merges.
     - Speculation model, as for O1. ``review_o2_pair_take``,
       ``review_o2_jalr_link`` and ``review_o2_cpf_merge``, each run with
       snoops aimed at the line its epochs read (forced fail) on both builds.
   * - O3
     - Simultaneous policy: a replayed ``sd`` resolves its address while an
       ahead ``ld`` to the same address is between E2 and E3 and has not yet
       set its alias bit. The load keeps stale data and nothing fails.
     - high
     - A resolving store also compares against ahead-thread loads between E2
       and W and fails on a match.
     - Speculation model, as for O1. The ``defer`` and ``serial`` generator
       profiles (stores aliasing deferred stores) under the simultaneous
       policy, and ``review_o3_alias_spacing``, which sweeps the load across
       the cycles around the store's replay at fixed latency.
   * - O4
     - ``fld f0`` misses in slot 0 with a younger ``fmadd.d`` in slot 1. If
       the checkpoint waits for every long-latency op in flight, it waits for
       one that cannot finish behind the held W. With a younger ``divu`` the
       ARF would capture the younger result.
     - medium
     - The checkpoint waits only for older long-latency ops; younger ones
       belong to the new epoch and write only the WRF.
     - ``review_o4_divide_pair`` (younger and older ``divu``) under every
       policy with the hang watchdog, and with forced fails.
       ``review_o4_fp_pair``: a missing ``fld`` with a younger ``fmadd.d``
       (one cycle behind it, since one FP op issues per pair), an older
       ``fdiv.d`` and a younger ``fdiv.d`` that divides its own destination,
       under every policy and with forced fails.
   * - O5
     - A committed ``sw`` drains as a read-modify-write. A snoop between the
       read and the write finds the line clean and invalidates it; the write
       lands in an invalid way and the store is lost.
     - medium
     - A snoop, fill or eviction that meets a line between a drain's read
       and its write waits for the write.
     - Snoop model (``make model``); LSU smoke test with random snoops;
       ``make test`` runs ``ldst_forward``, ``dcache_set_conflict`` and
       ``lrsc_amo`` with snoops aimed at lines whose stores are draining
       (``snoop_stores`` runs), checked by the bus-side store check.
   * - O6
     - The ahead thread stores ``a1`` to word X, a deferred ``sd a2`` waits
       for its address, and the ahead ``ld`` of X defers behind it. At
       replay the load issues one cycle after the store, searches the store
       queue in the store's E3 cycle, finds its entry still unknown and the
       older store covering X, and forwards ``a1``. Replayed loads set no
       alias bit and the resolving store checks only ahead loads, so the
       stale value commits. The issue stage waited for a store in E3, which
       never meets a load right behind it, and the LSU let the forward win
       over its own wait for an unknown entry. Found as a wrong ``ld`` in
       ``review_o3_alias_spacing`` (large build, simultaneous policy with the
       split of a replayed epoch, random latency, snoops, seed 3).
     - high
     - The behind thread does not issue a load while a replayed store is in
       E1. A replayed load that still finds an older entry with its address
       or data unknown neither forwards nor reads the L1D, and looks up again
       (assertion ``replay_load_waits_for_store``).
     - ``review_o6_replay_store_load`` in ``make test`` under both
       speculating policies of the large build and the exclusive policy of
       the small build. Without the fix it fails its first round under the
       exclusive policy, with no second checkpoint involved. It is also in
       ``make tb-sweep``, where its runs pass. ``review_o3_alias_spacing``,
       ``review_o6_replay_store_load`` and ``spec_take_replay_store`` (second
       checkpoint takes during replay, written from the specification) at
       random latency with snoops on seeds 1 to 20 under both speculating
       policies, 120 runs on revision f504820, all passing. The testbench's
       store shadow (testbench document, section "Store shadow") stopped the
       unfixed design at the stale load in the cycle of its record.

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - ``ld x5`` misses and an independent ``amoadd.w`` or ``csrrw`` follows.
       It performs inside epoch 0; a later fail re-executes it, so the AMO
       happens twice and the CSR write survives the fail. A/D updates and
       I/O accesses race the same way.
     - high
     - Side effects that a checkpoint cannot undo are performed only by the
       oldest instruction in non-speculative mode. These instructions issue
       alone with the pipeline empty; I/O accesses go out only when oldest.
     - ``review_l1_amo``, ``review_l1_csr``, ``review_l1_io_load`` and
       ``review_l1_clean_page``, each with forced fails. The bus checker
       counts the UART reads of ``review_l1_io_load``. The ``serial``
       generator profile puts CSR writes, AMOs, fences and PTE edits behind
       missing loads.
   * - L2
     - A missing load gives the base of a deferred ``lw``, which turns out at
       replay to address a device register. The read goes out in an
       uncommitted epoch and a later fail repeats it.
     - high
     - A replayed access that resolves to an I/O region fails every epoch and
       re-executes without speculation.
     - ``review_l2_io_pointer`` under every policy, with a bus-side count of
       the UART reads (``+io_reads``), which must equal the program's
       rounds.
   * - L3
     - The committed store at the SQ head misses and its write-allocate fill
       returns SLVERR. The drain retries forever or the store vanishes
       silently.
     - high
     - The store is dropped, ``mlnerr`` bit 0 is set and the bus-error
       interrupt is raised.
     - LSU smoke test with error beats; ``store_fill_error`` (self-checking,
       both builds) checks the dropped store, ``mlnerr`` bit 0 and
       interrupt 16.
   * - L4
     - Two agents contend for a lock line; each unique fill for a store, AMO
       or SC is snooped away before it is used. Livelock.
     - high
     - A snooped fill still allocates and performs its oldest waiting access
       before the line is invalidated.
     - Snoop model; LSU smoke test; ``snoop_fills`` runs. The I-cache held
       such a snoop until its fill ended, which hung every snoop run; fixed.
   * - L5
     - While DQ 0 replays, an epoch-0 result merges x7 in the cycle that a
       mispredicted deferred branch fails epoch 1 and restores the WRF from
       the CPF. The WRF takes the old copy and x7 stays NA forever.
     - high
     - The restore takes the CPF's next-state value, as in O2.
     - Speculation model, as for O1. ``review_l5_merge_restore`` under the
       exclusive policy. A register left NA shows up as a hang or a wrong
       value. The NA assertion at thread sync belongs to the RTL.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Only a branch with the checkpoint just after it restarts at its own
       target; with one load-dependent branch per iteration, later
       mispredicts restart at the committed PC. The small build has no second
       checkpoint.
     - high
     - The free checkpoint goes to the first low-confidence deferred branch
       and is free again when the older epoch commits. The latency is
       counted in two hpm event pairs, one per restart point.
     - ``make target-redirect``: ``kernel_mispredict`` on both builds, the
       longest redirect of each restart point as the testbench measures it,
       and the mean from hpm events 19 to 22.
   * - B2
     - Four independent DRAM loads per iteration: misses beyond the eighth
       defer without a request and are fetched one at a time at replay, so
       the cycle ratio is about 0.7 and 1.4 MSHRs are busy.
     - high
     - A load that misses with every MSHR busy holds the ahead thread until
       one frees; replay takes the pipeline as soon as the DQ head is ready.
     - ``make target-mlp``: ``kernel_dram_loads``, cycle ratio against
       policy off and events 17 over 18.
   * - B3
     - One register-state unit of about 70K cells is too large to place and
       route on a 24 GB machine.
     - high
     - Integer and FP register state are separate modules and layout units.
     - Separate module built (``mln_regstate_int``). The speculative files
       and the cell report of the full register state come later.
   * - B4
     - With bit 12 virtual the tag is 28 bits, so a 128 x 28 tag way is built
       from flops and the caches grow to 50K to 80K cells.
     - high
     - The four ways' tags share one row, so each tag array is one macro.
     - Built in both caches; the implementation document gives the
       synthesized cell count per unit.
   * - B5
     - One 1R1W PHT cannot serve bi-mode, which reads a choice and a
       direction counter in different rows.
     - medium
     - Choice and direction tables are separate arrays.
     - Built in fetch; fetch smoke test.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Loads A and B miss in one L1D set and read the same tag row. Fill A
       writes its tag into way 0; fill B then writes back the row it read,
       with its own tag in way 1 and the old tag P in way 0. A load of P hits
       A's data.
     - high
     - A fill reads the tag row again when it allocates and replaces only its
       victim way; no other write reaches that row in between.
     - Fixed in the L1D's fill sequencer, which picks the victim when the
       fill allocates. ``dcache_set_conflict`` in both builds, with and
       without snoops.
   * - R2
     - A dirty line is evicted (or its synonym copy is evicted), and a new
       miss reads it while the write-back is still in flight. AXI does not
       order the read behind the write, so the L2 returns old data.
     - high
     - A line read from either L1 waits while a write-back of the same line
       has not received its B response.
     - Snoop model; ``dcache_evict_reread`` and ``dcache_synonym`` with write
       responses delayed by 300 cycles; the bus-side check flags any read of
       a line whose write-back has no B response. A read granted in the cycle
       a write-back of its line entered the buffer was found by
       ``fe_smc_alias`` and fixed.
   * - R3
     - Two cores defer loads X and Y in opposite orders. Each core's snoop
       meets a fill whose oldest waiting access is a deferred load that
       replays only after the other fill, which waits for the other core's
       acknowledge. Deadlock.
     - high
     - A snoop waits only for an access that depends on no other fill (the
       oldest non-speculative access, the DQ head or the SQ head). Otherwise
       the fill allocates, the line is invalidated and acknowledged, and the
       deferred load misses again at replay.
     - Snoop model. The rule is in the specification; the RTL comes with
       speculation control, and the two-core test needs a two-core memory
       model, which is planned.
   * - R4
     - The core evicted a clean line; the L2 still lists it as owner and
       snoops it for another core while the core's new read of the line is
       queued behind that request. The snoop waits for the fill, the fill
       waits for the acknowledge.
     - high
     - A snoop that meets a fill with no data yet is acknowledged at once.
       The L2 holds snoops to a line from its first read beat until the last.
     - Snoop model; LSU smoke test; ``snoop_fills`` runs. The I-cache held
       such a snoop until its fill ended, which hung every snoop run; fixed.
   * - R5
     - Three cores run an LR/SC lock loop on one line. Every LR's line is
       snooped away before the SC, so every SC fails and no core takes the
       lock.
     - high
     - After an LR, snoops to the reserved line are held until the SC or for
       at most 128 cycles.
     - Snoop model; ``lrsc_snooped`` with a snoop after every LR, both
       builds. The three-core case needs a multi-core memory model, which is
       planned.
   * - R6
     - After a ``satp`` write a load misses every TLB level and its three
       PTEs and its data are in DRAM. An interrupt pending from the start of
       the walk waits about 800 cycles, past the 512-cycle bound.
     - high
     - A pending interrupt cancels a load, fetch or walk that is still
       waiting and is taken at that instruction; the fill completes as a
       prefetch.
     - ``irq_latency`` (self-checking, both builds): interrupts during a
       cold three-level walk, cold misses, divides and ``wfi``. It found a
       missing load marked as performed behind an I/O store, which delayed
       the interrupt by a whole miss; fixed, and the worst latency measured
       is now 1 cycle.

Cycle timing rules
------------------

The first whole-core synthesis missed 400 MHz, and the rules that register
every W decision (design document, sections "Flush and the shadow cycle" and
"The E1 kill") were reviewed before they were built. Each row below is a case
worked through those rules. The shadow-cycle programs of the testbench
document (section "Flush programs") cover the rules themselves, each with a
cover point on its coincidence.

Registered flush
----------------

A fresh reading of the registered-flush change (design document, sections
"Flush and the shadow cycle", "The E1 kill" and "Fail timing") worked each case
cycle by cycle through the text. Cycle N is the one in which W or
``mln_spec`` decides and N+1 the shadow cycle, or for an E1 mispredict the
resolving and the kill cycle. The programs named below sweep the spacing or
the alignment that makes each coincidence likely, so that a cycle or two of
extra latency in the RTL does not make them miss it. Assertions and cover
points that a row asks for belong in the RTL and are listed with it. On the RTL
before the change every program passes under every policy of both builds
except ``review_s6_remiss_redirect``, which fails as its row describes. The
same holds for the registered-flush RTL with speculation control and the LSU
merged in, before the front end's part of the change was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A ``beq`` mispredicts in E1 with a wrong-path ``sw`` in the younger
       slot and a wrong-path ``bne`` in I. If the outcome reaches only
       fetch's next-PC mux, nothing kills the wrong path: the ``sw`` writes
       the SQ and commits, and the ``bne`` can redirect fetch again.
     - high
     - An E1 mispredict registers a kill. In the next cycle the younger slot
       (then in E2), E1, I and the decode buffer are killed, nothing issues,
       and fetch takes no other E1 redirect.
     - ``review_t1_mispredict_slots`` under every policy of both builds,
       requiring ``cover_kill_younger_store`` and ``cover_kill_branch_e1``,
       and ``cover_kill_stalled`` with speculation off.
   * - T2
     - W takes an interrupt at an ``addi``, and a UART read behind it moves
       to W in the shadow cycle as the oldest non-speculative instruction and
       is sent a cycle later. The handler returns and the read is made again,
       so a byte is lost. The same holds for A/D updates and LR, SC and AMO
       accesses behind any trap, ``xret`` or restart.
     - high
     - In the shadow cycle every E1 to W slot is invalid for every decision,
       including those that act a cycle later. I/O and uncached requests,
       A/D updates and LR, SC and AMO accesses are on that list.
     - ``review_t2_io_behind_trap`` under every policy of both builds,
       with the bus-side count of device reads and ``cover_shadow_io_w``.
   * - T3
     - The second checkpoint is taken after a deferred weak branch while
       replays of DQ 0 are in flight. The take's refetch kills them, but only
       failed DQs rewind, so they never replay, epoch 0 never commits and the
       core hangs in scout.
     - high
     - Every flush rewinds every surviving DQ to its oldest unretired entry.
     - ``review_t3_take_replay`` under the simultaneous policy, with
       ``cover_take_rewinds_replay`` and the recovery-bound assertion, and
       under the other policies without the cover point.
   * - T4
     - A snoop fails epoch 1 during replay of DQ 0. W retires entry H, the
       head buffer already holds H+5, and DQ 0 rewinds to H+1, whose read
       lands a cycle later, so H+5 issues in the shadow cycle ahead of H+1
       and merges a wrong value that thread sync then commits.
     - high
     - Neither thread issues in the shadow cycle, and the head buffer stays
       invalid until the rewound entry has been read.
     - ``review_t4_snoop_young`` with snoops on replay records, requiring
       ``cover_young_fail_head_buffered`` under both speculating policies of
       the large build.
   * - T5
     - The branch unit's E1 operands were flops in the issue unit, so the
       redirect ran issue flop, branch compare and fetch mux across three
       units, about 1,064 ps inside the execution unit against 500 ps left by
       two port budgets.
     - high
     - Operand registers sit in the unit that computes on them. The branch
       unit's E1 operands are flops inside the execution unit.
     - ``make synth-unit PNR_UNIT=exu_top`` and ``make pnr`` with no
       port-budget miss.
   * - T6
     - The interrupt selection ran from the privilege-mode flop through the
       enables by mode, the delegation and the priority into
       ``irq_pending_o``, about 460 ps inside the privilege unit ahead of the
       W decision, and started most failing paths of the whole-core
       synthesis (decode at -263.5 ps).
     - high
     - The request to W is registered. It is made a cycle ahead from the
       next values of the interrupt registers, lines, icount, halt request
       and step state, and from the current mode and enables, which only a
       flushing W decision changes. It is stale only in the shadow cycle.
     - ``make synth-unit PNR_UNIT=priv`` (outputs from flops), the
       assertions ``pick_one_ahead``, ``mode_changes_flush`` and
       ``count_request_exact``, ``make unit-priv``, and the interrupt, halt,
       step and shadow-cycle programs under every policy.

   * - S1
     - The multiply-add result was written one cycle after W, whether or not
       the slot retired. W takes an interrupt at an ``fmadd.d f1``, or the
       load paired ahead of it faults, and f1 is still written, so the
       handler sees the new value and the ``fmadd.d`` is applied twice after
       the return. An ``fmadd.d`` beside a missing load that takes the
       checkpoint writes after the copy, so a later fail of every epoch
       restores a stale f1. The FP chapter said otherwise.
     - high
     - FP results, the multiply-add's included, are written at W through the
       slot's port. The divider completion is the only late write left.
     - ``fp/review_s1_fma_trap``: a faulting load paired ahead of the
       ``fmadd.d`` at four offsets, and software and timer interrupts opened
       at it. ``selfcheck/review_s1_fma_irq_sweep``: an external interrupt at
       a swept delay into an ``fmadd.d`` chain. ``fp/review_s1_fma_take``: the
       ``fmadd.d`` paired with the load or branch that takes the first or the
       second checkpoint, with forced fails. Wanted in the RTL:
       ``cover_take_after_fma``.
   * - S2
     - A taken ``beq`` predicted not taken pairs with a ``div a0`` on its
       fall-through. The divide is sent to the divider from E1 before the
       registered kill, so it writes a0 after the correct path's ``li a0,5``,
       or, if its completion is refused, holds the divider for ever. A killed
       FP op in stage 2 was out of reach of the stage-1 kill.
     - high
     - The kill flushes the integer or FP divider in the kill cycle. The LSU
       and the FPU have kill flops of their own for E1 and E2 (FPU stages 1
       and 2).
     - ``review_s2_divide_kill``: eight divide forms at four offsets, with the
       branch resolving at once or after a load. ``fp/review_s2_fdiv_kill``:
       ``fdiv``, ``fsqrt`` and ``fmadd.d`` on the fall-through. Wanted in the
       RTL: an assertion that the divider holds an op only for a divide in E2
       to W or retired and not yet written, and ``cover_kill_divide_younger``.
   * - S3
     - Behind a miss, an ahead ``bnez`` predicted not taken is taken, and the
       illegal halfword on its fall-through issues in the resolving cycle and
       stops the ahead thread. The kill removes the op but not the stop, and
       no flush follows, so after thread sync nothing issues until an
       interrupt. An ``ecall`` or an execute trigger there does the same.
     - high
     - The stop lasts only while its poisoned op is in the pipeline or a DQ,
       so the kill or flush that removes the op clears it.
     - ``review_s3_poison_kill``: an illegal halfword, ``unimp``, an all-ones
       word, ``ecall`` and ``ebreak`` at eight offsets, and scout rounds.
       ``debug/review_s3_trigger_kill``: an execute trigger on the
       fall-through of a branch on a pseudo-random bit. A hang fails on the
       watchdog. Wanted in
       the RTL: an assertion that the stop implies a poisoned op in E1 to W
       or in a DQ, and ``cover_kill_poisoned_e1``.
   * - S4
     - An ahead ``sd`` and ``fadd.d`` of epoch 0 retire at W in the cycle
       epoch 0 commits at thread sync. The store is marked with the closing
       epoch and never drains, so younger stores queue behind it until the
       core hangs, or a later fail of epoch 0 hands it back and the store is
       lost. The retire count and FP flags of that cycle had no rule.
     - high
     - A W retire of the committing epoch in the commit cycle is committed
       with it. Its store is committed at once, and its retire count and
       flags are part of what the commit adds.
     - ``fp/review_s4_commit_store``: two stores and two inexact ``fadd.d``
       swept across thread sync, flags read back, also with forced fails.
       ``selfcheck/review_s4_minstret``: ``minstret`` counted exactly over
       each swept round. Wanted in the RTL: an assertion that no SQ entry is
       marked with an epoch that is not open, and ``cover_commit_w_store``.
   * - S5
     - The snoop sequencer decides on a line read by epoch 0 in the cycle
       epoch 0 commits at thread sync. The registered fail reaches
       ``mln_spec`` two cycles later, with no epoch open, and taken as written
       it restores the ARF and refetches committed instructions, so a
       counter in memory is incremented twice and a device is read twice.
       With epoch 1 still open the fail names the wrong epoch.
     - high
     - An LSU request that names the committing epoch in the commit cycle
       is moved to the younger epoch, or dropped at thread sync. A registered
       fail holds the commit of the next cycle, so a commit and a restore
       never share a cycle.
     - ``review_s5_commit_snoop`` with snoops aimed at replay records, one to
       four deferred instructions, a memory counter checked at the end and
       the UART status reads counted on the bus
       (``+io_reads=10000005:48``). Wanted in the RTL: an assertion that
       every fail names only open epochs, and
       ``cover_commit_then_lsu_fail``.
   * - S6
     - A snoop removes the line of a deferred load between its fill and its
       replay. The load misses again at W and holds the deferred branch
       behind it, which resolved mispredicted in E1, for a whole fill, far
       past the 10-cycle redirect requirement. Events 19 to 22 clamp each
       latency at 15.
     - medium
     - A branch that the younger checkpoint does not follow fails every
       epoch and restarts at the committed PC, whatever the older replays
       do, so ``mln_spec`` fails at once from the resolved-branch flag when
       the oldest W slot waited for a refill in the cycle before. A branch
       that the younger checkpoint follows still waits for W, so that case
       stays open in the known issues.
     - ``selfcheck/review_s6_remiss_redirect``: each round reads events 19 to
       22 and fails if its branch took more than 10 cycles, and a speculating
       run fails if no load missed again. Its first rounds put a correctly
       predicted branch in front, which takes the second checkpoint, and
       the speculating runs require ``cover_mispredict_behind_remiss``. On
       the large build the later rounds still fail.
   * - S7
     - ``dcsr.step`` is set and ``dret`` returns to a missing load under a
       speculating policy. The load takes a checkpoint, the step end fails
       every epoch and is taken at the load, so debug entry reports the load
       again and the step makes no progress.
     - medium
     - None in the design. The debug-mode document already keeps
       speculation off for a stepped instruction, so the load waits at W
       for its data as with the policy off. The flush text must not be read
       as overriding that.
     - ``debug/review_s7_step_miss``: steps over a missing ``ld``, a missing
       ``fld`` and a load whose line the debug module snooped, checking
       ``dpc`` and the loaded values after every step.
   * - S8
     - ``cover_kill_held`` cannot be hit, because a branch redirects only
       with E1 moving on. ``cover_commit_meets_fail`` cannot be hit, because
       a commit is not decided in a cycle with a fail. The x7 example of
       "Register state" described a merge in the shadow cycle, where no W
       slot merges.
     - low
     - ``cover_kill_held`` became ``cover_kill_stalled`` (a kill while the
       pipeline holds), ``cover_commit_meets_fail`` became
       ``cover_commit_meets_request`` (an LSU request naming the committing
       epoch in the commit cycle), and the example uses a replayed divide.
     - Both restated points are cover points of ``make coverage`` (test
       plan, section "Coverage"), which runs outside CI. The restated commit
       coincidence is aimed at by ``review_s5_commit_snoop``.
   * - S9
     - W decides a fail of every epoch in the cycle an ahead ``ret``
       mispredicts in E1. The flush and the kill both repair the history and
       the return stack in N+1, and if the kill lands last the predictor
       restarts wrong. This costs only performance.
     - low
     - The registered flush wins over the registered kill in every unit.
     - ``review_s9_kill_flush``: a ``ret`` to a changed return address at a
       swept delay after the epoch reads the snooped line, with forced
       fails. It checks results only. Wanted in the RTL: an assertion that
       the return-stack pointer and history equal the epoch's saved values
       after such a cycle, and ``cover_kill_and_flush``.
   * - S10
     - A divide of epoch 1 retires with a late write, epoch 1 fails in N, and
       the divider finishes in N+1. The write is overwritten by the restore,
       but its late record follows the fail event, and the scoreboard meets
       a late record for a dropped divide.
     - low
     - When the registered fail names its epoch, the completion writes
       nothing and gives no late record.
     - ``review_s10_late_fail``: the divide swept in delay and dividend size
       behind a read of the snooped line in epoch 1, with forced fails. The
       scoreboard fails a late record that matches no held or compared
       divide. Wanted in the RTL: ``cover_shadow_late_failed_epoch``.
