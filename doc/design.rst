Mullion-CPU design
==================

Mullion is a dual-issue, in-order RV64 application core with M, S and U modes
and Sv39 paging. Its distinguishing feature is what it does on an L1 data-cache
miss: instead of stalling, it takes a checkpoint of the register state, parks
the missing load and everything that depends on it in a deferred queue (DQ),
and keeps executing the independent instructions behind it as the *ahead
thread*. When the data returns, the *behind thread* replays the DQ in program
order and merges its results into the register file. Committed state only moves
forward at a commit, so nothing speculative is ever visible outside the core.
The mechanisms follow the master's thesis "A study of an in-order processor exploiting
memory level parallelism with speculative execution" (T. Matsumura, 2013),
sections 3 and 4, with the ISA, table sizes and policies
changed for this core.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Unit
     - Module
     - Contents
   * - Fetch and prediction
     - ``mln_fetch``
     - Next-PC select, bi-mode predictor (4K two-bit counters), 2K-entry
       4-way BTB, 16-entry return stack with repair, global history, fetch
       queue.
   * - L1 instruction cache
     - ``mln_icache``
     - 32 KiB 4-way, virtually indexed and physically tagged, 64-byte lines,
       16-byte fetch, 32-entry ITLB, next-line prefetch.
   * - Decode
     - ``mln_decode``
     - RVC expansion, two decoders, a four-entry buffer whose first two
       entries are the issue slots.
   * - Issue and retire
     - ``mln_issue``
     - Pairing, cascade steering, scoreboard, bypass select, the E1 to W
       stage registers, in-order retire, trap entry, retire trace.
   * - Integer execution
     - ``mln_exu``
     - Two early ALUs (E1), one late ALU (E2), branch unit (E1), 3-stage
       64 x 64 multiplier, iterative divider.
   * - Integer register state
     - ``mln_regstate_int``
     - Working, behind-thread, architectural and checkpoint files in flops,
       NA bits and producer tags.
   * - Speculation control
     - ``mln_spec``
     - Deferred queues, epochs, the mode, commit and fail, hpm events.
   * - Load-store unit and L1D
     - ``mln_lsu``
     - Load/store pipe, 48-entry store queue, 32 KiB 4-way write-back L1D,
       8 MSHRs, write-back and uncached paths, LR/SC and AMOs, snoop handling.
   * - MMU
     - ``mln_mmu``
     - 32-entry DTLB, 1K-entry 4-way L2 TLB shared with the ITLB, Sv39 walker
       with a walk cache and hardware A/D update, the PMP checker.
   * - Privilege and traps
     - ``mln_priv``
     - CSRs, traps and interrupts, 16 PMP entries, counters, four triggers,
       debug mode.
   * - Bus interface
     - ``mln_biu``
     - 128-bit AXI4 master with 8 read IDs, 4-line write-back buffer, snoop
       port.

``mln_core`` instantiates the units and the reset synchronizer and nothing
else. The clock-gate wrapper ``mln_clock_gate``, which no unit uses, latches
``enable_i`` ORed with ``test_enable_i`` while ``clk_i`` is low and gates
``clk_i`` with the latch. Shared types live in ``mln_pkg`` with the build
parameters.

Builds
------

One parameter, ``Build``, selects the build. Every size below comes from the
``cfg_t`` record of ``mln_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Speculation policies
     - off, exclusive, simultaneous
     - off, exclusive
   * - Checkpoints and DQs
     - 2
     - 1
   * - DQ entries each
     - 64
     - 32
   * - Store queue entries
     - 48
     - 24
   * - MSHRs
     - 8
     - 4
   * - L1I and L1D
     - 32 KiB 4-way each
     - 16 KiB 4-way each

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - Next PC, I-cache tag and data read, ITLB, PMP, BTB and predictor
       read.
   * - F2
     - Tag compare, way select, taken-branch redirect (one bubble),
       16-byte block into the fetch queue.
   * - D
     - Two instructions from the fetch queue, RVC expansion, decode into
       micro-ops, written into the four-entry buffer in front of issue.
   * - I
     - Register read, scoreboard, bypass select, pairing, cascade steering.
   * - E1
     - Early ALUs, branch resolution and redirect, address generation,
       multiplier stage 1.
   * - E2
     - Late ALU, DTLB, PMP, L1D tag and data read, store-queue search,
       multiplier stage 2.
   * - E3
     - Hit and way select, alignment, store forwarding, miss detection,
       multiplier result.
   * - W
     - In-order retire of both slots, register write, CSR and system
       instructions, trap entry.

Slot 0 always holds the older instruction. Two instructions issue together
when they do not need the same unit: one memory operation, one branch and one
multiply or divide per pair. CSR instructions, fences, ``fence.i``,
``sfence.vma``, AMOs, LR, SC, ``ecall``, ``ebreak``, ``mret``, ``sret``,
``wfi`` and any instruction that already carries an exception issue alone and
only when E1 to W are empty (with speculation, the ones that carry an
exception and ``ecall`` and ``ebreak`` defer instead, see Speculation).

When slot 1 reads the result of slot 0 and both are simple integer operations,
the pair still issues together: slot 1 is steered to the late ALU, which runs
in E2 and takes slot 0's E1 result directly. This is the ALU cascade, and it
is what lets a kernel of dependent add pairs reach an IPC near two. A load
feeding a simple operation issues its consumer one cycle later on the late
ALU, so a load costs one bubble; an early-ALU consumer issues two cycles
later. Results are forwarded from E1, E2, E3 and W.

The late ALU computes from an operand register of its own inside
``mln_exu``. Its operands are picked one cycle ahead, from the values that the
cascade, E3 and W registers of the issue stage take at the same edge, so a
late result leaves ``mln_exu`` through the ALU alone. ``mln_exu`` also keeps a
copy of both W results, loaded from the issue stage's next W state, from
which an E1 operand is picked up.

Branches resolve in E1. The branch unit's operands are flops inside
``mln_exu``, so a mispredicted branch redirects fetch in its E1 cycle through
compare and fetch's next-PC mux alone, which costs five cycles. Nothing else
sees the outcome in that cycle. It registers a kill, and in the next cycle the
younger slot (by then in E2), E1, I and the decode buffer are killed, nothing
issues and fetch takes no other E1 redirect (see "The E1 kill" below).
The multiplier is pipelined over E1 to E3 and accepts one operation a cycle.
The divider is iterative: a divide retires at W with its destination still
busy in the scoreboard, and the quotient or remainder is written later through
a completion port that waits for a free register-file write port.

A load that waits for a page-table walk holds E1 to E3, I and D while W
drains. A load that misses leaves E3 and waits at W, which holds every stage
behind it; with speculation on it defers there instead (see Speculation). Instructions with side effects that a
checkpoint could not undo (CSR writes, AMOs, LR, SC, fences, A/D updates and
I/O accesses) perform them only as the oldest instruction in the pipeline.
After every CSR write, ``xret``, ``fence.i``, ``sfence.vma`` and ``wfi`` the
core refetches the next instruction, so the instructions behind see the new
state.

A CSR instruction reads and writes its CSR at W, as the only instruction in
the pipeline. The privilege unit registers the CSR address while the
instruction is in E3, so the read multiplexer starts from its own flop and
the value still reflects every earlier write.

Traps and interrupts are taken at W. A pending interrupt is taken at the oldest
instruction that has not retired, which does not execute. If that instruction
is a load or fetch still waiting for a miss or a walk, it is cancelled and its
fill completes as a prefetch. Only an uncached access, AMO, LR, SC or A/D
update that is already on its way delays the interrupt, so an interrupt is
taken within a few hundred cycles even behind a cold page-table walk, inside
the 512-cycle limit of the specification. A debug halt request and the end
of a single step take the same path, as an interrupt that no enable masks
(debug mode document).

The request that W may take (``irq_pending_o`` and ``irq_cause_o``) comes
from flops in the privilege unit, so the mode and the enables do not reach
the W decision through the selection. The unit makes the request one cycle
ahead. It uses the values that ``mie``, ``mip``, ``mideleg``, ``mlnerr``,
the interrupt lines, the icount trigger, the halt request and the end of a
step take at the next edge, and the mode, ``mstatus.MIE``, ``mstatus.SIE``,
the debug mode and the step masks of the current cycle. Only a W decision
changes the second group (trap, ``xret``, CSR write, debug entry or
``dret``), and every such decision flushes, so the registered request is
behind it only in the shadow cycle, when W takes nothing. From the cycle
after the shadow it is exactly what a selection from the current state would
give. An interrupt is therefore never taken in a mode that masks it, and it
is recognised in the same cycle as before, so the latency is unchanged.

Flush and the shadow cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every decision made at W acts from a flop. W decides a flush in one cycle, the
flush is registered, and in the next cycle, which we call the shadow cycle,
the registered flush does the work: it kills E1 to W, the decode buffer and
fetch, sends fetch its redirect, restores the register state, clears the
failed DQs and rewinds every surviving DQ to its oldest unretired entry. A
flush comes from any of these W decisions:

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - Source
     - Decided by
     - Restart
   * - exception (trap)
     - ``mln_issue_retire``
     - trap vector
   * - interrupt, debug halt request, end of a single step
     - ``mln_issue_retire``
     - trap vector or debug entry
   * - ``mret``, ``sret``, ``dret``
     - ``mln_issue_retire``
     - ``xepc`` or ``dpc``
   * - serializing restart (CSR write, ``wfi``, ``fence.i``,
       ``sfence.vma``)
     - ``mln_issue_retire``
     - next instruction
   * - squash of an ahead load waiting for an MSHR, or of a slot that would
       defer into a committing epoch
     - ``mln_issue_retire``
     - the squashed instruction
   * - second checkpoint take (refetch of the new epoch)
     - ``mln_issue_retire``
     - first instruction of the new epoch
   * - fail of any cause (table "Fail causes")
     - ``mln_spec``
     - per the table

The decision cycle is an ordinary cycle for everything but W. W retires the
instructions older than the flush point and nothing younger, and the stages E1
to E3, issue, decode and fetch run on as if nothing happened, since the
decision reaches them only through its flop. Whatever they do in that cycle is
either undone by the registered flush or harmless. Fetch is redirected, the
store-queue entries that E3 wrote are released because W never marked them,
a divide sent from E1 is flushed, and a speculative-read or alias bit set by a
load that is then killed only makes a later fail more likely. Predictor
training by a branch in E1 is also allowed, because the branch lies on a path
that the restart may take again.

In the shadow cycle every E1 to W slot is invalid for every decision,
including the decisions that act a cycle later. Neither thread issues. In
detail, the shadow cycle makes

* no SQ write and no SQ mark,
* no L1D, DTLB or L2 TLB state change (speculative-read, alias, LRU or valid
  bits, MSHR allocation, walker start, A/D update),
* no I/O or uncached request, and no LR, SC or AMO access,
* no branch redirect and no predictor update,
* no CSR write, trap, ``xret`` or interrupt taken,
* no DQ append, checkpoint take, retire or trace record,
* no register write from W and no hpm increment from a slot.

FP results, the multiply-add's included, are written at W through the W
slot's port, so a killed slot never writes one. The only late write is the
divider's completion port (integer, FP divide and square root), which is not a
slot and goes ahead in the shadow cycle for a divide that retired before the
flush. The restore takes it into account as described under "Register state",
and when the registered fail names the divide's epoch the completion writes
nothing and gives no late record. So do the events that come from outside the pipeline (fills, snoops, evictions,
drains of committed stores, walks already started), which are neither lost
nor applied twice (see "Fail timing").

Each unit gates these with its own registered copy of the flush. The flops
sit in ``mln_issue`` and are replicated, one per consuming unit (fetch,
decode, execution unit, LSU, FPU, speculation control, privilege unit), so no
unit sees the W decision of the same cycle and no flop drives more than one
unit. Synthesis would merge flops with the same input, so each copy is a
process of its own with the ``keep`` attribute (Yosys keeps all seven when it
synthesizes ``mln_issue_flush`` alone; the whole flow has not been rerun since). The restore and the DQ clear come from the fail flops of ``mln_spec``.

The E1 kill
~~~~~~~~~~~

