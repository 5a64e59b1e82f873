Interface specification
=======================

This page gives everything a user or a testbench sees at the boundary of
``mln_core``: its ports, the bus and snoop protocols, the retire trace, the
control and status registers, and the outcome wherever two requests can meet on
one address or resource. Types named here are declared in ``mln_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``
     - in
     - logic
     - Core and bus clock, 400 MHz target.
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous reset, active low. Released inside the core through a
       two-flop synchronizer.
   * - ``hart_id_i``
     - in
     - ``xlen_t``
     - Value of ``mhartid``. Must be stable while the core is out of reset.
   * - ``boot_addr_i``
     - in
     - ``paddr_t``
     - Physical address of the first instruction after reset, in M mode.
       Must be stable while the core is out of reset.
   * - ``dm_halt_addr_i``
     - in
     - ``xlen_t``
     - PC of debug entry, in the debug module's range (debug mode
       document). Must be stable while the core is out of reset.
   * - ``dm_exception_addr_i``
     - in
     - ``xlen_t``
     - PC after an exception in debug mode, in the debug module's range.
       Must be stable while the core is out of reset.
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 master request channels (AW, W, AR valid and payload; B and R
       ready).
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 master response channels (AW, W, AR ready; B and R valid and
       payload).
   * - ``snoop_valid_i``
     - in
     - logic
     - Invalidation snoop request from the L2.
   * - ``snoop_ready_o``
     - out
     - logic
     - The core accepts the snoop in a cycle with valid and ready high.
   * - ``snoop_line_i``
     - in
     - ``line_addr_t``
     - Physical line address (address bits 39 to 6) of the snoop.
   * - ``snoop_ack_o``
     - out
     - logic
     - One-cycle pulse, exactly once per accepted snoop, in acceptance
       order.
   * - ``irq_mtimer_i``
     - in
     - logic
     - Machine timer interrupt level (``mip.MTIP``).
   * - ``irq_msoft_i``
     - in
     - logic
     - Machine software interrupt level (``mip.MSIP``).
   * - ``irq_mext_i``
     - in
     - logic
     - Machine external interrupt level (``mip.MEIP``).
   * - ``irq_sext_i``
     - in
     - logic
     - Supervisor external interrupt level, ORed into ``mip.SEIP``.
   * - ``debug_req_i``
     - in
     - logic
     - Debug halt request, a level synchronous to ``clk_i``. Ignored in
       debug mode (debug mode document).
   * - ``trace_o``
     - out
     - ``trace_t``
     - Retire trace, for verification only. Synthesis may leave it
       unconnected.

The interrupt inputs are levels and must be synchronous to ``clk_i``. The
parameter ``Build`` selects the large (``BuildLarge``) or small
(``BuildSmall``) build.

Clock and reset
---------------

The core has one clock and one reset domain. While ``rst_ni`` is low, and at
the first two rising edges of ``clk_i`` after it rises, every valid and ready
output (``axi_req_o`` ``aw_valid``, ``w_valid``, ``ar_valid``, ``b_ready``,
``r_ready``, and ``snoop_ready_o``, ``snoop_ack_o``) is low, so no transfer is
accepted while the logic behind the port is in reset. Inputs are ignored during
that time. Every control register is reset. RAM contents are not; every array
that holds valid bits keeps them in flops, which are cleared by the reset.

After reset the core fetches its first instruction from ``boot_addr_i`` in
M mode with ``mstatus`` and the other CSRs at their reset values. A transfer
the environment offers in the first cycle after the release is accepted
normally. Asserting reset in the middle of traffic abandons every outstanding
transaction; the environment must reset its side of the bus at the same time.

Memory map and attributes
-------------------------

Physical addresses are 40 bits wide (``PaWidth``). An access or fetch made
without translation to an address with any of bits 63 to 40 set takes an access
fault, with ``tval`` the whole address, and reaches no bus.

.. list-table::
   :header-rows: 1

   * - Range
     - Attributes
   * - ``0x00_0000_0000`` to ``0x00_7FFF_FFFF``
     - I/O: uncached, never accessed speculatively, every access is made
       exactly once and only when its instruction is the oldest in the core.
       AMOs, LR and SC to this range raise an access fault.
   * - ``0x00_8000_0000`` to ``0xFF_FFFF_FFFF``
     - Main memory: cacheable, write-back, coherent through the snoop port.

The range ``0x00_0000_0000`` to ``0x00_0000_0FFF`` belongs to the debug
module. Loads and stores to it are I/O accesses. Instructions are fetched
from it in debug mode only, as 64-byte line fills; outside debug mode a fetch
from it, as from any I/O address, is an instruction access fault. The I-cache
is invalidated when ``dret`` retires, and the debug module's ROM must run
``fence.i`` between a write of the program buffer and a jump to it, so the
hart never runs stale program-buffer words.

