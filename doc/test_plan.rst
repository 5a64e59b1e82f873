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
       ``sfence.vma``; A/D updates
     - each page-fault condition; walk-cache hit; ASID flush keeping global
       pages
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
     - every directed and generated program under speculation off, the
       exclusive and the simultaneous policy (small build: off and exclusive),
       set through the policy stub and compared with the same reference, in
       ``make tb-sweep``; the CI suite runs every directed and FP program
       under the exclusive and the simultaneous policy
     - ``mlnspec`` read back as written in every run
   * - Speculation
     - the ``defer`` and ``serial`` generator profiles; the ``spec_`` programs
       for the corner cases of the requirements; the ``review_`` programs for
       the speculation rows of the design review, with forced fails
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
       drain and write-back with committed stores under every policy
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
       their epoch), ``review_o4_fp_pair`` and the ``fp`` profile, each under
       every policy, some with forced fails; ``measure-fp-pairs`` for pairing
     - FP load miss taking a checkpoint; FP op deferred and replayed; NA FP
       operand at issue; FP op paired with an integer op; divide result
       written after younger instructions retire; divide in flight at a
       checkpoint, at a fail and at a miss; flags and FS Dirty added at a
       commit and dropped at a fail
   * - Speculation (planned)
     - every program under the exclusive and simultaneous policies; the
       corner cases of the requirements
     - each mode; each fail cause; checkpoint take in each slot
   * - Debug mode
     - the ``debug_`` programs with the testbench's debug module (testbench
       document, section "Debug module"): halts during cold misses, during
       re-execution and during a cold page walk, with the latency of every
       requested halt measured; steps through a loop, a trap, an ``ecall``
       and a pending interrupt; ``ebreak`` in each mode; ``stopcount``;
       snoops and drains while halted; debug CSR protection; a halt request
       against an ``ebreak``, a trigger and a step; ``mret`` and ``sret`` in
       debug mode
     - halt request in each mode of the mode machine; every ``dcsr.cause``;
       halt request against ``ebreak``, trigger and step, and step against
       ``ebreak`` and trigger; step over a trap; exception in the program
       buffer; halt latency at most 512 cycles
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

Runs
----

``make ci`` runs lint, test, elab and mutants. In ``make test`` the top-level
suite is a fixed-seed CI set: every directed and FP program runs on the large
build under the exclusive and the simultaneous policy, and the bus modes,
self-checking programs and target kernels run as listed in the testbench
document (section "Suite"), some of them on the small build. The directed
and FP programs under speculation off and on the small build, and the other
bus modes and seeds, run in ``make tb-sweep`` outside CI. Every run that left
the suite is a sweep run of the same name, so no check was dropped. The last
``make tb-sweep`` passed all 2,165 runs it then had; the 71 sweep runs
added since (the new debug, trigger and FP programs) have passed in
their designers' runs but the whole sweep has not been run again.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Programs
     - ``tb-suite``
     - ``tb-sweep``
     - Configurations in the sweep
   * - 73 directed programs
     - 162
     - 949
     - large: 3 policies x 3 bus modes; small: 2 policies x 2 bus modes
   * - 45 generated programs (9 profiles, seeds 1 to 5)
     - 108
     - 585
     - as for directed programs
   * - Aimed snoops, device-read counts, reset, slow writes, bus modes
     - 65
     - 125
     - every policy of both builds
   * - Self-checking programs
     - 13
     - 20
     - every policy of both builds
   * - Kernel runs and target results
     - 11
     - 0
     - the targets run in the suite only
   * - 16 FP programs and 8 generated ``fp`` seeds, with 3 programs also
       under forced fails, the FP pair and chain measurements and the
       dependent multiply-add check
     - 50
     - 327
     - as for directed programs, and forced fails under every policy of both
       builds; ``make tb-fp`` runs the same 327 alone
   * - 18 debug programs with the debug module
     - 16
     - 180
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
   * - Total
     - 430
     - 2,236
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
   * - ``unit-lsu``, ``unit-mmu``, ``unit-ram``
     - yes
     - 2 each
     - both builds; PMP and MMU; seeds 1 and 2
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
     - 430
     - the CI set above, with the four target results
   * - ``mc-suite``
     - yes
     - 23
     - three programs under every policy of both builds, ``mc_lock`` at fixed
       latency under the exclusive policy, two snoop runs,
       five injected faults
   * - ``mutants``
     - yes
     - 51
     - every row of the mutant table
   * - ``tb-sweep``
     - no
     - 2,236
     - the sweep above
   * - ``tb-regress``
     - no
     - 749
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

