Protocol models
===============

The L1D coherence handshake and the speculation pipeline are checked as two small Murphi models before their RTL is written.
``dv/model/snoop.m`` holds the messages between two cores and one L2 directory: snoops, AXI reads and writes, and the L1D line state around them.
``dv/model/spec.m`` holds one core's speculation pipeline cycle by cycle, with its register files, deferred queues and store queue.
Both are checked with rumur, an explicit-state checker, which visits every reachable state at the sizes given below.
Where a model had to settle a question the architecture leaves open, the answer is written here as a rule that the RTL must follow, and every counterexample is written as a scenario that a directed test can reproduce.

Running the models
------------------

``make -f dv/model/model.mk model`` generates each checker in ``build/model/``, compiles it with ``-O2 -mcx16`` and runs it on four threads.
The target fails when rumur, the compiler or a checker fails, when a run takes more than 300 s, or when a log does not end with ``No error found``.
The top-level Makefile can include the fragment, and ``BUILD``, ``RUMUR``, ``MODEL_THREADS`` and ``MODEL_TIMEOUT`` can be overridden.

Results measured with that command on the 8-core development machine:

========= ============================================ ========== ============ ========
Model     Size                                         States     Rules fired  Run time
========= ============================================ ========== ============ ========
snoop.m   2 cores, 2 lines, 36 program pairs           715,257    2,966,664    24 s
spec.m    1 core, 2 lines, 5 programs, 2 policies      18,921     82,686       1 s
========= ============================================ ========== ============ ========

Each log also lists how often each ``cover`` statement was reached.
Every cover in both models is reached, so each wait, hold and fail cause below is exercised.

Every fix is a boolean constant at the top of its model (``FixDrainHold``, ``FixCommitInflight`` and so on).
All are true in the repository.
Clearing one in a copy and running it reproduces the counterexample given for it below.

Snoop and bus model
-------------------

Contents
~~~~~~~~

Each core has, per line, an L1D state (invalid, clean or dirty) with a data value, and one MSHR.
The MSHR moves through held (read held back by the write-back buffer), sent, first beat, last beat and allocated.
A core also has a two-entry DQ of deferred loads, a one-entry SQ whose committed store drains as a read followed by a write, and one write-back buffer entry with its B response.
It has an LR reservation with a hold count and the snoop port, which takes an address with valid/ready and returns one acknowledge pulse.

Each core runs one short program, picked from six at the start state, so every pair of programs is checked:

=============== ===============================================================
Program         Operations
=============== ===============================================================
LoadXY          deferred loads of X then Y
LoadYX          deferred loads of Y then X
UpdateX         load X, store X, load X
LoopX           constrained LR/SC loop on X
LoopXLoadY      LR X, load Y, SC X (unconstrained loop)
LoopYLoadX      LR Y, load X, SC Y (unconstrained loop)
=============== ===============================================================

Each core may also evict one line, and the L2 may snoop one line once on behalf of another agent.
A load issued while the DQ is not empty is always deferred.
A speculative hit is therefore modelled as a deferral, because its read-bit failure is checked in the pipeline model.

The data value of a line counts the stores merged into it.
A drain writes the value it read plus one, so a lost, repeated or stale store leaves the wrong count.

The L2 is the environment.
It serves one read per line at a time, snoops the current owner when another core asks for the line, reads its memory when the snoop is acknowledged and returns two beats.
It applies a write whenever the write arrives, with no order against reads, and then returns B.
Its obligations to the core are the rules marked L2 below.

Checks
~~~~~~

* At most one core holds a line valid, and the directory names that core.
* A valid line, a fill at allocation and every load, LR or drain read hold the latest store count (no stale data).
* A drain writes only into a valid line and always writes the count it read plus one, so each store is written exactly once and in SQ order.
* When neither core holds a line, L2 memory holds the latest value.
  When both cores have finished, the store count equals the number of stores and successful SCs.