Which addresses exist is decided by the system. An access that the bus answers
with SLVERR or DECERR gives an access fault to the instruction that needed it
(see `Errors`_).

AXI4 master
-----------

The master uses 128-bit data, 40-bit addresses and 4-bit IDs.

.. list-table::
   :header-rows: 1

   * - Transaction
     - Channel use
   * - Line fill (I-cache, L1D, page-table walk through the L1D)
     - AR with ``len`` 3, ``size`` 4 (16 bytes), ``burst`` INCR, the
       line-aligned address, four R beats in address order.
       ``ar.user[0]`` is 1 for L1D fills, asking the L2 for a unique copy,
       and 0 for I-cache fills and prefetches.
   * - Uncached load
     - AR with ``len`` 0, ``size`` equal to the access size, the exact
       address; one R beat, data in its byte lanes.
   * - Write-back of a dirty line
     - AW with ``len`` 3, ``size`` 4, INCR; four W beats with every strobe
       set; one B response.
   * - Uncached store
     - AW with ``len`` 0, ``size`` equal to the access size; one W beat with
       the strobes of the stored bytes; one B response.

At most eight reads are outstanding, each with its own ID (0 to 7); an ID is
reused only after the last beat of its previous read. Responses may return in
any order across IDs. Writes use IDs 8 to 15, at most four write-back lines and
one uncached store outstanding. ``lock`` is 0, ``cache`` is ``0011`` for
cacheable transactions and for every line fill, those of the debug module's
range included, and ``0000`` for uncached loads and stores, ``prot`` bit 2
marks I-cache fills and prefetches, and its other bits are 0.

A read is never issued for a line that is waiting in the write-back buffer or
whose write-back has not received its B response, because AXI does not order
reads against writes: the read waits until the B response has arrived.

Snoop port
----------

The L2 keeps the core's L1 contents by line and sends an invalidation snoop
(``snoop_line_i``) before any other agent reads or writes a line the core may
hold. The core acknowledges every accepted snoop with one ``snoop_ack_o`` pulse
once the line is invalid in both L1 caches and, if it was dirty, its write-back
has received its B response. A snoop to a line the core does not hold is
acknowledged as well. The core handles one snoop at a time: ``snoop_ready_o``
stays low from an accepted snoop until its acknowledge.

The core's own I-cache counts as another agent. Before the L2 answers an
I-cache fill (``ar.user[0]`` = 0, ``ar.prot[2]`` = 1) of a line that the L1D may
hold, it snoops the line out of the core, so stores made before a ``fence.i``
reach the instructions fetched after it. The I-cache fill has received no data
at that point, so the snoop does not wait for it.

The L2 must keep two rules. Once it has returned the first read beat of a line
to the core, it holds snoops to that line until the core has accepted the last
beat. It never needs a snoop acknowledge to return data for a read of the core
that it has already started to serve.

The outcome where a snoop meets other work on the same line:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Snoop meets
     - Outcome
   * - a fill that has received no data yet
     - The line is not present, so the snoop is acknowledged at once. The
       fill allocates later as usual.
   * - a fill that has received data
     - The snoop waits until the fill has allocated and, if a load at W, the
       store-queue head or a page-table access waits on it, until that access
       has read or written the line. Then it invalidates the line. Each fill
       therefore makes progress even when every fill is snooped. Deferred
       loads do not hold the snoop: they miss again when they are replayed.
       A replayed deferred load that waits for the line at W reads it first,
       so the snoop can also fail that load's epoch (cause snoop).
   * - a store between its read and its write in the L1D
     - The snoop waits for the write, then invalidates; the store is in the
       write-back.
   * - a line in the write-back buffer or awaiting its B response
     - The acknowledge waits for the B response.
   * - a line reserved by LR
     - The snoop is held until the SC completes or the hold has counted 128
       cycles, then invalidates the line, which clears the reservation. The
       hold counts cycles in which a load, store or walk of the core waits on
       the memory system or no memory op is in the pipeline, and not the
       cycles in which memory ops move, so a constrained LR/SC loop that does
       not stall keeps its line until the SC. Once a load or store other than
       the SC follows the LR, every cycle counts.
   * - a line read speculatively by an uncommitted epoch
     - The snoop is not held. The line is invalidated and acknowledged as
       usual, and that epoch and every younger one fail (``spec_event`` with
       cause snoop).
   * - a clean or dirty line in the L1D, or a line in the I-cache
     - The line is invalidated in both candidate sets of each cache; dirty
       data is written back first.

