// Design review L5: two misses, then a branch on the first that defers with the second checkpoint behind
// it. When the fills return, the second load's replay merges its register in about the cycle that the
// branch fails the younger epoch (exclusive policy), and the register must not stay NA.
#include "mln_test.h"

#define ROUNDS 48

    .text
    .globl main
main:
    la      s0, cold_a
    la      s1, cold_b
    li      s3, 0
    li      s4, 0
    li      s2, ROUNDS
1:
    ld      x5, 0(s0)
    ld      x6, 0(s1)
    andi    t1, x5, 1
    bnez    t1, 2f
    addi    s4, s4, 1
2:
    add     s3, s3, x6
    add     x7, x6, x5
    add     s4, s4, x7
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold_a:
    mln_cold_lines ROUNDS, 59
cold_b:
    mln_cold_lines ROUNDS, 61
