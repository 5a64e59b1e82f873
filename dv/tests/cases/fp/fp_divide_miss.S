// A load that misses right behind a divide and behind a square root, with every operand ready, so that
// the divider finishes while the miss is outstanding
#include "mln_test.h"

#define ROUNDS 8

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      a1, 0x4059000000000000
    fmv.d.x f1, a1
    li      a1, 0x3ff4000000000000
    fmv.d.x f2, a1
    la      s0, cold
    li      s2, ROUNDS
    li      s3, 0
1:
    fdiv.d  f3, f1, f2
    ld      t0, 0(s0)
    add     s3, s3, t0
    fsqrt.d f4, f1
    ld      t1, 8(s0)
    add     s3, s3, t1
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b
    mln_pass

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 5
