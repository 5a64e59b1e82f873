// Branches on data from missing loads, taken at random (deferred-mispredict kernel). Counter values are
// read into a3 to a7, s5 to s11, which nothing reads afterwards.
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

    // Deferred-mispredict redirect latency and count, restarting at the checkpoint after the branch
    // (hpm events 19 and 20) and at the committed PC (21 and 22)
    li      t0, 19
    csrw    mhpmevent3, t0
    li      t0, 20
    csrw    mhpmevent4, t0
    li      t0, 21
    csrw    mhpmevent5, t0
    li      t0, 22
    csrw    mhpmevent6, t0
    csrr    a3, mhpmcounter3
    csrr    a4, mhpmcounter4
    csrr    a5, mhpmcounter5
    csrr    a6, mhpmcounter6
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
    csrr    a7, mhpmcounter3
    csrr    s5, mhpmcounter4
    csrr    s6, mhpmcounter5
    csrr    s7, mhpmcounter6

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
