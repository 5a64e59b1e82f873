// Review S1: an fmadd.d in slot 0 retires in the cycle the missing load in slot 1 takes the checkpoint,
// so the checkpoint must hold its result. The epoch then reads the snooped line, and a fail of it restores
// f1 and restarts at the load. A second round takes the second checkpoint the same way, at a branch on a
// missing load.
#include "mln_test.h"

#define ROUNDS 32

.macro take_case offset
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    .balign 16
    .rept \offset
    addi    s5, s5, 1
    .endr
    fmadd.d f1, f1, f2, f3
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    add     s3, s3, t1
    add     s4, s4, t0
    fsd     f1, 8(s0)
    addi    s0, s0, 64
.endm

// The older miss opens epoch 0 and the branch on it takes the CPF, paired behind an fmadd.d
.macro second_take_case offset
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    addi    s7, s7, 1
    .balign 16
    .rept \offset
    addi    s5, s5, 1
    .endr
    fmadd.d f4, f4, f2, f3
    beq     t0, zero, 1f
    ld      t1, 0(s6)
    add     s3, s3, t1
1:
    fsd     f4, 8(s0)
    add     s4, s4, t0
    addi    s0, s0, 64
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x31
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    li      s4, 0
    li      s5, 0
    li      s7, 0
    li      a1, 0x3ff4000000000000
    fmv.d.x f1, a1
    fmv.d.x f2, a1
    fmv.d.x f4, a1
    li      a1, 0x3fe0000000000000
    fmv.d.x f3, a1
    li      s2, ROUNDS / 4
1:
    take_case 0
    take_case 1
    take_case 2
    take_case 3
    addi    s2, s2, -1
    bnez    s2, 1b

    li      s2, ROUNDS / 4
2:
    second_take_case 0
    second_take_case 1
    second_take_case 2
    second_take_case 3
    addi    s2, s2, -1
    bnez    s2, 2b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 2 * ROUNDS, 23
