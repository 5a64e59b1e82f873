Triggers
========

The core has four triggers of the Sdtrig extension (RISC-V Debug
Specification, chapter "Sdtrig"). Each can be an ``mcontrol6`` address
trigger on instruction fetch, loads and stores, and trigger 0 can also be an
``icount`` trigger. The CSRs live in ``mln_priv_trigger``, one of the CSR
blocks of ``mln_priv``. The comparators sit where the address is first known
in a register, in F2 for instructions and in E2 for loads and stores, and a
hit travels down the pipeline as the exception of its instruction. Traps are
only taken without speculation, so a trigger that hits in the ahead thread
fires precisely, when the instruction runs again without speculation.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - CSR
     - Address
     - Behaviour
   * - ``tselect``
     - ``0x7A0``
     - Selects trigger 0 to 3. A write of a larger value is ignored.
   * - ``tdata1``
     - ``0x7A1``
     - Type and control of the selected trigger (tables below). Resets to
       type 15 (disabled) with every other field 0.
   * - ``tdata2``
     - ``0x7A2``
     - Compare address of the selected trigger, all 64 bits writable.
       Resets to 0.
   * - ``tdata3``
     - ``0x7A3``
     - Reads 0, writes are ignored.
   * - ``tinfo``
     - ``0x7A4``
     - Read-only. Version 1 in bits 31 to 24 and the types the selected
       trigger takes in bits 15 to 0: ``0x01008048`` (types 3, 6 and 15) for
       trigger 0, ``0x01008040`` (types 6 and 15) for triggers 1 to 3.
   * - ``tcontrol``
     - ``0x7A5``
     - ``mte`` (bit 3) and ``mpte`` (bit 7), both reset to 0. Every other
       bit reads 0.

All six are machine-mode CSRs. ``tdata1``, ``tdata2`` and ``tdata3`` of a
trigger whose ``dmode`` is set can be written only in debug mode. A write
from any other mode is dropped without a trap. ``dmode`` itself can be set
only by a write made in debug mode.

A ``tdata1`` write with a type other than 3 or 6, or type 3 on triggers 1 to
3, gives type 15. Type 15 takes ``dmode`` from the write, under the
debug-mode rule above, as the other types do, and reads every other field as 0.

``mcontrol6`` fields
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Behaviour
   * - ``type``
     - 63:60
     - 6.
   * - ``dmode``
     - 59
     - See above.
   * - ``hit0``
     - 22
     - Set when the trigger fires. Writable, so software clears it.
   * - ``size``, ``select``, ``chain``, ``hit1``, ``vs``, ``vu``,
       ``uncertain``, ``uncertainen``
     - 
     - Read 0. Only the address of an access of any size is compared.
   * - ``action``
     - 15:12
     - 0 (breakpoint exception) or 1 (enter debug mode). A write of 1
       without ``dmode`` in the same write, or of any other value, gives 0.
   * - ``match``
     - 10:7
     - 0 equal, 1 NAPOT, 2 greater or equal, 3 less than. A write of any
       other value gives 0.
   * - ``m``, ``s``, ``u``
     - 6, 4, 3
     - Privilege modes in which the trigger matches.
   * - ``execute``, ``store``, ``load``
     - 2, 1, 0
     - Kinds of access the trigger matches.

