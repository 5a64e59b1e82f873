// Pairs that would both defer, zero to seven halfwords behind a deferred branch that takes the second
// checkpoint and behind a deferred branch that mispredicts with the checkpoint after it, so that one pair
// is at W in the shadow cycle of the take's refetch or of the fail of epoch 1. A pair appended to the DQ in
// the shadow cycle would replay a second time into the sums.
#include "mln_test.h"

#define ROUNDS 8

.macro na_pairs
    add     t2, t1, s2
    add     t3, t1, s4
    xor     t4, t1, s2
    sub     t5, t1, s4
    add     s3, s3, t2
    add     s5, s5, t3
    add     s3, s3, t4
    add     s5, s5, t5
.endm

.macro behind_take pad
    ld      t1, 0(s0)
    addi    s0, s0, 64
    bnez    t1, 1f
    addi    s3, s3, 3
1:
    .rept \pad
    c.nop
    .endr
    na_pairs
.endm

// The direction is a random bit of the cold value, so the branch mispredicts about half the time
.macro behind_mispredict pad
    ld      t1, 0(s0)
    addi    s0, s0, 64
    andi    t0, t1, 1
    beqz    t0, 1f
    .rept \pad
    c.nop
    .endr
    na_pairs
    j       2f
1:
    .rept \pad
    c.nop
    .endr
    na_pairs
    addi    s3, s3, 1
2:
.endm

    .text
    .globl main
main:
    la      s0, cold
    li      s2, 7
    li      s3, 0
    li      s4, 19
    li      s5, 0
    li      s8, ROUNDS
round:
    .irp pad, 0, 1, 2, 3, 4, 5, 6, 7
    behind_take \pad
    behind_mispredict \pad
    .endr
    addi    s2, s2, 1
    addi    s8, s8, -1
    bnez    s8, round

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS * 16, 113
