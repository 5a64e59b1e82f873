// LR/SC and AMO loops on one line, which the testbench snoops between each LR and its SC
#include "mln_test.h"

#define LOCK        0x80700000
#define ITERATIONS  200

    .text
    .globl main
main:
    li      s0, LOCK
    li      s1, ITERATIONS

    // increment under LR/SC, with a neighbour line touched in between
retry:
    lr.d    t0, (s0)
    addi    t0, t0, 1
    sc.d    t1, t0, (s0)
    bnez    t1, retry
    ld      a0, 64(s0)
    addi    a0, a0, 1
    sd      a0, 64(s0)
    addi    s1, s1, -1
    bnez    s1, retry

    ld      a0, 0(s0)
    mln_check a0, ITERATIONS, 1
    ld      a0, 64(s0)
    mln_check a0, ITERATIONS, 2

    // the same line through AMOs and word-sized LR/SC
    li      s1, ITERATIONS
    li      t2, 3
    addi    s3, s0, 8
1:
    amoadd.d zero, t2, (s0)
2:
    lr.w    t0, (s3)
    addi    t0, t0, 5
    sc.w    t1, t0, (s3)
    bnez    t1, 2b
    addi    s1, s1, -1
    bnez    s1, 1b

    ld      a0, 0(s0)
    mln_check a0, ITERATIONS * 4, 3
    lw      a0, 8(s0)
    mln_check a0, ITERATIONS * 5, 4
    mln_pass
