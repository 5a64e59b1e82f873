// Deferred branches that resolve at replay, after the second checkpoint has been taken behind the first one
#include "mln_test.h"

#define LINES 48

    .text
    .globl main
main:
    la      s0, cold_a
    la      s1, cold_b
    li      s2, LINES
    li      s3, 0
    li      s4, 0
    li      s5, 0

1:
    // the first deferred branch of the epoch takes the second checkpoint
    ld      t0, 0(s0)
    andi    t1, t0, 1
    beqz    t1, 2f
    addi    s3, s3, 1
2:
    // branches of the younger epoch, on a second miss and again on the first
    ld      t2, 0(s1)
    add     s5, s5, t0
    andi    t3, t2, 2
    bnez    t3, 3f
    addi    s4, s4, 1
    xor     s5, s5, t2
3:
    srli    a0, t0, 3
    andi    a0, a0, 1
    beqz    a0, 4f
    addi    s3, s3, 2
4:
    // an indirect jump whose target comes from the miss
    andi    a1, t2, 4
    la      a2, 5f
    add     a2, a2, a1
    jalr    zero, 0(a2)
5:
    addi    s4, s4, 5
    addi    s4, s4, 7
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold_a:
    mln_cold_lines LINES, 7
cold_b:
    mln_cold_lines LINES, 11
