// Four independent loads per iteration, each to a line never touched before (DRAM-bound kernel). Counter
// values are read into s2 to s5 and s8 to s11, which nothing reads afterwards.
#include "mln_test.h"

#ifndef ITERATIONS
#define ITERATIONS 1024
#endif
#define LINE 64
#define STEP (4 * LINE)

    .text
    .globl main
main:
    la      s0, stream
    li      s1, ITERATIONS
    li      a4, 0
    li      a5, 0
    li      a6, 0
    li      a7, 0

    // MSHRs busy summed per cycle, and cycles with a miss outstanding (hpm events 17 and 18)
    li      t0, 17
    csrw    mhpmevent3, t0
    li      t0, 18
    csrw    mhpmevent4, t0
    csrr    s2, mhpmcounter3
    csrr    s3, mhpmcounter4
    csrr    s8, mcycle
    csrr    s9, minstret

    .balign 16
1:
    ld      a0, 0(s0)
    ld      a1, LINE(s0)
    ld      a2, 2 * LINE(s0)
    ld      a3, 3 * LINE(s0)
    add     a4, a4, a0
    add     a5, a5, a1
    add     a6, a6, a2
    add     a7, a7, a3
    addi    s0, s0, STEP
    addi    s1, s1, -1
    bnez    s1, 1b

    csrr    s10, mcycle
    csrr    s11, minstret
    csrr    s4, mhpmcounter3
    csrr    s5, mhpmcounter4

    // RAM outside the image reads as zero
    or      a4, a4, a5
    or      a4, a4, a6
    or      a4, a4, a7
    mln_check a4, 0, 1
    la      t0, stream + ITERATIONS * STEP
    mln_check_reg s0, t0, 2
    mln_pass

    .bss
    .balign 4096
stream:
    .skip   ITERATIONS * STEP
