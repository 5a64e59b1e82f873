Testbench
=========

Commit log
----------

The reference simulator writes one line per architectural event, in program
order, and the scoreboard compares the core's retire trace with it. Fields are
separated by one space and every number is lower-case hexadecimal without a
prefix.

A retired instruction is written as::

   I <pc:16> <insn:8> <priv> [x<n>=<value:16> | f<n>=<value:16>] [m<bytes>@<vaddr:16>=<value:16>]

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``pc``
     - Virtual address of the instruction, 16 digits.
   * - ``insn``
     - Encoding as fetched, 8 digits. A compressed instruction is its 16-bit
       encoding zero-extended (``00004501``), not its expansion.
   * - ``priv``
     - Privilege the instruction ran in: ``M``, ``S`` or ``U``.
   * - ``x<n>=<value>``
     - Integer register write, ``n`` in decimal. Writes to x0 are never listed.
       A write is listed even when the value does not change.
   * - ``f<n>=<value>``
     - FP register write, ``n`` in decimal, f0 included. The value is the
       whole 64-bit register, so a single result shows its NaN box
       (``flw`` of 1.0 gives ``f1=ffffffff3f800000``). Only the FP programs
       have these lines.
   * - ``m<bytes>@<vaddr>=<value>``
     - Memory write of 1, 2, 4 or 8 bytes at a virtual address, the value
       zero-extended to 16 digits. Stores, AMOs and successful SCs write
       memory. LR, failed SCs and loads do not.

A trap taken instead of retiring the instruction at ``pc`` is written as::

   T <pc:16> <cause:16> <tval:16>

``cause`` is the value written to ``mcause`` or ``scause``, with bit 63 set for
interrupts. ``tval`` is the value written to ``mtval`` or ``stval``. For an
interrupt, ``pc`` is the instruction that was about to execute. A fault on an
instruction fetch has no matching fetch, so its ``pc`` is the faulting address.

For example, a load, an ``fmadd.d``, a store, an AMO and an illegal instruction::

   I 0000000080000194 00358613 M x12=0000000000000008
   I 00000000800001d4 12100043 M f0=3fe75c28f5c28f5e
   I 0000000080000096 0062b023 M m8@0000000002004000=ffffffffffffffff
   I 000000008000038c 005aa02f M m4@0000000080000480=0000000000000015
   T 00000000800001a2 0000000000000002 00000000ffffffff

Counter reads
-------------

Counter values differ between QEMU and the core, so the scoreboard does not
compare the register value written by a CSR instruction whose CSR address is
0xB00 to 0xB1F (``mcycle``, ``minstret``, ``mhpmcounter3`` to 31) or 0xC00 to
0xC1F (``cycle``, ``time``, ``instret``, ``hpmcounter3`` to 31). It finds them
from the ``insn`` field. The instruction, its destination register and its
trap behaviour are still compared.

Programs must keep such values out of every other compared state. A value read
from a counter is never used by arithmetic, stored or branched on. The kernels
read ``mcycle`` and ``minstret`` into s8 to s11 at their start and end, and
nothing reads those registers afterwards. Programs never load CLINT ``mtime``.
Identification CSRs (``mvendorid``, ``marchid``, ``mimpid``, ``mconfigptr``)
are read into x0 only.

Interrupt programs
------------------

Interrupt timing differs between QEMU and the core, so an interrupt program
makes every interrupt pending while it cannot be taken and then opens it at a
chosen instruction. The usual sequence is:

1. With ``mstatus.MIE`` clear, set the enable bit in ``mie`` and raise the
   source through the CLINT (``msip`` = 1, or ``mtimecmp`` = 0).
2. ``wfi``, which returns at once because the interrupt is pending.
3. ``csrsi mstatus, 8``. The interrupt is taken at the next instruction, which
   is then the ``pc`` of the ``T`` line.

The default handler clears ``msip`` or sets ``mtimecmp`` to all ones, so the
source is gone when it returns. An interrupt pending in U-mode or S-mode is
taken at the first instruction after the ``mret`` that enters that mode.

Test programs
-------------

Programs are single assembly (``.S``) or C files in ``dv/tests/cases/``. They
are linked with ``dv/sw/crt0.S`` and ``dv/sw/link.ld`` and include
``dv/sw/mln_test.h``. The toolchain is ``riscv64-unknown-elf-gcc`` with
``-march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -nostdlib
-nostartfiles -static``.

The FP programs sit in ``dv/tests/cases/fp/``. They are built with
``-march=rv64gc_zicsr_zifencei`` (still the ``lp64`` ABI) and their reference
runs QEMU with F and D (``make -f dv/sw/sw.mk SW_FP=1``), so their commit logs
carry FP register writes and FP stores. The suite builds them in
``SW_BUILD/fp/`` (section "FP programs" lists them and their runs). The
integer programs keep the RV64IMAC flags, and their reference has no FP
registers, so an FP instruction in one of them fails the conversion.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Result
   * - ``make sw``
     - ELF, images and disassembly of every case in ``build/sw/``.
   * - ``make build/sw/NAME.commits``
     - Reference commit log of one case from QEMU.
   * - ``make refcheck``
     - Every case built, run in QEMU to a pass and converted. Prints one
       ``PASS``/``FAIL`` line per case and ``refcheck: N passed, N failed``.

Each case gives these files in ``build/sw/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``NAME.elf``
     - Linked program.
   * - ``NAME.bin``
     - Flat little-endian image of RAM from 0x8000_0000 to the end of
       ``.data``.
   * - ``NAME.hex``
     - The same image as 64-bit words for ``$readmemh``, one per line. Line
       ``n`` holds bytes ``8n`` to ``8n+7`` of the image, byte ``8n`` in bits
       7:0.
   * - ``NAME.commits``
     - Reference commit log.
   * - ``NAME.uart``
     - UART output in QEMU.
   * - ``NAME.dis``
     - Disassembly.

The testbench must load the image at 0x8000_0000 and clear the rest of RAM to
zero, as QEMU does. ``.bss``, the stack and the kernels' large arrays are not in
the image and rely on this.

Start-up and the default trap handler
-------------------------------------

``crt0.S`` starts at 0x8000_0000 in M-mode. It clears x1 to x31, points
``mtvec`` at the default handler, clears ``mie`` and ``mscratch``, opens all
memory to S and U with PMP entry 0, writes all ones to CLINT ``mtimecmp`` and 0
to ``msip``, sets ``gp`` and ``sp`` (16 KiB stack) and calls ``main``. When
``main`` returns, 0 passes and any other value fails with that code.

The default handler records ``mcause``, ``mepc`` and ``mtval`` in
``mln_trap_frame`` and counts traps there. It clobbers ``mscratch``. What it
does next is chosen by the program through the frame's resume word:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Resume word
     - Action
   * - ``MLN_RESUME_NONE`` (0)
     - Fail with code 0x100 plus the cause. This is the state after reset.
   * - ``MLN_RESUME_SKIP`` (1)
     - Return past the trapping instruction (2 or 4 bytes, read at ``mepc``
       with M-mode addressing).
   * - an even address
     - Return to that address in the mode that trapped.
   * - an odd address
     - Return to the address less one in M-mode.

Interrupts ignore the resume word. Machine software and timer interrupts are
cleared at their source and return to ``mepc``, and any other interrupt fails.
Programs that need more install their own ``mtvec`` or ``stvec``.

``mln_test.h`` gives the memory map and causes as constants and, for assembly,
these macros. Their scratch registers are t4, t5 and t6.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Macro
     - Use
   * - ``mln_pass``
     - Write 0x5555 to the finisher.
   * - ``mln_fail code``
     - Write ``(code << 16) | 0x3333`` to the finisher.
   * - ``mln_check reg, value, code``
     - Fail unless ``reg`` equals ``value``.
   * - ``mln_check_reg reg, other, code``
     - Fail unless the registers are equal.
   * - ``mln_resume mode``, ``mln_resume_at label``, ``mln_resume_in_m label``
     - Set the handler's resume word.
   * - ``mln_expect_trap cause, count, code``
     - Fail unless the last trap had this cause and ``count`` traps were taken.
   * - ``mln_expect_tval reg, code``
     - Fail unless the last ``mtval`` equals ``reg``.
   * - ``mln_putc char``, ``mln_puts label``
     - Write to the UART.

Rules for programs
------------------

These keep a program's commit log the same in QEMU and in the core:

- No misaligned ordinary load or store, because QEMU performs them and the
  core traps.
- Every SC has a destination register other than x0.
- Counter values stay out of compared state (section "Counter reads").
- No access to ``mlnspec`` or to CSRs the core lacks except to check that they
  trap, and only legal WARL values written (reference simulator document,
  section "QEMU compared with the core").
- Access faults only at 0x0000_0000 to 0x0000_0FFF, 0x0020_0000, 0x8800_0000
  and up, or past 40 bits. Stores and AMOs that are meant to fault use only the
  I/O holes or addresses past 40 bits, because a committed store to missing
  cacheable memory is dropped with a bus-error interrupt instead of trapping.
  No other I/O address apart from the finisher, UART and CLINT.
- The last instruction is the finisher store.

Directed programs
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Program
     - Covers
   * - ``smoke``
     - A few instructions and a pass, to bring up the flow.
   * - ``alu_int``
     - Register and immediate ALU ops at edge values, shifts by 0, 31, 32 and
       63, LUI and AUIPC, writes to x0 and writes of an unchanged value.
   * - ``alu_word``
     - W forms and their sign extension, shift amounts of 0, 31 and 32 and more.
   * - ``muldiv``
     - Every multiply and divide form, division by zero, signed overflow, MULH
       forms.
   * - ``rvc_all``
     - Every RV64C encoding and 32-bit instructions that straddle 16-byte
       fetch blocks.
   * - ``branches``
     - Every branch condition taken and not taken, JAL and JALR link values,
       JALR with ``rd`` equal to ``rs1``, indirect jumps through a table.
   * - ``calls_deep``
     - Calls and returns nested 24 and 40 deep, mutual recursion, a
       return address replaced before ``ret``, a tail call.
   * - ``ldst_forward``
     - Loads and stores of every size and extension, store-to-load forwarding
       with full, partial and narrow-into-wide overlap.
   * - ``lrsc_amo``
     - LR/SC loops, SC failure, every AMO in W and D form, AMOs with ``rd`` x0.
   * - ``misaligned_amo``
     - Misaligned LR, SC and AMOs trap and write nothing.
   * - ``illegal_insn``
     - Reserved compressed encodings, F and D encodings, reserved fields of
       base encodings.
   * - ``csr_access``
     - Read-only and missing CSRs, CSR read-modify-write forms, S and U access
       checks, TVM, TW and TSR, counter enables.
   * - ``trap_deleg``
     - ``ecall`` from M, S and U, delegation of U traps to S, returns through
       ``mret`` and ``sret``.
   * - ``irq_clint``
     - Machine software and timer interrupts through the CLINT, both pending at
       once, interrupts disabled in ``mie``, an interrupt taken in U-mode.
   * - ``io_uncached``
     - UART writes, CLINT registers at every width.
   * - ``access_fault``
     - Loads, stores, AMOs, LR and fetches to unmapped addresses.
   * - ``fence_i_smc``
     - Self-modifying code with ``fence.i``, patched in a loop and in the same
       fetch block, and ordinary fences.
   * - ``vm_sv39``
     - Sv39 with 4 KiB, 2 MiB and 1 GiB pages, SUM and MXR, every page fault
       kind, hardware A/D update, page-table edits with ``sfence.vma``.
   * - ``pmp``
     - TOR, NA4 and NAPOT regions from S-mode, a locked entry in M-mode,
       accesses that partly overlap a region.

Front end, pipeline and memory programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These programs are named by the area they aim at (``fe_``, ``pipe_``,
``mem_``), and each retires fewer than about 15,000 instructions. Most of them
check their own results against values worked out when the program was
written, and the scoreboard compares everything else with QEMU. Programs that
use Sv39 build their page tables in M-mode and run the test in S-mode or
U-mode.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Program
     - Checks
   * - ``fe_page_cross``
     - Code that runs through three 4 KiB pages mapped in reverse physical
       order, with execute-only and global pages, and 32-bit instructions split
       across two page boundaries.
   * - ``fe_straddle_fault``
     - A 32-bit instruction whose second half is on an invalid, non-executable
       or user page takes an instruction page fault with ``tval`` at PC + 2,
       then completes once the page is usable and sets its A bit.
   * - ``fe_indirect_table``
     - One ``jalr`` calling 16 targets in random order and one ``jr`` jumping
       through eight targets in a fixed period, some of them at 2 mod 4.
   * - ``fe_call_recursion``
     - Recursion 16, 17, 24 and 40 deep with leaf calls at every level,
       recursive Fibonacci, and an escape that drops 20 frames at once.
   * - ``fe_rvc_loops``
     - Loops of two to ten instructions mixing compressed and 32-bit code at
       every halfword alignment, a 32-bit instruction split across fetch
       blocks inside a loop, and a nested loop.
   * - ``fe_smc_alias``
     - Code rewritten through a second, writable mapping that differs in
       address bit 12, then run after ``fence.i``, in the first and second
       line of its page.
   * - ``fetch_straight``
     - 2048 independent 32-bit ALU instructions followed by 2048 compressed
       ones, run once to warm up and once between the counter reads.
   * - ``fetch_loop``
     - An eight-instruction loop of independent ALU work run 1000 times
       between the counter reads.
   * - ``pipe_alu_pairs``
     - Every register and immediate ALU operation as producer and as consumer
       of a dependent pair, chains of three, LUI and AUIPC. Each result is
       compared with the same pair run eight nops apart.
   * - ``pipe_load_use``
     - Every load kind followed by its consumers zero to three instructions
       later, on warm lines and on first touches, branches on loaded values, a
       pointer chase and a loaded value stored at once.
   * - ``pipe_muldiv_use``
     - Every multiply at distances zero to three, every divide form with
       division by zero and overflow, divides followed by 2 to 64 independent
       instructions, and multiply chains.
   * - ``pipe_bypass``
     - Producer to consumer at distances zero to seven through rs1 and rs2,
       two producers at different distances, load and multiply producers, and
       store data and address.
   * - ``pipe_branch_slots``
     - Random branches at each position of a fetch block and of an issue pair,
       two branches in one pair, and ``jal`` and ``jalr`` after a branch, so
       that mispredicts land in both slots.
   * - ``pipe_priv_modes``
     - Traps from U and S delegated to S, not delegated to M, nested (an
       S handler that traps to M), through a vectored ``stvec``, with
       ``scause``, ``stval``, ``sepc``, SPP and SPIE logged.
   * - ``pipe_pmp_modes``
     - Fetch, load and store against read-only, execute-only, no-access and
       read-write regions from S and U, a lower entry that wins, and a 32-bit
       fetch that runs into a region without X.
   * - ``pipe_irq_stalls``
     - Interrupts opened just before a load miss, a divide, a multiply chain,
       a taken branch, an AMO and ``fence.i``, and while a miss, a divide, a
       multiply chain and an AMO are in flight.
   * - ``mem_writeback_256k``
     - Stores to every line of 256 KiB, then a read of every line, so dirty
       lines are evicted, written back and filled again.
   * - ``mem_forward``
     - Every store size and offset against every load size, offset and
       extension within one doubleword, once with the whole doubleword queued
       and once on a settled doubleword, and several stores where the
       youngest byte wins.
   * - ``mem_sfence_forms``
     - Leaf and non-leaf edits followed by each ``sfence.vma`` form, a global
       leaf, and two ASIDs switched through ``satp`` without a fence.
   * - ``mem_ad_update``
     - First loads and stores to pages with A or D clear in S-mode and U-mode,
       a U-mode fetch that sets A, and the PTEs read back.
   * - ``mem_amo_store``
     - AMOs and LR/SC loops on lines stored to right before and after them,
       including a store and an AMO to the same word.
   * - ``mem_io_sizes``
     - UART stores of every size, UART and CLINT loads of every size QEMU
       accepts, and program order across devices.
   * - ``mem_error_loads``
     - Loads of every size to three error regions fault precisely: the
       destination is kept, older misses retire, younger stores and ALU ops do
       not, and a load behind an always-taken branch never faults.
   * - ``trace_fence_paddr``
     - ``fence``, ``fence.i`` and ``sfence.vma`` right behind loads, stores,
       an AMO and a PTE store, in M-mode and in S-mode under Sv39. The
       scoreboard requires ``mem_paddr`` 0 on their records.