* An acknowledge arrives only for an outstanding snoop. Every snoop is acknowledged, because the liveness property requires that every program can finish from every state.
* No state is stuck, and the progress counters below are not exceeded.

Rumur checks liveness as "a finished state stays reachable", which a livelock does not violate.
Two counters therefore bound progress.
A constrained LR/SC loop may fail its SC at most once in a row, and a core may lose at most two fills in a row to snoops before any of its accesses performs.

Rules for the RTL
~~~~~~~~~~~~~~~~~

#. A snoop, fill or eviction that meets a line between a drain's read and its write waits for the write.
#. A snoop that meets a line in the write-back buffer waits for that entry's B response, then acknowledges.
#. A line read from either L1 that matches a write-back buffer entry is not sent on AR until that entry's B response has arrived.
#. A snoop that meets an MSHR that has received no data acknowledges at once, because the line is already invalid in this core.
#. When a fill allocates, it is guarded if its oldest waiting access depends on no other fill, which means the DQ head, the SQ head, an LR or SC, or a load inside an LR/SC loop.
   A snoop to a guarded line waits until that access has performed, then invalidates the line.
   Victim choice skips a guarded line.
#. A snoop that meets a fill with data whose oldest waiting access is a deferred load behind the DQ head does not wait.
   The fill is dropped (or allocated and invalidated), the snoop is acknowledged, and the load misses again when it reaches the DQ head.
#. After an LR performs, snoops to the reserved line wait until the SC completes or the hold count runs out.
   This includes a snoop that was already waiting on the fill that served the LR.
   Victim choice skips the reserved line while its hold runs.
   The count runs only in cycles in which the loop is stalled, and its reset value must exceed the longest stall-free path from LR to SC of a constrained loop (16 instructions).
#. (L2) Once the L2 has sent the first beat of a read, it does not snoop that line until the last beat is accepted.
#. (L2) The L2 sends a core at most one snoop at a time and sends the next only after the previous acknowledge.

Why two cores suffice for LR/SC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without rule 7 two cores already livelock on one line.
Each fill serves an LR, the other core's snoop takes the line before the SC, and both SCs fail.
With rule 7 a constrained loop's SC never fails, because its core cannot stall between LR and SC, so the count never runs out.
A third core adds only more snoops that wait behind the same reservation, so two cores show both the livelock and its fix.
The deadlock that a hold without a limit would cause needs two reservations held across each other's lines, which also needs only two cores.

What the snoop model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* More than one SQ entry, more than one write-back entry and more than two lines, so sets, ways and the bit-12 alias probe are not modelled.
* Store-to-load forwarding and the speculative-read bits, which are in the pipeline model.
* The L1I and the walker as readers. Rule 3 applies to them in the same way.
* AMOs, which follow the SC path, and read and write response errors.
* Data beats beyond two. The second beat stands for the last one.

Counterexamples
~~~~~~~~~~~~~~~

Each scenario is the shortest trace the checker found with the fix cleared.
X and Y are two lines, and core 0 and core 1 share the L2.

============================ ====================================================================================
Fix cleared                  Scenario for a directed test
============================ ====================================================================================
Drain hold (rule 1, O5)      Core 1 loads X and commits a store to X. The drain reads X, then the line is evicted
                             (or snooped) before the write. The write lands in an invalid way and the store is lost.
Refill hold (rule 3)         Core 1 loads X, stores to X and evicts the dirty line. It loads X again, and the read
                             overtakes the write-back in the L2. The fill returns the old data.
No-data acknowledge (rule 4) Core 0 loads X, evicts it clean and misses on a store to X. The L2 snoops core 0 for X
                             on behalf of another agent before serving core 0's read. The snoop waits for core 0's
                             fill and the L2 waits for the acknowledge: deadlock.
