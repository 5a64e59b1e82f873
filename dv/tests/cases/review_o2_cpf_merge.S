// Design review O2, third case: a replay merges a register in about the cycle that a deferred branch
// takes the second checkpoint, swept over the delay between the miss and the branch. The epochs then read
// the snooped line and fail (+snoop_line=80710000 +snoop_speculative=N, simultaneous policy).
#include "mln_test.h"

#define ROUNDS 64

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x3c
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    li      s7, 30
1:
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    ld      x5, 0(s0)
    add     x6, x5, s7
    mv      t6, s7
    mln_spin t6
    andi    t1, x6, 1
    beqz    t1, 2f
    addi    s3, s3, 1
2:
    add     s3, s3, x6
    ld      t3, 0(s6)
    add     s3, s3, t3
    addi    s0, s0, 64
    addi    s7, s7, 2
    li      t5, 30 + 2 * ROUNDS
    bltu    s7, t5, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 29
