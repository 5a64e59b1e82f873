// Two loads that hit back to back behind a missing load. The first finishes its lookup in the cycle the
// miss takes the checkpoint and the second one cycle later, so both reach the epoch only through the late
// mark. Snoops aimed at the first load's line (+snoop_line=80710000 +snoop_speculative=N) must fail it.
#include "mln_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 5
    sd      t0, 0(s6)
    la      s0, cold
    la      s1, counter
    li      s3, 0
    li      s2, ROUNDS
1:
    // warm both lines, so that the two loads after the miss hit
    ld      t5, 8(s6)
    ld      t6, 0(s1)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    ld      t6, 0(s1)
    li      t2, 1
    amoadd.d t3, t2, (s1)
    add     s3, s3, t0
    add     s3, s3, t1
    addi    t5, s1, 8
    amoswap.w t4, s2, (t5)
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    ld      t0, 0(s1)
    mln_check t0, ROUNDS, 1
    li      a0, 0
    ret

    .data
    .balign 64
counter:
    .dword 0, 0
    .balign 64
cold:
    mln_cold_lines ROUNDS, 41
