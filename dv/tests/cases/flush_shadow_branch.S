// Branches with a random direction zero to seven halfwords behind an ecall, an mret and a device load
// that faults, so that one of them mispredicts in E1 in the shadow cycle, where it must neither redirect
// fetch nor train the predictor. The branch behind the mret never runs. The ecall and the mret issue
// alone, so only the faulting load, which holds the pairs behind it while it waits at W for the bus
// error, brings a branch into E1 in its shadow cycle.
#include "mln_test.h"
#include "flush_test.h"

#define ROUNDS      16

.macro behind_ecall pad
    next_direction
    ecall
    .rept \pad
    c.nop
    .endr
    beqz    a1, 1f
    addi    s4, s4, 1
1:
    addi    s4, s4, 2
.endm

.macro behind_fault pad
    next_direction
    lw      t2, 0(zero)
    .rept \pad
    c.nop
    .endr
    beqz    a1, 1f
    addi    s6, s6, 1
1:
    addi    s6, s6, 2
.endm

.macro behind_mret pad
    next_direction
    mret_to 2f
    .rept \pad
    c.nop
    .endr
    beqz    a1, 1f
    addi    s5, s5, 1
1:
    addi    s5, s5, 2
2:
    addi    s4, s4, 5
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s1, 0x6a09e667f3bcc909
    li      s4, 0
    li      s5, 0
    li      s6, 0
    li      s8, ROUNDS
round:
    .irp pad, 0, 1, 2, 3, 4, 5, 6, 7
    behind_ecall \pad
    behind_mret \pad
    behind_fault \pad
    .endr
    addi    s8, s8, -1
    bnez    s8, round

    mln_check s5, 0, 1
    li      a0, 0
    ret