``icount`` fields (trigger 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Behaviour
   * - ``type``
     - 63:60
     - 3.
   * - ``dmode``
     - 59
     - As for ``mcontrol6``.
   * - ``hit``
     - 24
     - Set when the trigger fires.
   * - ``count``
     - 23:10
     - Instructions still to retire before the trigger fires.
   * - ``m``, ``s``, ``u``
     - 9, 7, 6
     - Privilege modes in which instructions are counted.
   * - ``pending``
     - 8
     - Set when ``count`` reaches 0, cleared when the trigger fires.
   * - ``action``
     - 5:0
     - 0 or 1, with the same rule as ``mcontrol6``.
   * - ``vs``, ``vu``
     - 26, 25
     - Read 0.

Matching
--------

A trigger takes part in a match when its mode bit for the current privilege
is set, the hart is not in debug mode, and, in M-mode, ``tcontrol.mte`` is
set or the action is 1. The privilege is that of the instruction, not the
effective privilege of a load or store under ``mstatus.MPRV``.

The address compared is the virtual address of the instruction (its first
halfword) for ``execute``, and the lowest byte address of the access for
``load`` and ``store``. Loads, ``flw``, ``fld`` and LR are loads, stores and
SC are stores, and an AMO is both. Fences have no address and never match.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``match``
     - The address *a* matches when
   * - equal
     - *a* equals ``tdata2``.
   * - NAPOT
     - *a* agrees with ``tdata2`` on every bit above the lowest 0 bit of
       ``tdata2``. For example ``tdata2`` = ``0x8000_101F`` covers the 64
       bytes from ``0x8000_1000`` to ``0x8000_103F``.
   * - greater or equal
     - *a* is at least ``tdata2``, unsigned.
   * - less than
     - *a* is below ``tdata2``, unsigned.

When several triggers match one access, the one with action 1 wins, and the
access takes a breakpoint exception only if none of them has action 1.

Where the match is made
~~~~~~~~~~~~~~~~~~~~~~~

``mln_priv_trigger`` registers one enable per trigger and access kind, with
the privilege, debug mode and ``mte`` already folded in, and passes them to
fetch and the LSU as ``trigger_cfg_t`` together with ``tdata2``, the match
kind, the action and a NAPOT care mask. The care mask is worked out when
``tdata2`` is written and held in flops, so the comparators see only flops.
The enables follow a CSR write, a trap or an ``xret`` one cycle late. All of
these redirect fetch, and the first instruction after the redirect reaches F2
two cycles later, so it already sees the new enables. For the cycle after a
trap into M-mode the enables are formed with ``mte`` already clear, since
``mte`` itself is only cleared at the end of that cycle.

``mln_trigger_match`` compares one address against all four triggers. Fetch
uses it in F2 on the 16-byte block address, with one lane per halfword: the
upper 60 bits are compared once per trigger and each lane adds a 4-bit
compare, so the eight halfwords cost little more than one address. The
per-halfword hit and action bits are written into the fetch queue with the
block, and the aligner turns the bits of an instruction's first halfword into
its exception. The LSU uses the same module in E2 on the registered virtual
address and registers the hit into E3, so a hit adds no path into the E3
hold.

Priority and precision
~~~~~~~~~~~~~~~~~~~~~~

An execute hit outranks an instruction access or page fault of the same
instruction, and a load or store hit outranks misalignment, page faults and
access faults, as the privileged architecture orders breakpoints. A load or
store whose base register is NA has no address yet. It is matched when the
behind thread replays it.

A hit becomes ``ExcBreakpoint`` with ``tval`` the matched address for action
0, or ``ExcTriggerDebug`` for action 1, which ``mln_priv`` turns into a debug
entry with ``dcsr.cause`` = 2 and ``dpc`` at the instruction. It then goes
the way of any other exception:

- An instruction with an execute hit waits at issue until the core is
  non-speculative and the pipeline is empty, like a fetch fault, so it traps
  in program order. Fetch keeps going behind it, and the trap flushes what
  was fetched.
- A load or store hit in the ahead thread leaves E3 as a faulting op, and W
  appends it to the deferred queue poisoned. When replay reaches the entry,
  every epoch fails and the core runs again from the committed checkpoint
  without speculation, where the hit is found again and trapped.
- A hit on a replayed op is a fault during replay, with the same result.

For example, with a load trigger on ``x``, the sequence ``ld t3,0(cold)``
(a miss), ``addi a6,t3,7``, ``ld a7,0(x)`` defers the first two, poisons the
third, fails at replay, and on the second run retires the miss and the
``addi`` and then traps at the load with ``a7`` unchanged.

Hit bits
~~~~~~~~

A hit carries no trigger number down the pipeline. Instead, W tells
``mln_priv_trigger`` with every trap whether the trapping instruction made a
load, a store or both (an AMO), and a breakpoint from neither is an execute
hit. In the cycle after a trap with cause ``ExcBreakpoint`` (not from
``ebreak``) or ``ExcTriggerDebug``, ``mln_priv_trigger`` compares the trap's
``tval`` against every trigger again and sets ``hit0`` on each one of that
kind that was enabled for the trap's privilege and action and passes its
address test. The enables are those registered when the trap was taken.
They are also the ones the instruction was matched with, because a CSR
write, a trap or an xRET refetches every younger instruction, so ``hit0`` is
set on exactly the triggers that matched.

For example, with a load-only and a store-only trigger on the same
doubleword, a store that hits sets ``hit0`` of the store trigger alone, and
an AMO sets both.

``tcontrol``
~~~~~~~~~~~~

Every trap into M-mode copies ``mte`` to ``mpte`` and clears ``mte``, and
``mret`` copies ``mpte`` back to ``mte``. A trap delegated to S-mode and a
debug entry leave both alone. So an M-mode handler entered through a
breakpoint, or through any other trap, cannot hit an M-mode breakpoint
trigger until it returns.

Instruction count
-----------------

While an ``icount`` trigger is enabled for the current mode and has a
nonzero ``count`` or ``pending`` set, the core runs with speculation off and
issues one instruction per cycle, so that every retired instruction is
counted exactly. Each instruction that retires in an enabled mode decrements
``count``, and traps are not counted. When ``count`` reaches 0, ``pending`` is
set, and while ``pending`` is set in an enabled mode the trigger fires before
the next instruction.

The request reaches W like an interrupt, with the internal cause
``TriggerCountCause`` (30), and is taken at the oldest instruction that has
not retired, which does not execute. ``mln_priv`` turns it into a breakpoint
exception (``mcause`` 3, ``mepc`` the next instruction, ``mtval`` 0) for
action 0, or into a debug entry with ``dcsr.cause`` = 2 for action 1. The
retire trace shows it as a breakpoint exception. ``hit`` is set and
``pending`` cleared.

For example, ``tdata1`` = ``0x3000_0000_0000_0C40`` (count 3, ``u``) and an
``mret`` to U-mode code lets three instructions retire and traps at the
fourth.

Reference simulator
-------------------

The QEMU on this machine (10.0) was checked with small programs. It
implements two triggers, reports types 2 and 6 in ``tinfo`` (``0x44``), keeps
only match 0 (a write of 1, 2 or 3 reads back 0), ignores writes of an
unsupported type, has no ``tcontrol`` (an access is an illegal instruction),
never sets ``hit0``, and accepts an ``icount`` write but did not fire it after
three U-mode instructions. Its execute and load breakpoints trap with
``mtval`` at the matched address, as here.

The trigger programs therefore check themselves and run without a reference
log. A program that is compared with QEMU may use only triggers 0 and 1,
``mcontrol6`` with match 0 in S-mode or U-mode, and must not read ``tdata1``
after a hit, ``tinfo`` or ``tcontrol``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Program
     - Checks
   * - ``trig_execute``
     - The values of ``tinfo``, ``tdata3`` and ``tselect``, and the legal
       values of ``tdata1`` writes. An M-mode execute trigger held back by
       ``mte`` and then firing, with ``mepc``, ``mtval``, ``hit0`` and
       ``tcontrol`` after the trap, and ``mte`` saved by an ``ecall``. A
       compressed target at an odd halfword, U-mode-only and M/S-only
       triggers, NAPOT, greater-or-equal and less-than matches in U-mode, and
       an execute hit behind a missing load and its user.
   * - ``trig_loadstore``
     - Load and store hits that leave the destination and memory unchanged,
       and a byte store above the trigger address that does not match. Hits
       before misalignment and before an access fault. NAPOT,
       greater-or-equal and less-than on data, an AMO, LR and SC, and a
       U-mode load. Hits behind a missing load on a load, on a store with NA
       data and on a store with an NA base.
   * - ``trig_icount``
     - Counts of 3 over pairable instructions and of 5 over a chain in
       U-mode, ``pending`` with a zero count, and an M-mode count held back
       until ``mte`` is set. Each case checks ``mepc``, ``mtval`` and the
       ``hit`` and ``count`` fields.
   * - ``trig_hits``
     - ``hit0`` after a store, a load and an AMO that hit a doubleword
       watched by a load-only and a store-only trigger, and after a load
       whose address equals its own PC.

They sit in ``dv/tests/cases/debug/`` and run with ``+commits=none``.