A branch of the ahead thread that mispredicts in E1 redirects fetch in that
cycle, straight from ``mln_exu``, and is otherwise invisible in its own cycle:
the DQ, W, the register state and the return-stack repair see it only from a
flop. The kill is registered in ``mln_issue`` and in ``mln_exu``, and in the
next cycle it kills every ahead-thread instruction younger than the branch:

* the younger slot of the branch's pair, now in E2,
* everything issued in the resolving cycle, now in E1,
* the issue slots and the decode buffer.

Nothing issues in that cycle and fetch takes no other E1 redirect, so a
wrong-path branch cannot redirect again. Replays of the behind thread in E1 or
E2 are not killed, because they are not on the branch's path. A branch in E1
redirects only in the cycle in which E1 moves on, so it redirects once and its
younger slot is always in E2 in the kill cycle. It does not redirect while the
registered flush or the registered kill is set.

The kill also undoes what the killed slots started in the resolving cycle. A
divide of a killed slot (integer, or FP divide and square root) may already
have been sent to its divider from E1, so the divider is flushed in the kill
cycle and the divide scoreboard drops it. Only one divide is in flight, so the
flush cannot reach another. The LSU drops the killed memory ops in E1 and E2,
and the FPU the killed ops in its stages 1 and 2, each from its own kill flop.
A poisoned op that issued in the resolving cycle stops the ahead thread only
until the kill, which clears that stop together with the op.

Each unit gives the registered flush priority over the registered kill when
both are set in one cycle (an E1 mispredict in the decision cycle of a flush),
so the redirect, the global history and the return stack come from the flush.

For example, take ``beq`` in slot 0 and ``sw`` in slot 1 in E1, and ``bne``
in I. The ``beq`` mispredicts, fetch turns to its target in the same cycle,
and the pair moves on while the ``bne`` moves into E1. In the next cycle the
``sw`` is killed in E2 before it writes the store queue, the ``bne`` is killed
in E1 and cannot redirect, and the decode buffer is emptied.

A mispredicted branch therefore costs five cycles as before: the redirect
leaves E1 in the resolving cycle, F1 fetches the target in the next one, and
the target reaches I three cycles later.

Operand registers
~~~~~~~~~~~~~~~~~

A unit that computes in its first stage holds the operands of that stage in
its own flops, loaded in the issue cycle from the issue stage's operand select.
The E1 operands of the early ALUs and the branch unit are flops in
``mln_exu``, so the redirect path is flop, compare, next-PC mux in fetch. An
operand that an ALU picks up from W in E1 comes from the W result flops of
``mln_issue`` through a select in ``mln_exu``. A branch never picks up in E1:
a branch whose operand would only be ready in W waits one cycle at issue, so
its compare starts from a flop.

Timing of restarts
~~~~~~~~~~~~~~~~~~

The registered flush adds one cycle to every restart from W. A replayed
branch that mispredicts resolves in E1, fails from W three cycles later, and
the redirect reaches fetch in the shadow cycle, five cycles after the branch
resolved when nothing stalls, inside the specification's limit of 10. A
pending interrupt, a debug halt request and the end of a single step are taken
at W as before and redirect fetch one cycle later. An interrupt or halt
request that becomes pending in a shadow cycle waits until W holds a valid
instruction again, or until the pipeline is empty, and is then taken as
usual. Neither adds more than a few cycles to the bound of a few hundred
cycles given above, so the 512-cycle limit still holds.

Cover points of the flush
~~~~~~~~~~~~~~~~~~~~~~~~~

Each coincidence below is a named SVA cover property in the unit that sees it.
"Shadow" means the cycle after a registered flush, "kill" the cycle after an
E1 mispredict.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Name
     - Unit
     - Coincidence
   * - ``cover_shadow_store_e3``
     - ``mln_lsu``
     - A valid store in E3 in a shadow cycle.
   * - ``cover_shadow_load_mark_e2``
     - ``mln_lsu``
     - A valid load in E2 in a shadow cycle that hits a line whose
       speculative-read or alias bit it would set.
   * - ``cover_shadow_branch_e1``
     - ``mln_exu``
     - A valid branch in E1 in a shadow cycle whose compare mismatches its
       prediction.
   * - ``cover_shadow_csr_write_w``
     - ``mln_issue_retire``
     - A CSR instruction that writes, valid in W in a shadow cycle.
   * - ``cover_shadow_defer_pair_w``
     - ``mln_issue_retire``
     - Two valid W slots in a shadow cycle that would both defer.
   * - ``cover_shadow_io_w``
     - ``mln_issue``
     - A load or store in W in a shadow cycle after a trap, interrupt or
       ``xret``, where an I/O access behind the trap would be sent from (T2).
   * - ``cover_shadow_interrupt``
     - ``mln_issue_retire``
     - An interrupt pending and enabled in a shadow cycle.
   * - ``cover_shadow_halt_request``
     - ``mln_issue_retire``
     - A debug halt request in a shadow cycle.
   * - ``cover_shadow_snoop``
     - ``mln_lsu``
     - A snoop accepted in a shadow cycle.
   * - ``cover_shadow_fill``
     - ``mln_lsu``
     - An L1D fill writing its line in a shadow cycle.
   * - ``cover_shadow_lsu_fail``
     - ``mln_spec``
     - A fail request of the LSU arriving in a shadow cycle.
   * - ``cover_commit_meets_fail``
     - ``mln_spec``
     - A commit decided in the cycle before, with a fail request of the LSU
       arriving in the commit cycle that names its epoch.
   * - ``cover_fail_older_after_younger``
     - ``mln_spec``
     - A fail of epoch 1 alone registered, and in its shadow cycle a fail
       naming the older epoch.
   * - ``cover_fail_younger_after_older``
     - ``mln_spec``
     - A fail of every epoch registered, and in its shadow cycle a fail
       naming the younger epoch.
   * - ``cover_kill_younger_store``
     - ``mln_issue_stages``
     - A kill cycle with a store of the younger slot in E2 (T1).
   * - ``cover_kill_branch_e1``
     - ``mln_issue_stages``
     - A kill cycle with an ahead-thread branch in E1 (T1).
   * - ``cover_kill_stalled``
     - ``mln_issue_stages``
     - A kill cycle in which the pipeline holds, so the killed slots stay in
       their stages and must stay dead.
   * - ``cover_take_rewinds_replay``
     - ``mln_spec``
     - A second checkpoint take with refetch registered while a replay of a
       surviving DQ is in E1 to W (T3).
   * - ``cover_take_replay_store_e1``, ``cover_take_replay_store_e2``,
       ``cover_take_replay_store_e3``, ``cover_take_replay_store_w``
     - ``mln_issue_stages``
     - The shadow cycle of a second checkpoint take with a replayed store in
       E1, E2, E3 or W. In W the store has filled in its store-queue entry in
       the deciding cycle and replays again after the rewind (O6).
   * - ``cover_kill_and_flush``
     - ``mln_issue``
     - The registered kill and the registered flush in one cycle.
   * - ``cover_shadow_late_failed_epoch``
     - ``mln_issue_scoreboard``
     - A divide completing in a shadow cycle whose registered fail names its
       epoch.
   * - ``cover_serializing_shadow_kill``
     - ``mln_lsu_e3_control``
     - An LR, SC or AMO granted the arrays in E3 in a shadow cycle.
   * - ``cover_young_fail_head_buffered``
     - ``mln_spec``
     - A fail of epoch 1 alone registered while the head buffer of DQ 0
       holds a valid entry (T4).

Register state
--------------

``mln_regstate`` holds one register class: the working file (WRF), the
behind-thread file (BRF), the architectural file (ARF) and, in the large build,
the checkpoint file (CPF), all in flops so that a copy takes one cycle.
``mln_regstate_int`` wraps it for the 32 integer registers with ``x0`` tied to
zero, and ``mln_regstate_fp`` for f0 to f31 without a zero register. The two
place and route as separate units.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - File
     - Written by
     - Read by
   * - WRF
     - the ahead thread at W; replay results whose tag matches
     - issue, for the ahead thread
   * - BRF
     - every replay result
     - issue, for the NA operands of replays
   * - ARF
     - the WRF when the first checkpoint is taken; the CPF when the older
       epoch commits
     - restore when every epoch fails
   * - CPF
     - the WRF when the second checkpoint is taken; replay results whose tag
       matches
     - restore when only the younger epoch fails; commit

Each WRF and CPF register has an NA bit and a producer tag, the DQ number and
entry of the instruction that will write it. An instruction that defers at W
writes its destination NA with its own tag. A retirable write clears the NA
bit. A replay result goes to the BRF and to the WRF and CPF wherever that
register is still NA with the same tag, which is the thread-sync merge done one
register at a time. A younger ahead write to the register has already replaced
the tag, so the merge leaves it alone. A deferred ``jalr`` writes its link
value at once and defers only the check of its target.

Every copy loads the next-state value of its source. The take includes the
writes and merges of the same cycle from W slots older than the instruction
that takes the checkpoint, and the write of a divide that completes in that
cycle. The commit (ARF from CPF) and the restore from the CPF include the
merges of the same cycle. For example, when ``addi a0,a0,8`` in slot 0 pairs
with a missing load in slot 1, the ARF takes a0 with the increment, and when a
replayed divide merges x7 in the shadow cycle of a fail of the younger epoch,
the WRF comes back from the CPF with x7 already valid. A restore from the ARF clears every NA
bit of the WRF and the CPF, since a fail of every epoch leaves no producer to
wait for. The restore takes place in the shadow cycle of its fail, when no W
slot writes, so the only write that meets it is a divider completion. Its
merge into the CPF is included in a restore from the CPF, and a write of a
failed epoch is not made. The register port control is given by these inputs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Effect at the clock edge
   * - ``write_*``
     - Ahead-thread writes to the WRF, either a value or NA with a tag.
   * - ``merge_*``
     - Replay results: BRF always, WRF and CPF where NA with the same tag.
   * - ``take_arf_i``, ``take_cpf_i``
     - ARF or CPF (with NA bits and tags) from the WRF, including the write
       ports set in ``take_include_i``.
   * - ``commit_i``
     - ARF from the CPF.
   * - ``restore_arf_i``, ``restore_cpf_i``
     - WRF from the ARF (NA cleared) or from the CPF with its NA bits.

Inside ``mln_regstate`` the values are kept apart from the bookkeeping, so
that each part can be laid out alone. ``mln_regstate_control`` holds the NA
bits and tags and decides, for every register of every file, where its next
value comes from: a write port, a merge port, another file, or nowhere, in
which case the register holds. It sends that decision as one-hot selects to
four ``mln_regstate_slice`` instances. Each slice holds 16 bit positions of
all four files, so a copy, a write or a merge never leaves its slice and only
the selects cross between them. Read data is multiplexed in each slice and
the port output is the four slices side by side. The NA bit of a read comes
from the control part.

The selects follow the rules above. A restore wins over the ahead writes of
its cycle, the higher write port wins over the lower one, and an ahead write
wins over a merge to the same WRF register. For example, when a replayed
divide merges x7 in the shadow cycle of a fail of the younger epoch, the WRF
select of x7 names the merge port, while every other register of the WRF
selects the CPF.

Speculation
-----------

``mln_spec`` owns the deferred queues, the epochs and the mode. The policy
comes from ``mlnspec``: off, exclusive or simultaneous, with simultaneous read
as exclusive in the small build.

Deferred queues and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each DQ (``mln_spec_dq``) sits in two 1R1W RAM banks, even entries in one and
odd ones in the other, so that W can append two entries in a cycle. The
entries next in line for replay are read ahead into a small head buffer, so
the RAM address never depends on a decision of its own cycle and the entry
offered for replay always comes from a flop. An entry appended in one cycle
can be replayed three cycles later at the earliest. The pointers and the
buffer are described under "Inside speculation control".

An epoch is named by its DQ number, so the large build has epochs 0 and 1 and
the small build only epoch 0. ``oldest_epoch`` says which one is older. The
first checkpoint opens the epoch named by ``oldest_epoch``, and a second
checkpoint opens the other one, so the two names take turns as epochs commit.
For every open epoch we keep its start: PC, sequence number, global history
and return-stack pointer of the first instruction, and for a checkpoint taken
just after a branch, the sequence number of that branch.

