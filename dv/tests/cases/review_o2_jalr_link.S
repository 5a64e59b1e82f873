// Design review O2, second case: a jalr whose target waits for a missing load writes its link register at
// once and takes the second checkpoint behind it, which must hold the link. The epochs then read the
// snooped line and fail (+snoop_line=80710000 +snoop_speculative=N).
#include "mln_test.h"

#define ROUNDS 32

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x99
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    li      s2, ROUNDS
1:
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    andi    t1, t0, 4
    la      t2, targets
    add     t2, t2, t1
    jalr    s8, 0(t2)
    ld      t3, 0(s6)
    add     s3, s3, t3
    add     s3, s3, s8
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    // two targets four bytes apart, each returning through the link
    .option push
    .option norvc
targets:
    j       target_a
    j       target_b
    .option pop
target_a:
    ld      t4, 8(s6)
    add     s3, s3, t4
    jr      s8
target_b:
    addi    s3, s3, 11
    jr      s8

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 23
