Debug mode
==========

The core implements the execution-based hart interface of the RISC-V Debug
Specification (version 1.0, chapter "RISC-V Debug"). An external debug module
halts the hart, which then runs code that the module supplies from its own
address range, in M privilege, until a ``dret`` resumes it. The module talks to
the hart only through that code: the ROM it runs polls flags in the module's
range, and the module writes small programs into a program buffer there. The
core has no abstract commands and no system bus access of its own.

The debug CSRs and every entry and exit decision live in ``mln_priv_debug``,
one of the CSR blocks of ``mln_priv``. The rest of the core needs only a few
hooks: the issue stage holds a single step to one instruction, W decodes
``dret`` like ``mret``, and the I-cache lets debug mode fetch from the
module's range.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 15 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``debug_req_i``
     - in
     - logic
     - Halt request, a level. It is registered where it enters the core and
       ignored while the hart is in debug mode.
   * - ``dm_halt_addr_i``
     - in
     - ``xlen_t``
     - PC at debug entry and after an ``ebreak`` in debug mode. Static.
   * - ``dm_exception_addr_i``
     - in
     - ``xlen_t``
     - PC after any other exception in debug mode. Static.

The testbench ties ``dm_halt_addr_i`` to ``0x800`` and
``dm_exception_addr_i`` to ``0x808``. Both must lie in the debug module's
range, and must not change while the core is out of reset.

Entering debug mode
-------------------

The hart enters debug mode at W, always without speculation, for one of four
causes. Each entry writes ``dpc``, ``dcsr.cause`` and ``dcsr.prv`` (the
privilege before entry), moves the hart to M privilege and fetches from
``dm_halt_addr_i``. No other CSR changes: ``mepc``, ``mcause``,
``mstatus`` and their S-mode copies keep their values.

.. list-table::
   :header-rows: 1
   :widths: 14 8 40 38

   * - Cause
     - Code
     - Taken when
     - ``dpc``
   * - ebreak
     - 1
     - ``ebreak`` or ``c.ebreak`` retires in a privilege whose
       ``dcsr.ebreakm``, ``ebreaks`` or ``ebreaku`` is set
     - the ``ebreak``
   * - trigger
     - 2
     - a trigger with action 1 hits (triggers document)
     - the instruction that hit
   * - halt request
     - 3
     - ``debug_req_i`` is high
     - the oldest instruction that has not retired
   * - step
     - 4
     - the stepped instruction has retired or trapped
     - the next instruction, or the first instruction of the trap handler

A halt request goes the way of an interrupt. It is raised to W as an interrupt
with the internal code ``DebugHaltCause`` (31), which no enable masks, so a
speculative core fails every epoch at once and the halt is taken at the
committed PC. A cached load, fetch or walk in progress is cancelled as for an
interrupt, so the halt is taken within the 512-cycle limit that the
specification sets for interrupts. The end of a step uses the same path.

Priority of causes
~~~~~~~~~~~~~~~~~~

When more than one cause applies to the same instruction, the hart takes the
first of halt request, trigger, ``ebreak`` and step, which is the order of the
``dcsr.cause`` priority table in the RISC-V Debug Specification (section
"Debug Control and Status"). In practice this works out as follows.

* A halt request is taken in front of the instruction at W, so an ``ebreak``
  or a trigger hit of that instruction is not taken. The hart halts with
  cause 3 and ``dpc`` at the instruction, and the ``ebreak`` or the hit is
  seen again once the hart resumes.
* A halt request that is still high when ``dret`` retires halts the hart
  again with cause 3 before the instruction at ``dpc`` runs, also when
  ``dcsr.step`` is set. A halt request and a finished step that are pending
  together also give cause 3.
* An execute trigger with action 1 on an ``ebreak`` gives cause 2. The hit
  is found at fetch and replaces the instruction's own breakpoint.
* A stepped instruction that is an ``ebreak`` entering debug mode, or that
  hits a trigger with action 1, halts with cause 1 or 2 and ``dpc`` at that
  instruction, not with cause 4.

The debug specification also allows an older order that puts trigger and
``ebreak`` ahead of the halt request. We keep the table's order because it
lets the W stage take the halt without decoding the exception of the
instruction it stops, and that decision is already on the longest path of
the core.

For example, with ``dcsr.ebreakm`` set and the halt request held while
``dret`` resumes at an ``ebreak``, the hart halts twice at the same ``dpc``:
first with cause 3, and after the next ``dret`` with cause 1.

In debug mode
-------------

* Interrupts are masked, whatever ``mstatus`` and ``mie`` say.
* Speculation is off, whatever ``mlnspec`` holds. ``mlnspec`` keeps its
  value and applies again after ``dret``.
* An ``ebreak`` goes to ``dm_halt_addr_i`` and any other exception to
  ``dm_exception_addr_i``. Neither writes a CSR, and the hart stays in debug
  mode.
* Triggers do not fire (triggers document).
* ``mret`` and ``sret`` are illegal instructions. Like any other exception
  they send the hart to ``dm_exception_addr_i``, and no CSR changes, so the
  privilege, ``mstatus``, the trap CSRs and ``tcontrol`` keep their values.
  The debug specification leaves xRET in debug mode open. We refuse it so
  that the debug module's code always runs in M and the privilege after the
  halt is set only through ``dcsr.prv``.
* With ``dcsr.stopcount`` set, ``mcycle``, ``minstret`` and the hpm counters
  stop. Each instruction counts by the value of ``stopcount`` before it, so
  the CSR write that sets it is counted and the one that clears it is not.
  The ``dret`` itself is not counted.