Note that QEMU answers byte and halfword accesses to the CLINT with an access
fault and reads each UART register on its own, returning it in the low byte
whatever the access size. The test system returns every byte of a wider UART
read, so programs read the UART a byte at a time except at offset 0, and use
only word and doubleword CLINT accesses.

FP programs
-----------

The FP programs check the F and D instructions at the top level. Every FP
register write is in the commit log, so each result is compared with QEMU bit
for bit, NaN box included. Flags are seen only where a program reads them
(``frflags``, ``frcsr`` or another CSR instruction on ``fflags``), so every
program reads them after the work it checks. The speculation cases repeat over
cold lines, so that FP loads miss or FP work waits on an integer miss, and
most of them also read the line at 0x8071_0000 in every round, which the
forced-fail runs snoop (section "Snoops").

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Program
     - Checks
   * - ``fp_fma_chain``
     - Dependent multiply-add chains in both formats and every rounding mode.
   * - ``fp_convert``
     - Conversions, moves, compares, ``fclass``, minimum and maximum, sign
       injection.
   * - ``fp_divsqrt``
     - Divide and square-root chains in every mode, back to back, special
       operands, and an operand that is not NaN-boxed.
   * - ``fp_flags_frm``
     - ``frm``, ``fflags`` and ``fcsr`` through every CSR form, ties in each
       mode, and flags read right after their producer and while a divide
       still runs.
   * - ``fp_load_miss_fma``
     - 512 ``fld`` and ``flw`` that miss, each feeding a multiply-add at once,
       a missing load feeding a divide, NaN boxing of loaded singles. Then 16
       rounds in which one missing ``fld`` and one missing ``flw`` each feed
       a chain of 24 multiply-adds, with three integer ops and a load between
       the links, so that the integer work can run ahead of the chain.
   * - ``fp_epoch_flags``
     - A deferred branch on a missing load chooses between two paths whose
       FP ops raise different flags (overflow on one, divide by zero on the
       other), next to an inexact divide run ahead and an underflow on the
       missing value. Then a loop in which only one path has FP ops (invalid,
       inexact). The flags are read after each round, so flags of the wrong
       path, run ahead in an epoch that fails, must not show, and those of
       the older work must.
   * - ``fp_epoch_dirty``
     - ``mstatus.FS`` set to Clean before each round, then a deferred branch
       on a missing load that skips an ``fadd.d`` on one path, and
       ``mstatus`` read at the join. A write run ahead on the wrong path must
       leave FS Clean. Then an FP write on a missing value must make it
       Dirty.
   * - ``fp_divsqrt_fail``
     - An older ``fdiv.d`` running when a miss takes its checkpoint, a
       younger ``fsqrt.d`` and ``fdiv.d`` in the new epoch, a single divide on
       the missing value, and a divide or square root on the wrong path of a
       deferred branch, started after a delay that shrinks by four every
       round so that some are still running when the branch fails. Divides
       that matter read their own destination, and the correct path writes
       the register that the wrong-path divide targets.
   * - ``fp_frm_dynamic``
     - Each way of writing ``frm`` followed at once by every kind of rounding
       operation in the dynamic mode, a dynamic add on a missing value with a
       ``frm`` write right behind it, and the illegal-instruction cases: a
       dynamic operation under ``frm`` 5, 6 and 7 (``fcvt.d.s`` and
       ``fcvt.d.w`` with rm 7 included) and rm 5 and 6 in the encoding, while
       operations without rounding and with a static mode do not trap.
   * - ``fp_commit_inflight``
     - Design review O1 with FP: a multiply-add on the only missing ``fld``
       issued after a delay swept from 20 to 161 loop iterations in steps of
       three, so that it is in flight with an NA operand when the deferred
       queue empties, and the same with an ``fcvt.d.l`` of a missing integer
       load.
   * - ``fp_divide_miss``
     - A load of a cold line right behind an ``fdiv.d``, and another right
       behind an ``fsqrt.d``, with every operand ready, so that the divider
       finishes while the miss is outstanding.
   * - ``fp_divide_flags_sweep``
     - A division by zero run ahead behind a deferred add, and on one path
       of a deferred branch (with an invalid square root on the other),
       started after a delay loop that runs once more in each of 32 rounds,
       and the same again with one more instruction in front of the loop.
       At fixed latency the divide's late write then lands from 29 cycles
       before to 31 cycles after the commit or fail of its epoch, the same
       cycle included. The flags are read after every round.
   * - ``fp_divide_commit_flags``
     - A division by zero and an inexact square root run ahead behind a
       deferred add, read from ``fflags`` in every round. A delay loop of 94
       to 101 iterations and 0 to 15 dependent adds, with an FP move just in
       front of the divide, sweep the divide's retire across the replay and
       commit of its epoch. At fixed latency under the simultaneous policy
       a few of the 128 rounds retire the divide in the commit cycle, and
       that run must reach ``cover_fp_divide_retire_at_commit``.
   * - ``fp_divide_flags_commit_sweep``
     - A missing ``ld`` whose line comes from the L2, a deferred ``addi``, 0
       to 63 filler ``addi``, then ``fdiv.d`` by zero and an inexact
       ``fsqrt.d`` run ahead, so that the divide retires across the replay
       and commit of the epoch. ``fflags`` must read 0x09 in every round.
       Requires ``cover_fp_divide_retire_at_commit`` when speculating.
   * - ``fp_int_pairs``
     - A loop of 16 independent FP ops, each next to an integer op, between
       two reads of ``mcycle`` and ``minstret``. ``measure-fp-pairs`` prints
       its IPC.
   * - ``review_o4_fp_pair``
     - Design review O4 with FP (section "Design-review programs").
   * - ``fp_bypass_chain``
     - Dependent chains through every FP bypass source (multiply-add to
       multiply-add, FP load, FP store data, moves and conversions both ways,
       divide to multiply-add) in both formats, and a missing ``fld`` whose
       NA flag goes through each source and is replayed. A chain of 128
       dependent ``fmadd.d`` between counter reads gives
       ``measure-fp-chain`` its figure.
   * - ``fp_dependent_latency``
     - A long and a short chain of dependent ``fmadd.d`` through ``rs1``,
       ``rs2`` and ``rs3`` in turn, each between reads of ``mcycle``.
       ``check-fp-latency`` takes the difference, so the counter reads and
       calls cancel, and fails when the slowest operand needs more cycles
       per link than ``TB_FP_FMA_ISSUE_CYCLES`` (4, the design document's
       figure).

The suite runs each program on the large build under each policy (the
simultaneous one at random latency with snoops, seed 3) and on the small
build under the exclusive policy, ``review_o4_fp_pair`` and
``fp_commit_inflight`` also under the simultaneous policy at fixed latency,
``fp_divide_commit_flags`` the same way with its cover point required,
and ``fp_epoch_flags``,
``fp_divsqrt_fail`` and ``review_o4_fp_pair`` with forced fails
(``+snoop_speculative=200 +min_fails=1``) on the large build under the
exclusive and simultaneous policies and on the small build. ``make tb-fp``
runs every FP program and every generated ``fp`` seed under every policy of
both builds, in the modes of ``tb-sweep``, together with the forced fails.
The same runs are part of ``tb-sweep``.

Performance kernels
-------------------

The kernels check their own results, so they pass in QEMU like any other
program, and they read ``mcycle`` and ``minstret`` at their start and end. The
targets themselves are read from the hpm counters.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kernel
     - Shape
   * - ``kernel_dram_loads``
     - Four independent ``ld`` per iteration at a 64-byte stride, 256 bytes per
       iteration over 1024 iterations (256 KiB, eight times the L1D). Every load
       touches a line for the first time, so each one misses to DRAM whatever
       the L2 holds. Four independent accumulators keep the adds off the
       critical path.
   * - ``kernel_dep_add``
     - 16 pairs ``add a, b, s1`` then ``add d, a, s2`` per iteration, each pair
       independent of the others, 500 iterations. 34 instructions per
       iteration with the loop counter and branch.
   * - ``kernel_mispredict``
     - One load per 64-byte line over 1024 lines of pseudo-random data, with two
       branches on bits of each loaded value, so the branches are taken at
       random and resolve only when the miss returns.

For shorter runs, ``ITERATIONS`` of ``kernel_dram_loads`` and
``kernel_dep_add`` can be set at build time, for example
``make SW_DEFINES=-DITERATIONS=64 build/sw/kernel_dep_add.hex``.

Program generator
-----------------

The generator in ``dv/gen`` writes random RV64IMAC programs, and RV64GC
programs in its ``fp`` profile, that link with the same start-up code and pass
through the same QEMU flow as the directed cases.
It is a small set of SystemVerilog classes run in Verilator. The knobs of a
program are drawn in one ``randomize()`` call under the constraints of its
profile, and everything below them comes from a seeded xorshift generator,
because ``randomize()`` is too slow to call per instruction. A program is fixed
by its profile and seed, so the same Verilator and z3 always write the same
file. The ``defer`` and ``serial`` profiles draw their knobs from a subclass
with its own constraints and the weights of their four categories, so that
the solver writes the same programs as before for the other profiles. The
``fp`` profile has a subclass of its own for the same reason.