Modes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Meaning
   * - non-speculative
     - No epoch is open.
   * - speculative
     - At least one epoch is open and the behind thread has not started.
   * - re-execute
     - The behind thread has started replaying the oldest DQ.
   * - scout
     - The current epoch ran out of DQ or store-queue room and will fail.

With speculation allowed (policy not off and no block after a fail), a load
that reaches W without its data and already holds an MSHR takes the first
checkpoint: ARF from WRF, the load enters the new DQ and its destination
becomes NA. A load without an MSHR waits at W for one, and one whose data
arrives first simply retires. With the policy off a missing load waits at W
for its data. The checkpoint waits for an older divide to write its result,
but not for younger ones, which belong to the new epoch.

In speculative mode an ahead-thread instruction at W defers when it read an NA
operand, when it is a load still waiting for its line, or when it carries a
fault (the entry is poisoned). Up to two instructions defer per cycle, in
program order, decided from the W registers only. Serializing instructions
(CSR accesses, fences, AMOs, LR, SC, ``xret``, ``wfi``) wait at issue until the
core is non-speculative and the pipeline is empty.

A fault can come from three places. The LSU reports faults of loads and
stores, and accesses that need non-speculative mode (I/O, A/D updates). An
instruction that carries a fetch fault (page or access fault, or a trigger
hit delivered as one) or an illegal-instruction exception from decode, and
``ecall`` and ``ebreak``, are poisoned at issue instead. Such an instruction
issues alone from slot 0 without waiting for the pipeline to drain, and from
then on the ahead thread issues nothing until the next flush. Fetch stops by
itself after a fetch fault and otherwise stalls once the fetch queue is full.
When replay reaches the poisoned entry every epoch fails, and the core runs
from the committed checkpoint without speculation until the poisoned
instruction has retired, so it traps precisely. If the epoch commits before
the instruction reaches W, W finds it poisoned without speculation and fetches
it again, so it issues as an ordinary serializing instruction and traps. For
example, in ``ld a0,0(s0)`` (miss), ``addi s3,s3,1``, ``ecall``, the ``ecall``
enters DQ 0 behind the load with no destination, the ahead thread stops, and
once the load has replayed the ``ecall`` at the head fails every open epoch.
The load and the ``addi`` then run again without speculation, and the
``ecall`` traps with ``mepc`` pointing at it.

The second checkpoint, when the CPF is free, is taken just after a deferred
branch or indirect jump whose prediction was of low confidence (weak counter
or no BTB hit). Once the current DQ is half full a deferred branch of high
confidence takes it too, and at three-quarters full it is taken in front of
the W pair whatever it holds. Under the simultaneous policy it is also taken
in front of the W pair as soon as the behind thread has started to replay
the only open epoch, unless that epoch's DQ is already empty and its commit
may come first. Otherwise the ahead thread would keep deferring into the
epoch being replayed, whose DQ would then never drain, so the epoch would
never commit. Its read bits would pile up over hundreds of lines until a fill
found every way of a set marked and failed the whole window by eviction. The
CPF is free again once the older epoch has committed. When it is taken,
everything younger than the checkpoint is flushed and fetched again from the
new epoch's first instruction. Memory ops in flight were sent with the older
epoch's number, and the speculative-read and alias marks they set would
otherwise be cleared by the older epoch's commit while the younger epoch
still relies on them.

Replay and thread select
~~~~~~~~~~~~~~~~~~~~~~~~

The behind thread replays the DQ of the oldest epoch one entry per cycle once
the head is in the head register and the MSHR it waits on, if any, has its data.
The replay goes into issue slot 0 alone. Operands that were ready when the
instruction deferred come from the entry, and NA ones from the BRF or from an
older replay still in flight, because the bypass matches producers of the
same thread only. A replayed load that misses again waits at W for its fill and
is never deferred again.

The issue stage chooses the thread from a flop: the behind thread issues in
a cycle when its head was ready in the cycle before, and the replay is taken
if the head is still ready. The first replay of a run therefore issues one
cycle after the head becomes ready, and a head that stops being ready leaves
one cycle in which neither thread issues.

A replayed load must see every older store with its address and data filled
in. Unlike an ahead load, it sets no alias bit, and the store that
resolves its address checks only ahead loads, so nothing would fail a
replayed load that read past a store still unknown. Two rules keep it from
doing so:

* The behind thread does not issue a load while a replayed store is in E1.
  The load searches the store queue in E2, and a load issued right behind the
  store would search in the store's E3 cycle, before the store has filled in
  its entry. A store and a load next to each other in the DQ therefore replay
  with one cycle between them.
* A replayed load whose search still finds an older entry with its address or
  data unknown neither forwards nor reads the L1D. It parks and looks the line
  up again. This holds even when an older store to the same word would cover
  it, because that store's value may be the stale one.

For example, take ``sd a1,0(s6)`` done by the ahead thread, then the deferred
``sd a2,0(t1)`` (``t1`` equals ``s6`` once the missing load returns) and
``ld a3,0(s6)`` right behind it. Issued in the cycle after the replayed
store, the load would find the entry of ``sd a2`` still unknown and the entry
of ``sd a1`` covering the word. Forwarding from ``sd a1`` would give ``a3``
the old value, and no check would catch it. The assertion ``replay_load_waits_for_store``
(``mln_lsu_e3_control`` and ``mln_lsu_park``) checks that a replayed load
never takes data while such an entry is older than it.

Under the exclusive policy the ahead thread stops issuing from the cycle a
replay can start until thread sync or a fail. Under the simultaneous policy
the issue stage takes the behind thread in the cycle after its head is ready
and the ahead thread otherwise. A load of the ahead thread that waits at W
for an MSHR when the DQ head becomes ready is squashed and fetched again, so
replay is never stuck behind it.

Commit and fail
~~~~~~~~~~~~~~~

The oldest epoch commits when its DQ is empty (every replay has retired), no
replayed divide still owes its result (it leaves the DQ at W like any replay,
and its register stays NA until the divider writes), it is not a scout epoch,
nothing defers into it, and, when it is also the current epoch, no ahead
instruction between E1 and W read an NA operand. At the commit the LSU makes
the epoch's stores committed, the retired-instruction count of the epoch is
added to ``minstret``, and if a younger epoch is open the ARF takes the CPF.
The commit of the last epoch is thread sync. An ahead instruction of the
committing epoch that retires at W in the commit cycle is committed with it:
a store marked in that cycle becomes committed at once, and the retire count
and the FP flags of that cycle are included in what the commit adds.

The commit is a wide one-cycle operation (the ARF copy, the store-queue
commit and the clear of a column of read and alias bits), so its enable comes
from flops. A commit is decided in the cycle before it takes effect, when the
DQ is already empty and W appends nothing to the epoch, takes no checkpoint
and raises no scout request, and nothing fails. In the commit cycle only
flops are added: no fail request of the LSU, no registered interrupt, no
replayed divide pending, and no NA reader in the stage registers E1 to W. A
pair that issues in the deciding cycle is caught in E1. No NA reader can
issue in the commit cycle itself, because the epoch has no NA register left
and no in-flight producer with an NA result. W can still meet an instruction
of the closing epoch that would defer without an NA operand (a poisoned op,
or a store that found the store queue full). In a thread-sync cycle it
squashes such a slot, which is fetched again and runs without speculation.
The commit thus comes one cycle later than a decision from W would give.

.. list-table:: Fail causes
   :header-rows: 1
   :widths: 55 45

   * - Cause
     - Epochs failed, restart
   * - replayed branch mispredicted, with the CPF taken just after it
     - younger only, at the branch's correct target
   * - replayed branch mispredicted, otherwise
     - all, at the committed PC
   * - snoop or eviction of a line read by epoch *e*, alias, partial overlap
       (from the LSU)
     - *e* and younger, at the start of the oldest failed epoch
   * - poisoned entry at the DQ head, or a replay that faults
     - all
   * - pending interrupt
     - all
   * - scout epoch is the oldest and its head is ready
     - all

Fails of the LSU and interrupts are registered for one cycle in ``mln_spec``,
and a fail that is pending blocks the commit. A replayed branch resolves in E1
but fails from W, so that the replays older than it have retired and the only
younger work in the pipeline belongs to the ahead thread. Fetch then restarts
five cycles after the branch resolved (E1, E2, E3, W and the shadow cycle)
when nothing stalls, inside the specification's limit of 10. The events 19 to
22 count these cycles.

One case does not wait for W. A replayed load whose line was snooped away
between its fill and its replay misses again at W and holds W for a whole
fill. If a younger replayed branch has resolved mispredicted in E1 meanwhile
and the younger checkpoint does not follow it, its fail will restore every
open epoch and restart at the committed PC, and nothing the older replays do
can change that. ``mln_spec`` therefore fails every epoch at once from the
flag of the resolved branch (see "Branch fail of epoch 1 alone") when the
oldest W slot was a replayed load waiting for its fill in the cycle before
(``replay_remiss_i``, registered). The cause is the branch's, no checkpoint
is taken until the branch has retired again, and events 21 and 22 count the
redirect. The branch may reach W in the cycle of this fail, and both give
the same outcome. A branch that the younger checkpoint follows still waits
for W, because that checkpoint restarts at the branch's target and the
branch must retire in the older epoch first. When the waiting load is the
last replay of the older epoch and the branch belongs to the younger one, the
older epoch would have committed before the fail at W, and the early fail
takes it too. That costs the older epoch's work but keeps the redirect within
the limit.

A fail is decided in one cycle and acts in the next, the shadow cycle of its
flush (see "Fail timing" below). It flushes the pipeline, restores the WRF,
clears the failed DQs and rewinds every surviving DQ, so replays killed in
flight issue again. The redirect carries the history and return-stack pointer
saved with the epoch, or, for the branch case, the branch's history updated
with its real outcome. After a fail of every epoch, no new checkpoint is
taken until the instruction that caused the fail has retired: the mispredicted
branch, the poisoned or faulting instruction, or the first instruction for an
LSU, interrupt or scout fail. A fail of the younger epoch alone moves that
epoch's start to the branch's correct path, so a later fail of it restarts
there. Every other flush (a squash at W, a second checkpoint take, a trap or a
restart) also rewinds every DQ, because it kills replays in flight too. The
oldest instruction
after a fail of every epoch runs without speculation, so with a fill latency
of *L* cycles it retires within 2 *L* + 12 cycles of the fail: one
instruction fill, one data fill, the eight stages, the redirect and the cycle
W takes the parked data. That figure assumes that the instruction finds a free
MSHR, needs no page-table walk and reads no line whose write-back is still
waiting for its B response. Otherwise it can wait for one fill of a failed
epoch to free an MSHR, for up to three walk reads on each of the ITLB and the
DTLB side, and for the write response. ``mln_spec`` asserts that the first
record after such a fail comes within 2048 cycles. The assertion cannot use
2 *L* + 12, because the testbench draws a new latency for every read (up to
600 cycles) and delays write responses, so no single *L* applies. Note that
2048 cycles is not a proven worst case either: six reads at the longest random
latency would exceed it.

Fail timing
~~~~~~~~~~~

``mln_spec`` decides a fail in the decision cycle from its own flops (the
registered LSU fail request, the registered interrupt, the scout state and
the DQ head) and from the W slots (a replayed branch that mispredicted, a
replay that faulted). Only ``mln_issue`` sees that decision in its own cycle,
to register its flush and the redirect. Everything the fail changes in
``mln_spec`` is registered with it and acts in the shadow cycle: the WRF
restore from the ARF or the CPF, the DQ clear, the rewind, the release of the
failed store-queue entries and read bits (through ``spec_ctl``) and the
epoch bookkeeping. The ``spec_event`` record of the fail is given in the
decision cycle, as before, so the records of that cycle are still dropped by
it.

A rewind sets the replay pointer of every surviving DQ back to its head,
which is the oldest entry whose replay has not retired. The head buffer,
which holds the entry at the replay pointer read one cycle ahead, is invalid
from the shadow cycle until the rewound entry has been read, so nothing at or
behind the old replay pointer can issue ahead of the rewound one. For example,
with DQ 0 replaying, W retires entry H in the decision cycle of an epoch-1
fail while the head buffer already holds H+5. In the shadow cycle DQ 0 is
rewound to H+1 and the buffer is dropped, H+1 is read in the cycle after,
and it issues two cycles after that.

