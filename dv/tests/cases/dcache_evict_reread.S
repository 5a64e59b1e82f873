// Dirty lines evicted and read again at once, while their write-backs may still be in flight
#include "mln_test.h"

#define BASE    0x80500000
#define STRIDE  0x2000
#define ROUNDS  8

    .text
    .globl main
main:
    li      s0, BASE
    li      s1, STRIDE
    li      s2, ROUNDS
    li      s3, 0x1000

round:
    // a dirty line
    addi    s3, s3, 0x123
    sd      s3, 0(s0)
    sd      s3, 40(s0)

    // eight clean lines of its set push it out
    mv      t0, s0
    li      t1, 8
1:
    add     t0, t0, s1
    ld      a0, 0(t0)
    addi    t1, t1, -1
    bnez    t1, 1b

    // read again at once
    ld      a0, 0(s0)
    mln_check_reg a0, s3, 1
    ld      a0, 40(s0)
    mln_check_reg a0, s3, 2

    // now eight dirty lines, so several write-backs are queued, and the first is read again
    mv      t0, s0
    li      t1, 8
2:
    add     t0, t0, s1
    sd      t0, 8(t0)
    addi    t1, t1, -1
    bnez    t1, 2b
    add     t2, s0, s1
    ld      a0, 8(t2)
    mln_check_reg a0, t2, 3
    ld      a0, 0(s0)
    mln_check_reg a0, s3, 4

    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, round
    mln_pass