A program sets up its registers, runs weighted blocks until its length
estimate reaches the target, returns to M-mode, checks its trap counts and
writes the pass code. Each block comes from one category:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Category
     - Block
   * - ``alu``
     - Register, immediate, shift, W-form, multiply and divide operations on
       edge and random values, with some writes to x0.
   * - ``chain``
     - Each instruction reads the result of the one before, including loads
       whose address is taken from the previous result.
   * - ``pair``
     - A loop of independent producer and consumer pairs (``add a, b, c`` then
       ``add d, a, e``), as the cascade issues them.
   * - ``miss``
     - A loop of loads, and a few stores, at the miss stride through a region
       larger than the L1D, so every line is touched for the first time.
   * - ``local``
     - Loads and stores of every size in a 2 KiB region, many of them on bytes
       stored just before (same bytes, narrower inside, wider around).
   * - ``branch``
     - A loop of forward branches on bits of a shuffled register, which go
       either way at random, and on the loop count or fixed compares.
   * - ``call``
     - Direct and indirect calls into generated functions that may call later
       functions in turn or end in a tail call.
   * - ``amo``
     - AMOs of both widths with every ordering bit, LR/SC pairs, LR/SC retry
       loops, and a second SC that finds no reservation.
   * - ``csr``
     - Reads and writes of scratch and exception registers and ``mstatus.MXR``
       in M-mode or S-mode.
   * - ``trap``
     - One exception on purpose: ``ecall``, ``ebreak``, illegal encodings,
       privileged instructions in a lower mode, access faults on loads, stores,
       AMOs and fetches, or a misaligned LR, SC or AMO.
   * - ``vm``
     - Loads, stores and AMOs through a window of eight 4 KiB user pages, edits
       of their PTEs followed by ``sfence.vma`` (global, by address or by
       ASID), PTE read-back and fetches from the window.
   * - ``phase``
     - A move to another privilege mode. Lower modes return to M through an
       ``ecall`` that resumes in M-mode.
   * - ``irq``
     - A software or timer interrupt in the pattern of section "Interrupt
       programs".
   * - ``miss_chain``
     - A load at the miss pointer and a chain of 3 to 12 steps on its result:
       ALU ops, multiplies, divides, loads and stores whose address comes from
       the chain, and independent work between the links.
   * - ``miss_branch``
     - A loop of branches on a load at the miss pointer mixed with the
       shuffled register, so they resolve only when the miss returns and go
       either way at random.
   * - ``store_alias``
     - A store whose address (mostly the load's value masked to zero) or
       data waits for a load at the miss pointer, then younger loads and
       stores of every size to the same doubleword.
   * - ``miss_serial``
     - A load at the miss pointer, a little independent work, then a CSR
       write, an AMO, an LR/SC pair, a fence or ``fence.i``, or a PTE edit
       with ``sfence.vma``.

Registers are split so that every access is either legal or traps on purpose:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Use
   * - t0 to t3, a0 to a7, s2 to s7
     - Random data, destinations of generated instructions.
   * - s0, s1
     - Base of the local region, miss pointer.
   * - s8
     - Loop counter. Loops never nest.
   * - s9
     - Shuffled value that random branches test.
   * - s10, s11
     - Base of the AMO region, base of the page window (0x4000_0000).
   * - t4 to t6
     - Scratch for addresses and the ``mln_test.h`` macros. Never live across
       an instruction that traps.
   * - ra, sp
     - Calls, and the stack of nested calls.

Knobs
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Knob
     - Meaning
   * - ``weight``
     - Weight of each category, 0 to 60.
   * - ``target_instructions``
     - Length estimate at which the blocks stop, 900 to 2200. Handlers and
       loops are counted, and programs retire about 900 to 2400 instructions.
   * - ``miss_footprint_kib``
     - Size of the miss region: 64, 128, 256 or 512 KiB.
   * - ``miss_stride``
     - Bytes between miss loads: 64, 128, 192, 576, 4096 or 8192. The last two
       put successive loads into one L1D set.
   * - ``miss_loads_per_iteration``
     - 1 to 4.
   * - ``mispredict_percent``
     - Share of branches that test a random bit, 20 to 90.
   * - ``alias_percent``
     - Share of local accesses that overlap a recent store, 10 to 70.
   * - ``pte_edit_percent``
     - Share of S-mode page-window operations that edit a PTE, 10 to 40.
   * - ``function_count``
     - Generated functions, 3 to 8.
   * - ``use_vm``, ``asid``
     - Sv39 with this ASID for S-mode and U-mode.
   * - ``use_delegation``
     - Illegal instruction, breakpoint and load and store page faults from
       S-mode and U-mode go to the program's own S-mode handler.
   * - ``allow_s``, ``allow_u``
     - Modes that phases may enter.

Profiles
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Profile
     - Mix
   * - ``alu``
     - ALU blocks, chains and pairs, a few branches and calls. M-mode only.
   * - ``mem``
     - Miss-heavy loads and local loads and stores, with chains and a few AMOs.
       M-mode only.
   * - ``branch``
     - Branches and calls with some ALU work. M-mode only.
   * - ``amo``
     - AMOs and LR/SC, local accesses and misaligned atomics that trap.
       M-mode only.
   * - ``vm``
     - Sv39 page-window work in S-mode and U-mode, with PTE edits, page
       faults, access faults and mode changes. Starts in S-mode or U-mode.
   * - ``priv``
     - Mode changes between M, S and U, traps from each mode, CSR accesses and
       interrupts, without translation.
   * - ``mix``
     - Every category, each weight 2 to 20, with Sv39 in S-mode and U-mode.
   * - ``defer``
     - Chains and branches on missing loads, stores aliasing deferred
       stores, and miss loops, in M-mode. Blocks are added until at least 640
       loads have gone through the miss pointer, more lines than the large
       L1D holds (512). Mispredict share 50 to 95 %.
   * - ``serial``
     - Serializing instructions behind missing loads, chains on misses,
       aliasing stores, AMOs and page-window work with PTE edits, in M-mode
       and S-mode under Sv39.
   * - ``fp``
     - The FP categories below, with ALU, local, miss and integer
       chain-on-miss blocks between them, in M-mode (subsection "FP
       profile").

FP profile
~~~~~~~~~~

The ``fp`` profile writes RV64GC programs for the FP flow of section "Test
programs". Its set-up turns ``mstatus.FS`` on, clears ``fcsr`` and writes all
32 FP registers, because QEMU and the core need not start them alike. Its miss
region (64 or 128 KiB) is in ``.data`` and holds FP values, so that FP loads
at the miss pointer read doubles and pairs of singles instead of zeros, and
its local region holds FP values too. Values are doubles within 2^20 of one
or singles within 2^10, and a share of them (``special_percent``) are zeros,
infinities, quiet and signaling NaNs, subnormals, the extreme normals or any
bit pattern. Every FP register is data, and integer results of FP
instructions go to the integer pool. The last instruction before the trap
check reads ``fcsr``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Category
     - Block
   * - ``fp_arith``
     - 4 to 16 random FP operations on random registers: add, subtract,
       multiply, the four multiply-adds, minimum and maximum, sign injection,
       compares, ``fclass``, conversions to and from every integer type and
       between the formats, moves both ways, a register reloaded through
       ``fmv.d.x``, some divides and square roots, and integer ops.
   * - ``fp_chain``
     - 6 to 20 dependent links, mostly multiply-adds with the previous result
       as multiplicand or addend, and also divides, format changes, a trip
       through the integer file (``fmv.x.d``, ``xori``, ``fmv.d.x``) or through a
       conversion to integer and back, and compares. One link in 20 uses the
       other format, so that a register of the wrong width reads as the
       canonical NaN. One to three integer ops follow half the links.
   * - ``fp_miss``
     - A loop of 2 to 8 iterations with one or two ``fld`` or ``flw`` at the
       miss pointer (or an ``ld`` moved in with ``fmv.d.x`` or a conversion),
       each feeding 2 to 8 multiply-adds, divides or other operations on an
       accumulator, with up to three integer ops after each. Then, at random,
       FP stores of the result (one that misses, to the next line of the miss
       region, and one read back at once by an integer load), a branch on a
       compare of the loaded value over a few FP or integer ops, and a load
       whose address is an FP result converted to an integer.
   * - ``fp_local``
     - FP loads and stores in the local region: a store read back in the
       same width, two singles read as a double, a double read as a single,
       integer stores read by ``flw`` and FP stores read by integer loads.
   * - ``fp_csr``
     - ``frflags``, ``fsflags``, ``csrrsi`` and ``csrrci`` on ``fflags``,
       ``frrm``, ``fsrm``, ``fsrmi``, ``frcsr`` and ``fscsr``, each followed
       by one to four operations in the dynamic mode. Now and then ``frm`` is
       set to 5, 6 or 7 for one dynamic operation, which must trap as an
       illegal instruction, and is then set to a valid mode again.
   * - ``fp_divide``
     - Up to four divides and square roots back to back with their
       consumers after some integer work, two or three divides of a register
       into itself, a divide followed by ``frflags``, or a divide whose
       destination a younger operation writes again before it is read.

.. list-table:: Knobs of the ``fp`` profile
   :header-rows: 1
   :widths: 32 68

   * - Knob
     - Meaning
   * - ``fp_weight``
     - Weight of each FP category: ``fp_arith`` and ``fp_chain`` 10 to 25,
       ``fp_miss`` 20 to 40, ``fp_local`` and ``fp_csr`` 5 to 15,
       ``fp_divide`` 4 to 10. ``alu`` and ``local`` weigh 2 to 8, ``chain``,
       ``pair`` and ``miss`` 0 to 5 and ``miss_chain`` 2 to 10.
   * - ``single_percent``
     - Share of single-precision operations and values, 20 to 60.
   * - ``dynamic_percent``
     - Share of rounding operations that use ``frm``, 20 to 80. The others
       take one of the five static modes.
   * - ``special_percent``
     - Share of special values, 5 to 25.
   * - ``fp_miss_percent``
     - Share of loads at the miss pointer in ``fp_miss`` that are FP loads,
       50 to 90.
   * - ``target_instructions``
     - 1500 to 2800.

Translation and traps
~~~~~~~~~~~~~~~~~~~~~

Under Sv39 the root table maps the RAM gigapage at 0x8000_0000 to itself, so
code, data and the default handler keep their addresses. S-mode cannot fetch
from a user page, so the gigapage carries the U bit only while the program is
in U-mode, and M-mode rewrites it with ``sfence.vma`` on each mode change. A
second copy of the gigapage at 0xC000_0000 has no U bit, and the S-mode handler
runs from there. ``mstatus.SUM`` stays set, so S-mode reaches the user window,
and only MXR is toggled by the CSR blocks. Window pages are never executable,
so a jump into the window always takes an instruction page fault. A window page
that is remapped to the I/O hole at physical address 0 gives access faults,
and its PTE is written with A and D already set so that no hardware update
meets the fault.

Every intended trap is counted when the program is built. The default handler
of ``crt0.S`` skips the trapping instruction, and the S-mode handler does the
same and counts in ``gen_supervisor_traps``. Fetch faults resume at a label
instead, because the faulting address cannot be read back. At the end the
program fails with code 0x200 unless both counts match, which catches a trap
that went to the wrong mode or did not happen.

The rules of section "Rules for programs" hold by construction. Ordinary
loads and stores are always naturally aligned and only LR, SC and AMOs are
misaligned on purpose. Every SC writes a real register. Counters are never
read, and the interrupt blocks clear ``mstatus.MIE`` before they make the
interrupt pending. Access faults use 0x0000_0000 to 0x0000_0FFF, 0x8800_0000
and up (loads and fetches only), and (in M-mode) 0x100_0000_0000. The miss and window regions are in
``.bss``, except the miss region of the ``fp`` profile, so the programs also
rely on RAM beyond the image reading zero.

Running the generator
~~~~~~~~~~~~~~~~~~~~~

``dv/gen/gen.mk`` builds the generator once in ``build/gen/obj`` and reuses the
rules of ``dv/sw/sw.mk`` for everything after the assembly file. A program is
named by its profile and seed, and every file of section "Test programs" can
be made for it:

.. code-block:: text

   make -f dv/gen/gen.mk build/gen/vm_17.commits build/gen/vm_17.hex

The generator can also be run alone, for example
``build/gen/obj/mln_gen_top +profile=mem +seed=4 +out=mem_4.S``. The first
lines of a generated file give its profile, seed, length estimate and trap
counts.

``make -f dv/gen/gen.mk gen-refcheck`` generates seeds 1 to 5 of every profile
and seeds 1 to 8 of ``fp``, runs each in QEMU to a pass and converts its log. It prints one ``PASS`` or
``FAIL`` line per program and ``gen-refcheck: N passed, N failed``. With nine
profiles it took 5.5 minutes with the generator build on a busy machine (1.7
minutes of CPU). Each QEMU run is cut at 20 s (``QEMU_TIMEOUT``),
because a generated program normally finishes in about a second.

Testbench
---------

The top-level testbench runs one program on ``mln_core`` and checks it from
both sides: the retire trace against the reference commit log, and the AXI and
snoop ports against a transaction-level model of what may leave the core. It is
written as plain SystemVerilog classes in ``dv/tb`` and runs in Verilator with
``--timing``. ``mln_tb_top`` holds the core, the interface ``mln_tb_core_if``
that the classes drive through, and the protocol assertions of
``mln_tb_axi_assert``. The harness class owns every other component and steps
them once a cycle: it samples all signals at the rising edge, lets each
component update its state, and drives the new inputs at the falling edge, so no
input ever changes at an edge the core samples.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Role
   * - ``mln_tb_harness``
     - Plusargs, image loading, reset sequences, the cycle loop, the watchdog,
       the end of a run and the verdict.
   * - ``mln_tb_axi_memory``
     - AXI4 slave with the RAM, an L2 latency model, the devices and the L2's
       snoop rules.
   * - ``mln_tb_snoop_driver``
     - Invalidation snoops at a set rate, and the final flush.
   * - ``mln_tb_irq_driver``
     - CLINT and the external-interrupt register, and the four interrupt
       inputs they drive.
   * - ``mln_tb_bus_checker``
     - Transaction-level bus checks (section "Bus-side checks").
   * - ``mln_tb_commit_log``, ``mln_tb_scoreboard``
     - Reference log reader and the in-order comparison of retire records.
   * - ``mln_tb_axi_traffic``
     - Bus master that stands in for the core in the self-test.

The test system has this map. Every other address answers SLVERR to reads and
writes, so RAM past 128 MiB and the holes in the I/O range give access faults.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Address
     - Device
   * - ``0x8000_0000`` to ``0x87FF_FFFF``
     - RAM, loaded from ``NAME.hex`` and zero elsewhere.
   * - ``0x0010_0000``
     - Test finisher. A 32-bit write of 0x5555 passes, ``(code << 16) |
       0x3333`` fails.
   * - ``0x1000_0000``
     - UART transmit register. Bytes are printed to the run log line by line.
       Offset 5 (line status) reads 0x60.
   * - ``0x0200_0000``
     - CLINT: ``msip`` at +0x0 drives ``irq_msoft_i``, ``mtimecmp`` at +0x4000,
       ``mtime`` at +0xBFF8. ``irq_mtimer_i`` is high while ``mtime`` is at
       least ``mtimecmp``.
   * - ``0x0020_0000``
     - External-interrupt level register, 32 bits. Bit 0 drives
       ``irq_mext_i`` and bit 1 ``irq_sext_i``. Accesses of any other width
       to this register and the two below answer SLVERR.
   * - ``0x0020_0004``
     - Delayed raise. A write of N sets bit 0 of the level register N cycles
       after the write's B response, and the testbench then measures the
       interrupt latency (section "Self-checking programs"). Reads 0.
   * - ``0x0020_0008``
     - Cold flush. A write snoops out every line the core holds with a unique
       copy and then empties the L2, so that the next reads go to DRAM. Reads
       1 until that is done.
   * - ``0x0000_0000`` to ``0x0000_0FFF``, ``0x0020_0100`` to
       ``0x0020_013F``
     - Debug module and its script registers, only with ``+debug_rom``
       (section "Debug module").

``mtime`` counts once every 40 cycles (10 MHz at 400 MHz) and ``mtimecmp``
resets to 0, as in QEMU's ``virt`` machine. QEMU has no copy of the
registers at 0x0020_0000, so programs that use them cannot be compared with a
reference and must check themselves.

AXI model
~~~~~~~~~

Reads are served from a list of accepted requests. Requests with the same ID
are answered in order, and different IDs in any order, one burst at a time. The
latency is counted from the AR handshake to the first beat.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Item
     - Fixed mode
     - Random mode
   * - RAM read
     - 20 cycles on an L2 hit, 200 on a miss
     - 1 to 600 cycles, most below 30
   * - Write response
     - 20 cycles for RAM, 4 for devices
     - 1 to 80 cycles
   * - AR, AW and W ready
     - always high
     - high in 65 % of cycles
   * - R and B
     - oldest ready response first, beats back to back
     - random choice, gaps before and inside bursts, R beats of different IDs
       interleaved

The L2 is 1 MiB, direct-mapped, with 64-byte lines, and every read or
write-back installs its line. RAM and devices change only when the B response
is accepted, so a read that overtakes a write returns the old data. A read
gets SLVERR on every beat (fixed mode) or on some beats (random mode) when it
falls outside the map or on a line given with ``+bad_lines``. The reference
cannot model bad lines, so only self-checking programs use them. In random
mode the model switches between bursts of different IDs beat by beat, as the
interface specification allows. ``+interleave=0`` turns that off and
``+interleave=1`` turns it on in fixed mode.

``+write_delay=N`` adds N cycles to every RAM write response. The window in
which a read can overtake a write-back then grows to hundreds of cycles, and a
core that reads a line before the B response of its write-back gets the old
data and fails the comparison. The bus checker reports the read as well.

The L2 treats the core's I-cache as another agent. Before it serves an I-cache
fill (``ar.user[0]`` = 0, ``ar.prot[2]`` = 1) it waits for every older L1D fill
of the same line, and if the line is then held with a unique copy it snoops it
out and waits for the acknowledge. Stores made before a ``fence.i`` are then in
RAM when the instructions after it are fetched. This snoop is queued ahead of
the random ones and is sent even when ``+snoop_rate`` is 0.

Snoops
~~~~~~

The model acts as the L2 and keeps its two rules: once it has sent the first
beat of a line it sends no snoop to that line until the last beat is accepted,
and it starts no read of a line while a snoop to that line waits for its
acknowledge. ``+snoop_rate=N`` starts N snoops per 1000 cycles on average, with
at most ``+snoop_depth`` (2) waiting. The target is picked as follows: 70 % a
line the core holds with a unique copy (filled with ``ar.user[0]`` set and not
written back or snooped since), 15 % a line whose fill has been requested but
has no data yet, 10 % a line held by the I-cache and 5 % any line of the first
megabyte of RAM. One snoop is also offered in the first cycle after every reset
release. Snoops invalidate only: RAM is never changed behind the core.

Random snoops pause from a retired LR until the next SC or trap retires. The
interface specification holds a snoop to a reserved line for at most 128
cycles, so an SC delayed past that (by an I-cache miss, for example) may fail
where QEMU succeeds, and the commit log would no longer match. Snoops to
reserved lines are made on purpose with ``+snoop_lr`` instead.

Three modes aim snoops at chosen moments. The snoops they queue go ahead of
the random ones, and a read of a queued line waits for its acknowledge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Snoop
   * - ``+snoop_fills=N``
     - At the line of a fill, as its AR is accepted, for N fills in 1000. The
       fill has no data yet, so the core must acknowledge at once, and the
       model serves the fill only after that.
   * - ``+snoop_stores=N``
     - At the line of a store retired in M-mode (whose virtual address is its
       physical one), for N stores in 1000, so that it meets the store while it
       drains.
   * - ``+snoop_line=A``, ``+snoop_lr=N``
     - At line A after N in 1000 retired LRs, which lands between the LR and
       its SC. ``+snoop_line`` also aims every random snoop at A.
   * - ``+snoop_line=A``, ``+snoop_speculative=N``
     - At line A after N in 1000 speculative records of the ahead thread. A
       program that reads A in every epoch then sees that epoch fail, which
       is how the design-review programs force a fail.
   * - ``+snoop_line=A``, ``+snoop_replay=N``
     - At line A after N in 1000 records of the behind thread, so that the
       snoop lands during replay.
   * - ``+snoop_line=A``, ``+snoop_pair=N``
     - At line A and the line after it, in consecutive cycles, after N in
       1000 speculative records of the ahead thread. The order alternates,
       so a program that reads one line in each epoch sees two fails meet
       in both orders.
   * - ``+snoop_line=A``, ``+snoop_flush=N``
     - At line A in N of 1000 aimed cycles (section "Aiming at the shadow
       cycle").

Aiming at the shadow cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

W decides a flush in one cycle and the flush acts in the next, the shadow
cycle (design document, section "Flush and the shadow cycle"). The trace
record of the flush comes out in the shadow cycle itself, so an input that
the testbench places after seeing it always comes too late. Instead the
harness predicts the next shadow cycle from the spacing of the last two
flushes it has seen, which is exact when a program flushes at a steady rate
(a loop of ``ecall`` or CSR writes), and places the aimed inputs about that
cycle. Each prediction takes the next of the offsets -5 to +2 cycles from
the predicted cycle, so a steady loop meets the shadow cycle every eighth
flush whatever the pipeline adds. Interrupts and halt requests come one at a
time, so they take the offsets in turn among themselves instead: the eight
raises of a program that makes eight see each offset once. The early offsets are there because a fill
writes its line some cycles after its first beat. The harness counts as a
flush a trap or debug entry, a fail event, and a retired ``mret``, ``sret``,
``dret``, CSR write, ``wfi``, ``fence.i`` or ``sfence.vma``. A spacing of more
than 2,000 cycles is not used.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Input at the aimed cycle
   * - ``+snoop_line=A``, ``+snoop_flush=N``
     - A snoop at line A, for N of 1000 predictions.
   * - ``+fill_flush=N``
     - For N of 1000 predictions, no read response starts from the
       prediction until the aimed cycle, so the fills that became due in
       between start there.
   * - ``+irq_flush=1``
     - The delayed raise (0x0020_0004) waits after its countdown for the next
       aimed cycle, and the latency is measured from there. A raise that
       finds none in 10,000 cycles is made anyway and noted in the log.
   * - HALT_ON event 4
     - A debug halt request (section "Script registers").

Whether the input met the shadow cycle is shown by the design's cover points
(section "Cover points"), not by the testbench.

Scoreboard
~~~~~~~~~~

Retire records are compared with the commit log in program order, slot 0
before slot 1. A retired instruction must match its ``I`` line in pc,
instruction, privilege, register write and memory write, and a trap its ``T``
line in pc, cause (bit 63 for interrupts) and ``tval``. Register values of
counter reads are not compared (section "Counter reads"). A record with
``rd_late`` set leaves its register value open until the ``late`` record with
the same sequence number arrives. Sequence numbers must increase by one from
record to record.

With the policy off, a speculative record, a record of the behind thread, a
nonzero epoch or any commit or fail event is an error. Under the other
policies the scoreboard follows the retire-trace rules of the interface
specification. A non-speculative record is compared at once, and it is an error
while records of an open epoch are still held. A speculative record is held
until its epoch commits or fails. At a commit the held records of that epoch
are sorted by sequence number, counted from the number after the last compared
record, and compared one by one, so a missing or extra instruction shows up as
a sequence-number mismatch. At a fail the held records of every epoch in
``fail_epochs`` are dropped, and the next record must again carry the number
after the last compared one. The events of a cycle are taken after its records.
Late register writes are matched by sequence number with a held divide (which
then takes the value) or with a compared one. The number of commits and of
fails by cause is printed at the end of the log.

The scoreboard also keeps the stores of epochs that did not commit, so that
the bus checker can tell when one of them leaves the core. The store records
of an open epoch are the held records. At a fail, the store records of the
failed epochs are kept as well (the latest 64), because the re-execution of a
failed epoch usually stores the same value to the same word, and a drain of
the failed store would otherwise look like an early drain of the new one
(section "Bus-side checks"). Every store record must also give a physical
address with the page offset of its virtual one. A record that is no load, store, LR,
SC or AMO, and every trap record, must give ``mem_paddr`` 0.

Two differences from the reference are legal and are let through. The
interface specification lets a snoop that has waited 128 cycles clear an LR
reservation, and QEMU never loses one, so an SC that fails where the reference
succeeds is accepted when a snoop was accepted at most 1000 cycles before its
LR or later. The core's retry is then not compared, but it may not store or
trap, and it must come back to the same SC within 1000 records and succeed
there. An I/O store that takes an access fault has already been sent, so its
drain record is dropped when the trap retires. The scoreboard also prints the
value of every counter read, which the targets use.

The first mismatch ends the run and prints the program, seed, cycle, record
number and both records::

   ERROR scoreboard: first mismatch (instruction) in fence_i_smc, seed 1, cycle 1637, record 63, commit-log line 63
     core: I 00000000800002b0 00100513 M x10=0000000000000001  (seq 62)
     ref:  I 00000000800002b0 00200513 M x10=0000000000000002

Store shadow
~~~~~~~~~~~~

The scoreboard compares a speculative load only at the commit of its epoch,
often thousands of cycles after the load read its data, and never compares a
load whose epoch fails later. ``mln_tb_store_shadow`` checks every load in the
cycle its retire record appears. It keeps what the store queue must hold as
far as the trace shows it: every retired store that has not drained, in
program order, with its physical word, byte mask and data. A store of an open
epoch carries the epoch, and the rest are committed. Memory is the program
image with every drain record applied, the walker's A and D updates included.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Trace event
     - Shadow
   * - store record
     - Added, tagged with its epoch when speculative and committed otherwise.
       An AMO or SC whose drain came first is not added.
   * - load record
     - Checked at once, or held to its commit (see below).
   * - commit of an epoch
     - Its stores become committed, and its held loads are checked.
   * - fail
     - The stores and held loads of the failed epochs are dropped.
   * - drain record
     - Memory takes the bytes, and the oldest committed store to that word
       leaves the shadow if it has the same mask and data.

A load is expected to return, byte by byte, the data of the youngest store
older than it in program order, or memory where no such store waits. Program
order comes from the sequence numbers, counted on from the last committed
record so that they do not wrap. The loads checked are the integer, FP and
compressed loads and LR, to RAM. AMOs are left out because their drain can
come before their record, when memory already holds the new value.

A load can be checked at once when every older instruction has given its
record. This holds for a non-speculative record and, in practice, for a
replay, because the oldest epoch replays its queue in order and its ahead
records older than the replay came before it. An ahead-thread load may still
have an older instruction waiting in a deferred queue. If that is a store
whose address was unknown, the load may return older data legally, since the
alias check fails the epoch when the store replays, and data that matches the
shadow may turn out wrong once the store is known. Such a load is therefore
held, whatever it read, and checked at the commit of its epoch, when every
older record is known. It is dropped if the epoch fails. A load whose epoch
fails in the cycle of its own record is dropped as well, because the event of
a cycle acts after its records.

A mismatch fails the run with the program, seed, cycle, the load and the
store it should have read::

   ERROR store shadow: first stale load in review_o6_replay_store_load, seed 1, cycle 2688: replayed load at pc 00000000800001fe (seq 92, epoch 0) read 0000000000000064 at 0080400000 where the youngest older store gives 0000000000000065, from the store at pc 00000000800001fa (seq 91, epoch 0) to 0080400000 (mask 11111111, data 0000000000000065)

The end of each run prints how many loads were checked, how many of them
took bytes from a store that had not drained, how many of them were held to
their commit, and the most stores the shadow held at once.

End of a run
~~~~~~~~~~~~

A run ends when the finisher is written. The harness then waits for the rest of
the log to be matched and for every committed store to drain, snoops out every
line the core holds with a unique copy, waits for the acknowledges and write
responses, and compares RAM with the committed image. A finisher value other
than 0x5555 fails the run. So does a watchdog: no finisher write within
``+timeout`` cycles, or nothing retired for ``+hang`` cycles.

Cover points
~~~~~~~~~~~~

The core model is built with Verilator's ``--coverage-user``, which counts
the hits of every ``cover property`` in the RTL. Each run writes the counts
to its own file next to its log (``RUN.cover``, given with
``+verilator+coverage+file+``), and once the run has passed,
``dv/tb/mln_tb_cover.py`` appends one line per cover point to the log, with
the hits of all instances added up::

   mln_tb: cover cover_shadow_store_e3 12

A run given ``+require_cover=NAME,NAME`` then fails with ``required cover
point NAME not reached`` when a named cover point has no hit, and with ``is
not in the design`` when the RTL has no cover property of that name. A
coverage file that is missing or cannot be read fails the run as well. The
counts are read from the file because ``get_coverage()`` returns 0 in
Verilator.

The files ``dv/tb/mln_tb_cover_*.sv`` are bound into the RTL of the top-level
model only and add cover points and checks that need the design's internal
state. One of them keeps the longest redirect of a replayed branch, for the
restart at the checkpoint and at the committed PC, because events 19 to 22
saturate at 15, and prints it at the end of a run that passes (a failing run
stops at its ``$fatal`` without it)::

   mln_tb: longest replayed-branch redirect 0 cycles to the checkpoint, 8 to the committed PC

Another asserts that the late-mark queue never spills in the core
(``late_core_never_spills``) and covers it with both entries taken
(``cover_late_full``).

Reset
~~~~~

Reset is asserted and released between clock edges. Every run starts with flops
at random values (``--x-initial unique`` and ``+verilator+rand+reset+2``). With
``+reset_at=N`` the harness asserts reset N cycles into the program, abandons
every transaction on its side of the bus, reloads RAM from the image and runs
the program again from the start. ``mln_tb_axi_assert`` checks that no valid or
ready output of the core (and no snoop ready or acknowledge) is high while reset
is asserted and at the first two rising clock edges after it is released.

When the check starts depends on what the flops held before. A flop with an
asynchronous reset takes its reset value only at an edge of its reset or of
the clock, so after time zero, with random initial state and possibly no edge
on the core's internal reset, the outputs are only defined after the first
rising clock edge with reset asserted. The first reset is therefore checked
0.1 ns after that edge. A reset asserted while the core runs finds the flops
out of reset, so it is checked 0.1 ns after ``rst_ni`` falls. From then on the
check is made at every clock edge while reset is low and at the first two
rising edges after it rises.

Speculation policy
~~~~~~~~~~~~~~~~~~

QEMU has no ``mlnspec``, so programs never touch it, and the testbench sets the
policy itself. ``boot_addr_i`` points at a stub of five instructions that the
harness places at 0x87FF_FF00, in the top 2 MiB of RAM that programs leave
alone:

.. code-block:: text

   csrrwi  zero, mlnspec, P     # P is 0 (off), 1 (exclusive) or 2 (simultaneous)
   csrr    t0, mlnspec          # must read back P
   li      t0, 1
   slli    t0, t0, 31
   jr      t0                   # to the program at 0x8000_0000

The scoreboard compares the stub's records with lines it builds itself, before
the first line of the commit log, so a wrong read-back of ``mlnspec`` fails the
run. ``crt0.S`` clears t0 before it is used. The stub runs again after a reset
in traffic. Every run goes through the stub, the policy off included.

Running
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Plusarg
     - Meaning
   * - ``+name=``, ``+image=``, ``+commits=``
     - Program name for reports, its RAM image and its commit log.
   * - ``+seed=N``
     - Seed of every random choice in the testbench.
   * - ``+latency=fixed|random``
     - Latency mode of the AXI model.
   * - ``+snoop_rate=N``, ``+snoop_depth=N``
     - Snoops started per 1000 cycles, and how many may wait.
   * - ``+policy=off|exclusive|simultaneous``
     - Speculation policy, written to ``mlnspec`` by the policy stub
       (section "Speculation policy"). The small build refuses
       ``simultaneous``.
   * - ``+reset_at=N``
     - Reset in traffic N cycles after the first release.
   * - ``+bad_lines=A,B``
     - Line addresses (hexadecimal) that answer SLVERR.
   * - ``+interleave=0|1``, ``+bus_trace=1``, ``+retire_trace=1``
     - Interleaved read bursts (default on in random mode), a log line for
       every transfer, and one for every retire record, late write, commit
       and fail.
   * - ``+write_delay=N``
     - Extra cycles before every RAM write response.
   * - ``+snoop_fills=N``, ``+snoop_stores=N``, ``+snoop_line=A``,
       ``+snoop_lr=N``, ``+snoop_speculative=N``, ``+snoop_replay=N``
     - Aimed snoops (section "Snoops").
   * - ``+io_reads=A:N``
     - The run fails unless exactly N uncached reads of address A reach the
       bus (hexadecimal address, decimal count).
   * - ``+min_fails=N``
     - Under the exclusive or simultaneous policy, the run fails unless at
       least N epochs failed. The forced-fail runs use 1, so that a run in
       which the aimed snoops never met an epoch does not pass unnoticed.
   * - ``+commits=none``
     - Self-checking program without a reference log.
   * - ``+irq_latency_max=N``
     - Bound on the latency of an interrupt raised through 0x0020_0004 (512).
   * - ``+timeout=N``, ``+hang=N``
     - Watchdog limits in cycles (20,000,000 and 20,000).
   * - ``+require_fp_replay=N``, ``+require_fp_speculative=N``,
       ``+require_fp_failed=N``
     - The run fails unless the retire trace holds at least N F or D
       records that were replayed, that ran ahead in an open epoch, or that
       were dropped when their epoch failed. Every run prints the three
       counts. The suite asks for them in ``fp_load_miss_fma`` and the
       ``fp`` seeds 1 and 2, with minimums well below the counts measured
       on the revision that added them, so that timing changes do not break
       the check.
   * - ``+debug_rom=FILE``, ``+halt_latency_max=N``
     - Debug module with its ROM image, and the bound on the latency of a
       requested halt (512), section "Debug module".
   * - ``+snoop_pair=N``, ``+snoop_flush=N``, ``+fill_flush=N``,
       ``+irq_flush=1``
     - Snoops in pairs and inputs aimed at the shadow cycle (sections
       "Snoops" and "Aiming at the shadow cycle").
   * - ``+require_cover=NAME,NAME``
     - Cover points the run must hit (section "Cover points").

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Result
   * - ``make tb-build``
     - Models of the large and small builds in ``build/tb/large`` and
       ``build/tb/small``.
   * - ``make tb-run NAME=smoke SEED=1``
     - One program under every policy of the build (or ``POLICY``), with
       ``CORE=large|small``,
       ``LATENCY``, ``SNOOP_RATE`` and extra plusargs in ``TB_ARGS``.
       ``TB_PROGRAMS=build/gen`` runs a generated program, and
       ``TB_PROGRAMS=build/tb/selfcheck`` a self-checking one, which has no
       reference log.
   * - ``make tb-regress``
     - Every directed program under every policy at fixed latency (seed 1),
       at random latency without snoops (seed 2) and with 20 snoops per 1000
       cycles (seed 3), and on the small build, plus reset-in-traffic runs of
       four programs (seed 4), one after the other. One ``PASS`` or ``FAIL``
       line per run and ``N passed, N failed``.
   * - ``make tb-selftest``
     - The AXI model and bus checks against ``mln_tb_axi_traffic``, in about
       20 s.
   * - ``make tb-suite``
     - The suite that ``make test`` runs (section "Suite").
   * - ``make tb-sweep``
     - The wider sweep outside CI (section "Suite").
   * - ``make target-ipc``, ``target-mlp``, ``target-redirect``
     - One target measurement, printed with its requirement and ``PASS`` or
       ``FAIL`` (section "Targets").
   * - ``make measure-fp-pairs``
     - IPC of ``fp_int_pairs`` with speculation off, between its counter
       reads. No figure is required, so it fails only when it cannot be
       measured.
   * - ``make measure-fp-chain``
     - Cycles per dependent ``fmadd.d`` in ``fp_bypass_chain`` with
       speculation off. No figure is required.
   * - ``make check-fp-latency``
     - Cycles per dependent ``fmadd.d`` through each operand in
       ``fp_dependent_latency``, against ``TB_FP_FMA_ISSUE_CYCLES``.
   * - ``make gen-fp-gaps``
     - Fails when an F or D opcode is drawn fewer than
       ``GEN_FP_MIN_DRAWS`` (4) times over the ``fp`` profile's seeds 1 to 8.
       Part of ``make test``.
   * - ``make tb-fp``
     - Every FP program and generated ``fp`` seed under every policy of both
       builds and the FP forced fails (section "FP programs"), with the
       summary of ``tb-sweep``.

Each run leaves its log in ``build/tb/runs``. The last line of a log is the
verdict, for example::

   mln_tb: PASS smoke build=large policy=exclusive latency=fixed seed=1 cycles=1532 retired=64 commits=0 fails=0 drains=3 writebacks=0 snoops=1 resets=1 errors=0

Self-checking programs
~~~~~~~~~~~~~~~~~~~~~~

Some cases cannot be compared with QEMU because they use the registers at
0x0020_0000, ``mlnerr`` or bad lines. They live in
``dv/tests/cases/selfcheck/``, outside the reference flow, and run with
``+commits=none``. The scoreboard then compares nothing and takes every store
that retires as committed, so the bus-side checks still apply in full, and the
program's finisher write gives the verdict.

``fp_hpm_events`` programs the hpm event selectors for the four FP events
(interface document), runs straight-line FP code, five divides and a chain
behind a missing load, and checks the exact counts, with between one and
eight replays when speculation is on.

Interrupt latency is measured by the testbench for every interrupt raised
through 0x0020_0004. It counts from the first rising edge at which the core
samples the input high to the edge at which the trap record appears. A value
of 0 means the trap was taken in the first cycle the input was high. A latency
above ``+irq_latency_max`` or an interrupt that is never taken fails the run,
and each latency is printed in the log.

``ad_store_irq_sweep`` checks that a store's D update is exact. In S-mode, an
``sd`` writes a 4 KiB page whose leaf PTE has V, R and W set and D clear, in
one section with A clear and in another with A set. Before each round the
PTE is reset, ``sfence.vma`` empties the TLBs and the cold flush sends every
line to DRAM, after which the root and middle table lines are loaded again.
The store's walk therefore waits for its leaf line from DRAM and ends in an
A/D swap. Right in front of the store, a write to 0x0020_0004 raises the
machine external interrupt 236 to 258 cycles after its B response, one cycle
later in each round. At fixed latency the leaf line's first beat arrives 241
cycles after that response on the large build and 239 on the small one, and
an input first sampled high 11 or 12 cycles after the beat meets the swap. The
handler loads the leaf PTE right after reading ``mcause``. With ``mepc`` at
the store, D must be clear, and with ``mepc`` behind it, D must be set. The
handler then clears the level register and returns, the store runs, and the
round checks the stored data and that A and D are set. Each section must take
at least one interrupt in front of the store and one behind it, so a window
that no longer straddles the swap fails. A failing check writes its code plus
the round's delay to the finisher (0x1000 for D set in front of the store).

``spec_late_stale_cause`` checks the cause of a late-mark fail. Each round
leaves a load of the snooped line in the older slot of the late-mark queue,
held in E3 behind a load that waits for the drain of a store it partly
overlaps, and snoops aimed at the shadow cycle of a CSR write
(``+snoop_line=80710000 +snoop_flush=1000``) take that line while the entry
waits. The CSR write then flushes the queue. One physical page is mapped at
two virtual pages that differ in bit 12. A load through the odd alias misses
and opens an epoch, and its synonym probe evicts the line that a load
through the even alias has just read, in the first cycle of the epoch,
before that load's late mark is in place. The program counts events 8
(snoop) and 12 (other) over its 32 rounds. Event 8 must stay at 0, and on the
large build with speculation on event 12 must count at least one fail. The
small build's sets hold both aliases, so there neither may count.

Debug module
~~~~~~~~~~~~

With ``+debug_rom=FILE`` the AXI model also plays the external debug module
of the debug mode document, and its range (0x0000_0000 to 0x0000_0FFF) and
script registers (0x0020_0100 to 0x0020_013F) answer instead of giving
SLVERR. Without the plusarg they stay holes, so the programs that fault on
purpose at 0x0000_0000 to 0x0000_0FFF keep doing so. The module drives
``debug_req_i`` and talks to the hart only through the debug module's range,
where the hart runs a small ROM of ours from ``dm_halt_addr_i`` (0x800) in
debug mode. A test program steers the module through script registers, so
every expected value sits in the program itself.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Offset
     - Use
   * - ``0x100``
     - HALTED. The ROM writes its hart ID here on every entry.
   * - ``0x104``, ``0x108``
     - GOING and RESUMING. The ROM writes them when it leaves for the program
       buffer or for ``dret``, and the module then clears FLAGS.
   * - ``0x10C``
     - EXCEPTION. Written by the ROM at ``dm_exception_addr_i`` (0x808),
       which then runs ``ebreak`` back to the halt loop.
   * - ``0x300`` to ``0x31F``
     - Program buffer, eight instructions, followed by an implicit
       ``ebreak`` at ``0x320``.
   * - ``0x380`` to ``0x3FF``
     - Data words, read and written by the program buffer.
   * - ``0x400``
     - FLAGS: bit 0 go, bit 1 resume.
   * - ``0x800`` up
     - The ROM, ``dv/tests/cases/debug/debug_rom.S``, linked at 0x800 and
       loaded from ``FILE``.

The ROM saves s0 in ``dscratch0``, writes HALTED and polls FLAGS. On go it
writes GOING, restores s0, runs ``fence.i`` and jumps to the program buffer.
On resume it writes RESUMING, restores s0 and runs ``dret``. A program buffer
of the module uses s0 as its only scratch register and restores it from
``dscratch0`` as its last instruction, so the entry that follows its
``ebreak`` saves the right value again. Reading a CSR, for example, runs
``csrr s0, CSR``, ``sd s0, 0x380(zero)`` and ``csrr s0, dscratch0``.

The module sees a write when its B response is accepted, one byte at a time,
as every device of the test system does. A HALTED write while the hart runs
is a new halt. One that follows a program-buffer run ends that run, and the
module then reads the data word back as the result.

Script registers
^^^^^^^^^^^^^^^^

The script registers sit at 0x0020_0100 and take aligned 32-bit and 64-bit
accesses. ``dv/tests/cases/debug/debug_test.h`` gives them as constants and
macros.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Offset
     - Access
     - Function
   * - ``0x00``
     - write 32
     - HALT_AFTER: raise ``debug_req_i`` this many cycles after the write.
   * - ``0x04``
     - write 32
     - HALT_ON: raise it the number of cycles in bits 31 to 8 after the
       first event of bits 7 to 0 (1 a record of the behind thread, 2 a
       speculative record, 3 a fail, 4 an aimed cycle of section "Aiming at
       the shadow cycle"). An event that has not come after
       10,000 cycles raises the request anyway, with a note in the log,
       because a snoop or scout can end the epoch before its replay.
   * - ``0x08``
     - write 64
     - VALUE: operand of the next action.
   * - ``0x10``
     - write 32
     - ACTION: append an action, its code in bits 31 to 24 and its
       argument (CSR address, register number or cycle count) in bits 23
       to 0. VALUE is copied with it.
   * - ``0x18``
     - read 64
     - RESULT: the oldest result not yet read. A read with none waiting
       fails the run.
   * - ``0x20``, ``0x24``
     - read 32
     - Halts seen, and exceptions reported from the program buffer.
   * - ``0x28``, ``0x2C``
     - read 32
     - Cycles from the last request to its debug entry, and results
       waiting.
   * - ``0x30``, ``0x34``
     - read 32
     - RAM drains and snoop acknowledges from a halt request, or a halt, to
       the resume.
   * - ``0x38``
     - read 32
     - 1 while a halt request is armed or raised.

``debug_req_i`` stays high from the request until the HALTED write. While the
hart is halted, the module runs the script's actions in order, one program
buffer at a time, until a RESUME action; an empty script resumes at once.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Action
     - Effect
   * - 1
     - READ_CSR
     - Result: the CSR.
   * - 2, 3, 4
     - WRITE_CSR, SET_CSR, CLEAR_CSR
     - ``csrw``, ``csrs`` or ``csrc`` of VALUE.
   * - 5
     - ADD_CSR
     - Adds the low 12 bits of VALUE, sign-extended, to the CSR (for
       example ``dpc`` past an ``ebreak``).
   * - 6, 7
     - READ_GPR, WRITE_GPR
     - Result: the register, or the register set to VALUE.
   * - 8
     - READ_MEMORY
     - Result: the doubleword at address VALUE, loaded in debug mode.
   * - 9
     - EXECUTE
     - Runs the instruction in VALUE. Result: 1 if it raised an
       exception, else 0.
   * - 10
     - WAIT
     - Stays halted for the argument in cycles.
   * - 11
     - SNOOP
     - Queues a snoop of the line at VALUE.
   * - 12
     - RESUME
     - Sets resume in FLAGS.
   * - 13
     - REQUEST
     - Raises ``debug_req_i`` while the hart is halted. The hart ignores it
       until the next ``dret``, so the latency bound counts from the
       RESUMING write.

Checks
^^^^^^

The module fails the run when:

- the debug entry comes more than ``+halt_latency_max`` cycles (512) after
  the first rising edge at which the core samples ``debug_req_i`` high. The
  entry is the trap record with ``debug`` set, counted at the edge where it
  appears, as for interrupts;
- HALTED is written for a request before any debug entry, or no HALTED write
  comes within 20,000 cycles of a request. The delay from the request to the
  HALTED write is printed but has no bound, because the ROM's HALTED write is
  an I/O store that leaves only after the committed stores ahead of it have
  drained;
- HALTED carries a hart ID other than 0, the value the testbench ties
  ``hart_id_i`` to;
- the hart does not answer go or resume within 5,000 cycles, or writes
  GOING, RESUMING or EXCEPTION out of turn;
- a program buffer other than EXECUTE raises an exception;
- a request is never taken, or script actions are left at the end.

Debug programs
^^^^^^^^^^^^^^

QEMU cannot model debug mode, so the debug programs check themselves and run
with ``+commits=none``: the scoreboard compares no record, and the bus-side
checks run in full. The one exception to those checks is the debug module's
range, whose stores are matched with the bus in order but not with retired
stores, and whose fetches may be line fills or single beats of up to 16
bytes. ``debug_trigger_ref`` enters no debug mode and is compared with QEMU
in full, within the limits of QEMU's triggers that the triggers document
gives. Its watched doublewords are accessed only at their own address,
because QEMU matches any access that overlaps the eight bytes at ``tdata2``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Program
     - Checks
   * - ``debug_halt_miss``
     - 21 halt requests raised 0 to 330 cycles into three cold misses and
       their dependent work: ``dcsr.cause`` 3, ``prv`` M, ``dpc`` inside the
       window, and the results equal to a second pass.
   * - ``debug_halt_reexecute``
     - Requests raised 0 to 12 cycles after the first replayed record of a
       cold miss's chain, so that the halt meets re-execution (from the
       write when speculation is off). Same checks.
   * - ``debug_halt_walk``
     - Requests raised 0 to 360 cycles into an S-mode load whose Sv39 walk
       reads three cold levels from DRAM, with ``dcsr.prv`` S.
   * - ``debug_halt_walk_cancel``
     - Requests raised 0 to 640 cycles into an S-mode load, a store to the
       CLINT through an Sv39 page and a fetch, each walking from a warm root
       line to a middle-level line in DRAM, with an empty script. Each access
       must complete after ``dret`` without a trap. Requires
       ``cover_walk_cancelled``.
   * - ``debug_halt_store_dirty``
     - 24 requests raised one cycle apart across the end of an S-mode
       store's Sv39 walk, whose leaf has D clear (A set in every other
       round) and sits in a line that comes from DRAM, so that the walk ends
       with an A/D swap. At each halt the script reads ``dpc`` and the leaf.
       A halt with ``dpc`` at the store must find D clear, one behind it D
       set, and after each round the store's data and D are in memory. At
       least one halt must come in front of the store, and each round prints
       a letter (``f`` in front, ``F`` in front with D set, ``b`` behind).
       Runs under every policy of both builds at fixed latency and requires
       ``cover_walk_swap_withdrawn``.
   * - ``debug_halt_latency``
     - Requests during four dependent cold misses, 24 divides, ``wfi``, an
       uncached read, and eight committed stores to cold lines still
       waiting for their fills. Their debug entry comes within 11 cycles
       of the request, and the last HALTED write 418 cycles after it on the
       large build at fixed latency under the exclusive policy
       (``debug_halt_latency.large.exclusive.debug.s1`` of ``make
       tb-suite``), because the
       ROM's stores wait for the committed stores to drain, whose fills
       overlap (1,308 cycles when they were fetched one at a time).
   * - ``debug_halt_mprv``
     - A request while M-mode loads run through ``mstatus.MPRV`` with MPP
       U under Sv39. ``dcsr.mprven`` reads 0, so the ROM's stores to the
       range are made untranslated, and the halt is reported with MPRV
       still set in ``mstatus``.
   * - ``debug_halted_snoop``
     - Sixteen stores to cold lines retire before the halt; in debug mode
       the module snoops four of their lines and reads two words back.
       Drains and snoop acknowledges must be seen before the resume.
   * - ``debug_step``
     - Ten steps through a loop with ``dpc`` after each, a step of a load
       that faults and of an ``ecall``, each halting at the handler with
       ``mcause``, ``mepc`` and ``mtval`` set.
   * - ``debug_step_miss``
     - A step over a load and one over an FP load, each of a cold line.
       A step keeps speculation off, so each load waits for its data,
       ``dpc`` moves to the next instruction and the loaded value is right.
       The suite runs it under the exclusive and the simultaneous policy.
   * - ``debug_stepie``
     - A pending software interrupt stays masked over two steps with
       ``stepie`` clear, one of them the ``csrsi`` that enables it, and is
       taken by the next step with ``stepie`` set.
   * - ``debug_ebreak``
     - ``ebreak`` and ``c.ebreak`` in M, S and U with the matching
       ``ebreak`` bit set and clear, ``dcsr`` after reset (``mprven`` clear),
       and ``dret`` back to S and U.
   * - ``debug_stopcount``
     - ``mcycle`` and ``minstret`` read twice in debug mode, 400 cycles
       apart, with ``stopcount`` set and clear.
   * - ``debug_dmode``
     - Debug CSRs and ``dret`` outside debug mode, ``dmode`` and action 1
       written from M-mode, writes to a ``dmode`` trigger from M-mode, WARL
       fields of ``dcsr``, ``tselect`` and ``tdata1``, an execute trigger
       on the program buffer that must not fire, exceptions in the program
       buffer, and a fetch from the range outside debug mode.
   * - ``debug_trigger_execute``
     - Execute triggers with action 1 on equal, NAPOT, greater-or-equal and
       less-than matches in M, S and U, and with action 0 in M and U, with
       ``hit0`` and ``tcontrol``.
   * - ``debug_trigger_ahead``
     - A load trigger on a load 0 to 6 instructions behind a cold miss, four
       times with action 1 and three with action 0: the hart halts or traps
       at the load, the miss has retired, and neither the load nor the
       younger store and add have.
   * - ``debug_trigger_deferred_store``
     - A store trigger on a store whose address, and on one whose data,
       comes from a cold miss, with action 1 and action 0: the watched word
       and the younger store are unchanged at the halt or trap.
   * - ``debug_icount``
     - A count of 3 in M-mode with action 1 over a cold miss, and of 2 in
       U-mode with action 0, with ``dpc``, ``mepc``, ``count`` and ``hit``.
   * - ``debug_cause_priority``
     - A halt request held over the resume in front of an ``ebreak`` with
       ``ebreakm`` set, an execute trigger and a load trigger with action 1,
       and a step: cause 3 with ``dpc`` at the instruction, then cause 1 or
       2 at the same ``dpc`` once the request is gone. A step onto an
       ``ebreak``, an execute trigger and a load trigger gives cause 1, 2
       and 2, and an execute trigger on an ``ebreak`` gives cause 2 before
       the ``ebreak`` gives 1. Registers the instructions would write are
       checked unchanged at each halt.
   * - ``debug_xret``
     - ``mret`` and ``sret`` from the program buffer, halted in M and in U:
       each ends its command at the exception entry, and ``mstatus``,
       ``mepc``, ``mcause``, ``sepc``, ``scause``, ``tcontrol`` and
       ``dcsr.prv`` keep their values. An ``mret`` to S and an ``sret`` to U
       outside debug mode.
   * - ``debug_priority_spec``
     - Written from the Debug Specification's cause table alone: a halt
       request held while an ``ebreak`` with ``ebreakm`` set, an execute
       trigger with action 1, and both, reach the head of the program, and
       against a step. It requires trigger over ``ebreak`` over step, and
       one position for the halt request across the three cases (the
       specification's table puts it above both, and allows it below them
       for compatibility). Its requests are raised while the hart is halted,
       so it runs with ``+halt_latency_max=10000``.
   * - ``debug_trigger_ref``
     - Execute, load and store triggers with action 0 in S-mode, the load
       behind a cold miss and the stores with an address or data from one,
       compared with QEMU.

The trigger document's ``trig_`` programs in the same folder need no debug
module, but run with it and its arguments like the debug programs.

Under a speculative policy ``debug_halt_reexecute`` and the two trigger
programs on misses also run with ``+min_fails=1``, so a run whose halt or trap
never went through a failed epoch does not pass unnoticed.

Design-review programs
~~~~~~~~~~~~~~~~~~~~~~

These programs cover the cases of the design review. The QEMU-checked ones are
ordinary directed cases, run with the bus modes of the last column in the
suite.

.. list-table::
   :header-rows: 1
   :widths: 8 24 40 28

   * - Case
     - Program
     - What it does
     - Bus mode
   * - R1
     - ``dcache_set_conflict``
     - Fills four lines of one L1D set, then a store miss and a load miss
       back to back and two independent load misses to the same set, and
       reads back every line, including those replaced. Four sets in turn.
     - every mode
   * - R2
     - ``dcache_evict_reread``
     - A dirty line pushed out by eight clean lines of its set and read at
       once, then the same with eight dirty lines, so several write-backs are
       queued.
     - ``+write_delay=300``
   * - R2
     - ``dcache_synonym``
     - Sv39 in S-mode with two virtual pages that differ in bit 12 and map one
       physical page. Stores through one alias and loads through the other,
       at once, in both directions, over 32 lines.
     - ``+write_delay=300``
   * - R4
     - ``dcache_set_conflict``, ``dcache_evict_reread``, ``ldst_forward``
     - Snoops at half of all fills before they have data.
     - ``+snoop_fills=500``
   * - R5
     - ``lrsc_snooped``
     - 200 LR/SC increments and 200 AMO plus word LR/SC rounds on one line,
       with a snoop to that line after every LR. Every SC must succeed, as in
       QEMU, and the loop must finish.
     - ``+snoop_line=80700000 +snoop_lr=1000``
   * - R6
     - ``selfcheck/irq_latency``
     - External interrupts raised 40 to 200 cycles into a load that walks
       three cold levels (through ``mstatus.MPRV``), a chase of four cold
       misses, 24 dependent divides and ``wfi``. The cold flush puts the page
       tables and data in DRAM first. The program checks the loaded values and
       the handler count, and the testbench the latency.
     - self-checking
   * - O5
     - ``ldst_forward``, ``dcache_set_conflict``, ``lrsc_amo``
     - Snoops at the lines of retired stores while they drain, checked by the
       store-order and RAM checks.
     - ``+snoop_stores=300``
   * - L3
     - ``selfcheck/store_fill_error``
     - A store to a bad line retires; its write-allocate fill gets SLVERR. The
       program waits for interrupt 16, checks that ``mlnerr`` bit 0 was set
       and clears it, then checks that a load of the line faults.
     - ``+bad_lines=80a00000``

Speculation programs
~~~~~~~~~~~~~~~~~~~~

These QEMU-checked programs aim at the corner cases of the requirements and at
the speculation rows of the design review, whose names they carry. Each
repeats its case over cold lines of ``.data``, whose first touch misses to
DRAM, and most sweep a delay or an alignment because the exact cycle at which
two events meet depends on the pipeline. The line at 0x8071_0000 is read by
the epochs of the forced-fail programs and is the target of their aimed
snoops.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Program
     - Case
   * - ``spec_branch_second_checkpoint``
     - Branches and an indirect jump on missing loads, the first of which
       takes the second checkpoint, so later ones mispredict behind it.
   * - ``spec_scout_load_fault``
     - 72 instructions defer behind a miss, more than a deferred queue holds,
       and the scout then meets a load to 0x8800_0000 on a cold branch path
       that is not the real one. The scout must not trap. That load misses,
       so its fault comes with a fill and never reaches W. Four more rounds
       defer 160 ops from a loop, more than both queues of the large build
       hold, and put a misaligned load on the cold path, which faults in the
       pipeline and is dropped at W. The erroring load on the real path then
       traps once. The fixed-latency runs of both builds require
       ``cover_overflow_scout_load_fault``.
   * - ``spec_snoop_replay``
     - Loads and stores of the snooped line behind misses, run with
       ``+snoop_replay`` so that snoops land during replay.
   * - ``spec_page_fault_ahead``
     - Sv39 in S-mode: a load page fault and a store page fault found by the
       ahead thread, and a load whose base comes from a miss and faults at
       replay. Each traps precisely.
   * - ``spec_illegal_ecall_ahead``
     - An illegal 16-bit and 32-bit encoding, ``ecall`` and ``ebreak`` behind
       missing loads.
   * - ``selfcheck/spec_irq_reexecute``
     - External interrupts raised 100 to 295 cycles after a missing load
       with a dependent chain, so that some arrive during re-execution. The
       sums must equal a second pass without interrupts.
   * - ``review_o1_commit_inflight``
     - O1: a consumer of the only missing load, issued after a swept delay,
       so that it is in flight with an NA operand when the queue empties.
   * - ``review_o2_pair_take``, ``review_o2_jalr_link``,
       ``review_o2_cpf_merge``
     - O2: an ``addi`` paired with the missing load in slot 1, a deferred
       ``jalr`` whose link the second checkpoint must hold, and a replay merge
       about the cycle the second checkpoint is taken. Each epoch then reads
       the snooped line, and the forced-fail runs snoop it.
   * - ``review_o3_alias_spacing``
     - O3: a deferred store and an ahead load of the same word, with the load
       swept across the cycles around the store's replay.
   * - ``review_o6_replay_store_load``
     - O6: a deferred store and a load of its word next to each other in the
       DQ, with an older speculative store to that word in the store queue.
       The word's line is pushed out of the L1D first, so the ahead load
       defers on its L2 fill and the replayed load hits.
   * - ``review_o4_divide_pair``
     - O4: a missing load paired with a younger ``divu``, and one behind an
       older ``divu`` still running.
   * - ``fp/review_o4_fp_pair``
     - O4 with FP: a missing ``fld`` in slot 0 with a younger ``fmadd.d`` in
       slot 1 (and in the other alignment), a multiply-add chain on the
       missing value, an older ``fdiv.d`` still running when the next miss
       takes its checkpoint, and a missing ``fld`` paired with a younger
       ``fdiv.d f12, f12, f5``, which a checkpoint that captured it would
       divide twice after a fail.
   * - ``review_l1_amo``, ``review_l1_csr``, ``review_l1_io_load``,
       ``review_l1_clean_page``
     - L1: an AMO, a CSR write, a UART status read and the first store to a
       page with D clear (Sv39), each behind a missing load and a read of the
       snooped line.
   * - ``review_l2_io_pointer``
     - L2: a missing load returns a pointer to the UART, and the load through
       it turns out at replay to read a device register. The bus must see one
       read per round.
   * - ``review_l5_merge_restore``
     - L5: two misses and a branch on the first with the second checkpoint
       behind it, so that the second load's replay merge meets the fail of the
       younger epoch.
   * - ``spec_take_replay_store``
     - A second checkpoint taken with refetch while epoch 0 replays a deferred
       store and the loads of its word and of the next word, with older
       speculative stores to both words in the store queue. The take comes
       from a deferred branch without a BTB entry (every round calls a stub
       of its own) or from the DQ reaching three-quarters full. Eleven
       sections of 64 rounds combine three kinds of deferred store (data
       unknown, address unknown, and address unknown with the load's line
       missing), two layouts (the loads right behind the store, or behind a
       second miss on which replay stops) and the two triggers, and each
       sweeps the delay before the take.
   * - ``spec_take_replay_gap``
     - Takes under the simultaneous policy that land on a replayed store. A
       take can find a replayed store in flight only where the behind
       thread's head has just become ready, because only then does an ahead
       op issue one to four cycles before the store. Each round misses on A
       and, a few cycles later, on B, and then jumps to code that
       ``fence.i`` has dropped from the I-cache and the L2 holds, so the
       first ahead op after that fill takes the checkpoint. In one section
       the store of A's value replays in epoch 0 right behind B. In the
       other a deferred branch on B without a BTB entry opens epoch 1, whose
       first entry is the store of B's value, so it replays as soon as
       epoch 0 has committed. Two sections of 64 rounds sweep the delay
       before the jump.

Review rows B1 and B2 are the ``target-redirect`` and ``target-mlp``
measurements (section "Targets").

Flush programs
~~~~~~~~~~~~~~

These programs aim at the registered flush and the E1 kill (design document,
sections "Flush and the shadow cycle", "The E1 kill" and "Fail timing"). The
``review_t`` programs carry the cases of the review of the cycle timing
rules, and the ``flush_`` programs put each kind of work into the shadow
cycle. Most place the work zero to seven halfwords behind the flush, so that
one position meets the exact cycle whatever the final pipeline adds, and the
rest get their inputs from the aiming of section "Aiming at the shadow
cycle". An ``ecall``, an ``mret`` and a CSR instruction issue alone, so
their shadow cycle finds E1 to W empty. Work reaches the shadow cycle of a
trap behind a device load that faults (address 0, a hole in the I/O range),
which waits at W for its bus error with the pairs behind it in flight, and
the shadow cycle of an interrupt aimed with ``+irq_flush``. A wrong effect
shows up in the commit log, in a store that drains
twice or without a commit, in the count of device reads, or in the program's
own check. Each run must also hit the cover points listed, which name the
exact coincidence (design document, section "Cover points of the flush").
The macros they share (a return through ``mret`` in M-mode, a random branch
direction, an interrupt taken at a chosen instruction) are in
``dv/tests/cases/flush_test.h``.

.. list-table::
   :header-rows: 1
   :widths: 27 45 28

   * - Program
     - Case
     - Cover points
   * - ``review_t1_mispredict_slots``
     - T1: a branch with a random direction and, first on each path, a store
       and a branch, at every halfword alignment, behind a load-use bubble
       and behind a missing load.
     - ``cover_kill_younger_store``, ``cover_kill_branch_e1``, and with
       speculation off ``cover_kill_stalled``
   * - ``review_t2_io_behind_trap``
     - T2: a UART read zero to three instructions behind an instruction that
       takes an interrupt, behind an ``ecall``, behind an ``mret`` and behind
       a device load that faults, and an AMO behind an ``ecall``.
       ``+io_reads=10000005:32``.
     - ``cover_shadow_io_w``
   * - ``review_t3_take_replay``
     - T3: a chain behind a missing load, a spin swept in steps of four, then
       a deferred branch that takes the second checkpoint while the chain
       replays.
     - ``cover_take_rewinds_replay`` (large, simultaneous)
   * - ``review_t4_snoop_young``
     - T4: a chain of 45 behind a missing load in DQ 0, a branch that
       opens epoch 1, and epoch 1 reading the snooped line, with
       ``+snoop_replay=1000``.
     - ``cover_young_fail_head_buffered`` (large, speculating)
   * - ``flush_shadow_store``
     - Stores behind an ``ecall``, an ``mret``, a device load that faults and
       a checkpoint take.
     - ``cover_shadow_store_e3``
   * - ``flush_shadow_load``
     - Loads of warm lines behind a checkpoint take and an ``ecall``, with
       ``+snoop_speculative=200`` at a line each epoch reads.
     - ``cover_shadow_load_mark_e2`` (speculating)
   * - ``flush_shadow_branch``
     - Branches with a random direction behind an ``ecall``, an ``mret`` and a
       device load that faults.
     - ``cover_shadow_branch_e1``
   * - ``selfcheck/flush_shadow_csr``
     - A steady loop of ``csrrw`` to ``sscratch`` with interrupts enabled and
       ``+irq_flush=1``. Each ``csrrw`` checks that it reads what the one
       before wrote, and each of 32 interrupts is taken once.
     - ``cover_shadow_csr_write_w``
   * - ``flush_shadow_defer_pair``
     - Pairs on a missing value behind a checkpoint take and behind a
       deferred branch that mispredicts with the checkpoint after it.
     - ``cover_shadow_defer_pair_w`` (speculating)
   * - ``flush_commit_fail``
     - Epochs that end in a deferred load of the snooped line and zero to
       three more entries, with ``+snoop_replay=1000``.
     - ``cover_commit_meets_fail`` (speculating)
   * - ``flush_double_fail``
     - Epoch 0 reads the snooped line and epoch 1 the line after it, with
       ``+snoop_pair=300``.
     - ``cover_shadow_lsu_fail`` (speculating), and on the large build
       ``cover_fail_older_after_younger`` and
       ``cover_fail_younger_after_older``
   * - ``flush_shadow_bus``
     - A steady loop of ``ecall`` behind a store to a cold line and a read
       of the snooped line, with ``+snoop_flush=500 +fill_flush=500`` and 50
       random snoops per 1000 cycles, then ``ecall`` a swept delay behind
       stores to four cold lines.
     - ``cover_shadow_snoop``, ``cover_shadow_fill``
   * - ``selfcheck/flush_shadow_irq``
     - A steady loop of CSR writes with interrupts enabled and
       ``+irq_flush=1``. Each of 32 interrupts is taken once.
     - ``cover_shadow_interrupt``
   * - ``selfcheck/amo_irq_shadow``
     - External interrupts raised 1 to 64 cycles after the delayed-raise
       write, in front of ``amoadd.d``, ``lr.d`` and ``sc.d``. Each round must
       add exactly one to the AMO word and to the LR/SC word.
     - ``cover_serializing_shadow_kill``
   * - ``debug/flush_shadow_halt``
     - A steady loop of CSR writes with HALT_ON event 4. Each of 24 halts is
       entered once with the cause of a halt request.
     - ``cover_shadow_halt_request``

A cover point marked "speculating" is required only under the exclusive and
the simultaneous policy, and one marked "large" only on the large build,
because the work it needs does not happen otherwise. The suite runs every
flush program at fixed latency under every policy of both builds, and on the
large build under the simultaneous policy at random latency with snoops,
where no cover point is required because the spacing is not exact.

Suite
~~~~~

``make test`` runs ``tb-suite`` from ``dv/tb/regress.mk``, after the unit
tests. Every run is a make target, so ``make -j8 test`` runs eight at a time,
and each prints one line (``PASS`` or ``FAIL`` with the first error). A run is
named ``PROGRAM.BUILD.POLICY.MODE.sSEED``, for example
``review_l1_amo.large.simultaneous.forced_fail.s13``. The runs that take
longest (the two kernels with DRAM misses, ``mem_writeback_256k``,
``c_checksum`` and the programs that sweep a delay) are started first, so that
the suite does not end on one of them. The suite is made of these runs:

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Programs
     - Runs
   * - Every directed case and every FP program
     - large build under the exclusive policy at fixed latency (seed 1) and
       under the simultaneous policy at random latency with 20 snoops per 1000
       cycles (seed 3). The two DRAM-bound kernels have no exclusive run of
       their own, because their target runs use that policy at fixed
       latency. At fixed latency (seed 1) also with speculation off on the
       large build and under both policies of the small build, where the
       suite has no fixed-latency run of seed 1 of the program already (a
       target kernel, a flush or review program).
   * - Every generated program of ``gen.mk`` (nine profiles, seeds 1 to 5)
     - large build under the exclusive policy at fixed latency (seed 1) and
       under the simultaneous policy at random latency with snoops (seed 3);
       seed 1 of each profile also with speculation off, and on the small
       build under the exclusive policy with snoops
   * - ``review_o1_commit_inflight``, ``review_o2_cpf_merge``,
       ``review_o3_alias_spacing``, ``review_o4_fp_pair``
     - simultaneous policy at fixed latency, where the swept spacing is exact
   * - ``spec_take_replay_store``
     - simultaneous policy at fixed latency (seed 1), and both speculating
       policies at random latency with 20 snoops per 1000 cycles (seeds 21
       to 23), each requiring the cover points ``cover_take_replay_store_e1``,
       ``_e2``, ``_e3`` and ``_w``
   * - ``spec_take_replay_gap``
     - simultaneous policy at fixed latency (seed 1), requiring the same four
       cover points
   * - ``spec_scout_load_fault``
     - small build under the exclusive policy at fixed latency, requiring
       ``cover_overflow_scout_load_fault`` as its large-build run does
   * - ``review_o2_*``, ``review_o4_divide_pair``, ``review_l1_amo``,
       ``review_l1_csr``, ``review_l1_clean_page``
     - forced fails (``+snoop_speculative=200`` at the program's line):
       large build exclusive and simultaneous, small build exclusive
   * - FP programs and generated ``fp`` seeds 1 and 2
     - the runs of section "FP programs", and the generated seeds in the runs
       of seed 1 of the other profiles
   * - ``spec_snoop_replay``
     - snoops during replay (``+snoop_replay=300``), the same three
       configurations
   * - ``review_l1_io_load``, ``review_l2_io_pointer``
     - device reads counted on the bus (``+io_reads=10000005:24``) under every
       policy of the large build, and the second one on the small build
   * - The 14 flush programs (section "Flush programs")
     - every policy of both builds at fixed latency (seed 1), each with its
       plusargs and required cover points, and the large build under the
       simultaneous policy at random latency with snoops (seed 3)
   * - ``smoke``, ``io_uncached``, ``ldst_forward``, ``lrsc_amo``,
       ``irq_clint``, ``vm_sv39``
     - reset in traffic on the large build (simultaneous, random latency,
       snoops, cycle 700) and on the small build (exclusive, fixed latency,
       cycle 400)
   * - Design-review bus programs
     - the bus modes of the table above, on the large build under the
       simultaneous policy (the exclusive one for fixed-latency modes) and on
       the small build under the exclusive policy where the mode applies
   * - Self-checking programs
     - ``irq_latency``, ``spec_irq_reexecute`` and ``store_fill_error`` on
       the large build under the exclusive and simultaneous policies and on
       the small build under the exclusive one
   * - ``ad_store_irq_sweep``
     - every policy of both builds at fixed latency (seed 1), each requiring
       ``cover_walk_swap_withdrawn``
   * - ``spec_late_stale_cause``
     - the speculating policies of both builds at fixed latency (seed 1),
       with snoops aimed at the flush, the large build's runs requiring
       ``cover_fail_beside_stale_loss`` (a fail while an invalid entry still
       holds a lost line)
   * - Debug and trigger programs
     - 19 runs: ``debug_halt_miss`` under every policy of the large build,
       ``debug_halt_reexecute`` and ``debug_trigger_deferred_store`` under
       the simultaneous policy, and under the exclusive policy
       ``debug_trigger_ref``, the four ``trig_`` programs and every other
       debug program except ``debug_stepie``, ``debug_stopcount``,
       ``debug_trigger_execute`` and ``debug_icount`` (section "Debug
       module")
   * - Targets
     - ``target-ipc``, ``target-mlp``, ``target-redirect``, ``measure-fetch``,
       ``measure-fp-pairs``, ``measure-store-stream``

The end prints ``tb-suite: N passed, N failed``. Each line of
``dv/tb/known_failures.txt`` holds a run, its expected failure and the reason,
separated by tabs, and each is also in the known-issues list. The expected
failure is a Python regular expression that must match the whole text of the
run's ``FAIL`` line after the run name, for example ``required cover point
cover_shadow_load_mark_e2 not reached`` for
``flush_shadow_load.large.exclusive.flush.s1``. A listed run that fails that
way is counted as a known failure and does not fail the suite. A listed run
that fails in any other way (a reference mismatch, an assertion, a time-out, a
missing input) is ``UNEXPECTED`` and fails it, as every unlisted failure does.
A listed run that passes is reported so that its line can be removed, and a
line that cannot be read fails the suite. ``dv/tb/mln_tb_known.py`` makes this
summary for ``tb-suite``, ``tb-sweep``, ``tb-fp``, ``tb-ratio`` and
``mc-suite``.

``make tb-sweep`` runs outside CI every directed and generated program under
every policy of each build, at fixed latency (seed 1), random latency (seed 2)
and random latency with snoops (seed 3) on the large build and at fixed
latency and with snoops on the small build, every FP program in the same
configurations except random latency without snoops, and every aimed-snoop,
reset, slow-write and self-checking run under every policy of both builds. The
debug and ``trig_`` programs run under every policy of both builds at fixed
latency (seed 1) and at random latency with snoops (seed 3). A suite run and
the sweep run of the same configuration have the same name (for example
``alu_int.large.off.fixed.s1``). It prints ``tb-sweep: N passed, N failed``
and reads the same list of known failures. The test plan gives the run counts.

Targets
~~~~~~~

Each target runs its kernel at fixed latency (20-cycle L2 hits, 200-cycle
DRAM) and prints one line with the figures, the requirement and ``PASS`` or
``FAIL``. The kernels write ``mhpmevent3`` and up with the event numbers of
the interface specification, read the counters before and after the measured
loop, and the target takes the difference of the two values that the
scoreboard prints for each counter read.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Target
     - Measurement
     - Requirement
   * - ``target-ipc``
     - ``kernel_dep_add``, speculation off: instructions over cycles between
       the kernel's two pairs of ``mcycle`` and ``minstret`` reads
     - at least 1.7
   * - ``target-mlp``
     - ``kernel_dram_loads`` on the large build: ``mcycle`` under the
       exclusive policy over ``mcycle`` with speculation off, and in the
       exclusive run, event 17 (MSHRs busy, summed per cycle) over event 18
       (cycles with a miss outstanding)
     - at most 0.6, at least 6
   * - ``target-redirect``
     - ``kernel_mispredict`` under the exclusive policy: for each restart
       point the longest redirect from the line that the testbench prints
       (section "Cover points"), and the mean from events 19 over 20 (at
       the checkpoint after the branch) and 21 over 22 (at the committed
       PC). The large build must show both cases. The small build has one
       checkpoint, so only the committed-PC case applies.
     - every redirect at most 10 cycles
   * - ``measure-store-stream``
     - ``kernel_store_stream`` with speculation off: one store to each of
       512 lines that miss, then a fence that waits for the drain. Cycles
       per line from ``mcycle``, and fills in flight on average as event 17
       over event 18
     - no figure

A target that cannot be measured fails with its reason: a kernel run that did
not pass, a missing counter read, or a count of zero (no miss-outstanding
cycle, no redirect of a case).

Policy ratio
~~~~~~~~~~~~

``make policy-ratio`` runs every directed program, integer and FP, on the
large build at fixed latency (seed 1) under each of the three policies, and
prints one line per program: the cycles with speculation off, under the
exclusive policy and under the simultaneous one, and each speculating figure
over the figure with speculation off. The cycles run from the release of reset
to the finisher write, as the harness logs them, so the final drain and flush
are left out. A program where a speculating policy takes more than 1.25 times
the cycles of speculation off is flagged (``TB_RATIO_LIMIT``), and a run that
fails has no figure. Either fails the target, after the whole table has been
printed. The 267 runs take long, so the target is not part of CI and is run
with ``make -jN policy-ratio``. The logs are in ``build/tb/ratio``.

Self-test
~~~~~~~~~

``mln_tb_axi_selftest`` replaces the core with ``mln_tb_axi_traffic``, a bus
master with a 48-line cache of its own. It fills lines with and without a
unique copy, stores into them (reporting each store as a drain and as a
committed store), writes dirty lines back, makes uncached reads and stores to
every device, answers snoops by the rules of the interface specification, and
checks every fill and uncached read against its own copy of memory. Five clean
runs cover both latency modes, interleaving, bad lines and reset in traffic.
Then one fault at a time is injected, and the run must fail with the check
that catches it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Injected fault
     - Caught by
   * - read ID reused
     - read-ID check of the bus checker
   * - AR with ``len`` 2
     - burst-shape check and ``ar_shape`` assertion
   * - AR valid dropped before ready
     - ``ar_channel_held`` assertion
   * - store committed but never drained
     - store-order check
   * - write-back byte changed without a store
     - write-back data check
   * - second acknowledge for one snoop
     - snoop acknowledge count
   * - acknowledge before the write-back's B
     - acknowledge ordering check
   * - five write-backs outstanding
     - write-back buffer limit
   * - AR valid during reset
     - ``reset_quiet`` assertion

Planted bugs
~~~~~~~~~~~~

``dv/tb/planted.tsv`` holds deliberate test bugs: one-line RTL changes that a
check of the testbench is meant to catch. They are never part of the design.
``make planted`` applies each row alone to a copy of the tree with the mutant
script (mutant document) and runs the row's test in that copy, so a row
passes when its test fails. The table has the columns of the mutant table.

.. list-table::
   :header-rows: 1
   :widths: 10 45 20 25

   * - Row
     - Change
     - Test
     - Result
   * - P01
     - ``mln_lsu_sq.sv``: the fail handling of one epoch's store-queue
       entries, ``if (fail_epochs_i[e]) begin``, made ``if (1'b0) begin``,
       so that the entries of a failed epoch are not handed back
     - ``planted-failed-store``
     - see below
   * - P02
     - ``mln_lsu_sq.sv``: the release of the entries at a fail,
       ``entry_q[i].state <= SqFree;``, made ``entry_q[i].state <=
       SqCommitted;``, so that a failed epoch's stores drain
     - ``planted-failed-drain``
     - see below

P01 was run by hand on copies of the tree, on the large build, once with the
bus checker that matched drains by page offset and once with the one described
under "Bus-side checks", each against the same 29 runs: the forced-fail
programs under both speculating policies, ``spec_r13_two_hits``,
``spec_snoop_replay`` under both policies, and six directed programs at fixed
latency and with snoops. Both checkers gave the same result. 25 runs passed,
and four (``spec_snoop_replay`` under both policies, ``c_checksum`` and
``dcache_set_conflict`` with snoops) stopped on the store queue's own
assertion ``marked_entries_oldest``. The same change on the second line of
that text in the file stopped the same four runs on ``epoch_counts_match``
and let the others pass.

With the RTL's assertions compiled out (``+define+SYNTHESIS``), both checkers
failed both ``spec_snoop_replay`` runs on the same store-order check, a drain
of a word with data that the oldest committed store to it does not have::

   bus: drain to 0080710010 (mask 11111111, data 000000002b4cd391) is not the oldest committed store to that word, which is record 77 at 0080710010 (mask 11111111, data 000000000000246b)

Both also stopped ``c_checksum`` with snoops on the hang watchdog and
``dcache_set_conflict`` with snoops on a committed store that never drained,
and both passed the other 25 runs. So P01 is caught, but not by a check that
the page-offset match lacked.

P02 shows the difference. Every store of a failed epoch that drains is one
drain more than the committed stores, and the page-offset match reports the
surplus at the end of a run, unless a committed store that never drains
absorbs it. P02 makes the fail of an epoch turn its store-queue entries into
committed ones instead of handing them back, and ``spec_alias_pointer_store``
arranges the rest. A deferred store writes a new pointer into a word that a
younger ahead load has already read, so the epoch fails on the alias, and
the store through the old pointer (page A) and its re-execution through the
new one (page B) have the same page offset and value. With P02, in the
first round, the failed copies of both stores drain right after the fail,
one of them into page A. Their re-executions are written behind the head,
where they never drain, so the counts agree again. The program never reads
the old target, so the reference cannot see where its store went. In later
rounds those stale entries forward the new pointer to the ahead load, and
the failed store goes to page B like the committed one.

``make planted-failed-drain`` runs the program on a model with the RTL's
assertions compiled out, once with the earlier match and once with the
physical one. The runs without P02 were made on the suite's model, with the
assertions in. The earlier match is kept in the bus checker as the
testbench-only option ``+bus_match=page_offset``, which pairs drains with
committed stores and early drains by page offset in any order and checks
open epochs by page offset, as the checker did when it matched the
reference's virtual addresses.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Match
     - Without P02
     - With P02
   * - ``+bus_match=page_offset``
     - passes
     - passes, with 15 drains, 8 of them failed copies that it pairs with
       re-executed stores that never drain
   * - physical (default)
     - passes
     - fails at cycle 2001, when the first re-executed store retires after
       the failed copy of it has drained

The physical match stops with::

   bus: drain to 0080003000 (mask 11111111, data 0000000080002128) came before record 73 retired, which is no AMO, SC or I/O store; it matches the store at pc 00000000800001f4 (seq 72, 0080003000=0000000080002128) of epoch 0, which failed

Unit testbenches
~~~~~~~~~~~~~~~~

The unit testbenches in ``dv/unit`` are single modules that connect one unit,
or the integer pipeline with decode and the privilege unit, to models written
in the testbench. Verilator inlines a module-level function or task at every
call, with everything that it calls in turn, so a testbench that writes its
programs with hundreds of calls such as ``op("add", 5, 4, 3)`` takes minutes
to build. The pipeline testbench (``mln_pipe_tb``) therefore keeps its program
image, the assembler, the program generators and the ISA reference model in
two classes, ``program_image`` and ``isa_model``, whose methods Verilator
compiles once. The module calls ``image.build_bypass()`` and ``model.step(e)``,
and the fetch model reads the program with ``image.get32(pc)``. Every random
call keeps its place in the sequence, so a seed gives the same programs as
before. The result lines of ``make unit-pipe`` with ``PIPE_SEED`` 1, 2 and 3,
and with ``PIPE_SEED=7 PIPE_SEEDS=10``, were compared before and after the
change and are identical.

The table gives the CPU time of ``make build/pipe/tb/mln_pipe_tb`` with
``VERILATOR_CCACHE=`` (no compiler cache), measured with ``/usr/bin/time`` on
a busy build machine, and the run of ``make unit-pipe`` on the default seed.
The -O0 rows were built with ``VERILATOR_CXX="-MAKEFLAGS OPT_FAST=-O0"``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Functions in the module
     - Classes
     - Change
   * - Build at -O1, CPU s
     - 426
     - 112
     - -74 %
   * - Build at -O0, CPU s
     - 263
     - 72
     - -73 %
   * - Verilator conversion, CPU s
     - 163
     - 9
     -
   * - Generated C++ files, MB
     - 22.1
     - 8.0
     -
   * - ``make unit-pipe`` at -O1, CPU s
     - 3.3
     - 2.9
     -
   * - ``make unit-pipe`` at -O0, CPU s
     - 24.8
     - 28.2
     -

Each figure is one build, and on that machine a repeated build can
differ by a fifth. A second build of the class version at -O1 took 92 s.

The other unit testbenches with many module-level functions were converted
with the Verilator command of their make target, with ``--cc`` in place of
``--binary``, and their C++ was checked for the same per-call copies. None
comes near the pipeline testbench, whose C++ had 6.4 MB of lines that name an
inlined function or task. The build figures are of ``make`` on the model
without a compiler cache, the large build where there are two
(``build/fetch/large/mln_fetch_tb``, ``build/mmu/mmu/mln_mmu_tb``,
``build/lsu/large/mln_lsu_tb``, ``build/priv/tb/mln_priv_tb`` and the model of
``unit-decode``).

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 10 16 28

   * - Testbench
     - Build at -O1, CPU s
     - Conversion, CPU s
     - C++ files, MB
     - Lines naming an inlined task, MB
     - Most copies
   * - ``mln_decode_tb``
     - 119
     - 3.1
     - 7.8
     - 0.8
     - ``add_rvc`` 38, ``add_alu_register`` 15
   * - ``mln_fetch_tb``
     - 73
     - 2.8
     - 5.5
     - 0.8
     - ``fail`` 136, ``redirect_to`` 30
   * - ``mln_mmu_tb``
     - 93
     - 2.3
     - 5.3
     - 1.0
     - ``fail`` 125, ``ptw_negedge`` 122
   * - ``mln_lsu_tb``
     - 76
     - 5.5
     - 6.9
     - 0.1
     - ``fail`` 44
   * - ``mln_priv_tb``
     - 113
     - 7.8
     - 5.6
     - 2.0
     - ``check`` 660, ``csr_access`` 360

``mln_priv_tb`` has the most copies. With ``check`` moved into a class its
C++ shrank from 5.6 to 4.4 MB, but the build took 127 s of CPU against 113 s,
which is no gain within the spread of one build, so that change was not kept.
The CSR tasks (``csr_access`` and the tasks built on it) drive the unit's ports
and wait on the clock, so they could only move into a class behind a virtual
interface, and the tests also drive those ports directly. ``mln_decode_tb`` has
the largest C++, but its task copies come to about 0.3 MB, and the rest is its
decode tables and models, which are each called once. The other unit
testbenches keep their module-level functions.

A/D swaps of cancelled stores
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The D update of a store must be exact, and the MMU and LSU testbenches check
the two halves of that rule at their units' ports.

``mln_mmu_tb`` follows the DTLB's data job from the ports. A job waits from a
lookup that misses outside a shadow cycle until the cycle before its
``dtlb_retry_o``, and a shadow cycle (``flush_i`` high) in that time cancels it
until it ends. The walker must not offer a swap for a data job that is already
cancelled in the first cycle of the offer, and the check of every A/D update
that the page-table port takes fails such a swap. A swap offered before the
cancel must be held until it is taken. While an instruction job is in the
walker, the swap is that job's and the rule does not apply.

The directed case ``cancel_at_leaf_directed`` walks a store that may update A
and D to a cold 4 KiB leaf with D clear, and places the shadow cycle relative
to the cycle in which the leaf's PTE is answered. From the shadow cycle until
the walk ends, the context is that of the trap handler (M-mode, or debug mode
for one of the cases). Swaps raced by another writer are turned off for the
case. Then the store is looked up again in S-mode.

.. list-table::
   :header-rows: 1
   :widths: 28 24 18 30

   * - Shadow cycle
     - Swap of the cancelled walk
     - PTE when the walk has ended
     - Store looked up again
   * - The cycle of the leaf's answer
     - never decided
     - unchanged
     - walks again, sets A and D with one swap
   * - The next cycle, with the swap decided and not yet offered (once for
       an interrupt, once for a halt)
     - withdrawn
     - unchanged
     - walks again, sets A and D with one swap
   * - A cycle later, with the swap offered while the port's ready was low
     - held and taken
     - A and D set
     - translates without ``ad_needed``

The two withdrawals of the directed case are counted on the "swaps
withdrawn" line of the run, and a run with none fails. The random traffic
also cancels a waiting data walk in about one cycle of 200, and the access is
looked up again after its retry, so the rule is checked on random walks as
well.

``mln_lsu_tb`` models W as the core has it, which takes no interrupt while
the walker model's ``compare_swap`` or ``lsu_irrevocable_o`` is high. Like the
walker, the model holds ``compare_swap`` high only while it has a swap to
offer, up to and including the cycle of the handshake. ``lsu_irrevocable_o``
must be high from the cycle after the page-table port takes a swap until the
swap's answer, and the port's own flag must be low whenever the model waits
for no swap's answer. The walker model raises an interrupt request in the
first cycle of every swap it offers. The requests that meet a swap are
counted, and a run with none fails. W's gate in the offer cycles is the
model's own here, so the top-level runs of ``ad_store_irq_sweep`` check it
(mutant M106). The pipe smoke test ties ``ptw_swap_i`` low.

Bus-side checks
---------------

The bus checker rebuilds every transaction from the handshakes it samples and
knows nothing of the core's insides. The committed stores it expects are the
reference's memory writes, in program order, handed over by the scoreboard as
each record is matched (at once without speculation, at the commit of its
epoch with it). It keeps a committed image of RAM: the program image with every
drained store applied. The commit log gives virtual addresses only, so once a
retire record has matched its reference line, the store is expected at the
physical address of the record's own ``mem_paddr``. A drain is matched with
the oldest committed store still waiting that touches the same physical 8-byte
word, and must have the same byte mask and data. The checks are the same
under every policy.

A drain normally follows its store's retire record, because a store becomes
committed at W and the trace is registered. Only an access performed before it
retires (an AMO, a successful SC or an I/O store) can drain first. Such an
early drain waits for the next committed store, which must be that same access
to the same word. A drain that matches no committed store is therefore an
error in one of four ways: it matches a store of an open epoch (an error at
once), the next committed store is to another word, the next committed store
is a plain store, or speculation fails first. Each message names the store of
an open or failed epoch that the drain matches, if there is one. For example,
a store of a failed epoch that drains after its epoch was re-executed is
matched by the re-executed store, because it has the same word and data. The
drain of the re-executed store then finds no store waiting and is reported
when the next store retires, naming the failed store.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Store order
     - Each drain must be the oldest committed store still waiting that
       touches the same physical 8-byte word, with the same mask and data. A
       drain that comes before its store retires must be matched by the next
       committed store, which must be an AMO, an SC or an I/O store, within
       2000 cycles.
   * - Stores reach memory once
     - At the end every committed store has drained exactly once, except
       stores to bad lines, and after the final flush RAM equals the committed
       image byte for byte.
   * - No uncommitted data
     - Every write-back carries the committed image of its line. An uncached
       store on the bus must equal the next I/O drain, in order. No drain
       matches only a store of an open epoch, none waits for its record when
       speculation fails, and a plain store never finds its drain already
       there, so no store of an open or failed epoch leaves the core
       unnoticed.
   * - Ownership
     - A drain or a write-back must be to a line the core holds with a unique
       copy, and never to a line whose snoop has been acknowledged since its
       last fill.
   * - Snoops
     - Exactly one acknowledge per accepted snoop, and none while a
       write-back of the line is waiting for its B response.
   * - Reads
     - At most eight outstanding, IDs 0 to 7, no ID reused while
       outstanding, no read of a line whose write-back has no B response.
   * - Writes
     - IDs 8 to 15, at most four write-backs and one uncached store
       outstanding, no second write-back of a line before the first one's B.
   * - Burst shapes
     - Fills and write-backs are ``len`` 3, ``size`` 4, INCR, line-aligned,
       to RAM, ``cache`` 0011, with all strobes on write-back beats. Uncached
       accesses are single beats, naturally aligned, ``cache`` 0000, with the
       strobes of the access. L1D fills are not marked as instruction
       accesses, and ``lock`` is never set.
   * - Handshakes
     - Valid held until ready and payload stable on every channel, the
       model's own included, and known control values (assertions).

AMOs and successful SCs count as stores: each must give one drain record.
Two exceptions are made. A 64-bit value that differs from the committed image
only by bits 6 and 7 being set is taken as a hardware A/D update of a
page-table entry, which has no line in the commit log, whether it arrives as a
drain or inside a write-back. Drains of stores retired after the end of the
log are checked for order, but their bytes are left out of the final
comparison because the core may still hold them.