The commit is decided one cycle ahead. A commit does not fire in a cycle
whose registered fail names its epoch, and the decision of the commit in the
decision cycle of a fail already sees that fail. A commit that fires in the
decision cycle of a fail that names the same epoch (an LSU request that
arrived in that cycle) wins, and the fail is then applied to the epochs still
open after the commit or dropped if none is left.

Two fails in consecutive cycles resolve by the older epoch they name. W makes
no decision in a shadow cycle, so a second fail there can only come from the
LSU, the interrupt or the scout state. If it names an epoch that the first
fail already failed, or a younger one, it is dropped. If it names an older
epoch (the first fail failed epoch 1 alone and the second names the oldest),
it is taken and acts in the following cycle, which is a second shadow cycle.

Events that arrive in a shadow cycle are neither lost nor applied twice:

* An LSU fail request is registered as usual and is taken next cycle, unless
  the registered fail already failed its epoch.
* A snoop, a fill or an eviction proceeds in the LSU. A fill of a failed
  epoch completes as a prefetch, and a read bit cleared by the fail is not
  set again, because no slot is valid.
* A pending interrupt or halt request stays pending and is taken at W once
  the shadow cycle is over. In speculative mode it fails every epoch from the
  registered interrupt, one cycle later than it would otherwise.
* A divider completion of a surviving divide is written. One of a failed
  epoch writes nothing and gives no late record.

Scout
~~~~~

W checks the room of the current DQ before each append into it: the first
append of the pair needs room for one entry, and the second, behind an append
of the first slot, room for two. The two room flags count every append and
retire up to the cycle before, so they hold exactly the room that W sees.
Appends into an epoch that a checkpoint of the same cycle opens are not
checked, because its DQ is empty. When an instruction should defer and the
current DQ has no room, or a store finds the store queue full (even one that
would defer, since it has no entry to fill in at replay), the current epoch is
marked not committable and the ahead thread becomes a scout. It keeps running:
what it would defer is dropped with its destination marked NA, stores are
dropped, misses go out as prefetches and faults are ignored, except that a
fault poisoned at issue stops it like the ahead thread. Scout gives no retire
records. It ends with a fail once the scout epoch is the oldest and its DQ
head is ready (or its DQ is empty), which in the small build is when the first
miss returns.

Inside speculation control
~~~~~~~~~~~~~~~~~~~~~~~~~~

This section describes how ``mln_spec`` implements the rules above at 400 MHz.
The aim is that nothing decided at W reaches a RAM address or an output of the
unit in its own cycle, except the fail decision itself, which ``mln_issue``
needs for its flush register.

DQ pointers
^^^^^^^^^^^

Each DQ keeps four pointers, each one bit wider than the index so that a full
queue can be told from an empty one.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Pointer
     - Points at
     - Moves
   * - head
     - oldest entry whose replay has not retired
     - by the behind-thread retires at W
   * - replay
     - next entry to offer to issue
     - by one on every replay take, back to the head on a rewind
   * - read
     - next entry to read from the RAM
     - by one on every read, back to the head on a rewind
   * - tail
     - next free entry
     - by the appends at W

A clear sets all four to zero. The order is always head, replay, read, tail,
and the free count, held in a flop, is the queue size less the entries from
the head to the tail. Everything that W, the commit and the scout fail read
from a DQ is a flop loaded from the next-state pointers and count: the room
flags (room for one and for two appends, half and three-quarters full), the
empty flag (head equals tail) and the replay-empty flag (replay pointer equals
tail). ``mln_spec`` selects the flags of the current or the oldest epoch with
a 2:1 mux, so no pointer compare or subtraction lies on the path from a DQ to
the W decision. The flags are exact, not conservative, because the next-state
count already includes the appends and retires of the cycle.

The appends and retires come with the W decision and the take with the issue
decision, late in the cycle, so the next empty flags are not compared from the
next-state pointers. A queue is empty in the next cycle when it now holds
exactly as many entries as the cycle removes beyond its appends, so the late
inputs only select among the empty flag and two compares of the free count
(one entry and two entries held) made from this cycle's flops. The
replay-empty flag works the same way with the take, the current flag and a
compare for one entry between the replay pointer and the tail. For example,
with two entries held, two retires and no append, the next empty flag is the
two-entries compare, and with a take and an append in the same cycle the
replay-empty flag keeps its value. A rewind loads the replay-empty flag with
the next empty flag, and a clear sets both.

The producer tag of a deferred instruction is its DQ number and the tail index
of that DQ, plus one for the second of two appends into the same DQ. The issue
stage writes the tag into the register state in the decision cycle, so the tag
must not wait for an adder behind the W decision. Each DQ keeps the tail plus
one in a flop next to the tail, which also gives the RAM row of the second
append. The tail and the tail plus one of the current epoch's DQ and of the DQ
that a checkpoint would open are four positions taken from flops, and the W
decision only picks one of them for each slot. Adding one to each candidate
ahead of the select would not help, because synthesis merges adders that feed
a select into one adder behind it. For example, with DQ 0 current at tail 13,
a pair that defers into it gets the tags (0, 13) and (0, 14), and a pair whose
slot 0 retires gets (0, 13) for slot 1. Every value that leaves a DQ for W,
the register state or the issue stage is thus a flop, selected by epoch and by
the W decision.

Head buffer
^^^^^^^^^^^

The entries between the replay and read pointers are in the head buffer,
which has three places. In age order these are the head register, a skid
register and the RAM output register (the entry read in the last cycle). The
head offered to issue is always the head register, so the replay entry
reaches the issue stage's operand select, and through it the first stage of
the FPU, from a flop and not from the RAM. The RAM is read at the read
pointer whenever the three places are not all full, the read pointer has not
reached the tail, and no rewind or clear is under way. All of these are
flops, so the read address and enable never depend on the take of the same
cycle.

The head register loads whenever it is taken or empty, from the skid
register when that is full and from the RAM output otherwise. The take only
enables that load, and the data select is the skid flag, a flop. The RAM
output moves into the skid register when the head register stays full and the
skid register is empty. If all three places are full and nothing is taken, no
read is made and the RAM output register keeps its data.

This keeps replay at one entry a cycle. In steady state the skid register is
empty, the head register holds the entry offered and the RAM output the next
one, and each cycle one entry is taken, the next one moves up and a third is
read. A cycle without a take fills the skid register, and the next take
empties it again. The price is one cycle of latency. An entry offered after
the buffer ran dry (after a rewind, or when replay has caught up with the
appends) is offered three cycles after it was written or two after it was
read, one cycle later than if the RAM output were offered directly. A replay
that starts after a miss is not affected, because the buffer has filled while
the miss was outstanding.

Flush and rewind
^^^^^^^^^^^^^^^^

``flush_i`` is the registered flush from ``mln_issue``, set in the shadow
cycle of every flush (our fails included). In that cycle the head is not
offered, nothing is appended, every DQ drops its buffer and sets its replay
and read pointers back to its head, and the DQs that the registered fail names
are cleared. No read is made in the shadow cycle. For a flush decided in cycle
N the rewound head is read in N+2, loaded into the head register at the end
of N+3 and offered in N+4.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - DQ 0, replaying, with a fail of epoch 1 alone decided in N
   * - N
     - W retires entry H and ``fail_o`` is set. The buffer holds H+4 and H+5.
   * - N+1
     - Shadow cycle: no head is offered. Replay and read pointers go back to
       H+1, the buffer is dropped and DQ 1 is cleared.
   * - N+2
     - H+1 is read.
   * - N+3
     - H+1 is in the RAM output and moves into the head register, and H+2
       is read.
   * - N+4
     - H+1 is offered, and H+3 is read.

Registered fail
^^^^^^^^^^^^^^^

The fail is decided in the decision cycle from our own flops and the W slots,
as before. ``fail_o``, ``fail_external_o``, the redirect, the restart sequence
number, the new epoch and the trace record of the fail leave in that cycle.
The fail is also registered in ``mln_spec`` (fail of every epoch, fail of
epoch 1 alone, failed epochs), and in the shadow cycle these flops drive the
restores, ``spec_ctl.fail`` and ``spec_ctl.fail_epochs`` and the clear of the
failed DQs. The head offered for replay, which also decides the poison and
scout fails, is gated in the shadow cycle by a flush flop of our own, loaded
with the fail and ``squash_i``. While speculative it equals ``flush_i``, which
is asserted, and it keeps ``flush_i`` off the paths to ``fail_o`` and the
redirect, which would otherwise exceed the two port budgets of 500 ps left
between them. The open, oldest and current epochs, the scout state and the
block after a fail are updated at the end of the decision cycle, so the mode
shown in the shadow cycle is the one after the fail.

Branch fail of epoch 1 alone
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Whether a failing branch is the one that the second checkpoint follows is
decided when the branch resolves in E1, not at W. We keep the first replayed
branch that resolved mispredicted since the last flush: a valid flag, whether
the younger checkpoint follows it, and its sequence number. Replays reach W in
order and the branch's fail flushes everything younger, so the next branch
fail at W is that branch, and W only reads the flag. This keeps the sequence
number compare off the path from ``branch_fail_i`` to ``fail_o`` and the
redirect. The issue stage must therefore report every replayed mispredict on
``branch_resolve_i`` in the cycle it resolves, which is asserted: a branch fail
comes only after a resolution, with the same sequence number. The same flops
start the redirect-latency count.

Commit meeting a fail
^^^^^^^^^^^^^^^^^^^^^

The commit decision in cycle N does not look at a fail decided in N. In N+1
the commit is held by a registered fail of either epoch, which is more than
the rule asks for, so that the ARF copy of a commit and a restore never fall
in one cycle. The commit is then decided again from the state after the fail.
A request of the LSU that arrives in the commit cycle does not hold the commit
(see below). The retire count that the commit hands to ``minstret`` includes
the W retires of the commit cycle itself.

Requests of the memory system
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The LSU decides a fail request one cycle before ``mln_spec`` sees it, and it
clears its marks from its own copy of the registered fail or commit. A request
can therefore name an epoch that has just failed or just committed, and
``mln_spec`` checks it against the epochs open when it arrives:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Request arrives
     - Outcome
   * - in the shadow cycle, naming an epoch the registered fail failed
     - dropped
   * - naming an epoch that committed in the cycle before
     - taken for the oldest open epoch and every younger one, or dropped
       when none is open
   * - in the commit cycle, naming the committing epoch
     - moved to the younger epoch, or dropped at thread sync
   * - otherwise
     - registered and taken in the next cycle, unless a fail of that cycle
       already fails its epoch

For example, epochs 0 and 1 are open and both have read line X. Epoch 0
commits in cycle S while the LSU finds a snoop to X, still marked for epoch 0.
The request names epoch 0 and arrives in S+1, when only epoch 1 is open, so
epoch 1 fails in S+2. With epoch 0 alone open the same request is dropped,
because every read of X has committed. In both cases the commit and the fail
fall in different cycles, and a registered request always names an open epoch.
An interrupt that becomes pending in the shadow cycle after a fail of epoch 1
alone is registered there and fails every epoch one cycle later.

Performance events
^^^^^^^^^^^^^^^^^^

The hpm increments leave from flops, so each one shows one cycle after its
event. The redirect-latency increment is computed in the decision cycle of the
fail and shows in the shadow cycle, which is the cycle the redirect is sent.
Appends are counted after the shadow-cycle gate. An increment is four bits
wide and saturates at 15, and no maximum is kept. A replayed branch that the
younger checkpoint follows and that is held at W behind an older replay that
misses again (one fill) therefore counts as 15, and the events cannot show by
how far it missed the 10-cycle target.

Checks
^^^^^^

Besides the invariants of the queues, ``mln_spec_dq`` asserts that what it
offers is always the entry at its replay pointer, that nothing is offered in
the cycle after a rewind or clear, that every appended entry is taken before
it retires and retires exactly once unless a clear drops it, and that after a
take the next entry is offered in the following cycle whenever it had been read
before the take. ``mln_spec`` asserts that ``flush_i`` follows every fail and
that no append, take, scout request, retire, record, branch resolution, branch
fail, replay fault, squash or replay take comes in a cycle with ``flush_i``,
that no slot event is counted for that cycle, that no commit meets a
registered fail and that a second fail in a shadow cycle is a fail of every
epoch after a fail of epoch 1 alone. The cover points of "Cover points of the
flush" that belong to ``mln_spec`` are there, together with
``cover_shadow_snoop_fail`` (a snoop-caused LSU request in a shadow cycle),
``cover_shadow_interrupt_speculative`` (an interrupt becoming pending in a
shadow cycle while speculative) and ``cover_commit_meets_request`` (an LSU
request for the committing epoch in the commit cycle). ``make unit-spec-cover``
checks that the unit test hits every one of them.