* ``dcsr.mprven`` reads 0, so loads and stores are made with M privilege
  and without translation, whatever ``mstatus.MPRV`` and ``MPP`` hold.
  ``mstatus`` keeps its value. We tie ``mprven`` to 0 because the ROM reaches
  the debug module through plain addresses: with MPRV applied, a halt taken
  while M-mode code runs with MPRV set and a lower MPP would translate the
  ROM's accesses and fault on every one of them, and the hart could never
  report that it halted.
* PMP does not apply, locked entries included. The PMP configuration that
  ``mln_priv`` passes to the fetch and load-store units reads as all entries
  off in debug mode, and the PMP CSRs themselves keep their values.
* ``wfi`` completes at once.

A halted hart still answers snoops, and committed stores that were waiting in
the store queue at the halt drain into the L1D while the ROM runs.

Leaving debug mode
------------------

``dret`` (``0x7B200073``) is legal only in debug mode and is an illegal
instruction elsewhere. It is serializing like ``mret``. When it retires, the
hart leaves debug mode, moves to the privilege in ``dcsr.prv`` and fetches
from ``dpc``. When ``dcsr.prv`` is below M, ``mstatus.MPRV`` is cleared. The
I-cache is invalidated in the same cycle (see `The debug module's range`_).

Single step
-----------

When ``dret`` retires with ``dcsr.step`` set, the hart runs exactly one
instruction and halts again with cause 4. The issue stage sends the
instruction at ``dpc`` alone and then issues nothing more, and speculation
stays off, so nothing younger can retire. Once the instruction has retired or
trapped, the halt is raised through the interrupt path as above.

For example, stepping ``addi a0,a0,1`` at ``0x80001000`` halts with ``dpc`` =
``0x80001004``. Stepping an ``ecall`` from U mode takes the trap (``mepc``,
``mcause`` and ``mstatus`` are written as usual) and halts with ``dpc`` at
the handler's first instruction, before it runs. A stepped load that misses
waits for its data like any load without speculation.

Interrupts are masked during the step unless ``dcsr.stepie`` is set. With
``stepie`` set, an interrupt that is pending after ``dret`` is taken in front
of the stepped instruction, and the hart halts at the handler's first
instruction. A halt request during the step ends it with cause 3.

Registers
---------

The four debug CSRs can be read and written only in debug mode. An access in
any other mode is an illegal instruction.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - CSR
     - Address
     - Behaviour
   * - ``dcsr``
     - ``0x7B0``
     - Fields below. Resets to ``0x40000003`` (``debugver`` 4, ``prv`` =
       M).
   * - ``dpc``
     - ``0x7B1``
     - Bits 63 to 1 writable, bit 0 reads 0. Resets to 0.
   * - ``dscratch0``
     - ``0x7B2``
     - 64 bits, no effect on the hart. Resets to 0.
   * - ``dscratch1``
     - ``0x7B3``
     - As ``dscratch0``.

.. list-table:: ``dcsr`` fields
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Behaviour
   * - ``debugver``
     - 31:28
     - Reads 4.
   * - ``ebreakvs``, ``ebreakvu``
     - 17, 16
     - Read 0.
   * - ``ebreakm``, ``ebreaks``, ``ebreaku``
     - 15, 13, 12
     - Writable. ``ebreak`` in M, S or U mode enters debug mode.
   * - ``stepie``
     - 11
     - Writable. Interrupts are taken during a step.
   * - ``stopcount``
     - 10
     - Writable, resets to 0. Counters stop in debug mode.
   * - ``stoptime``
     - 9
     - Reads 0, because the core has no timer of its own.
   * - ``cause``
     - 8:6
     - Read-only. Cause of the last entry, 0 after reset.
   * - ``v``
     - 5
     - Reads 0.
   * - ``mprven``
     - 4
     - Reads 0. ``mstatus.MPRV`` does not apply in debug mode.
   * - ``nmip``
     - 3
     - Reads 0.
   * - ``step``
     - 2
     - Writable. Takes effect at the next ``dret``.
   * - ``prv``
     - 1:0
     - Writable with 0 (U), 1 (S) or 3 (M). A write of 2 keeps the old
       value.

Every other bit reads 0 and ignores writes.

The debug module's range
------------------------

The debug module owns the physical range ``0x00_0000_0000`` to
``0x00_0000_0FFF`` (``DebugRegionBase`` and ``DebugRegionSize`` in
``mln_pkg``), which lies in the I/O part of the memory map.

* Loads and stores to the range are ordinary I/O accesses: uncached, made
  once, by the oldest instruction, from W.
* Instruction fetch from the range is allowed in debug mode only. Outside
  debug mode it gives an instruction access fault, as a fetch from any other
  I/O address does.
* Fetches are I-cache line fills, so the debug module must answer 64-byte
  INCR reads of four beats like memory does.

The debug module may rewrite the program buffer between two runs of it, and
the hart must never run stale words. We keep this with two rules. First, the
I-cache is invalidated when ``dret`` retires, and no line of the range can be
filled outside debug mode, so every halt starts with no line of the range in
the cache. Second, within one halt, the ROM must run ``fence.i`` after the
module has written the program buffer and before it jumps there. The
``fence.i`` invalidates the I-cache as usual. A fill still in flight at an
invalidation completes without allocating.

Retire trace
------------

A debug entry gives a trap record (``trap`` = 1) with ``debug`` = 1. Its
``cause`` holds the ``dcsr.cause`` code of the table above, ``pc`` holds the
new ``dpc``, and ``is_interrupt`` and ``tval`` are 0. An exception in debug
mode gives an ordinary trap record with its own cause and ``debug`` = 0,
although no CSR is written. Instructions that run in debug mode, ``dret``
included, give ordinary records with ``priv`` = M.
