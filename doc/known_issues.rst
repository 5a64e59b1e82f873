Known issues
============

Each line is a feature not yet built, a missed target, a failing test or a
weakness found by a test or by reading the design, with its reason.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Coverage in CI
     - ``make coverage`` is built and reads the databases that the runs of
       ``make test COVERAGE=1`` write (test plan, section "Coverage"), but ``make ci``
       does not run it yet. Line coverage built into the models that CI
       already builds would add about 18 minutes of CPU, most of it in the
       suite's runs, which the CI time cannot take yet (test plan, section
       "Cost").
   * - Top levels of split units are not laid out
     - Every layout unit is under 40,000 cells after ``make synth-unit``,
       the largest now being ``icache_top`` at 34,646 (``issue_top`` 33,937). The whole-unit targets
       (``issue``, ``exu``, ``icache``, ``lsu``, ``regstate_int``,
       ``regstate_fp``) still lay out the whole unit. No ``<unit>_top``
       has been laid out, and neither ``make abstract`` nor the layout of
       a top level with its sub-units as macros has been run.
   * - Port budgets of the units
     - The budgets come from the whole-core netlist of revision c72dea1
       (``make budgets``, implementation document, "Port budgets of the
       units"), one boundary point per port bit, and the receiver's point
       is never earlier than the driver's on any of the 39,082 boundary bits
       checked. ``make synth-unit`` on all 42 units meets flop to flop
       everywhere, but 21 units miss from an input or to an output, by up
       to -304.2 ps (implementation document, "Unit timing under the port
       budgets"). Against the budgets of c8ff7e6 (22 units, up to
       -329.2 ps), five units whose RTL did not change lost 8 to 25 ps on
       such a path, because their points moved by a grid step or more with
       the new netlist: speculation control (-114.4 ps), the FPU's top
       level (-40.4 ps), the integer register state (-87.2 ps) and its
       slice (-58.3 ps), and the FP register state's control part
       (-30.8 ps). Some of these paths fail in the whole core too. Others
       are paths from input to output that the unit alone has and the
       core's netlist does not time the same way, or that the 2,250 ps
       clamp leaves too little. A split in proportion to delay cannot serve
       two paths through one bit whose needs add up to more than the
       cycle, so no choice of points removes every miss. The budgets count
       from one flop's clock, so the spread of a unit's own tree (9 to
       105 ps at the slow corner in the units laid out, the most in the L2
       TLB) is not in them, and the skew between units is left to the
       chip's clock tree. Two output
       bits wired back to an input of their own unit are not checked. A
       change of a unit's ports needs ``make synth`` and ``make budgets``
       again.
   * - Layout of every unit
     - Under the port budgets of c72dea1 ``biu``, ``mmu_walk_cache`` and
       ``fpu_divsqrt`` pass layout at both corners (``make pnr``,
       implementation document, "Layout results"). ``mmu_l2tlb`` misses
       setup at the slow corner by -3.4 ps on one endpoint, from the flush
       address into a valid bit, after two runs (-16.7 ps under the budgets
       of c8ff7e6). ``fpu_to_int`` misses setup at the slow corner by
       -12.3 ps on one endpoint of its first stage; a second run with a
       larger setup repair margin gave -25.4 ps, and the two runs under the
       budgets of c8ff7e6 gave -20.7 ps and -89.1 ps. The other units and
       sub-units, the top levels of the split units, the small build, the
       flow's finish stage, DRC and LVS have not been run. ``make gls`` has
       run on the synthesized netlist of the whole core, not on a routed
       netlist.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Result
   * - Timing at 400 MHz for the whole core
     - Not met. Every W decision now acts from a flop (design document,
       "Flush and the shadow cycle"), the DQ head is read a cycle ahead, and
       the branch unit's operands sit in the execution unit. ``make synth``
       on the merged change (revision 69ea1f5, 789,967 cells) gives
       -888 ps worst setup slack before placement, against -1,594 ps
       before it. Fetch, the I-cache, the MMU and the BIU have no failing
       path. The worst path runs from the RAM output of DQ 0 (the replay
       entry) into the partial products of the FMA front. Every other
       failing path listed starts at the tail pointer of DQ 0
       (``u_spec/gen_dq[0].gen_queue.u_dq.tail_o``) and ends in decode
       (-656 ps), the issue stage (-621 ps, the FP divide scoreboard), the
       register states (-615 and -659 ps), speculation control (-556 ps), the
       LSU (-514 ps), the privilege unit (-658 ps) and the FPU (-552 ps).
       They ran through the compare of the tail and replay pointers behind
       the scout fail, which W reads as ``fail_external_o`` in the cycle it
       decides, so every W decision waited for it. The room flags of the DQ
       were already flops. ``make synth-unit`` gives
       positive flop-to-flop slack in every unit that was run again except
       the LSU (-46 ps), and input-to-output paths that miss the 500 ps the
       two port budgets leave in ``issue_retire`` (-574 ps), ``exu_top``
       (-388 ps), ``issue_top`` (-215 ps), ``priv`` (-166 ps) and
       ``lsu_pipe`` (-77 ps). Since then the DQ offers its replay entry
       from a head register and keeps its empty flags in flops (revision
       ded839f), so the scout fail, the poison fail and the replay valid
       that W reads, and the replay operands that reach the FMA front,
       start at flops, and ``issue_retire`` forms its per-slot sums ahead
       of the slot selects (revision 99464ff). ``make synth-unit`` then
       gives ``spec`` 982 ps flop to flop (325 ps before) and -14 ps input
       to output on a path the change did not touch (26 ps before), and
       ``issue_retire`` -329 ps input to output (-574 ps before).
       ``issue_fp`` now gives -83 ps (-99 ps before its copy of the W
       writer, implementation document, "Bypass tree and the FP writer
       copy"). ``make synth`` on revision d7166b0 then
       gives -270 ps worst setup slack (795,492 cells), from the thread
       select of the issue stage into the FMA front. The other failing units
       (decode -264 ps, FP register state -242 ps, speculation control
       -165 ps, integer register state -141 ps, privilege unit -112 ps,
       issue -97 ps) all have their worst path from the privilege mode flop
       through the W decision, and no listed path starts at a DQ pointer or
       RAM output. The LSU has no failing path there (worst +138 ps). Since
       that run the producer tag comes from a
       tail-plus-one flop (revision 82b7e7c) and the next empty flags are
       selected from flags of the current flops (revision 5f2fced), which
       takes the replay-empty path of -154 ps off the pointer compare.
       ``make synth`` on revision 2272ede, which has these and the registered
       interrupt request, gives -280.7 ps worst setup slack (797,660 cells),
       from the privilege mode into the FMA front's partial products. The
       other failing units now start at the epoch-open flag of speculation
       control (``u_spec/open_q[0]``) and run through the W decision: decode
       -216 ps, FP register state -172 ps, speculation control -146 ps,
       integer register state -80 ps, privilege unit -59 ps and issue -33 ps
       (implementation document, "Whole-core synthesis of 2272ede"). ``make
       synth`` on revision 21f11a7 gives -186.1 ps (797,470 cells), from the
       shadow flag of the issue stage's flush (``u_issue/u_flush.shadow_o``)
       into decode. The FPU follows at -182.0 ps (from ``u_spec/oldest_q``
       into the FMA front's partial products), then speculation control
       -100.9 ps, the FP register state -66.8 ps and the privilege unit
       -55.5 ps; the other units have no failing path. On revision c8ff7e6
       the same target gave -198.1 ps, and a change elsewhere in the RTL
       moves these figures by some tens of picoseconds, because the mapping
       of unchanged units changes with it. ``make synth`` on revision
       c72dea1, where the walker's swap flag goes from its flop straight to
       the issue stage, gives -180.4 ps (795,296 cells), from
       ``u_spec/oldest_q`` into the FMA front's partial products. Decode
       follows at -176.3 ps, then the FP register state -165.8 ps,
       speculation control -95.2 ps and the privilege unit -30.0 ps, all
       from ``u_spec/open_q[0]``; the other units have no failing path. The
       worst path through the swap flag has +19.1 ps, and the worst through
       ``lsu_irrevocable_o`` (-76.3 ps) starts at the LSU's own E3 flop.
   * - Deferred mispredict to first correct-path fetch within 10 cycles
       when an older replayed load misses again
     - Not met in review row S6 (``review_s6_remiss_redirect``) under both
       speculating policies of the large build. A snoop removes the line of
       a deferred load between its fill and its replay, and the load misses
       again at W while the deferred branch behind it has already resolved
       mispredicted in E1. In the program's plain rounds the branch is new
       to the predictor, so the second checkpoint is taken just after it,
       and the fail of that epoch alone must wait for the branch to retire
       at W, which waits for the second fill. The longest redirect to the
       checkpoint was 45 cycles, and 7 to the committed PC, in a copy of the
       program with its own 10-cycle check raised so that every round runs
       (large build, both speculating policies, fixed latency, seed 1, run
       alone). The program itself stops at the first slow round with fail
       code 4. On the small build the branch fails every epoch from E1, and
       its longest redirect is 8 cycles. Failing the young epoch from E1
       would need the branch's target, history and return-stack pointer at
       resolution and a replayed branch that does not fail twice, which is
       not a small change. ``kernel_mispredict`` meets the target (``make
       target-redirect``, longest 5 cycles on both builds).
   * - CI time of about half an hour on the 8-core machine, within 100
       minutes of CPU with coverage and formal
     - Not met on every machine. One ``.ci/run`` (``make -j8 ci``) of
       revision 09e08e7 on a fresh clone with an empty HOME, on an 8-core
       AMD EPYC machine with nothing else running, passed in 545 s of wall
       time and 70.4 minutes of CPU (66.9 user, 3.5 system). On another
       8-core AMD EPYC machine with nothing else running, ``.ci/run`` of
       revision 4f7daf5 passed in 999 s and 130.1 minutes of CPU (126.0 user,
       4.0 system), and that of revision 3c0343a in 1,011 s and 131.9
       minutes, so the figure follows the machine. Earlier tests,
       on a slower 8-core machine (2.0 GHz Xeon) with nothing
       else running, took 951 s and 119.9 minutes of CPU for revision
       4d85b8f, and 55 minutes 23 s of wall time and 108.9 minutes of CPU
       (104.7 user, 4.2 system) for revision 96d87b8 when held to two of its
       cores with ``taskset -c 0,1``, so that ``.ci/run`` ran ``make -j2
       ci``. Both passed. A 2-core machine of that speed stays within CI's
       two hours, but the CPU figure is over the 100 minutes.
       ``make -j4 ci`` of revision 549436d from an empty ``build/`` with an
       empty HOME passed in 692 s of wall time and 46.4 minutes of CPU
       (44.4 user, 1.9 system), against 49.3 minutes for revision d0953a9 in
       the same conditions on the shared machine. The suite runs took 12.3
       minutes, the mutant rows 12.5, the three-core models and their
       programs 6.2 and the other Verilator builds 7.1 (test plan, section
       "CI time"). The ``make -j8 ci`` of revision 2272ede took 124.1
       minutes for the same work, because the same recipes took about 2.7
       times the CPU with eight jobs at once. Coverage is
       not a part of ``make ci``. Nothing that CI ran was moved out of it to
       fit. The six random-latency runs of ``spec_take_replay_store`` are in
       ``make tb-sweep`` rather than CI, because each takes about three
       minutes of CPU.
       The suite now also runs every directed and FP program with
       speculation off and on the small build, 271 runs that the measured
       revisions did not have. Alone (``make -j2`` of their results on an
       idle machine) they took 5.95 minutes of CPU.

The performance targets were met with the registered flush merged
(``make target-mlp target-ipc target-redirect``, in the last ``make test``
and ``.ci/run``). ``target-mlp`` measured a cycle ratio of 0.302 (140,978
cycles under the exclusive policy, 466,969 with speculation off) and 7.14
MSHRs busy on average over 128,176 cycles with a miss outstanding;
``target-redirect`` 5 cycles for the longest and the mean redirect on both
builds, one more than before the fail was registered (revision bb2b09e);
``target-ipc`` 1.947. Note that with speculation
off the kernel took about half the cycles it took before speculation control
was wired in (891,929 then), so the baseline of the ratio has moved.

``make coverage`` fails. Line and branch coverage of ``rtl/`` were 97.5% and
96.2% over the databases of 310 of the 613 suite runs and 6 of the 25
unit-test runs (test plan, section "Coverage"), so the whole of ``make test``
has not yet been measured. Six cover points were not reached:
``cover_overflow_scout_load_fault``, ``cover_alias_inflight_load``,
``cover_kill_poisoned_e1``, ``cover_commit_then_lsu_fail`` and, with the
known failures of ``flush_double_fail``, ``cover_fail_older_after_younger``
and ``cover_fail_younger_after_older`` (see "Weaknesses and open points").
Since then ``spec_scout_load_fault`` reaches ``cover_overflow_scout_load_fault``
once in each of its fixed-latency runs of both builds (``make tb-suite``
runs of the program), but ``make coverage`` has not been run again.

Failing top-level runs
----------------------

``dv/tb/known_failures.txt`` lists 17 runs, each with the text that its
``FAIL`` line must match: the 11 that fail in ``make test`` and six runs of
``spec_take_replay_store`` in ``make tb-sweep``. Two of the 11 are the
exclusive-policy runs of ``fp_divide_flags_commit_sweep`` on both builds,
which match the reference but do not reach
``cover_fp_divide_retire_at_commit``: with the ahead thread stopped during
replay no round of the sweep retires the divide in the cycle its epoch
commits, so the commit-cycle flags are shown by the simultaneous runs of
that program and of ``fp_divide_commit_flags`` only. A listed run that fails in
any other way, for example on a reference mismatch, fails its target. The
expected lines are those of the runs on revision fb32775. ``make -j2
tb-suite`` on revision af1455a gave 906 passed, 0 failed and the 9 known
failures. Six of the listed runs are runs of the flush programs
(testbench document, section "Flush programs") that did not reach a required
cover point. Each of them matched the reference and passed
every bus-side check, so the failures are the programs' reach, not wrong
results.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Program
     - Runs
     - Cover point not reached
   * - ``flush_shadow_load``
     - 3
     - ``cover_shadow_load_mark_e2``
   * - ``flush_double_fail``
     - 3
     - ``cover_fail_older_after_younger`` (2), ``cover_shadow_lsu_fail``
       (small build)

A program that flushes with ``ecall`` or ``mret`` puts nothing into the
shadow cycle, because those instructions issue alone with E1 to W empty
(design document, section "Pipeline"), and an interrupt taken right after
``csrsi`` also meets an empty pipeline. ``flush_shadow_branch``,
``flush_shadow_store`` and ``review_t2_io_behind_trap`` now also flush with
a device load that faults, which waits at W for its bus error with the pairs
behind it in flight. ``flush_shadow_csr`` is now a self-checking loop of
``csrrw`` with aimed interrupts, as ``flush_shadow_irq`` is, since the
interrupt device has no reference. ``flush_shadow_bus`` takes 50 random
snoops per 1000 cycles, because no snoop aimed at a predicted shadow cycle
was accepted in one, and sweeps an ``ecall`` against the fills of four cold
stores. ``review_t4_snoop_young`` has a chain of 45 entries instead of 12,
which had all replayed before the fail of the snooped young epoch took
effect. Their 25 runs pass in ``make tb-suite`` with the cover points
required, and so do their runs at random latency with snoops. The loads of
``flush_shadow_load`` still meet no flush that leaves them in E2: a
checkpoint take refetches everything behind it. Two more layouts were tried
and not kept, because neither reached the point under the exclusive policy
of either build: nine misses that hold every MSHR, so that the last one waits
at W with warm loads behind it and is squashed when replay can start, and an
epoch that reads the snooped line and then streams loads of 24 warm lines,
one a cycle, through its 106 snoop fails. The same run of ``make test`` first failed 18 FP runs
on the assertion ``fp_na_only_speculative``, which did not yet allow the
shadow cycle of a fail, and ``review_o3_alias_spacing`` (simultaneous policy,
random latency, snoops, seed 3) on a stale load. The stale load came from a
replayed load issued right behind the replayed store to its word, which
forwarded from an older store (design review, row O6), and is fixed in the
issue stage and the LSU. The FP runs were run again alone after their fix.
``review_o3_alias_spacing`` and ``review_o6_replay_store_load`` pass seeds 1
to 20 under both speculating policies of the large build at random latency
with 20 snoops per 1000 cycles, with the split of a replayed epoch in place
(``make tb-run`` with ``LATENCY=random SNOOP_RATE=20``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Runs
     - Reason
   * - ``review_s6_remiss_redirect`` under the speculating policies of the
       large build
     - The missed redirect target of review row S6 (see "Targets not
       met"). Each run stops with fail code 4, the program's own check
       that a round's redirect took more than 10 cycles.
   * - ``spec_take_replay_store`` under the simultaneous policy at fixed
       latency (seed 1), and in ``make tb-sweep`` under both speculating
       policies at random latency with snoops (seeds 21 to 23)
     - The runs match the reference and pass the store shadow, but they
       require the cover points ``cover_take_replay_store_e1`` to ``_w``,
       none of which the program reaches on revisions f504820 and fb32775
       (see "The takes of spec_take_replay_store" below). Each run's
       ``FAIL`` line names the first, ``cover_take_replay_store_e1``.
       ``spec_take_replay_gap`` reaches all four.
       Before the change of design review row O6 every run of the program
       stopped at a stale replayed load.

Weaknesses and open points
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Mutant M62 is waived
     - It changes only which of the legal I-cache ways a fill replaces,
       which the design document leaves free, so no check written from the
       specification can catch it (mutant document, "Rows waived"). It is
       the one waiver of the table, against the two allowed.
   * - Mutant shares are rounded down
     - Every unit holds at least its share of the 94 rows rounded down, but
       seven units hold less than their exact share of the logic lines, as
       ``dv/mutants/draw.py`` counts them: the LSU 22 rows against 22.70,
       the privilege unit 8 against 8.81, the FPU 6 against 6.38, the
       I-cache 6 against 6.35, the MMU 6 against 6.27, the bus interface 3
       against 3.86 and decode 3 against 3.35. The shares of all units add up to the
       table, so some unit is always below its exact share unless every
       share is a whole number.
   * - An ITLB flush that misses the last entry is not caught
     - A probe mutation of the flush loop in ``mln_itlb.sv`` that leaves
       the last of the 32 entries out of every flush (``index < Entries``
       to ``index < Entries - 1``) survived ``unit-fetch`` (mutant
       document, "Results"), so the fetch test does not check that a flush
       reaches every entry. The probe is not a row of the mutant table, and
       no test has been added for it.
   * - Unit-test known failures matched by name
     - The full runs of the speculation-control unit test and the two
       ``fpu-rtl`` runs still excuse a listed run whatever it fails on. No
       run is listed for them.
   * - CI CPU time depends on the job count and the machine
     - The same recipes took about 2.7 times the CPU with eight jobs at once
       (``make -j8 ci`` of revision 2272ede) as with four (``make -j4 ci``).
       On the slower machine of the last runs, two jobs took 108.9 minutes
       of CPU against 119.9 with eight (see "CI time" above).
   * - Size of ``mln_issue.sv``
     - After the split the file has 980 lines, about 700 of them neither
       blank nor comments after the port list. About 400 of those are the
       port maps of its ten sub-modules, so the logic itself is near 300
       lines. ``mln_issue_fp.sv`` (723 lines) and ``mln_issue_retire.sv``
       (747) are under 600 lines of logic each.
   * - Branch operand from W
     - A branch compares in E1 from the execution unit's own register, so
       one whose operand would only be picked up from W in E1 waits a cycle
       at issue. A load two instructions ahead of a dependent branch costs
       one cycle more than before.
   * - The LR snoop hold also counts cycles with no memory op in the LSU
     - The snoop model's rule counts only cycles in which the LR/SC loop is
       stalled. The LSU cannot see fetch stalls, so it counts every cycle in
       which no memory op is in E1 to E3 as well as its own waits, and every
       cycle once a load or store other than the SC has followed the LR. A
       constrained loop has at most 16 other instructions, so the hold runs
       out only when the loop also stalls.
   * - A parked load can name an MSHR it no longer waits for
     - Found by reading the design and not shown by a test. W takes a
       parked load's MSHR from the load's E3 response (``mshr_wait`` and
       ``mshr_index`` of its W slot) ahead of the parked load's own state.
       If the MSHR that the load matched in E3 completes in that same
       cycle, as an erring fill can, the parked load looks its line up
       again and may wait for another MSHR while W still names the first.
       The load then defers at once, and its replay, or a scout fail, waits
       for the wrong fill. This costs cycles and can shift performance
       events, and changes no architectural result.
   * - The alias check of a resolving store is per set
     - It reads the alias bits of every way in both candidate sets of the
       store's line, so a load of another line in those sets fails the epoch
       too. This costs performance only.
   * - Misaligned loads and stores are not compared with the reference
     - QEMU performs them without a trap where the core traps, so programs
       avoid them (reference simulator document).
   * - Odd values written to ``mepc`` and ``sepc``
     - QEMU reads back bit 0 where the core reads it as 0, as the privileged
       architecture requires. Programs write even values only.
   * - RAM wrapper tiling
     - The shape tables and the choice of macro are written out in both the
       one-port and the 1R1W wrapper. They differ only in their tables; one
       shared package would serve both.
   * - ``time`` CSR
     - Not implemented; an access is an illegal instruction. QEMU implements
       it, so programs do not read it.
   * - Timing cases of the review are reached by other programs
     - The coincidence of each timing row is now a cover point that
       ``make coverage`` reads (test plan, section "Coverage"). In the runs
       made, the commit held by an in-flight NA reader (O1) was reached in
       the flush programs, ``review_l5_merge_restore`` and the O4 and S
       programs, but not in ``review_o1_commit_inflight``. The restore from
       the CPF right after a replay merge (L5) was reached in
       ``review_o2_jalr_link`` and ``review_s5_commit_snoop``, but not in
       ``review_l5_merge_restore``. The ARF copy with an older write of its
       pair and the second checkpoint after a deferred ``jalr`` link (O2)
       were reached. The O3 coincidence (``cover_alias_inflight_load``, a
       resolving store whose alias only a load between E2 and W shows) was
       not reached, also not by ``review_o3_alias_spacing`` under the
       simultaneous policy, so that program is not shown to reach its case.
   * - The CPF take of O2 cannot meet a replay merge
     - A take is decided on an ahead pair at W and a merge comes from a
       replayed pair, and W holds the pair of one thread
       (``one_thread_per_stage``), so ``cover_take_cpf_merge`` is listed
       with a minimum of 0. It was not reached.
   * - The erring prefetch fill in scout is not observed
     - In ``spec_scout_load_fault`` the scout load to the erroring line
       misses, is dropped as deferred and asks for a prefetch, whose fill
       then ends in SLVERR, so that fault never reaches W. The run shows
       that nothing traps, but no cover point shows the erring prefetch
       fill in scout. The program's misaligned loads on the scout path do
       reach ``cover_overflow_scout_load_fault`` (one hit in each
       fixed-latency run of both builds). On the large build its first six
       rounds never overflowed (no scout fail was counted), because the
       second checkpoint is taken at three-quarters of DQ 0 and the 72
       instructions then fit in both queues. The new rounds defer 160.
   * - Shadow-cycle rows without a hit
     - ``cover_kill_poisoned_e1`` (S3) and ``cover_commit_then_lsu_fail``
       (S5) were not reached in the runs made, also not by
       ``review_s3_poison_kill`` and ``review_s5_commit_snoop``.
   * - A second checkpoint take lands on a replayed store only where the program aims it
     - In the whole suite of ``make -j8 -k ci`` on revision f504820, the four
       cover points ``cover_take_replay_store_e1`` to ``_w`` had one hit in
       all: ``_e3`` in ``defer_3`` (simultaneous policy, random latency,
       snoops, seed 3). ``spec_take_replay_gap`` now reaches ``_e1`` 3
       times, ``_e2`` 2, ``_e3`` 4 and ``_w`` 1 in its fixed-latency run
       under the simultaneous policy, and ``_w`` once at random latency with
       snoops. One hit in W is little margin, so a change of the replay or
       fetch timing can lose it. Under the exclusive policy the ahead thread
       stops when replay can start, so no take lands on a replay and its
       run requires none of the four. Before the DQ head register and the registered thread
       choice were merged, ``review_o3_alias_spacing``, ``defer_5`` and
       ``serial_4`` had hit ``_e1`` and ``spec_page_fault_ahead`` ``_e2``,
       and ``spec_take_replay_store`` ``_e2`` ten times. A take that finds a
       replayed store in flight needs an ahead instruction at W issued one
       to three cycles before that store, which the split at the start of
       replay rarely gives.
   * - The bus checker takes a store's physical address from the core
     - The reference gives virtual addresses only, so a committed store is
       expected at the ``mem_paddr`` of its own retire record, checked only
       for its page offset. A store translated to a wrong page that drains
       there too is caught only when a later load of the right address
       differs from the reference.
   * - The policy stub adds records to every run
     - Five records and one I-cache miss at 0x87FF_FF00 come before the
       program, so cycle counts differ slightly from runs before the stub.
       The targets measure between counter reads and are not affected.
   * - Forced fails depend on timing
     - A forced-fail run snoops the program's line after a speculative
       record. A run in which no snoop met an epoch would pass without a
       fail, so these runs require at least one (``+min_fails=1``).
   * - One replay per cycle
     - The behind thread issues one DQ entry per cycle, although the DQ
       banks can read two. Replay of long DQs takes longer than it could.
   * - A second checkpoint costs a refetch
     - Everything younger than the second checkpoint is flushed and fetched
       again so that its memory ops carry the new epoch (about eight cycles
       per take). Under the simultaneous policy every epoch whose replay
       starts while it is the only one open is split this way. In
       ``mem_writeback_256k`` that policy takes 298 checkpoints in all
       (event 5). The program takes 167,978 cycles from reset to its
       finisher write under the simultaneous policy and 172,678 under the
       exclusive one, against 222,009 with speculation off, ratios of 0.757
       and 0.778 (``make policy-ratio``). The splits are not counted apart.
   * - Fills ahead of the store drain can hold every MSHR
     - The drain starts fills for committed stores as long as an MSHR is
       free, so a demand miss behind a long store stream can wait for one
       of them to complete (one fill latency). No MSHR is kept back for
       loads.
   * - The takes of ``spec_take_replay_store``
     - A take lands on a replayed store only when an ahead op that takes it
       issued at most three cycles before the store's replay. The store
       replays at least four cycles after the load it depends on, and the
       behind thread has the issue slot whenever its head is ready, so only
       the split rounds under the simultaneous policy, where the store does
       not depend on the second miss and replays right behind it, can get
       there, and then in E1 to E3 at most. The exclusive policy stops the
       ahead thread when replay can start, and at random latency the swept
       delay no longer lines up with the fill. With the row O6 change alone,
       the program reached ``cover_take_replay_store_e2`` ten times at fixed
       latency under the simultaneous policy. On revision f504820, where the
       DQ offers its head a cycle later and the thread choice is a flop, it
       reaches none of the four cover points in that run. A take on a
       replayed store in flight needs a store whose replay comes right after
       an ahead op, which the program does not make. ``spec_take_replay_gap``
       makes it in two ways. Behind a second miss B the store replays right
       after B, and in the runs made the last ahead op issued at least two
       cycles before B, so these rounds gave E1 and E2 only. As the first
       entry of epoch 1, with no load in front of it, the store can replay
       one cycle after an ahead op, and these rounds gave W, E3 and E1.
       In both, the ahead thread waits for an I-cache fill, so that no ahead
       op reaches W between the start of replay and the aimed one. The
       program takes 46,000 cycles and about 8 s of CPU per run. Its fixed-latency
       run in ``make test`` and its six random-latency runs in ``make
       tb-sweep`` (seeds 21 to 23 under both speculating policies, kept out
       of CI because each takes one to three minutes) require all four points
       and are listed known failures.
   * - The three-quarters take waits for an op that retires
     - The design takes the second checkpoint in front of the W pair once
       the current DQ is three-quarters full, whatever the pair holds. A
       probe outside the repository (one miss and 54 deferring ``addi``
       behind it, large build, fixed latency, both speculating policies) saw
       the take in front of the first instruction after the chain that did
       not defer, eight entries after the queue had reached 48. This costs
       no correctness, but ``spec_take_replay_store`` pairs every deferring
       op of its chain with one that retires so that the take comes at 48.
   * - The recovery assertion bound is loose
     - The design's bound of 2 *L* + 12 cycles from a fail to the retire of
       the instruction that caused it holds only with a free MSHR, no page
       walk and no pending write-back of the line. ``mln_spec`` asserts 2048
       cycles because the testbench draws a latency per read, and 2048 is
       not a proven worst case either.
   * - A shadow-cycle load cover is met rarely in the LSU smoke test
     - The testbench fails a run that never meets a load in E2, in a shadow
       cycle, to a line that E3 has just found. Seeds 1 to 3 of both builds
       meet it 1 to 5 times per run, because it needs two loads to one line
       right behind the op that flushes, so another seed or a change of the
       traffic can miss it and fail the run.
   * - Scout ops and few replays in the LSU smoke test
     - Its speculative windows now include stores with an unknown address or
       data and their replay, and a set-filling case that must fail by
       eviction, but only 7 to 12 replays complete per run, because most
       windows with deferred stores fail first, and scout ops are not run.
   * - The ahead thread stops issuing, not fetching
     - After an illegal instruction, ``ecall`` or ``ebreak`` deferred
       poisoned, the ahead thread stops issuing but fetch goes on until its
       queue is full. Fetch stops by itself only after a fetch fault. Such a
       fault poisoned at issue also stops scout.
   * - The thread-sync hold rests on reasoning
     - That no NA reader can issue in the cycle of a commit decided from
       flops is argued in the design document and caught by the W-side
       assertions; the ``spec_na`` proof has no issue stage.
   * - Repeated fails of the young epoch fail the older one
     - After two snoop or eviction fails of the younger epoch with no commit
       between them, the next one fails the oldest epoch and speculation
       stays off until an instruction retires. This ends the livelock seen
       in ``mc_lock`` at fixed latency, at the cost of the older epoch's
       work.
   * - Files over the size rule
     - ``mln_lsu.sv`` (911 lines, 809 without blank and comment lines) and
       ``mln_icache.sv`` (762, 618) are past the house limit of about 600
       lines of logic. The LSU's fail merge is now ``mln_lsu_fail_merge.sv``
       and its late-mark queue ``mln_lsu_late.sv``, and ``mln_lsu.sv``
       still has about 730 lines of logic, nearly all of them the nets and port connections of the
       modules it connects, so a further split would have to group modules
       (the MSHRs with the sequencer, for example), which moves layout units.
       ``mln_lsu_pipe.sv`` was split and is now under the limit. The issue
       stage is split along its pipeline registers, flush, thread select,
       entries, writeback and restart (see the row on the size of
       ``mln_issue.sv``).
   * - LSU timing alone
     - ``make synth-unit PNR_UNIT=lsu_pipe`` on revision d7166b0 misses by
       41 ps from the mode in ``spec_ctl_i`` to the alias and overlap fail
       of ``fail_o``, and by 0.4 ps from ``sq_full_i`` to ``park_enter_o``.
       The E3 stall paths from ``sq_full_i`` to ``dtlb_req_valid_o`` and
       ``sq_bypass_valid_o``, which missed by 66 and 41 ps, now have 47 and
       74 ps to spare. The drain and the walker no longer make the data RAM
       requests wait for the tag compare.
       ``make synth-unit PNR_UNIT=lsu`` has not been run to the end since.
       Its -46 ps from the tag RAM to the data RAM requests is the last
       unit figure, and the whole-core ``make synth`` of revision d7166b0
       has no failing LSU path (worst +138 ps).
   * - LSU behaviour changes for timing rest on reasoning
     - The LSU drops no op on a fail alone, because the registered fail always
       comes with the registered flush; the assertion ``fail_comes_with_flush``
       checks it in the LSU testbench, which plays both. A poisoned op and a
       speculative store that finds the store queue full stall E3 one cycle
       more. The response of an op that finishes in its first cycle carries the
       load data even when the load defers or faults, and a load that misses
       where an MSHR completes in the same cycle reports that MSHR as the one it
       waits for. A DTLB lookup sent from E1 in the cycle of an E1 mispredict
       can start a walk in the kill cycle, which the design argues is harmless
       because it never carries A/D rights. ``hpm_o`` and ``fill_store_error_o``
       come one cycle after their events. The arrays of an LR, SC or AMO are
       asked for one cycle after it became oldest with an empty store queue
       (``ordered_q``), which assumes that both stay so while E3 holds the op;
       the assertion ``ordered_over_hold`` checks it over the whole hold, and
       ``killed_response_flushed`` that the response of an op killed in a
       fail cycle is flushed in that cycle. An I/O access and an
       LR, SC or AMO take one more cycle, a missing SC or AMO holds the arrays
       one idle cycle, and the first fetch after a trap, a return or a PMP write
       can be looked up twice. The late-mark queue writes no mark in the
       shadow cycle, but the shadow-cycle assertions of ``mln_lsu`` leave the
       late-mark port out.
   * - The late-mark spill is reached only by its unit test
     - A load pushed out of the full late queue fails the current epoch
       whenever it would have needed a late mark, whatever line it read. In
       the core the queue never holds more than two loads (design document,
       section "Speculative-read and alias bits"), so no program can reach
       ``cover_spill`` or ``cover_spill_fail``, and no directed program
       requires them. ``unit-lsu-late`` drives the spill directly, every
       top-level run asserts ``late_core_never_spills``, and the runs of
       ``spec_late_queue_full`` in ``make tb-suite`` require
       ``cover_late_full``, the queue with both entries taken.
   * - The pipeline hold is a guess from E3
     - W only waits on a parked load or a ``wfi``, so the hold of the
       pipeline is set one cycle ahead from E3 whenever the pair W will hold
       might wait (an E3 memory op that the LSU defers, a W slot that stays
       parked, a ``wfi``). A guess that was not needed costs one bubble; its
       cost was measured only through the target kernels, which did not
       move. The assertion ``hold_covers_wait`` checks that W never waits
       while the pipeline moves and never fired.
   * - The squash at thread sync is not aimed at
     - A slot that would wait at W while its epoch commits is now squashed
       and fetched again. No directed program is shown to reach this case.

Speculation control unit test and proofs
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The split request of a replayed epoch is not modelled
     - The unit test's model still expects ``dq_three_quarter_o`` from the
       occupancy alone and accepts it high in re-execute or scout mode under
       the simultaneous policy, so it would not see the request come too
       early or too late. ``mem_writeback_256k`` and the simultaneous runs
       of the directed programs are what check it.
   * - The unit test does not drive the NA state inputs of ``mln_spec``
     - ``wrf_na_i``, ``wrf_tag_i``, ``cpf_na_i`` and ``cpf_tag_i`` are tied to
       zero, so the unit's own NA assertions see no NA register. NA
       bookkeeping is checked by the proof instead.
   * - The unit test and the NA proof never fail a branch from E1
     - ``replay_remiss_i`` is tied to zero in ``unit-spec`` and in the
       ``spec_na`` harness, so the fail of every epoch from the
       resolved-branch flag is checked only at the top level, by
       ``selfcheck/review_s6_remiss_redirect`` and its cover point
       ``cover_mispredict_behind_remiss``.
   * - One in-flight NA reader bit serves both epochs
     - ``inflight_na_i`` does not say which epoch the reader belongs to. The
       unit test only requires it to hold the commit of the current epoch
       and does not check that the older epoch commits while a reader of the
       younger one is in flight.
   * - The NA proof through speculation control is bounded
     - ``formal-spec_na-prove`` checks its properties to depth 10 only (9
       cycles after reset), which contains a whole epoch with its replay and
       commit or fail. A full proof needs invariants over the internal state
       of ``mln_spec`` and its DQs, which are not written, and a deeper bound
       does not fit the CPU budget of ``make formal`` (formal document,
       "Results").
   * - The NA proof through speculation control leaves cases out
     - ``mln_formal_spec_na`` has no scout, interrupts, poisoned entries,
       squashes or MSHR waits, and checks NA bits and tags but not register
       values. Values after take, restore and commit are proved only with
       ``mln_formal_na``, which plays speculation control itself.
   * - Recovery is bounded only after a fail of every epoch
     - ``p_recovery_in_time`` covers a fail of every epoch. After a fail of
       the younger epoch alone no recovery bound is proved beyond the DQ
       offer bound of ``mln_formal_na``.
   * - The shadow cycle is checked from one side in the unit test
     - The speculation-control testbench keeps W and issue idle in the
       shadow cycle, as the issue stage must. A slot event that the issue
       stage sends there anyway is caught only by the unit's assertions at
       the top level, never by the unit test.

Multi-core runs
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - ``mc-suite`` was not run with the back-invalidations
     - The three-core models did not finish building on a loaded machine in
       time, so no multi-core run has yet had capacity back-invalidations,
       which every run now has at 5 per 1000 cycles. Until ``make mc-suite``
       has run, it is not known to pass.
   * - Limits of the multi-core L2 model
     - Its capacity back-invalidations are drawn at random rather than from
       L2 sets, it grants every L1D fill a unique copy, and it has no
       inter-hart interrupts and no reset in traffic (multi-core testbench
       document, section "What the model leaves out").

Floating point
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - FP bypass only from registers at W
     - FP operands are taken from the W register, the FPU's result
       registers and a finished divide, so a dependent multiply-add issues
       four cycles after its producer (``check-fp-latency`` measures 4.00
       through each operand). A consumer still waits while an FP producer
       of the other thread is in flight, which costs cycles under the
       simultaneous policy, and an FPU result with an integer destination is
       offered to the integer bypass only from W.
   * - Multiply-add input slack
     - ``make synth-unit`` now gives the front half of the multiply-add
       347 ps on its input path against the SDC budget. In the whole-core
       run of revision 69ea1f5 the worst path reached the front's partial
       products from the RAM output of DQ 0 through the issue stage's
       operand select. The replay entry now comes from a head register in
       the DQ, and the whole core has not been synthesized again since (see
       "Timing at 400 MHz for the whole core").
   * - FP performance events are untimed in the core
     - FP events 32, 33 and 35 are registered in the privilege unit only, and
       the path from W into that register has not been looked at in a
       whole-core report. ``fp_hpm_events`` is self-checking, its bounds
       assume no fail inside the chain, and no run on a broken design has
       shown it failing.
   * - FP stores at the start of ``fp_load_miss_fma``
     - With speculation off the part before the main loop went from 128,326
       to 137,960 cycles when FP ops stopped being serializing, with stalls
       of 130 to 210 cycles on some FP stores. Not analysed; probably the
       store queue and MSHRs once stores issue faster.
   * - A retire expression that is no longer reached
     - ``parked_leaves`` in ``mln_issue_retire`` counts a parked load kept
       at W behind a waiting older slot as leaving. Nothing waits at W in
       front of a parked load any more, so it is believed unreachable; it
       is left as it is and was the probable cause of a hang fixed since.
   * - Weaker FP checks
     - The FP NA check only says that no FP register is NA outside
       speculation. Speculation control takes the tag of a pending replayed
       divide only for its integer NA-producer assertions, and the commit
       waits on either divide, so both can only be pending in the oldest
       epoch. A producer check for FP registers would need the FP divide's
       tag as a signal of its own and is not built.
   * - Flags of failed epochs are seen only where a program reads them
     - A leaked flag that committed work also raises is hidden by the OR, so
       ``fp_epoch_flags`` gives its two paths different flags. Forced fails
       can only show lost flags, because re-execution raises the same flags
       again.
   * - FP cover minimums of ``fp_load_miss_fma`` under the exclusive policy
     - The run shows only 1 to 4 run-ahead FP records and no FP record in a
       failed epoch, so only its replays are required there
       (``+require_fp_replay=1000``); the other cover runs require all three
       counts.
   * - Design review O4's exact slot arrangement cannot arise
     - An ``fld`` and an ``fmadd.d`` never pair under the rule of one FP op
       per pair, so ``review_o4_fp_pair`` runs the ``fmadd.d`` one cycle
       behind the load.
   * - Invalid ``frm`` in the ``fp`` profile
     - The trap of an invalid ``frm`` is rare in the generated seeds and is
       covered by ``fp_frm_dynamic``.
   * - FPU testbench leaves unused request fields at 0
     - ``int_word`` and ``int_unsigned`` are 0 outside the conversions, as
       decode sends them, so the FPU is not shown to ignore them there.
   * - Layout units of the FPU
     - The FPU is laid out as four sub-units and its top level
       (``fpu_top``, 2,875 cells with the compare and move logic and the
       stage registers), none of which has been through layout.

Debug mode and triggers
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Debug entry priority when causes meet
     - A halt request is taken in front of the instruction at W, above an
       ``ebreak`` or trigger hit, which is the order of the Debug
       Specification's cause table (the older order with the halt request
       below them is also allowed there). ``debug_cause_priority`` and
       ``debug_priority_spec`` hold the request over the resume, so the
       halt is taken while W is still empty; no run makes a request arrive
       in exactly the cycle an ``ebreak`` is at W, and a step against an
       ``icount`` hit is not tested.
   * - Every ``dret`` invalidates the I-cache
     - This keeps program-buffer words from going stale, and the debug module
       must answer four-beat line fills.
   * - An ``icount`` that fires during a step
     - Without ``dcsr.stepie`` it is held by the interrupt mask until the
       step has ended.
   * - Fixes checked by the unit test only
     - PMP is off in debug mode (so a locked entry cannot block the ROM) and
       the hpm counters stop with ``stopcount`` in step with their registered
       increments; no program has a locked PMP entry over the debug range.
       The I-cache keeps its own PMP bypass in debug mode. Now that ``mret``
       and ``sret`` are illegal in debug mode the privilege there is always
       M, so the bypass only repeats what the PMP-off rule gives.
   * - ``debug_halt_reexecute`` on the small build
     - The epoch behind each miss goes to scout, so the halt never meets a
       replay and is raised by the 10,000-cycle fallback; the halt meets
       re-execution only on the large build.
   * - Stores to the debug range
     - The testbench matches them against the bus order only, not against
       retired stores.
   * - Trigger hit bits follow the kind of access
     - W reports with each trap whether the access was a load, a store or
       both, and ``hit0`` is set on the triggers of that kind that match,
       not from a mask carried with the op. This gives the same result
       because every CSR write, trap or return fetches the younger
       instructions again, so the trigger settings at the trap are those
       the instruction was matched with.
   * - ``debug_priority_spec`` relaxes the halt bound
     - Its requests are raised while the hart is halted, so it runs with
       ``+halt_latency_max=10000``.
   * - Load and store triggers compare the lowest byte
     - An access that covers the trigger address without starting at it
       does not match.
   * - ``icount`` limits
     - Only trigger 0 counts, traps are not counted, and the core issues
       one instruction at a time without speculation while it counts.
   * - ``mte`` and action 1
     - The design follows the Sdtrig rule that an action-1 trigger fires in
       M mode whatever ``tcontrol.mte`` says; the tests set ``mte`` for
       action 1 and do not tell the two rules apart.
   * - Triggers against the reference
     - QEMU 10.0 has two triggers, no ``tcontrol``, no ``icount`` that fires
       and match kind 0 only, so only ``debug_trigger_ref`` is compared with
       it.

Front end, MMU and privilege unit under the registered flush
------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Cost of the predicted PMP page not measured
     - With translation on, a fetch that moves to another physical page is
       replayed once, which costs two cycles. ``unit-fetch`` switches
       translation on and off and passes, but the cycles this costs were
       not measured on any program that runs with translation on.
   * - A stray E1 redirect in a shadow cycle is reached only by the fetch testbench
     - ``mln_exu`` drops its E1 redirect and branch update in a shadow cycle
       and in a kill cycle, so fetch's own gating of them, and
       ``cover_shadow_e1_mispredict``, are exercised only by ``unit-fetch``,
       which drives such stray redirects on purpose.
   * - Slot events are dropped by their index
     - ``mln_priv`` counts nothing in a shadow cycle for the events listed in
       ``HpmSlotEvents``, which are those that the issue stage and the DTLB
       count in the cycle of their slot. An event that a unit moves into a
       register must leave that list, or its count from the decision cycle
       is lost.
   * - Privilege unit paths from W back to the issue stage
     - The CSR read now starts from the registered address (+761 ps), and
       ``debug_entry_o`` has 53 ps to spare. ``trap_pc_o`` is still worked
       out from the W request and misses by 134 ps (``make synth-unit
       PNR_UNIT=priv``, again on revision d7166b0). Two versions that
       precomputed parts of it (the vectored offset, and the handlers of the
       interrupt the unit offers) missed by more and were dropped. The path runs through the
       delegation of an exception's cause and the 64-bit handler select. A
       third version, not tried yet, would look up the delegation of the
       request's cause and of the icount exception in parallel, so that the
       icount conversion no longer lies in front of the lookup, and would
       merge the debug and delegation selects of the handler into one.