Memory ordering
---------------

Store queue
~~~~~~~~~~~

Stores take a store-queue entry at E3 in program order and are marked at W,
also in order. A store marked in non-speculative mode is committed at once; a
speculative one is tagged with its epoch and turns committed when that epoch
commits. A store marked in the very cycle its epoch commits is committed at
once too, so no marked entry is left with an epoch that has closed (the
assertion ``marked_epochs_open``). Only committed entries drain to the L1D, in order, one
read-modify-write per store because the data RAMs have no write mask, so no
store of an uncommitted epoch ever reaches the L1D or the bus. A snoop, fill or
eviction that meets a line between a drain's read and its write waits for the
write.

A committed store that misses would otherwise hold the drain for a whole
fill, so a stream of stores to new lines would run at one fill latency per
line. While the head waits for its fill, the drain therefore looks up the
committed entries behind it, one per two cycles through its own array port,
and starts a prefetch fill for every line that is neither present nor already
being fetched, as long as an MSHR is free. The lookup pointer names an entry
behind the head. It moves on after every lookup that found the line present
or on its way or could start its fill, it is pushed on when the head pops
onto it, and it waits at the first entry that is not committed. Only the
head is ever written, so stores still reach the L1D in order and each with
its own read-modify-write. A prefetched line that is evicted before the head
gets to it is simply fetched again. For example, with eight MSHRs and stores
to lines A to H behind a head that missed on line Z, the drain starts the
fills of A to G while Z is on its way, and each of them drains as soon as it
reaches the head.

.. list-table:: Store-queue entry
   :header-rows: 1
   :widths: 25 75

   * - State
     - Meaning
   * - free
     - Not in use.
   * - written
     - Taken at E3, not yet marked at W. A flush or fail hands it back.
   * - marked, epoch *e*
     - Past W in speculative mode. It commits with *e* or is released when
       *e* fails.
   * - committed
     - Waits for the drain.

A deferred store still takes its entry at E3, with its address or its data
marked unknown. When the behind thread replays it, it fills in the address and
data of that same entry and takes no new one. A fail hands back the entries of
the failed epochs and every entry not yet marked. These are always the
youngest entries, so the queue keeps a count of marked entries per epoch and
moves its tail back by their sum; nothing is searched.

Loads forward from the youngest older entry that covers them. Every load
reports the tail pointer it saw as its age mark, and a replayed load searches
only the entries older than that mark, so the stores that the ahead thread
wrote after it are invisible. Pointers carry a lap bit, so "older" is one
comparison per entry. A load that only partly overlaps an older store cannot
forward. In non-speculative mode it waits until the store has drained. In
speculative mode it waits the same way for a committed store, but an
uncommitted one fails every epoch: that store drains only after a commit that
the load itself may be holding up. A load that covers a store whose data is
unknown defers and picks the value up at replay.

Speculative-read and alias bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each L1D line has a speculative-read bit and a deferred-alias bit per epoch,
in flops so that a commit or a fail clears an epoch in one cycle. A
speculative or replayed load that takes data from the L1D sets the read bit of
its line for its epoch in the cycle of its tag compare. A load that passes an
older store whose address is unknown also sets the alias bit. A forward with
such a store older than it needs the line present to hold the bit, so without
it the load is handled as a miss.

A checkpoint is taken at W, while younger loads may already have compared
their tags in E3. An ahead load therefore marks both the epoch it was issued
in and the current one. The ahead loads that read the L1D are also kept in a
two-entry late queue (``mln_lsu_late``) until the next memory op leaves E3
after them (by then they have left W). If the mode turns speculative or the
current epoch changes while one is still there, its line is marked for the
new epoch through a second set port of the marks, so a late mark never waits
for the lookup owner's port and is never overwritten by the next load. For
example, with ``ld t0`` missing and ``ld t1`` and ``ld t6`` hitting right
behind it, ``t1`` may compare its tag in the take cycle and ``t6`` one cycle
later; both lines get the bit of the new epoch. Marking an epoch too many
only makes a fail or a skipped victim more likely.

A parked load whose lookup comes in the cycle it leaves W without its data
has deferred, and its replay reads the line again. It takes no entry. This is
the missing load on which the epoch is opened, which would otherwise mark its
own line for the new epoch and fail it on a snoop for nothing.

A load that needs an entry while both are busy pushes the older entry into a
spill register, which keeps the entry's age, its mark, its epoch and whether
its line was already removed, with the cause, but not its line. The spill
leaves the way an entry would. In any cycle in which the mode is speculative
or re-execute and the spill's mark does not name the current epoch, it fails
the current epoch, because its line can no longer be marked or watched. An
entry is therefore never lost, and the assertion ``late_entry_kept`` checks
that every entry pushed out is in the spill in the next cycle. The spill's
fail names the cause of the removal if the entry's line was removed before
the push (a snoop, say), and eviction otherwise. Several loads pushed out
before the spill has left share it, it keeps a mark only when all of them
had the same one, and it keeps the first removal. A flush empties the queue
and the spill, and no late mark is written in its cycle.

In the core two entries are always enough. Every memory op leaves E3 once and
in order, and an entry goes at the second such leave after it came. A load
that hits in E3 does not park, and a parked load looks its line up again only
while it waits at W, when E3 cannot move. Between the leaves of two
consecutive memory ops the queue can therefore hold the older op's entry
(from its E3 lookup or from its parked lookup) and the entry of the next op,
held in E3 after its lookup, but never a third. The spill is kept so that
the queue does not rely on this, and the testbench asserts it
(``late_core_never_spills``).

A line with a read bit is taken away only with a fail. Victim choice passes
over ways with read bits; when all four have one, a prefetch fill is dropped,
and a demand fill evicts one anyway and fails the oldest epoch that read it. A
snoop or synonym probe that removes a marked line fails that epoch too.
Because the sequencer holds the arrays for the whole operation and the bit is
set in the tag-compare cycle, a load that read a line before a snoop has its
bit set by the time the snoop decides.

A late mark is the exception, because it is set one or more cycles after the
load's lookup: a snoop can decide in the take cycle, or in the cycle the late
mark is written, on bits that do not hold it yet. The late queue therefore
watches every line the sequencer removes. Removing the line of an entry whose
bit is not yet in place fails the current epoch with the sequencer's cause
(snoop or eviction), at once when the mode is speculative, and otherwise as
soon as it becomes so while the entry is still in the queue or the spill.
One fail carries one cause, so where the spill fails in the same cycle as
an entry whose line is removed just then, the spill's cause is named.

A younger epoch can lose a contended line again and again while the older
epoch's replay needs the same line, and each of those fails restarts only the
younger epoch. After two snoop or eviction fails of the younger epoch without
a commit in between, the LSU names the oldest epoch in its next such fail.
The whole window then fails, and speculation stays off until the first
instruction has retired, which bounds the loop.

When a replayed store fills in an address that was unknown, it checks the
alias bits of its epoch and the younger one in both candidate sets of its line,
the ahead-thread load in E2 and the parked load's own lookup. Any hit fails the
store's epoch and the younger one. The check covers a whole set rather than a
line, and the load in E2 is matched by its line's offset within the page,
from its virtual address, so the check can fail too often but never too
rarely. It is made in every cycle the store spends in E3, so a store held
there can ask for the fail before it leaves. Replayed loads are kept from
reading past a store still unknown by the two rules under "Replay and
thread select", so this check leaves them out.

Parked load and MSHRs
~~~~~~~~~~~~~~~~~~~~~

A load that cannot finish at E3 (a miss, a line still filling, no free MSHR,
a partial overlap) still leaves E3 and becomes the parked load at W. E3 never
holds the pipeline for it, so the stall output is built from E3 registers
only. The parked load gets an MSHR, or joins the one for its line, and waits
for the fill; then it looks the line up again with a fresh store-queue search
and hands its data to W. From the fill's completion to that lookup the line is
guarded against eviction and snoops, so a fill is never lost before its
waiting load has read it. The issue side decides at W: with speculation off,
or for a replayed load, it waits for the data; an ahead-thread load defers as
soon as it holds an MSHR, so every deferred miss is already on the bus.

A miss of a scout load goes out as a prefetch and does not park. When an epoch
fails, its outstanding fills become prefetches, and a demand access that joins
one makes it a demand fill again. ``mshr_pending_o`` tells speculation control
which fills still wait for data; the DQ head that waits on one replays once it
drops.

A snoop to a line with a fill in progress acknowledges at once when no data
has arrived. Otherwise it waits for the fill to allocate and, if an access
that depends on no other fill (the parked load, the store-queue head or the
walker) waits on it, for that access. Deferred loads do not guard their line,
so with only those waiting the line is allocated, invalidated and acknowledged,
and each load misses again when it replays. Otherwise two cores that defer
loads of the same two lines in opposite orders would each hold the other's
snoop.

After an LR, snoops to the reserved line are held for up to 128 counted
cycles. The count runs while an access of the core waits on the memory system
(a miss, a walk, a full MSHR set) and while no memory op is in E1 to E3. The
LSU cannot tell a fetch stall from the other instructions of the loop, so it
counts both; a constrained LR/SC loop has at most 16 such instructions, far
below the limit, so it keeps its line until the SC unless it stalls. Cycles in
which memory ops move through the pipeline do not count, until a load or store
other than the SC follows the LR. From then on every cycle counts, because such
a sequence is not a constrained loop and may never reach an SC (a spin on the
lock word after an LR that found it taken, for example).

Side effects
~~~~~~~~~~~~

I/O accesses and accesses that need an A/D update are made only in
non-speculative mode. A speculative or replayed one is not performed; it comes
back poisoned, so every epoch fails and the core makes it once without
speculation. The bus response of an I/O access is registered before E3 uses
it, which costs one cycle per access and keeps the bus off the pipeline's
outputs. Faults found by speculative ops come back as exceptions, which
the issue side turns into poisoned deferred-queue entries. LR, SC, AMOs and
fences wait at issue for non-speculative mode. In E3 an LR, SC or AMO asks
for the L1D one cycle after it has become the oldest op with the store queue
empty (``ordered_q``), and an SC or AMO keeps the arrays locked through its
lookup cycle whether it hits or not. Both conditions must then stay true for
as long as E3 holds the op: nothing older can appear, and no store enters
the queue while E3 holds an op. The assertion ``ordered_over_hold`` checks
them in every cycle of the hold, not only when the access starts.

PMP for loads and stores is checked in E2 on the DTLB output and registered
into E3, next to the translation, so nothing in E3 that comes from the tag
compare, the DTLB or PMP decides whether the pipeline holds. Neither does the
mode: a poisoned op, and a speculative store that finds the store queue full,
stall E3 for one cycle and answer from the result register in the next. An op
that finishes in its first E3 cycle answers straight from that cycle's lookup
and search; one that is done after waiting (an MSHR, the uncached response, an
LR) answers from the result register one cycle later.

Flush and kill in the LSU
~~~~~~~~~~~~~~~~~~~~~~~~~