``make ci`` runs with ``make -j8`` on the 8-core CI machine and aims at about
ten minutes. The models that the most runs wait for start first, then the
mutant rows, and the short top-level runs fill the slots at the end. Before
the suite was cut to its CI set, ``make -j8 ci`` took 1,887 s. The last
``.ci/run`` on a fresh clone with an empty HOME before the mutant builds were
changed took 1,921 s of wall time and 232 minutes of user CPU, so the run is
bound by CPU and not by the number of slots. Most of that CPU went to
Verilator builds, one full model per mutant row.

Mutant builds
^^^^^^^^^^^^^

We measured single rows on a fresh clone with
``make build/mutants/results/ID.result``, one or two rows at a time and two
compile jobs per build. The machine was shared, with a load average of 25 to 39 from
other work (the core model alone took 870 s of wall time for 319 s of CPU),
so the wall times are far above those of an idle machine, and only the rows
of the table can be compared with each other.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15 15

   * - Row and setup
     - Build (s)
     - Test (s)
     - CPU (s)
   * - M51 (``mutant-spec``, core model), as before
     - 436
     - 105
     - not taken
   * - M51 with ``-O0`` in effect
     - 312
     - more than 960
     - not taken
   * - M51 after an unmutated build of the core model (477 s) filled the
       cache
     - 77
     - 44
     - 467 with the warm-up
   * - M52 (``mutant-spec``) with the cache filled
     - 153
     - 3
     - 105
   * - M01 (``unit-fetch``), as before
     - 410
     - 9
     - not taken
   * - M01 with ``-O0`` in effect, files not grouped, cache empty
     - 313
     - 66
     - 125
   * - M05 (``unit-fetch``), files not grouped, cache empty
     - 420
     - 9
     - 155
   * - M53, M55, M56, M57 and M58 (``mutant-debug``) with the core model
       in the cache, two rows at a time
     - 57 to 219
     - 1 to 25
     - 61 to 112
   * - M54 (``mutant-debug``) with the core model in the cache
     - 605
     - 2
     - 405
   * - M32 (``mutant-mlp``) with the core model in the cache
     - 141
     - 254
     - 169

The old runner set ``OPT_FAST``, ``OPT_SLOW`` and ``OPT_GLOBAL`` to ``-O0``
in the environment, but Verilator's makefile assigns them itself, so the
mutant models were built with Verilator's default optimization all along.
With ``-O0`` in effect a build was about a quarter shorter, but the tests ran
seven times longer (``unit-fetch``) and more than nine times longer (the
first program of ``mutant-spec`` alone took 72 s of CPU), so the models keep
the default. A row now takes its objects from the compiler cache that an
unmutated build of its model filled (mutants document). Verilating the core
model took 28 s to 88 s of wall time in these runs, and the cache cannot
save that part. We did not try fewer Verilator threads per build, because
the run is bound by CPU.

Parts of ``make ci``
^^^^^^^^^^^^^^^^^^^^

Each part was measured alone on a fresh clone with two jobs under the same
load, except where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 45 25 15 15

   * - Part
     - Make target
     - Wall (s)
     - CPU (s)
   * - Testbench model of the large build
     - ``make build/tb/large/Vmln_tb_top``
     - 870
     - 319
   * - Debug mutant test on the unmutated core
     - ``make mutant-debug``
     - 69
     - 29
   * - Four-loads mutant test on the unmutated core
     - ``make mutant-mlp``
     - 194
     - 71

A whole ``make -j4 mutants`` on a fresh clone with an empty cache took 2,564 s
of wall time and 6,804 s of CPU (user plus system), while the load average
from other work fell from about 25 to 8. All 52 rows were run: 51 were
killed, and M39 survived and is waived, so the target passed. The rows spent
11,140 s building and 1,350 s testing in all, counted per row in wall time,
and the warm-up builds of the nine models came on top. No whole run of the
old ``make mutants`` was timed, so there is no figure to set against this
one. An earlier attempt at the same run was stopped after 22 minutes, under
a load average near 40, when the warm-up build of the core model had
compiled only 13 of its 65 files. The CI time of the whole ``.ci/run`` after
the change, on a fresh clone with an empty HOME and an empty cache, took
1,598 s of wall time and 189 minutes of user CPU (``.ci/run``), with all 52
rows run (51 killed, M39 survived and waived), ``tb-suite`` 430 passed and
``mc-suite`` 23 passed. The next run, after the BIU's fill buffers became one
module, took 1,734 s and 204 minutes of user CPU with the same results.

The suite was not timed again. A run of ``make -j2 tb-suite`` was started and
stopped while it still built its models, to leave the machine to the mutant
run, and the suite itself is unchanged.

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
   * - Deferred mispredict to first correct-path fetch
     - at most 10 cycles
     - ``make target-redirect``
