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

The core built today runs with speculation off: a missing load stalls the
pipeline at E3 until its line arrives. The speculation control unit, the FPU,
debug mode and the trigger module are specified here so that the interfaces
have room for them, and are listed in the known issues until they are built.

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
     - RVC expansion, two decoders, the two issue slots.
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
     - Working register file in flops. The behind-thread, architectural and
       checkpoint files with NA bits join it with speculation control.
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
     - CSRs, traps and interrupts, 16 PMP entries, counters.
   * - Bus interface
     - ``mln_biu``
     - 128-bit AXI4 master with 8 read IDs, 4-line write-back buffer, snoop
       port.

``mln_core`` instantiates the units and the reset synchronizer and nothing
else. Shared types live in ``mln_pkg`` with the build parameters.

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
     - Next PC, I-cache tag and data read, ITLB, BTB and predictor read.
   * - F2
     - Tag compare, way select, PMP, taken-branch redirect (one bubble),
       16-byte block into the fetch queue.
   * - D
     - Two instructions from the fetch queue, RVC expansion, decode into
       micro-ops, written into the two issue slots.
   * - I
     - Register read, scoreboard, bypass select, pairing, cascade steering.
   * - E1
     - Early ALUs, branch resolution and redirect, address generation,
       multiplier stage 1.
   * - E2
     - Late ALU, DTLB, L1D tag and data read, store-queue search, multiplier
       stage 2.
   * - E3
     - Hit and way select, alignment, store forwarding, PMP, miss detection,
       multiplier result.
   * - W
     - In-order retire of both slots, register write, CSR and system
       instructions, trap entry.

Slot 0 always holds the older instruction. Two instructions issue together
when they do not need the same unit: one memory operation, one branch and one
multiply or divide per pair. CSR instructions, fences, ``fence.i``,
``sfence.vma``, AMOs, LR, SC, ``ecall``, ``ebreak``, ``mret``, ``sret``,
``wfi`` and any instruction that already carries an exception issue alone and
only when E1 to W are empty.

When slot 1 reads the result of slot 0 and both are simple integer operations,
the pair still issues together: slot 1 is steered to the late ALU, which runs
in E2 and takes slot 0's E1 result directly. This is the ALU cascade, and it
is what lets a kernel of dependent add pairs reach an IPC near two. A load
feeding a simple operation issues its consumer one cycle later on the late
ALU, so a load costs one bubble; an early-ALU consumer issues two cycles
later. Results are forwarded from E1, E2, E3 and W.

Branches resolve in E1. A mispredicted branch redirects fetch from E1, which
costs five cycles, and kills the younger slot in E1 and everything in D and I.
The multiplier is pipelined over E1 to E3 and accepts one operation a cycle.
The divider is iterative: a divide retires at W with its destination still
busy in the scoreboard, and the quotient or remainder is written later through
a completion port that waits for a free register-file write port.

A load that misses, or waits for a page-table walk, holds E1 to E3, I and D
with speculation off, while W drains. Instructions with side effects that a
checkpoint could not undo (CSR writes, AMOs, LR, SC, fences, A/D updates and
I/O accesses) perform them only as the oldest instruction in the pipeline.
After every CSR write, ``xret``, ``fence.i``, ``sfence.vma`` and ``wfi`` the
core refetches the next instruction, so the instructions behind see the new
state.

Traps and interrupts are taken at W. A pending interrupt is taken at the oldest
instruction that has not retired, which does not execute. If that instruction
is a load or fetch still waiting for a miss or a walk, it is cancelled and its
fill completes as a prefetch. Only an uncached access, AMO, LR, SC or A/D
update that is already on its way delays the interrupt, so an interrupt is
taken within a few hundred cycles even behind a cold page-table walk, inside
the 512-cycle limit of the specification.

Register state
--------------

Each of the integer and FP sides will hold four files, all in flops so that a
copy takes one cycle.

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
     - issue, for NA operands of replayed instructions
   * - ARF
     - a copy of the WRF when speculation starts; a copy of the CPF at the
       commit of the older epoch
     - restore after a fail
   * - CPF
     - a copy of the WRF when the second checkpoint is taken (large build)
     - restore of the younger epoch; commit

Each WRF and CPF register carries an NA bit and a producer tag (DQ and entry).
A deferred instruction sets its destination NA with its own tag. A replayed
result clears NA in the WRF and CPF only where the tag still matches, so a
register is NA exactly while its producer waits unreplayed. Every one-cycle
copy (take, restore, commit) loads the next-state value of its source, so a
write or merge in the same cycle is never lost. Integer and FP register state
are separate modules so that each is placed and routed alone. Only the integer
WRF is built today.

Speculation
-----------

The mode machine has four modes: non-speculative, speculative (ahead thread
only), re-execute (behind thread replaying) and scout. The custom CSR
``mlnspec`` selects the policy: off, exclusive (the ahead thread stops while
the behind thread replays) or simultaneous (the issue stage picks one thread
per cycle, the behind thread first). The small build has only off and
exclusive.

