// Start-up code and default trap handler of the test programs
#include "mln_test.h"

    .section .text.init, "ax"
    .globl _start
_start:
    // Registers are undefined at reset, and QEMU's boot ROM leaves values in some
    .option push
    .option norvc
    li      x1, 0
    li      x2, 0
    li      x3, 0
    li      x4, 0
    li      x5, 0
    li      x6, 0
    li      x7, 0
    li      x8, 0
    li      x9, 0
    li      x10, 0
    li      x11, 0
    li      x12, 0
    li      x13, 0
    li      x14, 0
    li      x15, 0
    li      x16, 0
    li      x17, 0
    li      x18, 0
    li      x19, 0
    li      x20, 0
    li      x21, 0
    li      x22, 0
    li      x23, 0
    li      x24, 0
    li      x25, 0
    li      x26, 0
    li      x27, 0
    li      x28, 0
    li      x29, 0
    li      x30, 0
    li      x31, 0
    .option pop

    la      t0, mln_trap_entry
    csrw    mtvec, t0
    csrw    mie, zero
    csrw    mscratch, zero

    // With PMP present and no entry set, S and U may access nothing
    li      t0, -1
    csrw    pmpaddr0, t0
    li      t0, 0x1f
    csrw    pmpcfg0, t0

    // mtimecmp resets to 0 in QEMU, which leaves the timer interrupt pending
    li      t0, MLN_CLINT_MTIMECMP
    li      t1, -1
    sd      t1, 0(t0)
    li      t0, MLN_CLINT_MSIP
    sw      zero, 0(t0)

    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, _stack_top

    call    main
    bnez    a0, mln_fail_exit
    mln_pass

    .globl mln_fail_exit
mln_fail_exit:
    slli    a0, a0, 16
    li      t0, MLN_FINISH_FAIL
    or      a0, a0, t0
    li      t0, MLN_FINISHER
    sw      a0, 0(t0)
1:
    j       1b

// Default handler: record the trap, then resume or fail as the test asked
    .text
    .balign 4
    .globl mln_trap_entry
mln_trap_entry:
    csrw    mscratch, t0
    la      t0, mln_trap_frame
    sd      t1, MLN_TF_SAVE(t0)
    sd      t2, MLN_TF_SAVE + 8(t0)

    csrr    t1, mcause
    sd      t1, MLN_TF_CAUSE(t0)
    csrr    t1, mepc
    sd      t1, MLN_TF_EPC(t0)
    csrr    t1, mtval
    sd      t1, MLN_TF_TVAL(t0)
    ld      t1, MLN_TF_COUNT(t0)
    addi    t1, t1, 1
    sd      t1, MLN_TF_COUNT(t0)

    csrr    t1, mcause
    bltz    t1, .Linterrupt

    // exception
    ld      t1, MLN_TF_RESUME(t0)
    beqz    t1, .Lunexpected
    li      t2, MLN_RESUME_SKIP
    bne     t1, t2, .Lresume_at

    // skip the trapping instruction, 2 or 4 bytes
    csrr    t1, mepc
    lhu     t2, 0(t1)
    andi    t2, t2, 3
    addi    t1, t1, 2
    xori    t2, t2, 3
    bnez    t2, .Lresume
    addi    t1, t1, 2
.Lresume:
    csrw    mepc, t1
    j       .Lreturn

    // an odd resume address returns to that address in M-mode
.Lresume_at:
    andi    t2, t1, 1
    beqz    t2, .Lresume
    andi    t1, t1, -2
    li      t2, 3 << 11
    csrs    mstatus, t2
    j       .Lresume

.Linterrupt:
    slli    t1, t1, 1
    srli    t1, t1, 1
    li      t2, 3
    bne     t1, t2, 1f
    li      t2, MLN_CLINT_MSIP
    sw      zero, 0(t2)
    j       .Lreturn
1:
    li      t2, 7
    bne     t1, t2, .Lunexpected
    li      t2, MLN_CLINT_MTIMECMP
    li      t1, -1
    sd      t1, 0(t2)

.Lreturn:
    ld      t1, MLN_TF_SAVE(t0)
    ld      t2, MLN_TF_SAVE + 8(t0)
    csrr    t0, mscratch
    mret

.Lunexpected:
    csrr    a0, mcause
    andi    a0, a0, 0xFF
    addi    a0, a0, MLN_CODE_TRAP
    j       mln_fail_exit

    .bss
    .balign 64
    .globl mln_trap_frame
mln_trap_frame:
    .skip   MLN_TF_SIZE
