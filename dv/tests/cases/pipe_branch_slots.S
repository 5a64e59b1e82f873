// Random branches in both slots of an issue pair
#include "mln_test.h"

#define ROUNDS 64

.macro shuffle
    slli    t1, s3, 13
    xor     s3, s3, t1
    srli    t1, s3, 7
    xor     s3, s3, t1
    slli    t1, s3, 17
    xor     s3, s3, t1
.endm

    .text
    .globl main
main:
    li      s2, ROUNDS
    li      s3, 0x9e3779b97f4a7c15
    li      a0, 0
    li      a1, 0
    li      a2, 0
    li      a3, 0
    li      a4, 0
    li      a5, 0
    li      a6, 0
    li      a7, 0
    li      s4, 0
    la      s5, far_target

    // Each block counts the rounds in which its bit was set. A block starts at a
    // 16-byte boundary with the branch first, second or after a dependent op, and
    // the op after a taken branch must never retire.
    .balign 16
round:
    shuffle
    .balign 16
    andi    t0, s3, 1
    beqz    t0, 1f
    addi    a0, a0, 1
1:
    .balign 16
    srli    t0, s3, 1
    andi    t0, t0, 1
    bnez    t0, 2f
    j       3f
2:
    addi    a1, a1, 1
3:
    .balign 16
    nop
    andi    t0, s3, 4
    beqz    t0, 4f
    addi    a2, a2, 1
4:
    // two branches in one pair, the second one reached only when the first falls through
    andi    t0, s3, 8
    andi    t2, s3, 16
    beqz    t0, 5f
    beqz    t2, 6f
    addi    a3, a3, 1
    j       7f
5:
    bnez    t2, 6f
    j       7f
6:
    addi    a4, a4, 1
7:
    // a branch on a compare, then a jal and a jalr in the second slot
    andi    t0, s3, 32
    andi    t2, s3, 64
    bltu    t0, t2, 8f
    addi    a5, a5, 1
8:
    andi    t0, s3, 128
    beqz    t0, 9f
    addi    a6, a6, 1
    jalr    ra, s5
9:
    addi    s4, s4, 1
    jal     ra, near_target
    addi    s2, s2, -1
    bnez    s2, round

    mln_check a0, 36, 1
    mln_check a1, 34, 2
    mln_check a2, 40, 3
    mln_check a3, 20, 4
    mln_check a4, 34, 5
    mln_check a5, 31, 6
    mln_check a6, 32, 7
    mln_check a7, 96, 8
    mln_check s4, 64, 9
    mln_pass

far_target:
    addi    a7, a7, 1
    ret

near_target:
    addi    a7, a7, 1
    ret
