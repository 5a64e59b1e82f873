// Design review T2: a UART line-status read right behind an instruction that takes an interrupt, behind an
// ecall, behind an mret and behind a device load that faults, zero to three instructions back, and an AMO
// behind an ecall. Each read is made once when its instruction runs, four per gap and 32 in all
// (+io_reads=10000005:32), and the read behind the mret is never made. The faulting load waits at W for
// its bus error with the read behind it in E3, so the read reaches W in the shadow cycle of the trap.
#include "mln_test.h"
#include "flush_test.h"


// A machine software interrupt is made pending with MIE clear and taken at the addi
.macro behind_interrupt gap
    interrupt_next
    addi    s3, s3, 1
    .rept \gap
    addi    s4, s4, 1
    .endr
    lbu     t2, 0(s1)
    add     s3, s3, t2
    csrci   mstatus, 8
.endm

// The handler returns past the ecall
.macro behind_ecall gap
    ecall
    .rept \gap
    addi    s4, s4, 1
    .endr
    lbu     t2, 0(s1)
    add     s3, s3, t2
    ecall
    amoadd.w t3, s5, 0(s2)
    add     s3, s3, t3
.endm

// The handler returns to the instruction after the faulting load
.macro behind_fault gap
    lw      t3, 0(zero)
    .rept \gap
    addi    s4, s4, 1
    .endr
    lbu     t2, 0(s1)
    add     s3, s3, t2
.endm

// The mret jumps over the read that follows it
.macro behind_mret gap
    mret_to 1f
    .rept \gap
    addi    s4, s4, 1
    .endr
    lbu     t2, 0(s1)
    add     s6, s6, t2
1:
    lbu     t2, 0(s1)
    add     s3, s3, t2
.endm

    .text
    .globl main
main:
    li      t0, MIE_MSIE
    csrs    mie, t0
    mln_resume MLN_RESUME_SKIP
    li      s1, MLN_UART_LSR
    la      s2, counter
    li      s3, 0
    li      s4, 0
    li      s5, 1
    li      s6, 0
    li      s7, 2
round:
    .irp gap, 0, 1, 2, 3
    behind_interrupt \gap
    behind_ecall \gap
    behind_mret \gap
    behind_fault \gap
    .endr
    addi    s7, s7, -1
    bnez    s7, round

    mln_check s6, 0, 1
    lw      t0, 0(s2)
    mln_check t0, 8, 2
    li      a0, 0
    ret

    .data
    .balign 8
counter:
    .word 0
