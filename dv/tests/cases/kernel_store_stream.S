// One store to each of a stream of lines never touched before, then a fence that waits for the store
// queue to drain (DRAM-bound write-allocate kernel). Counter values are read into s2 to s5 and s8 to
// s11, which nothing reads afterwards.
#include "mln_test.h"

#ifndef LINES
#define LINES 512
#endif
#define LINE 64

    .text
    .globl main
main:
    la      s0, stream
    li      s1, LINES
    li      a0, 1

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
    sd      a0, 8(s0)
    addi    a0, a0, 1
    addi    s0, s0, LINE
    addi    s1, s1, -1
    bnez    s1, 1b
    fence   rw, rw

    csrr    s10, mcycle
    csrr    s11, minstret
    csrr    s4, mhpmcounter3
    csrr    s5, mhpmcounter4

    // read back the first, a middle and the last line
    la      t0, stream
    ld      t1, 8(t0)
    mln_check t1, 1, 1
    li      t2, (LINES/2)*LINE
    add     t2, t0, t2
    ld      t1, 8(t2)
    mln_check t1, (LINES/2+1), 2
    li      t2, (LINES-1)*LINE
    add     t2, t0, t2
    ld      t1, 8(t2)
    mln_check t1, LINES, 3
    mln_pass

    .bss
    .balign 4096
stream:
    .skip   LINES * LINE