Requests that meet on one address
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - a load and an older store to the same bytes
     - The load returns the youngest older store's data (forwarding).
   * - a load that partly overlaps an older store
     - The load waits until the store has been written to the L1D. If the
       load is speculative and the store belongs to an uncommitted epoch,
       every epoch fails instead and the load is made again without
       speculation.
   * - a deferred store and a younger load that read the same line while the
       store's address was unknown
     - The store's epoch and every younger one fail when the store is
       replayed (cause alias). The check is made per L1D set, so a load of
       another line in the same set can also cause it.
   * - a store of an uncommitted epoch and the L1D or the bus
     - Never: the store stays in the store queue until its epoch commits,
       and is dropped if the epoch fails.
   * - a speculative or replayed access to I/O, or one that needs an A/D
       update
     - It is not made. Every epoch fails, and the access is made once, by
       the oldest instruction, without speculation.
   * - a store and a younger load, both to I/O
     - They reach the bus in program order, each exactly once.
   * - two misses to one line
     - They share one fill (one MSHR per line).
   * - two misses to one set
     - Each fill replaces only its own victim way's tag.
   * - a miss to a line whose other candidate set holds it (synonym)
     - The other copy is evicted, written back if dirty, and the fill waits
       for that write's B response.
   * - a pending interrupt and a load waiting for a miss or a page-table
       walk, or a fetch waiting for the I-cache or ITLB
     - The interrupt is taken at that instruction, which does not execute;
       the fill completes as a prefetch.
   * - a trap, interrupt or debug halt that cancels a load, store or fetch
       whose page-table walk has not ended
     - The walk completes as a prefetch. It may fill the TLBs, but a fault
       it finds is dropped, and it makes no A/D update after the trap. An
       interrupt or debug halt that meets a store at the end of its walk is
       either taken in front of the store, whose PTE then keeps D clear, or
       taken after the store has completed. Which of the two happens is
       free. When the instruction is executed again it walks again or uses
       the filled entry, so it traps only if its own translation faults.
       Page-table reads are checked as S-mode reads against the PMP
       registers, in debug mode too.
   * - a pending interrupt while the core is speculative
     - Every open epoch fails, and the interrupt is taken at the first
       instruction that had not committed, which does not execute.
   * - a pending interrupt and an uncached access, AMO, LR, SC or A/D
       update already sent
     - The access completes and its instruction retires, then the interrupt
       is taken.
   * - a pending interrupt or debug halt request in the cycle after the core
       has decided a trap, return, refetch or fail
     - It is not taken in that cycle. It stays pending and is taken at the
       first instruction of the restart, which does not execute.
   * - an I/O load or store, AMO, LR or SC right behind an instruction that
       traps, takes an interrupt or returns (``mret``, ``sret``, ``dret``)
     - The access is not made behind it. It is made once, when the
       instruction is fetched again.
   * - a debug halt request and a pending interrupt
     - The halt is taken. Interrupts are masked in debug mode, so the
       interrupt is taken after ``dret`` if it is still pending and enabled.
   * - a debug halt request and an ``ebreak`` or trigger hit at W
     - The halt is taken in front of that instruction with cause 3 and
       ``dpc`` at it, following the ``dcsr.cause`` priority of the RISC-V
       Debug Specification (halt request, trigger, ``ebreak``, step). The
       ``ebreak`` or the hit is seen again after the hart resumes.
   * - a debug halt request and a single step
     - Cause 3. A request that is high when ``dret`` retires halts the hart
       before the stepped instruction runs.
   * - a single step and an ``ebreak`` or trigger hit of the stepped
       instruction
     - Cause 1 or 2, with ``dpc`` at the stepped instruction.

Errors
------

A read response with SLVERR or DECERR on any beat of a line fill leaves the
line unallocated. The load, fetch or walk that needed the line takes an access
fault (load access fault, instruction access fault, or the access fault of the
access that caused the walk). A committed store cannot fault; if its
write-allocate fill errs, the store is dropped, ``mlnerr`` bit 0 is set and the
bus-error interrupt is raised. A B response with an error to a
write-back sets ``mlnerr`` bit 1 and raises the same interrupt. An uncached load or store that gets an
error takes a load or store access fault.

Retire trace
------------

``trace_o`` carries, every cycle, two retire records (``retire[0]`` and
``retire[1]``), one late register write, one drain record and one speculation
event. It is registered at the core boundary: everything that happens at W in
one cycle appears on ``trace_o`` in the next cycle, all fields together. The
trace is for verification only and has no effect on the core.

Sequence numbers
~~~~~~~~~~~~~~~~

Every instruction gets a sequence number (``seq``) before it issues, one more
than the instruction before it in program order, wrapping at 16 bits. A
deferred instruction keeps its number in the deferred queue, and its replay
reports it. Numbers given to instructions that are later flushed (wrong path,
trap, refetch) are given again, so the committed instructions form one
unbroken sequence: the record of every committed instruction or trap has the
number one more than the committed record before it. An interrupt record takes
the number of the instruction it was taken in front of.

