Test plan
=========

The core is verified at the top level by the class-based testbench in
``dv/tb``: directed and generated programs run on ``mln_core`` against an AXI
memory model, every retired instruction is compared with the reference
simulator's commit log, and the bus-side model checks what leaves the core.
The hardest units also have a smoke test of their own in ``dv/unit``. The
tables below list what each area must show, the test that shows it and the
cover points that must be hit. A row marked *planned* has no test yet.

Programs and checks
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Area
     - Test
     - Cover points
   * - Integer instructions, RVC
     - directed cases per instruction class with edge values; generated
       dependent chains
     - every opcode and RVC form retired in both slots
   * - Pairing and cascade
     - dependent add-pair kernel; generated pairs
     - cascaded pair issued; load-use bubble; pair split by a structural
       conflict
   * - Bypass
     - generated back-to-back dependencies
     - forwarding from E1, E2, E3 and W to each operand
   * - Branches and prediction
     - directed jumps, calls and returns deeper than 16, indirect jumps;
       mispredict-biased generator
     - mispredict in each slot; return-stack overflow; BTB hit of each kind
   * - Multiply and divide
     - directed edge values; generated mix
     - divide completing while W writes; divide flushed by a trap
   * - Loads and stores
     - directed sizes and forwarding patterns; miss-heavy generator
     - forward from each SQ age; partial overlap wait; SQ full; all MSHRs
       busy; eviction of a dirty line; synonym eviction; two fills to one set
   * - Atomics
     - directed AMOs and LR/SC loops; generated AMO mix
     - SC success and failure; reservation cleared by a snoop; LR snoop hold
       expiring
   * - Traps and privilege
     - directed traps and returns in M, S and U with delegation; illegal
       instructions; CSR access checks
     - each exception cause; delegated and non-delegated; vectored mode
   * - Virtual memory
     - directed Sv39 programs with each page size; page-table edits with
       ``sfence.vma``; A/D updates; interrupts swept across the A/D swap of a
       store's walk, with D read in the handler (``ad_store_irq_sweep``)
     - each page-fault condition; walk-cache hit; ASID flush keeping global
       pages; a store's swap withdrawn for an interrupt
       (``cover_walk_swap_withdrawn``)
   * - Exact D update
     - ``unit-mmu``: a store's walk cancelled in the cycle of its leaf's
       answer, in the next cycle and after its swap is offered, and random
       cancels of waiting data walks; ``unit-lsu``: ``lsu_irrevocable_o``
       from the port's take of a walker swap to its answer, with an
       interrupt request in the first cycle of every offer (testbench
       document, "A/D swaps of cancelled stores")
     - swap withdrawn for a cancelled store; interrupt request held off by
       an offered swap
   * - PMP
     - directed TOR, NA4, NAPOT and lock cases
     - fetch, load, store and page-table access denied
   * - Interrupts
     - deterministic interrupts through the CLINT and the interrupt device;
       interrupt-latency test with cold walks
     - interrupt during a miss, a walk, a divide and ``wfi``; latency below
       512 cycles
   * - Bus and snoops
     - AXI model in random-latency mode with reordering, SLVERR regions and
       snoop injection
     - snoop meeting a fill before and after data, a drain, the write-back
       buffer and a reservation; SLVERR on a fill and on a write-back
   * - Reset
     - reset in mid-traffic, random initial state, access in the first cycle
       after reset
     - every valid output low in reset
   * - Speculation policies
     - every directed, FP and generated program under speculation off, the
       exclusive and the simultaneous policy (small build: off and exclusive),
       set through the policy stub and compared with the same reference, in
       ``make tb-sweep``; the CI suite runs every directed and FP program
       under every policy of both builds
     - ``mlnspec`` read back as written in every run
   * - Speculation
     - the ``defer`` and ``serial`` generator profiles; the ``spec_`` programs
       for the corner cases of the requirements; the ``review_`` programs for
       the speculation rows of the design review, with forced fails;
       ``spec_take_replay_store`` and ``spec_take_replay_gap`` for
       second-checkpoint takes during the replay of a store and the loads of
       its word; ``spec_late_stale_cause`` for the cause of a late-mark fail
       after a flush, counted in the hpm events
     - each mode; each fail cause; checkpoint take in each slot; scout entry;
       a snoop during replay; an interrupt during re-execution
   * - Registered fail and DQ head buffer
     - ``unit-spec``: random W traffic with the registered flush, LSU requests
       and interrupts in the shadow cycle, requests that meet a commit or
       follow it, and replay takes in the decision cycle, against the
       testbench's own model of the epochs and queues
     - the ``mln_spec`` cover properties of the design document ("Inside
       speculation control"), each hit by ``make unit-spec-cover`` (coverage
       build of the large unit test, seeds 1 to 3, outside CI)
   * - Committed state only
     - scoreboard holding records per epoch; bus checker matching every
       drain and write-back with committed stores under every policy; the
       store shadow checking every retired load against the youngest older
       store in the cycle of its record (testbench document, section "Store
       shadow")
     - drain of a held store (must never happen); early drain at a fail
       (must never happen)
   * - FPU
     - ``make fpu-test``: SoftFloat reference vectors for every operation on
       the FPU's own testbench, with random hold, kill, flush, reset and
       divide backpressure (FPU testbench document)
     - every operation in both formats; every rounding mode of each rounding
       operation; kill, flush on both ports, held result, stalled divide
       response, reset in traffic, request in the first cycle after reset
   * - F and D at the top level
     - the FP programs of ``dv/tests/cases/fp`` and the ``fp`` generator
       profile, compared with QEMU (every FP register write, FP stores, and
       flags through ``frflags`` and ``frcsr``); dynamic rounding after each
       way of writing ``frm``; an invalid ``frm`` or rm traps
     - every F and D instruction retired; each rounding mode static and
       dynamic; each flag raised; NaN-boxed and unboxed single operands;
       illegal-instruction trap for ``frm`` 5 to 7 and rm 5 and 6
   * - FP under speculation
     - ``fp_load_miss_fma`` (long chains on missing FP loads with integer work
       ahead), ``fp_epoch_flags`` (flags of a wrong path run ahead),
       ``fp_epoch_dirty`` (``mstatus.FS`` after a wrong path),
       ``fp_divsqrt_fail`` (divides across a checkpoint and a fail),
       ``fp_commit_inflight`` (review O1 with an FP consumer),
       ``fp_divide_miss`` (a miss right behind a divide),
       ``fp_divide_flags_sweep`` (divide flags at the commit or fail of
       their epoch), ``fp_divide_commit_flags`` (a divide retired in its
       epoch's commit cycle), ``review_o4_fp_pair`` and the ``fp`` profile,
       each under every policy, some with forced fails; ``measure-fp-pairs``
       for pairing
     - FP load miss taking a checkpoint; FP op deferred and replayed; NA FP
       operand at issue; FP op paired with an integer op; divide result
       written after younger instructions retire; divide in flight at a
       checkpoint, at a fail and at a miss; flags and FS Dirty added at a
       commit and dropped at a fail
   * - Registered flush and E1 kill
     - the ``review_t`` programs for review rows T1 to T4 and the ``flush_``
       programs (testbench document, section "Flush programs"): stores,
       loads, branches, CSR writes, deferring pairs and device reads placed
       zero to seven halfwords behind traps, ``mret``, checkpoint takes and
       fails; commits and fails meeting; two fails in consecutive cycles;
       snoops, fills, interrupts and halt requests aimed at predicted shadow
       cycles
     - the cover points of the flush in the design document, each required
       by the runs of its program (``+require_cover``)
   * - Speculation (planned)
     - every program under the exclusive and simultaneous policies; the
       corner cases of the requirements
     - each mode; each fail cause; checkpoint take in each slot
   * - Debug mode
     - the ``debug_`` programs with the testbench's debug module (testbench
       document, section "Debug module"): halts during cold misses, during
       re-execution, during a cold page walk and at the end of a store's walk
       that sets D, with the latency of every requested halt measured; steps
       through a loop, a trap, an ``ecall`` and a pending interrupt;
       ``ebreak`` in each mode; ``stopcount``; snoops and drains while
       halted; debug CSR protection; a halt request against an ``ebreak``, a
       trigger and a step; ``mret`` and ``sret`` in debug mode
     - halt request in each mode of the mode machine; every ``dcsr.cause``;
       halt request against ``ebreak``, trigger and step, and step against
       ``ebreak`` and trigger; step over a trap; exception in the program
       buffer; halt latency at most 512 cycles; D still clear at a halt in
       front of the store whose walk would set it
   * - Triggers
     - ``debug_trigger_*`` and ``debug_icount`` (self-checking, halting or
       trapping), ``debug_trigger_ref`` (action 0, compared with QEMU); the
       trigger designer's ``trig_`` programs
     - every match kind; action 0 and 1; a load hit in the ahead thread and
       a store hit on a deferred store, both precise; ``hit0`` on load-only,
       store-only and execute triggers; ``tcontrol.mte`` and ``mpte``;
       ``dmode`` protection; ``icount`` with speculation off

Design-review cases
-------------------

Each case of the design review becomes a directed test; the review table
names the test that covers each one or says that it is still to be written.
The cases of the second reading are covered as follows:

* two misses to one L1D set, each filling a different way, followed by loads
  of both lines and of the lines they replaced: ``dcache_set_conflict``;
* a dirty line evicted and read again at once, and the same through a synonym
  mapping, with the AXI model delaying write responses by 300 cycles:
  ``dcache_evict_reread`` and ``dcache_synonym``;
* two cores deferring loads in opposite orders: the multi-core testbench;
* a snoop to a line whose new fill has received no data, with an L2 that
  serves the fill only after the acknowledge: the ``snoop_fills`` runs;
* an LR/SC loop with a snoop after every LR: ``lrsc_snooped``; three cores in
  a lock loop: the multi-core testbench;
* an interrupt raised while a load walks three levels of cold page tables in
  DRAM, during cold misses, divides and ``wfi``: ``irq_latency``.

The rows of the registered-flush review (S1 to S10) have these programs. Each
runs under every policy of both builds in ``make test``, 96 runs in all, and
the aimed snoops run under the speculating policies.

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Row
     - Programs
     - Runs beyond the plain ones
   * - S1
     - ``fp/review_s1_fma_trap``, ``fp/review_s1_fma_take``,
       ``selfcheck/review_s1_fma_irq_sweep``
     - ``review_s1_fma_take`` with forced fails
   * - S2
     - ``review_s2_divide_kill``, ``fp/review_s2_fdiv_kill``
     -
   * - S3
     - ``review_s3_poison_kill``, ``debug/review_s3_trigger_kill``
     - the second with an execute trigger, compared with QEMU
   * - S4
     - ``fp/review_s4_commit_store``, ``selfcheck/review_s4_minstret``
     - ``review_s4_commit_store`` with forced fails
   * - S5
     - ``review_s5_commit_snoop``
     - snoops aimed at replay records, UART status reads counted
   * - S6
     - ``selfcheck/review_s6_remiss_redirect``
     - snoops aimed at replay records
   * - S7
     - ``debug/review_s7_step_miss``
     - with the debug module
   * - S9
     - ``review_s9_kill_flush``
     - forced fails
   * - S10
     - ``review_s10_late_fail``
     - forced fails

S8 asks for a coverage run. ``make coverage`` reads the cover points of
these rows from the databases of the suite (section "Coverage").

Row O6 of the design review, a replayed load right behind the replayed store
to its word that forwards from an older store, is also made by
``spec_take_replay_store``. It runs the store and the loads of its word under
second-checkpoint takes, and the store shadow stops such a run at the record
of the stale load (testbench document, section "Store shadow").

Runs
----

``make ci`` runs formal, lint, test, elab and mutants. In ``make test`` the top-level
suite is a fixed-seed CI set: every directed and FP program runs on the large
build under the exclusive policy and with speculation off at fixed latency and
under the simultaneous policy at random latency with snoops, and on the small
build under both of its policies at fixed latency. The bus modes,
self-checking programs and target kernels run as listed in the testbench
document (section "Suite"), some of them on the small build. The other bus
modes and seeds run in ``make tb-sweep`` outside CI. ``make -j4 tb-sweep`` on
revision fb32775 gave 2,607 passed, 0 failed and 6 known failures (the
random-latency runs of ``spec_take_replay_store``) over its 2,613 runs, in
54.3 minutes of CPU.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Programs
     - ``tb-suite``
     - ``tb-sweep``
     - Configurations in the sweep
   * - 77 directed programs
     - 397
     - 1001
     - large: 3 policies x 3 bus modes; small: 2 policies x 2 bus modes
   * - 45 generated programs (9 profiles, seeds 1 to 5)
     - 108
     - 585
     - as for directed programs
   * - Aimed snoops, device-read counts, reset, slow writes, bus modes
     - 68
     - 125
     - every policy of both builds
   * - Self-checking programs
     - 13
     - 20
     - every policy of both builds
   * - Kernel runs and target results
     - 13
     - 0
     - the targets run in the suite only
   * - 16 FP programs and 8 generated ``fp`` seeds, with 3 programs also
       under forced fails, the FP pair and chain measurements and the
       dependent multiply-add check
     - 95
     - 327
     - as for directed programs, and forced fails under every policy of both
       builds; ``make tb-fp`` runs the same 327 alone
   * - 19 debug programs with the debug module
     - 18
     - 190
     - every policy of both builds, fixed latency and random latency with
       snoops
   * - ``debug_trigger_ref``, compared with QEMU
     - 1
     - 10
     - as for the debug programs
   * - 4 ``trig_`` programs
     - 4
     - 40
     - as for the debug programs
   * - 14 flush programs (11 compared with QEMU, ``flush_shadow_irq`` and
       ``flush_shadow_csr`` self-checking, ``flush_shadow_halt`` with the
       debug module)
     - 84
     - 153
     - in the suite every policy of both builds at fixed latency with the
       required cover points, and the simultaneous policy with snoops; in the
       sweep the 11 as directed programs and ``flush_shadow_halt`` as a debug
       program
   * - ``spec_take_replay_store`` beyond its directed runs
     - 7
     - 0
     - the simultaneous policy at fixed latency, both speculating policies
       at random latency with snoops on seeds 21 to 23
   * - ``spec_take_replay_gap`` beyond its directed runs
     - 1
     - 0
     - the simultaneous policy at fixed latency
   * - ``ad_store_irq_sweep`` and ``debug_halt_store_dirty``, an interrupt
       and a halt swept across the A/D swap of a store's walk
     - 10
     - 0
     - every policy of both builds at fixed latency
   * - ``spec_late_stale_cause``, a late-mark fail of a synonym eviction
       after a flush dropped a snooped entry, counted by its cause
     - 3
     - 0
     - the speculating policies of both builds at fixed latency, with snoops
       aimed at the flush, the large build's runs requiring
       ``cover_fail_beside_stale_loss``
   * - Total, as make lists the runs (with the five target and measurement
       runs of the suite, the review-row programs of the registered flush
       and the memory-system programs)
     - 958
     - 2,652
     -

Every make target that runs tests, with its number of runs:

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Target
     - In CI
     - Runs
     - Contents
   * - ``lint``
     - yes
     - 6
     - Verilator ``-Wall`` and slang on the large build, the small build and
       the FPU alone
   * - ``elab``
     - yes
     - 3
     - Yosys on the large build, the small build and the FPU alone
   * - ``unit-decode``, ``unit-fu``, ``unit-priv``
     - yes
     - 1 each
     - seed 1
   * - ``unit-fetch``
     - yes
     - 4
     - large build with seeds 1 to 3, small build with seed 1
   * - ``unit-fpu`` (``fpu-test``)
     - yes
     - 15
     - 13 self-test runs (one clean, twelve planted faults) on the stand-in FPU, the vector run and the reset
       run on the design, after the SoftFloat vectors are made and checked
   * - ``unit-lsu``
     - yes
     - 6
     - both builds, the large build again with A/D swaps that expect a
       stale PTE (``unit-lsu-swap``), and directed cases of three parts
       alone: the late-mark
       queue (``unit-lsu-late``: a queue pushed past full, a parked load that
       defers in its lookup cycle, and two waiting loads when the mode turns
       speculative, of which only the one whose line was snooped away fails
       the epoch, with the snoop as cause, and the other gets its late mark;
       an entry snooped away and then flushed, after which a later load's
       eviction must fail with cause eviction; and an entry snooped away and
       pushed into the spill, whose fail must name the snoop),
       the fail merge (``unit-lsu-fail``: the
       younger epoch's fail limit) and the store queue (``unit-lsu-sq``: the
       search of a full queue in both builds)
   * - ``unit-mmu``, ``unit-ram``
     - yes
     - 2 each
     - PMP and MMU; seeds 1 and 2
   * - ``unit-pipe``
     - yes
     - 1
     - six program seeds in one run
   * - ``unit-spec``
     - yes
     - 14
     - per build: seeds 1 to 3, one deep-queue run, three full runs judged
       against the known failures
   * - ``tb-selftest``
     - yes
     - 14
     - five clean runs and nine injected faults
   * - ``tb-suite``
     - yes
     - 958
     - the CI set above, with the target and measurement results
   * - ``mc-suite``
     - yes
     - 23
     - three programs under every policy of both builds, ``mc_lock`` at fixed
       latency under the exclusive policy, two snoop runs,
       five injected faults
   * - ``mutants``
     - yes
     - 94
     - every row of the mutant table, in one copy per model (the top-level
       tests share the copy of the core), and the equivalence proofs of M39
       and M97
   * - ``coverage``
     - no
     - none
     - merges the databases that ``make test`` wrote and checks them
       (section "Coverage")
   * - ``tb-sweep``
     - no
     - 2,652
     - the sweep above
   * - ``policy-ratio``
     - no
     - 267
     - every directed and FP program on the large build at fixed latency
       under the three policies, cycles compared with speculation off
   * - ``planted``
     - no
     - 1 row
     - the deliberate test bug of ``dv/tb/planted.tsv`` in a copy of the
       tree, against the forced-fail programs
   * - ``tb-regress``
     - no
     - 771
     - directed programs under every policy in three bus modes and on the
       small build, and reset runs of four programs
   * - ``fpu-test-long``, ``fpu-coverage``
     - no
     - 1 each
     - 100,000 random vectors per operation and format on seed 2; line and
       branch coverage of ``rtl/fpu``
   * - ``formal``, ``model``
     - no
     - 3 proofs and their simulation; 2 models
     - formal document; protocol models document

CI time
~~~~~~~

CI gives ``.ci/run`` two hours, and a later CI machine may have only two
cores, so we budget ``make ci`` by its CPU time rather than by wall time.
The budget is 100 minutes of CPU with coverage and formal included. What CI
runs now must stay within 85 minutes, which leaves room for the directed
runs and the speculation-off and small-build runs that are still to join
(about 8 minutes). On the 8-core machine the wall time is then about an
eighth of the CPU time plus the tail, and on two cores about half.

Almost all of the CPU goes to three things: compiling the Verilator models,
simulating the top-level and multi-core programs, and the mutant rows.

The last measured runs were two ``make -j4 ci`` from an empty ``build/``
with an empty HOME, one of revision d0953a9 and one of revision 549436d,
which judges each mutant kill by its failing run alone (see "How a mutant is
run" in the mutant document). Each ran under ``/usr/bin/time -v`` with a
shell wrapper, kept outside the tree, that recorded the CPU time of every
recipe. The machine was shared with other work, at a light load during both
runs. Both passed: 635 suite runs and 9 listed known failures, 23
multi-core runs, and 92 of the 93 mutant rows killed or proved with M62
waived.

.. list-table:: ``make -j4 ci``, CPU minutes (user plus system)
   :header-rows: 1
   :widths: 52 16 16 16

   * - Part
     - Recipes
     - d0953a9
     - 549436d
   * - Mutant copy of the core: build 1.4, unmutated runs 3.9 before and
       0.9 after, and its rows
     - 1
     - 7.8
     - 4.7
   * - The eight unit copies and ``mutant-fpu``
     - 8
     - 6.7
     - 6.7
   * - The two equivalence proofs, and the mutant programs and vectors
     - 13
     - 1.1
     - 1.1
   * - Suite runs (``make tb-suite``)
     - 636
     - 12.1
     - 12.3
   * - The two core models of the suite
     - 2
     - 2.4
     - 2.4
   * - Unit testbenches, the generator and the other models
     - 19
     - 4.7
     - 4.7
   * - Unit test runs
     - 41
     - 1.1
     - 1.1
   * - Three-core models and their programs (``make mc-suite-inputs``)
     - 1
     - 6.3
     - 6.2
   * - Multi-core runs (``make mc-suite``)
     - 23
     - 1.7
     - 1.8
   * - Suite programs and QEMU references (``make tb-suite-inputs``) and
       the generated FP programs
     - 3
     - 1.9
     - 1.9
   * - Formal proofs, elaboration and lint
     - 11
     - 2.8
     - 2.8
   * - Short recipes
     - 722
     - 0.3
     - 0.3
   * - All recipes
     -
     - 49.0
     - 46.0
   * - ``make -j4 ci`` under ``/usr/bin/time``
     -
     - 49.3
     - 46.4

The run of 549436d took 692 s of wall time and 46.4 minutes of CPU (44.4
user, 1.9 system), and the run of d0953a9 715 s and 49.3 minutes. Only the
core copy's unmutated runs changed. They fell from 235 s to 56 s of CPU,
because a killed row now repeats only the run that failed, once per run,
instead of every copy running its five top-level tests in full.

The earlier ``.ci/run`` of revision 2272ede with ``make -j8 ci`` took 124.1
minutes of CPU for the same work, with nothing else running. Its recipes
took about 2.7 times the CPU of the same recipes here (the core copy's
build 223 s against 82 s, the run-time library 35 s against 13 s), so CPU
time on this machine depends strongly on how many jobs run at once, and the
figures of that run cannot be compared with these part by part. A run at
``-j8`` of the current tree was not measured. We reckon the 2-core machine
from the ``-j4`` figures, where the budget is met with room to spare.

The largest parts left are the suite runs, the three-core models and the
mutant copies' builds. The three-core models build in 6.2 minutes and run
in 1.8. Their C++ stays at ``-O1``, because ``-O0`` made the core model run
seven to nine times longer in earlier trials, which would cost more than
the whole build.

How the models are built
^^^^^^^^^^^^^^^^^^^^^^^^

Every Verilator model is built once, in its own folder, with Verilator's
default output grouping and without a compiler cache. The grouping and the
cache (``--output-groups 0`` and ``build/ccache``) were there only so that a
mutant copy could reuse the objects of the tree's build, and a single build
gains nothing from either.

Verilator's run-time library (``verilated.cpp`` and the threads, timing,
random, coverage and covergroup files) is compiled once into
``build/verilated/libverilated.a`` and linked into every model through
``VERILATOR_CXX``. Before, each model folder compiled its own copy, about
20 s of CPU per model and 22 models in ``make ci``. The library is built by
Verilator's own ``verilated.mk`` with the defines that every ``--binary``
model shares (timing on, tracing off, ``VL_TIME_CONTEXT``). None of the
library's sources reads the coverage define, so the one library serves the
coverage models too.

The fast code of a model is compiled at ``OPT_FAST=-O1`` (``VERILATOR_CXX``)
instead of Verilator's ``-Os``, and the slow code stays at ``-O0``. The
privilege-unit testbench and the test-program generator are compiled at
``-O0`` (``VERILATOR_CXX_UNOPTIMIZED``), because their builds save more CPU
there than their runs lose. The pipeline testbench keeps its assembler and
ISA model in classes, which Verilator compiles once instead of inlining them
at every call (testbench document, "Unit testbenches"), so it builds in about
110 s of CPU at ``-O1`` and stays there: at ``-O0`` its build saves 40 s and
every run loses 25 s, and the mutant rows run it several times. For the LSU late-mark
queue and the PMP testbench ``-O0`` saved 9 s at most, about what their runs
then lost, and the other unit testbenches run for several seconds, so they
stay at ``-O1`` (see the measurements below).

The cover check of each top-level run and the image conversion of each
program are short Python scripts. They start the interpreter itself
(``MLN_PYTHON``, from ``sys.executable``) with ``-S``, because on the
development machine ``python3`` is a version-manager wrapper and the site
packages load on every start, about 0.25 s of CPU each time. The suite's 620
runs and about 290 image conversions started it that often.

Measurements of the levers
^^^^^^^^^^^^^^^^^^^^^^^^^^

The figures were taken on the shared 8-core development machine, with a
load average of 25 to 37 from other work, and CPU time (user plus system) is
inflated under that load. The integer-unit testbench, whose flags did not
change, took 26.7 s in the profiled ``make ci`` and 44.2 s in the later
build, so figures are compared only where they were taken side by side.

.. list-table:: C++ build levers, CPU seconds of one model build
   :header-rows: 1
   :widths: 46 18 18 18

   * - Model and lever
     - Before
     - After
     - Side by side
   * - Pipeline testbench, one unit per output file against default grouping,
       both without a cache
     - 476.8
     - 473.1
     - yes
   * - Large testbench model, ``--output-groups 0`` and an empty cache
       against default grouping and no cache (``make build/tb/large/Vmln_tb_top``)
     - 318.3
     - 249.6
     - no
   * - Small testbench model, empty cache against no cache
     - 235.5
     - 237.8
     - no
   * - LSU late-mark testbench, own run-time library against the shared one
     - 22.2
     - 4.5
     - no
   * - Test-program generator, ``-Os`` and its own library against ``-O0``
       and the shared one (``make build/gen/obj/mln_gen_top``)
     - 58.7
     - 13.6
     - no
   * - Run-time library, once (``make build/verilated/libverilated.a``)
     - about 20 in each model
     - 35.0
     - no

Before its assembler moved into classes, the pipeline testbench was the most
expensive unit build, and 180 s of its CPU was the Verilator front end alone,
which neither grouping nor the C++ level touches. One C++ compile of each run-time file took 11.6 s for
``verilated.cpp``, 4.6 s for threads, 3.0 s for timing, 7.5 s for random and
4.6 s for coverage (``-Os``), so a plain unit testbench saved about 19 s and
the core models, with coverage, about 24 s.

.. list-table:: ``-O0`` against ``-O1`` for the fast code, CPU seconds
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Model
     - Build at -O1
     - Build at -O0
     - CI runs at -O1
     - CI runs at -O0
   * - LSU late-mark queue
     - 22.2
     - 23.2
     - 0.0
     - 0.0
   * - PMP
     - 64.5
     - 55.4
     - 0.5
     - 6.5
   * - Privilege unit
     - 112.7
     - 67.8
     - 0.2
     - 0.3
   * - Pipeline testbench
     - 451.9
     - 267.5
     - 2.9
     - 24.7

The ``-O0`` builds kept their own run-time library. The generator's 47 runs
of the suite's inputs took 0.4 s of CPU in all at ``-Os``.

Earlier trials found that ``-O0`` made the core model run seven to nine
times longer, and ``-O2`` took about twice the compile CPU of ``-O1`` for
about 4 percent in simulation, so the core models stay at ``-O1``. At ``-O1``
the large model compiles in three quarters of the CPU of ``-Os`` and runs 5
to 10 percent faster (``c_checksum``, 182,087 cycles under the exclusive
policy, took 27.2 s at ``-Os`` against 25.8 s at ``-O1``).

A ``perf`` profile of ``c_checksum`` on the large model puts nearly all of
the time in the design's evaluation functions and 6 percent in Verilator's
assertion-control queries. Random X assignments (``--x-assign unique``) do
not show up, and ``--timing`` and ``--coverage-user`` are needed by the
testbench and its cover points, so they were not timed apart. The large
model simulates about 6,500 cycles per second of CPU.

Three-core models
^^^^^^^^^^^^^^^^^

The two three-core models take most of the CPU of ``mc-suite-inputs``, and
their programs (nine small images) almost none. Verilator does not inline
``mln_core`` into the three-core top, but it still writes the core's
evaluation code once per instance (64, 56 and 56 functions for cores 0, 1
and 2), so the core's class is 66.5 MB of C++ against 27 MB for the whole
single-core testbench model. Of one large three-core build, Verilator's own
work takes 28 s of CPU and the C++ compile 154 s (measured alone on a quiet
machine). The copies per instance do not come from the constant hart IDs:
with the hart ID driven from a variable set at time 0, Verilator wrote the
same 131 files and 70 MB of C++.

Building ``mln_core`` as a hierarchical block (``hier_block`` in a
configuration file and ``--hierarchical``), so that its C++ is compiled once
and instantiated three times, fails in Verilator 5.052 with "Unsupported:
--lib-create with --timing and delays". Verilator gives the block's own
build every source of the model, the testbench package included, and the
package's classes wait on delays. A two-module example with one timed
class in a package fails the same way, and passes without it. The
hierarchical build needs either a Verilator that accepts this or a
testbench whose timed code is not in package scope, and neither was done
here. The same build of revision 549436d still fails with that message. The two models differ in their build parameter, so neither can stand
in for the other.

Suite and programs
^^^^^^^^^^^^^^^^^^

A sample of 127 of the large-build suite runs (every fourth) took 413 s of
CPU at ``-O1``: 3.3 s on average, with ``kernel_dram_loads`` under
speculation off (63 s, a run of ``target-mlp``), ``mem_writeback_256k`` (25 s)
and ``mem_1`` (12 s) the longest. The median run of the profiled ``make ci``
took 1.47 s and a tenth of the runs took less than 0.63 s, so the 0.25 s of
each cover check was a sixth of a typical run. The suite's runs are listed
longest first, so that ``make -j`` does not end on one of them.

We looked for duplicated runs in the suite by comparing every run's model
and plusargs, seeds left out, and found none, so no run was cut. Nothing
moved out of CI.

The suite's programs and references (``tb-suite-inputs``) took 386 s
of CPU in one measured build: QEMU and the conversion of its log 196 s over
163 references, the Python starts of the image conversions 77 s, the
generator's build 59 s, and the compiles 11 s. The QEMU reference script
starts its converter through the wrapper as well (about 40 s of the 196),
which is outside the files changed here. The mutant rows make the QEMU
references of their twelve programs again in ``build/mutants/sw``, although
the suite makes the same files in ``build/sw`` in the same run.

Parts of ``make ci``
^^^^^^^^^^^^^^^^^^^^

The figures before come from a profiling run of ``make -j8 -k ci`` of
revision f504820 on a fresh clone with an empty HOME and an empty compiler
cache, which recorded the CPU time of each top-level recipe, while two
layouts and a whole-core synthesis shared the machine. It took 2,936 s of
wall time and 174.6 minutes of CPU (162.9 user, 11.7 system). ``tb-suite``
gave 593 passed, 0 failed and 35 listed known failures, ``mc-suite`` 23
passed, and the unit tests, lint and elab passed. The figures after were
measured part by part with the same per-recipe record on the changed tree,
under a heavier load (the integer-unit testbench, unchanged, took 1.66 times
its earlier CPU), and a whole ``make ci`` was not run, so the total after is
not given.

.. list-table:: CPU time of the parts of ``make ci`` (user plus system, minutes)
   :header-rows: 1
   :widths: 40 30 15 15

   * - Part
     - Make target
     - Before
     - After
   * - Verilator run-time library, once
     - ``make build/verilated/libverilated.a``
     - in every model
     - 0.6
   * - Large testbench model
     - ``make build/tb/large/Vmln_tb_top``
     - 5.3
     - 4.2
   * - Small testbench model
     - ``make build/tb/small/Vmln_tb_top``
     - 3.9
     - 4.0
   * - Pipeline testbench
     - ``make unit-pipe``
     - 7.1
     - 4.1
   * - Decode, fetch, FPU, integer-unit, LSU and MMU testbenches
       (11 models)
     - ``make test``
     - 11.3
     - 12.9
   * - Privilege-unit testbench
     - ``make unit-priv``
     - 1.4
     - 0.8
   * - RAM, speculation-control and bus self-test testbenches, and the RAM
       shapes
     - ``make test``
     - 3.6
     - 3.5
   * - Test-program generator
     - ``make build/gen/obj/mln_gen_top``
     - 1.0
     - 0.2
   * - Suite programs and their QEMU references
     - ``make tb-suite-inputs``
     - 5.7
     - not run
   * - Suite runs, 621
     - ``make tb-suite``
     - 28.0
     - not run
   * - Three-core models, both builds, and their programs
     - ``make mc-suite-inputs``
     - 15.8
     - 16.2
   * - Multi-core runs
     - ``make mc-suite``
     - 3.5
     - 3.2
   * - Mutant rows, 49 rows before and 93 after, with their copies' builds
       and tests
     - ``make mutants``
     - 76.4
     - 37.7 (``.ci/run`` of revision 2272ede)
   * - Elaboration, lint and the formal proofs
     - ``make elab lint formal``
     - 2.9, 0.7 and 4.1
     - not changed

The large and small models and the unit testbenches after were built with
their own copy of the run-time library, before it was shared, and the
pipeline and privilege-unit testbenches and the three-core models with the
shared one. ``make
unit-pipe`` passed on its ``-O0`` build, with a run of 27.7 s, and ``make
unit-priv`` passed with a run of 0.2 s. ``make mc-suite`` gave 23 passed and
0 failed. The whole suite was not run on the changed tree.

Because the figures after carry the heavier load, we reckon the effect of
the changes from the savings measured side by side or per unit of work, and
take them from the 98.2 minutes that ``make ci`` spent outside the mutant
rows before:

.. list-table:: Savings against the profiled run, CPU minutes
   :header-rows: 1
   :widths: 70 30

   * - Change
     - Saving
   * - One run-time library for 22 models, against about 19 s in each (plus
       7.5 s in the three with randomization and 7.6 s in the two with
       coverage), less the 35 s of the library
     - 7.1
   * - The per-run scripts on the interpreter with ``-S``: 621 cover checks
       and about 290 image conversions at 0.25 s
     - 3.8
   * - The large model without ``--output-groups 0`` and the empty cache
     - 1.1
   * - The generator at ``-O0``, apart from its library
     - 0.3
   * - The privilege-unit testbench at ``-O0``: 45 s of build, and its run
       stays under 0.3 s
     - 0.7

This leaves about 82 minutes for everything but the mutant rows, so
``make ci`` meets the budget of 100 if the mutant rows take less than 18
minutes. Coverage in the CI models (about 18 minutes, section "Cost") would
leave no room for the mutant rows. The changes that would cut more,
none of them built yet:

* The three-core models built with the core as a hierarchical block, once a
  Verilator accepts a timed testbench package there (see "Three-core
  models").
* The QEMU reference script started on the interpreter itself as well, about
  40 s.
* The mutant rows' programs taken from the suite's own ``build/sw`` instead
  of a second QEMU run.

Coverage
--------

``make coverage`` reads the coverage databases that the runs of ``make test``
write and checks them against the requirement: 90% of the lines and 90% of
the branches of ``rtl/``, and every cover point of the table below reached
its minimum. It builds and runs nothing itself, so it must follow
``make test COVERAGE=1`` in the same tree. It is not a part of ``make ci``,
because line coverage in the CI models would add about 18 minutes of CPU
(see "Cost" below), which the CI time cannot take yet.

With ``COVERAGE=1`` every model that ``make test`` builds from ``rtl/`` carries
``--coverage-line --coverage-user`` and ``dv/cov/coverage.vlt``: the core
models of the suite (large and small build) and the unit testbenches of
decode, the integer units, fetch, the FPU, the LSU, the MMU and PMP, the
pipeline, the privilege unit, the RAM wrappers and speculation control. The
configuration file turns coverage off for ``dv/``, so that only the RTL is
counted, and waives ``UNOPTFLAT`` in ``rtl/``, because a coverage counter in
an ``always_comb`` block stops Verilator from splitting it, and blocks that
feed each other are then reported as loops (the plain build has no such
warning). A suite run writes ``RUN.cover`` next to its log, as before, and a
unit-test run writes ``build/coverage/unit/NAME.dat``. Without
``COVERAGE=1`` the same models are built without line coverage, as in CI and
in the mutant rows.

What is counted
~~~~~~~~~~~~~~~

Verilator 5.052 places these points with ``--coverage-line``:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Kind in the database
     - Type
     - Placed on
   * - ``block``
     - ``line``
     - the statements of a process or continuous assignment that run
       whenever it is evaluated
   * - ``if``, ``elsif``, ``else``
     - ``line``
     - each arm of an ``if`` that has an ``else``, with the lines of its
       statements
   * - ``case``
     - ``line``
     - each case item, ``default`` included
   * - ``if``, ``else``
     - ``branch``
     - both outcomes of an ``if`` without an ``else``; the ``else`` point has
       no statement lines
   * - ``cond_then``, ``cond_else``
     - ``branch``
     - both sides of a ``?:``

Points are kept per module and set of parameters. The instances of one such
module share their points (the hierarchy in the key names them with
``[*]``), and a module placed with other parameters, in another model or in
a unit testbench has points of its own. ``verilator_coverage --write-info`` turns the points into lcov records:
one ``DA`` record per source line that a point's statements cover, with the
highest count of those points, and ``BRDA`` records only for source lines on
which two or more points start. An ``if`` whose arms start on different lines
and every case item therefore have no ``BRDA`` record, so the lcov branch
records are not a list of the branches, and we do not use them.

We measure as follows, after dropping every point outside ``rtl/`` and every
excluded point:

* A line is a source line of ``rtl/`` with a ``DA`` record in the lcov file
  of the merged databases. It is covered when its count is above zero.
* A branch is one arm of a decision: a point of kind ``if``, ``elsif``,
  ``else``, ``case``, ``cond_then`` or ``cond_else``, of either type. Arms of
  the same source position are added over every copy, both builds and the
  unit tests. A branch is covered when the sum is above zero. ``block`` points count only
  towards lines.

``verilator_coverage --write`` merges the databases of both builds and of the
unit tests into ``build/coverage/report/merged.dat``, and ``dv/cov/coverage.py``
filters it, writes ``build/coverage/report/rtl.info`` with the tool and
counts. ``build/coverage/report/files.txt`` lists the files by the number of
lines not hit. A database that is missing, unreadable, or older than the newest
RTL source, the configuration file or a cover module fails the target. A
suite run writes its database only when it reaches its verdict ``PASS``, so
a missing one is reported and left out only for a run listed in
``dv/tb/known_failures.txt`` whose ``FAIL`` line matches its line there and
whose log has no ``PASS`` verdict. A run listed for a missed cover point must
have written its database.

The databases come from every suite run and these unit-test runs: seed 1 of
``unit-decode``, ``unit-fu``, ``unit-priv``, ``unit-pipe`` and both parts of
``unit-mmu``, both seeds of ``unit-ram``, the three parts of ``unit-lsu``,
the four runs of ``unit-fetch``, the two runs of ``fpu-rtl``, and the seed
and deep runs of ``unit-spec`` on both builds. The full runs of ``unit-spec``,
which are judged against the known failures, ``tb-selftest`` (no RTL),
``mc-suite`` and the mutant rows are not counted.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.tsv`` holds every exclusion, one a row: the file, the
text of the first source line of the point (or ``*``), the kind of point (or
``*``) and the reason. Rows are matched by text rather than line number, so
that they survive edits above them, and a row that matches no point fails the
target. Only three reasons are accepted: unreachable by construction, a
parameter value that neither build uses, and code that only feeds
assertions.

Cover points
~~~~~~~~~~~~

The cover points below are ``cover property`` statements, counted by
``--coverage-user`` in the databases of the suite. Those that the RTL already
states are used as they are. The others sit in bind modules of the testbench
(``dv/tb/mln_tb_cover_*.sv``), which the core models include and the RTL does
not: speculation control (``mln_spec``), the W decision
(``mln_issue_retire``), the issue select (``mln_issue_select``), the integer
register state (``mln_regstate_int``) and the LSU pipeline
(``mln_lsu_pipe``). ``dv/cov/cover_points.tsv`` gives each point its minimum
and the runs whose databases count, by a pattern on the run name, so that a
case is reached in the build and policy it names. Hits of every instance are
added up. A point that no counted database holds, or that stays below its
minimum, fails ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 30 24 18 28

   * - Cover point
     - Case
     - Runs counted
     - Hits (minimum)
   * - ``cover_deferred_mispredict_two_epochs``
     - Deferred branch mispredicts after the second checkpoint is taken
     - ``*.large.*.cover``
     - 509 (1)
   * - ``cover_overflow_scout_load_fault``
     - DQ overflow into scout, where a load faults and does not trap
     - ``*.cover``
     - 0 (1)
   * - ``cover_snoop_fail_reexecute``
     - Snoop hits a speculatively read line during replay
     - ``*.cover``
     - 2157 (1)
   * - ``cover_irq_arrives_reexecute``
     - Interrupt arrives in re-execute mode
     - ``*.cover``
     - 29 (1)
   * - ``cover_irq_fail_reexecute``
     - Interrupt arrives in re-execute mode, and fails every epoch
     - ``*.cover``
     - 27 (1)
   * - ``cover_ahead_page_fault_deferred``
     - Sv39 page fault found by the ahead thread
     - ``*.cover``
     - 36 (1)
   * - ``cover_poisoned_page_fault_fails``
     - Sv39 page fault found by the ahead thread, poisoned entry at the DQ head
     - ``*.cover``
     - 29 (1)
   * - ``cover_commit_held_inflight_na``
     - Review O1
     - ``*.simultaneous.*.cover``
     - 80 (1)
   * - ``cover_take_arf_older_write``
     - Review O2, pair take
     - ``*.cover``
     - 1944 (1)
   * - ``cover_take_after_jalr_link``
     - Review O2, deferred jalr link
     - ``*.large.*.cover``
     - 35 (1)
   * - ``cover_take_cpf_merge``
     - Review O2, replay merge at the CPF take
     - ``*.large.simultaneous.*.cover``
     - 0 (0)
   * - ``cover_alias_inflight_load``
     - Review O3
     - ``*.simultaneous.*.cover``
     - 0 (1)
   * - ``cover_restore_cpf_after_merge``
     - Review L5
     - ``*.large.*.cover``
     - 33 (1)
   * - ``cover_kill_younger_store``
     - Review T1
     - ``*.cover``
     - 866 (1)
   * - ``cover_kill_branch_e1``
     - Review T1
     - ``*.cover``
     - 3512 (1)
   * - ``cover_kill_stalled``
     - Review T1
     - ``*.off.*.cover``
     - 46 (1)
   * - ``cover_shadow_io_w``
     - Review T2
     - ``*.cover``
     - 96 (1)
   * - ``cover_take_rewinds_replay``
     - Review T3
     - ``*.large.simultaneous.*.cover``
     - 12 (1)
   * - ``cover_young_fail_head_buffered``
     - Review T4
     - ``*.large.*.cover``
     - 24 (1)
   * - ``cover_take_after_fma``
     - Review S1
     - ``*.cover``
     - 237 (1)
   * - ``cover_kill_divide_younger``
     - Review S2
     - ``*.cover``
     - 48 (1)
   * - ``cover_kill_poisoned_e1``
     - Review S3
     - ``*.cover``
     - 0 (1)
   * - ``cover_commit_w_store``
     - Review S4
     - ``*.cover``
     - 5 (1)
   * - ``cover_commit_then_lsu_fail``
     - Review S5
     - ``*.cover``
     - 0 (1)
   * - ``cover_commit_meets_request``
     - Review S5 and S8
     - ``*.cover``
     - 224 (1)
   * - ``cover_kill_and_flush``
     - Review S9
     - ``*.cover``
     - 114 (1)
   * - ``cover_shadow_late_failed_epoch``
     - Review S10
     - ``*.cover``
     - 4 (1)
   * - ``cover_shadow_store_e3``
     - Flush program flush_shadow_store
     - ``*.cover``
     - 123 (1)
   * - ``cover_shadow_load_mark_e2``
     - Flush program flush_shadow_load
     - ``*.cover``
     - 2 (1)
   * - ``cover_shadow_branch_e1``
     - Flush program flush_shadow_branch
     - ``*.cover``
     - 84 (1)
   * - ``cover_shadow_csr_write_w``
     - Flush program flush_shadow_csr
     - ``*.cover``
     - 37 (1)
   * - ``cover_shadow_defer_pair_w``
     - Flush program flush_shadow_defer_pair
     - ``*.cover``
     - 203 (1)
   * - ``cover_commit_meets_fail``
     - Flush program flush_commit_fail
     - ``*.cover``
     - 339 (1)
   * - ``cover_shadow_lsu_fail``
     - Flush program flush_double_fail
     - ``*.cover``
     - 72 (1)
   * - ``cover_fail_older_after_younger``
     - Flush program flush_double_fail
     - ``*.large.*.cover``
     - 0 (1)
   * - ``cover_fail_younger_after_older``
     - Flush program flush_double_fail
     - ``*.large.*.cover``
     - 0 (1)
   * - ``cover_shadow_snoop``
     - Flush program flush_shadow_bus
     - ``*.cover``
     - 100 (1)
   * - ``cover_shadow_fill``
     - Flush program flush_shadow_bus
     - ``*.cover``
     - 593 (1)
   * - ``cover_shadow_interrupt``
     - Flush program flush_shadow_irq
     - ``*.cover``
     - 400 (1)
   * - ``cover_shadow_halt_request``
     - Flush program flush_shadow_halt
     - ``*.cover``
     - 22 (1)

The points not reached are the load fault at W in a scout after a DQ
overflow, the O3 alias found only against a load in flight, S3's kill of a
poisoned op in E1, S5's LSU fail that names an epoch committed the cycle
before, and the two orders of a double fail in ``flush_double_fail`` (known
issues). The hits above are those of the last ``make coverage``. Since then
the reworked ``spec_scout_load_fault`` reaches the load fault in scout in
its fixed-latency runs of both builds, and ``spec_take_replay_gap`` reaches
the four takes on a replayed store, which no entry of
``dv/cov/cover_points.tsv`` counts, in its run under the simultaneous policy. ``cover_take_cpf_merge`` has a minimum of 0, because the case
cannot arise in this pipeline (known issues).

Results
~~~~~~~

``make coverage`` was run on the databases of 310 of the 613 suite runs (216
of the 508 on the large build and 94 of the 105 on the small one, every
``spec_``, ``review_`` and flush program among them, stopped for lack of
time on a shared machine) and of six unit-test runs (``unit-decode``,
``unit-priv``, both parts of ``unit-mmu`` and both runs of ``fpu-rtl``). It
fails, because the other runs of ``make test`` wrote no database and six
cover points stay below their minimum. On the databases that exist,
``dv/cov/coverage.py`` gives these figures, with the three exclusions of
``dv/cov/exclusions.tsv``:

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Figure
     - Result
     - Requirement
     - Make target
   * - Lines of ``rtl/``
     - 97.5% (6,898 of 7,074)
     - at least 90%
     - ``make coverage``
   * - Branches of ``rtl/``
     - 96.2% (2,582 of 2,683)
     - at least 90%
     - ``make coverage``
   * - Cover points at their minimum
     - 35 of 41
     - all
     - ``make coverage``

The files with the most lines not hit are ``mln_priv_trigger`` (34 of 177),
``mln_icache_lookup`` (20 of 146), ``mln_lsu_e3_control`` (19 of 273),
``mln_lsu_park`` (19 of 134), ``mln_itlb`` (13 of 114) and
``mln_issue_retire`` (12 of 226). The trigger and debug programs and most
generated and FP programs were among the runs not made, and the unit tests
of fetch, the LSU, speculation control, the pipeline, the RAM wrappers and
the integer units were not run with coverage.


Cost
~~~~

We measured what coverage would add to ``make ci`` if the models that CI
builds for its tests carried line coverage themselves (``COVERAGE=1``), so
that no second build is made and ``make coverage`` only merges. Line
coverage (``--coverage-line``, which places both the line and the branch
points that ``coverage.py`` reads) is the only addition, because the core
models carry ``--coverage-user`` for the cover points already. The machine
was shared with other work (load average 25 to 37), so only CPU time is
given, and the runs were not made side by side.

.. list-table:: Line coverage in the CI models, CPU seconds
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - Without line coverage
     - With line coverage
     - Ratio
   * - Large testbench model (``make build/tb/large/Vmln_tb_top``), with
       the run-time library compiled in, against linked from
       ``build/verilated``
     - 249.6
     - 305.1
     - 1.22
   * - ``mem_writeback_256k``, exclusive policy, fixed latency
     - 21.9
     - 30.4
     - 1.39
   * - ``kernel_dram_loads``, exclusive policy, fixed latency
     - 17.1
     - 25.6
     - 1.50
   * - ``mem_forward``, simultaneous policy, random latency with snoops
     - 5.8
     - 8.6
     - 1.47
   * - ``ldst_forward``, simultaneous policy, random latency with snoops
     - 0.4
     - 0.9
     - 2.10

The run-time library is about 24 s of the large model's build without
coverage, so line coverage adds about 80 s to that build, a third. Earlier,
with ``--output-groups 0`` and ``-Os``, it had doubled the build (349 s
against 764 s). The runs gave the same results with and without line
coverage. ``make coverage`` itself took 15.6 CPU seconds over 316 databases.

For all of ``make ci`` this comes to about 18 CPU minutes: a third of
the two core builds (about 2.7 minutes), two fifths of the suite's runs
(about 10 minutes of 25), and for the unit testbenches, whose coverage builds
were not measured here, a third of their builds and runs (about 5 minutes).
That is more than the CI time leaves (section "CI time"), so ``make ci`` does
not run ``make coverage`` yet.

Performance targets
-------------------

Each target is read from the hpm counters against the memory model in its
fixed-latency mode (20-cycle L2 hits, 200-cycle DRAM) and printed with the
requirement next to it.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Target
     - Requirement
     - Make target
   * - Four-loads kernel, exclusive policy, cycles relative to speculation
       off
     - at most 0.6
     - ``make target-mlp``
   * - Same kernel, MSHRs busy on average while misses are outstanding
     - at least 6
     - ``make target-mlp``
   * - Dependent add-pair kernel, IPC
     - at least 1.7
     - ``make target-ipc``
   * - Front-end IPC on straight-line code and on a hot loop
     - no figure
     - ``make measure-fetch``
   * - IPC of a loop of FP ops each paired with an integer op, speculation
       off
     - no figure
     - ``make measure-fp-pairs``
   * - Committed stores to a stream of missing lines, cycles per line and
       fills in flight
     - no figure
     - ``make measure-store-stream``
   * - Deferred mispredict to first correct-path fetch
     - at most 10 cycles
     - ``make target-redirect``

Speculation against speculation off
-----------------------------------

``make policy-ratio`` runs every directed program, integer and FP, on the
large build at fixed latency under the three policies and flags a program
where a speculating policy takes more than 1.25 times the cycles of
speculation off (testbench document, section "Policy ratio"). Its last run,
``make -j6 policy-ratio`` on revision 2272ede, finished all 116 programs under
all three policies, flagged none and left no ratio without a figure. The
largest ratios are those of ``mem_error_loads`` (1.073 exclusive, 1.100
simultaneous), whose loads of erroring lines end every epoch they open.
``mem_writeback_256k`` takes 0.778 of the cycles of speculation off under the
exclusive policy and 0.757 under the simultaneous one, now that the second
checkpoint is taken when replay of the only open epoch starts.

.. list-table:: Cycles from reset to the finisher write (``make policy-ratio``)
   :header-rows: 1
   :widths: 34 14 14 10 14 10

   * - Program
     - Off
     - Exclusive
     - Ratio
     - Simultaneous
     - Ratio
   * - ``mem_writeback_256k``
     - 222,009
     - 172,678
     - 0.778
     - 167,978
     - 0.757
   * - ``kernel_dram_loads``
     - 468,573
     - 142,582
     - 0.304
     - 124,325
     - 0.265
   * - ``c_checksum``
     - 181,767
     - 181,781
     - 1.000
     - 181,781
     - 1.000
   * - ``kernel_mispredict``
     - 240,657
     - 48,699
     - 0.202
     - 49,102
     - 0.204
   * - ``mem_forward``
     - 52,884
     - 52,884
     - 1.000
     - 52,884
     - 1.000
   * - ``review_o3_alias_spacing``
     - 44,962
     - 32,850
     - 0.731
     - 32,977
     - 0.733
   * - ``review_o1_commit_inflight``
     - 44,153
     - 31,857
     - 0.722
     - 31,550
     - 0.715
   * - ``review_o2_cpf_merge``
     - 28,615
     - 18,304
     - 0.640
     - 18,475
     - 0.646
   * - ``spec_branch_second_checkpoint``
     - 23,501
     - 5,821
     - 0.248
     - 6,004
     - 0.255
   * - ``pipe_alu_pairs``
     - 21,927
     - 21,927
     - 1.000
     - 21,927
     - 1.000
   * - ``access_fault``
     - 3,812
     - 3,921
     - 1.029
     - 3,933
     - 1.032
   * - ``alu_int``
     - 3,043
     - 3,043
     - 1.000
     - 3,043
     - 1.000
   * - ``alu_word``
     - 2,269
     - 2,269
     - 1.000
     - 2,269
     - 1.000
   * - ``branches``
     - 3,072
     - 3,074
     - 1.001
     - 3,074
     - 1.001
   * - ``calls_deep``
     - 2,943
     - 2,943
     - 1.000
     - 2,943
     - 1.000
   * - ``csr_access``
     - 6,485
     - 6,515
     - 1.005
     - 6,515
     - 1.005
   * - ``dcache_evict_reread``
     - 16,904
     - 8,627
     - 0.510
     - 5,939
     - 0.351
   * - ``dcache_set_conflict``
     - 4,704
     - 4,898
     - 1.041
     - 4,898
     - 1.041
   * - ``dcache_synonym``
     - 9,062
     - 9,065
     - 1.000
     - 9,065
     - 1.000
   * - ``fe_call_recursion``
     - 6,519
     - 6,519
     - 1.000
     - 6,519
     - 1.000
   * - ``fe_indirect_table``
     - 6,991
     - 6,773
     - 0.969
     - 6,774
     - 0.969
   * - ``fe_page_cross``
     - 3,743
     - 3,719
     - 0.994
     - 3,719
     - 0.994
   * - ``fe_rvc_loops``
     - 2,656
     - 2,656
     - 1.000
     - 2,656
     - 1.000
   * - ``fe_smc_alias``
     - 5,984
     - 5,972
     - 0.998
     - 5,972
     - 0.998
   * - ``fe_straddle_fault``
     - 4,933
     - 4,933
     - 1.000
     - 4,933
     - 1.000
   * - ``fence_i_smc``
     - 4,144
     - 4,144
     - 1.000
     - 4,144
     - 1.000
   * - ``fetch_loop``
     - 5,811
     - 5,811
     - 1.000
     - 5,811
     - 1.000
   * - ``fetch_straight``
     - 26,157
     - 26,157
     - 1.000
     - 26,157
     - 1.000
   * - ``flush_commit_fail``
     - 13,296
     - 13,344
     - 1.004
     - 13,344
     - 1.004
   * - ``flush_double_fail``
     - 22,981
     - 5,410
     - 0.235
     - 5,230
     - 0.228
   * - ``flush_shadow_branch``
     - 46,483
     - 46,535
     - 1.001
     - 46,535
     - 1.001
   * - ``flush_shadow_bus``
     - 70,181
     - 70,787
     - 1.009
     - 70,791
     - 1.009
   * - ``flush_shadow_defer_pair``
     - 30,871
     - 8,224
     - 0.266
     - 8,039
     - 0.260
   * - ``flush_shadow_load``
     - 25,453
     - 25,457
     - 1.000
     - 25,457
     - 1.000
   * - ``flush_shadow_store``
     - 37,289
     - 37,700
     - 1.011
     - 37,700
     - 1.011
   * - ``illegal_insn``
     - 5,243
     - 5,249
     - 1.001
     - 5,249
     - 1.001
   * - ``io_uncached``
     - 2,357
     - 2,367
     - 1.004
     - 2,367
     - 1.004
   * - ``irq_clint``
     - 3,126
     - 3,125
     - 1.000
     - 3,125
     - 1.000
   * - ``kernel_dep_add``
     - 10,291
     - 10,291
     - 1.000
     - 10,291
     - 1.000
   * - ``kernel_store_stream``
     - 18,783
     - 18,783
     - 1.000
     - 18,783
     - 1.000
   * - ``ldst_forward``
     - 3,515
     - 3,515
     - 1.000
     - 3,515
     - 1.000
   * - ``lrsc_amo``
     - 3,153
     - 3,153
     - 1.000
     - 3,153
     - 1.000
   * - ``lrsc_snooped``
     - 13,610
     - 13,610
     - 1.000
     - 13,610
     - 1.000
   * - ``mem_ad_update``
     - 5,331
     - 4,805
     - 0.901
     - 4,805
     - 0.901
   * - ``mem_amo_store``
     - 4,038
     - 4,038
     - 1.000
     - 4,038
     - 1.000
   * - ``mem_error_loads``
     - 4,497
     - 4,826
     - 1.073
     - 4,946
     - 1.100
   * - ``mem_io_sizes``
     - 2,730
     - 2,730
     - 1.000
     - 2,730
     - 1.000
   * - ``mem_sfence_forms``
     - 5,245
     - 5,048
     - 0.962
     - 5,048
     - 0.962
   * - ``misaligned_amo``
     - 3,209
     - 3,218
     - 1.003
     - 3,218
     - 1.003
   * - ``muldiv``
     - 2,934
     - 2,934
     - 1.000
     - 2,934
     - 1.000
   * - ``pipe_branch_slots``
     - 5,313
     - 5,313
     - 1.000
     - 5,313
     - 1.000
   * - ``pipe_bypass``
     - 6,884
     - 6,886
     - 1.000
     - 6,887
     - 1.000
   * - ``pipe_irq_stalls``
     - 5,488
     - 5,491
     - 1.001
     - 5,491
     - 1.001
   * - ``pipe_load_use``
     - 12,114
     - 12,009
     - 0.991
     - 12,028
     - 0.993
   * - ``pipe_muldiv_use``
     - 9,371
     - 9,371
     - 1.000
     - 9,371
     - 1.000
   * - ``pipe_pmp_modes``
     - 8,081
     - 7,895
     - 0.977
     - 7,895
     - 0.977
   * - ``pipe_priv_modes``
     - 6,769
     - 6,775
     - 1.001
     - 6,775
     - 1.001
   * - ``pmp``
     - 4,697
     - 4,709
     - 1.003
     - 4,714
     - 1.004
   * - ``review_l1_amo``
     - 7,725
     - 7,724
     - 1.000
     - 7,724
     - 1.000
   * - ``review_l1_clean_page``
     - 11,025
     - 9,102
     - 0.826
     - 9,102
     - 0.826
   * - ``review_l1_csr``
     - 8,029
     - 7,980
     - 0.994
     - 7,980
     - 0.994
   * - ``review_l1_io_load``
     - 7,223
     - 7,305
     - 1.011
     - 7,305
     - 1.011
   * - ``review_l2_io_pointer``
     - 6,860
     - 2,753
     - 0.401
     - 2,746
     - 0.400
   * - ``review_l5_merge_restore``
     - 12,907
     - 5,213
     - 0.404
     - 5,152
     - 0.399
   * - ``review_o2_jalr_link``
     - 9,321
     - 9,521
     - 1.021
     - 9,521
     - 1.021
   * - ``review_o2_pair_take``
     - 9,155
     - 9,152
     - 1.000
     - 9,158
     - 1.000
   * - ``review_o4_divide_pair``
     - 16,454
     - 10,097
     - 0.614
     - 10,098
     - 0.614
   * - ``review_o6_replay_store_load``
     - 19,850
     - 19,986
     - 1.007
     - 19,986
     - 1.007
   * - ``review_s10_late_fail``
     - 20,324
     - 17,111
     - 0.842
     - 17,111
     - 0.842
   * - ``review_s2_divide_kill``
     - 7,599
     - 7,597
     - 1.000
     - 7,597
     - 1.000
   * - ``review_s3_poison_kill``
     - 12,723
     - 5,843
     - 0.459
     - 6,286
     - 0.494
   * - ``review_s5_commit_snoop``
     - 14,331
     - 13,902
     - 0.970
     - 13,902
     - 0.970
   * - ``review_s9_kill_flush``
     - 16,007
     - 12,768
     - 0.798
     - 12,785
     - 0.799
   * - ``review_t1_mispredict_slots``
     - 38,116
     - 18,312
     - 0.480
     - 18,300
     - 0.480
   * - ``review_t2_io_behind_trap``
     - 7,649
     - 7,678
     - 1.004
     - 7,678
     - 1.004
   * - ``review_t3_take_replay``
     - 51,491
     - 32,165
     - 0.625
     - 32,289
     - 0.627
   * - ``review_t4_snoop_young``
     - 17,720
     - 5,722
     - 0.323
     - 5,959
     - 0.336
   * - ``rvc_all``
     - 3,363
     - 3,363
     - 1.000
     - 3,363
     - 1.000
   * - ``smoke``
     - 1,534
     - 1,534
     - 1.000
     - 1,534
     - 1.000
   * - ``spec_ebreak_ahead``
     - 3,474
     - 3,490
     - 1.005
     - 3,490
     - 1.005
   * - ``spec_ecall_ahead``
     - 3,518
     - 3,539
     - 1.006
     - 3,539
     - 1.006
   * - ``spec_fetch_access_ahead``
     - 3,632
     - 3,668
     - 1.010
     - 3,668
     - 1.010
   * - ``spec_fetch_page_ahead``
     - 4,283
     - 4,334
     - 1.012
     - 4,334
     - 1.012
   * - ``spec_illegal_ahead``
     - 3,475
     - 3,492
     - 1.005
     - 3,492
     - 1.005
   * - ``spec_illegal_ecall_ahead``
     - 3,877
     - 3,902
     - 1.006
     - 3,902
     - 1.006
   * - ``spec_late_marks_three``
     - 7,812
     - 7,361
     - 0.942
     - 7,361
     - 0.942
   * - ``spec_page_fault_ahead``
     - 4,083
     - 4,017
     - 0.984
     - 4,029
     - 0.987
   * - ``spec_r13_two_hits``
     - 7,772
     - 7,747
     - 0.997
     - 7,747
     - 0.997
   * - ``spec_scout_load_fault``
     - 6,832
     - 6,292
     - 0.921
     - 6,809
     - 0.997
   * - ``spec_snoop_replay``
     - 12,673
     - 4,010
     - 0.316
     - 4,072
     - 0.321
   * - ``spec_take_replay_store``
     - 672,082
     - 363,712
     - 0.541
     - 352,682
     - 0.525
   * - ``trap_deleg``
     - 4,204
     - 4,223
     - 1.005
     - 4,223
     - 1.005
   * - ``vm_sv39``
     - 6,259
     - 6,052
     - 0.967
     - 6,067
     - 0.969
   * - ``fp_bypass_chain``
     - 5,435
     - 5,449
     - 1.003
     - 5,457
     - 1.004
   * - ``fp_commit_inflight``
     - 48,846
     - 31,476
     - 0.644
     - 29,499
     - 0.604
   * - ``fp_convert``
     - 5,409
     - 5,409
     - 1.000
     - 5,409
     - 1.000
   * - ``fp_dependent_latency``
     - 61,656
     - 61,656
     - 1.000
     - 61,656
     - 1.000
   * - ``fp_divide_flags_sweep``
     - 65,676
     - 46,130
     - 0.702
     - 46,325
     - 0.705
   * - ``fp_divide_miss``
     - 3,605
     - 2,967
     - 0.823
     - 3,357
     - 0.931
   * - ``fp_divsqrt``
     - 4,452
     - 4,452
     - 1.000
     - 4,452
     - 1.000
   * - ``fp_divsqrt_fail``
     - 33,655
     - 28,104
     - 0.835
     - 27,940
     - 0.830
   * - ``fp_epoch_dirty``
     - 12,335
     - 12,388
     - 1.004
     - 12,388
     - 1.004
   * - ``fp_epoch_flags``
     - 31,184
     - 27,239
     - 0.873
     - 27,137
     - 0.870
   * - ``fp_flags_frm``
     - 3,462
     - 3,478
     - 1.005
     - 3,478
     - 1.005
   * - ``fp_fma_chain``
     - 3,016
     - 3,016
     - 1.000
     - 3,013
     - 0.999
   * - ``fp_frm_dynamic``
     - 10,742
     - 10,765
     - 1.002
     - 10,765
     - 1.002
   * - ``fp_int_pairs``
     - 5,225
     - 5,225
     - 1.000
     - 5,225
     - 1.000
   * - ``fp_load_miss_fma``
     - 83,106
     - 70,495
     - 0.848
     - 69,760
     - 0.839
   * - ``review_o4_fp_pair``
     - 24,342
     - 19,034
     - 0.782
     - 19,038
     - 0.782
   * - ``review_s1_fma_take``
     - 16,686
     - 16,763
     - 1.005
     - 16,763
     - 1.005
   * - ``review_s1_fma_trap``
     - 4,922
     - 5,062
     - 1.028
     - 5,116
     - 1.039
   * - ``review_s2_fdiv_kill``
     - 4,144
     - 4,144
     - 1.000
     - 4,144
     - 1.000
   * - ``review_s4_commit_store``
     - 51,100
     - 33,296
     - 0.652
     - 33,396
     - 0.654
   * - ``spec_alias_pointer_store``
     - 5,979
     - 6,016
     - 1.006
     - 6,031
     - 1.009
   * - ``spec_late_queue_full``
     - 10,252
     - 9,692
     - 0.945
     - 9,686
     - 0.945
   * - ``spec_take_replay_gap``
     - 92,024
     - 43,739
     - 0.475
     - 43,427
     - 0.472
