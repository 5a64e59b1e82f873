// Branches on data from missing loads, taken at random (deferred-mispredict kernel)
#include "mln_test.h"

#define COUNT 1024
#define LINE 64

    .text
    .globl main
main:
    la      s0, table
    li      s1, COUNT
    li      s2, 0
    li      s3, 0
    li      s4, 0
    csrr    s8, mcycle
    csrr    s9, minstret

    .balign 16
1:
    ld      a0, 0(s0)
    andi    a1, a0, 0x100
    beqz    a1, 2f
    addi    s2, s2, 1
    add     s4, s4, a0
    j       3f
2:
    addi    s3, s3, 1
    xor     s4, s4, a0
3:
    srli    a2, a0, 20
    andi    a2, a2, 1
    bnez    a2, 4f
    addi    s4, s4, 1
4:
    addi    s0, s0, LINE
    addi    s1, s1, -1
    bnez    s1, 1b

    csrr    s10, mcycle
    csrr    s11, minstret

    add     a0, s2, s3
    mln_check a0, COUNT, 1
    beqz    s2, 5f
    beqz    s3, 5f
    mln_pass
5:
    mln_fail 2

    // One pseudo-random doubleword at the start of each line
    .data
    .balign 64
table:
    .set    seed, 0x2545f491
    .rept   COUNT
    .set    seed, (seed * 1103515245 + 12345) & 0x7fffffff
    .dword  seed
    .skip   LINE - 8
    .endr