Records
~~~~~~~

A record is given for each W slot that retires an instruction or takes a
trap. ``retire[1]`` is valid only when ``retire[0]`` is valid, and when both
are valid they belong to the same thread and ``retire[0]`` has the smaller
number.

.. list-table:: ``trace_retire_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``valid``
     - The record is valid.
   * - ``speculative``
     - The instruction belongs to an epoch that has not committed. The record
       must be held until the commit or fail of ``epoch``.
   * - ``behind``
     - The record comes from the behind thread (a replay from a deferred
       queue). Always 0 when ``speculative`` is 0.
   * - ``epoch``
     - Epoch of a speculative record. 0 when ``speculative`` is 0.
   * - ``seq``
     - Sequence number (see above).
   * - ``pc``, ``insn``
     - PC and instruction bits as fetched (16-bit instructions
       zero-extended). ``insn`` is 0 for an interrupt and free for a fetch
       fault, a debug entry and an ``icount`` trigger.
   * - ``priv``
     - Privilege the instruction executed in.
   * - ``rd_write``, ``rd_fp``, ``rd``, ``rd_wdata``
     - Register write. ``rd_fp`` selects the FP file, where ``f0`` is an
       ordinary register. Never set for ``x0``. An ``flw`` result is given
       NaN-boxed, as the register holds it. An RVC HINT with a destination
       other than ``x0`` (``c.slli64``, ``c.srli64``, ``c.srai64``, ``c.addi``
       with 0) gives a write of the unchanged value.
   * - ``rd_late``
     - The write comes later in ``late`` with the same ``seq`` (integer
       divide, and FP operations whose result is written after W).
   * - ``mem_write``, ``mem_vaddr``, ``mem_size``, ``mem_wdata``
     - Memory write of a store, AMO or successful SC: virtual address, size
       and value written (the stored bytes, zero-extended to 64 bits).
   * - ``mem_paddr``
     - Physical address of every load, store, LR, SC and AMO that retires,
       as the DTLB translated it (the replayed record gives it for an op that
       deferred). 0 for other instructions and for trap records. It is a
       trace field only and changes nothing the core does.
   * - ``trap``, ``is_interrupt``, ``cause``, ``tval``
     - The instruction at ``pc`` did not retire and a trap was taken with
       this cause and value. Traps are only taken without speculation, so a
       trap record is never speculative.
   * - ``debug``
     - The trap entered debug mode. ``cause`` then holds the ``dcsr.cause``
       code (1 ebreak, 2 trigger, 3 halt request, 4 step), ``pc`` the new
       ``dpc``, and ``is_interrupt`` and ``tval`` are 0. An exception taken
       in debug mode is an ordinary trap record, although it writes no CSR.

With speculation off, every record is non-speculative and the records come in
program order. With speculation on, the rules are these:

* A non-speculative record is final. It is compared at once.
* An instruction that defers gives no record. Its replay by the behind thread
  gives the record (``behind`` set), with the instruction's own ``seq`` and the
  same fields a non-speculative retire would give. This includes the link
  register write of a deferred ``jalr`` and the register write of a deferred
  load.
* Every instruction that retires between a checkpoint and the commit of its
  epoch gives a speculative record, from either thread. Within one thread and
  epoch the records come in program order, but the two threads interleave and
  the ahead thread runs ahead of replays, so a held epoch is ordered only by
  ``seq`` at its commit.
* At the commit of an epoch, its held records, sorted by ``seq``, are exactly
  the committed instructions of the epoch, and the smallest ``seq`` among them
  is one more than the last committed record. Records of the epoch never come
  after its commit event.
