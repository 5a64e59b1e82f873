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
       set through the policy stub and compared with the same reference
     - ``mlnspec`` read back as written in every run
   * - Speculation
     - the ``defer`` and ``serial`` generator profiles; the ``spec_`` programs
       for the corner cases of the requirements; the ``review_`` programs for
       the speculation rows of the design review, with forced fails
     - each mode; each fail cause; checkpoint take in each slot; scout entry;
       a snoop during replay; an interrupt during re-execution
   * - Committed state only
     - scoreboard holding records per epoch; bus checker matching every
       drain and write-back with committed stores under every policy
     - drain of a held store (must never happen); early drain at a fail
       (must never happen)
   * - FPU
     - ``make fpu-test``: SoftFloat reference vectors for every operation on
       the FPU's own testbench, with random hold, kill, flush, reset and
       divide backpressure (FPU testbench document); FP programs in
       ``dv/tests/cases/fp`` for the top level, self-checking until the
       reference flow handles F and D
     - every operation in both formats; every rounding mode of each rounding
       operation; kill, flush on both ports, held result, stalled divide
       response, reset in traffic, request in the first cycle after reset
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
       snoops and drains while halted; debug CSR protection
     - halt request in each mode of the mode machine; every ``dcsr.cause``;
       step over a trap; exception in the program buffer; halt latency at
       most 512 cycles
   * - Triggers
     - ``debug_trigger_*`` and ``debug_icount`` (self-checking, halting or
       trapping), ``debug_trigger_ref`` (action 0, compared with QEMU); the
       trigger designer's ``trig_`` programs
     - every match kind; action 0 and 1; a load hit in the ahead thread and
       a store hit on a deferred store, both precise; ``tcontrol.mte`` and
       ``mpte``; ``dmode`` protection; ``icount`` with speculation off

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

``make test`` runs the fixed-seed suite of the testbench document (section
"Suite"), and ``make tb-sweep`` the wider sweep outside CI.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Programs
     - ``tb-suite``
     - ``tb-sweep``
     - Configurations in the sweep
   * - 67 directed programs
     - 265
     - 871
     - large: 3 policies x 3 bus modes; small: 2 policies x 2 bus modes
   * - 45 generated programs (9 profiles, seeds 1 to 5)
     - 108
     - 585
     - as for directed programs
   * - Aimed snoops, device-read counts, reset, slow writes, bus modes
     - 62
     - 125
     - every policy of both builds
   * - Self-checking programs
     - 9
     - 15
     - every policy of both builds
   * - Kernel runs and target results
     - 11
     - 0
     - the targets run in the suite only
   * - 15 debug programs with the debug module
     - 12
     - 150
     - every policy of both builds, fixed latency and random latency with
       snoops
   * - ``debug_trigger_ref``, compared with QEMU
     - 1
     - 10
     - as for the debug programs
   * - 3 ``trig_`` programs
     - 3
     - 30
     - as for the debug programs
   * - Total
     - 471
     - 1,786
     -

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
   * - Deferred mispredict to first correct-path fetch
     - at most 10 cycles
     - ``make target-redirect``