Fill guard (rule 5, L4)      Core 0 defers loads X then Y, core 1 defers Y then X. Every fill core 0 receives is
                             snooped away (by the other core's read or another agent) before its load replays, so
                             its loads never perform (livelock).
Speculative waiter (rule 6)  Core 0 defers loads X then Y, core 1 defers Y then X. Each core owns the line its
                             younger load waits for. Both snoops wait for a load that waits for the other fill:
                             deadlock.
Reservation hold (rule 7)    Core 1 runs a constrained LR/SC loop on X. A snoop (or eviction) takes X between the LR
                             and the SC on every iteration, and the SC fails again and again.
Hold limit (rule 7)          Core 0 runs LR X, load Y, SC X and core 1 runs LR Y, load X, SC Y. Each load's fill
                             waits for a snoop that the other core's reservation holds: deadlock without a limit.
L2 snoop hold (rule 8)       The L2 snoops core 0 for X between the first and last beat of core 0's own fill of X.
                             The core has partial data for a line it is told to give up, which the protocol forbids.
============================ ====================================================================================

Speculation pipeline model
--------------------------

Contents
~~~~~~~~

The model advances one clock per rule firing.
The pipeline has an issue stage, two execute stages (E2 reads load data and searches the SQ, E3 follows) and W at the end of the second, each two slots wide.
Slot 0 is the older.
Replay issues up to two independent ready DQ entries per cycle.
The state holds three integer registers in the WRF, BRF, ARF and CPF, with NA bits and producer tags.
It also holds two DQs of three entries, a two-entry SQ tagged by epoch, and speculative-read and deferred-alias bits per line and epoch.
Data values are counted modulo four.

The environment picks one event per cycle.
It can return a fill early (fills otherwise take three cycles), starve the ahead thread for a cycle (a fetch bubble, only while speculating), or, up to three times per run, do one of the following:

* let another agent snoop and write a line,
* raise an interrupt,
* poison the next ahead-thread load, as a fault found by the ahead thread.

The start state picks the policy (exclusive or simultaneous) and one of five programs, each written to reach one review case:

==================== ================================================================ =========
Program              Instructions                                                     Case
==================== ================================================================ =========
PairCopy             ``addi r0; ld r1,(B); addi r2,r1; ld r0,(B)``                    O2
SyncInflight         ``ld r1,(A); sd r0,(r0); ld r0,(B); addi r2,r1``                 O1
StoreAlias           ``ld r1,(A); sd r1,(r1); addi r0; addi r0; ld r2,(B); addi r2``  O3
MergeRestore         ``ld r1,(A); ld r2,(B); br r1; addi r0,r2; addi r0``             L5
BranchNoCheckpoint   ``ld r1,(A); addi r2,r1; addi r0,r1; br r1; addi r0``            fail all
==================== ================================================================ =========

A store writes its own register value to line (value mod 2). A branch is taken when its register is odd, skips one instruction, and is predicted not taken.
A and B hold 1 and 2 at reset.

The reference executes the program sequentially at commit.
At a commit or thread sync it runs up to the new boundary against the memory as the core sees it, which is L2 memory with committed SQ entries laid over it.
In non-speculative mode it runs as each instruction retires.

Checks
~~~~~~

* In non-speculative mode the WRF equals the reference and has no NA bit. In speculative mode the ARF equals the reference.
* Memory with committed SQ entries laid over it equals the reference memory.
* Every NA bit in the WRF or CPF names a producer that is still in a DQ or is being replayed. An instruction never reaches W in non-speculative mode with an NA operand.
* Only committed SQ entries drain, and they always have an address.
* After a fail the oldest instruction retires within 6 cycles (the fill latency plus three stages), and the bound restarts when a snoop squashes it again.
* Every program can complete from every state, and no state is stuck.

Rules for the RTL
~~~~~~~~~~~~~~~~~

#. Every one-cycle copy takes the next-state value of its source.
   When a pair's slot 1 takes the checkpoint, the ARF includes slot 0's write (O2).
   A restore from the CPF includes a replay merge of the same cycle (L5).
#. An epoch commits only when no in-flight ahead instruction of that epoch read an NA operand at issue (O1).
   Such an instruction defers when it reaches W and takes its operand from the BRF, even though its producer has already replayed.
#. A replayed store that resolves its address compares it with every ahead-thread load between E2 and W as well as with the alias bits, and fails its epoch on a match (O3).
#. The behind thread does not issue a load while a replayed store is in E3.
   The load would otherwise search the SQ before the store's address is known and would not set an alias bit.
#. A snoop that invalidates a line fails the current epoch if a speculative load to that line is between its data read in E2 and W, because the load has not yet set its speculative-read bit.
   In non-speculative mode the model squashes such a load too, but only because its reference executes loads at W. RVWMO lets the RTL retire it.
#. A snoop that meets a fill waits until the fill's first access has read it. This is rule 5 of the snoop model, and it is what gives the recovery bound after a fail.
#. A replayed load whose line was snooped away starts a new fill when it reaches the DQ head, and replay waits for it.
#. When the current DQ fills, the second checkpoint is taken if it is free. Otherwise the ahead thread stalls at W. The model uses this stall in place of scout mode.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Scout mode, the small build and DQs deeper than three entries.
* The late ALU. Slot 1 takes a slot-0 result through the W bypass, so the cascade timing is not checked.
* FP registers, long-latency operations, traps themselves (a poisoned entry or interrupt only fails speculation), CSRs and serializing instructions.
* Indirect jumps, RAS and history repair. A branch is resolved at issue when its operand is ready, and issue stalls while its producer is in flight.
* Partial store overlap. Stores cover a whole line.
* A load does not issue while an older ahead store is between issue and W. The RTL merges that store in the E2 search instead.

Counterexamples
~~~~~~~~~~~~~~~

=============================== =======================================================================================
Fix cleared                     Scenario for a directed test
=============================== =======================================================================================
Next-state take (rule 1, O2)    ``addi r0`` in slot 0 pairs with ``ld r1`` that misses in slot 1. The ARF copy misses
                                r0's increment, so a later fail (snoop to B, interrupt) restores r0 without it.
Next-state restore (rule 1, L5) Exclusive policy. ``ld r1,(A)`` and ``ld r2,(B)`` miss and ``br r1`` defers with the
                                CPF taken after it. A returns and ``ld r1`` replays, then ``ld r2`` and ``br r1``
                                replay as a pair. ``ld r2`` merges r2 in the same cycle that the taken branch fails
                                epoch 1. The WRF is restored from the old CPF and r2 stays NA with no producer left.
Commit in flight (rule 2, O1)   Simultaneous policy. ``ld r1,(A)`` misses and A returns one cycle later. ``ld r1``
                                replays, then ``ld r0,(B)``, held behind the ``sd``, issues together with
                                ``addi r2,r1``, which reads r1 as NA.
                                Thread sync fires when the replay merges, and the add reaches W in non-speculative
                                mode with an NA operand.
Alias in flight (rule 3, O3)    Simultaneous policy. ``sd r1,(r1)`` defers behind the missing ``ld r1,(A)``. A fetch
                                bubble delays ``ld r2,(B)`` so that it reads B in E2 one cycle after the store replays.
                                The store resolves to B while the load is in E3, the load sets its alias bit after
                                the check, and r2 commits the old value of B.
Replay load interlock (rule 4)  Exclusive policy, same program, with B snooped away so that ``ld r2,(B)`` also
                                defers. The replayed load issues right behind the replayed store, searches the SQ
                                while the store address is unknown, and returns B's old value.
Snoop in flight (rule 5)        Simultaneous policy. While ``ld r2,(B)`` is between E2 and W in speculative mode,
                                another agent writes B. No bit is set yet, nothing fails, and r2 commits the value
                                from before the write.
=============================== =======================================================================================