The LSU sees a flush only through ``flush_i``, which is its own copy of the
registered flush and is high in the shadow cycle. In the decision cycle the
LSU runs as usual, so the memory ops younger than the flush point still move
on and act. Each of those acts is undone by the flush or is harmless:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Act in the decision cycle
     - Why it is safe
   * - A store leaves E3 and writes its store-queue entry.
     - W never marks it, and the flush hands back every entry not marked at
       W, this one included.
   * - A load sets a speculative-read or alias bit, or enters the late-mark
       queue.
     - An extra bit only makes a later fail or a skipped victim more likely.
       A fail in the shadow cycle clears the bits of its epochs, and the flush
       empties the late-mark queue.
   * - A miss allocates or joins an MSHR.
     - The fill completes like any other and the line is allocated. A fill of
       an epoch that fails turns into a prefetch.
   * - E2, E3 or the parked load is granted the arrays, and a hit updates the
       PLRU bits one cycle later.
     - Only the replacement order changes.
   * - E1 sends its DTLB lookup, which the DTLB answers in the shadow cycle.
     - The DTLB has its own copy of the registered flush and starts no walk
       from that answer.
   * - E3 or the parked load asks for a fail (alias, partial overlap).
     - The request is registered and reaches speculation control in the
       shadow cycle, where a request for an epoch that the registered fail
       has already failed is dropped. A fail that only the killed op would
       have needed costs a restart and nothing else.
   * - An LR, SC or AMO is granted its lookup, or the uncached engine takes an
       I/O access.
     - Both need ``lsu_oldest_i``, so W is empty and only an interrupt or a
       halt request can flush. The flush then meets the access before it has
       done anything: an LR, SC or AMO is in its lookup cycle, whose result
       is ignored, and the uncached engine takes back a request it has not
       yet offered to the bus. ``lsu_irrevocable_o`` is high from the cycle
       after the start, so no later flush is decided.

In the shadow cycle ``flush_i`` drops E1, E2, E3 and the parked load, and
masks at each request what their state would still ask for in that cycle: no
store-queue write or update, no mark, no MSHR request, no DTLB lookup, no
uncached request, no reservation and no fail request. ``lsu_rsp_o.valid`` is
low. Array reads are still asked for and granted, because a flush gate in
front of the arbiter would lie on the path through the array address and the
store-queue search; the L1D marks such a read as dropped when it grants it,
and its hit then leaves the PLRU bits alone. This includes the lookup of an
LR, SC or AMO whose ``ordered_q`` was set in the decision cycle of an
interrupt or halt. The arrays can grant it, locked for an SC or AMO, but
``started_o`` stays low, and E3 is empty in the next cycle, so nothing renews
the lock and it ends. The assertion ``serializing_only_when_oldest`` therefore
checks ``started_o``, and ``cover_serializing_shadow_kill`` marks the case.
The E3 state machine never sees the flush either. A fail needs no kill of its own, because the registered fail
in ``spec_ctl_i`` always comes with ``flush_i``; in the LSU it only releases
the store-queue entries, read bits and MSHR demands of the failed epochs.

The sequencer, the drain, the walker port and the MSHRs hold no slot and run
through the shadow cycle, so a snoop, a fill or an eviction in that cycle is
applied once, as in any other cycle. If it removes a line that an epoch
failing in that cycle has read, the fail merge drops its request, since
``spec_ctl_i`` already names that epoch; one that names an older epoch is
registered and reaches speculation control in the next cycle. The parked
load's guard is dropped with the load, so its line may go from then on.

The registered kill of an E1 mispredict comes in the kill cycle on
``kill_e2_i`` for the younger op of the branch's pair, which has moved to E2,
and on ``kill_e1_i`` for the op in E1: one issued in the resolving cycle, or
the younger op itself when E1 held. The named stage asks for nothing in that
cycle (no DTLB lookup from E1, no PLRU update from an E2 read, no alias
check against the E2 load) and is dropped at its end. The DTLB lookup that the killed op
sent from E1 in the resolving cycle can still start a walk in the kill cycle.
This is harmless: a lookup from E1 never carries the right to set A or D
(``dtlb_req_ad_allowed_o`` is given only to the oldest committed op in E3),
so the walk can only fill the TLBs from the page table, as any speculative
translation may.

The cover points ``cover_shadow_store_e3`` and ``cover_shadow_load_mark_e2``
sit in ``mln_lsu_pipe``, and ``cover_shadow_snoop`` and ``cover_shadow_fill``
in ``mln_lsu``. Whether a load in E2 would hit is only known in E3, so the load
cover takes a load whose line E3 has just found in the L1D. The LSU testbench
counts the same four coincidences and fails a run that misses any of them.

.. list-table:: Flush and kill ports of the LSU
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Function
   * - ``flush_i``
     - in
     - Registered flush, from a flop in ``mln_issue``. High in the shadow
       cycle: every op in E1 to E3 and the parked load is dropped and changes
       nothing.
   * - ``kill_e1_i``
     - in
     - Registered E1 kill, high in the kill cycle: the op in E1 is dropped.
   * - ``kill_e2_i``
     - in
     - Registered E1 kill, high in the kill cycle: the op in E2 is dropped.
   * - ``hpm_o``, ``fill_store_error_o``
     - out
     - From flops, one cycle after the miss, the occupancy, the drain or the
       dropped store they report.

Speculation ports of the LSU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Function
   * - ``spec_ctl_i``
     - in
     - Mode, oldest and current epoch, and one-cycle commit and fail pulses.
       E3 treats every ahead op as speculative while the mode is not
       non-speculative. The fail is the registered one and comes in the
       shadow cycle together with ``flush_i``, which drops the ops. An E3 op
       dropped that way may still show a response in that cycle, which the
       flush discards (assertion ``killed_response_flushed``), and inside the
       LSU such an op sets no mark, late entry, park entry or store.
   * - ``spec_fail_o``
     - out
     - A fail found by the memory system (snoop, eviction, alias, partial
       overlap), registered: it names an epoch, which fails with every
       younger one.
   * - ``sq_retire_i``
     - in
     - The store at W that took an entry, in order: committed at once when
       not speculative, else marked with its epoch.
   * - ``mshr_pending_o``
     - out
     - One bit per MSHR, high while it waits for fill data.
   * - ``park_o``
     - out
     - The parked load: it holds an MSHR (it may defer), or it is done with
       data or an access fault.
   * - ``park_release_i``
     - in
     - The parked load left W (retired, deferred or flushed).

Synonyms
~~~~~~~~

The large L1D is 8 KiB per way, so bit 12 of the set index is virtual and a
physical line has two candidate sets. A line lives in only one of them: a miss
probes the other set and evicts a copy found there, and a snoop probes both.
The tags of the four ways share one RAM row. When a fill allocates, it reads
the row again and replaces only its victim way's tag, and no other write
reaches that row in between, so two fills to one set cannot undo each other.

MMU and privilege
-----------------

The ITLB and DTLB are fully associative and miss to the shared L2 TLB, then to
the walker. The walker reads page-table entries through the L1D, keeps non-leaf
entries in a walk cache, and supports 4 KiB, 2 MiB and 1 GiB pages with ASIDs
and global pages. It sets A and D with a compare-and-swap in the L1D, only for
the oldest instruction (or for a fetch with the pipeline empty). PMP is checked
on the physical address in E2 for loads and stores, in F1 for fetch on a
predicted physical page with the result used in F2 (see Front end), and on
every page-table read. The privilege unit hands every unit the PMP registers
as they are, in debug mode too, and the LSU and the I-cache let debug-mode
accesses pass on their own. A page-table read is always checked as an S-mode
read against those registers, because a walk only ever serves an access made
outside debug mode. The I-cache checks against its own copy of the PMP
registers, privilege and debug mode, registered one cycle earlier. A lookup
made in the cycle that this state changes is answered with a replay and
checked again, so the first fetch after a trap, a return or a PMP write can be
looked up twice. ``sfence.vma`` and writes to ``satp`` or the PMP registers
flush the TLBs and the walk cache, every such write whether or not it changes
the register, because the privilege unit decides this from the CSR address
alone to keep the check within its port budget.

The MMU gets its own copy of the registered flush on ``flush_i``. In the
shadow cycle the DTLB lookup in E2 belongs to a killed slot, so it starts no
walk (and with it no A/D update and no change to the L2 TLB's entries or
replacement state) and counts no DTLB miss. The request in E1 of that cycle
is not registered at all. In the decision cycle the E2 lookup belongs to an
instruction younger than the flush point. It may start a walk, which only
fills the TLBs, and never one with an A/D update, because that instruction is
not the oldest. It may also drop the kept fault, which only costs a second
walk at the next lookup.

A flush kills every access that could still use a walk, so the DTLB drops the
fault it keeps in the shadow cycle and marks an unfinished job cancelled
(``walk_cancel_o``, held until the walk ends). A cancelled walk goes on as a
prefetch. It can fill the L2 TLB, the walk cache and the DTLB, but the DTLB
keeps no fault from it, and the walker starts no A/D update for it. When the
access is made again it walks again or hits the entry that the prefetch
filled. For example, a debug halt taken while a load's walk waits for a PTE
fill leaves no fault behind, and after ``dret`` the load translates as it
would have without the halt. The ITLB likewise drops the fault
of a fetch walk whose fetch has been redirected (``cancelled_q``). Such a
walk can still set A, which the privileged architecture allows for a
speculative access, and a fetch never sets D.

A store's D update must be exact, so an interrupt or halt may never cancel a
store after its update has been made. The walker decides a compare-and-swap in
the cycle in which the leaf PTE arrives and offers it to the LSU in the next
cycle. The cancel of a flush that W decides in the same cycle as the swap
reaches the walker in that next cycle, because it comes from the registered
flush, so the walker withdraws the swap instead of offering it and ends the
job as a prefetch. W counts the swap as irrevocable from the first cycle in
which the walker holds it, reading ``compare_swap`` of the page-table request
without valid, and the LSU raises ``lsu_irrevocable_o`` from the cycle after
its port takes the swap until the answer. W takes no interrupt or halt while
either is high. The walker's flag is therefore also high in the cycle of a
withdrawal, which is always a shadow cycle in which W takes nothing anyway.
It comes straight from a flop of the walker to the issue stage, rather than
through the cancel logic, to keep W's interrupt decision short. The store
waits for its walk in E3, where an irrevocable cycle marks the slot
performed, so after the update it completes before any interrupt is taken. A
store that a trap cancels during its walk thus leaves its PTE as it was.

The privilege unit gets its copy on ``flush_i`` too. In the shadow cycle it
acts on no request from W (trap, ``mret``, ``sret``, ``dret``, CSR access),
and the hpm events that the issue stage and the DTLB count from a pipeline
slot in the slot's own cycle count nothing. These are cascaded pairs, DTLB
misses, mispredicted branches, dual issue, load-use bubbles and the FP events
32, 33 and 35 (``HpmSlotEvents`` in ``mln_priv_pkg``). Speculation control
registers its events, so a checkpoint take or a deferred or replayed
instruction of the decision cycle reaches the counters in the shadow cycle
and counts there. The other events (cycles per mode, commits, fails, MSHR
occupancy, redirect latency, I-cache and walk events) and ``minstret`` count
as usual, because a commit or an external fail can fall in a shadow cycle.
In the decision cycle only the flushing W slot and the older one reach the
unit, so nothing there needs undoing.

An interrupt or a debug halt request is a level that the unit shows on
``irq_pending_o`` until it is taken. One that becomes pending in a shadow cycle
is shown but not taken, since W holds nothing, and it is taken at the first
valid W after, on the first instruction of the restart. It cannot be taken
twice either. The trap taken in the decision cycle updates ``mstatus``,
``dcsr`` and the debug mode at the end of that cycle. The request shown in
the shadow cycle was made with the old state, so it may still show the
interrupt that the trap masked or the halt request that debug mode now
ignores. W takes nothing in the shadow cycle, and nothing changes the
privileged state there, so the request is right again in the next cycle. Speculation control also reads
the request, but only while speculating, and the mode and the enables change
only without speculation.

.. list-table:: Checks of the registered interrupt request
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``pick_one_ahead``
     - The previous cycle's pick for the next cycle equals the selection from
       this cycle's ``mip``, ``mie`` and ``mideleg`` with the previous cycle's
       mode and global enables.
   * - ``halt_shown``
     - A pending halt request or finished step is shown as the halt cause
       unless the debug mode changed at the last edge.
   * - ``mode_changes_flush``
     - Outside the shadow cycle the mode, the global enables, the debug mode
       and the step state are those of the previous cycle.
   * - ``count_request_exact``
     - Outside the shadow cycle the previous cycle's icount request for the
       next cycle equals the icount fire of the current state.
   * - ``shadow_keeps_interrupt``
     - An interrupt shown in a shadow cycle whose lines, mode and debug state
       did not change is still shown in the next cycle. ``shadow_keeps_halt``
       holds the same for a halt request.
   * - ``cover_shadow_stale_request``
     - A shadow cycle in which the request still reflects the old mode.