* At a fail, the held records of every failed epoch are dropped. Execution
  restarts with the first instruction of the oldest failed epoch (for a
  mispredicted branch with the checkpoint just after it, the first instruction
  on the branch's correct path), and its record takes the number that
  instruction had before.
* In scout mode no records are given.

A late record (``late``) gives the value of an operation that retired with
``rd_late`` set, with the same ``rd_fp`` and ``rd``. It arrives in the same
cycle as the record or later, and possibly after the commit of the
operation's epoch. It can also come before the fail of the operation's epoch
(a divide that finishes while its epoch is still open), and then goes with the
epoch's held records. No late record comes after the fail.

``drain`` reports every store as it is written into the L1D, and every I/O
store once the device has answered it without an error: the physical address
of its 8-byte word, the byte mask and the data in place. AMOs, successful SCs
and the walker's A/D updates are reported in the same way. Only committed
stores drain, so drain records are never speculative. The drain record of an
I/O store, an AMO or an SC can come before its retire record.

Speculation events
~~~~~~~~~~~~~~~~~~

``spec_event`` reports at most one commit or one fail per cycle, never both.
The event of a cycle takes effect after the records of the same cycle, so a
record of a failed epoch in the fail cycle is dropped with the others.

.. list-table:: ``trace_event_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``commit``
     - Epoch ``epoch`` committed. It is always the oldest open epoch. When it
       was the only one, the core is non-speculative from the next record on.
   * - ``fail``
     - The epochs set in ``fail_epochs`` failed (bit *e* for epoch *e*).
       ``epoch`` is the oldest of them. Either every open epoch fails, or, in
       the large build, the younger one alone. A fail of the younger epoch
       alone leaves it open. It restarts at its own start, or at the branch's
       target for cause 1, without a checkpoint take, so event 5 counts takes
       only.
   * - ``fail_cause``
     - ``fail_cause_e``: 1 mispredicted replayed branch with the checkpoint
       after it (younger epoch alone), 2 mispredicted replayed branch otherwise,
       3 snoop, 4 eviction, 5 alias, 6 poisoned entry or replayed fault,
       7 interrupt, 8 partial store overlap, 9 scout.

An epoch number names a deferred queue, not an age. In the large build the two
numbers take turns: after epoch 0 commits with epoch 1 open, epoch 1 is the
oldest and the next checkpoint opens epoch 0 again. The small build only uses
epoch 0.

Control and status registers
----------------------------

The core implements the machine and supervisor CSRs of the RISC-V privileged
architecture for RV64 with Sv39, and these choices where the architecture
leaves one.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - CSR
     - Behaviour
   * - ``misa``
     - Reads RV64 with A, C, D, F, I, M, S and U. Writes are ignored.
   * - ``mvendorid``, ``marchid``, ``mimpid``, ``mconfigptr``
     - Read 0.
   * - ``mstatus``, ``sstatus``
     - UXL and SXL read 2. FS resets to Off and is set to Dirty by retired
       FP work (design document, section "FP control and status
       registers"). MPP holds only legal modes. A write of 2 to MPP keeps
       the old value, as for ``dcsr.prv``.
   * - ``mtvec``, ``stvec``
     - Direct and vectored modes. In vectored mode interrupts go to
       base + 4 x cause.
   * - ``satp``
     - Bare and Sv39 modes, 16-bit ASID. A write of another mode leaves the
       register unchanged.
   * - ``pmpcfg0``, ``pmpcfg2``, ``pmpaddr0`` to ``pmpaddr15``
     - 16 entries, granularity 4 bytes, OFF, TOR, NA4 and NAPOT, lock.
       Writes to locked entries are ignored.
   * - ``medeleg``, ``mideleg``, ``mie``, ``mcounteren``, ``scounteren``,
       ``mcountinhibit``
     - Writable bits: ``medeleg`` ``0xB3FF``, ``mideleg`` ``0x1_0222``,
       ``mie`` ``0x1_0AAA``, and ``mcounteren``, ``scounteren`` and
       ``mcountinhibit`` ``0x7FD``. Every other bit reads 0.
   * - ``mcycle``, ``minstret``, ``mhpmcounter3`` to ``mhpmcounter10``
     - 64-bit counters, stopped by ``mcountinhibit``. ``minstret`` counts
       committed instructions only: the instructions of an epoch are added
       in the cycle after its commit, and those of a failed epoch never. ``mhpmevent3`` to
       ``mhpmevent10`` select an event of the table below. Counters 11 to 31
       and their event registers read 0.
   * - ``cycle``, ``instret``, ``hpmcounterN``
     - Read-only copies, allowed in S and U mode by ``mcounteren`` and
       ``scounteren``.
   * - ``time``
     - Not implemented: an access is an illegal instruction, which M-mode
       software may emulate.
   * - ``mlnspec`` (``0x7C0``)
     - Speculation policy, bits 1 to 0: 0 off, 1 exclusive, 2 simultaneous.
       Resets to off. A write of 3 is ignored. The small build reads 2 back
       as 1. The other bits read 0 and ignore writes. Writing it is
       serializing, so the new policy holds from the next instruction on.
   * - ``dcsr``, ``dpc``, ``dscratch0``, ``dscratch1``
     - Debug mode only; an access in any other mode is an illegal
       instruction. Fields in the debug mode document. In debug mode
       ``mret`` and ``sret`` are illegal instructions and change no CSR.
   * - ``tselect``, ``tdata1``, ``tdata2``, ``tdata3``, ``tinfo``,
       ``tcontrol`` (``0x7A0`` to ``0x7A5``)
     - Four Sdtrig triggers. Fields, match rules and reset values in the
       trigger document.
   * - ``mlnerr`` (``0x7C1``)
     - Bus error status. Bit 0: a committed store was dropped after its fill
       erred. Bit 1: a write response carried an error. Write 1 to clear.
       While any bit is set, interrupt 16 is pending in ``mip``.

The interrupt with cause 16 (bus error) is enabled by ``mie`` bit 16 and can
be delegated with ``mideleg`` bit 16. Its priority is below every standard
interrupt.

Trap values
-----------

.. list-table::
   :header-rows: 1

   * - Cause
     - ``tval``
   * - illegal instruction
     - the instruction bits as fetched
   * - breakpoint (``ebreak``)
     - the PC of the ``ebreak``
   * - breakpoint (trigger)
     - the matched address: the PC of the instruction, or the lowest byte
       address of the load or store; 0 for an ``icount`` trigger
   * - address misaligned, access fault, page fault on a load, store or AMO
     - the virtual address of the access
   * - instruction access or page fault
     - the virtual address of the faulting halfword (the PC, or PC + 2 for a
       32-bit instruction whose second half is on the faulting page)
   * - ecall, interrupts
     - 0

Every load, store, AMO, LR and SC that is not naturally aligned raises an
address-misaligned exception. ``wfi`` in U mode is an illegal instruction
whatever ``mstatus.TW`` holds. Hardware sets the A and D bits of page-table
entries.

Performance events
------------------

Each ``mhpmeventN`` selects one of these events; the counter adds the event's
increment every cycle. The increments are registered before the counters, so an
event shows in its counter one cycle after it happens.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Value
     - Event
     - Increment per cycle
   * - 1 to 4
     - cycles in non-speculative, speculative, re-execute, scout mode
     - 1
   * - 5, 6
     - checkpoint takes, commits
     - count
   * - 7 to 12
     - fails by mispredict, snoop, alias, poison, interrupt, other
     - count
   * - 13, 14
     - instructions deferred, replayed
     - count
   * - 15
     - scout entries
     - count
   * - 16
     - cascaded pairs issued
     - count
   * - 17
     - MSHRs busy
     - number busy
   * - 18
     - cycles with at least one L1D miss outstanding
     - 1
   * - 19, 20
     - deferred-mispredict redirect latency and count, restart at the
       checkpoint after the branch
     - cycles, count
   * - 21, 22
     - deferred-mispredict redirect latency and count, restart at the
       committed PC
     - cycles, count
   * - 23 to 26
     - L1D misses, L1I misses, DTLB misses, ITLB misses
     - count
   * - 27
     - branch mispredicts resolved in E1
     - count
   * - 28
     - cycles with two instructions issued
     - 1
   * - 29
     - load-use bubbles
     - count
   * - 30
     - stores drained into the L1D
     - count
   * - 31
     - page-table walks
     - count
   * - 32
     - FP ops retired
     - count
   * - 33
     - FP ops issued into the multiply-add datapath
     - count
   * - 34
     - cycles the FP divider is busy
     - 1
   * - 35
     - FP ops replayed
     - count

A write of ``mhpmeventN`` with a value that names no event in this table
selects 0, which counts nothing. Every cycle counts in exactly one of events 1
to 4, by the mode held during the cycle. Events 7 to 12 split the fail causes
of ``fail_cause_e`` this way:
mispredict (both kinds), snoop, alias, poison, interrupt, and other (eviction,
partial overlap, scout). Event 13 counts instructions appended to a deferred
queue and event 14 instructions replayed at W. Event 17 adds the number of
MSHRs waiting for a fill in the cycle, so event 17 divided by event 18 is the
mean number of busy MSHRs while a miss is outstanding.

Events 19 to 22 measure a replayed branch or indirect jump that resolves
mispredicted in E1. The latency is counted from the cycle the branch resolves
to the cycle the fetch unit receives the redirect to the first correct-path
instruction, both included, and is added when the redirect is sent (a sum
above 15 is counted as 15). The fail is decided at W and the redirect is sent
one cycle later from a register, so with nothing stalling the latency is five
cycles: E1, E2, E3, W and that cycle. A branch whose redirect is cancelled by another
fail adds nothing. Events 19
and 20 count the case where only epoch 1 fails and fetch goes to the branch's
correct target. Events 21 and 22 count the case where every epoch fails and
fetch goes to the committed PC. The specification's limit is 10 cycles for
both.
Events 2 to 15 and 19 to 22 belong to speculation control and stay 0 until it
is built. Until then every cycle is non-speculative and event 1 counts every
cycle.

Events 32, 33 and 35 count instructions executed by the FPU, that is every F
and D instruction except the FP loads and stores. Event 32 counts them as they
retire at W with a retire record, from either thread, so a deferred op counts
once, at its replay, and an op of a scout epoch not at all. A divide or square
root counts when it retires, not when its result is written. Event 35 counts
the subset retired by the behind thread. Event 33 counts the ops that enter
stage 1 of the FPU and use the multiply-add datapath (``fmadd``, ``fmsub``,
``fnmsub``, ``fnmadd``, ``fadd``, ``fsub``, ``fmul`` and the conversions to FP),
including ones that are killed or flushed later. An op that read an NA operand
does not enter the FPU, so it is counted when it is replayed. Event 34 adds 1
in every cycle in which the divider's ready is low. Apart from the first cycle
after reset, which no counter can see because the event selectors reset to 0,
these are the cycles in which the divider holds an operation or a result that
has not been taken. A double divide or square root whose result is taken as
soon as it is valid counts 58 cycles, a single one 29.

FPU
---

``mln_fpu`` is the execution unit of the F and D extensions. It sits inside
the core, so its ports are not seen at the boundary of ``mln_core``. They are
given here because the FPU has its own testbench. Every operation except
divide and square root enters the pipelined port and returns exactly
``FpuLatency`` (4) non-hold cycles later on ``pipe_valid_o``. Divide and square
root go through the iterative port, one at a time.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``
     - in
     - logic
     - Clock.
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous reset, active low. Clears every valid and the divider
       state. ``div_ready_o`` is low while it is asserted and in the first
       cycle after its release.
   * - ``hold_i``
     - in
     - logic
     - No pipelined stage moves and ``pipe_valid_o`` and ``pipe_rsp_o`` keep
       their value. No request is accepted. The divide port ignores it.
   * - ``flush_i``
     - in
     - logic
     - The registered flush of the core, high in the shadow cycle. Drops
       every operation in the pipeline and keeps ``pipe_valid_o`` low in
       that cycle. Wins over ``hold_i``. No request may be offered on
       either port in that cycle.
   * - ``div_flush_i``
     - in
     - logic
     - Drops the operation in the divider, a request offered in the same
       cycle on the divide port, and a divide result that has not been
       taken, which no longer shows on ``div_rsp_valid_o`` in that cycle.
   * - ``kill_e1_i``
     - in
     - logic
     - Drops the operation in stage 1, the one accepted in the last non-hold
       cycle, whether or not ``hold_i`` is high. No request may be offered
       on the pipelined port in that cycle.
   * - ``kill_e2_i``
     - in
     - logic
     - As ``kill_e1_i`` for the operation in stage 2.
   * - ``pipe_valid_i``
     - in
     - logic
     - Request on ``pipe_req_i``, accepted when ``hold_i`` and ``flush_i``
       are low. Must not carry ``FpuDiv`` or ``FpuSqrt``.
   * - ``pipe_req_i``
     - in
     - ``fpu_req_t``
     - Operation, format, rounding mode, operands and tag.
   * - ``pipe_valid_o``
     - out
     - logic
     - Result of the operation accepted 4 non-hold cycles earlier, unless it
       was killed or flushed.
   * - ``pipe_rsp_o``
     - out
     - ``fpu_rsp_t``
     - Result, flags and the request's tag.
   * - ``div_valid_i``
     - in
     - logic
     - Request of ``FpuDiv`` or ``FpuSqrt`` on ``div_req_i``.
   * - ``div_ready_o``
     - out
     - logic
     - High while the divider is idle, from the second cycle after reset
       on. It comes from a flop and depends on no input of the same cycle.
       A request is accepted in a cycle with valid and ready high and
       ``div_flush_i`` low.
   * - ``div_req_i``
     - in
     - ``fpu_req_t``
     - As ``pipe_req_i``.
   * - ``div_rsp_valid_o``
     - out
     - logic
     - Divide or square-root result. Stays high until taken.
   * - ``div_rsp_ready_i``
     - in
     - logic
     - The result is taken in a cycle with valid and ready high. The
       divider is ready again in the next cycle.
   * - ``div_rsp_o``
     - out
     - ``fpu_rsp_t``
     - Result, flags and tag, stable while valid.

A divide or square root accepted at clock edge 0 raises ``div_rsp_valid_o``
at edge 57 for double and at edge 28 for single, whatever the operands. The requester must hold ``div_valid_i`` and ``div_req_i`` until
ready, and the FPU holds ``div_rsp_valid_o`` and ``div_rsp_o`` until ready,
except that ``div_flush_i`` may drop either. A request offered in the first
cycle after reset is therefore accepted one cycle later, at the first edge at
which ready is high.

The two flushes are independent. ``flush_i`` drops nothing in the divider and
``div_flush_i`` drops nothing in the pipelined stages, whether they are
asserted alone or together.

Request fields
~~~~~~~~~~~~~~

``rm`` is the resolved rounding mode (0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM) and
is used only by the operations that round. Operands are whole register values.
A single-precision FP operand must be NaN-boxed (bits 63 to 32 all ones),
otherwise it reads as the canonical NaN ``0x7FC00000``. ``tag`` is returned
unchanged with the result.

.. list-table::
   :header-rows: 1
   :widths: 20 22 12 12 34

   * - ``op``
     - Instructions
     - ``fp_double``
     - ``int_word``, ``int_unsigned``
     - Operands and result
   * - ``FpuMadd``, ``FpuMsub``, ``FpuNmsub``, ``FpuNmadd``
     - ``fmadd``, ``fmsub``, ``fnmsub``, ``fnmadd``
     - format
     - unused
     - a x b + c, a x b - c, -(a x b) + c and -(a x b) - c, with a, b and c
       in ``operand_a``, ``operand_b`` and ``operand_c``, rounded once.
   * - ``FpuAdd``, ``FpuSub``
     - ``fadd``, ``fsub``
     - format
     - unused
     - a + b, a - b.
   * - ``FpuMul``
     - ``fmul``
     - format
     - unused
     - a x b.
   * - ``FpuDiv``, ``FpuSqrt``
     - ``fdiv``, ``fsqrt``
     - format
     - unused
     - a / b, square root of a. Divide port only.
   * - ``FpuSgnj``, ``FpuSgnjn``, ``FpuSgnjx``
     - ``fsgnj``, ``fsgnjn``, ``fsgnjx``
     - format
     - unused
     - Magnitude of a with the sign of b, its inverse, or the exclusive or
       of both signs. No flags.
   * - ``FpuMin``, ``FpuMax``
     - ``fmin``, ``fmax``
     - format
     - unused
     - Minimum or maximum of a and b.
   * - ``FpuCvtFF``
     - ``fcvt.s.d``, ``fcvt.d.s``
     - result format
     - unused
     - a, in the other format, converted to the result format.
   * - ``FpuCvtFI``
     - ``fcvt.w.s``, ``fcvt.wu.s``, ``fcvt.l.s``, ``fcvt.lu.s`` and the
       ``.d`` forms
     - source format
     - integer type (word for W and WU, unsigned for WU and LU)
     - FP a converted to an integer. Word results, unsigned ones included,
       are sign-extended from bit 31.
   * - ``FpuCvtIF``
     - ``fcvt.s.w``, ``fcvt.s.wu``, ``fcvt.s.l``, ``fcvt.s.lu`` and the
       ``.d`` forms
     - result format
     - integer type
     - Integer a converted to FP. For word sources only bits 31 to 0 of a
       are used.
   * - ``FpuMvXF``
     - ``fmv.x.w``, ``fmv.x.d``
     - source format
     - unused
     - The bits of a. For single, bits 31 to 0 of a sign-extended, whether
       or not a is boxed. No flags.
   * - ``FpuMvFX``
     - ``fmv.w.x``, ``fmv.d.x``
     - result format
     - unused
     - The bits of integer a. For single, bits 31 to 0 of a, NaN-boxed.
   * - ``FpuEq``, ``FpuLt``, ``FpuLe``
     - ``feq``, ``flt``, ``fle``
     - source format
     - unused
     - 1 if a = b, a < b or a <= b, else 0. ``FpuEq`` sets invalid only for
       a signaling NaN, the other two for any NaN.
   * - ``FpuClass``
     - ``fclass``
     - source format
     - unused
     - The 10-bit class mask of a in bits 9 to 0. No flags.

Results and flags
~~~~~~~~~~~~~~~~~

FP results of single format are NaN-boxed. Every NaN result is the canonical
NaN (``0x7FC00000`` NaN-boxed, or ``0x7FF8000000000000``), including the
results of ``fcvt`` between formats, ``fmin`` and ``fmax``. Sign injection and
the moves copy bits and never produce the canonical NaN on their own.

``flags`` holds the five flags in ``fflags`` order: invalid (bit 4), divide
by zero, overflow, underflow and inexact (bit 0). Underflow is set when the
result is tiny after rounding and inexact. Subnormal operands and results are
handled at full speed and never trap.

The rules that the RISC-V F and D chapters leave to the implementation or
that are easy to miss:

* ``fmadd`` and its variants set invalid when the multiplicands are an
  infinity and a zero, even when the addend is a quiet NaN.
* ``fmin`` and ``fmax`` return the other operand when one is a NaN, the
  canonical NaN when both are, and treat -0 as less than +0. A signaling NaN
  sets invalid.
* FP to integer conversions of a NaN or of a value outside the integer range
  return the largest value of the type for NaN and positive values and the
  smallest for negative ones, and set invalid but not inexact. A negative
  value that rounds to 0 gives 0 for the unsigned types, with inexact only.
* An exact zero sum of operands of opposite sign is +0, or -0 when rounding
  down. ``fmul`` keeps the sign of a zero product.
