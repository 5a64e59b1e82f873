Reference simulator
===================

Every test program is run once in a reference simulator, and the core's retired
instructions are compared with that run. The requirements name Spike with
``--log-commits``. Spike is not available from the package registries we can
reach, so we use QEMU's RISC-V system emulator (Debian ``qemu-system-riscv``,
QEMU 10.0). It runs the same ELF on its ``virt`` machine, whose memory map we
copied for the test system, and with the right log options it prints the
architectural state before every instruction. A short Python script turns that
log into the commit log described in the testbench document (section "Commit
log").

Running a program
-----------------

``dv/ref/run_qemu.sh [--fp] PROGRAM.elf OUT.commits`` runs one program and
converts its log. ``--fp`` is given for the FP programs only (see CPU model).
The make fragment ``dv/sw/sw.mk`` calls it for every case (see the testbench
document, section "Test programs"). QEMU is started as follows::

   qemu-system-riscv64 -machine virt -cpu <model> -m 128M -bios none \
       -kernel PROGRAM.elf -display none -monitor none -serial file:NAME.uart \
       -accel tcg,one-insn-per-tb=on -d cpu,int,exec,nochain,in_asm -D NAME.qemu.log

``one-insn-per-tb`` makes every translation block one instruction, and
``nochain`` makes QEMU log every block it enters, so ``exec`` and ``cpu`` give
one ``Trace`` line and one register dump per instruction. ``in_asm`` prints
each instruction's encoding when it is translated, and ``int`` prints one line
per trap. The UART output goes to ``NAME.uart``.

QEMU exits when the program writes the test finisher. Its exit status is 0 for
a pass and the fail code otherwise, and the script treats anything else,
including a run longer than ``QEMU_TIMEOUT`` (60 s), as a failure. The log is
deleted after a clean conversion unless ``KEEP_QEMU_LOG`` is set.

CPU model
---------

We start from the bare ``rv64i`` model and switch on only what the core has, so
that anything the core lacks traps in QEMU as well:

.. code-block:: text

   rv64i,m=true,a=true,c=true,f=true,d=true,v=false,h=false,
   zicsr=true,zifencei=true,zicntr=true,zihpm=true,zmmul=false,
   s=true,u=true,mmu=true,sv39=true,sv48=false,sv57=false,pmp=true,svadu=true,
   sstc=false,smstateen=false,zicbom=false,zicboz=false,zicbop=false

With this model ``misa`` reads ``0x800000000014112d`` (RV64 with A, C, D, F,
I, M, S and U). The default ``rv64`` model would add H, V and many Z
extensions. Every program runs with F and D, because ``misa`` and the FS field
of ``mstatus`` must read as they do in the core even in a program without FP
instructions.

For the FP programs, ``--fp`` adds ``fpu`` to the log items, so each register
dump also prints ``fcsr`` and f0 to f31. Without it an FP instruction that
retires stops the conversion, so one slipped into an integer program is still
caught.

Converter
---------

``dv/ref/qemu2commits.py LOG --elf PROGRAM.elf [-o OUT] [--fp] [--expect-pass]``
reads the log once, in order, and keeps one instruction pending:

1. A ``Trace`` line and the register dump after it give the pc, the privilege
   (bits 23:22 of the translation-block flags) and the registers before the
   instruction. The next dump gives the registers after it, and the pending
   instruction is then written out.
2. The register write is taken from the decoded ``rd``, not from the diff
   alone, so an instruction that rewrites a register with its old value is
   still listed. Any other register that changed is an error. The opcode
   says which file ``rd`` is in: FP loads, the fused ops and OP-FP write an
   FP register, except compares, ``fclass``, ``fmv.x`` and the conversions
   to integer, which write an integer register.
3. Memory writes are decoded from the instruction. A store writes ``rs2`` at
   ``rs1`` plus the offset, from the FP file for ``fsw``, ``fsd``, ``c.fsd``
   and ``c.fsdsp``. A successful SC (``rd`` reads 0) writes ``rs2``. An
   AMO writes the operation applied to the old value, which is the new ``rd``,
   or a shadow copy of RAM when ``rd`` is x0.
4. A synchronous trap whose ``epc`` is the pending pc turns the pending
   instruction into a ``T`` line. An interrupt, or a fault on the next fetch, follows the
   pending instruction, which has retired.

Instructions before 0x8000_0000 belong to QEMU's boot ROM and are skipped.
QEMU keeps executing for a few instructions after the finisher write, so the
converter stops at that write. A ``Stopped execution of TB chain`` line means
that the block was entered but not run (QEMU stopped to take an interrupt), and
the pending instruction is dropped. Every other line that the converter does not
recognise is an error, and so is a retired instruction outside RV64GC. Without
``--fp`` an F or D instruction that retires is an error as well, since the log
then has no FP registers to take its result from.

The shadow RAM is loaded from the ELF and follows every store, AMO, SC and
load, with Sv39 translation done in the script when ``satp`` is on. Loads
refresh it, which also picks up the A and D bits that QEMU writes into page
tables.

QEMU compared with the core
---------------------------

We measured QEMU with probe programs run through the converter. Where QEMU and
the core differ, the programs stay away from the difference or the testbench
masks it, as listed here.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - QEMU behaviour
     - Core behaviour
     - How the testbench handles it
   * - Misaligned loads and stores (not LR, SC or AMO) complete without a trap.
     - They raise address-misaligned exceptions.
     - Programs never make a misaligned ordinary load or store. The misaligned
       trap test uses LR, SC and AMOs only. The ordinary cases cannot be
       checked against QEMU.
   * - A misaligned LR raises load address-misaligned (4). A misaligned SC or AMO
       raises store/AMO address-misaligned (6). ``mtval`` holds the address.
     - The same.
     - Compared.
   * - ``mtval`` on an illegal instruction is the encoding (16-bit ones
       zero-extended).
     - The same.
     - Compared.
   * - ``mtval`` on ``ebreak`` and ``c.ebreak`` is the pc, and 0 on ``ecall``.
     - The same.
     - Compared.
   * - Hardware sets A and D (Svadu, ``menvcfg.ADUE`` reads 1).
     - Hardware sets A and D.
     - Compared, including the PTE read back.
   * - ``mstatus`` writes of all ones read back ``0x0000000A007E19AA``. SXL and
       UXL are fixed at 2, FS, VS and XS read 0, SD reads 0.
     - Must match for the bits programs write.
     - Programs write only MIE, SIE, MPIE, SPIE, SPP, MPP, MPRV, SUM, MXR, TVM,
       TW and TSR.
   * - A write of mode 2 or 3 to ``mtvec`` or ``stvec`` is ignored as a whole.
       Vectored mode accepts any 4-byte-aligned base.
     - WARL.
     - Programs write direct mode with a 4-byte-aligned base, or vectored mode
       with a 256-byte-aligned base.
   * - A ``satp`` write with an unsupported mode is ignored. In Sv39 mode all 16
       ASID bits and all 44 PPN bits are writable.
     - PPN holds 28 bits (40-bit physical address). ASID width is the core's.
     - Programs use ASIDs below 256 and page tables in RAM, and never read back
       an out-of-range value.
   * - 16 PMP entries (``pmpcfg0`` and ``pmpcfg2``). ``pmpaddr16`` and ``pmpcfg4``
       are illegal instructions. Granularity is 4 bytes. ``pmpaddr`` keeps all
       64 written bits.
     - 16 entries, 4-byte granularity, 38 address bits.
     - Programs write addresses inside the 40-bit space only, so read-back
       values agree.
   * - With PMP present and no entry set, S and U may access nothing.
     - The same.
     - ``crt0.S`` opens all memory with entry 0 (NAPOT, RWX).
   * - ``mcycle``, ``minstret``, ``cycle``, ``instret`` and ``time`` follow host
       time. ``mhpmcounter3`` to ``mhpmcounter18`` exist and read 0, 19 to 31
       are illegal. ``mcounteren`` and ``scounteren`` keep bits 0 to 18.
     - Counters count cycles, instructions and the speculation events.
     - Counter reads are masked (testbench document, section "Counter reads").
   * - ``time`` is readable and returns CLINT ``mtime``.
     - To be confirmed against the interface specification.
     - Programs do not read ``time``.
   * - ``mvendorid``, ``marchid``, ``mimpid`` and ``mconfigptr`` read 0.
     - The core's own values.
     - Programs read them into x0 only.
   * - ``medeleg`` keeps bits 0 to 10, 12, 13, 15, 18 and 20 to 23. ``mideleg``
       and ``mip`` keep bits 1, 2, 5, 6, 9, 10 and 13. ``mie`` keeps bits 1, 3, 5,
       7, 9, 11 and 16 to 63.
     - Standard bits only.
     - Programs set only the standard delegable and enable bits.
   * - The custom CSR ``mlnspec`` (0x7C0) does not exist and traps.
     - Selects the speculation policy.
     - Programs never access it. The testbench boots the core into a stub
       that writes the policy (testbench document, section "Speculation
       policy").
   * - ``tselect`` and ``tdata1`` exist (Sdtrig, type 2 triggers).
     - Four Sdtrig triggers.
     - Not used by the directed programs yet.
   * - CLINT ``mtimecmp`` resets to 0, so the timer interrupt is pending from
       reset.
     - Set by the testbench CLINT.
     - ``crt0.S`` writes all ones to ``mtimecmp`` and 0 to ``msip`` first.
   * - The boot ROM at 0x1000 leaves values in a0, a1, a2 and t0 and jumps to
       0x8000_0000.
     - Registers are undefined at reset.
     - The converter skips the boot ROM and ``crt0.S`` clears x1 to x31 first.
   * - A device tree is placed at 0x87E0_0000, the top 2 MiB of RAM.
     - RAM outside the image is zero.
     - Programs do not read RAM above 0x87E0_0000 before writing it.
   * - Loads and stores to 0x0000_0000 to 0x0000_0FFF, 0x0020_0000, 0x8800_0000
       and above, and addresses past 40 bits raise access faults.
     - Every address outside RAM and the three devices returns SLVERR and
       faults.
     - Programs use only these addresses for access faults.
   * - Other I/O addresses (boot ROM 0x1000, RTC 0x10_1000, PLIC, virtio, flash,
       PCIe) are devices that answer without a fault. A read of the test
       finisher returns a value.
     - Access fault.
     - Programs never touch them and never read the finisher.
   * - A fetch from an address with a device (the UART) reads zeros and raises
       an illegal instruction. A fetch above RAM raises an instruction access
       fault with the address in ``mtval``.
     - Access fault for every I/O address, presumably.
     - Programs fetch only from RAM and from above RAM.
   * - ``wfi`` with an interrupt pending and enabled in ``mie`` continues at once,
       even with ``mstatus.MIE`` clear. ``wfi`` with nothing pending waits for
       one.
     - The same.
     - Interrupt programs make the interrupt pending before ``wfi``.
   * - An interrupt made pending with ``mstatus.MIE`` clear is taken right after
       the ``csrs``/``csrsi`` that sets MIE, at the next instruction.
     - The same.
     - Compared. See "Interrupt programs" in the testbench document.

Limits of the converter
-----------------------

An SC whose ``rd`` is x0 hides whether it wrote memory, so the converter
rejects it. Programs, including generated ones, must give every SC a real
destination. The converter needs the first retired instruction after the last
one to know its register write, so a program must end with the finisher store,
which writes no register (the ``mln_pass`` macro does this).

QEMU's ``-d cpu`` dump has no FP registers unless ``fpu`` is added to ``-d``,
which is what ``--fp`` does.
