// Loads and stores of one line behind misses, run with snoops to that line aimed at replays
// (+snoop_line=80710000 +snoop_replay=N), so that a snoop meets the speculatively read line during replay
#include "mln_test.h"

#define LINES 48

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x1234
    sd      t0, 0(s6)
    sd      t0, 8(s6)
    la      s0, cold
    li      s2, LINES
    li      s3, 0
    li      s4, 0

1:
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    add     t2, t0, t1
    ld      t3, 8(s6)
    add     t3, t3, t2
    // a load of the line that waits for the miss, so its replay reads the line
    andi    a0, t0, 0
    add     a0, a0, s6
    ld      a1, 8(a0)
    add     s3, s3, a1
    sd      t3, 16(s6)
    ld      a2, 16(s6)
    add     s4, s4, a2
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines LINES, 3
