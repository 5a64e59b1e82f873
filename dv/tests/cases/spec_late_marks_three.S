// Four loads that hit back to back behind a missing load, so that three or more of them can need a late
// mark at once. The first reads the line that snoops are aimed at (+snoop_line=80710000
// +snoop_speculative=N), which must fail the epoch whichever of them reached it only by a late mark.
#include "mln_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 5
    sd      t0, 0(s6)
    la      s0, cold
    la      s1, warm
    li      s3, 0
    li      s2, ROUNDS
1:
    // warm every line, so that the loads after the miss hit
    ld      t5, 8(s6)
    ld      t6, 0(s1)
    ld      t6, 64(s1)
    ld      t6, 128(s1)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    ld      t2, 0(s1)
    ld      t3, 64(s1)
    ld      t4, 128(s1)
    add     s3, s3, t0
    add     s3, s3, t1
    add     s3, s3, t2
    add     s3, s3, t3
    add     s3, s3, t4
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // every round reads 5 from the snooped line and 1 + 2 + 3 from the warm ones
    la      t0, cold
    li      t1, 0
    li      t2, ROUNDS
2:
    ld      t3, 0(t0)
    add     t1, t1, t3
    addi    t0, t0, 64
    addi    t2, t2, -1
    bnez    t2, 2b
    addi    t1, t1, ROUNDS * 11
    mln_check_reg s3, t1, 1
    li      a0, 0
    ret

    .data
    .balign 64
warm:
    .dword 1
    .balign 64
    .dword 2
    .balign 64
    .dword 3
    .balign 64
cold:
    mln_cold_lines ROUNDS, 43