Front end
---------

The I-cache checks PMP in F1, before the ITLB has translated the fetch
address. The checker takes the block's page offset from the fetch address and
its physical page from a prediction. Without translation the page is the
fetch address itself. With translation it is the page of the last block that
F2 translated (``pmp_page_q``). F1 also compares the predicted page with the
ITLB's page and registers the result, and F2 answers a lookup whose page was
mispredicted with a replay, as it does for one made in the cycle the PMP
state changed. By then ``pmp_page_q`` holds the right page. This keeps the
ITLB's match out of the checker's path. With translation on, a fetch that
moves to another physical page costs one replay, two cycles.

``mln_icache`` holds the arrays, the ITLB, the PMP check, the miss registers,
the prefetch and the valid bits. Its F2 (tag compare, the answer to fetch and
what a replayed lookup waits for) is ``mln_icache_lookup``.

When F2 of fetch replays a block or restarts at a predicted target, the
lookup that F1 makes in the same cycle is on the wrong path. Fetch squashes it
from a register (``ic_squash_o``), in the next cycle, when the lookup is in
F2 of the I-cache, which then gives no answer for it and starts no walk, fill
or PMP scan. This keeps fetch's F2 decision (predecode, BTB check and
replay) off the I-cache's inputs in its own cycle.

Fetch takes two redirects. ``redirect_i`` is the registered flush and arrives
in the shadow cycle. ``e1_redirect_i`` comes from the branch unit in the cycle
a branch mispredicts in E1, and fetch uses it only to load the fetch PC and to
drop its F2 block, its queue and the I-cache lookup of that cycle. The branch
update (``bp_update_i``) is registered, and the return-stack repair, the
history repair and the predictor training act from that register one cycle
later. F1 of the branch target runs in that same cycle and reads the predictor
with the repaired history through a bypass, so a mispredict costs the same
cycles as before.

When fetch takes an E1 redirect it registers its own kill. In the next cycle,
and in every shadow cycle, it takes no E1 redirect and registers no branch
update, whatever arrives. The flush redirect wins over an E1 redirect in the
same cycle.

The decision cycle of a flush is an ordinary cycle for fetch. A branch in E1
may mispredict and redirect fetch, and its update is registered, but the flush
redirect of the next cycle wins, and the update then only trains the
predictor: its return-stack and history repair is dropped, because fetch
restarts elsewhere with the pointer and history that the flush carries. The
I-cache keeps looking up, filling, prefetching and walking for the blocks
fetched in that cycle. They are on the wrong path, and a fill or walk for them
is only a prefetch. A walk that sets the A bit needs the pipeline empty and
fetch idle, which the flushing instruction at W rules out.

These cover points complete the table in "Cover points of the flush":

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Name
     - Unit
     - Coincidence
   * - ``cover_shadow_e1_mispredict``
     - ``mln_fetch``
     - An E1 redirect with a mispredicting branch update in a shadow cycle.
       ``mln_exu`` drops both in the core, so only the fetch testbench
       reaches it.
   * - ``cover_kill_e1_mispredict``
     - ``mln_fetch``
     - An E1 redirect in the cycle after fetch took one.
   * - ``cover_decision_e1_mispredict``
     - ``mln_fetch``
     - An E1 redirect taken in the decision cycle of a flush.
   * - ``cover_kill_and_flush``
     - ``mln_fetch``
     - A kill cycle that is also a shadow cycle, with the registered branch
       update. The flush redirect, its history and its return-stack pointer
       win (assertion ``flush_repair_wins``).
   * - ``kill_in_stage2``, ``kill_while_held``, ``flush_with_work``
     - ``mln_fpu``
     - A kill of stage 2, a kill while the FPU is held, and a flush with
       operations in the pipe.
   * - ``cover_kill_divide_younger``
     - ``mln_fpu``
     - A kill cycle that also flushes a busy divider, which is how the
       issue stage cancels an ``fdiv`` or ``fsqrt`` of the killed slot.
   * - ``cover_shadow_dtlb_miss``
     - ``mln_mmu_dtlb``
     - A DTLB lookup in a shadow cycle that would have started a walk.
   * - ``cover_walk_cancelled``
     - ``mln_mmu_walker``
     - A data walk waiting for a PTE read in the shadow cycle of the flush
       that kills its access. A trap, an interrupt or a debug halt reaches
       it, and under speculation a fail or a squash can too.
   * - ``cover_walk_swap_withdrawn``
     - ``mln_mmu_walker``
     - A compare-and-swap that the walker decided for a data walk and
       withdraws before offering it, because an interrupt or halt taken in
       the cycle of the decision cancelled the access.
   * - ``cover_shadow_irq_arrives``
     - ``mln_priv``
     - An enabled interrupt that becomes pending in a shadow cycle.
   * - ``cover_shadow_halt_arrives``
     - ``mln_priv``
     - A debug halt request that rises in a shadow cycle.

Bus interface
-------------

The AXI4 master is 128 bits wide. Reads use IDs 0 to 7, one per outstanding
read, shared by I-cache fills and prefetches, L1D fills and uncached loads.
L1D fills ask the L2 for a unique copy, so the L2 snoops a line out of this
core before any other agent uses it. The fill requests of each cache enter
a two-entry buffer whose ready is a flop, so no path runs from the request to
its ready. A write-back of a line whose fill waits in either buffer is held
back like one behind the AR register, and while it is held it does not hold
back that fill, because each would otherwise wait on the other (a snoop that
evicts a dirty line just after an I-cache fill of it was buffered). Dirty lines leave through a four-line
write-back buffer, which also holds back any read of a line whose write has
not received its B response. The snoop port is handled one snoop at a time:
both L1 caches invalidate the line, dirty data is written back, and the
acknowledge follows the B response. The interface specification gives the
exact behaviour at the ports.

Floating point
--------------

The FPU (``mln_fpu``) executes the F and D extensions for both formats in one
datapath of double width. A single value is unboxed at the input, its 24-bit
mantissa is placed at the top of the 53-bit field and its exponent keeps the
single bias, so the only differences between the formats are the rounding
point and the exponent limits in the last stage. The unit has two ports: a
pipelined one, which accepts one operation per cycle and returns every result
exactly four stages later, and a valid/ready port for divide and square root,
which runs one operation at a time. The ports, the request fields of each
operation and the rules for results and flags are given in the interface
specification (section FPU).

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Stage
     - Multiply-add (also ``fadd``, ``fsub``, ``fmul``, conversions to FP)
     - Other operations
   * - 1
     - Unpack and classify, special results, exponent difference and addend
       shift amount, eight partial products of up to 27 x 14 bits for the
       53 x 53 multiply.
       Conversions take the integer magnitude or the source mantissa here.
     - Compare, ``fmin``/``fmax``, sign injection, ``fclass`` and the moves
       finish here and ride along. FP to integer shifts the mantissa against
       the binary point.
   * - 2
     - Sum of the partial products, addend shifted into the sum window with
       its lost bits ORed into a sticky bit.
     - FP to integer rounds the integer part.
   * - 3
     - Product and addend added, leading zeros counted.
     - FP to integer negates and saturates.
   * - 4
     - Normalize, round, pack, overflow and underflow.
     - Result select.

``fadd`` and ``fsub`` multiply the first operand by one, and ``fmul`` adds a
zero of the product's sign, so that a zero product keeps its sign in every
rounding mode. The sum window is 3p + 5 bits wide (p = 53): the 106-bit
product sits above two guard bits, and the addend's unit bit lines up with the
product's when the exponents are equal, with p + 3 bits of room above it. An
addend more than p + 3 binades above the product turns the product into sticky
bits, and one that falls below the window is sticky itself. With an effective
subtraction we compute both P - C and C - P in stage 3 and pick the positive
one, so no negation follows the adder. C - P can only win when no addend bit
was lost, and when bits were lost the carry-in of P - C is held back, which
leaves that difference truncated with the sticky bit set.

The rounder takes the window, its leading-zero count and the exponent of the
window's top bit. It extends the window by p + 1 zero bits on top and makes one
left shift: by the leading-zero count for a normal result, or by the exponent
for a subnormal one, which puts the bit of the minimum exponent on the hidden
bit. A window wholly below the subnormal range is not shifted at all and
leaves every bit in the sticky. The increment is added to exponent and
fraction together, so a carry moves a subnormal to the smallest normal number
or a mantissa into the next binade without extra logic. Tininess is decided
after rounding: a subnormal result is not tiny when its fraction is all ones
and rounding one bit further down would carry into the minimum normal. The
divider uses the same rounder.

The stage registers hold data only. The valid bits of the four stages are
reset and move when ``hold_i`` is low. The flush and the kills come from
registers in the issue stage and act in the cycle after the decision.
``flush_i`` marks the shadow cycle: it clears every valid bit and hides the
result of the operation in W, which is younger than the flush point. In the
cycle after an E1 mispredict ``kill_e1_i`` or ``kill_e2_i`` clears the valid
bit of the stage that holds the doomed operation, 1 or 2, whether or not the
pipe moves. ``div_flush_i`` returns the divider to idle and hides a finished
result that has not been taken. The issue stage raises it in the shadow cycle
for a divide that has not retired, and in a kill cycle for an ``fdiv`` or
``fsqrt`` of the killed slot, which the divider may already have accepted. Nothing is sent to the FPU in a shadow or a
kill cycle. In the decision cycle of a flush the FPU runs on: operations
younger than the flush point move up, one may enter stage 1 and a divide may
start, and the flush of the next cycle removes all of them before any is
retired. The multiply-add is built as two modules that meet at its
stage-1 register: ``mln_fpu_fma_front`` (stage 1) and ``mln_fpu_fma_back``
(stages 2 to 4), which registers its own result at the end of stage 4. The
other paths share one output register. The back half therefore has flops on
every edge, and the front half on its outputs.
The FPU can be held with a result in its output register, which then stays
valid and unchanged.

Divide and square root
~~~~~~~~~~~~~~~~~~~~~~

The divider accepts a request only when idle. In the next cycle it normalizes
subnormal mantissas with a leading-zero count and works out the result
exponent (for a square root, an odd exponent moves one bit into the
mantissa). Then a radix-2 restoring recurrence produces one quotient or root
bit per cycle, 55 for double and 26 for single, with one 55- or 58-bit
subtraction per cycle. The last cycle rounds with the remainder as sticky bit.
Special operands go through the same steps and take the result decided in the
first cycle, so the latency depends only on the format:

.. list-table::
   :header-rows: 1

   * - Format
     - Edge of ``div_rsp_valid_o`` after the accepting edge
     - Next request accepted
   * - double
     - 57
     - in the cycle after the result is taken
   * - single
     - 28
     - in the cycle after the result is taken

Timing
~~~~~~

``mln_fpu`` was synthesized alone with the settings of ``syn/config.mk``
(slang front end, ABC area script, no macros) and the port budgets of
``syn/constraints.sdc``, then timed at the slow corner without wire load.
Every stage meets 2,500 ps:

.. list-table::
   :header-rows: 1

   * - Path
     - Arrival (ps)
     - Slack (ps)
   * - Inputs to stage-1 registers (partial products), with the 1,000 ps
       input budget
     - 2,417
     - 61
   * - Stage 2 (product sum)
     - 1,287
     - 1,191
   * - Stage 3 (add and leading zeros)
     - 1,245
     - 1,233
   * - Stage 4 (round and result select)
     - 1,498
     - 981
   * - Divider recurrence
     - 1,295
     - 1,183
   * - Divider rounding
     - 1,497
     - 980

The netlist has 55,856 cells, 2,063 of them flops, in 6,117 square microns.
Nothing was placed or routed.
Because that is more than one layout run takes, the FPU is now laid out as
four sub-units, whose figures are given in "Mullion-CPU implementation",
section "Synthesis of the FPU sub-units". The table above predates that split
and the move of FPU stage 1 into the issue cycle.

Decode
~~~~~~