An epoch is the run of instructions between two checkpoints. Epoch 0 starts at
the committed checkpoint (the ARF). Epoch 1, in the large build only, starts
at the CPF. Every in-flight instruction, DQ entry, store-queue entry, MSHR
request and speculative-read bit carries its epoch.

A load that misses at W takes the committed checkpoint, enters DQ 0 and marks
its destination NA. An instruction defers when it is a missing load (or hits a
line still being filled, or matches an older store whose data is NA) or when
any operand is NA. Everything else retires into the WRF. A load that misses
while every MSHR is busy holds the ahead thread at E3 until one frees, so every
deferred miss is already on the bus. The second checkpoint is taken just after
the first low-confidence deferred branch of the epoch, else the first deferred
branch, or when the current DQ is three-quarters full.

The behind thread replays the oldest DQ once its head is ready, taking NA
operands from the BRF. Epoch *e* commits when its DQ is empty, none of its
replayed operations is in flight and no in-flight instruction of the epoch
will still defer. At the commit its stores become committed, its speculative
bits clear, and the ARF takes the CPF. Thread sync is the commit of the last
epoch.

.. list-table:: Fail causes
   :header-rows: 1
   :widths: 60 40

   * - Cause
     - Epochs failed
   * - replayed branch mispredicted, with the second checkpoint just after it
     - epoch 1 only; fetch goes to the correct target
   * - replayed branch mispredicted, otherwise
     - all; fetch goes to the committed PC
   * - invalidation or eviction of a line read speculatively by epoch *e*
     - *e* and younger
   * - replayed store resolving to a line read by a younger load past it
     - the store's epoch and younger
   * - poisoned entry reaches replay
     - all
   * - interrupt or debug halt request
     - all
   * - load partly overlapping an uncommitted older store
     - all
   * - scout epoch becomes the oldest
     - all

A snoop that meets a fill waits only for an access that depends on no other
fill: the oldest non-speculative access, the DQ head or the SQ head. If the
oldest access waiting on the fill is a deferred load behind the DQ head, the
fill allocates, the line is invalidated and acknowledged at once, and the load
misses again when it replays. Otherwise two cores that defer loads of the same
two lines in opposite orders would each hold the other's snoop forever.

A fail restores the WRF with its NA bits from the ARF (or the CPF), together
with the global history and the return stack, flushes the pipeline, clears the
failed DQs, releases the failed store-queue entries and kills failed in-flight
operations. Speculation stays off until the instruction that caused the fail
has retired, so the oldest instruction always retires within one fill latency
plus the pipeline depth. A fault seen by the ahead thread does not trap: the
instruction enters the DQ poisoned. When replay reaches it, every epoch fails
and the core re-executes without speculation, so the trap is precise. When the
current DQ or the store queue is full, the ahead thread becomes a hardware
scout that prefetches and ignores faults until its epoch is the oldest.

Memory ordering
---------------

Stores enter the store queue in program order at E3 and are committed at W.
Only committed entries drain to the L1D, in order, one read-modify-write per
store because the data RAMs have no write mask. A snoop, fill or eviction that
meets a line between a drain's read and its write waits for the write. Loads
forward from the youngest older store that covers them; a load that only
partly overlaps an older store waits until that store has drained.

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
on the physical address in E3 for loads and stores, in F2 for fetch, and on
every page-table read. ``sfence.vma`` and writes to ``satp`` or the PMP
registers flush the TLBs and the walk cache.

Bus interface
-------------

The AXI4 master is 128 bits wide. Reads use IDs 0 to 7, one per outstanding
read, shared by I-cache fills and prefetches, L1D fills and uncached loads.
L1D fills ask the L2 for a unique copy, so the L2 snoops a line out of this
core before any other agent uses it. Dirty lines leave through a four-line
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
reset and move when ``hold_i`` is low. ``kill_e1_i`` clears the stage-1 valid
bit as it moves on, and ``flush_i`` clears them all together with the divider.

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

Decode
~~~~~~

The decoder fills the FP fields of the micro-op for every F and D encoding,
the FP loads and stores and ``c.fld``, ``c.fsd``, ``c.fldsp`` and ``c.fsdsp``.
The parameter ``FpuPresent`` of ``mln_decode`` (default 0) makes all of them
illegal instructions, which is how the core runs until the issue stage
executes ``UnitFpu``. The fields mean:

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
``FpuPresent`` of ``mln_priv`` (default 0) keeps all of it absent, so today
the three CSRs are unknown and FS reads 0.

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
holds only if a CSR instruction also waits for the FPU pipeline and the
divider to finish, since a divide writes its result and flags after younger
instructions retire. The inputs ``fp_dirty_i``, ``flags_valid_i`` and
``flags_i`` of ``mln_priv_fp`` are tied to 0 inside ``mln_priv`` until issue
drives them. With speculation, the flags of an epoch accrue at its commit.
