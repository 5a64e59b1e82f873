// Dependent add pairs, each pair independent of the others (IPC target kernel)
#include "mln_test.h"

#ifndef ITERATIONS
#define ITERATIONS 500
#endif

.macro pair producer, consumer, source
    add     \producer, \source, s1
    add     \consumer, \producer, s2
.endm

    .text
    .globl main
main:
    li      s0, ITERATIONS
    li      s1, 3
    li      s2, 5
    li      s3, 7
    li      s4, 11

    // s8 to s11 take counter values and are never read again
    csrr    s8, mcycle
    csrr    s9, minstret

    .balign 16
1:
    pair    a0, a1, s3
    pair    a2, a3, s4
    pair    a4, a5, s3
    pair    a6, a7, s4
    pair    t0, t1, s3
    pair    t2, t3, s4
    pair    t4, t5, s3
    pair    s5, s6, s4
    pair    a0, a1, s4
    pair    a2, a3, s3
    pair    a4, a5, s4
    pair    a6, a7, s3
    pair    t0, t1, s4
    pair    t2, t3, s3
    pair    t4, t5, s4
    pair    s5, s6, s3
    addi    s0, s0, -1
    bnez    s0, 1b

    csrr    s10, mcycle
    csrr    s11, minstret

    mln_check s6, 15, 1
    mln_check t5, 19, 2
    mln_pass