The decoder fills the FP fields of the micro-op for every F and D encoding,
the FP loads and stores and ``c.fld``, ``c.fsd``, ``c.fldsp`` and ``c.fsdsp``.
The parameter ``FpuPresent`` of ``mln_decode`` (default 0) makes all of them
illegal instructions. The core sets it to 1, and only the decoder's own unit
test leaves it at the default. The fields mean:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning for F and D instructions
   * - ``unit``
     - ``UnitFpu``, or ``UnitLsu`` for ``flw``, ``fld``, ``fsw`` and ``fsd``.
   * - ``rs1_fp``, ``rs2_fp``, ``rs3_fp``, ``rd_fp``
     - The operand or destination is an FP register. ``rd_write`` is set for
       every FP destination, ``f0`` included.
   * - ``fpu_op``, ``fp_double``
     - The request's ``op`` and ``fp_double``, taken from the fmt field.
   * - ``word``, ``mem_unsigned``
     - The request's ``int_word`` and ``int_unsigned`` for ``fcvt`` to and
       from integers (W, WU, L, LU).
   * - ``fp_rm``
     - The rm field (0 to 4, or 7 for dynamic) for operations that round,
       0 otherwise. rm 5 and 6 are illegal in decode.
   * - ``exec_class``
     - ``ClassDeferrable``, as for integer operations and loads.

The issue stage builds the request from the micro-op: the operands are the
values of rs1, rs2 and rs3 from the file each ``_fp`` flag names, and ``rm``
is ``fp_rm``, or ``frm`` when ``fp_rm`` is 7. Issue must raise an illegal
instruction when ``fp_rm`` is 7 and ``frm`` holds 5, 6 or 7, and when
``csr_ctx.fs`` is Off for any micro-op with one of the four ``_fp`` flags set
(every F and D instruction has at least one). ``FpuDiv`` and ``FpuSqrt`` go to
the divide port, everything else to the pipelined port. An ``flw`` result is
NaN-boxed when it is written to the FP register file.

FP control and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mln_priv_fp`` holds ``fflags``, ``frm`` and ``mstatus.FS``. It decodes
``fflags`` (0x001), ``frm`` (0x002) and ``fcsr`` (0x003) like the other CSR
blocks of ``mln_priv``, and returns FS and SD as extra read bits on
``mstatus`` and ``sstatus`` and the F and D bits on ``misa``. The parameter
``FpuPresent`` of ``mln_priv`` (default 0) keeps all of it absent. The core
sets it to 1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State
     - Behaviour
   * - ``fflags``
     - Five flags. ORed with the flags of retired FP operations and written
       through ``fflags`` and ``fcsr``.
   * - ``frm``
     - Three bits, every value writable. Read by issue for dynamic rounding.
   * - ``mstatus.FS``
     - Resets to Off. Written through ``mstatus`` and ``sstatus``. Retired FP
       work (an FP register write or accrued flags) and any write of
       ``fflags``, ``frm`` or ``fcsr`` set it to Dirty. SD reads 1 while FS is
       Dirty.

While FS is Off an access to ``fflags``, ``frm`` or ``fcsr`` is an illegal
instruction. A CSR write and retired FP work in the same cycle leave the CSR
write's value, because the CSR instruction is the younger one. That ordering
holds because a CSR instruction issues only with the pipeline empty and the
core non-speculative, so every older FP op has retired and every epoch has
committed its flags.

Integration in the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

F and D instructions issue and speculate like integer ones. A pair holds at
most one instruction with an FP operand or destination (an FPU op, an FP load
or an FP store), and it pairs with any integer instruction the other pair
rules allow. ``mln_issue_fp`` reads the FP file for that slot, three read
ports for rs1, rs2 and rs3, and sends a pipelined FPU op into stage 1 of the
FPU in the issue cycle. Stage 1 of the FPU therefore runs alongside the E1
register, stage 4 in E3, and the result sits in the FPU's output register
while the op is in W. W writes it through the normal register write port,
into the FP file or, for compares, ``fclass``, ``fmv.x`` and conversions to
integer, into the integer file.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - FP work
   * - Issue
     - FS Off, or a dynamic rounding mode while ``frm`` holds 5, 6 or 7, turns
       the micro-op into an illegal instruction. Otherwise the operands are
       read or taken from the bypass, ``rm`` is resolved from ``frm`` and a
       pipelined op enters FPU stage 1. An op that read an NA operand does
       not enter the FPU.
   * - E1
     - FPU stage 1 result registered. ``fdiv`` and ``fsqrt`` go to the
       divider from a registered copy of the request as they leave E1.
   * - E2, E3
     - FPU stages 2 to 4.
   * - W
     - Retire, defer or merge like any instruction. The result and flags come
       from the FPU output register. A divide or square root retires here
       with its destination still busy.

Because the FPU starts on its operands in the issue cycle, an FP operand can
only come from a flop: the FP file, the DQ entry of a replay, or the result
register of a producer that has already finished. That leaves two bypass
sources. The first is the one W slot with an FP destination. An FPU op there
has its result in the FPU output register (the multiply-add's own stage-4
register, or the shared one for moves, conversions to FP, sign injection and
``fmin``/``fmax``), and an FP load has its data in the W register, NaN-boxed
for ``flw`` on the way out. The second is a retired divide or square root
whose response waits in the divider's response register. It can be taken as
soon as the response is valid, even while the FP port is still busy, because
nothing else may write that register until the divide has. FP store data
comes through the same select.

The select sits behind the FP file read, and its controls come from the
issue slot and from the W and divide-scoreboard registers. The FP side keeps
its own copy of the W slot with an FP destination (the slot, its register,
its thread and whether its value is in a register), loaded from the next W
state at every edge, so that the compare with the issuing sources and the FP
write port start at that flop rather than behind the slot select. The DQ
entry's own operand of a replay is selected last, after the forwards and the
FP file. An FP writer in
E1 to E3 still holds the consumer, and so does a producer of the other
thread or a divide whose response has not arrived. Synthesized alone
(``make synth-unit PNR_UNIT=issue``, slow corner, before placement), the
issue stage takes 202 ps from the FP read data to the FPU request, 65 ps
more than without the bypass, and 239 ps from the integer read data. The
whole path from the FP file through issue into the first FMA stage has not
been timed inside the core.

The integer source of ``fmv.w.x``, ``fmv.d.x`` and the conversions to FP goes
through a second copy of the integer bypass select that sees registered
results only (E2 unless the op ran on the late ALU, E3, W and the divider's
completion). An FPU op whose youngest integer producer is still in E1, on
the late ALU or in slot 0 of its own pair waits for it to reach a register.
In the other direction, an FPU op with an integer destination (``fmv.x.w``,
``fmv.x.d``, the conversions to integer, compares and ``fclass``) is a ready
producer for the integer bypass while it is in W, with its value taken from
the FPU output register. Earlier stages do not offer it, since its result
kind is still none.

With no stall, a consumer issues this many cycles after its producer:

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Producer
     - Consumer
     - Cycles
   * - Any pipelined FPU op with an FP destination
     - FPU op, FP store data
     - 4
   * - ``flw``, ``fld`` that hit
     - FPU op, FP store data
     - 4
   * - ``fdiv``, ``fsqrt``
     - FPU op, FP store data
     - in the first cycle in which it has retired and its response is valid
   * - Integer op on an early ALU
     - integer source of an FPU op
     - 2
   * - Integer op on the late ALU
     - integer source of an FPU op
     - 3
   * - Load, multiply
     - integer source of an FPU op
     - 4
   * - Integer divide
     - integer source of an FPU op
     - in the cycle it completes
   * - FPU op with an integer destination
     - integer op
     - 4

So a dependent ``fmadd.d`` issues four cycles after its producer, one cycle
less than a read of the FP file allows, and ``measure-fp-chain`` reads this
from the cycle counter on ``fp_bypass_chain``.

Bypassed values carry their NA flag the way the integer bypass does. An op
in W that read an NA operand, or a load that deferred, passes NA, so its
consumer defers behind it. A consumer takes a value only from a producer of
its own thread, so a chain of replays bypasses inside the behind thread, and
the DQ entry still supplies every operand that was ready at deferral.

The pipeline drives the FPU controls directly. ``hold_i`` is the inverse of
the pipeline advance, so the FPU stages move exactly when E1 to W move and
the output register stays valid while W holds. ``kill_e1_i`` and
``kill_e2_i`` are the registered kill of the cycle after an E1 mispredict,
for the op that issued in the resolving cycle (stage 1) and for the younger
slot of the mispredicted pair (stage 2). ``flush_i`` is the registered flush
of the shadow cycle. ``div_flush_i`` comes from the divide scoreboard and is
set in the kill cycle too when the killed slot holds a divide or square
root. W takes an FPU result only for a valid W slot.

Speculation
^^^^^^^^^^^

``mln_regstate_fp`` keeps NA bits and producer tags for f0 to f31 in the WRF
and, in the large build, the CPF, with the same take, restore, commit and
merge rules as the integer side. It has one write port and one merge port,
which serve the one W slot with an FP destination. The take includes that
write when the slot is older than the instruction that takes the checkpoint.

An ahead-thread FP op that read an NA operand, FP or integer, carries the NA
flag to W and defers there into the DQ, marking its destination NA with its
tag. An FP load that misses takes a checkpoint or defers like an integer
load, and its FP destination becomes NA. In scout mode such an op is dropped
with its destination NA. While an FP op that read an NA operand is between
issue and W, the current epoch cannot commit, exactly as for an integer op.

The behind thread replays FP ops from slot 0. The operands that were ready at
deferral come from the DQ entry and the NA ones from the FP BRF (or the
integer BRF for an integer source). A replayed op merges its result into the
FP BRF, and into the WRF and CPF where the register is still NA with the
op's tag.

A multiply-add has three register operands. The DQ entry has room for three
operand values and three NA flags (``rs3_value`` and ``rs3_na`` next to
those of rs1 and rs2), so a deferred FMA keeps all three of its ready
operands in the entry and re-reads only its NA operands from the BRF at
replay. The entry is written whole into one row of one of the DQ's two 1R1W
banks, so no extra RAM port or second row is needed. The pipeline registers
carry the third operand value and its NA flag from issue to W for this.

The FPU flags of a retiring op go straight to ``fflags`` without speculation.
In speculative mode they are ORed into a flag register of the op's epoch,
along with whether the epoch did FP work that sets FS to Dirty (an FP
register write or any retired FPU op, as without speculation). The commit of
the epoch adds both to ``fflags`` and FS in the next cycle, and a fail clears
them, so a failed epoch leaves no flag and no change of FS behind. A commit
sends nothing to ``mln_priv_fp`` when its epoch has neither, which keeps FS
unchanged in programs that never turn the FPU on. Reads of ``fflags`` and ``fcsr`` and writes
of ``frm``, ``fflags`` and ``fcsr`` are CSR instructions, which stay
serializing, so they always see every older flag.

Divide and square root
^^^^^^^^^^^^^^^^^^^^^^

``fdiv`` and ``fsqrt`` work like the integer divide. Only one is in flight at
a time: it issues when the divider is idle and no other one is outstanding,
and it goes to the divider from a registered copy of its request as it leaves
E1. At W it retires without waiting, with its destination still busy in an
FP copy of the divide scoreboard (``mln_issue_scoreboard`` without a zero
register), so no instruction reads or writes that register until the result
is in. When the divider answers, the result is written on the first cycle in
which W leaves the FP port free: a WRF write for the ahead thread or a merge
for a replay. It also waits for a cycle in which the integer divider does not
complete, because both late writes share one trace record. The divider is
flushed only with a divide that has not yet retired, so ``mln_fpu`` has its
own ``div_flush_i`` for it.

A divide that read an NA operand is never sent and defers at W. A retired
divide whose epoch fails, even in the cycle it retires, still takes its
result from the divider but writes nothing. As for the integer divide, a checkpoint waits for an older divide
that has not written yet, and a replayed divide holds the commit of its epoch
until it has merged. Its flags go to the epoch it retired in, or straight to
``fflags`` if that epoch has committed by then. A divide that retires in the
commit cycle of its epoch is committed with it, so the scoreboard applies the
commit after it takes the retire record. ``cover_fp_divide_retire_at_commit``
in ``mln_issue_fp`` and ``cover_int_divide_retire_at_commit`` in
``mln_issue_writeback`` mark that cycle, and the assertion
``speculative_epoch_open`` checks that a retired divide still marked
speculative names an open epoch. A CSR instruction issues only
once no FP divide is outstanding, so it always sees these flags.
